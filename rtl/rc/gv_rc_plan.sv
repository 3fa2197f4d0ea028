module gv_rc_plan
  import gv_pkg::*;
  import gv_rc_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  logic                    idr,
    input  logic                    ref_valid,
    input  logic [         QpW-1:0] job_qp,
    input  logic [         QpW-1:0] qp_min,
    input  logic [         QpW-1:0] qp_max,
    input  logic [     TargetW-1:0] target,
    input  logic [   IdrRatioW-1:0] idr_ratio,
    input  logic [BucketLevelW-1:0] bucket_level,
    input  logic [     MbRowsW-1:0] mb_rows,
    input  logic [        Qp6W-1:0] state_qp6,
    output logic                    plan_done,
    output logic [        Qp6W-1:0] q6,
    output logic [        Qp6W-1:0] q6_low,
    output logic [        Qp6W-1:0] q6_high,
    output logic [         QpW-1:0] pic_qp,
    output logic [             2:0] fraction,
    output logic [  UnitShiftW-1:0] unit_shift,
    output logic [   UnitBitsW-1:0] budget,
    output logic [   UnitBitsW-1:0] minimum_units,
    output logic [     TargetW-1:0] target_eff,
    output logic [     BudgetW-1:0] budget_bits,
    output logic [     MbRowsW-1:0] loop_round
);

  localparam int unsigned SixthScale = 171;
  localparam int unsigned SixthShift = 10;
  localparam int unsigned RatioBitsPerStep = 2;
  localparam int unsigned IdrSumW = TargetW + IdrRatioW;
  localparam int unsigned RowsDivW = MbRowsW + SixthShift;

  function automatic logic [2:0] mod_six(input logic [5:0] value);
    logic [5:0] rest;
    rest = value;
    for (int step = 4; step >= 1; step--) begin
      if (rest >= 6'(6 * step)) rest = rest - 6'(6 * step);
    end
    return 3'(rest);
  endfunction

  typedef enum logic [2:0] {
    PL_IDLE,
    PL_LOAD,
    PL_TARGET,
    PL_INTEGER,
    PL_FRACTION,
    PL_PICTURE,
    PL_BUDGET
  } plan_state_e;

  plan_state_e                    state;
  logic                           idr_q;
  logic                           ref_valid_q;
  logic        [         QpW-1:0] job_qp_q;
  logic        [         QpW-1:0] qp_min_q;
  logic        [         QpW-1:0] qp_max_q;
  logic        [     TargetW-1:0] target_q;
  logic        [   IdrRatioW-1:0] ratio_left;
  logic        [     IdrSumW-1:0] ratio_addend;
  logic        [BucketLevelW-1:0] bucket_level_q;
  logic        [        Qp6W-1:0] state_qp6_q;
  logic        [     TargetW-1:0] drain;
  logic        [     MbRowsW-1:0] rows_q;
  logic        [     MbRowsW-1:0] rows_sixes;
  logic        [             2:0] rows_mod;
  logic        [             2:0] left_out;
  logic        [     IdrSumW-1:0] idr_sum;
  logic        [  TargetPicW-1:0] pic_target;
  logic        [         QpW-1:0] job_clipped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PL_IDLE;
    end else if (start) begin
      state <= PL_LOAD;
    end else begin
      unique case (state)
        PL_LOAD: state <= PL_TARGET;
        PL_TARGET: state <= PL_INTEGER;
        PL_INTEGER: state <= PL_FRACTION;
        PL_FRACTION: state <= PL_PICTURE;
        PL_PICTURE: state <= PL_BUDGET;
        PL_BUDGET: state <= PL_IDLE;
        default: state <= PL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_done <= 1'b0;
    end else begin
      plan_done <= (state == PL_BUDGET) && !start;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      idr_q <= idr;
      ref_valid_q <= ref_valid;
      job_qp_q <= job_qp;
      qp_min_q <= qp_min;
      qp_max_q <= qp_max;
      target_q <= target;
      bucket_level_q <= bucket_level;
      state_qp6_q <= state_qp6;
      rows_q <= mb_rows;
    end
  end

  // T * I by two bits of I a cycle, from the low end, over the first three
  // states
  always_comb begin
    ratio_addend = '0;
    for (int index = 0; index < int'(RatioBitsPerStep); index++) begin
      if (ratio_left[index]) begin
        ratio_addend = ratio_addend + (IdrSumW'(target_q) << index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      ratio_left <= idr_ratio;
      idr_sum <= '0;
    end else if (state == PL_LOAD || state == PL_TARGET || state == PL_INTEGER) begin
      ratio_left <= ratio_left >> RatioBitsPerStep;
      idr_sum <= idr_sum + (ratio_addend << (RatioBitsPerStep * (int'(state) - int'(PL_LOAD))));
    end
  end

  // R mod 6 as R - 6 (R * 171 >> 10)
  assign rows_sixes = MbRowsW'((RowsDivW'(rows_q) * RowsDivW'(SixthScale)) >> SixthShift);

  always_comb begin
    if (job_qp_q < qp_min_q) begin
      job_clipped = qp_min_q;
    end else if (job_qp_q > qp_max_q) begin
      job_clipped = qp_max_q;
    end else begin
      job_clipped = job_qp_q;
    end
  end

  always_ff @(posedge clk) begin
    unique case (state)
      PL_LOAD: begin
        if ((bucket_level_q >> DrainShift) > BucketLevelW'(target_q >> DrainCapShift)) begin
          drain <= target_q >> DrainCapShift;
        end else begin
          drain <= TargetW'(bucket_level_q >> DrainShift);
        end
        // e = max(len(8T) - 16, 0)
        unit_shift <= '0;
        for (int index = 0; index < int'(TargetW); index++) begin
          if (target_q[index] && (index + 4 > int'(UnitBitsTop))) begin
            unit_shift <= UnitShiftW'(index + 4 - int'(UnitBitsTop));
          end
        end
        q6_low <= Qp6W'(qp_min_q) * Qp6W'(6);
        q6_high <= Qp6W'(qp_max_q) * Qp6W'(6);
        q6 <= ref_valid_q ? state_qp6_q : Qp6W'(job_clipped) * Qp6W'(6);
        rows_mod <= 3'(rows_q - rows_sixes * MbRowsW'(6));
      end
      PL_TARGET: begin
        target_eff <= target_q - drain;
        if (q6 < q6_low) begin
          q6 <= q6_low;
        end else if (q6 > q6_high) begin
          q6 <= q6_high;
        end
      end
      PL_INTEGER: begin
        pic_qp <= QpW'(((Qp6W + SixthShift)'(q6) * (Qp6W + SixthShift)'(SixthScale)) >> SixthShift);
      end
      PL_FRACTION: begin
        fraction <= 3'(q6 - Qp6W'(pic_qp) * Qp6W'(6));
      end
      PL_PICTURE: begin
        pic_target <= idr_q ? TargetPicW'(idr_sum >> 2) : TargetPicW'(target_eff);
        left_out   <= mod_six(6'(rows_mod) * 6'(fraction));
      end
      PL_BUDGET: begin
        budget <= UnitBitsW'(((TargetPicW + 3)'(pic_target) << 3) >> unit_shift);
        minimum_units <= UnitBitsW'((((TargetPicW + 3)'(pic_target) << 3) >> unit_shift) >> 3);
        if (MbRowsW'({left_out, 1'b0}) > rows_q) begin
          loop_round <= MbRowsW'({left_out, 1'b0});
        end else begin
          loop_round <= rows_q;
        end
      end
      default: begin
      end
    endcase
  end

  assign budget_bits = BudgetW'(pic_target) << 3;

endmodule
