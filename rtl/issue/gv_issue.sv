module gv_issue
  import gv_pkg::*;
  import gv_ime_pkg::*;
  import gv_fme_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             run_start,
    // the shared picture record, of which only the type, stream and size are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gv_pic_t                          run_pic,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [MbAddrW-1:0] run_mb_addr,
    input  logic               [   MbXW-1:0] run_mb_x,
    input  logic               [   MbYW-1:0] run_mb_y,
    input  logic                             run_first_in_slice,
    input  logic                             run_force_pcm,
    input  logic                             run_window,
    input  logic                             run_stop,
           gv_flush_if.dst                   flush,
           gv_commit_if.dst                  commit,
           gv_rowqp_if.stage                 row_qp,
           gv_nbr_rd_if.client               nbr_rd,
    output logic                             s1_adv_valid,
    input  logic                             s1_adv_ready,
    input  logic                             src_next_ready,
    input  logic                             src_bad,
    input  logic                             s1_bad,
           gv_mb_if.src                      s1_mb,
    output gv_ime_ctx_t                      s1_ctx,
           gv_mb_if.dst                      ime_out,
    input  gv_ime_res_t                      ime_res,
    output logic                             s2_adv_valid,
    input  logic                             s2_adv_ready,
    input  logic                             s2_bad,
    output logic                             s2_release,
           gv_mb_if.src                      s2_mb,
    output gv_ime_res_t                      s2_ime_res,
    output gv_fme_ctx_t                      s2_ctx,
    output logic                             idle
);

  // MBs between the S1 and S2 handshakes: one in the search and two in its
  // output buffer
  localparam int unsigned CtxDepth = 4;
  // signed addresses, wide enough for an MB address minus a row
  localparam int unsigned SAddrW = MbAddrW + 2;

  typedef enum logic [2:0] {
    IS_IDLE,
    IS_WAIT,
    IS_READ,
    IS_LAST,
    IS_HOLD,
    IS_ADV,
    IS_SRC,
    IS_OFFER
  } issue_state_e;

  // neighbour slots, in read order
  localparam int unsigned NbD = 0;
  localparam int unsigned NbB = 1;
  localparam int unsigned NbC = 2;
  localparam int unsigned NumNb = 3;

  issue_state_e               state;

  // run
  pic_type_e                  pic_type_q;
  stream_e                    stream_q;
  logic         [   MbXW-1:0] mb_cols_q;
  logic         [MbRowsW-1:0] mb_rows_q;
  logic                       window_q;
  logic                       first_in_slice_q;
  logic                       force_pcm_q;
  logic                       run_first_q;
  logic         [MbAddrW-1:0] slice_first_q;

  // next MB to issue, and c_addr_q = its address minus mb_cols plus 1
  logic         [MbAddrW-1:0] cur_addr_q;
  logic         [   MbXW-1:0] cur_x_q;
  logic         [   MbYW-1:0] cur_y_q;
  logic signed  [ SAddrW-1:0] c_addr_q;
  logic                       c_load_q;

  // first MB of the row of the next MB to issue
  logic         [MbAddrW-1:0] row_start_q;

  // next MB to commit
  logic         [MbAddrW-1:0] com_addr_q;

  // record being issued
  gv_mb_rec_t                 rec_q;
  ime_mode_e                  mode_q;
  gv_ime_nbr_t                nb_d_q;
  gv_ime_nbr_t                nb_b_q;
  gv_ime_nbr_t                nb_c_q;
  logic         [  NumNb-1:0] read_mask_q;
  logic                       rd_pend_q;
  logic         [        1:0] rd_slot_q;

  // window advance of S1
  logic                       s1_adv_q;
  logic                       s1_banked_q;
  logic                       s1_bank_ok_q;

  logic                       stop;
  logic                       last_col;
  logic                       last_mb;
  logic                       interlock_ok;
  logic                       interlock_q;
  logic                       settled_q;
  logic                       replay_report;
  logic                       above_ok;
  logic signed  [ SAddrW-1:0] slice_lead;
  logic                       avail_b_q;
  logic                       avail_c_q;
  logic                       avail_d_q;
  logic                       fresh;
  logic         [  NumNb-1:0] read_mask;
  logic         [  NumNb-1:0] read_pick;
  logic                       prepare;
  logic                       s1_fire;
  logic                       s1_adv_fire;
  logic                       s1_adv_used;
  logic                       hold_go;
  logic                       ctx_room;
  logic         [    QpW-1:0] row_qp_value;
  logic                       row_qp_valid;
  logic                       qp_busy;
  logic                       s2_busy;
  gv_mb_rec_t                 rec_next;
  ime_mode_e                  mode_next;
  logic                       pic_start;
  logic                       row_filler;
  logic                       s1_needs;
  gv_mb_rec_t                 s1_rec;

  function automatic gv_ime_nbr_t masked(input logic avail, input gv_ime_nbr_t data);
    gv_ime_nbr_t result;
    result = avail ? data : '0;
    result.avail = avail;
    return result;
  endfunction

  assign stop = flush.flush || run_stop;
  assign last_col = (cur_x_q == mb_cols_q - 1'b1);
  assign last_mb = last_col && (MbRowsW'(cur_y_q) == mb_rows_q - 1'b1);

  // interlock: MB j waits for MB j - mb_cols + 1 to commit
  assign interlock_ok = c_addr_q < $signed({2'b00, com_addr_q});

  // availability of B, C and D (addresses c - 1, c and c - 2)
  assign above_ok = (cur_y_q != '0);
  assign slice_lead = c_addr_q - $signed({2'b00, slice_first_q});

  // the comparisons are registered and used once the position has been
  // stable in IS_WAIT for a cycle; a late interlock result is only ever
  // too strict, because the commit pointer moves back only at a replay report
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled_q   <= 1'b0;
      interlock_q <= 1'b0;
      avail_b_q   <= 1'b0;
      avail_c_q   <= 1'b0;
      avail_d_q   <= 1'b0;
    end else begin
      settled_q   <= (state == IS_WAIT) && !c_load_q && !stop && !run_start && !replay_report;
      interlock_q <= interlock_ok;
      avail_b_q   <= above_ok && (slice_lead > 0);
      avail_c_q   <= above_ok && !last_col && (slice_lead >= 0);
      avail_d_q   <= above_ok && (cur_x_q != '0) && (slice_lead > 1);
    end
  end

  // inside a row B and D are the previous MB's C and B; a run start or a
  // row start reads them from the store
  assign fresh = run_first_q || (cur_x_q == '0);
  assign read_mask[NbD] = fresh && avail_d_q;
  assign read_mask[NbB] = fresh && avail_b_q;
  assign read_mask[NbC] = avail_c_q;
  assign read_pick = read_mask_q & ~(read_mask_q - 1'b1);

  assign replay_report = commit.valid &&
      ((commit.commit.kind == COMMIT_REPLAY_CAP) || (commit.commit.kind == COMMIT_REPLAY_PCM));
  assign prepare = (state == IS_WAIT) && settled_q && interlock_q && row_qp_valid && !stop &&
      !run_start;

  // record
  always_comb begin
    rec_next = '0;
    rec_next.mb_addr = cur_addr_q;
    rec_next.mb_x = cur_x_q;
    rec_next.mb_y = cur_y_q;
    rec_next.slice_first_mb = slice_first_q;
    rec_next.qp = row_qp_value;
    rec_next.pic_type = pic_type_q;
    rec_next.stream = stream_q;
    rec_next.first_in_slice = run_first_q && first_in_slice_q;
    rec_next.force_pcm = run_first_q && force_pcm_q;
    rec_next.filler = row_filler && !rec_next.force_pcm;
    rec_next.epoch = flush.epoch;

    // a forced I_PCM MB is searched at the zero vector only, so that it keeps
    // the SAD and flags of pre-analysis
    if (pic_type_q == PIC_P) begin
      mode_next = rec_next.force_pcm ? IME_ZERO_ONLY : IME_SEARCH;
    end else if ((pic_type_q == PIC_IDR) && window_q) begin
      mode_next = IME_ZERO_ONLY;
    end else begin
      mode_next = IME_BYPASS;
    end
  end

  // neighbour reads
  assign nbr_rd.req_valid = rst_n && (state == IS_READ) && !stop;
  always_comb begin
    if (read_pick[NbD]) begin
      nbr_rd.req_mb_x = cur_x_q - 1'b1;
    end else if (read_pick[NbB]) begin
      nbr_rd.req_mb_x = cur_x_q;
    end else begin
      nbr_rd.req_mb_x = cur_x_q + 1'b1;
    end
  end

  // S1 handshakes
  assign s1_adv_valid = rst_n && s1_adv_q;
  assign s1_adv_fire = s1_adv_valid && s1_adv_ready;
  assign s1_mb.valid = rst_n && (state == IS_OFFER) && !stop && !run_start;
  assign s1_mb.rec = s1_rec;
  assign s1_ctx = '{mode: mode_q, above: nb_b_q, above_right: nb_c_q, above_left: nb_d_q};
  assign s1_fire = s1_mb.valid && s1_mb.ready;

  // the search unit is idle and the context queue has room; an advance left
  // pending from an earlier run and completing now counts as this MB's
  assign hold_go = (state == IS_HOLD) && s1_mb.ready && ctx_room && (window_q || !s1_adv_q);
  assign s1_adv_used = s1_adv_fire && ((hold_go && window_q) || (state == IS_ADV));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IS_IDLE;
      pic_type_q <= PIC_NONE;
      stream_q <= STREAM_MAIN;
      mb_cols_q <= '0;
      mb_rows_q <= '0;
      window_q <= 1'b0;
      first_in_slice_q <= 1'b0;
      force_pcm_q <= 1'b0;
      run_first_q <= 1'b0;
      slice_first_q <= '0;
      cur_addr_q <= '0;
      cur_x_q <= '0;
      cur_y_q <= '0;
      c_addr_q <= '0;
      c_load_q <= 1'b0;
      row_start_q <= '0;
      read_mask_q <= '0;
      rd_pend_q <= 1'b0;
      rd_slot_q <= '0;
    end else begin
      rd_pend_q <= 1'b0;

      // worked out from the latched run fields, to keep the subtraction off
      // the run inputs
      if (c_load_q) begin
        c_load_q <= 1'b0;
        c_addr_q <= $signed(
            {2'b00, cur_addr_q}
        ) - $signed(
            {{(SAddrW - MbXW) {1'b0}}, mb_cols_q}
        ) + 1'b1;
        row_start_q <= cur_addr_q - MbAddrW'(cur_x_q);
      end

      case (state)
        IS_WAIT: begin
          if (prepare) begin
            read_mask_q <= read_mask;
            state <= (read_mask != '0) ? IS_READ : IS_HOLD;
          end
        end
        IS_READ: begin
          rd_pend_q   <= 1'b1;
          rd_slot_q   <= read_pick[NbD] ? 2'(NbD) : read_pick[NbB] ? 2'(NbB) : 2'(NbC);
          read_mask_q <= read_mask_q & ~read_pick;
          if ((read_mask_q & ~read_pick) == '0) begin
            state <= IS_LAST;
          end
        end
        IS_LAST: begin
          state <= IS_HOLD;
        end
        IS_HOLD: begin
          if (hold_go) begin
            if (window_q && !s1_banked_q && !s1_adv_fire) begin
              state <= IS_ADV;
            end else begin
              state <= src_next_ready ? IS_OFFER : IS_SRC;
            end
          end
        end
        IS_ADV: begin
          if (s1_adv_fire) begin
            state <= src_next_ready ? IS_OFFER : IS_SRC;
          end
        end
        IS_SRC: begin
          if (src_next_ready) begin
            state <= IS_OFFER;
          end
        end
        IS_OFFER: begin
          if (s1_fire) begin
            run_first_q <= 1'b0;
            cur_addr_q <= cur_addr_q + 1'b1;
            c_addr_q <= c_addr_q + 1'b1;
            if (last_col) begin
              cur_x_q <= '0;
              cur_y_q <= cur_y_q + 1'b1;
              row_start_q <= row_start_q + MbAddrW'(mb_cols_q);
            end else begin
              cur_x_q <= cur_x_q + 1'b1;
            end
            state <= last_mb ? IS_IDLE : IS_WAIT;
          end
        end
        default: begin
        end
      endcase

      if (stop) begin
        state <= IS_IDLE;
      end

      // a flush pulse in the same cycle does not cancel the start
      if (run_start) begin
        state <= IS_WAIT;
        pic_type_q <= run_pic.pic_type;
        stream_q <= run_pic.stream;
        mb_cols_q <= run_pic.mb_cols;
        mb_rows_q <= run_pic.mb_rows;
        window_q <= run_window;
        first_in_slice_q <= run_first_in_slice;
        force_pcm_q <= run_force_pcm;
        run_first_q <= 1'b1;
        if (run_first_in_slice) begin
          slice_first_q <= run_mb_addr;
        end
        cur_addr_q <= run_mb_addr;
        cur_x_q <= run_mb_x;
        cur_y_q <= run_mb_y;
        c_load_q <= 1'b1;
      end
    end
  end

  // record and neighbours
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_q  <= '0;
      mode_q <= IME_BYPASS;
      nb_d_q <= '0;
      nb_b_q <= '0;
      nb_c_q <= '0;
    end else if (prepare) begin
      rec_q  <= rec_next;
      mode_q <= mode_next;
      nb_d_q <= masked(avail_d_q, fresh ? '0 : nb_b_q);
      nb_b_q <= masked(avail_b_q, fresh ? '0 : nb_c_q);
      nb_c_q <= masked(avail_c_q, '0);
    end else if (rd_pend_q) begin
      case (rd_slot_q)
        2'(NbD): nb_d_q <= '{nb_d_q.avail, nbr_rd.rsp.inter, nbr_rd.rsp.mv_x, nbr_rd.rsp.mv_y};
        2'(NbB): nb_b_q <= '{nb_b_q.avail, nbr_rd.rsp.inter, nbr_rd.rsp.mv_x, nbr_rd.rsp.mv_y};
        default: nb_c_q <= '{nb_c_q.avail, nbr_rd.rsp.inter, nbr_rd.rsp.mv_x, nbr_rd.rsp.mv_y};
      endcase
    end
  end

  // commit pointer: an OK report of the expected MB moves it on, a replay
  // report moves it back to the replayed MB
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      com_addr_q <= '0;
    end else begin
      if (commit.valid) begin
        case (commit.commit.kind)
          COMMIT_OK: begin
            if (commit.commit.rec.mb_addr == com_addr_q) begin
              com_addr_q <= com_addr_q + 1'b1;
            end
          end
          COMMIT_REPLAY_CAP, COMMIT_REPLAY_PCM: begin
            com_addr_q <= commit.commit.rec.mb_addr;
          end
          default: begin
          end
        endcase
      end
      if (run_start) begin
        com_addr_q <= run_mb_addr;
      end
    end
  end

  // a pending advance cannot be withdrawn, so a flush leaves it in place. One
  // that completes before the MB after a start is ready for it is kept for
  // that MB, and a run without a window waits for it before its first MB
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_adv_q <= 1'b0;
      s1_banked_q <= 1'b0;
      s1_bank_ok_q <= 1'b0;
    end else begin
      if (s1_adv_fire) begin
        s1_adv_q <= 1'b0;
        if (!s1_adv_used && s1_bank_ok_q && !stop && !run_start) begin
          s1_banked_q <= 1'b1;
        end
      end else if (hold_go && window_q && !s1_banked_q && !stop && !run_start) begin
        s1_adv_q <= 1'b1;
      end

      if (hold_go && window_q && s1_banked_q) begin
        s1_banked_q <= 1'b0;
      end

      if (flush.flush) begin
        s1_bank_ok_q <= 1'b0;
      end

      if (run_start) begin
        s1_banked_q  <= 1'b0;
        s1_bank_ok_q <= run_window;
      end
    end
  end

  // an MB whose source or S1 window holds failed data is a filler, and so is
  // the rest of its row. A forced I_PCM MB codes its source as it is and
  // stays one, but still marks the row.
  assign pic_start = run_start && (run_mb_addr == '0) && !run_force_pcm;
  assign s1_needs  = src_bad || (window_q && s1_bad);

  always_comb begin
    s1_rec = rec_q;
    s1_rec.filler = rec_q.filler || (!rec_q.force_pcm && s1_needs);
  end

  gv_issue_fill u_s1_fill (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (pic_start),
      .look_x (cur_x_q),
      .look_y (cur_y_q),
      .covered(row_filler),
      .mark   (s1_fire && s1_needs),
      .mark_x (rec_q.mb_x),
      .mark_y (rec_q.mb_y)
  );

  gv_issue_qp u_qp (
      .clk        (clk),
      .rst_n      (rst_n),
      .restart    (run_start || flush.flush),
      .hold       (c_load_q || replay_report),
      .active     ((state != IS_IDLE) && !stop),
      .mb_cols    (mb_cols_q),
      .mb_rows    (mb_rows_q),
      .row        (cur_y_q),
      .row_start  (row_start_q),
      .row_done   (s1_fire && last_col),
      .commit_addr(com_addr_q),
      .qp         (row_qp_value),
      .qp_valid   (row_qp_valid),
      .busy       (qp_busy),
      .row_qp     (row_qp)
  );

  gv_issue_s2 #(
      .CtxDepth(CtxDepth)
  ) u_s2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush.flush),
      .run_start   (run_start),
      .run_window  (run_window),
      .pic_start   (pic_start),
      .ctx_push    (s1_fire),
      .ctx_in      ('{above: nb_b_q, above_right: nb_c_q, above_left: nb_d_q}),
      .ctx_room    (ctx_room),
      .ime_out     (ime_out),
      .ime_res     (ime_res),
      .s2_adv_valid(s2_adv_valid),
      .s2_adv_ready(s2_adv_ready),
      .s2_bad      (s2_bad),
      .s2_release  (s2_release),
      .s2_mb       (s2_mb),
      .s2_ime_res  (s2_ime_res),
      .s2_ctx      (s2_ctx),
      .busy        (s2_busy)
  );

  assign idle = (state == IS_IDLE) && !s1_adv_q && !s2_busy && !qp_busy;

endmodule
