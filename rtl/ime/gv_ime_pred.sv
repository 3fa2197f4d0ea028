module gv_ime_pred
  import gv_pkg::*;
  import gv_ime_pkg::*;
(
    input  logic                    clk,
    input  logic                    left_avail,
    input  logic signed [  MvW-1:0] left_mv_x,
    input  logic signed [  MvW-1:0] left_mv_y,
    input  gv_ime_nbr_t             above,
    input  gv_ime_nbr_t             above_right,
    input  gv_ime_nbr_t             above_left,
    output logic signed [  MvW-1:0] mvp_x,
    output logic signed [  MvW-1:0] mvp_y,
    output logic signed [PosXW-1:0] start_x,
    output logic signed [PosYW-1:0] start_y
);

  localparam int RangeX = SearchRangeX;
  localparam int RangeY = SearchRangeY;

  gv_ime_nbr_t           nbr_b;
  gv_ime_nbr_t           nbr_c;
  logic                  a_avail;
  logic                  b_avail;
  logic                  c_avail;
  logic                  a_ok;
  logic                  b_ok;
  logic                  c_ok;

  logic signed [MvW-1:0] a_x_q;
  logic signed [MvW-1:0] a_y_q;
  logic signed [MvW-1:0] b_x_q;
  logic signed [MvW-1:0] b_y_q;
  logic signed [MvW-1:0] c_x_q;
  logic signed [MvW-1:0] c_y_q;
  logic        [    2:0] ok_q;

  logic signed [MvW-1:0] median_x;
  logic signed [MvW-1:0] median_y;
  logic signed [MvW-2:0] full_x;
  logic signed [MvW-2:0] full_y;

  // The three compares run side by side and only select the middle value,
  // because a chain of compares does not fit the cycle at the top.
  function automatic logic signed [MvW-1:0] median3(input logic signed [MvW-1:0] a,
                                                    input logic signed [MvW-1:0] b,
                                                    input logic signed [MvW-1:0] c);
    logic a_below_b;
    logic b_below_c;
    logic a_below_c;
    a_below_b = (a < b);
    b_below_c = (b < c);
    a_below_c = (a < c);
    if (a_below_b == b_below_c) begin
      return b;
    end else if (a_below_b) begin
      return a_below_c ? c : a;
    end else begin
      return a_below_c ? a : c;
    end
  endfunction

  // neighbour substitution
  always_comb begin
    nbr_c   = above_right.avail ? above_right : above_left;
    nbr_b   = above;
    a_avail = left_avail;
    b_avail = nbr_b.avail;
    c_avail = nbr_c.avail;
    a_ok    = a_avail;
    b_ok    = b_avail && nbr_b.inter;
    c_ok    = c_avail && nbr_c.inter;
    if (!b_avail && !c_avail && a_avail) begin
      b_ok = 1'b1;
      c_ok = 1'b1;
      nbr_b.mv_x = left_mv_x;
      nbr_b.mv_y = left_mv_y;
      nbr_c.mv_x = left_mv_x;
      nbr_c.mv_y = left_mv_y;
    end
  end

  always_ff @(posedge clk) begin
    a_x_q <= a_ok ? left_mv_x : '0;
    a_y_q <= a_ok ? left_mv_y : '0;
    b_x_q <= b_ok ? nbr_b.mv_x : '0;
    b_y_q <= b_ok ? nbr_b.mv_y : '0;
    c_x_q <= c_ok ? nbr_c.mv_x : '0;
    c_y_q <= c_ok ? nbr_c.mv_y : '0;
    ok_q  <= {a_ok, b_ok, c_ok};
  end

  // median, or the only neighbour with reference 0
  always_comb begin
    case (ok_q)
      3'b100: begin
        median_x = a_x_q;
        median_y = a_y_q;
      end
      3'b010: begin
        median_x = b_x_q;
        median_y = b_y_q;
      end
      3'b001: begin
        median_x = c_x_q;
        median_y = c_y_q;
      end
      default: begin
        median_x = median3(a_x_q, b_x_q, c_x_q);
        median_y = median3(a_y_q, b_y_q, c_y_q);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    mvp_x <= median_x;
    mvp_y <= median_y;
  end

  // nearest full-pel position, halves upwards, then the range clamp
  always_comb begin
    full_x = (MvW - 1)'(((MvW + 1)'(mvp_x) + (MvW + 1)'(2)) >>> 2);
    full_y = (MvW - 1)'(((MvW + 1)'(mvp_y) + (MvW + 1)'(2)) >>> 2);
  end

  always_ff @(posedge clk) begin
    if (full_x > (MvW - 1)'(RangeX)) begin
      start_x <= PosXW'(RangeX);
    end else if (full_x < -(MvW - 1)'(RangeX)) begin
      start_x <= -PosXW'(RangeX);
    end else begin
      start_x <= PosXW'(full_x);
    end
    if (full_y > (MvW - 1)'(RangeY)) begin
      start_y <= PosYW'(RangeY);
    end else if (full_y < -(MvW - 1)'(RangeY)) begin
      start_y <= -PosYW'(RangeY);
    end else begin
      start_y <= PosYW'(full_y);
    end
  end

endmodule
