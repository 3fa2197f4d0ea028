module gv_buf
  import gv_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      run_start,
    input  gv_pic_t                                   run_pic,
    input  logic                   [MbAddrW-1:0]      run_mb_addr,
           gv_flush_if.dst                            flush,
           gv_commit_if.dst                           commit,
           gv_rd_if.client                            rd,
    output logic                                      src_next_ready,
    input  logic                                      ime_take,
           gv_src_rd_if.buffer                        ime_src,
    input  logic                                      fme_take,
           gv_src_rd_if.buffer                        fme_src,
           gv_srcbuf_rd_if.buffer                     intra_src,
           gv_srcbuf_rd_if.buffer                     s3_src,
    input  logic                                      s3_release,
    input  logic                   [MbAddrW-1:0]      s3_release_mb_addr,
    output logic                                      src_bad,
           gv_rowbuf_rd_if.buffer                     intra_row,
           gv_rowbuf_rd_if.buffer                     s3_row,
    output logic                                      recq_ready,
    input  logic                                      recq_begin,
    input  logic                   [MbAddrW-1:0]      recq_begin_addr,
    input  logic                   [ EpochW-1:0]      recq_begin_epoch,
    input  logic                                      recq_blk_valid,
    input  logic                   [        1:0]      recq_blk_plane,
    input  logic                   [        3:0]      recq_blk_pos,
    input  logic                   [       15:0][7:0] recq_blk_pix,
    input  logic                                      recq_end,
    input  gv_dbf_pkg::gv_dbf_mb_t                    recq_dbf,
    input  logic                                      close_fill,
           gv_dbf_in_if.src                           dbf,
    output logic                                      idle
);

  logic src_idle;
  logic recq_idle;
  logic row_wr_valid;
  logic [MbXW-1:0] row_wr_mb_x;
  logic [MbYW-1:0] row_wr_mb_y;
  logic [15:0][7:0] row_wr_luma;
  logic [15:0][7:0] row_wr_chroma;

  gv_srcbuf u_srcbuf (
      .clk               (clk),
      .rst_n             (rst_n),
      .run_start         (run_start),
      .run_pic           (run_pic),
      .run_mb_addr       (run_mb_addr),
      .flush             (flush),
      .rd                (rd),
      .src_next_ready    (src_next_ready),
      .ime_take          (ime_take),
      .ime_src           (ime_src),
      .fme_take          (fme_take),
      .fme_src           (fme_src),
      .intra_rd          (intra_src),
      .s3_rd             (s3_src),
      .s3_release        (s3_release),
      .s3_release_mb_addr(s3_release_mb_addr),
      .bad               (src_bad),
      .idle              (src_idle)
  );

  gv_rowbuf u_rowbuf (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_valid (row_wr_valid),
      .wr_mb_x  (row_wr_mb_x),
      .wr_mb_y  (row_wr_mb_y),
      .wr_luma  (row_wr_luma),
      .wr_chroma(row_wr_chroma),
      .rd_intra (intra_row),
      .rd_s3    (s3_row)
  );

  gv_recq u_recq (
      .clk           (clk),
      .rst_n         (rst_n),
      .run_start     (run_start),
      .run_pic       (run_pic),
      .flush         (flush),
      .commit        (commit),
      .mb_ready      (recq_ready),
      .mb_begin      (recq_begin),
      .mb_begin_addr (recq_begin_addr),
      .mb_begin_epoch(recq_begin_epoch),
      .blk_valid     (recq_blk_valid),
      .blk_plane     (recq_blk_plane),
      .blk_pos       (recq_blk_pos),
      .blk_pix       (recq_blk_pix),
      .mb_end        (recq_end),
      .mb_dbf        (recq_dbf),
      .row_wr_valid  (row_wr_valid),
      .row_wr_mb_x   (row_wr_mb_x),
      .row_wr_mb_y   (row_wr_mb_y),
      .row_wr_luma   (row_wr_luma),
      .row_wr_chroma (row_wr_chroma),
      .close_fill    (close_fill),
      .dbf           (dbf),
      .idle          (recq_idle)
  );

  assign idle = src_idle && recq_idle;

endmodule
