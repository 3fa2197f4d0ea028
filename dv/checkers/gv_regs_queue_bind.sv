bind gv_regs_queue gv_regs_queue_chk u_queue_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .push         (push),
    .push_job     (push_job),
    .pop          (pop),
    .head_valid   (head_valid),
    .head_job     (head_job),
    .count        (count),
    .full         (full),
    .abort_request(abort_request),
    .abort_job_id (abort_job_id),
    .abort_result (abort_result)
);
