module gv_ime_chk
  import gv_pkg::*;
  import gv_ime_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input gv_mb_rec_t                 in_rec,
    input gv_ime_ctx_t                in_ctx,
    input logic                       out_valid,
    input logic                       out_ready,
    input gv_mb_rec_t                 out_rec,
    input gv_ime_res_t                out_res,
    input logic                       win_req_valid,
    input logic                       win_req_ready,
    input logic signed [WinOffXW-1:0] win_req_x,
    input logic signed [WinOffYW-1:0] win_req_y,
    input logic                       src_req_valid,
    input logic                       pa_sad_valid,
    input logic                       pa_ans_valid,
    input logic                       pa_ans_ready,
    input gv_ime_pa_t                 pa_ans,
    input logic                       flush,
    input logic        [  EpochW-1:0] epoch,
    input logic                       result_push,
    input logic                       result_waiting,
    input logic        [   IterW-1:0] iter
);

  localparam int RangeX = SearchRangeX;
  localparam int RangeY = SearchRangeY;
  localparam int unsigned MaxInFlight = 3;

  logic in_fire;
  logic in_kept;
  logic out_fire;
  logic win_fire;
  logic ans_fire;

  assign in_fire  = in_valid && in_ready;
  assign in_kept  = in_fire && (in_rec.epoch == epoch);
  assign out_fire = out_valid && out_ready;
  assign win_fire = win_req_valid && win_req_ready;
  assign ans_fire = pa_ans_valid && pa_ans_ready;

  // shadow of the MBs accepted and not yet delivered
  logic [MbAddrW-1:0] pending_addr[$];
  int unsigned group;
  int signed cand_x;
  int signed cand_y;
  int unsigned reads;
  int unsigned cycles;
  logic searching;
  logic expect_pulse;
  int unsigned pulses;
  logic answer_owed;
  logic answered_still;
  logic delivered_match;
  logic delivered_known;
  logic push_pulses_ok;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pending_addr.delete();
      group          <= 0;
      reads          <= 0;
      cycles         <= 0;
      searching      <= 1'b0;
      expect_pulse   <= 1'b0;
      pulses         <= 0;
      answer_owed    <= 1'b0;
      answered_still <= 1'b0;
    end else begin
      if (out_fire && (pending_addr.size() != 0)) begin
        void'(pending_addr.pop_front());
      end
      if (in_kept) begin
        pending_addr.push_back(in_rec.mb_addr);
        group          <= 0;
        reads          <= 0;
        cycles         <= 0;
        searching      <= 1'b1;
        expect_pulse   <= (in_ctx.mode == IME_SEARCH) || (in_ctx.mode == IME_ZERO_ONLY);
        pulses         <= 0;
        answered_still <= 1'b0;
      end else begin
        if (ans_fire) begin
          answered_still <= pa_ans.still;
        end
        if (win_fire) begin
          group <= (group == GroupsPerCand - 1) ? 0 : group + 1;
          if (group == 0) begin
            cand_x <= int'(win_req_x);
            cand_y <= int'(win_req_y);
            reads  <= reads + 1;
          end
        end
        if (searching && !(win_req_valid && !win_req_ready) && !pa_ans_ready && !result_waiting)
        begin
          cycles <= cycles + 1;
        end
        if (pa_sad_valid) begin
          pulses <= pulses + 1;
        end
        if (result_push) begin
          searching <= 1'b0;
        end
      end
      if (pa_sad_valid) begin
        answer_owed <= 1'b1;
      end else if (ans_fire) begin
        answer_owed <= 1'b0;
      end
    end
  end

  always_comb begin
    delivered_known = (pending_addr.size() != 0);
    delivered_match = delivered_known && (pending_addr[0] == out_rec.mb_addr);
    push_pulses_ok  = (pulses == (expect_pulse ? 1 : 0));
  end

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !in_ready && !out_valid && !win_req_valid && !src_req_valid && !pa_sad_valid && !pa_ans_ready)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !$isunknown(
      {in_ready, out_valid, win_req_valid, src_req_valid, pa_sad_valid, pa_ans_ready}
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  // handshakes
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && out_valid && !out_ready && !flush |=>
      flush || (out_valid && $stable(
      out_rec
  ) && $stable(
      out_res
  )))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_win_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && win_req_valid && !win_req_ready && !flush |=>
      flush || (win_req_valid && $stable(
      win_req_x
  ) && $stable(
      win_req_y
  )))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_no_input_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && flush |-> !in_ready && !pa_ans_ready)
  else gv_chk_pkg::fail($sformatf("%m"));

  // range of every read
  a_win_range_x :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && win_req_valid |-> (int'(win_req_x) >= -RangeX) && (int'(win_req_x) <= RangeX))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_win_range_y :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && win_req_valid |-> (int'(win_req_y) - 4 * int'(group) >= -RangeY)
      && (int'(win_req_y) - 4 * int'(group) <= RangeY))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_win_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && win_req_valid && (group != 0) |->
      (int'(win_req_x) == cand_x) && (int'(win_req_y) == cand_y + 4 * int'(group)))
  else gv_chk_pkg::fail($sformatf("%m"));

  // search bounds
  a_iter_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> int'(iter) < IterMax)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> reads <= CandMax)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_cycle_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> cycles <= CycleBound)
  else gv_chk_pkg::fail($sformatf("%m"));

  // results
  a_result_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && out_valid |-> (out_res.mv_x[1:0] == 2'b00) && (out_res.mv_y[1:0] == 2'b00)
      && (int'(out_res.mv_x) >= -4 * RangeX) && (int'(out_res.mv_x) <= 4 * RangeX)
      && (int'(out_res.mv_y) >= -4 * RangeY) && (int'(out_res.mv_y) <= 4 * RangeY))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_result_count :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && out_valid |-> out_res.candidates <= CandMax)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_result_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && out_valid && !flush |-> delivered_match)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> pending_addr.size() <= MaxInFlight)
  else gv_chk_pkg::fail($sformatf("%m"));

  // pre-analysis exchange
  a_one_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && result_push && !flush |-> push_pulses_ok)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_still_stops :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && result_push && answered_still |-> reads <= 2)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_answer_after_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pa_ans_ready |-> answer_owed)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_answer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pa_ans_valid && !pa_ans_ready && !flush |=> flush || (pa_ans_valid && $stable(
      pa_ans
  )))
  else gv_chk_pkg::fail($sformatf("%m"));

endmodule
