module gv_dbf_addr_add
  import gv_pkg::*;
(
    input  logic             clk,
    input  logic [AddrW-1:0] augend,
    input  logic [AddrW-1:0] addend,
    output logic [AddrW-1:0] sum
);

  localparam int unsigned HalfW = AddrW / 2;

  logic [  HalfW:0] low;
  logic [HalfW-1:0] high;

  // the sum settles two cycles after the operands stop changing
  always_ff @(posedge clk) begin
    low  <= {1'b0, augend[HalfW-1:0]} + {1'b0, addend[HalfW-1:0]};
    high <= augend[AddrW-1:HalfW] + addend[AddrW-1:HalfW] + HalfW'(low[HalfW]);
  end

  assign sum = {high, low[HalfW-1:0]};

endmodule
