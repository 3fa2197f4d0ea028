module gv_tq_inv
  import gv_pkg::*;
  import gv_tq_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  gv_tq_meta_t                       in_meta,
    input  logic signed [ LvlW-1:0]           in_level [Lanes],
    input  logic signed [  DqW-1:0]           in_dc,
    input  logic        [Lanes-1:0][PixW-1:0] in_pred,
    output logic                              out_valid,
    output gv_tq_rec_t                        out_rec,
    output logic                              busy
);

  localparam int unsigned Stages = 7;

  // levels reach this path only from the unit's own quantizer, whose residual
  // input is limited to 255, so a scaled coefficient or dc value stays below
  // 2^19, a row result below 2^21 and a column result below 2^23
  localparam int unsigned RowEvenW = DqW + 1;
  localparam int unsigned RowInvW = DqW + 1;
  localparam int unsigned ColEvenW = DqW + 2;
  localparam int unsigned ColW = DqW + 3;
  localparam int unsigned TotalW = ColW + 1;

  logic                                 valid_pipe [Stages];
  gv_tq_meta_t                          meta_pipe  [Stages];
  logic        [   Lanes-1:0][PixW-1:0] pred_pipe  [Stages];

  logic signed [    LvlW-1:0]           entry_level[ Lanes];
  logic signed [     DqW-1:0]           entry_dc;
  logic        [   NormW-1:0]           entry_norm [     3];
  logic signed [ ScaledW-1:0]           scale_low  [ Lanes];
  logic signed [ ScaledW-1:0]           scale_high [ Lanes];
  logic signed [     DqW-1:0]           scale_dc;
  logic signed [     DqW-1:0]           coef_value [ Lanes];
  logic signed [RowEvenW-1:0]           row_even   [ Lanes];
  logic signed [ RowInvW-1:0]           row_value  [ Lanes];
  logic signed [ColEvenW-1:0]           col_even   [ Lanes];
  logic signed [    ColW-1:0]           col_value  [ Lanes];

  always_comb begin
    busy = out_valid;
    for (int stage = 0; stage < Stages; stage++) begin
      busy = busy || valid_pipe[stage];
    end
  end

  // stage order: entry, scale, shift, row butterflies, row sums, column
  // butterflies, column sums
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < Stages; stage++) begin
        valid_pipe[stage] <= 1'b0;
      end
      out_valid <= 1'b0;
    end else begin
      valid_pipe[0] <= in_valid;
      for (int stage = 1; stage < Stages; stage++) begin
        valid_pipe[stage] <= valid_pipe[stage-1];
      end
      out_valid <= valid_pipe[Stages-1];
    end
  end

  always_ff @(posedge clk) begin
    meta_pipe[0] <= in_meta;
    pred_pipe[0] <= in_pred;
    for (int stage = 1; stage < Stages; stage++) begin
      meta_pipe[stage] <= meta_pipe[stage-1];
      pred_pipe[stage] <= pred_pipe[stage-1];
    end
  end

  // the entry register takes the source mux and its fanout out of the
  // multiplier cycle
  always_ff @(posedge clk) begin
    entry_level <= in_level;
    entry_dc    <= in_dc;
    for (int cls = 0; cls < 3; cls++) begin
      entry_norm[cls] <= norm_adjust(in_meta.qp_mod, 2'(cls));
    end
  end

  // level times normAdjust as two partial sums, added and shifted by qp/6 in
  // the next stage
  always_ff @(posedge clk) begin
    scale_dc <= entry_dc;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic signed [ScaledW-1:0] value;
      logic        [  NormW-1:0] norm;
      value = ScaledW'(entry_level[lane]);
      norm  = entry_norm[lane_class(lane[2], lane[0])];
      scale_low[lane] <= (norm[0] ? value : '0) + (norm[1] ? value <<< 1 : '0) +
          (norm[2] ? value <<< 2 : '0);
      scale_high[lane] <= (norm[3] ? value <<< 3 : '0) + (norm[4] ? value <<< 4 : '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane == 0 && meta_pipe[1].kind != TQ_LUMA4) begin
        coef_value[lane] <= scale_dc;
      end else begin
        coef_value[lane] <= DqW'(scale_low[lane] + scale_high[lane]) <<< meta_pipe[1].qp_div;
      end
    end
  end

  // horizontal inverse transform
  always_ff @(posedge clk) begin
    for (int row = 0; row < 4; row++) begin
      row_even[row*4+0] <= coef_value[row*4+0] + coef_value[row*4+2];
      row_even[row*4+1] <= coef_value[row*4+0] - coef_value[row*4+2];
      row_even[row*4+2] <= (RowEvenW'(coef_value[row*4+1]) >>> 1) - coef_value[row*4+3];
      row_even[row*4+3] <= coef_value[row*4+1] + (RowEvenW'(coef_value[row*4+3]) >>> 1);
    end
  end

  always_ff @(posedge clk) begin
    for (int row = 0; row < 4; row++) begin
      row_value[row*4+0] <= row_even[row*4+0] + row_even[row*4+3];
      row_value[row*4+1] <= row_even[row*4+1] + row_even[row*4+2];
      row_value[row*4+2] <= row_even[row*4+1] - row_even[row*4+2];
      row_value[row*4+3] <= row_even[row*4+0] - row_even[row*4+3];
    end
  end

  // vertical inverse transform
  always_ff @(posedge clk) begin
    for (int col = 0; col < 4; col++) begin
      col_even[0*4+col] <= row_value[0*4+col] + row_value[2*4+col];
      col_even[1*4+col] <= row_value[0*4+col] - row_value[2*4+col];
      col_even[2*4+col] <= (ColEvenW'(row_value[1*4+col]) >>> 1) - row_value[3*4+col];
      col_even[3*4+col] <= row_value[1*4+col] + (ColEvenW'(row_value[3*4+col]) >>> 1);
    end
  end

  always_ff @(posedge clk) begin
    for (int col = 0; col < 4; col++) begin
      col_value[0*4+col] <= col_even[0*4+col] + col_even[3*4+col];
      col_value[1*4+col] <= col_even[1*4+col] + col_even[2*4+col];
      col_value[2*4+col] <= col_even[1*4+col] - col_even[2*4+col];
      col_value[3*4+col] <= col_even[0*4+col] - col_even[3*4+col];
    end
  end

  // (x + 32) >> 6 plus prediction in one sum, then clip to the sample range
  always_ff @(posedge clk) begin
    out_rec.kind <= meta_pipe[Stages-1].kind;
    out_rec.idx  <= meta_pipe[Stages-1].idx;
    out_rec.last <= meta_pipe[Stages-1].last;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic signed [TotalW-1:0] total;
      logic signed [TotalW-1:0] sample;
      total  = TotalW'(col_value[lane]) + $signed(TotalW'({pred_pipe[Stages-1][lane], 6'd32}));
      sample = total >>> 6;
      if (sample < 0) begin
        out_rec.pix[lane] <= '0;
      end else if (sample > TotalW'(255)) begin
        out_rec.pix[lane] <= '1;
      end else begin
        out_rec.pix[lane] <= PixW'(sample);
      end
    end
  end

endmodule
