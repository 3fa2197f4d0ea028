bind gv_rc gv_rc_chk u_rc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pic_valid(pic_in.valid),
    .pic_ready(pic_in.ready),
    .pic(pic_in.pic),
    .acct_valid(acct.valid),
    .acct_stream(acct.stream),
    .acct_row_end(acct.row_end),
    .acct_pic_end(acct.pic_end),
    .req_valid(row_qp.req_valid),
    .req_ready(row_qp.req_ready),
    .row(row_qp.row),
    .qp(row_qp.qp),
    .state_in(state_in),
    .pic_over(pic_over),
    .state_valid(state_valid),
    .state_ready(state_ready),
    .state_stream(state_stream),
    .state_none(state_none),
    .state_out(state_out),
    .table_busy  (u_table.weigh_valid || (|u_table.mul_valid) || u_table.sum_valid ||
                  u_table.scale_valid || u_table.ended)
);
