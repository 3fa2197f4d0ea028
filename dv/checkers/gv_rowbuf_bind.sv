bind gv_rowbuf gv_rowbuf_chk u_rowbuf_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .wr_valid       (wr_valid),
    .wr_mb_x        (wr_mb_x),
    .wr_mb_y        (wr_mb_y),
    .intra_req_valid(rd_intra.req_valid),
    .intra_req_mb_x (rd_intra.req_mb_x),
    .intra_req_mb_y (rd_intra.req_mb_y),
    .s3_req_valid   (rd_s3.req_valid),
    .s3_req_mb_x    (rd_s3.req_mb_x),
    .s3_req_mb_y    (rd_s3.req_mb_y)
);
