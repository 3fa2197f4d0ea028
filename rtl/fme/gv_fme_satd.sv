module gv_fme_satd
  import gv_pkg::*;
  import gv_fme_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                clear,
    input  logic         [     15:0][15:0][7:0] src_pels,
    input  logic                                in_valid,
    input  pel_row_t                            in_pels,
    input  gv_fme_pass_t                        in_pass,
    input  logic         [      3:0]            in_row,
    output logic                                out_valid,
    output gv_fme_pass_t                        out_pass,
    output logic         [SatdW-1:0]            out_satd
);

  localparam int unsigned DiffW = 9;
  localparam int unsigned RowCoefW = DiffW + 2;
  localparam int unsigned CoefW = RowCoefW + 2;
  localparam int unsigned PartW = CoefW + 2;
  localparam int unsigned QuarterW = PartW + 2;
  localparam int unsigned BandW = QuarterW + 2;
  localparam int unsigned TotalW = SatdW + 1;

  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic signed [RowCoefW-1:0] row_coef_t;
  typedef logic signed [CoefW-1:0] coef_t;

  // residual row
  logic d_valid;
  logic [3:0] d_row;
  gv_fme_pass_t d_pass;
  diff_t [15:0] d_diff;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      d_valid <= 1'b0;
    end else begin
      d_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    d_row  <= in_row;
    d_pass <= in_pass;
    for (int x = 0; x < 16; x++) begin
      d_diff[x] <= diff_t'({1'b0, src_pels[in_row][x]}) - diff_t'({1'b0, in_pels[x]});
    end
  end

  // horizontal transform into the band of four rows
  logic band_valid;
  logic band_last;
  gv_fme_pass_t band_pass;
  row_coef_t [3:0][15:0] band;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      band_valid <= 1'b0;
    end else begin
      band_valid <= d_valid && (d_row[1:0] == 2'd3);
    end
  end

  always_ff @(posedge clk) begin
    if (d_valid) begin
      band_pass <= d_pass;
      band_last <= (d_row == 4'd15);
      for (int blk = 0; blk < 4; blk++) begin
        row_coef_t s01;
        row_coef_t s23;
        row_coef_t d01;
        row_coef_t d23;
        s01 = row_coef_t'(d_diff[4*blk]) + row_coef_t'(d_diff[4*blk+1]);
        s23 = row_coef_t'(d_diff[4*blk+2]) + row_coef_t'(d_diff[4*blk+3]);
        d01 = row_coef_t'(d_diff[4*blk]) - row_coef_t'(d_diff[4*blk+1]);
        d23 = row_coef_t'(d_diff[4*blk+2]) - row_coef_t'(d_diff[4*blk+3]);
        band[d_row[1:0]][4*blk]   <= s01 + s23;
        band[d_row[1:0]][4*blk+1] <= s01 - s23;
        band[d_row[1:0]][4*blk+2] <= d01 - d23;
        band[d_row[1:0]][4*blk+3] <= d01 + d23;
      end
    end
  end

  // vertical transform and magnitudes
  logic a_valid;
  logic a_last;
  gv_fme_pass_t a_pass;
  logic [3:0][15:0][CoefW-1:0] a_mag;
  logic [3:0][15:0] a_neg;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= band_valid;
    end
  end

  always_ff @(posedge clk) begin
    a_last <= band_last;
    a_pass <= band_pass;
    for (int x = 0; x < 16; x++) begin
      coef_t s01;
      coef_t s23;
      coef_t d01;
      coef_t d23;
      coef_t coef[4];
      s01 = coef_t'(band[0][x]) + coef_t'(band[1][x]);
      s23 = coef_t'(band[2][x]) + coef_t'(band[3][x]);
      d01 = coef_t'(band[0][x]) - coef_t'(band[1][x]);
      d23 = coef_t'(band[2][x]) - coef_t'(band[3][x]);
      coef[0] = s01 + s23;
      coef[1] = s01 - s23;
      coef[2] = d01 - d23;
      coef[3] = d01 + d23;
      // a negative coefficient is kept inverted, and its missing one is added
      // in the adder tree below, to keep an incrementer out of this stage
      for (int k = 0; k < 4; k++) begin
        a_neg[k][x] <= coef[k][CoefW-1];
        a_mag[k][x] <= coef[k][CoefW-1] ? CoefW'(~coef[k]) : CoefW'(coef[k]);
      end
    end
  end

  // sums of four magnitudes
  logic part_valid;
  logic part_last;
  gv_fme_pass_t part_pass;
  logic [3:0][3:0][PartW-1:0] part_sum;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      part_valid <= 1'b0;
    end else begin
      part_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    part_last <= a_last;
    part_pass <= a_pass;
    for (int k = 0; k < 4; k++) begin
      for (int g = 0; g < 4; g++) begin
        logic [PartW-1:0] sum;
        sum = '0;
        for (int x = 4 * g; x < 4 * g + 4; x++) begin
          sum = sum + PartW'(a_mag[k][x]) + PartW'(a_neg[k][x]);
        end
        part_sum[k][g] <= sum;
      end
    end
  end

  // quarter sums
  logic q_valid;
  logic q_last;
  gv_fme_pass_t q_pass;
  logic [3:0][QuarterW-1:0] q_sum;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      q_valid <= 1'b0;
    end else begin
      q_valid <= part_valid;
    end
  end

  always_ff @(posedge clk) begin
    q_last <= part_last;
    q_pass <= part_pass;
    for (int k = 0; k < 4; k++) begin
      q_sum[k] <= QuarterW'(part_sum[k][0]) + QuarterW'(part_sum[k][1])
          + QuarterW'(part_sum[k][2]) + QuarterW'(part_sum[k][3]);
    end
  end

  // band sum
  logic b_valid;
  logic b_last;
  gv_fme_pass_t b_pass;
  logic [BandW-1:0] b_sum;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= q_valid;
    end
  end

  always_ff @(posedge clk) begin
    b_last <= q_last;
    b_pass <= q_pass;
    b_sum  <= BandW'(q_sum[0]) + BandW'(q_sum[1]) + BandW'(q_sum[2]) + BandW'(q_sum[3]);
  end

  // accumulation over the four bands of a pass
  logic [TotalW-1:0] total;
  logic [1:0] bands;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bands     <= '0;
      total     <= '0;
      out_valid <= 1'b0;
    end else begin
      out_valid <= b_valid && b_last;
      if (b_valid) begin
        bands <= b_last ? 2'd0 : bands + 1'b1;
        total <= (bands == 2'd0) ? TotalW'(b_sum) : total + TotalW'(b_sum);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      out_pass <= b_pass;
    end
  end

  assign out_satd = SatdW'(total >> 1);

endmodule
