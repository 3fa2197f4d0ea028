module gv_dbf_bs
  import gv_pkg::*;
  import gv_dbf_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 load,
    input  logic                                 cur_intra,
    input  logic         [QpW-1:0]               cur_qp,
    input  logic         [   15:0]               cur_nz,
    input  logic signed  [MvW-1:0]               cur_mv_x,
    input  logic signed  [MvW-1:0]               cur_mv_y,
    input  logic                                 left_avail,
    input  logic                                 top_avail,
    input  gv_dbf_edge_t                         left,
    input  gv_dbf_edge_t                         top,
    output logic         [    3:0][3:0][BsW-1:0] bs_vertical,
    output logic         [    3:0][3:0][BsW-1:0] bs_horizontal,
    output logic         [QpW-1:0]               luma_inner,
    output logic         [QpW-1:0]               luma_left,
    output logic         [QpW-1:0]               luma_top,
    output logic         [QpW-1:0]               chroma_inner,
    output logic         [QpW-1:0]               chroma_left,
    output logic         [QpW-1:0]               chroma_top
);

  localparam int unsigned MvDiffW = MvW + 1;
  localparam logic [MvDiffW-1:0] MvLimit = MvDiffW'(4);

  function automatic logic mv_differs(
      input logic signed [MvW-1:0] ax, input logic signed [MvW-1:0] ay,
      input logic signed [MvW-1:0] bx, input logic signed [MvW-1:0] by);
    logic signed [MvDiffW-1:0] dx;
    logic signed [MvDiffW-1:0] dy;
    logic [MvDiffW-1:0] mag_x;
    logic [MvDiffW-1:0] mag_y;
    dx = MvDiffW'(ax) - MvDiffW'(bx);
    dy = MvDiffW'(ay) - MvDiffW'(by);
    mag_x = dx[MvDiffW-1] ? MvDiffW'(-dx) : MvDiffW'(dx);
    mag_y = dy[MvDiffW-1] ? MvDiffW'(-dy) : MvDiffW'(dy);
    return (mag_x >= MvLimit) || (mag_y >= MvLimit);
  endfunction

  function automatic logic [BsW-1:0] edge_bs(
      input logic mb_edge, input logic avail, input logic intra_q, input logic intra_p,
      input logic nz_q, input logic nz_p, input logic mv_change);
    logic [BsW-1:0] bs;
    if (mb_edge && !avail) begin
      bs = BsW'(0);
    end else if (intra_q || intra_p) begin
      bs = mb_edge ? BsW'(4) : BsW'(3);
    end else if (nz_q || nz_p) begin
      bs = BsW'(2);
    end else if (mb_edge && mv_change) begin
      bs = BsW'(1);
    end else begin
      bs = BsW'(0);
    end
    return bs;
  endfunction

  function automatic logic [QpW-1:0] average(input logic [QpW-1:0] a, input logic [QpW-1:0] b);
    logic [QpW:0] sum;
    sum = (QpW + 1)'(a) + (QpW + 1)'(b) + (QpW + 1)'(1);
    return QpW'(sum >> 1);
  endfunction

  logic left_mv_change;
  logic top_mv_change;
  logic [QpW-1:0] cur_chroma_qp;

  assign left_mv_change = mv_differs(cur_mv_x, cur_mv_y, left.mv_x, left.mv_y);
  assign top_mv_change  = mv_differs(cur_mv_x, cur_mv_y, top.mv_x, top.mv_y);
  assign cur_chroma_qp  = chroma_qp(cur_qp);

  always_ff @(posedge clk) begin
    if (load) begin
      for (int unsigned e = 0; e < 4; e++) begin
        for (int unsigned b = 0; b < 4; b++) begin
          if (e == 0) begin
            bs_vertical[e][b] <= edge_bs(
                1'b1, left_avail, cur_intra, left.intra, cur_nz[4*b], left.nz[b], left_mv_change
            );
            bs_horizontal[e][b] <= edge_bs(
                1'b1, top_avail, cur_intra, top.intra, cur_nz[b], top.nz[b], top_mv_change
            );
          end else begin
            bs_vertical[e][b] <= edge_bs(
                1'b0, 1'b1, cur_intra, cur_intra, cur_nz[4*b+e], cur_nz[4*b+e-1], 1'b0
            );
            bs_horizontal[e][b] <= edge_bs(
                1'b0, 1'b1, cur_intra, cur_intra, cur_nz[4*e+b], cur_nz[4*(e-1)+b], 1'b0
            );
          end
        end
      end
      luma_inner <= cur_qp;
      luma_left <= average(cur_qp, left.qp);
      luma_top <= average(cur_qp, top.qp);
      chroma_inner <= cur_chroma_qp;
      chroma_left <= average(cur_chroma_qp, chroma_qp(left.qp));
      chroma_top <= average(cur_chroma_qp, chroma_qp(top.qp));
    end
  end

endmodule
