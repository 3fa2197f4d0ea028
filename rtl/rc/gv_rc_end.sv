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
    input  logic             [    BitsW-1:0] pic_bits,
    input  logic             [  SadSumW-1:0] sad_sum,
    input  logic             [SadCountW-1:0] sad_count,
    input  logic             [SadCountW-1:0] still_count,
    input  logic             [  TargetW-1:0] target,
    input  logic             [  BucketW-1:0] bucket_size,
    input  logic             [    HighW-1:0] bucket_high,
    input  logic             [   SceneW-1:0] scene_threshold,
    input  gv_stream_state_t                 state_in,
    output logic                             flags_valid,
    output logic                             hold,
    output logic                             mostly_still,
    input  logic                             report_go,
    input  logic             [     Qp6W-1:0] report_qp6,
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

  always_ff @(posedge clk) begin
    if (valid[0]) begin
      mostly_still <= analysed_q && ({still_count_q, 1'b0} > (SadCountW + 1)'(sad_count_q));
    end
  end

  // a P picture of a scene change moves neither the fractional QP nor the
  // row table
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
        report.qp6 = report_qp6;
        report.scene_change = 1'b0;
        report.skip_next = 1'b0;
        report.prev_still = 1'b0;
      end
      REPORT_KEEP: begin
        report.qp6 = report_qp6;
        report.bucket_level = level;
        report.skip_next = 1'b0;
      end
      default: begin
        report.qp6 = report_qp6;
        if (!hold) begin
          report.prev_still = mostly_still;
        end
        report.bucket_level = level;
        report.scene_change = scene_sad;
        report.skip_next = p_picture && over_mark;
      end
    endcase
  end

  // The flags wait for the fractional QP and the row table, and the report is
  // then held until the sequencer takes it.
  logic flags_ready;
  logic report_fire;

  assign report_fire = flags_ready && report_go;
  assign flags_valid = flags_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || go) begin
      flags_ready <= 1'b0;
    end else if (valid[Stages-1]) begin
      flags_ready <= 1'b1;
    end else if (report_fire) begin
      flags_ready <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_valid <= 1'b0;
    end else if (report_fire || none) begin
      report_valid <= 1'b1;
    end else if (state_ready) begin
      report_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (report_fire) begin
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
