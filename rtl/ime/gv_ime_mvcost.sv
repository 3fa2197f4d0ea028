module gv_ime_mvcost
  import gv_pkg::*;
  import gv_ime_pkg::*;
(
    input  logic                      clk,
    input  logic signed [  PosXW-1:0] pos_x,
    input  logic signed [  PosYW-1:0] pos_y,
    input  logic signed [    MvW-1:0] mvp_x,
    input  logic signed [    MvW-1:0] mvp_y,
    input  logic        [LambdaW-1:0] lambda,
    output logic        [MvCostW-1:0] mv_cost
);

  localparam int unsigned MvdW = MvW + 2;
  localparam int unsigned CodeW = MvdW + 1;

  logic signed [   MvdW-1:0] mvd_x_q;
  logic signed [   MvdW-1:0] mvd_y_q;
  logic        [MvBitsW-1:0] bits_x_q;
  logic        [MvBitsW-1:0] bits_y_q;
  logic        [  MvBitsW:0] bits_sum_q;
  logic        [LambdaW-1:0] lambda_q;
  logic        [MvCostW-1:0] product;

  // se(v) length 2*floor(log2(code + 1)) + 1, where code + 1 has the leading
  // one of 2|v| for every v other than 0
  function automatic logic [MvBitsW-1:0] se_bits(input logic signed [MvdW-1:0] value);
    logic [  CodeW-1:0] twice_magnitude;
    logic [MvBitsW-1:0] msb;
    twice_magnitude = (value < 0) ? CodeW'(-value) << 1 : CodeW'(value) << 1;
    msb = '0;
    for (int bit_index = 0; bit_index < CodeW; bit_index++) begin
      if (twice_magnitude[bit_index]) begin
        msb = MvBitsW'(bit_index);
      end
    end
    return MvBitsW'({msb, 1'b1});
  endfunction

  // vector difference
  always_ff @(posedge clk) begin
    mvd_x_q  <= (MvdW'(pos_x) <<< 2) - MvdW'(mvp_x);
    mvd_y_q  <= (MvdW'(pos_y) <<< 2) - MvdW'(mvp_y);
    lambda_q <= lambda;
  end

  // code lengths
  always_ff @(posedge clk) begin
    bits_x_q <= se_bits(mvd_x_q);
    bits_y_q <= se_bits(mvd_y_q);
  end

  always_ff @(posedge clk) begin
    bits_sum_q <= (MvBitsW + 1)'(bits_x_q) + (MvBitsW + 1)'(bits_y_q);
  end

  // lambda multiply, registered on both sides
  assign product = MvCostW'(lambda_q) * MvCostW'(bits_sum_q);

  always_ff @(posedge clk) begin
    mv_cost <= product;
  end

endmodule
