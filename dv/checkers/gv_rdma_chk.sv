module gv_rdma_chk
  import gv_pkg::*;
#(
    parameter int unsigned Outstanding  = MaxReadsOutstanding,
    parameter int unsigned RequestDepth = 2,
    parameter int unsigned MaxRows      = 255,
    parameter int unsigned MaxRowBeats  = 16
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic       [         NumRdClients-1:0]             req_valid,
    input logic       [         NumRdClients-1:0]             req_ready,
    input gv_rd_req_t [         NumRdClients-1:0]             req,
    input logic       [         NumRdClients-1:0]             data_valid,
    input logic       [         NumRdClients-1:0]             data_bad,
    input logic       [         NumRdClients-1:0]             data_last,
    input logic       [         NumRdClients-1:0][RdTagW-1:0] data_tag,
    input logic       [         NumRdClients-1:0]             flush,
    input logic       [         NumRdClients-1:0]             flush_done,
    input logic                                               arvalid,
    input logic                                               arready,
    input logic       [                AddrW-1:0]             araddr,
    input logic       [              AxiLenW-1:0]             arlen,
    input logic                                               rvalid,
    input logic                                               rready,
    input logic                                               rlast,
    input logic       [                      1:0]             rresp,
    input logic                                               err_valid,
    input logic                                               idle,
    input logic       [         NumRdClients-1:0]             burst_valid,
    input logic       [         NumRdClients-1:0]             grant,
    input logic                                               tag_valid,
    input logic                                               tag_pop,
    input logic                                               burst_end,
    input logic       [$clog2(Outstanding+1)-1:0]             tag_count,
    input logic       [                      1:0]             addr_count
);

  localparam int unsigned CountW = $clog2(Outstanding + 2);
  localparam int unsigned ClientW = $bits(rd_client_e);
  localparam int unsigned DrainBound = NumRdClients * (RequestDepth + 1) * MaxRows * MaxRowBeats + 8;
  localparam int unsigned PageBeats = 4096 / BeatBytes;
  localparam int unsigned ProgressBound = 5;

  typedef struct {
    int unsigned beats;
    logic [RdTagW-1:0] tag;
  } expected_t;

  logic [CountW-1:0] outstanding;
  int unsigned burst_client[$];
  int unsigned inflight[NumRdClients];
  expected_t expected[NumRdClients][$];
  logic [NumRdClients-1:0] expect_last;
  logic [NumRdClients-1:0] expect_data;
  logic [NumRdClients-1:0][RdTagW-1:0] expect_tag;
  int unsigned settled;
  int unsigned stalled;
  int unsigned passed_over[NumRdClients];

  wire ar_fire = arvalid && arready;
  wire r_fire = rvalid && rready;

  // reference bookkeeping, independent of the tag queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      burst_client.delete();
      for (int c = 0; c < NumRdClients; c++) begin
        inflight[c] = 0;
        expected[c].delete();
      end
    end else begin
      case ({
        ar_fire, r_fire && rlast
      })
        2'b10:   outstanding <= outstanding + 1'b1;
        2'b01:   outstanding <= outstanding - 1'b1;
        default: outstanding <= outstanding;
      endcase

      if (r_fire && rlast && burst_client.size() != 0) begin
        inflight[burst_client[0]]--;
        void'(burst_client.pop_front());
      end
      for (int c = 0; c < NumRdClients; c++) begin
        if (grant[c]) begin
          burst_client.push_back(c);
          inflight[c]++;
        end
      end

      for (int c = 0; c < NumRdClients; c++) begin
        if (flush[c]) begin
          expected[c].delete();
        end else begin
          if (data_valid[c] && expected[c].size() != 0) begin
            if (expected[c][0].beats == 1) void'(expected[c].pop_front());
            else expected[c][0].beats--;
          end
          if (req_valid[c] && req_ready[c]) begin
            expected_t entry;
            entry.beats = int'(req[c].rows) * int'(req[c].row_beats);
            entry.tag   = req[c].tag;
            expected[c].push_back(entry);
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumRdClients; c++) begin
      expect_data[c] = expected[c].size() != 0;
      expect_last[c] = expect_data[c] && expected[c][0].beats == 1;
      expect_tag[c]  = expect_data[c] ? expected[c][0].tag : '0;
    end
  end

  // clients
  for (genvar c = 0; c < NumRdClients; c++) begin : g_client
    req_stable :
    assert property (@(posedge clk) rst_n && req_valid[c] && !req_ready[c] |=> !rst_n || (req_valid[c] && $stable(
        req[c]
    )));

    req_legal :
    assert property (@(posedge clk) rst_n && req_valid[c] |-> req[c].rows != '0 && req[c].row_beats != '0 &&
      req[c].row_beats <= 5'(MaxRowBeats) && req[c].addr[3:0] == '0);

    data_requested :
    assert property (@(posedge clk) rst_n && data_valid[c] |-> expect_data[c]);

    data_last_exact :
    assert property (@(posedge clk) rst_n && data_valid[c] |-> data_last[c] == expect_last[c]);

    data_tag_echo :
    assert property (@(posedge clk) rst_n && data_valid[c] |-> data_tag[c] == expect_tag[c]);

    data_bad_known :
    assert property (@(posedge clk) rst_n && data_valid[c] |-> !$isunknown(data_bad[c]));

    flush_done_clean :
    assert property (@(posedge clk) rst_n && flush_done[c] |-> flush[c] && inflight[c] == 0);

    flush_held :
    assert property (@(posedge clk) rst_n && flush[c] && !flush_done[c] |=> !rst_n || (flush[c]));

    // round-robin: a waiting client is passed over at most once by each other client
    always_ff @(posedge clk) begin
      if (!rst_n || grant[c] || !burst_valid[c]) begin
        passed_over[c] <= 0;
      end else if (grant != '0) begin
        passed_over[c] <= passed_over[c] + 1;
      end
    end

    fair_grant :
    assert property (@(posedge clk) rst_n |-> passed_over[c] < NumRdClients);

    flush_no_issue :
    assert property (@(posedge clk) rst_n && flush[c] |-> !grant[c]);
  end

  // address channel
  ar_stable :
  assert property (@(posedge clk) rst_n && arvalid && !arready |=> !rst_n || (arvalid && $stable(
      {araddr, arlen}
  )));

  ar_shape :
  assert property (@(posedge clk) rst_n && arvalid |-> arlen < AxiLenW'(MaxReadBurstBeats) && araddr[3:0] == '0 &&
    32'(araddr[11:4]) + 32'(arlen) < PageBeats);

  ar_limit :
  assert property (@(posedge clk) rst_n |-> outstanding <= CountW'(Outstanding));

  // read data
  rready_high :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> rready);

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> req_ready == '0 && data_valid == '0 &&
    flush_done == '0 && !err_valid && !arvalid && !rready);

  r_tagged :
  assert property (@(posedge clk) rst_n && r_fire |-> tag_valid);

  r_last_aligned :
  assert property (@(posedge clk) rst_n && r_fire |-> rlast == burst_end);

  r_retire :
  assert property (@(posedge clk) rst_n && r_fire && rlast |-> tag_pop);

  tags_match_bursts :
  assert property (@(posedge clk) rst_n |-> 32'(tag_count) == 32'(addr_count) + 32'(outstanding));

  err_pulse :
  assert property (@(posedge clk) rst_n && err_valid |-> $past(r_fire && rresp[1]));

  // a read beat at least every few cycles while the subordinate answers at
  // once, no request arrives and work is left
  always_ff @(posedge clk) begin
    if (!rst_n || req_valid != '0 || !arready || (outstanding != '0 && !rvalid) || idle ||
        r_fire) begin
      stalled <= 0;
    end else if (stalled < ProgressBound) begin
      stalled <= stalled + 1;
    end
  end

  progress :
  assert property (@(posedge clk) rst_n |-> stalled < ProgressBound);

  // drain once the subordinate answers at once and no request arrives
  always_ff @(posedge clk) begin
    if (!rst_n || req_valid != '0 || !arready || (outstanding != '0 && !rvalid)) begin
      settled <= 0;
    end else if (settled < DrainBound) begin
      settled <= settled + 1;
    end
  end

  drain_bounded :
  assert property (@(posedge clk) rst_n && settled >= DrainBound |-> idle);

  drain_delivered :
  assert property (@(posedge clk) rst_n && settled >= DrainBound |-> expect_data == '0);

endmodule
