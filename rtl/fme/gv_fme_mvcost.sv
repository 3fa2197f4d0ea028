module gv_fme_mvcost
  import gv_pkg::*;
  import gv_ime_pkg::*;
  import gv_fme_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic                        in_valid,
    input  gv_fme_pass_t                in_pass,
    input  logic         [   SatdW-1:0] in_satd,
    input  logic signed  [     MvW-1:0] mvp_x,
    input  logic signed  [     MvW-1:0] mvp_y,
    input  logic         [ LambdaW-1:0] lambda,
    output logic                        out_valid,
    output gv_fme_pass_t                out_pass,
    output logic         [   SatdW-1:0] out_satd,
    output logic         [FmeCostW-1:0] out_cost
);

  localparam int unsigned CodeW = MvdW + 1;
  localparam int unsigned BitsSumW = SeBitsW + 1;
  localparam int unsigned ProductW = LambdaW + BitsSumW;

  // length of se(v) is 2*floor(log2(2|v|)) + 1, and 1 for v = 0
  function automatic logic [SeBitsW-1:0] se_bits(input logic signed [MvdW-1:0] value);
    logic [  CodeW-1:0] twice_magnitude;
    logic [SeBitsW-2:0] msb;
    twice_magnitude = (value < 0) ? CodeW'(-value) << 1 : CodeW'(value) << 1;
    msb = '0;
    for (int bit_index = 0; bit_index < CodeW; bit_index++) begin
      if (twice_magnitude[bit_index]) begin
        msb = (SeBitsW - 1)'(bit_index);
      end
    end
    return {msb, 1'b1};
  endfunction

  logic [3:0] valid_q;
  gv_fme_pass_t [3:0] pass_q;
  logic [3:0][SatdW-1:0] satd_q;
  logic signed [MvdW-1:0] mvd_x_q;
  logic signed [MvdW-1:0] mvd_y_q;
  logic [BitsSumW-1:0] bits_q;
  logic [LambdaW-1:0] lambda_q;
  logic [ProductW-1:0] product_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    pass_q <= {pass_q[2:0], in_pass};
    satd_q <= {satd_q[2:0], in_satd};
  end

  // vector difference
  always_ff @(posedge clk) begin
    mvd_x_q  <= MvdW'(in_pass.mv_x) - MvdW'(mvp_x);
    mvd_y_q  <= MvdW'(in_pass.mv_y) - MvdW'(mvp_y);
    lambda_q <= lambda;
  end

  // code lengths
  always_ff @(posedge clk) begin
    bits_q <= BitsSumW'(se_bits(mvd_x_q)) + BitsSumW'(se_bits(mvd_y_q));
  end

  // lambda multiply, registered on both sides
  always_ff @(posedge clk) begin
    product_q <= ProductW'(lambda_q) * ProductW'(bits_q);
  end

  always_ff @(posedge clk) begin
    out_cost <= FmeCostW'(satd_q[2]) + FmeCostW'(product_q);
  end

  assign out_valid = valid_q[3];
  assign out_pass  = pass_q[3];
  assign out_satd  = satd_q[3];

endmodule
