bind gv_ime gv_ime_bound_chk u_ime_bound_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .accept        (in_fire && !in_stale),
    .flush         (flush.flush),
    .win_req_valid (win.req_valid),
    .win_req_ready (win.req_ready),
    .win_req_x     (win.req_x),
    .win_req_y     (win.req_y),
    .pa_ans_ready  (pa_ans_ready),
    .plan          (state == S_PLAN),
    .result_waiting((state == S_DONE) && !out_room),
    .result_push   (out_push),
    .result_x      (done_res.mv_x),
    .result_y      (done_res.mv_y)
);
