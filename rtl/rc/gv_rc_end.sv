module gv_rc_end
  import gv_pkg::*;
  import gv_rc_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             go,
    input  logic                             none,
    input  logic                             rc_enable,
    input  pic_type_e                        pic_type,
    input  stream_e                          stream,
    input  logic                             complete,
    input  logic                             analysed,
    input  logic                             after_idr,
    input  logic             [      QpW-1:0] pic_qp,
    input  logic signed      [  RowSumW-1:0] offset_sum,
    input  logic             [  MbRowsW-1:0] mb_rows,
    input  logic             [      QpW-1:0] qp_min,
    input  logic             [      QpW-1:0] qp_max,
    input  logic             [    BitsW-1:0] pic_bits,
    input  logic             [  SadSumW-1:0] sad_sum,
    input  logic             [SadCountW-1:0] sad_count,
    input  logic             [SadCountW-1:0] still_count,
    input  logic             [  TargetW-1:0] target,
    input  logic             [  BucketW-1:0] bucket_size,
    input  logic             [    HighW-1:0] bucket_high,
    input  logic             [   SceneW-1:0] scene_threshold,
    input  gv_stream_state_t                 state_in,
    output logic                             state_valid,
    input  logic                             state_ready,
    output stream_e                          state_stream,
    output logic                             state_none,
    output gv_stream_state_t                 state_out
);

  localparam int unsigned SumW = BucketLevelW + 2;
  localparam int unsigned DiffW = SadSumW + 1;
  localparam int unsigned HundredW = BucketW + 7;
  localparam int unsigned MarkW = BucketW + HighW;
  localparam int unsigned SceneProductW = SceneW + SadCountW;
  localparam int unsigned Stages = 7;
  localparam int unsigned MeanW = $clog2(MeanMax + 1);
  localparam int unsigned WalkSteps = $clog2(MeanMax);
  localparam int unsigned TwiceW = RowSumW + 1;
  localparam int unsigned WalkW = MbRowsW + WalkSteps + 1;
  localparam int unsigned ReferenceStage = WalkSteps + 1;

  // the walk and the clip must be done before the report is formed
  if (ReferenceStage + 1 > Stages - 1) begin : g_walk_too_long
    $error("rounded mean walk of %0d steps does not fit the report pipeline", WalkSteps);
  end

  // report context, taken at go and carried to the output
  typedef enum logic [1:0] {
    REPORT_OFF,
    REPORT_KEEP,
    REPORT_COMPLETE
  } report_e;

  logic             [   Stages-1:0] valid;
  report_e                          kind;
  stream_e                          stream_q;
  logic                             p_picture;
  logic                             analysed_q;
  logic                             after_idr_q;
  logic             [      QpW-1:0] pic_qp_q;
  logic signed      [  RowSumW-1:0] offset_sum_q;
  logic             [  MbRowsW-1:0] rows_q;
  logic             [      QpW-1:0] qp_min_q;
  logic             [      QpW-1:0] qp_max_q;
  logic             [         31:0] bytes;
  logic             [  BucketW-1:0] bucket_size_q;
  logic             [    HighW-1:0] bucket_high_q;
  logic             [   SceneW-1:0] scene_threshold_q;
  logic             [SadCountW-1:0] sad_count_q;
  logic             [SadCountW-1:0] still_count_q;
  logic             [  SadSumW-1:0] sad_sum_q;
  logic             [  SadSumW-1:0] prev_sad_q;
  logic             [     SumW-1:0] base_q;
  gv_stream_state_t                 state_q;

  // The level less the target and the high mark depend only on the setup,
  // which is held from the setup handshake to the report. Both are formed
  // while the picture is coded, which takes far longer than their latency.
  logic             [     SumW-1:0] base;
  logic             [    MarkW-1:0] mark;

  gv_rc_add #(
      .W(SumW)
  ) u_base_add (
      .clk     (clk),
      .a       (SumW'(state_in.bucket_level)),
      .b       (~SumW'(target)),
      .carry_in(1'b1),
      .sum     (base)
  );

  gv_rc_mul #(
      .AW(BucketW),
      .BW(HighW)
  ) u_mark_mul (
      .clk    (clk),
      .a      (bucket_size),
      .b      (bucket_high),
      .product(mark)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[Stages-2:0], go};
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      if (!rc_enable) begin
        kind <= REPORT_OFF;
      end else if (pic_type == PIC_P_SKIP || !complete) begin
        kind <= REPORT_KEEP;
      end else begin
        kind <= REPORT_COMPLETE;
      end
      stream_q <= stream;
      p_picture <= pic_type == PIC_P;
      analysed_q <= analysed;
      after_idr_q <= after_idr;
      pic_qp_q <= pic_qp;
      offset_sum_q <= offset_sum;
      rows_q <= mb_rows;
      qp_min_q <= qp_min;
      qp_max_q <= qp_max;
      bytes <= pic_bits >> 3;
      bucket_size_q <= bucket_size;
      bucket_high_q <= bucket_high;
      scene_threshold_q <= scene_threshold;
      sad_count_q <= sad_count;
      still_count_q <= still_count;
      sad_sum_q <= sad_sum;
      prev_sad_q <= state_in.prev_sad_sum;
      base_q <= base;
      state_q <= state_in;
    end
  end

  // bucket level: the bytes on top of the level less the target, clamped to
  // 0 and the size
  logic signed [        SumW-1:0] level_raw;
  logic        [BucketLevelW-1:0] level;

  gv_rc_add #(
      .W(SumW)
  ) u_level_add (
      .clk     (clk),
      .a       (base_q),
      .b       (SumW'(bytes)),
      .carry_in(1'b0),
      .sum     (level_raw)
  );

  always_ff @(posedge clk) begin
    if (valid[2]) begin
      if (level_raw < 0) begin
        level <= '0;
      end else if (level_raw > $signed(SumW'(bucket_size_q))) begin
        level <= BucketLevelW'(bucket_size_q);
      end else begin
        level <= BucketLevelW'(level_raw);
      end
    end
  end

  // high mark: 100 times the level, as 64 + 32 + 4 times, against the high
  // percentage of the size
  logic [HundredW-1:0] level_x64;
  logic [HundredW-1:0] level_x32;
  logic [HundredW-1:0] level_x4;
  logic [HundredW-1:0] hundred_sum;
  logic [HundredW-1:0] hundred_carry;
  logic [HundredW-1:0] level_x100;
  logic                over_mark;

  always_comb begin
    level_x64 = HundredW'(level) << 6;
    level_x32 = HundredW'(level) << 5;
    level_x4 = HundredW'(level) << 2;
    hundred_sum = level_x64 ^ level_x32 ^ level_x4;
    hundred_carry = ((level_x64 & level_x32) | (level_x64 & level_x4) | (level_x32 & level_x4)) << 1;
  end

  gv_rc_add #(
      .W(HundredW)
  ) u_hundred_add (
      .clk     (clk),
      .a       (hundred_sum),
      .b       (hundred_carry),
      .carry_in(1'b0),
      .sum     (level_x100)
  );

  always_ff @(posedge clk) begin
    if (valid[5]) begin
      over_mark <= (bucket_high_q != '0) && (level_x100 > HundredW'(mark));
    end
  end

  // scene change: the SAD sum against the previous one, per counted MB
  logic signed [        DiffW-1:0] diff_up;
  logic signed [        DiffW-1:0] diff_down;
  logic        [      SadSumW-1:0] sad_distance;
  logic        [SceneProductW-1:0] scene_limit;
  logic                            scene_sad;

  gv_rc_add #(
      .W(DiffW)
  ) u_up_add (
      .clk     (clk),
      .a       (DiffW'(sad_sum_q)),
      .b       (~DiffW'(prev_sad_q)),
      .carry_in(1'b1),
      .sum     (diff_up)
  );

  gv_rc_add #(
      .W(DiffW)
  ) u_down_add (
      .clk     (clk),
      .a       (DiffW'(prev_sad_q)),
      .b       (~DiffW'(sad_sum_q)),
      .carry_in(1'b1),
      .sum     (diff_down)
  );

  gv_rc_mul #(
      .AW(SceneW),
      .BW(SadCountW)
  ) u_scene_mul (
      .clk    (clk),
      .a      (scene_threshold_q),
      .b      (sad_count_q),
      .product(scene_limit)
  );

  always_ff @(posedge clk) begin
    if (valid[2]) begin
      sad_distance <= SadSumW'((diff_up < 0) ? diff_down : diff_up);
    end
    if (valid[3]) begin
      scene_sad <= analysed_q && (scene_threshold_q != '0) &&
          (sad_distance > SadSumW'(scene_limit));
    end
  end

  // mostly still: more than half of the counted MBs were decided still
  logic mostly_still;

  always_ff @(posedge clk) begin
    if (valid[0]) begin
      mostly_still <= analysed_q && ({still_count_q, 1'b0} > (SadCountW + 1)'(sad_count_q));
    end
  end

  // Reference QP: the mean row offset rounded half away from zero. With
  // x = 2|K| + R the mean is x / 2R rounded down and capped at MeanMax, which
  // a restoring walk finds one quotient bit per cycle, from the top. x has a
  // register of its own, because an adder shared with the walk's subtraction
  // puts the load select in front of both carry chains. The walk matters only
  // below the cap, where x is less than 2R times 2^WalkSteps, so it keeps the
  // low WalkW bits of x.
  logic                        negative;
  logic        [   TwiceW-1:0] start_x;
  logic        [    WalkW-1:0] walk_x;
  logic        [    WalkW-1:0] remainder;
  logic        [    WalkW-1:0] divisor;
  logic                        take;
  logic                        capped;
  logic        [WalkSteps-1:0] quotient;
  logic        [    MeanW-1:0] mean;
  logic signed [     SQpW-1:0] mean_qp;
  logic        [      QpW-1:0] reference_qp;

  assign walk_x = valid[1] ? WalkW'(start_x) : remainder;
  assign take   = walk_x >= divisor;
  assign mean   = capped ? MeanW'(MeanMax) : MeanW'(quotient);

  always_ff @(posedge clk) begin
    if (valid[0]) begin
      negative <= offset_sum_q < 0;
      start_x  <= (TwiceW'(offset_sum_q < 0 ? -offset_sum_q : offset_sum_q) << 1) + TwiceW'(rows_q);
      divisor  <= WalkW'(rows_q) << WalkSteps;
    end else if (|valid[WalkSteps:1]) begin
      divisor <= divisor >> 1;
    end
    if (|valid[WalkSteps:1]) begin
      quotient  <= {quotient[WalkSteps-2:0], take};
      remainder <= take ? walk_x - divisor : walk_x;
    end
    if (valid[1]) begin
      capped <= start_x >= TwiceW'(rows_q) * TwiceW'(2 * MeanMax);
    end
  end

  // a mostly still picture never lowers its reference below its QP
  always_comb begin
    if (negative && mostly_still) begin
      mean_qp = $signed(SQpW'(pic_qp_q));
    end else if (negative) begin
      mean_qp = $signed(SQpW'(pic_qp_q)) - $signed(SQpW'(mean));
    end else begin
      mean_qp = $signed(SQpW'(pic_qp_q)) + $signed(SQpW'(mean));
    end
  end

  always_ff @(posedge clk) begin
    if (valid[ReferenceStage]) begin
      if (mean_qp < $signed(SQpW'(qp_min_q))) begin
        reference_qp <= qp_min_q;
      end else if (mean_qp > $signed(SQpW'(qp_max_q))) begin
        reference_qp <= qp_max_q;
      end else begin
        reference_qp <= QpW'(mean_qp);
      end
    end
  end

  // a P picture of a scene change keeps the reference of the picture QP
  logic hold;

  assign hold = p_picture && scene_sad && !state_q.scene_change && !after_idr_q;

  // returned state
  logic             report_valid;
  stream_e          report_stream;
  logic             report_none;
  gv_stream_state_t report;

  always_comb begin
    report = state_q;
    unique case (kind)
      REPORT_OFF: begin
        report.prev_qp = pic_qp_q;
        report.prev_bytes = bytes;
        report.scene_change = 1'b0;
        report.skip_next = 1'b0;
        report.prev_still = 1'b0;
      end
      REPORT_KEEP: begin
        report.bucket_level = level;
        report.skip_next = 1'b0;
      end
      default: begin
        if (!hold) begin
          report.prev_qp = p_picture ? reference_qp : pic_qp_q;
          report.prev_bytes = bytes;
          report.prev_still = mostly_still;
        end
        report.bucket_level = level;
        report.scene_change = scene_sad;
        report.skip_next = p_picture && over_mark;
      end
    endcase
  end

  // held until the sequencer takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_valid <= 1'b0;
    end else if (valid[Stages-1] || none) begin
      report_valid <= 1'b1;
    end else if (state_ready) begin
      report_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid[Stages-1]) begin
      report_stream <= stream_q;
      report_none <= 1'b0;
      state_out <= report;
    end else if (none) begin
      report_stream <= stream;
      report_none <= 1'b1;
      state_out <= state_in;
    end
  end

  assign state_valid  = rst_n && report_valid;
  assign state_stream = report_stream;
  assign state_none   = report_none;

endmodule
