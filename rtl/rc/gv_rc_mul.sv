module gv_rc_mul #(
    parameter int unsigned AW = 24,
    parameter int unsigned BW = 8,
    localparam int unsigned LowW = (BW + 1) / 2,
    localparam int unsigned HighW = BW - LowW,
    localparam int unsigned PW = AW + BW
) (
    input  logic          clk,
    input  logic [AW-1:0] a,
    input  logic [BW-1:0] b,
    output logic [PW-1:0] product
);

  logic [ AW+LowW-1:0] partial_low;
  logic [AW+HighW-1:0] partial_high;

  // two half-width products, then their shifted sum
  always_ff @(posedge clk) begin
    partial_low <= a * b[LowW-1:0];
    partial_high <= a * b[BW-1:LowW];
    product <= PW'(partial_low) + (PW'(partial_high) << LowW);
  end

endmodule
