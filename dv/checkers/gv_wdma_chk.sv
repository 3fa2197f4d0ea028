module gv_wdma_chk
  import gv_pkg::*;
#(
    localparam int unsigned ReqCountW    = 2,
    localparam int unsigned OutstandingW = $clog2(MaxWritesOutstanding + 1),
    localparam int unsigned ClientW      = $clog2(NumWrClients)
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic       [NumWrClients-1:0]                   req_valid,
    input logic       [NumWrClients-1:0]                   req_ready,
    input gv_wr_req_t [NumWrClients-1:0]                   req,
    input logic       [NumWrClients-1:0]                   wvalid,
    input logic       [NumWrClients-1:0]                   wready,
    input logic       [NumWrClients-1:0][    AxiDataW-1:0] wdata,
    input logic       [NumWrClients-1:0][    AxiStrbW-1:0] wstrb,
    input logic       [NumWrClients-1:0]                   wlast,
    input logic       [NumWrClients-1:0]                   bvalid,
    input logic       [NumWrClients-1:0]                   berr,
    input logic       [NumWrClients-1:0]                   client_idle,
    input logic                                            idle,
    input logic       [NumWrClients-1:0][   ReqCountW-1:0] queue_count,
    input logic       [NumWrClients-1:0][OutstandingW-1:0] outstanding,
    input logic       [OutstandingW-1:0]                   b_order_count,
    input logic       [NumWrClients-1:0]                   queue_pop,
    input gv_wr_req_t [NumWrClients-1:0]                   queue_head,
    input logic       [NumWrClients-1:0]                   beat_out_valid,
    input logic                                            w_cur_valid,
    input logic                                            issue_valid,
    input logic       [     ClientW-1:0]                   w_cur_client
);

  localparam int unsigned PageBytes = 4096;
  localparam int unsigned OffsetW = $clog2(BeatBytes);

  // accepted bursts per client, counted from the client side
  int unsigned pending[NumWrClients];
  int unsigned burst_beats[NumWrClients][$];
  int unsigned beat_count[NumWrClients];
  int unsigned outstanding_sum;

  // beats taken from the client and not yet part of a granted burst
  int unsigned held[NumWrClients];

  always_comb begin
    outstanding_sum = 0;
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      outstanding_sum += outstanding[c];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < NumWrClients; c++) begin
        pending[c] <= 0;
        burst_beats[c].delete();
        beat_count[c] <= 0;
        held[c] <= 0;
      end
    end else begin
      for (int unsigned c = 0; c < NumWrClients; c++) begin
        automatic int unsigned beats = beat_count[c];
        if (req_valid[c] && req_ready[c]) begin
          burst_beats[c].push_back(int'(req[c].beats));
        end
        if (wvalid[c] && wready[c]) begin
          if (burst_beats[c].size() == 0) begin
            gv_chk_pkg::fail($sformatf("%m: client %0d data beat with no accepted burst", c));
          end else begin
            beats++;
            if (wlast[c] != (beats == burst_beats[c][0])) begin
              gv_chk_pkg::fail($sformatf(
                               "%m: client %0d burst of %0d beats has wlast %0b on beat %0d",
                               c,
                               burst_beats[c][0],
                               wlast[c],
                               beats
                               ));
            end
            if (wlast[c] || beats >= burst_beats[c][0]) begin
              void'(burst_beats[c].pop_front());
              beats = 0;
            end
          end
        end
        beat_count[c] <= beats;
        held[c] <= held[c] + ((wvalid[c] && wready[c]) ? 1 : 0) -
            (queue_pop[c] ? int'(queue_head[c].beats) : 0);
        pending[c] <= pending[c] + ((req_valid[c] && req_ready[c]) ? 1 : 0) - (bvalid[c] ? 1 : 0);
      end
    end
  end

  // handshakes held low in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> req_ready == '0 && wready == '0 && bvalid == '0)
  else gv_chk_pkg::fail($sformatf("%m"));

  for (genvar c = 0; c < NumWrClients; c++) begin : g_client
    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && req_valid[c] && !req_ready[c] |=> req_valid[c] && $stable(
        req[c]
    ))
    else gv_chk_pkg::fail($sformatf("%m"));

    a_w_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && wvalid[c] && !wready[c] |=> wvalid[c] && $stable(
        {wdata[c], wstrb[c], wlast[c]}
    ))
    else gv_chk_pkg::fail($sformatf("%m"));

    logic req_legal;

    // aligned, 1 to 16 beats, inside one 4 KB page
    assign req_legal = req[c].addr[OffsetW-1:0] == '0 && req[c].beats != '0 &&
        int'(req[c].beats) <= MaxWriteBurstBeats &&
        int'(req[c].addr[11:0]) + int'(req[c].beats) * BeatBytes <= PageBytes;

    a_req_legal :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && req_valid[c] |-> req_legal)
    else gv_chk_pkg::fail($sformatf("%m"));

    a_bvalid_owned :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && bvalid[c] |-> pending[c] != 0)
    else gv_chk_pkg::fail($sformatf("%m"));

    a_idle_matches_client :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n |-> client_idle[c] == (pending[c] == (bvalid[c] ? 1 : 0)))
    else gv_chk_pkg::fail($sformatf("%m"));

    // a burst is granted, and its address issued, only with all its data held
    a_grant_data_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && queue_pop[c] |-> held[c] >= int'(queue_head[c].beats))
    else gv_chk_pkg::fail($sformatf("%m"));

    a_idle_matches_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n |-> client_idle[c] == (queue_count[c] == '0 && outstanding[c] == '0))
    else gv_chk_pkg::fail($sformatf("%m"));
  end

  a_berr_known :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && |bvalid |-> !$isunknown(
      berr & bvalid
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> $onehot0(bvalid))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> outstanding_sum <= MaxWritesOutstanding &&
      outstanding_sum == int'(b_order_count) + int'(issue_valid))
  else gv_chk_pkg::fail($sformatf("%m"));

  // the burst on the data channel never waits for its client
  a_w_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && w_cur_valid |-> beat_out_valid[w_cur_client])
  else gv_chk_pkg::fail($sformatf("%m"));

  a_idle_all :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> idle == &client_idle)
  else gv_chk_pkg::fail($sformatf("%m"));

endmodule
