bind gv_nbr gv_nbr_chk u_nbr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .commit_valid   (commit.valid),
    .commit         (commit.commit),
    .issue_req_valid(rd_issue.req_valid),
    .issue_req_mb_x (rd_issue.req_mb_x),
    .issue_rsp      (rd_issue.rsp),
    .s3_req_valid   (rd_s3.req_valid),
    .s3_req_mb_x    (rd_s3.req_mb_x),
    .s3_rsp         (rd_s3.rsp)
);
