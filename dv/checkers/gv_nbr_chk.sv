module gv_nbr_chk
  import gv_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  commit_valid,
    input gv_commit_t            commit,
    input logic                  issue_req_valid,
    input logic       [MbXW-1:0] issue_req_mb_x,
    input gv_nbr_t               issue_rsp,
    input logic                  s3_req_valid,
    input logic       [MbXW-1:0] s3_req_mb_x,
    input gv_nbr_t               s3_rsp
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // shadow store, written from the commit rules
  gv_nbr_t shadow[MaxMbCols];
  logic [MaxMbCols-1:0] written;
  gv_nbr_t expected;

  always_comb begin
    expected = '0;
    expected.inter = (commit.mb_kind == MB_P_L0) || (commit.mb_kind == MB_P_SKIP);
    expected.intra = (commit.mb_kind == MB_I16) || (commit.mb_kind == MB_I4) ||
        (commit.mb_kind == MB_I_PCM);
    expected.pcm = commit.mb_kind == MB_I_PCM;
    expected.i4 = commit.mb_kind == MB_I4;
    expected.mv_x = commit.rec.mv_x;
    expected.mv_y = commit.rec.mv_y;
    expected.qp = commit.rec.qp;
    expected.luma_bottom = commit.tc.luma_bottom;
    expected.cb_bottom = commit.tc.cb_bottom;
    expected.cr_bottom = commit.tc.cr_bottom;
    expected.i4_bottom = commit.i4_bottom;
  end

  // answers are due one cycle after the request, with the entry as it was
  // before a write in the request cycle
  logic    issue_due;
  logic    issue_known;
  gv_nbr_t issue_expect;
  logic    s3_due;
  logic    s3_known;
  gv_nbr_t s3_expect;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
      issue_due <= 1'b0;
      s3_due <= 1'b0;
    end else begin
      issue_due <= issue_req_valid && (int'(issue_req_mb_x) < MaxMbCols);
      s3_due <= s3_req_valid && (int'(s3_req_mb_x) < MaxMbCols);
      if (issue_req_valid && (int'(issue_req_mb_x) < MaxMbCols)) begin
        issue_known  <= written[issue_req_mb_x];
        issue_expect <= shadow[issue_req_mb_x];
      end
      if (s3_req_valid && (int'(s3_req_mb_x) < MaxMbCols)) begin
        s3_known  <= written[s3_req_mb_x];
        s3_expect <= shadow[s3_req_mb_x];
      end
      if (commit_valid && (commit.kind == COMMIT_OK) && (int'(commit.rec.mb_x) < MaxMbCols)) begin
        shadow[commit.rec.mb_x]  <= expected;
        written[commit.rec.mb_x] <= 1'b1;
      end
    end
  end

  a_column :
  assert property (commit_valid && commit.kind == COMMIT_OK |-> int'(commit.rec.mb_x) < MaxMbCols)
  else gv_chk_pkg::fail($sformatf("%m: a_column"));
  a_issue_rsp :
  assert property (issue_due && issue_known |-> issue_rsp == issue_expect)
  else gv_chk_pkg::fail($sformatf("%m: a_issue_rsp"));
  a_s3_rsp :
  assert property (s3_due && s3_known |-> s3_rsp == s3_expect)
  else gv_chk_pkg::fail($sformatf("%m: a_s3_rsp"));

  // The interlock and the in-order commits keep the issue unit from reading a
  // column in the cycle in which it is written, so the read-before-write case
  // can only be covered on the S3 port.
  a_issue_apart :
  assert property (commit_valid && commit.kind == COMMIT_OK && issue_req_valid |->
                   issue_req_mb_x != commit.rec.mb_x)
  else gv_chk_pkg::fail($sformatf("%m: a_issue_apart"));

  c_s3_same_cycle :
  cover property (commit_valid && commit.kind == COMMIT_OK && s3_req_valid &&
                  s3_req_mb_x == commit.rec.mb_x);

endmodule
