bind gv_bsw gv_bsw_drop_chk_fv u_drop_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .drop_valid (drop_valid),
    .drop_epoch (drop_epoch),
    .flush_epoch(flush.epoch)
);
