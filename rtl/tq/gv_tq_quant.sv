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

  // radix-4 digits of the multiplier, each selecting one, two or three times
  // the magnitude; the partial products and the offset are reduced to a sum
  // and a carry vector by rounds of 3:2 compressors
  localparam int unsigned Classes = 3;
  localparam int unsigned Digits = MfW / 2;
  localparam int unsigned PartialW = MagW + 2;
  localparam int unsigned Terms = Digits + 1;
  localparam int unsigned Rounds = 4;
  localparam int unsigned LowW = 16;
  localparam int unsigned HighW = SumW - LowW;

  function automatic int unsigned terms_after(input int unsigned rounds);
    int unsigned count;
    count = Terms;
    for (int unsigned round = 0; round < rounds; round++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  logic                                   abs_valid;
  gv_tq_meta_t                            abs_meta;
  logic        [     Lanes-1:0][PixW-1:0] abs_pred;
  logic        [     Lanes-1:0]           abs_sign;
  logic        [      MagW-1:0]           abs_mag     [  Lanes];
  logic        [           2:0]           abs_select  [Classes] [Digits];
  logic        [     OffsetW:0]           abs_offset;
  logic        [    ShiftW-1:0]           abs_shift;

  logic                                   mul_valid;
  gv_tq_meta_t                            mul_meta;
  logic        [     Lanes-1:0][PixW-1:0] mul_pred;
  logic        [     Lanes-1:0]           mul_sign;
  logic        [      MagW-1:0]           mul_mag     [  Lanes];
  logic        [  PartialW-1:0]           mul_triple  [  Lanes];
  logic        [           2:0]           mul_select  [  Lanes] [Digits];
  logic        [     OffsetW:0]           mul_offset;
  logic        [    ShiftW-1:0]           mul_shift;

  logic        [      SumW-1:0]           csa_sum     [  Lanes];
  logic        [      SumW-1:0]           csa_carry   [  Lanes];
  logic                                   part_valid;
  gv_tq_meta_t                            part_meta;
  logic        [     Lanes-1:0][PixW-1:0] part_pred;
  logic        [     Lanes-1:0]           part_sign;
  logic        [      SumW-1:0]           part_sum    [  Lanes];
  logic        [      SumW-1:0]           part_carry  [  Lanes];
  logic        [    ShiftW-1:0]           part_shift;

  logic                                   sum_valid;
  gv_tq_meta_t                            sum_meta;
  logic        [     Lanes-1:0][PixW-1:0] sum_pred;
  logic        [     Lanes-1:0]           sum_sign;
  logic        [      SumW-1:0]           sum_value   [  Lanes];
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

  // magnitude, offset, and the multiplier digits of each coefficient class as
  // one-hot selects, with class 0 in every lane of a dc block
  assign luma_dc = in_meta.dc && (in_meta.kind == TQ_LUMA16);

  always_ff @(posedge clk) begin
    abs_meta   <= in_meta;
    abs_pred   <= in_pred;
    abs_offset <= {1'b0, quant_offset(in_meta.qp_div, in_meta.intra)} << in_meta.dc;
    abs_shift  <= ShiftW'(QbitsBase) + ShiftW'(in_meta.qp_div) + ShiftW'(in_meta.dc);
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [HadW-1:0] magnitude;
      magnitude = in_value[lane][HadW-1] ? HadW'(-in_value[lane]) : HadW'(in_value[lane]);
      abs_sign[lane] <= in_value[lane][HadW-1];
      abs_mag[lane]  <= luma_dc ? MagW'(magnitude >> 1) : MagW'(magnitude);
    end
    for (int cls = 0; cls < Classes; cls++) begin
      logic [MfW-1:0] multiplier;
      multiplier = quant_mf(in_meta.qp_mod, in_meta.dc ? 2'd0 : 2'(cls));
      for (int digit = 0; digit < Digits; digit++) begin
        abs_select[cls][digit] <= {
          multiplier[2*digit+:2] == 2'd3,
          multiplier[2*digit+:2] == 2'd2,
          multiplier[2*digit+:2] == 2'd1
        };
      end
    end
  end

  // three times the magnitude
  always_ff @(posedge clk) begin
    mul_meta   <= abs_meta;
    mul_pred   <= abs_pred;
    mul_sign   <= abs_sign;
    mul_offset <= abs_offset;
    mul_shift  <= abs_shift;
    mul_mag    <= abs_mag;
    for (int lane = 0; lane < Lanes; lane++) begin
      mul_triple[lane] <= PartialW'(abs_mag[lane]) + (PartialW'(abs_mag[lane]) << 1);
      mul_select[lane] <= abs_select[lane_class(lane[2], lane[0])];
    end
  end

  // partial products and offset reduced to carry-save form. The vectors wrap
  // at SumW bits, which the product and the offset never reach.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [SumW-1:0] term[Terms];
      for (int digit = 0; digit < Digits; digit++) begin
        logic [PartialW-1:0] partial;
        partial = ({PartialW{mul_select[lane][digit][0]}} & PartialW'(mul_mag[lane])) |
            ({PartialW{mul_select[lane][digit][1]}} & (PartialW'(mul_mag[lane]) << 1)) |
            ({PartialW{mul_select[lane][digit][2]}} & mul_triple[lane]);
        term[digit] = SumW'(partial) << (2 * digit);
      end
      term[Digits] = SumW'(mul_offset);
      for (int unsigned round = 0; round < Rounds; round++) begin
        int unsigned count;
        int unsigned groups;
        logic [SumW-1:0] next[Terms];
        count  = terms_after(round);
        groups = count / 3;
        next   = term;
        for (int unsigned group = 0; group < groups; group++) begin
          logic [SumW-1:0] a;
          logic [SumW-1:0] b;
          logic [SumW-1:0] c;
          a = term[3*group];
          b = term[3*group+1];
          c = term[3*group+2];
          next[2*group] = a ^ b ^ c;
          next[2*group+1] = ((a & b) | (a & c) | (b & c)) << 1;
        end
        for (int unsigned rest = 3 * groups; rest < count; rest++) begin
          next[rest-groups] = term[rest];
        end
        term = next;
      end
      csa_sum[lane]   = term[0];
      csa_carry[lane] = term[1];
    end
  end

  always_ff @(posedge clk) begin
    part_meta  <= mul_meta;
    part_pred  <= mul_pred;
    part_sign  <= mul_sign;
    part_shift <= mul_shift;
    part_sum   <= csa_sum;
    part_carry <= csa_carry;
  end

  // sum and carry added, the upper half for both carries from the lower half
  // so that no carry ripples across the whole width. the shift leaves as a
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
      logic [LowW:0] low;
      logic [HighW-1:0] high;
      logic [HighW-1:0] high_carried;
      low = (LowW + 1)'(part_sum[lane][LowW-1:0]) + (LowW + 1)'(part_carry[lane][LowW-1:0]);
      high = part_sum[lane][SumW-1:LowW] + part_carry[lane][SumW-1:LowW];
      high_carried = part_sum[lane][SumW-1:LowW] + part_carry[lane][SumW-1:LowW] + 1'b1;
      sum_value[lane] <= {low[LowW] ? high_carried : high, low[LowW-1:0]};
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
