module gv_axi_rd_chk
  import gv_pkg::*;
#(
    parameter int unsigned MaxOutstanding = MaxReadsOutstanding
) (
    input logic                clk,
    input logic                rst_n,
    input logic [  AxiIdW-1:0] arid,
    input logic [   AddrW-1:0] araddr,
    input logic [ AxiLenW-1:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    input logic                arlock,
    input logic [         3:0] arcache,
    input logic [         2:0] arprot,
    input logic [         3:0] arqos,
    input logic                arvalid,
    input logic                arready,
    input logic [  AxiIdW-1:0] rid,
    input logic [AxiDataW-1:0] rdata,
    input logic [         1:0] rresp,
    input logic                rlast,
    input logic                rvalid,
    input logic                rready
);

  localparam int unsigned CountW = $clog2(MaxOutstanding + 2);

  logic [CountW-1:0] outstanding;
  logic [AxiLenW-1:0] beat_index;
  logic [AxiLenW-1:0] burst_len[$];

  wire ar_fire = arvalid && arready;
  wire r_fire = rvalid && rready;

  // bursts accepted and not yet finished
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      beat_index  <= '0;
      burst_len.delete();
    end else begin
      if (ar_fire) burst_len.push_back(arlen);
      if (r_fire && burst_len.size() != 0) begin
        if (beat_index == burst_len[0]) begin
          beat_index <= '0;
          void'(burst_len.pop_front());
        end else begin
          beat_index <= beat_index + 1'b1;
        end
      end
      case ({
        ar_fire, r_fire && rlast
      })
        2'b10:   outstanding <= outstanding + 1'b1;
        2'b01:   outstanding <= outstanding - 1'b1;
        default: outstanding <= outstanding;
      endcase
    end
  end

  // address channel
  ar_stable :
  assert property (@(posedge clk) rst_n && arvalid && !arready |=> !rst_n || (arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}
  )));

  ar_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(arvalid) && !$isunknown(rready));

  ar_payload_known :
  assert property (@(posedge clk) rst_n && arvalid |-> !$isunknown(
      {arid, araddr, arlen, arsize, arburst}
  ));

  ar_limit :
  assert property (@(posedge clk) rst_n |-> outstanding <= CountW'(MaxOutstanding));

  // data channel
  r_requested :
  assert property (@(posedge clk) rst_n && rvalid |-> outstanding != '0);

  r_stable :
  assert property (@(posedge clk) rst_n && rvalid && !rready |=> !rst_n || (rvalid && $stable(
      {rid, rdata, rresp, rlast}
  )));

  r_last :
  assert property (@(posedge clk) rst_n && rvalid && burst_len.size() != 0 |-> rlast == (beat_index == burst_len[0]));

  // reset, checked once the first reset edge has been seen
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // fixed attributes of every read burst
  ar_attributes :
  assert property (@(posedge clk) rst_n && arvalid |-> arid == AxiReadId && arsize == 3'd4 &&
      arburst == 2'b01 && !arlock && arcache == 4'b0011 && arprot == '0 && arqos == '0);

  reset_quiet :
  assert property (@(posedge clk) reset_seen && $past(!rst_n) |-> !arvalid && !rready);

endmodule
