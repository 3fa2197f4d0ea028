module gv_intra_satd
  import gv_pkg::*;
  import gv_intra_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    input  logic                             in_valid,
    input  gv_intra_tag_t                    in_tag,
    input  logic          [       15:0][7:0] in_src,
    input  logic          [       15:0][7:0] in_pred,
    output logic                             out_valid,
    output gv_intra_tag_t                    out_tag,
    output logic          [BlkSumW-1:0]      out_sum
);

  localparam int unsigned PixW = 8;
  localparam int unsigned CoefW = PixW + 5;

  // residual, both transforms and magnitudes
  logic v_valid;
  gv_intra_tag_t v_tag;
  logic [15:0][CoefW-1:0] v_mag;
  logic [15:0] v_neg;

  gv_hadamard4x4 #(
      .TagT(gv_intra_tag_t),
      .PixW(PixW)
  ) u_hadamard (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (in_valid),
      .in_tag   (in_tag),
      .in_src   (in_src),
      .in_pred  (in_pred),
      .out_valid(v_valid),
      .out_tag  (v_tag),
      .out_mag  (v_mag),
      .out_neg  (v_neg)
  );

  // Block sum in two halves over two cycles. One sum of all 32 terms right
  // after the Hadamard left only a few picoseconds in the whole design.
  logic half_valid;
  gv_intra_tag_t half_tag;
  logic [BlkSumW-1:0] half_sum[2];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      half_valid <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      half_valid <= v_valid;
      out_valid  <= half_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (v_valid) begin
      for (int half = 0; half < 2; half++) begin
        logic [BlkSumW-1:0] sum;
        sum = '0;
        for (int k = 8 * half; k < 8 * half + 8; k++) begin
          sum = sum + BlkSumW'(v_mag[k]) + BlkSumW'(v_neg[k]);
        end
        half_sum[half] <= sum;
      end
      half_tag <= v_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (half_valid) begin
      out_tag <= half_tag;
      out_sum <= half_sum[0] + half_sum[1];
    end
  end

endmodule
