module gv_fme_chk
  import gv_pkg::*;
  import gv_refwin_pkg::*;
  import gv_fme_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          in_valid,
    input logic                          in_ready,
    input gv_mb_rec_t                    in_rec,
    input logic                          out_valid,
    input logic                          out_ready,
    input gv_mb_rec_t                    out_rec,
    input gv_fme_res_t                   out_res,
    input logic                          win_req_valid,
    input logic                          win_req_ready,
    input logic signed [   WinOffXW-1:0] win_req_x,
    input logic signed [   WinOffYW-1:0] win_req_y,
    input logic                          cwin_req_valid,
    input logic                          cwin_req_ready,
    input logic signed [ChromaOffXW-1:0] cwin_req_x,
    input logic signed [ChromaOffYW-1:0] cwin_req_y,
    input logic                          src_req_valid,
    input logic                          release_buf,
    input logic                          flush,
    input logic        [     EpochW-1:0] epoch,
    input logic                          start,
    input logic                          result_push,
    input logic                          refine,
    input logic                          forced_skip,
    input logic signed [        MvW-1:0] ime_x,
    input logic signed [        MvW-1:0] ime_y,
    input logic                          chroma_calc,
    input logic        [          223:0] chroma_weights
);

  logic in_kept;
  logic out_fire;

  assign in_kept  = in_valid && in_ready && (in_rec.epoch == epoch);
  assign out_fire = out_valid && out_ready;

  // shadow state
  logic [MbAddrW-1:0] pending_addr[$];
  int unsigned cycles;
  logic running;
  int unsigned held_bufs;
  logic delivered_match;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pending_addr.delete();
      cycles    <= 0;
      running   <= 1'b0;
      held_bufs <= 0;
    end else begin
      if (out_fire && (pending_addr.size() != 0)) begin
        void'(pending_addr.pop_front());
      end
      if (in_kept) begin
        pending_addr.push_back(in_rec.mb_addr);
      end
      if (start) begin
        running <= 1'b1;
        cycles  <= 0;
      end else if (result_push) begin
        running <= 1'b0;
      end else if (running && !(win_req_valid && !win_req_ready)
          && !(cwin_req_valid && !cwin_req_ready)) begin
        cycles <= cycles + 1;
      end
      held_bufs <= held_bufs + ((out_fire && out_res.inter) ? 1 : 0) - (release_buf ? 1 : 0);
    end
  end

  always_comb begin
    delivered_match = (pending_addr.size() != 0) && (pending_addr[0] == out_rec.mb_addr);
  end

  function automatic int abs_int(input int value);
    return (value < 0) ? -value : value;
  endfunction

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !in_ready && !out_valid && !win_req_valid && !cwin_req_valid && !src_req_valid)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_ready, out_valid, win_req_valid, cwin_req_valid, src_req_valid}
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  // handshakes
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !flush |=>
      flush || (out_valid && $stable(
      out_rec
  ) && $stable(
      out_res
  )))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_win_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_req_valid && !win_req_ready && !flush |=>
      flush || (win_req_valid && $stable(
      win_req_x
  ) && $stable(
      win_req_y
  )))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_cwin_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cwin_req_valid && !cwin_req_ready && !flush |=>
      flush || (cwin_req_valid && $stable(
      cwin_req_x
  ) && $stable(
      cwin_req_y
  )))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_flush_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !in_ready)
  else gv_chk_pkg::fail($sformatf("%m"));

  // read range
  a_win_range :
  assert property (@(posedge clk) disable iff (!rst_n) win_req_valid |->
      (int'(win_req_x) >= -FmeReadX) && (int'(win_req_x) <= FmeReadX)
      && (int'(win_req_y) >= FmeReadYMin) && (int'(win_req_y) <= FmeReadYMax))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_cwin_range :
  assert property (@(posedge clk) disable iff (!rst_n) cwin_req_valid |->
      (int'(cwin_req_x) >= -ChromaReadX) && (int'(cwin_req_x) <= ChromaReadX)
      && (int'(cwin_req_y) >= ChromaReadYMin) && (int'(cwin_req_y) <= ChromaReadYMax))
  else gv_chk_pkg::fail($sformatf("%m"));

  // result range
  a_result_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_res.inter |-> (abs_int(
      int'(out_res.mv_x)
  ) <= MvLimitX) && (abs_int(
      int'(out_res.mv_y)
  ) <= MvLimitY) && (abs_int(
      int'(out_res.skip_mv_x)
  ) <= MvLimitX) && (abs_int(
      int'(out_res.skip_mv_y)
  ) <= MvLimitY))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_refine_near :
  assert property (@(posedge clk) disable iff (!rst_n || flush) result_push && refine |=> !out_res.inter ||
      ((abs_int(
      int'(out_res.mv_x) - int'($past(ime_x))
  ) <= 3) && (abs_int(
      int'(out_res.mv_y) - int'($past(ime_y))
  ) <= 3)))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_forced_vector :
  assert property (@(posedge clk) disable iff (!rst_n || flush) result_push && !refine |=>
      !out_res.inter || (out_res.forced && ((out_res.forced_kind == MB_P_SKIP)
      ? ((out_res.mv_x == out_res.skip_mv_x) && (out_res.mv_y == out_res.skip_mv_y))
      : ((out_res.mv_x == '0) && (out_res.mv_y == '0) && !$past(
      forced_skip
  )))))
  else gv_chk_pkg::fail($sformatf("%m"));

  // cycle bound
  a_cycle_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cycles <= FmeCycleBound)
  else gv_chk_pkg::fail($sformatf("%m"));

  // one result per MB, in order
  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n || flush) out_fire |-> delivered_match)
  else gv_chk_pkg::fail($sformatf("%m"));

  // the copies of the chroma weights agree while products are formed
  localparam int unsigned CopyBits = 28;
  localparam int unsigned Copies = 8;
  logic [Copies-1:0][CopyBits-1:0] weight_copies;
  logic copies_equal;

  assign weight_copies = chroma_weights;

  always_comb begin
    copies_equal = 1'b1;
    for (int copy = 1; copy < Copies; copy++) begin
      copies_equal = copies_equal && (weight_copies[copy] == weight_copies[0]);
    end
  end

  a_chroma_weights :
  assert property (@(posedge clk) disable iff (!rst_n) chroma_calc |-> $past(copies_equal))
  else gv_chk_pkg::fail($sformatf("%m"));

  // prediction buffers
  a_buffers :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (held_bufs <= 2) && !(release_buf && (held_bufs == 0) && !(out_fire && out_res.inter)))
  else gv_chk_pkg::fail($sformatf("%m"));

endmodule
