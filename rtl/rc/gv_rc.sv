module gv_rc
  import gv_pkg::*;
  import gv_rc_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
           gv_pic_if.mon     pic_in,
           gv_acct_if.dst    acct,
           gv_commit_if.dst  commit,
           gv_rowqp_if.ctl   row_qp,
    input  gv_stream_state_t state_in,
    input  logic             pic_over,
    output logic             state_valid,
    input  logic             state_ready,
    output stream_e          state_stream,
    output logic             state_none,
    output gv_stream_state_t state_out
);

  localparam int unsigned SlotCount = 4;
  localparam int unsigned SlotW = $clog2(SlotCount);
  localparam int unsigned SixthScale = 171;
  localparam int unsigned SixthShift = 10;
  localparam int unsigned PhaseW = 3;
  localparam int unsigned DecideW = MbYW + BitsW;
  localparam int unsigned DecideDepth = 4;

  // rows planned one QP above the picture QP, by fraction and row modulo 6
  localparam int unsigned RowPorts = 3;
  localparam logic [7:0] PlanUp[8] = '{
      8'b00000000,
      8'b00100000,
      8'b00100100,
      8'b00101010,
      8'b00110110,
      8'b00111110,
      8'b00000000,
      8'b00000000
  };

  // picture setup, held from the handshake to the next one
  logic                             pic_fire;
  logic                             active;
  stream_e                          stream;
  pic_type_e                        pic_type;
  logic             [      QpW-1:0] job_qp;
  logic             [     MbXW-1:0] mb_cols;
  logic             [  MbRowsW-1:0] mb_rows;
  logic                             rc_enable;
  logic             [      QpW-1:0] qp_min;
  logic             [      QpW-1:0] qp_max;
  logic             [    StepW-1:0] row_step;
  logic             [  TargetW-1:0] target;
  logic             [IdrRatioW-1:0] idr_ratio;
  logic             [  BucketW-1:0] bucket_size;
  logic             [    HighW-1:0] bucket_high;
  logic             [   SceneW-1:0] scene_threshold;
  gv_stream_state_t                 start_state;
  logic                             analysed;
  logic                             after_idr;
  logic                             two_rows;
  logic             [     MbXW-1:0] decide_column;
  logic                             pic_start;

  assign pic_fire = pic_in.valid && pic_in.ready;

  always_ff @(posedge clk) begin
    if (pic_fire) begin
      stream <= pic_in.pic.stream;
      pic_type <= pic_in.pic.pic_type;
      job_qp <= pic_in.pic.qp;
      mb_cols <= pic_in.pic.mb_cols;
      mb_rows <= pic_in.pic.mb_rows;
      rc_enable <= pic_in.pic.cfg.rc_enable;
      qp_min <= pic_in.pic.cfg.qp_min;
      qp_max <= pic_in.pic.cfg.qp_max;
      row_step <= pic_in.pic.cfg.qp_row_step;
      target <= pic_in.pic.cfg.rc_target;
      idr_ratio <= pic_in.pic.cfg.rc_idr_ratio;
      bucket_size <= pic_in.pic.cfg.rc_bucket_size;
      bucket_high <= pic_in.pic.cfg.rc_bucket_high;
      scene_threshold <= pic_in.pic.cfg.scene_threshold;
      start_state <= state_in;
      analysed <= pic_in.pic.analysed;
      after_idr <= state_in.pics_since_idr == '0;
      // row n is decided at MB (n - k) * W + c, with k = 2 below 7 columns
      two_rows <= pic_in.pic.mb_cols < MbXW'(DecideLead);
      if (pic_in.pic.mb_cols < MbXW'(DecideLead)) begin
        decide_column <= (pic_in.pic.mb_cols << 1) - MbXW'(DecideLead);
      end else begin
        decide_column <= pic_in.pic.mb_cols - MbXW'(DecideLead);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pic_start <= 1'b0;
    end else begin
      pic_start <= pic_fire;
    end
  end

  // rows are steered only with rate control on, and never in a skip-only picture
  logic steer;
  logic table_writes;

  assign steer = rc_enable && pic_type != PIC_P_SKIP;
  assign table_writes = steer;

  // picture plan
  logic                  plan_done;
  logic                  plan_ready;
  logic [      Qp6W-1:0] q6;
  logic [      Qp6W-1:0] q6_low;
  logic [      Qp6W-1:0] q6_high;
  logic [       QpW-1:0] pic_qp;
  logic [           2:0] fraction;
  logic [UnitShiftW-1:0] unit_shift;
  logic [ UnitBitsW-1:0] budget;
  logic [ UnitBitsW-1:0] minimum_units;
  logic [   TargetW-1:0] target_eff;
  logic [   BudgetW-1:0] budget_bits;
  logic [   MbRowsW-1:0] loop_round;

  always_ff @(posedge clk) begin
    if (!rst_n || pic_fire) begin
      plan_ready <= 1'b0;
    end else if (plan_done) begin
      plan_ready <= 1'b1;
    end
  end

  // final row QPs: rows below k and undecided rows after the picture end take
  // their plan, decided rows one of four slots
  logic [    QpW-1:0] slot_qp       [SlotCount];
  logic [MbRowsW-1:0] decided_next;
  logic [MbRowsW-1:0] event_next;
  logic               ended;
  logic [MbRowsW-1:0] first_decided;

  assign first_decided = two_rows ? MbRowsW'(2) : MbRowsW'(1);

  // Three ports read the rows: the stage's request, the engine and the row
  // of the last accounting event. The planned QP of f of every six rows is
  // one above the picture QP, with r mod 6 found as r - 6 * (r * 171 >> 10).
  logic [MbYW-1:0] look_row;
  logic [MbYW-1:0] event_row;
  logic [MbYW-1:0] port_row  [RowPorts];
  logic [ QpW-1:0] port_qp   [RowPorts];
  logic [ QpW-1:0] port_plan [RowPorts];
  logic            port_final[RowPorts];
  logic [ QpW-1:0] skip_qp;
  logic [     7:0] plan_mask;

  always_comb begin
    plan_mask = PlanUp[fraction];
    if (pic_qp < qp_min) begin
      skip_qp = qp_min;
    end else if (pic_qp > qp_max) begin
      skip_qp = qp_max;
    end else begin
      skip_qp = pic_qp;
    end
  end

  always_comb begin
    for (int index = 0; index < int'(RowPorts); index++) begin
      logic [MbYW+SixthShift-1:0] scaled;
      logic [MbYW-1:0] sixth;
      logic [PhaseW-1:0] phase;
      logic [QpW:0] planned;
      scaled  = (MbYW + SixthShift)'(port_row[index]) * (MbYW + SixthShift)'(SixthScale);
      sixth   = MbYW'(scaled >> SixthShift);
      phase   = PhaseW'(port_row[index] - sixth * MbYW'(6));
      planned = (QpW + 1)'(pic_qp) + (QpW + 1)'(plan_mask[phase]);
      if (planned < (QpW + 1)'(qp_min)) begin
        port_plan[index] = qp_min;
      end else if (planned > (QpW + 1)'(qp_max)) begin
        port_plan[index] = qp_max;
      end else begin
        port_plan[index] = QpW'(planned);
      end

      if (!rc_enable) begin
        port_qp[index] = job_qp;
      end else if (pic_type == PIC_P_SKIP) begin
        port_qp[index] = skip_qp;
      end else if (MbRowsW'(port_row[index]) >= first_decided &&
                   MbRowsW'(port_row[index]) < decided_next) begin
        port_qp[index] = slot_qp[port_row[index][SlotW-1:0]];
      end else begin
        port_qp[index] = port_plan[index];
      end

      port_final[index] = plan_ready && (!steer || MbRowsW'(port_row[index]) < decided_next ||
                                         (ended && MbRowsW'(port_row[index]) >= event_next));
    end
  end

  assign port_row[0] = row_qp.row;
  assign port_row[1] = look_row;
  assign port_row[2] = event_row;

  // the rows of a picture are answered until the next setup, so a request left
  // by an early close is never stranded
  assign row_qp.req_ready = rst_n && port_final[0];
  assign row_qp.qp = port_qp[0];

  // accounting events and commits, registered at the ports; those of the
  // setup cycle belong to no picture
  logic                    event_valid;
  stream_e                 event_stream;
  logic                    event_mb_valid;
  logic    [  MbAddrW-1:0] event_mb_addr;
  logic    [     MbYW-1:0] event_mb_y;
  logic                    event_row_end;
  logic                    event_pic_end;
  logic    [AcctBitsW-1:0] event_bits;
  logic                    counted_valid;
  stream_e                 counted_stream;
  logic    [     SadW-1:0] counted_sad;
  logic                    counted_still;
  logic                    commit_ok;
  logic    [  MbAddrW-1:0] commit_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
      counted_valid <= 1'b0;
      commit_ok <= 1'b0;
    end else begin
      event_valid <= acct.valid && !pic_fire;
      counted_valid <= commit.valid && !pic_fire && commit.commit.kind == COMMIT_OK &&
          !commit.commit.rec.filler && !commit.commit.rec.unanalysed;
      commit_ok <= commit.valid && !pic_fire && commit.commit.kind == COMMIT_OK;
    end
  end

  always_ff @(posedge clk) begin
    event_stream <= acct.stream;
    event_mb_valid <= acct.mb_valid;
    event_mb_addr <= acct.mb_addr;
    event_mb_y <= acct.mb_y;
    event_row_end <= acct.row_end;
    event_pic_end <= acct.pic_end;
    event_bits <= acct.bits;
    counted_stream <= commit.commit.rec.stream;
    commit_addr <= commit.commit.rec.mb_addr;
    counted_sad <= commit.commit.rec.zero_sad;
    counted_still <= commit.commit.rec.still;
  end

  // the sequencer's end of the picture comes after the writer's last event of it
  logic over_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      over_q <= 1'b0;
    end else begin
      over_q <= pic_over;
    end
  end

  // accounting of the picture's own stream
  logic                 acct_own;
  logic [    BitsW-1:0] pic_bits;
  logic [ BitsLowW-1:0] bits_low;
  logic                 bits_carry;
  logic [BitsHighW-1:0] bits_high;
  logic [  MbRowsW-1:0] rows_ended;
  logic                 complete;
  logic                 end_seen;
  logic                 none_now;

  // The next picture is set up only after this one has ended, so active is
  // already low in the cycle of a setup. A picture that the writer ended
  // without a pic_end event has no rate state.
  assign acct_own = active && event_valid && event_stream == stream;
  assign none_now = over_q && active && !(acct_own && event_pic_end);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      rows_ended <= '0;
      bits_low <= '0;
      bits_carry <= 1'b0;
      bits_high <= '0;
      end_seen <= 1'b0;
    end else begin
      end_seen <= 1'b0;
      if (pic_fire) begin
        active <= 1'b1;
        rows_ended <= '0;
        bits_low <= '0;
        bits_carry <= 1'b0;
        bits_high <= '0;
      end else begin
        bits_high  <= bits_high + BitsHighW'(bits_carry);
        bits_carry <= 1'b0;
        if (acct_own) begin
          {bits_carry, bits_low} <= (BitsLowW + 1)'(bits_low) + (BitsLowW + 1)'(event_bits);
          if (event_row_end && rows_ended < mb_rows) begin
            rows_ended <= rows_ended + 1'b1;
          end
          if (event_pic_end) begin
            active   <= 1'b0;
            end_seen <= 1'b1;
          end
        end

        if (none_now) begin
          active <= 1'b0;
        end
      end
    end
  end

  // The bit count is kept as a low part and a pending carry, so that the
  // accumulator has no 32-bit carry chain. The sum is exact in every cycle.
  assign pic_bits = {bits_high + BitsHighW'(bits_carry), bits_low};
  assign complete = rows_ended == mb_rows;

  // bits of the current row, kept the same way and restarted by the event
  // after a row end
  logic [    BitsW-1:0] row_bits;
  logic [ BitsLowW-1:0] row_low;
  logic                 row_carry;
  logic [BitsHighW-1:0] row_high;
  logic                 row_restart;

  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) begin
      row_low <= '0;
      row_carry <= 1'b0;
      row_high <= '0;
      row_restart <= 1'b0;
    end else if (acct_own && row_restart) begin
      {row_carry, row_low} <= (BitsLowW + 1)'(event_bits);
      row_high <= '0;
      row_restart <= event_row_end;
    end else if (acct_own) begin
      {row_carry, row_low} <= (BitsLowW + 1)'(row_low) + (BitsLowW + 1)'(event_bits);
      row_high <= row_high + BitsHighW'(row_carry);
      row_restart <= event_row_end;
    end else begin
      row_carry <= 1'b0;
      row_high  <= row_high + BitsHighW'(row_carry);
    end
  end

  assign row_bits = {row_high + BitsHighW'(row_carry), row_low};

  // The MB in the decision column of row j gives the head bits of row j and
  // decides row j + k. Both are taken a cycle after the event, when the sums
  // include it.
  logic [MbAddrW-1:0] head_addr;
  logic [MbRowsW-1:0] head_row;
  logic               head_go;
  logic               tail_go;
  logic               decide_go;
  logic               head_event;

  assign head_event = acct_own && event_mb_valid && event_mb_addr == head_addr &&
      head_row < mb_rows;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_go   <= 1'b0;
      tail_go   <= 1'b0;
      decide_go <= 1'b0;
    end else begin
      head_go   <= head_event && table_writes;
      tail_go   <= acct_own && event_row_end && table_writes;
      decide_go <= head_event && steer && (head_row + first_decided < mb_rows);
    end
  end

  always_ff @(posedge clk) begin
    if (pic_start) begin
      head_addr <= MbAddrW'(decide_column);
      head_row  <= '0;
    end else if (head_event) begin
      head_addr <= head_addr + MbAddrW'(mb_cols);
      head_row  <= head_row + 1'b1;
    end
    if (acct_own) begin
      event_row <= event_mb_y;
    end
  end

  // Decisions waiting for the engine, with the bits up to their MB. The MB
  // issue holds S1 until row n - 1 is decided before the decision MB of row
  // n + 1 can commit, so at most two wait and the room is only checked.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 decide_room;
  logic [$clog2(DecideDepth + 1) - 1:0] decide_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 decide_ready;
  logic                                 decide_valid;
  logic [                  DecideW-1:0] decide_data;
  logic [                     MbYW-1:0] decide_row;
  logic [                    BitsW-1:0] decide_bits;
  logic                                 decide_still;
  logic                                 decide_take_valid;
  logic                                 mostly_still_now;

  gv_fifo #(
      .Width(DecideW),
      .Depth(DecideDepth)
  ) u_decide_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (pic_fire),
      .in_valid (decide_go),
      .in_ready (decide_room),
      .in_data  ({MbYW'(event_next), pic_bits}),
      .out_valid(decide_valid),
      .out_ready(decide_ready),
      .out_data (decide_data),
      .count    (decide_count)
  );

  assign {decide_row, decide_bits} = decide_data;

  // Still and counted MBs up to and including each decision MB, taken at its
  // commit, which may come before, with or after its accounting event. The
  // decision waits for it, except once the picture has ended, when the counts
  // are final.
  logic [                  MbAddrW-1:0] track_addr;
  logic [                  MbRowsW-1:0] track_row;
  logic                                 track_event;
  logic                                 track_go;
  logic                                 still_valid;
  logic                                 still_ready;
  logic                                 still_flag;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 still_room;
  logic [$clog2(DecideDepth + 1) - 1:0] still_count_queued;
  /* verilator lint_on UNUSEDSIGNAL */

  assign track_event = active && commit_ok && counted_stream == stream &&
      commit_addr == track_addr && track_row < mb_rows;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_go <= 1'b0;
    end else begin
      track_go <= track_event && steer;
    end
  end

  always_ff @(posedge clk) begin
    if (pic_start) begin
      track_addr <= MbAddrW'(decide_column);
      track_row  <= first_decided;
    end else if (track_event) begin
      track_addr <= track_addr + MbAddrW'(mb_cols);
      track_row  <= track_row + 1'b1;
    end
  end

  gv_fifo #(
      .Width(1),
      .Depth(DecideDepth)
  ) u_still_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (pic_fire),
      .in_valid (track_go),
      .in_ready (still_room),
      .in_data  (mostly_still_now),
      .out_valid(still_valid),
      .out_ready(still_ready),
      .out_data (still_flag),
      .count    (still_count_queued)
  );

  assign decide_take_valid = decide_valid && (still_valid || ended);
  assign decide_still = still_valid ? still_flag : mostly_still_now;
  assign still_ready = decide_ready && still_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) begin
      event_next <= first_decided;
      ended <= 1'b0;
    end else begin
      if (decide_go) begin
        event_next <= event_next + 1'b1;
      end
      if (end_seen) begin
        ended <= 1'b1;
      end
    end
  end

  // engine
  logic                 engine_idle;
  logic                 loop_go;
  logic                 loop_done;
  logic [     Qp6W-1:0] loop_qp6;
  logic                 decided;
  logic [     MbYW-1:0] decided_row;
  logic [      QpW-1:0] decided_qp;
  logic                 table_ready;
  logic [     Qp6W-1:0] table_q6;
  logic [TableSumW-1:0] table_total;
  logic                 read_valid;
  logic [     MbYW-1:0] read_row;
  logic                 read_done;
  logic [RowEntryW-1:0] read_head;
  logic [RowEntryW-1:0] read_total;
  logic [RowQpSumW-1:0] row_qp_sum;

  gv_rc_plan u_plan (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (pic_start),
      .idr          (pic_type == PIC_IDR),
      .ref_valid    (start_state.ref_valid),
      .job_qp       (job_qp),
      .qp_min       (qp_min),
      .qp_max       (qp_max),
      .target       (target),
      .idr_ratio    (idr_ratio),
      .bucket_level (start_state.bucket_level),
      .mb_rows      (mb_rows),
      .state_qp6    (start_state.qp6),
      .plan_done    (plan_done),
      .q6           (q6),
      .q6_low       (q6_low),
      .q6_high      (q6_high),
      .pic_qp       (pic_qp),
      .fraction     (fraction),
      .unit_shift   (unit_shift),
      .budget       (budget),
      .minimum_units(minimum_units),
      .target_eff   (target_eff),
      .budget_bits  (budget_bits),
      .loop_round   (loop_round)
  );

  gv_rc_engine u_engine (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (pic_start),
      .qp_min       (qp_min),
      .qp_max       (qp_max),
      .row_step     (row_step),
      .two_rows     (two_rows),
      .plan_valid   (plan_ready),
      .q6           (q6),
      .q6_low       (q6_low),
      .q6_high      (q6_high),
      .pic_qp       (pic_qp),
      .unit_shift   (unit_shift),
      .budget       (budget),
      .minimum_units(minimum_units),
      .target_eff   (target_eff),
      .table_ready  (table_ready),
      .table_q6     (table_q6),
      .table_total  (table_total),
      .read_valid   (read_valid),
      .read_row     (read_row),
      .read_done    (read_done),
      .read_head    (read_head),
      .read_total   (read_total),
      .decide_valid (decide_take_valid),
      .decide_ready (decide_ready),
      .decide_row   (decide_row),
      .decide_bits  (decide_bits),
      .decide_still (decide_still),
      .look_row     (look_row),
      .look_qp      (port_qp[1]),
      .look_plan    (port_plan[1]),
      .decided      (decided),
      .decided_row  (decided_row),
      .decided_qp   (decided_qp),
      .loop_go      (loop_go),
      .row_qp_sum   (row_qp_sum),
      .mb_rows      (mb_rows),
      .loop_round   (loop_round),
      .pic_bytes    (PicBytesW'(pic_bits >> 3)),
      .loop_done    (loop_done),
      .loop_qp6     (loop_qp6),
      .idle         (engine_idle)
  );

  // decided rows
  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) begin
      decided_next <= first_decided;
    end else if (decided) begin
      decided_next <= MbRowsW'(decided_row) + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (decided) begin
      slot_qp[decided_row[SlotW-1:0]] <= decided_qp;
    end
  end

  // QP of the row of the last event, for the row table and the sum of the
  // row QPs of a complete picture
  logic [QpW-1:0] event_qp;
  logic           acct_own_q;
  logic           tail_row_end;

  assign event_qp = port_qp[2];

  always_ff @(posedge clk) begin
    if (pic_start) begin
      row_qp_sum <= '0;
    end else if (acct_own_q && tail_row_end) begin
      row_qp_sum <= row_qp_sum + RowQpSumW'(event_qp);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acct_own_q <= 1'b0;
    end else begin
      acct_own_q <= acct_own;
    end
  end

  always_ff @(posedge clk) begin
    tail_row_end <= event_row_end;
  end

  // row table of the stream
  logic table_busy;
  // verilator lint_off UNUSEDSIGNAL
  logic table_flat;
  // verilator lint_on UNUSEDSIGNAL
  logic finish;
  logic finish_accept;
  logic finish_spoil;

  gv_rc_table u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .setup        (plan_done),
      .setup_stream (stream),
      .setup_cols   (mb_cols),
      .setup_rows   (mb_rows),
      .setup_column (decide_column),
      .setup_target (target),
      .setup_budget (budget_bits),
      .setup_q6     (q6),
      .setup_writes (table_writes),
      .setup_flat   (1'b0),
      .setup_clear  (pic_type == PIC_IDR && !analysed),
      .ready        (table_ready),
      .flat         (table_flat),
      .table_q6     (table_q6),
      .total        (table_total),
      .read_valid   (read_valid),
      .read_row     (read_row),
      .read_done    (read_done),
      .read_head    (read_head),
      .read_total   (read_total),
      .head_valid   (head_go),
      .head_row     (event_row),
      .head_bits    (row_bits),
      .head_qp      (event_qp),
      .tail_valid   (tail_go),
      .tail_row     (event_row),
      .tail_bits    (row_bits),
      .tail_qp      (event_qp),
      .finish       (finish),
      .finish_accept(finish_accept),
      .finish_spoil (finish_spoil),
      .busy         (table_busy)
  );

  // zero-vector SAD sum of the committed MBs, counted as pre-analysis does,
  // with a pending carry as for the bit count, and the still MBs among them
  logic                 commit_own;
  logic [  SadSumW-1:0] sad_sum;
  logic [  SadLowW-1:0] sad_low;
  logic                 sad_carry;
  logic [ SadHighW-1:0] sad_high;
  logic [SadCountW-1:0] sad_count;
  logic [SadCountW-1:0] still_count;

  assign commit_own = active && analysed && counted_valid && counted_stream == stream;

  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) begin
      sad_low <= '0;
      sad_carry <= 1'b0;
      sad_high <= '0;
      sad_count <= '0;
      still_count <= '0;
    end else begin
      sad_high  <= sad_high + SadHighW'(sad_carry);
      sad_carry <= 1'b0;
      if (commit_own) begin
        {sad_carry, sad_low} <= (SadLowW + 1)'(sad_low) + (SadLowW + 1)'(counted_sad);
        sad_count <= sad_count + 1'b1;
        still_count <= still_count + SadCountW'(counted_still);
      end
    end
  end

  assign sad_sum = {sad_high + SadHighW'(sad_carry), sad_low};

  // more than half of the MBs counted so far were decided still
  assign mostly_still_now = (sad_count != '0) &&
      (((SadCountW + 1)'(still_count) << 1) > (SadCountW + 1)'(sad_count));

  // Picture end: the flags first, then every decision whose event came, the
  // picture loop and the row table, then the report. The end waits two cycles
  // for the sums, the last head and tail and the last decision to settle, and
  // the table's busy is looked at from the second cycle after finish on.
  typedef enum logic [2:0] {
    END_IDLE,
    END_SETTLE,
    END_DRAIN,
    END_LOOP,
    END_TABLE,
    END_SWAP,
    END_REPORT
  } end_state_e;

  end_state_e            end_state;
  logic                  end_go;
  logic                  flags_valid;
  logic                  hold;
  logic                  mostly_still;
  logic                  normal;
  logic                  report_go;
  logic       [Qp6W-1:0] report_qp6;
  logic                  none_pending;
  logic                  none_go;

  // a complete P picture coded normally and not held moves the loop and the table
  assign normal = steer && complete && pic_type == PIC_P && !hold;

  always_ff @(posedge clk) begin
    if (!rst_n || pic_fire) begin
      end_state <= END_IDLE;
      end_go <= 1'b0;
    end else begin
      end_go <= 1'b0;
      unique case (end_state)
        END_IDLE: begin
          if (end_seen) begin
            end_state <= END_SETTLE;
          end
        end
        END_SETTLE: begin
          end_state <= END_DRAIN;
          end_go <= 1'b1;
        end
        END_DRAIN: begin
          if (flags_valid && plan_ready && !decide_valid && !decide_go && engine_idle) begin
            end_state <= normal ? END_LOOP : END_TABLE;
          end
        end
        END_LOOP: begin
          if (loop_done) begin
            end_state <= END_TABLE;
          end
        end
        END_TABLE: begin
          end_state <= END_SWAP;
        end
        END_SWAP: begin
          end_state <= END_REPORT;
        end
        END_REPORT: begin
          if (!table_busy) begin
            end_state <= END_IDLE;
          end
        end
        default: end_state <= END_IDLE;
      endcase
    end
  end

  assign loop_go = (end_state == END_DRAIN) && flags_valid && plan_ready && !decide_valid &&
      !decide_go && engine_idle && normal;
  assign finish = end_state == END_TABLE;
  assign finish_accept = normal && !mostly_still;
  assign finish_spoil = normal && mostly_still;
  assign report_go = (end_state == END_REPORT) && !table_busy;

  // fractional QP returned
  always_comb begin
    if (!rc_enable) begin
      report_qp6 = Qp6W'(job_qp) * Qp6W'(6);
    end else if (!start_state.ref_valid) begin
      report_qp6 = q6;
    end else if (normal && mostly_still && loop_qp6 < q6) begin
      report_qp6 = q6;
    end else if (normal) begin
      report_qp6 = loop_qp6;
    end else begin
      report_qp6 = start_state.qp6;
    end
  end

  // A report without state waits for the plan, so that the row table has seen
  // the setup before the next one can come.
  always_ff @(posedge clk) begin
    if (!rst_n || pic_fire) begin
      none_pending <= 1'b0;
    end else if (none_now && !plan_ready) begin
      none_pending <= 1'b1;
    end else if (none_go) begin
      none_pending <= 1'b0;
    end
  end

  assign none_go = (none_now || none_pending) && plan_ready;

  gv_rc_end u_end (
      .clk            (clk),
      .rst_n          (rst_n),
      .go             (end_go),
      .none           (none_go),
      .rc_enable      (rc_enable),
      .pic_type       (pic_type),
      .stream         (stream),
      .complete       (complete),
      .analysed       (analysed),
      .after_idr      (after_idr),
      .pic_bits       (pic_bits),
      .sad_sum        (sad_sum),
      .sad_count      (sad_count),
      .still_count    (still_count),
      .target         (target),
      .bucket_size    (bucket_size),
      .bucket_high    (bucket_high),
      .scene_threshold(scene_threshold),
      .state_in       (start_state),
      .flags_valid    (flags_valid),
      .hold           (hold),
      .mostly_still   (mostly_still),
      .report_go      (report_go),
      .report_qp6     (report_qp6),
      .state_valid    (state_valid),
      .state_ready    (state_ready),
      .state_stream   (state_stream),
      .state_none     (state_none),
      .state_out      (state_out)
  );

endmodule
