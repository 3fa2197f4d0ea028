module gv_tq_quant
  import gv_pkg::*;
  import gv_tq_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  gv_tq_meta_t                       in_meta,
    input  logic        [Lanes-1:0][PixW-1:0] in_pred,
    input  logic signed [ HadW-1:0]           in_value  [Lanes],
    output logic                              out_valid,
    output gv_tq_meta_t                       out_meta,
    output logic        [Lanes-1:0][PixW-1:0] out_pred,
    output logic signed [ LvlW-1:0]           out_level [Lanes],
    output logic                              next_valid,
    output tq_kind_e                          next_kind,
    output logic                              next_dc,
    output logic                              busy
);

  // qbits from 15 to 24, the extra bit of the dc blocks included
  localparam int unsigned ShiftSteps = 10;

  logic                                   abs_valid;
  gv_tq_meta_t                            abs_meta;
  logic        [     Lanes-1:0][PixW-1:0] abs_pred;
  logic        [     Lanes-1:0]           abs_sign;
  logic        [      MagW-1:0]           abs_mag     [Lanes];
  logic        [           2:0]           abs_select  [Lanes] [MfDigits];
  logic        [     OffsetW:0]           abs_offset;
  logic        [    ShiftW-1:0]           abs_shift;

  logic        [  PartialW-1:0]           partial     [Lanes] [MfDigits];
  logic                                   mul_valid;
  gv_tq_meta_t                            mul_meta;
  logic        [     Lanes-1:0][PixW-1:0] mul_pred;
  logic        [     Lanes-1:0]           mul_sign;
  logic        [  PartialW-1:0]           mul_partial [Lanes] [MfDigits];
  logic        [     OffsetW:0]           mul_offset;
  logic        [    ShiftW-1:0]           mul_shift;

  logic                                   part_valid;
  gv_tq_meta_t                            part_meta;
  logic        [     Lanes-1:0][PixW-1:0] part_pred;
  logic        [     Lanes-1:0]           part_sign;
  logic        [     PartW-1:0]           part_low    [Lanes];
  logic        [     PartW-1:0]           part_high   [Lanes];
  logic        [    ShiftW-1:0]           part_shift;

  logic                                   sum_valid;
  gv_tq_meta_t                            sum_meta;
  logic        [     Lanes-1:0][PixW-1:0] sum_pred;
  logic        [     Lanes-1:0]           sum_sign;
  logic        [      SumW-1:0]           sum_value   [Lanes];
  logic        [ShiftSteps-1:0]           sum_step;
  logic                                   sum_ac_only;

  logic                                   luma_dc;

  // valid chain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abs_valid  <= 1'b0;
      mul_valid  <= 1'b0;
      part_valid <= 1'b0;
      sum_valid  <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      abs_valid  <= in_valid;
      mul_valid  <= abs_valid;
      part_valid <= mul_valid;
      sum_valid  <= part_valid;
      out_valid  <= sum_valid;
    end
  end

  // magnitude, multiplier digits as one-hot selects, and offset
  assign luma_dc = in_meta.dc && (in_meta.kind == TQ_LUMA16);

  always_ff @(posedge clk) begin
    abs_meta   <= in_meta;
    abs_pred   <= in_pred;
    abs_offset <= {1'b0, quant_offset(in_meta.qp_div, in_meta.intra)} << in_meta.dc;
    abs_shift  <= ShiftW'(QbitsBase) + ShiftW'(in_meta.qp_div) + ShiftW'(in_meta.dc);
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [HadW-1:0] magnitude;
      logic [MagW-1:0] operand;
      logic [ MfW-1:0] multiplier;
      magnitude = in_value[lane][HadW-1] ? HadW'(-in_value[lane]) : HadW'(in_value[lane]);
      operand   = luma_dc ? MagW'(magnitude >> 1) : MagW'(magnitude);
      abs_sign[lane] <= in_value[lane][HadW-1];
      abs_mag[lane]  <= operand;
      multiplier = quant_mf(in_meta.qp_mod, in_meta.dc ? 2'd0 : lane_class(lane[2], lane[0]));
      for (int digit = 0; digit < MfDigits; digit++) begin
        abs_select[lane][digit] <= {
          multiplier[2*digit+:2] == 2'd3,
          multiplier[2*digit+:2] == 2'd2,
          multiplier[2*digit+:2] == 2'd1
        };
      end
    end
  end

  // radix-4 partial products, registered so that the three-times magnitude
  // and the sums below each get a cycle of their own
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [PartialW-1:0] triple;
      triple = PartialW'(abs_mag[lane]) + (PartialW'(abs_mag[lane]) << 1);
      for (int digit = 0; digit < MfDigits; digit++) begin
        partial[lane][digit] = ({PartialW{abs_select[lane][digit][0]}} & PartialW'(abs_mag[lane])) |
            ({PartialW{abs_select[lane][digit][1]}} & (PartialW'(abs_mag[lane]) << 1)) |
            ({PartialW{abs_select[lane][digit][2]}} & triple);
      end
    end
  end

  always_ff @(posedge clk) begin
    mul_meta    <= abs_meta;
    mul_pred    <= abs_pred;
    mul_sign    <= abs_sign;
    mul_offset  <= abs_offset;
    mul_shift   <= abs_shift;
    mul_partial <= partial;
  end

  // partial products and the offset summed in two halves
  always_ff @(posedge clk) begin
    part_meta  <= mul_meta;
    part_pred  <= mul_pred;
    part_sign  <= mul_sign;
    part_shift <= mul_shift;
    for (int lane = 0; lane < Lanes; lane++) begin
      part_low[lane] <= PartW'(mul_partial[lane][0]) + (PartW'(mul_partial[lane][1]) << 2) +
          (PartW'(mul_partial[lane][2]) << 4) + (PartW'(mul_partial[lane][3]) << 6) +
          PartW'(mul_offset[2*LowDigits-1:0]);
      part_high[lane] <= PartW'(mul_partial[lane][4]) + (PartW'(mul_partial[lane][5]) << 2) +
          (PartW'(mul_partial[lane][6]) << 4) + PartW'(mul_offset[OffsetW:2*LowDigits]);
    end
  end

  // the halves of the product and the offset, whose low bits are already in
  // the low half so that this add starts at bit 8. the shift leaves as a
  // one-hot select because it fans out to every lane of the next cycle.
  always_ff @(posedge clk) begin
    sum_meta    <= part_meta;
    sum_pred    <= part_pred;
    sum_sign    <= part_sign;
    sum_ac_only <= !part_meta.dc && (part_meta.kind != TQ_LUMA4);
    for (int step = 0; step < ShiftSteps; step++) begin
      sum_step[step] <= (part_shift == ShiftW'(QbitsBase + step));
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      sum_value[lane] <= (SumW'(part_high[lane]) << (2 * LowDigits)) + SumW'(part_low[lane]);
    end
  end

  assign next_valid = sum_valid;
  assign next_kind  = sum_meta.kind;
  assign next_dc    = sum_meta.dc;
  assign busy       = abs_valid || mul_valid || part_valid || sum_valid || out_valid;

  // shift, clamp and sign, with the negation beside the clamp
  always_ff @(posedge clk) begin
    out_meta <= sum_meta;
    out_pred <= sum_pred;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [SumW-1:0] quotient;
      logic [LvlW-1:0] negative;
      logic            over;
      quotient = '0;
      for (int step = 0; step < ShiftSteps; step++) begin
        quotient = quotient | ({SumW{sum_step[step]}} & (sum_value[lane] >> (QbitsBase + step)));
      end
      over     = quotient > SumW'(LevelMax);
      negative = -LvlW'(quotient);
      if (lane == 0 && sum_ac_only) begin
        out_level[lane] <= '0;
      end else if (over) begin
        out_level[lane] <= sum_sign[lane] ? -$signed(LevelMax) : $signed(LevelMax);
      end else begin
        out_level[lane] <= sum_sign[lane] ? $signed(negative) : $signed(LvlW'(quotient));
      end
    end
  end

endmodule
