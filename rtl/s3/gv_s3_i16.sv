module gv_s3_i16
  import gv_pkg::*;
  import gv_s3_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start,
    input  logic                 abort,
    input  i16_mode_e            mode,
    input  logic                 avail_left,
    input  logic                 avail_above,
    input  row_t                 above,
    input  logic      [PixW-1:0] corner,
    input  row_t                 left,
    output logic                 row_valid,
    output logic      [     3:0] row_idx,
    output row_t                 row_pix,
    output logic                 busy
);

  localparam int unsigned Setup = 6;
  localparam int unsigned DiffW = PixW + 1;
  localparam int unsigned PairW = 13;
  localparam int unsigned GradW = 15;

  logic        [ Setup-1:0] stage;
  logic                     rows_on;
  logic        [       3:0] row_count;

  // first stage: differences and pair sums
  logic signed [ DiffW-1:0] diff_h    [    8];
  logic signed [ DiffW-1:0] diff_v    [    8];
  logic        [ DiffW-1:0] pair_top  [    8];
  logic        [ DiffW-1:0] pair_left [    8];

  // second stage: weighted pairs and quads
  logic signed [ PairW-1:0] weight_h  [    4];
  logic signed [ PairW-1:0] weight_v  [    4];
  logic        [   DiffW:0] quad_top  [    4];
  logic        [   DiffW:0] quad_left [    4];

  // third stage: gradients and sums
  logic signed [ GradW-1:0] grad_h;
  logic signed [ GradW-1:0] grad_v;
  logic        [      12:0] sum_top;
  logic        [      12:0] sum_left;

  // fourth stage: plane coefficients and dc
  logic signed [PlaneW-1:0] coef_b;
  logic signed [PlaneW-1:0] coef_c;
  logic signed [PlaneW-1:0] coef_a;
  logic        [  PixW-1:0] dc;

  // fifth and sixth stages: row 0 base and column terms, then row 0
  logic signed [PlaneW-1:0] base;
  logic signed [PlaneW-1:0] column    [Lanes];
  logic signed [PlaneW-1:0] acc       [Lanes];

  logic        [    PixW:0] far_sum;

  // sample idx of a neighbour row, -1 being the corner
  function automatic logic [PixW-1:0] edge_sample(
      input row_t samples, input logic [PixW-1:0] corner_sample, input int idx);
    return (idx < 0) ? corner_sample : samples[idx[3:0]];
  endfunction

  assign busy = (stage != '0) || rows_on || row_valid;
  assign far_sum = (PixW + 1)'(left[15]) + (PixW + 1)'(above[15]);

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      stage <= '0;
    end else begin
      stage <= {stage[Setup-2:0], start};
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      for (int k = 0; k < 8; k++) begin
        diff_h[k]    <= DiffW'(above[8+k]) - DiffW'(edge_sample(above, corner, 6 - k));
        diff_v[k]    <= DiffW'(left[8+k]) - DiffW'(edge_sample(left, corner, 6 - k));
        pair_top[k]  <= DiffW'(above[2*k]) + DiffW'(above[2*k+1]);
        pair_left[k] <= DiffW'(left[2*k]) + DiffW'(left[2*k+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage[0]) begin
      for (int j = 0; j < 4; j++) begin
        weight_h[j] <= PairW'(times_small(
            PlaneW'(diff_h[2*j]), 2 * j + 1
        )) + PairW'(times_small(
            PlaneW'(diff_h[2*j+1]), 2 * j + 2
        ));
        weight_v[j] <= PairW'(times_small(
            PlaneW'(diff_v[2*j]), 2 * j + 1
        )) + PairW'(times_small(
            PlaneW'(diff_v[2*j+1]), 2 * j + 2
        ));
        quad_top[j] <= (DiffW + 1)'(pair_top[2*j]) + (DiffW + 1)'(pair_top[2*j+1]);
        quad_left[j] <= (DiffW + 1)'(pair_left[2*j]) + (DiffW + 1)'(pair_left[2*j+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage[1]) begin
      grad_h   <= (GradW'(weight_h[0]) + GradW'(weight_h[1])) +
                  (GradW'(weight_h[2]) + GradW'(weight_h[3]));
      grad_v   <= (GradW'(weight_v[0]) + GradW'(weight_v[1])) +
                  (GradW'(weight_v[2]) + GradW'(weight_v[3]));
      sum_top <= (13'(quad_top[0]) + 13'(quad_top[1])) + (13'(quad_top[2]) + 13'(quad_top[3]));
      sum_left <= (13'(quad_left[0]) + 13'(quad_left[1])) + (13'(quad_left[2]) + 13'(quad_left[3]));
    end
  end

  // plane coefficients, a with the rounding 16 folded in, and dc
  always_ff @(posedge clk) begin
    if (stage[2]) begin
      coef_b <= (times_small(PlaneW'(grad_h), 5) + PlaneW'(32)) >>> 6;
      coef_c <= (times_small(PlaneW'(grad_v), 5) + PlaneW'(32)) >>> 6;
      coef_a <= PlaneW'({far_sum, 4'b0000}) + PlaneW'(16);
      unique case ({
        avail_left, avail_above
      })
        2'b11:   dc <= PixW'((sum_top + sum_left + 13'd16) >> 5);
        2'b10:   dc <= round_shift(sum_left, 4);
        2'b01:   dc <= round_shift(sum_top, 4);
        default: dc <= 8'd128;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (stage[3]) begin
      base <= coef_a - times_small(coef_c, 7);
      for (int x = 0; x < Lanes; x++) begin
        column[x] <= times_small(coef_b, x - 7);
      end
    end
    if (stage[4]) begin
      for (int x = 0; x < Lanes; x++) begin
        column[x] <= base + column[x];
      end
    end
  end

  // rows, one a cycle, with the plane accumulators stepping by c
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      rows_on   <= 1'b0;
      row_count <= '0;
      row_valid <= 1'b0;
    end else begin
      row_valid <= rows_on;
      if (stage[Setup-1]) begin
        rows_on   <= 1'b1;
        row_count <= '0;
      end else if (rows_on) begin
        row_count <= row_count + 1'b1;
        rows_on   <= (row_count != 4'd15);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage[Setup-1]) begin
      for (int x = 0; x < Lanes; x++) begin
        acc[x] <= column[x];
      end
    end else if (rows_on) begin
      for (int x = 0; x < Lanes; x++) begin
        acc[x] <= acc[x] + coef_c;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rows_on) begin
      row_idx <= row_count;
      for (int x = 0; x < Lanes; x++) begin
        unique case (mode)
          I16_VERTICAL:   row_pix[x] <= above[x];
          I16_HORIZONTAL: row_pix[x] <= left[row_count];
          I16_DC:         row_pix[x] <= dc;
          default:        row_pix[x] <= clip_pixel(acc[x]);
        endcase
      end
    end
  end

endmodule
