module gv_pre
  import gv_pkg::*;
  import gv_pre_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
           gv_pic_if.dst                    pic,
    input  gv_stream_state_t                state_in,
    input  logic                            pic_end,
    input  logic                            pic_empty,
    output logic                            state_out_valid,
    input  logic                            state_out_ready,
    output gv_stream_state_t                state_out,
    output logic             [ MbAddrW-1:0] moving_count,
    output logic                            pic_wake,
    input  logic                            pa_sad_valid,
    input  logic             [    SadW-1:0] pa_sad,
    input  logic             [QuadSadW-1:0] pa_quad_sad,
    // only the MB position of the record is used
    // verilator lint_off UNUSEDSIGNAL
    input  gv_mb_rec_t                      pa_rec,
    // verilator lint_on UNUSEDSIGNAL
    output logic                            pa_ans_valid,
    input  logic                            pa_ans_ready,
    output logic                            pa_still,
    output logic                            pa_moving,
    output logic                            pa_roi,
           gv_commit_if.dst                 commit,
           gv_flush_if.dst                  flush,
           gv_rd_if.client                  roi_rd,
           gv_rd_if.client                  hist_rd,
           gv_wr_if.client                  mmap_wr,
    output logic                            wake,
    output stream_e                         wake_stream,
    output logic                            idle
);

  localparam int unsigned SettleCycles = 2;
  localparam int unsigned DrainCycles = 4;
  localparam int unsigned DrainW = $clog2(DrainCycles + 1);
  localparam int unsigned EdgeW = BinW + BinShift + 1;
  localparam int unsigned SumLowW = 20;

  pre_phase_e                                          phase_q;
  logic                                                walk_q;
  // the picture setup is kept whole, only some of its fields are used here
  // verilator lint_off UNUSEDSIGNAL
  gv_pic_t                                             pic_q;
  // verilator lint_on UNUSEDSIGNAL
  gv_stream_state_t                                    state_q;
  logic                                                analysed_q;
  logic                                                history_q;
  logic                                                pic_p_q;
  logic             [         DrainW-1:0]              drain_count_q;
  logic                                                pic_fire;
  logic                                                start_q;
  logic                                                out_fire;

  logic                                                thresholds_ready;
  logic                                                table_ready;
  logic             [     ThresholdW-1:0]              still_threshold;
  logic             [     ThresholdW-1:0]              motion_threshold;
  logic             [     ThresholdW-1:0]              cold_threshold;
  logic             [LevelThresholdW-1:0]              level_threshold;

  logic                                                wait_q;
  logic                                                looked_q;
  logic             [           SadW-1:0]              sad_q;
  logic             [       QuadSadW-1:0]              quad_q;
  logic             [      QuadTermW-1:0]              quad_term_q;
  logic                                                left_moving_q;
  logic             [           MbXW-1:0]              last_x_q;
  logic             [           MbYW-1:0]              last_y_q;
  logic                                                last_moving_q;
  logic                                                moving_now;
  logic                                                mb_hist;
  logic                                                hist_moving;
  logic                                                cold_moving;
  logic             [           MbXW-1:0]              x_q;
  logic             [           MbYW-1:0]              y_q;
  logic                                                ans_valid_q;
  logic                                                ans_still_q;
  logic                                                ans_moving_q;
  logic                                                ans_roi_q;
  logic                                                ans_fire;
  logic                                                look_hit;
  logic                                                look_bit;
  logic                                                rows_stop;
  logic                                                roi_look_hit;
  logic                                                roi_look_bit;
  logic                                                roi_stopped;
  logic                                                roi_map_ready;
  // the bound checker asserts that a committed MB finds its rows
  // verilator lint_off UNUSEDSIGNAL
  logic                                                roi_map_hit;
  logic                                                hist_map_hit;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                roi_map_bit;
  logic             [           MbXW-1:0]              map_x;
  logic             [           MbYW-1:0]              map_y;
  logic                                                seen_valid;
  logic             [           MbYW-1:0]              seen_row;
  logic             [          AddrW-1:0]              hist_row1;
  logic                                                hist_stopped;
  logic                                                hist_look_hit;
  logic                                                hist_look_bad;
  logic             [     MmapLevelW-1:0]              hist_look_level;
  logic                                                hist_map_ready;
  logic                                                hist_map_bad;
  logic             [     MmapLevelW-1:0]              hist_map_level;

  logic                                                commit_ok;
  logic                                                c_valid_q;
  logic                                                c_counted_q;
  logic             [           SadW-1:0]              c_sad_q;
  logic             [           SadW-1:0]              c_best_q;
  logic                                                c_moving_roi_q;
  logic             [           BinW-1:0]              c_bin_q;
  logic             [       HistBins-1:0][MbAddrW-1:0] hist_q;
  logic             [               31:0]              sad_sum_q;
  logic             [        MbAddrW-1:0]              committed_q;
  logic             [        MbAddrW-1:0]              moving_count_q;
  logic                                                wake_armed_q;
  logic                                                woke_q;
  logic                                                wake_q;

  logic             [          AddrW-1:0]              roi_row1;
  logic                                                roi_wide;
  logic                                                commit_rec_moving_q;
  logic                                                commit_rec_roi_q;
  logic                                                commit_skip_q;
  logic             [           MbXW-1:0]              commit_x_q;
  logic             [           MbYW-1:0]              commit_y_q;
  logic                                                map_on;
  logic                                                empty_q;
  logic             [         DrainW-1:0]              settle_count_q;
  logic             [           MbXW-1:0]              walk_x_q;
  logic             [        MbRowsW-1:0]              walk_y_q;
  logic                                                walk_done;
  logic                                                walk_rows_ready;
  logic                                                walk_go;
  logic                                                level_valid;
  logic                                                level_mask_bit;
  logic                                                byte_valid;
  logic             [           MbXW-1:0]              byte_x;
  logic             [           MbYW-1:0]              byte_y;
  gv_pre_map_t                                         mmap_byte;
  logic                                                mmap_room;
  logic                                                mmap_idle;
  logic                                                mmap_drain;

  localparam int unsigned PercentW = $bits(pic_q.cfg.floor_percentile);
  localparam int unsigned PercentHalfW = PercentW / 2;
  localparam int unsigned TargetPartW = MbAddrW + PercentHalfW;

  logic [TargetPartW-1:0] target_low_q;
  logic [TargetPartW-1:0] target_high_q;
  logic [    TargetW-1:0] target_q;
  logic [         BinW:0] scan_index_q;
  logic                   scan_sel_valid_q;
  logic [       BinW-1:0] scan_sel_bin_q;
  logic [    MbAddrW-1:0] scan_sel_count_q;
  logic                   scan_cum_valid_q;
  logic [       BinW-1:0] scan_cum_bin_q;
  logic [    MbAddrW-1:0] scan_cum_q;
  logic                   found_q;
  logic [       BinW-1:0] found_bin_q;
  logic                   scan_done_q;
  logic [      EdgeW-1:0] edge_value;
  logic [       SadW-1:0] new_floor;

  assign pic.ready = rst_n && (phase_q == PH_IDLE);
  assign pic_fire  = pic.valid && pic.ready;
  assign out_fire  = state_out_valid && state_out_ready;

  // picture phases
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q       <= PH_IDLE;
      walk_q        <= 1'b0;
      drain_count_q <= '0;
    end else begin
      case (phase_q)
        PH_IDLE: begin
          if (pic_fire) begin
            phase_q <= PH_RUN;
          end
        end
        PH_RUN: begin
          if (pic_end) begin
            phase_q <= PH_SETTLE;
          end
        end
        PH_SETTLE: begin
          if (settle_count_q == DrainW'(SettleCycles)) begin
            phase_q <= PH_WALK;
            walk_q  <= 1'b1;
          end
        end
        PH_WALK: begin
          if (walk_done || !map_on || empty_q) begin
            phase_q       <= PH_DRAIN;
            walk_q        <= 1'b0;
            drain_count_q <= '0;
          end
        end
        PH_DRAIN: begin
          drain_count_q <= drain_count_q + DrainW'(1);
          if (drain_count_q == DrainW'(DrainCycles)) begin
            phase_q <= PH_FLUSH;
          end
        end
        PH_FLUSH: begin
          if (roi_stopped && hist_stopped) begin
            phase_q <= analysed_q ? PH_SCAN : PH_OUT;
          end
        end
        PH_SCAN: begin
          if (scan_done_q) begin
            phase_q <= PH_OUT;
          end
        end
        PH_OUT: begin
          if (out_fire) begin
            phase_q <= PH_IDLE;
          end
        end
        default: phase_q <= PH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (phase_q != PH_SETTLE)) begin
      settle_count_q <= '0;
    end else begin
      settle_count_q <= settle_count_q + DrainW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pic_q      <= '0;
      state_q    <= '0;
      analysed_q <= 1'b0;
      history_q  <= 1'b0;
      pic_p_q    <= 1'b0;
    end else if (pic_fire) begin
      pic_q <= pic.pic;
      state_q <= state_in;
      analysed_q <= pic.pic.analysed;
      history_q <= pic.pic.analysed && pic.pic.mmap_hist && pic.pic.cfg.mmap_enable;
      pic_p_q <= (pic.pic.pic_type == PIC_P);
      // The P picture after an IDR picture that was not analysed is the first
      // compared with a reference of its geometry, so it starts from floor_max.
      // A floor of 0 would flag every MB as moving.
      if ((pic.pic.pic_type == PIC_IDR) && !pic.pic.analysed) begin
        state_q.noise_floor <= pic.pic.cfg.floor_max;
      end
    end else if (phase_q == PH_SCAN && scan_done_q) begin
      state_q.noise_floor  <= new_floor;
      state_q.prev_sad_sum <= sad_sum_q;
    end
  end

  // thresholds and level table
  gv_pre_thr u_thr (
      .clk             (clk),
      .rst_n           (rst_n),
      .pic_fire        (pic_fire),
      .start           (start_q),
      .floor_value     (state_q.noise_floor),
      .still_gain      (pic_q.cfg.still_gain),
      .motion_gain     (pic_q.cfg.motion_gain),
      .cold_gain       (pic_q.cfg.cold_gain),
      .level_gain      (pic_q.cfg.level_gain),
      .still_offset    (pic_q.cfg.still_offset),
      .motion_offset   (pic_q.cfg.motion_offset),
      .cold_offset     (pic_q.cfg.cold_offset),
      .level_offset    (pic_q.cfg.level_offset),
      .ready           (thresholds_ready),
      .table_ready     (table_ready),
      .still_threshold (still_threshold),
      .motion_threshold(motion_threshold),
      .cold_threshold  (cold_threshold),
      .level           (hist_look_level),
      .level_threshold (level_threshold)
  );

  // decision request
  always_ff @(posedge clk) begin
    if (!rst_n || flush.flush) begin
      wait_q   <= 1'b0;
      looked_q <= 1'b0;
    end else if (pa_sad_valid) begin
      wait_q   <= 1'b1;
      looked_q <= 1'b0;
    end else if (ans_fire) begin
      wait_q   <= 1'b0;
      looked_q <= 1'b0;
    end else begin
      looked_q <= wait_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pa_sad_valid) begin
      sad_q <= pa_sad;
      quad_q <= pa_quad_sad;
      x_q <= pa_rec.mb_x;
      y_q <= pa_rec.mb_y;
      left_moving_q <= last_moving_q && (pa_rec.mb_x != '0) &&
          (last_x_q == pa_rec.mb_x - 1'b1) && (last_y_q == pa_rec.mb_y);
    end
  end

  // Quadrant term, (Q * 16) >> 2 beside a moving MB to the left and
  // (Q * 13) >> 2 otherwise. It is ready a cycle after the request, one
  // cycle before the earliest answer.
  always_ff @(posedge clk) begin
    logic [QuadProductW-1:0] product;
    product = left_moving_q ? (QuadProductW'(quad_q) << 4) :
        (QuadProductW'(quad_q) << 3) + (QuadProductW'(quad_q) << 2) + QuadProductW'(quad_q);
    quad_term_q <= QuadTermW'(product >> 2);
  end

  // last answer taken, for the MB to its right
  always_ff @(posedge clk) begin
    if (!rst_n || pic_fire) begin
      last_moving_q <= 1'b0;
    end else if (ans_fire) begin
      last_moving_q <= ans_moving_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ans_fire) begin
      last_x_q <= x_q;
      last_y_q <= y_q;
    end
  end

  // with history both the motion and the level threshold must be passed,
  // without it the cold threshold alone
  assign mb_hist = history_q && !hist_look_bad;
  assign hist_moving = ((ThresholdW'(sad_q) > motion_threshold) &&
                        (ThresholdW'(sad_q) > ThresholdW'(level_threshold))) ||
      ((ThresholdW'(quad_term_q) > motion_threshold) &&
       (ThresholdW'(quad_term_q) > ThresholdW'(level_threshold)));
  assign cold_moving = (ThresholdW'(sad_q) > cold_threshold) ||
      (ThresholdW'(quad_term_q) > cold_threshold);
  assign moving_now = mb_hist ? hist_moving : cold_moving;

  always_ff @(posedge clk) begin
    if (!rst_n || flush.flush || ans_fire) begin
      ans_valid_q <= 1'b0;
    end else if (wait_q && looked_q && !ans_valid_q && (phase_q == PH_RUN) && analysed_q &&
                 thresholds_ready && (table_ready || !history_q) && look_hit) begin
      ans_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!ans_valid_q) begin
      ans_still_q  <= (ThresholdW'(sad_q) < still_threshold) && !moving_now;
      ans_moving_q <= moving_now;
      ans_roi_q    <= look_bit;
    end
  end

  assign pa_ans_valid = rst_n && ans_valid_q && !flush.flush;
  assign pa_still = ans_still_q;
  assign pa_moving = ans_moving_q;
  assign pa_roi = ans_roi_q;
  assign ans_fire = pa_ans_valid && pa_ans_ready;

  // row 1 addresses, loaded by the readers at their start
  assign roi_wide = (pic_q.mb_cols > MbXW'(RoiColsPerBeat));
  assign roi_row1 = pic_q.cfg.roi_base + (roi_wide ? AddrW'(RoiRowBits / 8) : AddrW'(AxiDataW / 8));
  assign hist_row1 = pic_q.mmap_prev_base +
      ((AddrW'(pic_q.mb_cols) + AddrW'(AxiStrbW - 1)) & ~AddrW'(AxiStrbW - 1));

  // row readers, level table and histogram, started from the registered
  // picture setup
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= pic_fire;
    end
  end

  // Rows are read one ahead of the highest row searched, and after an early
  // close one ahead of the row being walked.
  assign rows_stop  = (phase_q == PH_FLUSH);
  assign seen_valid = (phase_q == PH_WALK) || pa_sad_valid;
  assign seen_row   = (phase_q == PH_WALK) ? walk_y_q[MbYW-1:0] : pa_rec.mb_y;
  assign look_hit   = (!pic_q.cfg.roi_enable || roi_look_hit) && (!history_q || hist_look_hit);
  assign look_bit   = !pic_q.cfg.roi_enable || roi_look_bit;

  gv_pre_roi u_roi (
      .clk(clk),
      .rst_n(rst_n),
      .start(start_q),
      .enable(pic_q.cfg.roi_enable && analysed_q),
      .base(pic_q.cfg.roi_base),
      .base_next(roi_row1),
      .mb_cols(pic_q.mb_cols),
      .mb_rows(pic_q.mb_rows),
      .seen_valid(seen_valid),
      .seen_row(seen_row),
      .stop(rows_stop),
      .stopped(roi_stopped),
      .look_x(x_q),
      .look_y(y_q),
      .look_hit(roi_look_hit),
      .look_bit(roi_look_bit),
      .map_x(map_x),
      .map_y(map_y),
      .map_ready(roi_map_ready),
      .map_hit(roi_map_hit),
      .map_bit(roi_map_bit),
      .roi_rd(roi_rd)
  );

  gv_pre_hist u_hist (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start_q),
      .enable    (history_q),
      .base      (pic_q.mmap_prev_base),
      .base_next (hist_row1),
      .mb_cols   (pic_q.mb_cols),
      .mb_rows   (pic_q.mb_rows),
      .seen_valid(seen_valid),
      .seen_row  (seen_row),
      .stop      (rows_stop),
      .stopped   (hist_stopped),
      .look_x    (x_q),
      .look_y    (y_q),
      .look_hit  (hist_look_hit),
      .look_bad  (hist_look_bad),
      .look_level(hist_look_level),
      .map_x     (map_x),
      .map_y     (map_y),
      .map_ready (hist_map_ready),
      .map_hit   (hist_map_hit),
      .map_bad   (hist_map_bad),
      .map_level (hist_map_level),
      .hist_rd   (hist_rd)
  );

  // commit statistics
  assign commit_ok = commit.valid && (commit.commit.kind == COMMIT_OK) && (phase_q == PH_RUN) &&
      analysed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid_q   <= 1'b0;
      c_counted_q <= 1'b0;
    end else begin
      c_valid_q   <= commit_ok;
      c_counted_q <= commit_ok && !commit.commit.rec.filler && !commit.commit.rec.unanalysed;
    end
  end

  always_ff @(posedge clk) begin
    c_sad_q <= commit.commit.rec.zero_sad;
    c_best_q <= commit.commit.rec.best_sad;
    c_moving_roi_q <= commit.commit.rec.moving && commit.commit.rec.roi;
    c_bin_q        <= (commit.commit.rec.zero_sad[SadW-1:BinShift] >= (SadW - BinShift)'(HistBins - 1)) ?
        BinW'(HistBins - 1) : BinW'(commit.commit.rec.zero_sad >> BinShift);
  end

  // The histogram clears a cycle after the picture handshake, to keep that input
  // off its 960 resets. No MB is counted before the second cycle of a picture.
  always_ff @(posedge clk) begin
    if (!rst_n || start_q) begin
      hist_q      <= '0;
      committed_q <= '0;
    end else if (c_counted_q) begin
      for (int bin = 0; bin < HistBins; bin++) begin
        if (c_bin_q == BinW'(bin)) begin
          hist_q[bin] <= hist_q[bin] + MbAddrW'(1);
        end
      end
      committed_q <= committed_q + MbAddrW'(1);
    end
  end

  // The SAD sum adds in its low 20 bits and takes its upper bits plus one from
  // a register when they carry. That register lags the sum by a cycle, which
  // is harmless: after a carry or a clear the low bits hold less than one SAD,
  // so the next SAD cannot carry again at once.
  logic [SumLowW:0] sad_sum_low;
  logic [31-SumLowW:0] sad_sum_high_next;

  assign sad_sum_low = {1'b0, sad_sum_q[SumLowW-1:0]} + (SumLowW + 1)'(c_sad_q);

  always_ff @(posedge clk) begin
    sad_sum_high_next <= sad_sum_q[31:SumLowW] + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || pic_fire) begin
      sad_sum_q      <= '0;
      moving_count_q <= '0;
    end else if (c_counted_q) begin
      sad_sum_q <= {
        sad_sum_low[SumLowW] ? sad_sum_high_next : sad_sum_q[31:SumLowW], sad_sum_low[SumLowW-1:0]
      };
      moving_count_q <= moving_count_q + MbAddrW'(c_moving_roi_q);
    end
  end

  // wake event
  always_ff @(posedge clk) begin
    if (!rst_n || pic_fire) begin
      wake_armed_q <= 1'b0;
      woke_q       <= 1'b0;
      wake_q       <= 1'b0;
    end else begin
      wake_armed_q <= c_counted_q && c_moving_roi_q;
      wake_q       <= 1'b0;
      if (wake_armed_q && !woke_q && (pic_q.cfg.wake_threshold != '0) &&
          (moving_count_q == pic_q.cfg.wake_threshold)) begin
        wake_q <= 1'b1;
        woke_q <= 1'b1;
      end
    end
  end

  assign wake = rst_n && wake_q;
  assign wake_stream = pic_q.stream;

  // motion map
  assign map_on = analysed_q && pic_q.cfg.mmap_enable;
  assign mmap_drain = (phase_q == PH_DRAIN) && (drain_count_q == DrainW'(DrainCycles));

  always_ff @(posedge clk) begin
    commit_rec_moving_q <= commit.commit.rec.moving;
    commit_rec_roi_q    <= commit.commit.rec.roi;
    commit_skip_q       <= (commit.commit.mb_kind == MB_P_SKIP);
    commit_x_q          <= commit.commit.rec.mb_x;
    commit_y_q          <= commit.commit.rec.mb_y;
  end

  // The walk starts after the last committed MB. In a complete picture it
  // starts below the last row and writes nothing.
  assign walk_done = (walk_y_q == pic_q.mb_rows);
  assign walk_rows_ready = (!pic_q.cfg.roi_enable || roi_map_ready) && (!history_q || hist_map_ready);
  assign walk_go = (phase_q == PH_WALK) && map_on && !empty_q && !walk_done && walk_rows_ready &&
      mmap_room;

  // a picture that never started (no room in the ring) writes no map
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      empty_q <= 1'b0;
    end else if ((phase_q == PH_RUN) && pic_end) begin
      empty_q <= pic_empty;
    end else if (pic_fire) begin
      empty_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start_q) begin
      walk_x_q <= '0;
      walk_y_q <= '0;
    end else if (c_valid_q || walk_go) begin
      if (map_x == pic_q.mb_cols - MbXW'(1)) begin
        walk_x_q <= '0;
        walk_y_q <= MbRowsW'(map_y) + MbRowsW'(1);
      end else begin
        walk_x_q <= map_x + MbXW'(1);
        walk_y_q <= MbRowsW'(map_y);
      end
    end
  end

  // the map rows are looked up for the committed MB, or for the MB walked
  // the walk flag is a register of its own, which keeps the phase decode off
  // the map lookup behind these selects
  assign map_x = walk_q ? walk_x_q : commit_x_q;
  assign map_y = walk_q ? walk_y_q[MbYW-1:0] : commit_y_q;
  assign level_valid = (c_valid_q || walk_go) && pic_q.cfg.mmap_enable;
  assign level_mask_bit = !pic_q.cfg.roi_enable || roi_map_bit;

  gv_pre_level u_level (
      .clk       (clk),
      .rst_n     (rst_n),
      .hist      (history_q),
      .level_step(pic_q.cfg.level_step),
      .explain   (pic_q.cfg.explain),
      .in_valid  (level_valid),
      .in_fill   (walk_go || !c_counted_q),
      .in_skip   (walk_go ? pic_p_q : commit_skip_q),
      .in_x      (map_x),
      .in_y      (map_y),
      .in_sad    (c_sad_q),
      .in_best   (c_best_q),
      .in_moving (commit_rec_moving_q),
      .in_roi    (commit_rec_roi_q),
      .old_level (hist_map_level),
      .old_bad   (hist_map_bad),
      .mask_bit  (level_mask_bit),
      .out_valid (byte_valid),
      .out_x     (byte_x),
      .out_y     (byte_y),
      .out_byte  (mmap_byte)
  );

  gv_pre_mmap u_mmap (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (pic_fire),
      .base    (pic.pic.cfg.mmap_base),
      .mb_cols (pic.pic.mb_cols),
      .in_valid(byte_valid),
      .in_x    (byte_x),
      .in_y    (byte_y),
      .in_byte (mmap_byte),
      .drain   (mmap_drain),
      .room    (mmap_room),
      .idle    (mmap_idle),
      .mmap_wr (mmap_wr)
  );

  // floor target, count times percentile in two halves
  always_ff @(posedge clk) begin
    target_low_q <= TargetPartW'(committed_q) *
        TargetPartW'(pic_q.cfg.floor_percentile[PercentHalfW-1:0]);
    target_high_q <= TargetPartW'(committed_q) *
        TargetPartW'(pic_q.cfg.floor_percentile[PercentW-1:PercentHalfW]);
    target_q <= TargetW'(target_low_q) + (TargetW'(target_high_q) << PercentHalfW);
  end

  // histogram scan
  always_ff @(posedge clk) begin
    if (!rst_n || (phase_q != PH_SCAN)) begin
      scan_index_q     <= '0;
      scan_sel_valid_q <= 1'b0;
      scan_cum_valid_q <= 1'b0;
      scan_cum_q       <= '0;
      found_q          <= 1'b0;
      found_bin_q      <= '0;
      scan_done_q      <= 1'b0;
    end else begin
      scan_sel_valid_q <= !scan_index_q[BinW];
      if (!scan_index_q[BinW]) begin
        scan_index_q <= scan_index_q + (BinW + 1)'(1);
      end
      scan_cum_valid_q <= scan_sel_valid_q;
      if (scan_sel_valid_q) begin
        scan_cum_q <= scan_cum_q + scan_sel_count_q;
      end
      if (scan_cum_valid_q && !found_q && ((TargetW'(scan_cum_q) << BinShift) >= target_q)) begin
        found_q     <= 1'b1;
        found_bin_q <= scan_cum_bin_q;
      end
      scan_done_q <= scan_cum_valid_q && (scan_cum_bin_q == BinW'(HistBins - 1));
    end
  end

  always_ff @(posedge clk) begin
    scan_sel_bin_q   <= scan_index_q[BinW-1:0];
    scan_sel_count_q <= hist_q[scan_index_q[BinW-1:0]];
    scan_cum_bin_q   <= scan_sel_bin_q;
  end

  assign edge_value = (EdgeW'(found_bin_q) + EdgeW'(1)) << BinShift;

  always_comb begin
    new_floor = state_q.noise_floor;
    if (committed_q != '0) begin
      new_floor = (SadW'(edge_value) < pic_q.cfg.floor_max) ? SadW'(edge_value) :
          pic_q.cfg.floor_max;
    end
  end

  // results
  assign state_out_valid = rst_n && (phase_q == PH_OUT);
  assign state_out = state_q;
  assign moving_count = moving_count_q;
  assign pic_wake = woke_q;

  assign idle = (phase_q == PH_IDLE) && mmap_idle && !wait_q;

endmodule
