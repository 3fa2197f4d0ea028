bind gv_bsw_stage gv_bsw_stage_chk #(
    .Depth(Depth)
) u_stage_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .commit           (commit),
    .rollback         (rollback),
    .write            (write),
    .full             (full),
    .tail             (tail),
    .mark             (mark),
    .head             (head),
    .read_pending     (read_pending),
    .skid_in_ready    (skid_in_ready),
    .word_loaded      (word_loaded),
    .head_in_mark_word(head_in_mark_word),
    .ram_read         (ram_read),
    .word_write       (word_write),
    .word_write_addr  (word_write_addr)
);
