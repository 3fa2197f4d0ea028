module gv_s3_ctrl
  import gv_pkg::*;
  import gv_dbf_pkg::*;
  import gv_s3_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               flush,
    input  logic            [ EpochW-1:0]      epoch,
    // QP of each committed MB
    input  logic                               commit_ok,
    input  logic            [    QpW-1:0]      commit_qp,
    // decisions from S2
    input  logic                               s2_valid,
    output logic                               s2_ready,
    input  gv_mb_rec_t                         s2_rec,
    input  gv_s2_dec_t                         s2_dec,
    // MB in the unit
    output gv_mb_rec_t                         mb_rec,
    output logic                               luma16,
    output logic                               i4,
    output logic                               pcm,
    output logic                               zero_residual,
    output i16_mode_e                          i16_mode,
    output chroma_mode_e                       chroma_mode,
    output logic                               avail_left,
    output logic                               avail_above,
    output logic                               avail_corner,
    output logic                               avail_right,
    // fetch
    output logic                               fetch_start,
    output logic                               need_src,
    output logic                               need_pred,
    output logic                               pred_skip,
    output logic                               pred_buf,
    output logic                               pred_release,
    input  logic                               src_done,
    input  logic                               pred_done,
    input  logic                               nbr_done,
    input  gv_nbr_t                            nbr_above,
    // intra predictors
    output logic                               intra_start,
    input  logic                               intra_busy,
    // residual and reconstruction
    output logic                               start_xform,
    output logic                               start_copy,
    input  logic                               feed_busy,
    input  logic                               feed_done,
    input  logic            [        3:0]      cbp_luma,
    input  logic            [        1:0]      cbp_chroma,
    input  logic            [       15:0]      nz,
    input  gv_s3_right_tc_t                    right_tc,
    // Intra4x4 modes
    input  logic            [       15:0]      i4_prev_flag,
    input  logic            [       15:0][2:0] i4_rem_mode,
    input  logic            [        3:0][3:0] i4_bottom,
    // reconstruction queue
    input  logic                               recq_ready,
    output logic                               recq_begin,
    output logic            [MbAddrW-1:0]      recq_begin_addr,
    output logic            [ EpochW-1:0]      recq_begin_epoch,
    output logic                               recq_end,
    output gv_dbf_mb_t                         recq_dbf,
    output logic                               src_release,
    output logic            [MbAddrW-1:0]      src_release_mb_addr,
    // syntax to the CAVLC coder
    output logic                               syn_valid,
    input  logic                               syn_ready,
    output gv_mb_syntax_t                      syn,
    output logic                               syn_bank,
    output logic                               fill_bank,
    output logic                               idle
);

  typedef enum logic [2:0] {
    S_IDLE,
    S_BEGIN,
    S_LOAD,
    S_FEED,
    S_END,
    S_OFFER,
    S_DRAIN
  } state_e;

  state_e                     state;
  // the MB kind is kept in a register of its own
  // verilator lint_off UNUSEDSIGNAL
  gv_s2_dec_t                 dec;
  // verilator lint_on UNUSEDSIGNAL
  mb_kind_e                   kind;
  logic                       accept;
  logic                       current;
  logic                       first_mb;
  logic            [MbXW-1:0] slice_x;
  logic            [MbYW-1:0] slice_y;
  logic            [MbXW-1:0] start_x;
  logic            [MbYW-1:0] start_y;
  logic            [MbYW-1:0] above_y;
  logic                       above_in_slice;
  logic                       corner_in_slice;
  logic            [ QpW-1:0] qp_pred;
  logic            [ QpW-1:0] qp_last;
  logic            [ QpW-1:0] qp_committed;
  logic                       intra_started;
  logic                       loads_done;
  logic                       intra_done;
  logic                       feed_ready;
  logic                       offer;
  gv_s3_right_tc_t            left_tc;
  gv_mb_syntax_t              syn_next;
  gv_dbf_mb_t                 dbf_next;
  logic            [ QpW-1:0] qp_mb;

  assign s2_ready = rst_n && (state == S_IDLE) && !flush;
  assign accept = s2_valid && s2_ready;
  assign current = (s2_rec.epoch == epoch);

  // availability against the position of the slice's first MB
  assign first_mb = (s2_rec.mb_addr == s2_rec.slice_first_mb);
  assign start_x = first_mb ? s2_rec.mb_x : slice_x;
  assign start_y = first_mb ? s2_rec.mb_y : slice_y;
  assign above_y = s2_rec.mb_y - 1'b1;
  assign above_in_slice = (s2_rec.mb_y != '0) &&
                          ((above_y > start_y) || (above_y == start_y && s2_rec.mb_x >= start_x));
  assign corner_in_slice = (s2_rec.mb_y != '0) && (s2_rec.mb_x != '0) &&
                           ((above_y > start_y) ||
                            (above_y == start_y && s2_rec.mb_x - 1'b1 >= start_x));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slice_x <= '0;
      slice_y <= '0;
    end else if (accept && current && first_mb) begin
      slice_x <= s2_rec.mb_x;
      slice_y <= s2_rec.mb_y;
    end
  end

  // MB registers; C is requested for Intra4x4 only
  always_ff @(posedge clk) begin
    if (accept) begin
      mb_rec       <= s2_rec;
      dec          <= s2_dec;
      avail_left   <= (s2_rec.mb_x != '0) && !first_mb;
      avail_above  <= above_in_slice;
      avail_corner <= corner_in_slice;
      avail_right  <= s2_dec.c_avail && (s2_dec.kind == MB_I4);
      qp_pred      <= first_mb ? s2_rec.qp : qp_last;
      unique case (s2_dec.kind)
        MB_P_SKIP, MB_P_L0, MB_I4, MB_I_PCM: kind <= s2_dec.kind;
        default: kind <= MB_I16;
      endcase
    end
  end

  assign luma16 = (kind == MB_I16);
  assign i4 = (kind == MB_I4);
  assign pcm = (kind == MB_I_PCM);
  assign zero_residual = luma16 && mb_rec.filler;
  assign i16_mode = mb_rec.filler ? I16_DC : i16_mode_e'(dec.i16_mode);
  assign chroma_mode = mb_rec.filler ? CHROMA_DC : chroma_mode_e'(dec.chroma_mode);

  assign need_src = (kind != MB_P_SKIP);
  assign need_pred = (kind == MB_P_SKIP || kind == MB_P_L0) && dec.pred_valid;
  assign pred_skip = (kind == MB_P_SKIP);
  assign pred_buf = dec.buf_id;
  assign pred_release = dec.pred_valid;

  // sequence of one MB
  assign recq_begin = rst_n && (state == S_BEGIN) && recq_ready && !flush;
  assign recq_begin_addr = mb_rec.mb_addr;
  assign recq_begin_epoch = mb_rec.epoch;
  assign fetch_start = recq_begin;

  assign loads_done = src_done && pred_done && nbr_done;
  assign intra_start = rst_n && (state == S_LOAD) && (luma16 || i4) && nbr_done &&
      !intra_started && !flush;
  assign intra_done = !(luma16 || i4) || (intra_started && !intra_busy);
  assign feed_ready = (state == S_LOAD) && loads_done && intra_done;
  assign start_xform = rst_n && feed_ready && !pcm && (kind != MB_P_SKIP) && !flush;
  assign start_copy = rst_n && feed_ready && (pcm || kind == MB_P_SKIP) && !flush;

  assign recq_end = rst_n && (state == S_END) && !flush;
  assign src_release = recq_end;
  assign src_release_mb_addr = mb_rec.mb_addr;

  assign offer = (state == S_OFFER) && (!syn_valid || syn_ready) && !flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= S_IDLE;
      intra_started <= 1'b0;
    end else if (flush && state != S_IDLE) begin
      state <= (feed_busy || state == S_DRAIN) ? S_DRAIN : S_IDLE;
    end else begin
      unique case (state)
        S_IDLE: begin
          if (accept && current) begin
            state <= S_BEGIN;
          end
        end
        S_BEGIN: begin
          intra_started <= 1'b0;
          if (recq_begin) begin
            state <= S_LOAD;
          end
        end
        S_LOAD: begin
          if (intra_start) begin
            intra_started <= 1'b1;
          end
          if (start_xform || start_copy) begin
            state <= S_FEED;
          end
        end
        S_FEED: begin
          if (feed_done) begin
            state <= S_END;
          end
        end
        S_END: begin
          state <= S_OFFER;
        end
        S_OFFER: begin
          if (offer) begin
            state <= S_IDLE;
          end
        end
        default: begin
          if (!feed_busy) begin
            state <= S_IDLE;
          end
        end
      endcase
    end
  end

  // the deblocking record leaves from a register, loaded when the residual
  // path reports the MB done and every input of the builder is final
  always_ff @(posedge clk) begin
    if (state == S_FEED && feed_done) begin
      recq_dbf <= dbf_next;
    end
  end

  // QP of the previous MB. A flush drops the MBs after the last commit, so
  // the next MB, which is the first of its slice or an I_PCM replay, follows
  // the last committed MB and takes its QP from the commit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qp_committed <= '0;
    end else if (commit_ok) begin
      qp_committed <= commit_qp;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qp_last <= '0;
    end else if (flush) begin
      qp_last <= commit_ok ? commit_qp : qp_committed;
    end else if (recq_end) begin
      qp_last <= qp_mb;
    end
  end

  gv_s3_syntax u_syntax (
      .rec        (mb_rec),
      .mv_x_in    (dec.mv_x),
      .mv_y_in    (dec.mv_y),
      .mvp_x      (dec.mvp_x),
      .mvp_y      (dec.mvp_y),
      .skip_x     (dec.skip_mv_x),
      .skip_y     (dec.skip_mv_y),
      .kind       (kind),
      .i16_mode   (i16_mode),
      .chroma_mode(chroma_mode),
      .i4_prev    (i4_prev_flag),
      .i4_rem     (i4_rem_mode),
      .i4_bottom  (i4_bottom),
      .cbp_luma   (cbp_luma),
      .cbp_chroma (cbp_chroma),
      .nz         (nz),
      .avail_left (avail_left),
      .avail_above(avail_above),
      .nbr_above  (nbr_above),
      .left_tc    (left_tc),
      .qp_pred    (qp_pred),
      .syn        (syn_next),
      .dbf        (dbf_next),
      .qp_mb      (qp_mb)
  );

  // syntax offer, after which the other bank is written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      syn_valid <= 1'b0;
      syn_bank  <= 1'b0;
      fill_bank <= 1'b0;
    end else if (offer) begin
      syn_valid <= 1'b1;
      syn_bank  <= fill_bank;
      fill_bank <= !fill_bank;
    end else if (syn_ready) begin
      syn_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (offer) begin
      syn     <= syn_next;
      left_tc <= right_tc;
    end
  end

  assign idle = (state == S_IDLE) && !syn_valid;

endmodule
