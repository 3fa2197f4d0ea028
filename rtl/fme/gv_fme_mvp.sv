module gv_fme_mvp
  import gv_pkg::*;
  import gv_ime_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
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

  // The three comparisons are made side by side, to keep a second comparison
  // behind the first one's select out of the path to the registers.
  function automatic logic signed [MvW-1:0] median3(input logic signed [MvW-1:0] a,
                                                    input logic signed [MvW-1:0] b,
                                                    input logic signed [MvW-1:0] c);
    logic a_below_b;
    logic a_below_c;
    logic b_below_c;
    a_below_b = a < b;
    a_below_c = a < c;
    b_below_c = b < c;
    if (a_below_b != a_below_c) return a;
    if (a_below_b == b_below_c) return b;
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
    ax = ok_a ? nbr_a.mv_x : '0;
    ay = ok_a ? nbr_a.mv_y : '0;
    bx = ok_b ? nbr_b.mv_x : '0;
    by = ok_b ? nbr_b.mv_y : '0;
    cx = ok_c ? nbr_c.mv_x : '0;
    cy = ok_c ? nbr_c.mv_y : '0;

    skip_zero = !left.avail || !above.avail
        || (left.inter && (left.mv_x == '0) && (left.mv_y == '0))
        || (above.inter && (above.mv_x == '0) && (above.mv_y == '0));
  end

  // substituted neighbours
  logic ok_a_q;
  logic ok_b_q;
  logic ok_c_q;
  logic signed [MvW-1:0] ax_q;
  logic signed [MvW-1:0] ay_q;
  logic signed [MvW-1:0] bx_q;
  logic signed [MvW-1:0] by_q;
  logic signed [MvW-1:0] cx_q;
  logic signed [MvW-1:0] cy_q;
  logic skip_zero_q;
  logic start_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      ok_a_q      <= ok_a;
      ok_b_q      <= ok_b;
      ok_c_q      <= ok_c;
      ax_q        <= ax;
      ay_q        <= ay;
      bx_q        <= bx;
      by_q        <= by;
      cx_q        <= cx;
      cy_q        <= cy;
      skip_zero_q <= skip_zero;
    end
  end

  // median and single reference
  logic signed [MvW-1:0] pred_x;
  logic signed [MvW-1:0] pred_y;

  always_comb begin
    if (ok_a_q && !ok_b_q && !ok_c_q) begin
      pred_x = ax_q;
      pred_y = ay_q;
    end else if (!ok_a_q && ok_b_q && !ok_c_q) begin
      pred_x = bx_q;
      pred_y = by_q;
    end else if (!ok_a_q && !ok_b_q && ok_c_q) begin
      pred_x = cx_q;
      pred_y = cy_q;
    end else begin
      pred_x = median3(ax_q, bx_q, cx_q);
      pred_y = median3(ay_q, by_q, cy_q);
    end
  end

  // the vectors are ready two cycles after start, and the source fetch that
  // follows start keeps the first pass from reading them sooner
  always_ff @(posedge clk) begin
    if (start_q) begin
      mvp_x  <= pred_x;
      mvp_y  <= pred_y;
      skip_x <= skip_zero_q ? '0 : pred_x;
      skip_y <= skip_zero_q ? '0 : pred_y;
    end
  end

endmodule
