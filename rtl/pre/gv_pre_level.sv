module gv_pre_level
  import gv_pkg::*;
  import gv_pre_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         hist,
    input  logic        [           3:0] level_step,
    input  logic        [           3:0] explain,
    input  logic                         in_valid,
    input  logic                         in_fill,
    input  logic                         in_skip,
    input  logic        [      MbXW-1:0] in_x,
    input  logic        [      MbYW-1:0] in_y,
    input  logic        [      SadW-1:0] in_sad,
    input  logic        [      SadW-1:0] in_best,
    input  logic                         in_moving,
    input  logic                         in_roi,
    input  logic        [MmapLevelW-1:0] old_level,
    input  logic                         old_bad,
    input  logic                         mask_bit,
    output logic                         out_valid,
    output logic        [      MbXW-1:0] out_x,
    output logic        [      MbYW-1:0] out_y,
    output gv_pre_map_t                  out_byte
);

  logic                       valid_q;
  logic                       fill_q;
  logic                       skip_q;
  logic                       moving_q;
  logic                       roi_q;
  logic [     MmapLevelW-1:0] cur_q;
  logic                       explained_q;
  logic [ExplainProductW-1:0] explain_product;
  logic                       mb_hist;
  logic [       MmapLevelW:0] raised;
  logic [     MmapLevelW-1:0] new_level;
  logic [     MmapLevelW-1:0] kept_level;

  // explained when 16 * B < EXPLAIN * S
  assign explain_product = ExplainProductW'(in_sad) * ExplainProductW'(explain);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    fill_q <= in_fill;
    skip_q <= in_skip;
    out_x <= in_x;
    out_y <= in_y;
    moving_q <= in_moving;
    roi_q <= in_roi;
    cur_q       <= (in_sad[SadW-1:LevelShift] >= (SadW - LevelShift)'(LevelMax)) ?
        MmapLevelW'(LevelMax) : MmapLevelW'(in_sad >> LevelShift);
    explained_q <= ((ExplainProductW'(in_best) << 4) < explain_product);
  end

  // the level falls at once and rises by the step only when no vector explains it
  assign mb_hist = hist && !old_bad;
  assign raised  = (MmapLevelW + 1)'(old_level) + (MmapLevelW + 1)'(level_step);

  always_comb begin
    if (!mb_hist || (cur_q <= old_level)) begin
      new_level = cur_q;
    end else if (explained_q) begin
      new_level = old_level;
    end else if ((MmapLevelW + 1)'(cur_q) < raised) begin
      new_level = cur_q;
    end else begin
      new_level = MmapLevelW'(raised);
    end
  end

  assign kept_level = mb_hist ? old_level : '0;

  assign out_valid = rst_n && valid_q;
  assign out_byte.level = fill_q ? kept_level : new_level;
  assign out_byte.skip = skip_q;
  assign out_byte.roi = fill_q ? mask_bit : roi_q;
  assign out_byte.moving = moving_q && !fill_q;

endmodule
