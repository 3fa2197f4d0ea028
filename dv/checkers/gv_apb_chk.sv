module gv_apb_chk #(
    parameter int unsigned AddrW   = 12,
    parameter int unsigned DataW   = 32,
    parameter int unsigned MaxWait = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               psel,
    input logic               penable,
    input logic               pwrite,
    input logic [  AddrW-1:0] paddr,
    input logic [  DataW-1:0] pwdata,
    input logic [DataW/8-1:0] pstrb,
    input logic [        2:0] pprot,
    input logic [  DataW-1:0] prdata,
    input logic               pready,
    input logic               pslverr
);

  logic setup;
  logic access;
  logic [AddrW+DataW+DataW/8+3:0] request;
  int unsigned wait_cycles;

  assign request = {paddr, pwrite, pwdata, pstrb, pprot};
  assign setup   = psel && !penable;
  assign access  = psel && penable;

  always_ff @(posedge clk) begin
    if (!rst_n || !access || pready) begin
      wait_cycles <= 0;
    end else begin
      wait_cycles <= wait_cycles + 1;
    end
  end

  // subordinate holds PREADY low in reset
  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
  else gv_chk_pkg::fail($sformatf("%m"));

  // phase order
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) access && pready |=> !penable)
  else gv_chk_pkg::fail($sformatf("%m"));

  // manager holds the transfer until PREADY
  a_stable_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> access && $stable(
      request
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_setup_to_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> $stable(request))
  else gv_chk_pkg::fail($sformatf("%m"));

  // reads carry no strobes
  a_read_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == '0)
  else gv_chk_pkg::fail($sformatf("%m"));

  // bounded wait
  a_bounded_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cycles <= MaxWait)
  else gv_chk_pkg::fail($sformatf("%m"));

  // response is known when it completes a transfer
  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) access && pready |-> !$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  )))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {psel, penable}
  ) && (!psel || !$isunknown(
      pready
  )))
  else gv_chk_pkg::fail($sformatf("%m"));

endmodule
