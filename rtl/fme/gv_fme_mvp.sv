module gv_fme_mvp
  import gv_pkg::*;
  import gv_ime_pkg::*;
(
    input  logic                  clk,
    input  logic                  start,
    input  gv_ime_nbr_t           left,
    input  gv_ime_nbr_t           above,
    input  gv_ime_nbr_t           above_right,
    input  gv_ime_nbr_t           above_left,
    output logic signed [MvW-1:0] mvp_x,
    output logic signed [MvW-1:0] mvp_y,
    output logic signed [MvW-1:0] skip_x,
    output logic signed [MvW-1:0] skip_y
);

  function automatic logic signed [MvW-1:0] median3(input logic signed [MvW-1:0] a,
                                                    input logic signed [MvW-1:0] b,
                                                    input logic signed [MvW-1:0] c);
    logic signed [MvW-1:0] low;
    logic signed [MvW-1:0] high;
    low  = (a < b) ? a : b;
    high = (a < b) ? b : a;
    if (c < low) return low;
    if (c > high) return high;
    return c;
  endfunction

  // neighbour substitution
  gv_ime_nbr_t nbr_a;
  gv_ime_nbr_t nbr_b;
  gv_ime_nbr_t nbr_c;
  logic ok_a;
  logic ok_b;
  logic ok_c;
  logic signed [MvW-1:0] ax;
  logic signed [MvW-1:0] ay;
  logic signed [MvW-1:0] bx;
  logic signed [MvW-1:0] by;
  logic signed [MvW-1:0] cx;
  logic signed [MvW-1:0] cy;
  logic signed [MvW-1:0] pred_x;
  logic signed [MvW-1:0] pred_y;
  logic skip_zero;

  always_comb begin
    nbr_a = left;
    nbr_b = above;
    nbr_c = above_right.avail ? above_right : above_left;
    if (!nbr_b.avail && !nbr_c.avail && nbr_a.avail) begin
      nbr_b = nbr_a;
      nbr_c = nbr_a;
    end
    ok_a = nbr_a.avail && nbr_a.inter;
    ok_b = nbr_b.avail && nbr_b.inter;
    ok_c = nbr_c.avail && nbr_c.inter;
    ax   = ok_a ? nbr_a.mv_x : '0;
    ay   = ok_a ? nbr_a.mv_y : '0;
    bx   = ok_b ? nbr_b.mv_x : '0;
    by   = ok_b ? nbr_b.mv_y : '0;
    cx   = ok_c ? nbr_c.mv_x : '0;
    cy   = ok_c ? nbr_c.mv_y : '0;

    // single available reference
    if (ok_a && !ok_b && !ok_c) begin
      pred_x = ax;
      pred_y = ay;
    end else if (!ok_a && ok_b && !ok_c) begin
      pred_x = bx;
      pred_y = by;
    end else if (!ok_a && !ok_b && ok_c) begin
      pred_x = cx;
      pred_y = cy;
    end else begin
      pred_x = median3(ax, bx, cx);
      pred_y = median3(ay, by, cy);
    end

    skip_zero = !left.avail || !above.avail
        || (left.inter && (left.mv_x == '0) && (left.mv_y == '0))
        || (above.inter && (above.mv_x == '0) && (above.mv_y == '0));
  end

  always_ff @(posedge clk) begin
    if (start) begin
      mvp_x  <= pred_x;
      mvp_y  <= pred_y;
      skip_x <= skip_zero ? '0 : pred_x;
      skip_y <= skip_zero ? '0 : pred_y;
    end
  end

endmodule
