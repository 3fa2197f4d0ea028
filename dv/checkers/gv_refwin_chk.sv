module gv_refwin_chk
  import gv_pkg::*;
  import gv_refwin_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     start,
    input logic                                     running,
    input logic                                     s1_req_valid,
    input logic                                     s1_req_ready,
    input logic signed    [           WinOffXW-1:0] s1_req_x,
    input logic signed    [           WinOffYW-1:0] s1_req_y,
    input logic                                     s1_rsp_valid,
    input logic                                     s2_req_valid,
    input logic                                     s2_req_ready,
    input logic signed    [           WinOffXW-1:0] s2_req_x,
    input logic signed    [           WinOffYW-1:0] s2_req_y,
    input logic                                     s2_rsp_valid,
    input logic                                     c_req_valid,
    input logic                                     c_req_ready,
    input logic signed    [        ChromaOffXW-1:0] c_req_x,
    input logic signed    [        ChromaOffYW-1:0] c_req_y,
    input logic                                     c_rsp_valid,
    input logic                                     s1_adv_valid,
    input logic                                     s1_adv_ready,
    input logic                                     s2_adv_valid,
    input logic                                     s2_adv_ready,
    input logic                                     s1_grant,
    input logic                                     s2_grant,
    input logic                                     s2_pick,
    input logic                                     chroma_read,
    input logic           [              SlotW-1:0] luma_slot,
    input logic signed    [                    3:0] luma_col,
    input logic           [              SlotW-1:0] chroma_slot,
    input logic signed    [                    3:0] chroma_col,
    input logic           [               MbXW-1:0] s1_mb_x,
    input logic           [               MbYW-1:0] s1_mb_y,
    input logic           [               MbXW-1:0] s2_mb_x,
    input logic           [               MbYW-1:0] s2_mb_y,
    input gv_refwin_ctx_t                           s1_ctx,
    input gv_refwin_ctx_t                           s2_ctx,
    input gv_refwin_tag_t [           NumSlots-1:0] tags,
    input logic           [               SeqW-1:0] fill_seq,
    input logic           [               SeqW-1:0] s1_low_seq,
    input logic           [               SeqW-1:0] s2_low_seq,
    input logic                                     s1_active,
    input logic                                     group_issue,
    input logic           [                    2:0] group_cols,
    input logic           [$clog2(DescDepth+1)-1:0] desc_count,
    input logic                                     rd_req_valid,
    input logic                                     rd_req_ready,
    input gv_rd_req_t                               rd_req,
    input logic                                     rd_flush
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the testbench reads the count into its result line
  int unsigned failures = 0;

  function automatic void note(input string name);
    failures++;
    gv_chk_pkg::failures++;
    $error("gv_refwin_chk: %s failed", name);
  endfunction

  // tag of the slot a read uses, and of its right neighbour when the window has it
  function automatic logic tag_ok(input gv_refwin_tag_t tag, input logic [MbXW-1:0] mb_x,
                                  input logic [MbYW-1:0] mb_y, input logic signed [3:0] col);
    return tag.valid && tag.mb_y == mb_y && tag.mb_x == MbXW'($signed({1'b0, mb_x}) + col);
  endfunction

  logic [SlotW-1:0] luma_next_slot;
  logic [SlotW-1:0] chroma_next_slot;
  gv_refwin_ctx_t luma_ctx;
  logic [MbXW-1:0] luma_mb_x;
  logic [MbYW-1:0] luma_mb_y;

  assign luma_next_slot = luma_slot + 1'b1;
  assign chroma_next_slot = chroma_slot + 1'b1;
  assign luma_ctx = s2_grant ? s2_ctx : s1_ctx;
  assign luma_mb_x = s2_grant ? s2_mb_x : s1_mb_x;
  assign luma_mb_y = s2_grant ? s2_mb_y : s1_mb_y;

  // reads hit resident slots of the right column
  a_luma_pick :
  assert property (rst_n && (s1_grant || s2_grant) |-> s2_pick == s2_grant)
  else note("a_luma_pick");

  a_luma_tag :
  assert property (rst_n && (s1_grant || s2_grant) |-> tag_ok(
      tags[luma_slot], luma_mb_x, luma_mb_y, luma_col
  ))
  else note("a_luma_tag");
  a_luma_tag_next :
  assert property (rst_n && (s1_grant || s2_grant) && (luma_col < $signed(
      {1'b0, luma_ctx.cols_right}
  )) |-> tag_ok(
      tags[luma_next_slot], luma_mb_x, luma_mb_y, luma_col + 1'b1
  ))
  else note("a_luma_tag_next");
  a_chroma_tag :
  assert property (rst_n && chroma_read |-> tag_ok(tags[chroma_slot], s2_mb_x, s2_mb_y, chroma_col))
  else note("a_chroma_tag");
  a_chroma_tag_next :
  assert property (rst_n && chroma_read && (chroma_col < $signed(
      {1'b0, s2_ctx.cols_right}
  )) |-> tag_ok(
      tags[chroma_next_slot], s2_mb_x, s2_mb_y, chroma_col + 1'b1
  ))
  else note("a_chroma_tag_next");
  a_one_grant :
  assert property (rst_n |-> !(s1_grant && s2_grant))
  else note("a_one_grant");
  a_grant_s1 :
  assert property (rst_n && s1_grant |-> s1_req_valid && s1_req_ready)
  else note("a_grant_s1");
  a_grant_s2 :
  assert property (rst_n && s2_grant |-> s2_req_valid && s2_req_ready)
  else note("a_grant_s2");

  // no slot is refilled under an unreleased MB, and room is reserved first
  a_refill_s2 :
  assert property (rst_n && group_issue |-> (SeqW'(fill_seq + SeqW'(group_cols) - s2_low_seq) <=
                                    SeqW'(NumSlots)))
  else note("a_refill_s2");
  a_refill_s1 :
  assert property (rst_n && group_issue && s1_active |->
                   (SeqW'(fill_seq + SeqW'(group_cols) - s1_low_seq) <= SeqW'(NumSlots)))
  else note("a_refill_s1");
  a_room :
  assert property (rst_n && running |-> SeqW'(fill_seq - s2_low_seq) <= SeqW'(NumSlots))
  else note("a_room");
  a_desc_room :
  assert property (rst_n && rd_req_valid && rd_req_ready |-> desc_count < DescDepth)
  else note("a_desc_room");
  a_flush_request :
  assert property (rst_n && rd_flush && rd_req_valid |-> $stable(rd_req) && $past(rd_req_valid))
  else note("a_flush_request");

  // request shape
  a_request_shape :
  assert property (rst_n && rd_req_valid |-> rd_req.addr[3:0] == '0 && rd_req.row_beats >= 1 &&
                   rd_req.row_beats <= GroupCols && rd_req.rows >= 1 &&
                   rd_req.rows <= LumaRows)
  else note("a_request_shape");

  // handshakes hold still while they wait
  a_rd_stable :
  assert property (rst_n && rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(rd_req))
  else note("a_rd_stable");
  a_s2_stable :
  assert property (rst_n && s2_req_valid && !s2_req_ready |=> s2_req_valid && $stable(
      s2_req_x
  ) && $stable(
      s2_req_y
  ))
  else note("a_s2_stable");
  a_c_stable :
  assert property (rst_n && c_req_valid && !c_req_ready |=> c_req_valid && $stable(
      c_req_x
  ) && $stable(
      c_req_y
  ))
  else note("a_c_stable");
  a_s1_adv_stable :
  assert property (rst_n && s1_adv_valid && !s1_adv_ready |=> s1_adv_valid)
  else note("a_s1_adv_stable");
  a_s2_adv_stable :
  assert property (rst_n && s2_adv_valid && !s2_adv_ready |=> s2_adv_valid)
  else note("a_s2_adv_stable");

  // fixed read latency
  a_s1_latency :
  assert property (rst_n && s1_req_valid && s1_req_ready |-> ##WinReadLatency s1_rsp_valid)
  else note("a_s1_latency");
  a_s2_latency :
  assert property (rst_n && s2_req_valid && s2_req_ready |-> ##WinReadLatency s2_rsp_valid)
  else note("a_s2_latency");
  a_c_latency :
  assert property (rst_n && c_req_valid && c_req_ready |-> ##WinReadLatency c_rsp_valid)
  else note("a_c_latency");
  a_s1_rsp_cause :
  assert property (rst_n && s1_rsp_valid |-> $past(s1_req_valid && s1_req_ready, WinReadLatency))
  else note("a_s1_rsp_cause");
  a_s2_rsp_cause :
  assert property (rst_n && s2_rsp_valid |-> $past(s2_req_valid && s2_req_ready, WinReadLatency))
  else note("a_s2_rsp_cause");
  a_c_rsp_cause :
  assert property (rst_n && c_rsp_valid |-> $past(c_req_valid && c_req_ready, WinReadLatency))
  else note("a_c_rsp_cause");

  // nothing is accepted before the first run
  a_idle_reads :
  assert property (rst_n && !running |-> !s1_req_ready && !s2_req_ready && !c_req_ready)
  else note("a_idle_reads");
  a_idle_adv :
  assert property (rst_n && !running |-> !s1_adv_ready && !s2_adv_ready)
  else note("a_idle_adv");

  c_both_read :
  cover property (s1_req_valid && s2_req_valid);
  c_s1_wait :
  cover property (s1_req_valid && !s1_req_ready && s1_active);

endmodule
