module gv_tq_dc
  import gv_pkg::*;
  import gv_tq_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    coef_valid,
    input  gv_tq_meta_t             coef_meta,
    input  logic signed [CoefW-1:0] coef_dc,
    output logic                    had_valid,
    output gv_tq_meta_t             had_meta,
    output logic signed [ HadW-1:0] had_value [Lanes],
    input  logic                    lvl_valid,
    input  gv_tq_meta_t             lvl_meta,
    input  logic signed [ LvlW-1:0] lvl_level [Lanes],
    output logic                    rec_valid,
    output gv_tq_meta_t             rec_meta,
    output logic signed [  DqW-1:0] rec_luma  [Lanes],
    output logic signed [  DqW-1:0] rec_cb    [    4],
    output logic signed [  DqW-1:0] rec_cr    [    4],
    output logic                    busy
);

  localparam int unsigned InvHadW = LvlW + 4;
  localparam int unsigned ProdW = InvHadW + NormW + 1;

  logic signed [  CoefW-1:0] collect_luma  [Lanes];
  logic signed [  CoefW-1:0] collect_chroma[    2] [4];
  logic                      is_luma;
  logic                      chroma_sel;
  logic        [        3:0] position;

  logic signed [   HadW-1:0] matrix        [Lanes];
  logic signed [   HadW-1:0] row_sum       [Lanes];
  logic signed [   HadW-1:0] first_next    [Lanes];
  logic                      closed_valid;
  gv_tq_meta_t               closed_meta;
  logic                      closed_luma;
  logic signed [  CoefW-1:0] closed_quad   [    4];
  logic                      first_valid;
  gv_tq_meta_t               first_meta;
  logic signed [   HadW-1:0] first_value   [Lanes];

  logic                      inv_row_valid;
  gv_tq_meta_t               inv_row_meta;
  logic signed [InvHadW-1:0] inv_row_value [Lanes];
  logic signed [InvHadW-1:0] inv_row_next  [Lanes];
  logic signed [InvHadW-1:0] level_wide    [Lanes];
  logic                      inv_col_valid;
  gv_tq_meta_t               inv_col_meta;
  logic        [  NormW-1:0] inv_col_norm;
  logic signed [InvHadW-1:0] inv_col_value [Lanes];
  logic signed [InvHadW-1:0] inv_col_next  [Lanes];
  logic                      part_valid;
  gv_tq_meta_t               part_meta;
  logic signed [  ProdW-1:0] part_low      [Lanes];
  logic signed [  ProdW-1:0] part_high     [Lanes];
  logic                      prod_valid;
  gv_tq_meta_t               prod_meta;
  logic signed [  ProdW-1:0] prod_value    [Lanes];
  logic        [        1:0] part_round;
  logic signed [    DqW-1:0] scaled        [Lanes];

  assign busy = closed_valid || first_valid || had_valid || inv_row_valid || inv_col_valid ||
      part_valid || prod_valid || rec_valid;

  // dc collection
  assign is_luma = (coef_meta.kind == TQ_LUMA16);
  assign chroma_sel = (coef_meta.kind == TQ_CR);
  assign position = is_luma ? luma_raster(coef_meta.idx) : {2'b00, coef_meta.idx[1:0]};

  always_ff @(posedge clk) begin
    if (coef_valid) begin
      if (is_luma) begin
        collect_luma[position] <= coef_dc;
      end else begin
        collect_chroma[chroma_sel][position[1:0]] <= coef_dc;
      end
    end
  end

  // forward transform, rows of the luma matrix or the whole chroma block,
  // one cycle after the group closed so that it reads registers only. The
  // chroma block takes row 0 of the matrix, and its four sums are those of
  // the luma row in another order, so the block type picks results only and
  // never sits in front of the adders.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      matrix[lane] = HadW'(collect_luma[lane]);
    end
    for (int lane = 0; lane < 4; lane++) begin
      matrix[lane] = HadW'(closed_quad[lane]);
    end
    for (int row = 0; row < 4; row++) begin
      row_sum[row*4+0] = matrix[row*4+0] + matrix[row*4+1] + matrix[row*4+2] + matrix[row*4+3];
      row_sum[row*4+1] = matrix[row*4+0] + matrix[row*4+1] - matrix[row*4+2] - matrix[row*4+3];
      row_sum[row*4+2] = matrix[row*4+0] - matrix[row*4+1] - matrix[row*4+2] + matrix[row*4+3];
      row_sum[row*4+3] = matrix[row*4+0] - matrix[row*4+1] + matrix[row*4+2] - matrix[row*4+3];
    end
    first_next = row_sum;
    if (!closed_luma) begin
      first_next[1] = row_sum[3];
      first_next[2] = row_sum[1];
      first_next[3] = row_sum[2];
      for (int lane = 4; lane < Lanes; lane++) begin
        first_next[lane] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed_valid <= 1'b0;
      first_valid <= 1'b0;
      had_valid <= 1'b0;
    end else begin
      closed_valid <= coef_valid && coef_meta.closes;
      first_valid <= closed_valid;
      had_valid <= first_valid;
    end
  end

  always_ff @(posedge clk) begin
    closed_meta <= coef_meta;
    closed_meta.dc <= 1'b1;
    closed_luma <= is_luma;
    for (int lane = 0; lane < 4; lane++) begin
      if (coef_valid && position == 4'(lane)) begin
        closed_quad[lane] <= coef_dc;
      end else if (is_luma) begin
        closed_quad[lane] <= collect_luma[lane];
      end else begin
        closed_quad[lane] <= collect_chroma[chroma_sel][lane];
      end
    end
    first_meta  <= closed_meta;
    first_value <= first_next;
  end

  // forward transform, luma columns
  always_ff @(posedge clk) begin
    had_meta <= first_meta;
    if (first_meta.kind == TQ_LUMA16) begin
      for (int col = 0; col < 4; col++) begin
        had_value[0*4+col] <= first_value[0*4+col] + first_value[1*4+col] +
            first_value[2*4+col] + first_value[3*4+col];
        had_value[1*4+col] <= first_value[0*4+col] + first_value[1*4+col] -
            first_value[2*4+col] - first_value[3*4+col];
        had_value[2*4+col] <= first_value[0*4+col] - first_value[1*4+col] -
            first_value[2*4+col] + first_value[3*4+col];
        had_value[3*4+col] <= first_value[0*4+col] - first_value[1*4+col] +
            first_value[2*4+col] - first_value[3*4+col];
      end
    end else begin
      had_value <= first_value;
    end
  end

  // inverse transform of the dc levels
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      level_wide[lane]   = InvHadW'(lvl_level[lane]);
      inv_row_next[lane] = '0;
    end
    if (lvl_meta.kind == TQ_LUMA16) begin
      for (int row = 0; row < 4; row++) begin
        inv_row_next[row*4+0] = level_wide[row*4+0] + level_wide[row*4+1] +
            level_wide[row*4+2] + level_wide[row*4+3];
        inv_row_next[row*4+1] = level_wide[row*4+0] + level_wide[row*4+1] -
            level_wide[row*4+2] - level_wide[row*4+3];
        inv_row_next[row*4+2] = level_wide[row*4+0] - level_wide[row*4+1] -
            level_wide[row*4+2] + level_wide[row*4+3];
        inv_row_next[row*4+3] = level_wide[row*4+0] - level_wide[row*4+1] +
            level_wide[row*4+2] - level_wide[row*4+3];
      end
    end else begin
      inv_row_next[0] = level_wide[0] + level_wide[1] + level_wide[2] + level_wide[3];
      inv_row_next[1] = level_wide[0] - level_wide[1] + level_wide[2] - level_wide[3];
      inv_row_next[2] = level_wide[0] + level_wide[1] - level_wide[2] - level_wide[3];
      inv_row_next[3] = level_wide[0] - level_wide[1] - level_wide[2] + level_wide[3];
    end
  end

  always_comb begin
    inv_col_next = inv_row_value;
    if (inv_row_meta.kind == TQ_LUMA16) begin
      for (int col = 0; col < 4; col++) begin
        inv_col_next[0*4+col] = inv_row_value[0*4+col] + inv_row_value[1*4+col] +
            inv_row_value[2*4+col] + inv_row_value[3*4+col];
        inv_col_next[1*4+col] = inv_row_value[0*4+col] + inv_row_value[1*4+col] -
            inv_row_value[2*4+col] - inv_row_value[3*4+col];
        inv_col_next[2*4+col] = inv_row_value[0*4+col] - inv_row_value[1*4+col] -
            inv_row_value[2*4+col] + inv_row_value[3*4+col];
        inv_col_next[3*4+col] = inv_row_value[0*4+col] - inv_row_value[1*4+col] +
            inv_row_value[2*4+col] - inv_row_value[3*4+col];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inv_row_valid <= 1'b0;
      inv_col_valid <= 1'b0;
      part_valid    <= 1'b0;
      prod_valid    <= 1'b0;
      rec_valid     <= 1'b0;
    end else begin
      inv_row_valid <= lvl_valid;
      inv_col_valid <= inv_row_valid;
      part_valid    <= inv_col_valid;
      prod_valid    <= part_valid;
      rec_valid     <= prod_valid;
    end
  end

  always_ff @(posedge clk) begin
    inv_row_meta  <= lvl_meta;
    inv_row_value <= inv_row_next;
    inv_col_meta  <= inv_row_meta;
    inv_col_norm  <= norm_adjust(inv_row_meta.qp_mod, 2'd0);
    inv_col_value <= inv_col_next;
  end

  // dc scaling, with the product by normAdjust as shifted partial sums over two
  // cycles. LevelScale4x4 is 16 times normAdjust, which folds the clause
  // 8.5.10 and 8.5.11 shifts into one rounding shift of two or one. The
  // rounding constant of the luma shifts joins the low partial sum, because a
  // carry chain after the shift select missed the clock.
  always_comb begin
    part_round = 2'd0;
    if (inv_col_meta.kind == TQ_LUMA16 && inv_col_meta.qp_div == QdivW'(0)) begin
      part_round = 2'd2;
    end else if (inv_col_meta.kind == TQ_LUMA16 && inv_col_meta.qp_div == QdivW'(1)) begin
      part_round = 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    part_meta <= inv_col_meta;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic signed [ProdW-1:0] value;
      value = ProdW'(inv_col_value[lane]);
      part_low[lane] <= (inv_col_norm[0] ? value : '0) + (inv_col_norm[1] ? value <<< 1 : '0) +
          (inv_col_norm[2] ? value <<< 2 : '0) + ProdW'(part_round);
      part_high[lane] <= (inv_col_norm[3] ? value <<< 3 : '0) +
          (inv_col_norm[4] ? value <<< 4 : '0);
    end
  end

  always_ff @(posedge clk) begin
    prod_meta <= part_meta;
    for (int lane = 0; lane < Lanes; lane++) begin
      prod_value[lane] <= part_low[lane] + part_high[lane];
    end
  end

  // shifts by qp_div less two for luma and less one for chroma
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic signed [DqW-1:0] up_two;
      logic signed [DqW-1:0] up_one;
      logic signed [ProdW:0] near;
      near   = (ProdW + 1)'(prod_value[lane]);
      up_two = DqW'(prod_value[lane]) <<< (prod_meta.qp_div - QdivW'(2));
      up_one = DqW'(prod_value[lane]) <<< (prod_meta.qp_div - QdivW'(1));
      if (prod_meta.kind == TQ_LUMA16) begin
        if (prod_meta.qp_div >= QdivW'(2)) begin
          scaled[lane] = up_two;
        end else if (prod_meta.qp_div == QdivW'(1)) begin
          scaled[lane] = DqW'(near >>> 1);
        end else begin
          scaled[lane] = DqW'(near >>> 2);
        end
      end else begin
        if (prod_meta.qp_div >= QdivW'(1)) begin
          scaled[lane] = up_one;
        end else begin
          scaled[lane] = DqW'(near >>> 1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    rec_meta <= prod_meta;
    if (prod_valid) begin
      unique case (prod_meta.kind)
        TQ_LUMA16: rec_luma <= scaled;
        TQ_CB: begin
          for (int lane = 0; lane < 4; lane++) begin
            rec_cb[lane] <= scaled[lane];
          end
        end
        TQ_CR: begin
          for (int lane = 0; lane < 4; lane++) begin
            rec_cr[lane] <= scaled[lane];
          end
        end
        default:   ;
      endcase
    end
  end

endmodule
