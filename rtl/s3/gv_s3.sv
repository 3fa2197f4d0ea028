module gv_s3
  import gv_pkg::*;
  import gv_dbf_pkg::*;
  import gv_s3_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
           gv_flush_if.dst                           flush,
           gv_commit_if.dst                          commit,
           gv_s2dec_if.dst                           s2_in,
           gv_fme_pred_if.reader                     pred,
           gv_srcbuf_rd_if.client                    src_rd,
    output logic                                     src_release,
    output logic                  [MbAddrW-1:0]      src_release_mb_addr,
           gv_rowbuf_rd_if.client                    row_rd,
           gv_nbr_rd_if.client                       nbr_rd,
    input  logic                                     recq_ready,
    output logic                                     recq_begin,
    output logic                  [MbAddrW-1:0]      recq_begin_addr,
    output logic                  [ EpochW-1:0]      recq_begin_epoch,
    output logic                                     recq_blk_valid,
    output logic                  [        1:0]      recq_blk_plane,
    output logic                  [        3:0]      recq_blk_pos,
    output logic                  [       15:0][7:0] recq_blk_pix,
    output logic                                     recq_end,
    output gv_dbf_mb_t                               recq_dbf,
           gv_mbsyn_if.src                           syn_out,
    output logic                                     idle
);

  // MB in the unit, whose record is kept whole although only its address,
  // position and QP are used at this level
  // verilator lint_off UNUSEDSIGNAL
  gv_mb_rec_t                                 mb_rec;
  // verilator lint_on UNUSEDSIGNAL
  logic                                       luma16;
  logic                                       i4;
  logic                                       pcm;
  logic                                       zero_residual;
  i16_mode_e                                  i16_mode;
  chroma_mode_e                               chroma_mode;
  logic                                       avail_left;
  logic                                       avail_above;
  logic                                       avail_corner;
  logic                                       avail_right;

  // fetch
  logic                                       fetch_start;
  logic                                       need_src;
  logic                                       need_pred;
  logic                                       pred_skip;
  logic                                       pred_buf;
  logic                                       pred_release;
  logic                                       src_done;
  logic                                       pred_done;
  logic                                       nbr_done;
  gv_nbr_t                                    nbr_above;
  gv_s3_above_t                               above;
  logic                                       src_we;
  logic                  [  RowIdxW-1:0]      src_row;
  row_t                                       src_data;
  logic                                       fetch_pred_we;
  logic                  [  RowIdxW-1:0]      fetch_pred_row;
  row_t                                       fetch_pred_data;

  // intra predictors
  logic                                       intra_start;
  logic                                       i16_busy;
  logic                                       i16_row_valid;
  logic                  [          3:0]      i16_row_idx;
  row_t                                       i16_row_pix;
  logic                                       chroma_busy;
  logic                                       chroma_row_valid;
  logic                  [          2:0]      chroma_row_idx;
  row_t                                       chroma_row_pix;
  logic                                       pred_we;
  logic                  [  RowIdxW-1:0]      pred_row;
  row_t                                       pred_data;

  // Intra4x4 loop
  logic                                       i4_start;
  logic                  [          3:0]      i4_sel;
  row_t                                       i4_src;
  logic                                       i4_valid;
  logic                                       i4_ready;
  logic                  [          3:0]      i4_idx;
  row_t                                       i4_blk_src;
  row_t                                       i4_blk_pred;
  logic                                       i4_busy;
  logic                  [         15:0]      i4_prev_flag;
  logic                  [         15:0][2:0] i4_rem_mode;
  logic                  [          3:0][3:0] i4_bottom;
  // the choice of each block is read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic                                       i4_pick_valid;
  logic                  [          3:0]      i4_pick_idx;
  logic                  [          3:0]      i4_pick_mode;
  // verilator lint_on UNUSEDSIGNAL

  // store selects
  logic                  [BlkCountW-1:0]      blk_sel;
  row_t                                       blk_src;
  row_t                                       blk_pred;
  logic                  [BlkCountW-1:0]      pcm_word;
  row_t                                       pcm_data;

  // transform and quantization
  logic                                       tq_in_valid;
  logic                                       tq_in_ready;
  gv_tq_pkg::gv_tq_blk_t                      tq_in_blk;
  logic                                       tq_lvl_valid;
  gv_tq_pkg::gv_tq_lvl_t                      tq_lvl;
  logic                                       tq_rec_valid;
  gv_tq_pkg::gv_tq_rec_t                      tq_rec;
  logic                                       tq_cbp_valid;
  gv_tq_pkg::gv_tq_cbp_t                      tq_cbp;
  logic                                       tq_idle;

  // residual path results
  logic                                       start_xform;
  logic                                       start_copy;
  logic                                       feed_busy;
  logic                                       feed_done;
  logic                  [          3:0]      cbp_luma;
  logic                  [          1:0]      cbp_chroma;
  logic                  [         15:0]      nz;
  gv_s3_right_tc_t                            right_tc;
  gv_s3_left_t                                left;
  logic                                       lvl_we;
  logic                  [    LvlBlkW:0]      lvl_waddr;
  logic                  [ LvlWordW-1:0]      lvl_wdata;
  logic                                       blk_valid;

  // syntax
  logic                                       syn_valid;
  logic                                       syn_bank;
  logic                                       fill_bank;
  logic                                       ctrl_idle;

  gv_s3_ctrl u_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (flush.flush),
      .epoch              (flush.epoch),
      .commit_ok          (commit.valid && (commit.commit.kind == COMMIT_OK)),
      .commit_qp          (commit.commit.rec.qp),
      .s2_valid           (s2_in.valid),
      .s2_ready           (s2_in.ready),
      .s2_rec             (s2_in.rec),
      .s2_dec             (s2_in.dec),
      .mb_rec             (mb_rec),
      .luma16             (luma16),
      .i4                 (i4),
      .pcm                (pcm),
      .zero_residual      (zero_residual),
      .i16_mode           (i16_mode),
      .chroma_mode        (chroma_mode),
      .avail_left         (avail_left),
      .avail_above        (avail_above),
      .avail_corner       (avail_corner),
      .avail_right        (avail_right),
      .fetch_start        (fetch_start),
      .need_src           (need_src),
      .need_pred          (need_pred),
      .pred_skip          (pred_skip),
      .pred_buf           (pred_buf),
      .pred_release       (pred_release),
      .src_done           (src_done),
      .pred_done          (pred_done),
      .nbr_done           (nbr_done),
      .nbr_above          (nbr_above),
      .intra_start        (intra_start),
      .intra_busy         (i16_busy || chroma_busy),
      .start_xform        (start_xform),
      .start_copy         (start_copy),
      .feed_busy          (feed_busy),
      .feed_done          (feed_done),
      .cbp_luma           (cbp_luma),
      .cbp_chroma         (cbp_chroma),
      .nz                 (nz),
      .right_tc           (right_tc),
      .i4_prev_flag       (i4_prev_flag),
      .i4_rem_mode        (i4_rem_mode),
      .i4_bottom          (i4_bottom),
      .recq_ready         (recq_ready),
      .recq_begin         (recq_begin),
      .recq_begin_addr    (recq_begin_addr),
      .recq_begin_epoch   (recq_begin_epoch),
      .recq_end           (recq_end),
      .recq_dbf           (recq_dbf),
      .src_release        (src_release),
      .src_release_mb_addr(src_release_mb_addr),
      .syn_valid          (syn_valid),
      .syn_ready          (syn_out.ready),
      .syn                (syn_out.syn),
      .syn_bank           (syn_bank),
      .fill_bank          (fill_bank),
      .idle               (ctrl_idle)
  );

  gv_s3_fetch u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (flush.flush),
      .start       (fetch_start),
      .mb_addr     (mb_rec.mb_addr),
      .mb_x        (mb_rec.mb_x),
      .mb_y        (mb_rec.mb_y),
      .need_src    (need_src),
      .need_pred   (need_pred),
      .pred_skip   (pred_skip),
      .pred_buf    (pred_buf),
      .pred_release(pred_release),
      .avail_above (avail_above),
      .avail_corner(avail_corner),
      .right_req   (avail_right),
      .src_rd      (src_rd),
      .pred        (pred),
      .row_rd      (row_rd),
      .nbr_rd      (nbr_rd),
      .src_we      (src_we),
      .src_row     (src_row),
      .src_data    (src_data),
      .pred_we     (fetch_pred_we),
      .pred_row    (fetch_pred_row),
      .pred_data   (fetch_pred_data),
      .above       (above),
      .nbr_above   (nbr_above),
      .src_done    (src_done),
      .pred_done   (pred_done),
      .nbr_done    (nbr_done)
  );

  gv_s3_i16 u_i16 (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (intra_start && luma16),
      .abort      (flush.flush),
      .mode       (i16_mode),
      .avail_left (avail_left),
      .avail_above(avail_above),
      .above      (above.above_luma),
      .corner     (above.corner_luma),
      .left       (left.luma),
      .row_valid  (i16_row_valid),
      .row_idx    (i16_row_idx),
      .row_pix    (i16_row_pix),
      .busy       (i16_busy)
  );

  gv_s3_chroma u_chroma (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (intra_start),
      .abort      (flush.flush),
      .mode       (chroma_mode),
      .avail_left (avail_left),
      .avail_above(avail_above),
      .above      (above.above_chroma),
      .corner_cb  (above.corner_cb),
      .corner_cr  (above.corner_cr),
      .left       (left.chroma),
      .row_valid  (chroma_row_valid),
      .row_idx    (chroma_row_idx),
      .row_pix    (chroma_row_pix),
      .busy       (chroma_busy)
  );

  // inter MBs write the prediction words, intra MBs the luma predictor rows
  assign pred_we   = fetch_pred_we || i16_row_valid;
  assign pred_row  = fetch_pred_we ? fetch_pred_row : {1'b0, i16_row_idx};
  assign pred_data = fetch_pred_we ? fetch_pred_data : i16_row_pix;

  gv_s3_store u_store (
      .clk        (clk),
      .src_we     (src_we),
      .src_row    (src_row),
      .src_data   (src_data),
      .pred_we    (pred_we),
      .pred_row   (pred_row),
      .pred_data  (pred_data),
      .chroma_we  (chroma_row_valid),
      .chroma_row (chroma_row_idx),
      .chroma_data(chroma_row_pix),
      .blk_sel    (blk_sel),
      .blk_src    (blk_src),
      .blk_pred   (blk_pred),
      .i4_sel     (i4_sel),
      .i4_src     (i4_src),
      .pcm_word   (pcm_word),
      .pcm_data   (pcm_data)
  );

  gv_s3_feed u_feed (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush.flush),
      .start_xform  (start_xform),
      .start_copy   (start_copy),
      .luma16       (luma16),
      .i4           (i4),
      .pcm          (pcm),
      .zero_residual(zero_residual),
      .qp           (mb_rec.qp),
      .bank         (fill_bank),
      .blk_sel      (blk_sel),
      .blk_src      (blk_src),
      .blk_pred     (blk_pred),
      .pcm_word     (pcm_word),
      .pcm_data     (pcm_data),
      .i4_valid     (i4_valid),
      .i4_ready     (i4_ready),
      .i4_idx       (i4_idx),
      .i4_src       (i4_blk_src),
      .i4_pred      (i4_blk_pred),
      .tq_in_valid  (tq_in_valid),
      .tq_in_ready  (tq_in_ready),
      .tq_in_blk    (tq_in_blk),
      .tq_lvl_valid (tq_lvl_valid),
      .tq_lvl       (tq_lvl),
      .tq_rec_valid (tq_rec_valid),
      .tq_rec       (tq_rec),
      .tq_cbp_valid (tq_cbp_valid),
      .tq_cbp       (tq_cbp),
      .lvl_we       (lvl_we),
      .lvl_waddr    (lvl_waddr),
      .lvl_wdata    (lvl_wdata),
      .blk_valid    (blk_valid),
      .blk_plane    (recq_blk_plane),
      .blk_pos      (recq_blk_pos),
      .blk_pix      (recq_blk_pix),
      .left         (left),
      .busy         (feed_busy),
      .done         (feed_done),
      .cbp_luma     (cbp_luma),
      .cbp_chroma   (cbp_chroma),
      .nz           (nz),
      .right_tc     (right_tc)
  );

  assign i4_start = start_xform && i4;

  gv_s3_i4 u_i4 (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (flush.flush),
      .start       (i4_start),
      .qp          (mb_rec.qp),
      .avail_left  (avail_left),
      .avail_above (avail_above),
      .avail_corner(avail_corner),
      .avail_right (avail_right),
      .above       (above.above_luma),
      .corner      (above.corner_luma),
      .above_right (above.right_luma),
      .left        (left.luma),
      .above_i4    (nbr_above.i4),
      .above_modes (nbr_above.i4_bottom),
      .src_sel     (i4_sel),
      .src_blk     (i4_src),
      .blk_valid   (i4_valid),
      .blk_ready   (i4_ready),
      .blk_idx     (i4_idx),
      .blk_src     (i4_blk_src),
      .blk_pred    (i4_blk_pred),
      .rec_valid   (tq_rec_valid),
      .rec_kind    (tq_rec.kind),
      .rec_idx     (tq_rec.idx),
      .rec_pix     (tq_rec.pix),
      .mb_end      (recq_end),
      .mb_i4       (i4),
      .busy        (i4_busy),
      .prev_flag   (i4_prev_flag),
      .rem_mode    (i4_rem_mode),
      .bottom_modes(i4_bottom),
      .pick_valid  (i4_pick_valid),
      .pick_idx    (i4_pick_idx),
      .pick_mode   (i4_pick_mode)
  );

  gv_tq u_tq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tq_in_valid),
      .in_ready (tq_in_ready),
      .in_blk   (tq_in_blk),
      .lvl_valid(tq_lvl_valid),
      .lvl      (tq_lvl),
      .rec_valid(tq_rec_valid),
      .rec      (tq_rec),
      .cbp_valid(tq_cbp_valid),
      .cbp      (tq_cbp),
      .idle     (tq_idle)
  );

  gv_s3_lvlbuf u_lvlbuf (
      .clk  (clk),
      .we   (lvl_we),
      .waddr(lvl_waddr),
      .wdata(lvl_wdata),
      .rbank(syn_bank),
      .raddr(syn_out.lvl_addr),
      .rdata(syn_out.lvl_data)
  );

  assign recq_blk_valid = rst_n && blk_valid && !flush.flush;
  assign syn_out.valid = rst_n && syn_valid;
  assign idle = ctrl_idle && !feed_busy && !i4_busy && tq_idle;

endmodule
