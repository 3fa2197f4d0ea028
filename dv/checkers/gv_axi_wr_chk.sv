module gv_axi_wr_chk
  import gv_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic [  AxiIdW-1:0] awid,
    input logic [   AddrW-1:0] awaddr,
    input logic [ AxiLenW-1:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    input logic                awlock,
    input logic [         3:0] awcache,
    input logic [         2:0] awprot,
    input logic [         3:0] awqos,
    input logic                awvalid,
    input logic                awready,
    input logic [AxiDataW-1:0] wdata,
    input logic [AxiStrbW-1:0] wstrb,
    input logic                wlast,
    input logic                wvalid,
    input logic                wready,
    input logic [  AxiIdW-1:0] bid,
    input logic [         1:0] bresp,
    input logic                bvalid,
    input logic                bready
);

  localparam int unsigned OffsetW = $clog2(BeatBytes);
  localparam int unsigned PageBeats = 4096 / BeatBytes;
  localparam logic [2:0] SizeBeat = 3'(OffsetW);
  localparam logic [1:0] BurstIncr = 2'b01;

  logic aw_fire;
  logic w_fire;
  logic b_fire;

  int unsigned aw_last_beat;

  assign aw_last_beat = int'(awaddr[11:OffsetW]) + int'(awlen);
  assign aw_fire = awvalid && awready;
  assign w_fire = wvalid && wready;
  assign b_fire = bvalid && bready;

  // nothing offered or accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !bready)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !$isunknown(
      {awvalid, wvalid, bready}
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_aw_known :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && awvalid |-> !$isunknown(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_w_known :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && wvalid |-> !$isunknown(
      {wstrb, wlast}
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  // stable until accepted
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  // burst shape
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && awvalid |-> awsize == SizeBeat && awburst == BurstIncr &&
      awaddr[OffsetW-1:0] == '0 && int'(awlen) < MaxWriteBurstBeats && awid == AxiWriteId &&
      !awlock && awcache == 4'b0011 && awprot == '0 && awqos == '0)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && awvalid |-> aw_last_beat < PageBeats)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && bvalid |-> !$isunknown(
      {bid, bresp}
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_bready :
  assert property (@(posedge clk) rst_n |-> bready)
  else gv_chk_pkg::fail($sformatf("%m"));

  // WLAST against the burst lengths, in address order
  int unsigned aw_lens[$];
  int unsigned w_bursts[$];
  int unsigned w_beats;
  int unsigned outstanding;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_bursts.delete();
      w_beats <= 0;
      outstanding <= 0;
    end else begin
      automatic int unsigned beats = w_beats;
      if (aw_fire) begin
        aw_lens.push_back(int'(awlen) + 1);
      end
      if (w_fire) begin
        beats++;
        if (wlast) begin
          w_bursts.push_back(beats);
          beats = 0;
        end else if (beats > MaxWriteBurstBeats) begin
          gv_chk_pkg::fail($sformatf("%m: %0d beats without WLAST", beats));
        end
      end
      w_beats <= beats;
      while (aw_lens.size() != 0 && w_bursts.size() != 0) begin
        automatic int unsigned expected = aw_lens.pop_front();
        automatic int unsigned seen = w_bursts.pop_front();
        if (expected != seen) begin
          gv_chk_pkg::fail($sformatf(
                           "%m: burst of %0d beats carried WLAST on beat %0d", expected, seen));
        end
      end
      if (b_fire && outstanding == 0) begin
        gv_chk_pkg::fail($sformatf("%m: write response with no burst outstanding"));
      end
      outstanding <= outstanding + (aw_fire ? 1 : 0) - ((b_fire && outstanding != 0) ? 1 : 0);
    end
  end

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> outstanding <= MaxWritesOutstanding)
  else gv_chk_pkg::fail($sformatf("%m"));

endmodule
