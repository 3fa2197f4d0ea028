module gv_s3_chroma
  import gv_pkg::*;
  import gv_s3_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  logic                    abort,
    input  chroma_mode_e            mode,
    input  logic                    avail_left,
    input  logic                    avail_above,
    input  row_t                    above,
    input  logic         [PixW-1:0] corner_cb,
    input  logic         [PixW-1:0] corner_cr,
    input  row_t                    left,
    output logic                    row_valid,
    output logic         [     2:0] row_idx,
    output row_t                    row_pix,
    output logic                    busy
);

  localparam int unsigned Setup = 6;
  localparam int unsigned Side = 8;
  localparam int unsigned DiffW = PixW + 1;
  localparam int unsigned GradW = 13;
  localparam int unsigned ScaledW = GradW + 6;

  logic        [  Setup-1:0] stage;
  logic                      rows_on;
  logic        [        2:0] row_count;

  logic signed [  DiffW-1:0] diff_h    [2] [   4];
  logic signed [  DiffW-1:0] diff_v    [2] [   4];
  logic        [  DiffW-1:0] pair_top  [2] [   4];
  logic        [  DiffW-1:0] pair_left [2] [   4];
  logic signed [  GradW-1:0] weight_h  [2] [   2];
  logic signed [  GradW-1:0] weight_v  [2] [   2];
  logic        [    DiffW:0] quad_top  [2] [   2];
  logic        [    DiffW:0] quad_left [2] [   2];
  logic signed [  GradW-1:0] grad_h    [2];
  logic signed [  GradW-1:0] grad_v    [2];
  logic        [   PixW-1:0] dc        [2] [   4];
  logic signed [ScaledW-1:0] scaled_h  [2];
  logic signed [ScaledW-1:0] scaled_v  [2];
  logic signed [ PlaneW-1:0] coef_b    [2];
  logic signed [ PlaneW-1:0] coef_c    [2];
  logic signed [ PlaneW-1:0] coef_a    [2];
  logic signed [ PlaneW-1:0] base      [2];
  logic signed [ PlaneW-1:0] column    [2] [Side];
  logic signed [ PlaneW-1:0] acc       [2] [Side];
  logic        [     PixW:0] far_sum   [2];

  function automatic logic [PixW-1:0] edge_sample(
      input row_t samples, input logic [PixW-1:0] corner_sample, input int comp, input int idx);
    return (idx < 0) ? corner_sample : samples[Side*comp+idx];
  endfunction

  // dc of one 4x4 chroma block from the sums of its own top and left sides
  function automatic logic [PixW-1:0] block_dc(input logic [DiffW:0] top,
                                               input logic [DiffW:0] side, input logic use_top,
                                               input logic use_side);
    unique case ({
      use_top, use_side
    })
      2'b11:   return PixW'((13'(top) + 13'(side) + 13'd4) >> 3);
      2'b10:   return round_shift(13'(top), 2);
      2'b01:   return round_shift(13'(side), 2);
      default: return 8'd128;
    endcase
  endfunction

  assign busy = (stage != '0) || rows_on || row_valid;

  always_comb begin
    for (int comp = 0; comp < 2; comp++) begin
      far_sum[comp] = (PixW + 1)'(left[Side*comp+Side-1]) + (PixW + 1)'(above[Side*comp+Side-1]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      stage <= '0;
    end else begin
      stage <= {stage[Setup-2:0], start};
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      for (int comp = 0; comp < 2; comp++) begin
        for (int k = 0; k < 4; k++) begin
          diff_h[comp][k] <= DiffW'(above[Side*comp+4+k]) - DiffW'(edge_sample(
              above, (comp != 0) ? corner_cr : corner_cb, comp, 2 - k
          ));
          diff_v[comp][k] <= DiffW'(left[Side*comp+4+k]) - DiffW'(edge_sample(
              left, (comp != 0) ? corner_cr : corner_cb, comp, 2 - k
          ));
          pair_top[comp][k] <= DiffW'(above[Side*comp+2*k]) + DiffW'(above[Side*comp+2*k+1]);
          pair_left[comp][k] <= DiffW'(left[Side*comp+2*k]) + DiffW'(left[Side*comp+2*k+1]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage[0]) begin
      for (int comp = 0; comp < 2; comp++) begin
        for (int j = 0; j < 2; j++) begin
          weight_h[comp][j] <= GradW'(times_small(
              PlaneW'(diff_h[comp][2*j]), 2 * j + 1
          )) + GradW'(times_small(
              PlaneW'(diff_h[comp][2*j+1]), 2 * j + 2
          ));
          weight_v[comp][j] <= GradW'(times_small(
              PlaneW'(diff_v[comp][2*j]), 2 * j + 1
          )) + GradW'(times_small(
              PlaneW'(diff_v[comp][2*j+1]), 2 * j + 2
          ));
          quad_top[comp][j] <= (DiffW + 1)'(pair_top[comp][2*j]) +
                               (DiffW + 1)'(pair_top[comp][2*j+1]);
          quad_left[comp][j] <= (DiffW + 1)'(pair_left[comp][2*j]) +
                                (DiffW + 1)'(pair_left[comp][2*j+1]);
        end
      end
    end
  end

  // the dc of blocks 1 and 2 falls back to the other side when its own is missing
  always_ff @(posedge clk) begin
    if (stage[1]) begin
      for (int comp = 0; comp < 2; comp++) begin
        grad_h[comp] <= weight_h[comp][0] + weight_h[comp][1];
        grad_v[comp] <= weight_v[comp][0] + weight_v[comp][1];
        dc[comp][0] <= block_dc(quad_top[comp][0], quad_left[comp][0], avail_above, avail_left);
        dc[comp][1] <= avail_above ? block_dc(
            quad_top[comp][1], quad_left[comp][0], 1'b1, 1'b0
        ) : block_dc(
            quad_top[comp][1], quad_left[comp][0], 1'b0, avail_left
        );
        dc[comp][2] <= avail_left ? block_dc(
            quad_top[comp][0], quad_left[comp][1], 1'b0, 1'b1
        ) : block_dc(
            quad_top[comp][0], quad_left[comp][1], avail_above, 1'b0
        );
        dc[comp][3] <= block_dc(quad_top[comp][1], quad_left[comp][1], avail_above, avail_left);
      end
    end
  end

  // plane coefficients, a with the rounding 16 folded in
  always_comb begin
    for (int comp = 0; comp < 2; comp++) begin
      scaled_h[comp] = (ScaledW'(grad_h[comp]) <<< 5) + (ScaledW'(grad_h[comp]) <<< 1) +
                       ScaledW'(32);
      scaled_v[comp] = (ScaledW'(grad_v[comp]) <<< 5) + (ScaledW'(grad_v[comp]) <<< 1) +
                       ScaledW'(32);
    end
  end

  always_ff @(posedge clk) begin
    if (stage[2]) begin
      for (int comp = 0; comp < 2; comp++) begin
        coef_b[comp] <= PlaneW'(scaled_h[comp] >>> 6);
        coef_c[comp] <= PlaneW'(scaled_v[comp] >>> 6);
        coef_a[comp] <= PlaneW'({far_sum[comp], 4'b0000}) + PlaneW'(16);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage[3]) begin
      for (int comp = 0; comp < 2; comp++) begin
        base[comp] <= coef_a[comp] - times_small(coef_c[comp], 3);
        for (int x = 0; x < Side; x++) begin
          column[comp][x] <= times_small(coef_b[comp], x - 3);
        end
      end
    end
    if (stage[4]) begin
      for (int comp = 0; comp < 2; comp++) begin
        for (int x = 0; x < Side; x++) begin
          column[comp][x] <= base[comp] + column[comp][x];
        end
      end
    end
  end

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
        rows_on   <= (row_count != 3'd7);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int comp = 0; comp < 2; comp++) begin
      for (int x = 0; x < Side; x++) begin
        if (stage[Setup-1]) begin
          acc[comp][x] <= column[comp][x];
        end else if (rows_on) begin
          acc[comp][x] <= acc[comp][x] + coef_c[comp];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rows_on) begin
      row_idx <= row_count;
      for (int comp = 0; comp < 2; comp++) begin
        for (int x = 0; x < Side; x++) begin
          unique case (mode)
            CHROMA_DC: row_pix[Side*comp+x] <= dc[comp][{row_count[2], 1'(x/4)}];
            CHROMA_HORIZONTAL: row_pix[Side*comp+x] <= left[Side*comp+int'(row_count)];
            CHROMA_VERTICAL: row_pix[Side*comp+x] <= above[Side*comp+x];
            default: row_pix[Side*comp+x] <= clip_pixel(acc[comp][x]);
          endcase
        end
      end
    end
  end

endmodule
