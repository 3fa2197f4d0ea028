module gv_tq_fwd
  import gv_pkg::*;
  import gv_tq_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  gv_tq_blk_t                        in_blk,
    input  logic                              in_closes,
    output logic                              out_valid,
    output gv_tq_meta_t                       out_meta,
    output logic        [Lanes-1:0][PixW-1:0] out_pred,
    output logic signed [CoefW-1:0]           out_coef [Lanes],
    output logic                              busy
);

  logic                                  res_valid;
  gv_tq_meta_t                           res_meta;
  logic            [  QpW-1:0]           res_qp;
  logic            [Lanes-1:0][PixW-1:0] res_pred;
  logic signed     [ ResW-1:0]           res_value [Lanes];

  logic                                  row_valid;
  gv_tq_meta_t                           row_meta;
  logic            [Lanes-1:0][PixW-1:0] row_pred;
  logic signed     [ RowW-1:0]           row_value [Lanes];
  logic signed     [ RowW-1:0]           row_next  [Lanes];

  logic signed     [CoefW-1:0]           col_next  [Lanes];
  gv_tq_qp_split_t                       split;

  assign busy = res_valid || row_valid || out_valid;

  // residual and effective qp
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
    end else begin
      res_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    res_meta <= '{
        kind: in_blk.kind,
        idx: in_blk.idx,
        intra: in_blk.intra,
        last: in_blk.last,
        closes: in_closes,
        dc: 1'b0,
        qp_div: '0,
        qp_mod: '0
    };
    res_qp <= (in_blk.kind == TQ_CB || in_blk.kind == TQ_CR) ? chroma_qp(in_blk.qp) : in_blk.qp;
    res_pred <= in_blk.pred;
    for (int lane = 0; lane < Lanes; lane++) begin
      res_value[lane] <= $signed({1'b0, in_blk.src[lane]}) - $signed({1'b0, in_blk.pred[lane]});
    end
  end

  // horizontal transform
  always_comb begin
    for (int row = 0; row < 4; row++) begin
      logic signed [RowW-1:0] x0;
      logic signed [RowW-1:0] x1;
      logic signed [RowW-1:0] x2;
      logic signed [RowW-1:0] x3;
      logic signed [RowW-1:0] sum03;
      logic signed [RowW-1:0] sum12;
      logic signed [RowW-1:0] diff03;
      logic signed [RowW-1:0] diff12;
      x0 = RowW'(res_value[row*4+0]);
      x1 = RowW'(res_value[row*4+1]);
      x2 = RowW'(res_value[row*4+2]);
      x3 = RowW'(res_value[row*4+3]);
      sum03 = x0 + x3;
      sum12 = x1 + x2;
      diff03 = x0 - x3;
      diff12 = x1 - x2;
      row_next[row*4+0] = sum03 + sum12;
      row_next[row*4+1] = (diff03 <<< 1) + diff12;
      row_next[row*4+2] = sum03 - sum12;
      row_next[row*4+3] = diff03 - (diff12 <<< 1);
    end
  end

  assign split = qp_split(res_qp);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid <= 1'b0;
    end else begin
      row_valid <= res_valid;
    end
  end

  always_ff @(posedge clk) begin
    row_meta <= res_meta;
    row_meta.qp_div <= split.div;
    row_meta.qp_mod <= split.mod;
    row_pred <= res_pred;
    row_value <= row_next;
  end

  // vertical transform
  always_comb begin
    for (int col = 0; col < 4; col++) begin
      logic signed [CoefW-1:0] y0;
      logic signed [CoefW-1:0] y1;
      logic signed [CoefW-1:0] y2;
      logic signed [CoefW-1:0] y3;
      logic signed [CoefW-1:0] sum03;
      logic signed [CoefW-1:0] sum12;
      logic signed [CoefW-1:0] diff03;
      logic signed [CoefW-1:0] diff12;
      y0 = CoefW'(row_value[0*4+col]);
      y1 = CoefW'(row_value[1*4+col]);
      y2 = CoefW'(row_value[2*4+col]);
      y3 = CoefW'(row_value[3*4+col]);
      sum03 = y0 + y3;
      sum12 = y1 + y2;
      diff03 = y0 - y3;
      diff12 = y1 - y2;
      col_next[0*4+col] = sum03 + sum12;
      col_next[1*4+col] = (diff03 <<< 1) + diff12;
      col_next[2*4+col] = sum03 - sum12;
      col_next[3*4+col] = diff03 - (diff12 <<< 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= row_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_meta <= row_meta;
    out_pred <= row_pred;
    out_coef <= col_next;
  end

endmodule
