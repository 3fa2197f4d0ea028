module gv_fme_interp
  import gv_pkg::*;
  import gv_fme_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    input  logic                       in_valid,
    input  ref_row_t                   in_pels,
    input  gv_fme_pass_t               in_pass,
    input  logic         [RowIdxW-1:0] in_index,
    output logic                       out_valid,
    output pel_row_t                   out_pels,
    output gv_fme_pass_t               out_pass,
    output logic         [        3:0] out_row
);

  localparam int unsigned Cols = 17;
  localparam int unsigned PairW = 9;
  localparam int unsigned Tap1W = 15;
  localparam int unsigned PairBW = 16;
  localparam int unsigned Tap2W = 21;
  localparam int unsigned Window = 6;
  localparam int unsigned FirstOut = Window - 1;

  typedef logic signed [Tap1W-1:0] tap1_t;
  typedef logic signed [PairBW-1:0] pair_b_t;
  typedef logic signed [Tap2W-1:0] tap2_t;

  function automatic logic [7:0] clip_pel(input logic signed [Tap2W-1:0] value);
    if (value < 0) return 8'd0;
    if (value > 255) return 8'd255;
    return value[7:0];
  endfunction

  function automatic logic [7:0] average(input logic [7:0] a, input logic [7:0] b);
    return 8'((9'(a) + 9'(b) + 9'd1) >> 1);
  endfunction

  typedef struct packed {
    gv_fme_pass_t       pass;
    logic [RowIdxW-1:0] index;
  } row_tag_t;

  // horizontal tap pairs
  logic h1_valid;
  row_tag_t h1_tag;
  logic [Cols-1:0][7:0] h1_pels;
  logic [15:0][PairW-1:0] h1_outer;
  logic [15:0][PairW-1:0] h1_middle;
  logic [15:0][PairW-1:0] h1_inner;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      h1_valid <= 1'b0;
    end else begin
      h1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    h1_tag <= row_tag_t'{in_pass, in_index};
    for (int c = 0; c < Cols; c++) begin
      h1_pels[c] <= in_pels[c+2];
    end
    for (int x = 0; x < 16; x++) begin
      h1_outer[x]  <= PairW'(in_pels[x]) + PairW'(in_pels[x+5]);
      h1_middle[x] <= PairW'(in_pels[x+1]) + PairW'(in_pels[x+4]);
      h1_inner[x]  <= PairW'(in_pels[x+2]) + PairW'(in_pels[x+3]);
    end
  end

  // horizontal six-tap sum
  logic h2_valid;
  row_tag_t h2_tag;
  logic [Cols-1:0][7:0] h2_pels;
  tap1_t [15:0] h2_sum;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      h2_valid <= 1'b0;
    end else begin
      h2_valid <= h1_valid;
    end
  end

  always_ff @(posedge clk) begin
    h2_tag  <= h1_tag;
    h2_pels <= h1_pels;
    for (int x = 0; x < 16; x++) begin
      h2_sum[x] <= (Tap1W'(h1_inner[x]) << 4) + (Tap1W'(h1_inner[x]) << 2)
          + Tap1W'(h1_outer[x]) - (Tap1W'(h1_middle[x]) << 2) - Tap1W'(h1_middle[x]);
    end
  end

  // row entry: integer samples, unrounded and rounded half samples
  typedef struct packed {
    logic [Cols-1:0][7:0] full;
    tap1_t [15:0]         half_raw;
    logic [15:0][7:0]     half;
  } entry_t;

  logic h3_valid;
  row_tag_t h3_tag;
  entry_t h3_entry;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      h3_valid <= 1'b0;
    end else begin
      h3_valid <= h2_valid;
    end
  end

  always_ff @(posedge clk) begin
    h3_tag <= h2_tag;
    h3_entry.full <= h2_pels;
    h3_entry.half_raw <= h2_sum;
    for (int x = 0; x < 16; x++) begin
      h3_entry.half[x] <= clip_pel((Tap2W'(h2_sum[x]) + Tap2W'(16)) >>> 5);
    end
  end

  // six-row window, shifted on every row
  entry_t [Window-2:0] rows_q;
  entry_t [Window-1:0] rows;

  always_ff @(posedge clk) begin
    if (h3_valid) begin
      rows_q <= {h3_entry, rows_q[Window-2:1]};
    end
  end

  assign rows = {h3_entry, rows_q};

  // vertical tap pairs
  logic v1_valid;
  row_tag_t v1_tag;
  logic [Cols-1:0][PairW-1:0] v1_outer;
  logic [Cols-1:0][PairW-1:0] v1_middle;
  logic [Cols-1:0][PairW-1:0] v1_inner;
  pair_b_t [15:0] v1_outer_b;
  pair_b_t [15:0] v1_middle_b;
  pair_b_t [15:0] v1_inner_b;
  logic [Cols-1:0][7:0] v1_full;
  logic [Cols-1:0][7:0] v1_full_below;
  logic [15:0][7:0] v1_half;
  logic [15:0][7:0] v1_half_below;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      v1_valid <= 1'b0;
    end else begin
      v1_valid <= h3_valid && (h3_tag.index >= RowIdxW'(FirstOut));
    end
  end

  always_ff @(posedge clk) begin
    v1_tag <= h3_tag;
    for (int x = 0; x < Cols; x++) begin
      v1_outer[x]  <= PairW'(rows[0].full[x]) + PairW'(rows[5].full[x]);
      v1_middle[x] <= PairW'(rows[1].full[x]) + PairW'(rows[4].full[x]);
      v1_inner[x]  <= PairW'(rows[2].full[x]) + PairW'(rows[3].full[x]);
    end
    for (int x = 0; x < 16; x++) begin
      v1_outer_b[x]  <= PairBW'(rows[0].half_raw[x]) + PairBW'(rows[5].half_raw[x]);
      v1_middle_b[x] <= PairBW'(rows[1].half_raw[x]) + PairBW'(rows[4].half_raw[x]);
      v1_inner_b[x]  <= PairBW'(rows[2].half_raw[x]) + PairBW'(rows[3].half_raw[x]);
    end
    v1_full       <= rows[2].full;
    v1_full_below <= rows[3].full;
    v1_half       <= rows[2].half;
    v1_half_below <= rows[3].half;
  end

  // vertical six-tap sums
  logic v2_valid;
  row_tag_t v2_tag;
  tap1_t [Cols-1:0] v2_sum;
  tap2_t [15:0] v2_sum_b;
  logic [Cols-1:0][7:0] v2_full;
  logic [Cols-1:0][7:0] v2_full_below;
  logic [15:0][7:0] v2_half;
  logic [15:0][7:0] v2_half_below;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      v2_valid <= 1'b0;
    end else begin
      v2_valid <= v1_valid;
    end
  end

  always_ff @(posedge clk) begin
    v2_tag        <= v1_tag;
    v2_full       <= v1_full;
    v2_full_below <= v1_full_below;
    v2_half       <= v1_half;
    v2_half_below <= v1_half_below;
    for (int x = 0; x < Cols; x++) begin
      v2_sum[x] <= (Tap1W'(v1_inner[x]) << 4) + (Tap1W'(v1_inner[x]) << 2)
          + Tap1W'(v1_outer[x]) - (Tap1W'(v1_middle[x]) << 2) - Tap1W'(v1_middle[x]);
    end
    for (int x = 0; x < 16; x++) begin
      v2_sum_b[x] <= (Tap2W'(v1_inner_b[x]) <<< 4) + (Tap2W'(v1_inner_b[x]) <<< 2)
          + Tap2W'(v1_outer_b[x]) - (Tap2W'(v1_middle_b[x]) <<< 2) - Tap2W'(v1_middle_b[x]);
    end
  end

  // rounding of the vertical and centre half samples
  logic v3_valid;
  row_tag_t v3_tag;
  logic [Cols-1:0][7:0] v3_vert;
  logic [15:0][7:0] v3_centre;
  logic [Cols-1:0][7:0] v3_full;
  logic [Cols-1:0][7:0] v3_full_below;
  logic [15:0][7:0] v3_half;
  logic [15:0][7:0] v3_half_below;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      v3_valid <= 1'b0;
    end else begin
      v3_valid <= v2_valid;
    end
  end

  always_ff @(posedge clk) begin
    v3_tag        <= v2_tag;
    v3_full       <= v2_full;
    v3_full_below <= v2_full_below;
    v3_half       <= v2_half;
    v3_half_below <= v2_half_below;
    for (int x = 0; x < Cols; x++) begin
      v3_vert[x] <= clip_pel((Tap2W'(v2_sum[x]) + Tap2W'(16)) >>> 5);
    end
    for (int x = 0; x < 16; x++) begin
      v3_centre[x] <= clip_pel((v2_sum_b[x] + Tap2W'(512)) >>> 10);
    end
  end

  // quarter sample selection, clause 8.4.2.2.1
  logic [1:0] frac_x;
  logic [1:0] frac_y;

  assign frac_x = v3_tag.pass.mv_x[1:0];
  assign frac_y = v3_tag.pass.mv_y[1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= v3_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_pass <= v3_tag.pass;
    out_row  <= 4'(v3_tag.index - RowIdxW'(FirstOut));
    for (int x = 0; x < 16; x++) begin
      logic [7:0] first;
      logic [7:0] second;
      unique case ({
        frac_y, frac_x
      })
        4'b00_00: begin
          first  = v3_full[x];
          second = v3_full[x];
        end
        4'b00_01: begin
          first  = v3_full[x];
          second = v3_half[x];
        end
        4'b00_10: begin
          first  = v3_half[x];
          second = v3_half[x];
        end
        4'b00_11: begin
          first  = v3_full[x+1];
          second = v3_half[x];
        end
        4'b01_00: begin
          first  = v3_full[x];
          second = v3_vert[x];
        end
        4'b01_01: begin
          first  = v3_half[x];
          second = v3_vert[x];
        end
        4'b01_10: begin
          first  = v3_half[x];
          second = v3_centre[x];
        end
        4'b01_11: begin
          first  = v3_half[x];
          second = v3_vert[x+1];
        end
        4'b10_00: begin
          first  = v3_vert[x];
          second = v3_vert[x];
        end
        4'b10_01: begin
          first  = v3_vert[x];
          second = v3_centre[x];
        end
        4'b10_10: begin
          first  = v3_centre[x];
          second = v3_centre[x];
        end
        4'b10_11: begin
          first  = v3_centre[x];
          second = v3_vert[x+1];
        end
        4'b11_00: begin
          first  = v3_full_below[x];
          second = v3_vert[x];
        end
        4'b11_01: begin
          first  = v3_vert[x];
          second = v3_half_below[x];
        end
        4'b11_10: begin
          first  = v3_centre[x];
          second = v3_half_below[x];
        end
        default: begin
          first  = v3_vert[x+1];
          second = v3_half_below[x];
        end
      endcase
      out_pels[x] <= average(first, second);
    end
  end

endmodule
