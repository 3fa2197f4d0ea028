module gv_tq
  import gv_pkg::*;
  import gv_tq_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       in_valid,
    output logic       in_ready,
    input  gv_tq_blk_t in_blk,
    output logic       lvl_valid,
    output gv_tq_lvl_t lvl,
    output logic       rec_valid,
    output gv_tq_rec_t rec,
    output logic       cbp_valid,
    output gv_tq_cbp_t cbp,
    output logic       idle
);

  localparam int unsigned GroupLuma = 0;
  localparam int unsigned GroupCb = 1;
  localparam int unsigned GroupCr = 2;
  localparam int unsigned Groups = 3;

  logic                               accept;
  logic                               in_closes;
  logic        [       3:0]           count_luma;
  logic        [       1:0]           count_cb;
  logic        [       1:0]           count_cr;
  logic        [Groups-1:0]           busy;
  logic        [Groups-1:0]           busy_clear;
  logic                               close_d1;
  logic                               close_d2;
  logic                               close_d3;
  logic                               last_d1;
  logic                               last_d2;
  logic                               bubble;
  logic                               group_free;
  logic        [Groups-1:0]           in_group;

  logic                               coef_valid;
  gv_tq_meta_t                        coef_meta;
  logic        [ Lanes-1:0][PixW-1:0] coef_pred;
  logic signed [ CoefW-1:0]           coef_value       [Lanes];

  logic                               had_valid;
  gv_tq_meta_t                        had_meta;
  logic signed [  HadW-1:0]           had_value        [Lanes];

  logic                               quant_in_valid;
  gv_tq_meta_t                        quant_in_meta;
  logic signed [  HadW-1:0]           quant_in_value   [Lanes];
  logic                               quant_valid;
  gv_tq_meta_t                        quant_meta;
  logic        [ Lanes-1:0][PixW-1:0] quant_pred;
  logic signed [  LvlW-1:0]           quant_level      [Lanes];

  logic                               dcrec_valid;
  gv_tq_meta_t                        dcrec_meta;
  logic signed [   DqW-1:0]           dcrec_luma       [Lanes];
  logic signed [   DqW-1:0]           dcrec_cb         [    4];
  logic signed [   DqW-1:0]           dcrec_cr         [    4];

  logic                               bypass_valid;
  logic                               hold_write;
  logic                               hold_off;
  logic                               rp_valid;
  gv_tq_meta_t                        rp_meta;
  logic signed [  LvlW-1:0]           rp_level         [Lanes];
  logic signed [   DqW-1:0]           rp_dc;
  logic        [ Lanes-1:0][PixW-1:0] rp_pred;
  logic                               done_valid;
  tq_kind_e                           done_kind;
  logic                               hold_idle;

  logic                               inv_valid;
  gv_tq_meta_t                        inv_meta;
  logic signed [  LvlW-1:0]           inv_level        [Lanes];
  logic signed [   DqW-1:0]           inv_dc;
  logic        [ Lanes-1:0][PixW-1:0] inv_pred;

  logic                               fwd_busy;
  logic                               dc_busy;
  logic                               quant_busy;
  logic                               inv_busy;
  logic                               quant_next_valid;
  tq_kind_e                           quant_next_kind;
  logic                               quant_next_dc;

  // a closed dc group holds off new blocks of its kind until its replay is
  // issued, and any closed group holds off 4x4 luma so that reconstructions
  // leave in block order
  always_comb begin
    in_group = '0;
    unique case (in_blk.kind)
      TQ_LUMA16: in_group[GroupLuma] = 1'b1;
      TQ_CB:     in_group[GroupCb] = 1'b1;
      TQ_CR:     in_group[GroupCr] = 1'b1;
      default:   ;
    endcase
  end

  assign group_free = (in_blk.kind == TQ_LUMA4) ? (busy == '0) : ((busy & in_group) == '0);

  // the dc block takes the quantizer slot three blocks behind the one that
  // closed its group, and the end of an MB gets two more idle cycles so that
  // its last dc levels leave before the next MB starts
  assign bubble = close_d3 || (close_d1 && last_d1) || (close_d2 && last_d2);
  assign in_ready = rst_n && !bubble && group_free;
  assign accept = in_valid && in_ready;

  always_comb begin
    unique case (in_blk.kind)
      TQ_LUMA16: in_closes = (count_luma == 4'd15);
      TQ_CB:     in_closes = (count_cb == 2'd3);
      TQ_CR:     in_closes = (count_cr == 2'd3);
      default:   in_closes = 1'b0;
    endcase
  end

  always_comb begin
    busy_clear = '0;
    if (done_valid) begin
      unique case (done_kind)
        TQ_CB:   busy_clear[GroupCb] = 1'b1;
        TQ_CR:   busy_clear[GroupCr] = 1'b1;
        default: busy_clear[GroupLuma] = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_luma <= '0;
      count_cb   <= '0;
      count_cr   <= '0;
      busy       <= '0;
      close_d1   <= 1'b0;
      close_d2   <= 1'b0;
      close_d3   <= 1'b0;
      last_d1    <= 1'b0;
      last_d2    <= 1'b0;
    end else begin
      close_d1 <= accept && in_closes;
      close_d2 <= close_d1;
      close_d3 <= close_d2;
      last_d1  <= accept && in_blk.last;
      last_d2  <= last_d1;
      if (accept) begin
        unique case (in_blk.kind)
          TQ_LUMA16: count_luma <= count_luma + 1'b1;
          TQ_CB:     count_cb <= count_cb + 1'b1;
          TQ_CR:     count_cr <= count_cr + 1'b1;
          default:   ;
        endcase
      end
      busy <= (busy & ~busy_clear) | ((accept && in_closes) ? in_group : '0);
    end
  end

  // forward transform
  gv_tq_fwd u_fwd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .in_blk   (in_blk),
      .in_closes(in_closes),
      .out_valid(coef_valid),
      .out_meta (coef_meta),
      .out_pred (coef_pred),
      .out_coef (coef_value),
      .busy     (fwd_busy)
  );

  // dc collection, dc transforms and dc scaling
  gv_tq_dc u_dc (
      .clk       (clk),
      .rst_n     (rst_n),
      .coef_valid(coef_valid && coef_meta.kind != TQ_LUMA4),
      .coef_meta (coef_meta),
      .coef_dc   (coef_value[0]),
      .had_valid (had_valid),
      .had_meta  (had_meta),
      .had_value (had_value),
      .lvl_valid (quant_valid && quant_meta.dc),
      .lvl_meta  (quant_meta),
      .lvl_level (quant_level),
      .rec_valid (dcrec_valid),
      .rec_meta  (dcrec_meta),
      .rec_luma  (dcrec_luma),
      .rec_cb    (dcrec_cb),
      .rec_cr    (dcrec_cr),
      .busy      (dc_busy)
  );

  // quantizer input, the dc block fills the bubble left behind its group
  always_comb begin
    quant_in_valid = coef_valid || had_valid;
    quant_in_meta  = had_valid ? had_meta : coef_meta;
    for (int lane = 0; lane < Lanes; lane++) begin
      quant_in_value[lane] = had_valid ? had_value[lane] : HadW'(coef_value[lane]);
    end
  end

  gv_tq_quant u_quant (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (quant_in_valid),
      .in_meta   (quant_in_meta),
      .in_pred   (coef_pred),
      .in_value  (quant_in_value),
      .out_valid (quant_valid),
      .out_meta  (quant_meta),
      .out_pred  (quant_pred),
      .out_level (quant_level),
      .next_valid(quant_next_valid),
      .next_kind (quant_next_kind),
      .next_dc   (quant_next_dc),
      .busy      (quant_busy)
  );

  // level buffer port and coded block pattern
  gv_tq_lvl u_lvl (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (quant_valid),
      .in_meta  (quant_meta),
      .in_level (quant_level),
      .lvl_valid(lvl_valid),
      .lvl      (lvl),
      .cbp_valid(cbp_valid),
      .cbp      (cbp)
  );

  // blocks that wait for their dc
  assign bypass_valid = quant_valid && !quant_meta.dc && quant_meta.kind == TQ_LUMA4;
  assign hold_write = quant_valid && !quant_meta.dc && quant_meta.kind != TQ_LUMA4;
  assign hold_off = quant_next_valid && !quant_next_dc && quant_next_kind == TQ_LUMA4;

  gv_tq_hold u_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid   (hold_write),
      .wr_meta    (quant_meta),
      .wr_level   (quant_level),
      .wr_pred    (quant_pred),
      .group_valid(dcrec_valid),
      .group_meta (dcrec_meta),
      .dc_luma    (dcrec_luma),
      .dc_cb      (dcrec_cb),
      .dc_cr      (dcrec_cr),
      .hold_off   (hold_off),
      .rp_valid   (rp_valid),
      .rp_meta    (rp_meta),
      .rp_level   (rp_level),
      .rp_dc      (rp_dc),
      .rp_pred    (rp_pred),
      .done_valid (done_valid),
      .done_kind  (done_kind),
      .idle       (hold_idle)
  );

  // inverse path, fed by 4x4 luma directly and by replayed blocks
  always_comb begin
    inv_valid = bypass_valid || rp_valid;
    inv_meta  = bypass_valid ? quant_meta : rp_meta;
    inv_dc    = rp_dc;
    inv_pred  = bypass_valid ? quant_pred : rp_pred;
    for (int lane = 0; lane < Lanes; lane++) begin
      inv_level[lane] = bypass_valid ? quant_level[lane] : rp_level[lane];
    end
  end

  gv_tq_inv u_inv (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (inv_valid),
      .in_meta  (inv_meta),
      .in_level (inv_level),
      .in_dc    (inv_dc),
      .in_pred  (inv_pred),
      .out_valid(rec_valid),
      .out_rec  (rec),
      .busy     (inv_busy)
  );

  assign idle = !fwd_busy && !dc_busy && !quant_busy && !inv_busy && hold_idle &&
      (busy == '0) && !lvl_valid;

endmodule
