module gv_regs_mul #(
    parameter  int unsigned AW     = 16,
    parameter  int unsigned BW     = 12,
    parameter  int unsigned SliceW = 3,
    localparam int unsigned Slices = (BW + SliceW - 1) / SliceW,
    localparam int unsigned PW     = AW + BW
) (
    input  logic          clk,
    input  logic [AW-1:0] a,
    input  logic [BW-1:0] b,
    output logic [PW-1:0] product
);

  logic [AW+SliceW-1:0] partial[Slices];
  logic [PW-1:0] sum;

  // stage 1: one narrow partial product per slice of b
  always_ff @(posedge clk) begin
    for (int slice = 0; slice < Slices; slice++) begin
      partial[slice] <= a * SliceW'(b >> (slice * SliceW));
    end
  end

  // stage 2: shifted sum
  always_comb begin
    sum = '0;
    for (int slice = 0; slice < Slices; slice++) begin
      sum = sum + (PW'(partial[slice]) << (slice * SliceW));
    end
  end

  always_ff @(posedge clk) begin
    product <= sum;
  end

endmodule
