module gv_rc_mul #(
    parameter int unsigned AW = 24,
    parameter int unsigned BW = 8,
    localparam int unsigned LowW = (AW + 1) / 2,
    localparam int unsigned HighW = AW - LowW,
    localparam int unsigned PW = AW + BW
) (
    input  logic          clk,
    input  logic [AW-1:0] a,
    input  logic [BW-1:0] b,
    output logic [PW-1:0] product
);

  logic [ LowW+BW-1:0] partial_low;
  logic [HighW+BW-1:0] partial_high;

  // split the wide operand, not the narrow one, so that no carry chain is
  // longer than about half of the product
  always_ff @(posedge clk) begin
    partial_low <= a[LowW-1:0] * b;
    partial_high <= a[AW-1:LowW] * b;
    product[LowW-1:0] <= partial_low[LowW-1:0];
    product[PW-1:LowW] <= (PW - LowW)'(partial_low[LowW+BW-1:LowW]) + (PW - LowW)'(partial_high);
  end

endmodule
