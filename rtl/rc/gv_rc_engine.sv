module gv_rc_engine
  import gv_pkg::*;
  import gv_rc_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,
    input  logic [       QpW-1:0] qp_min,
    input  logic [       QpW-1:0] qp_max,
    input  logic [     StepW-1:0] row_step,
    input  logic                  two_rows,
    input  logic                  plan_valid,
    input  logic [      Qp6W-1:0] q6,
    input  logic [      Qp6W-1:0] q6_low,
    input  logic [      Qp6W-1:0] q6_high,
    input  logic [       QpW-1:0] pic_qp,
    input  logic [UnitShiftW-1:0] unit_shift,
    input  logic [ UnitBitsW-1:0] budget,
    input  logic [ UnitBitsW-1:0] minimum_units,
    input  logic [   TargetW-1:0] target_eff,
    input  logic                  table_ready,
    input  logic [      Qp6W-1:0] table_q6,
    input  logic [ TableSumW-1:0] table_total,
    output logic                  read_valid,
    output logic [      MbYW-1:0] read_row,
    input  logic                  read_done,
    input  logic [ RowEntryW-1:0] read_head,
    input  logic [ RowEntryW-1:0] read_total,
    input  logic                  decide_valid,
    output logic                  decide_ready,
    input  logic [      MbYW-1:0] decide_row,
    input  logic [     BitsW-1:0] decide_bits,
    input  logic                  decide_still,
    output logic [      MbYW-1:0] look_row,
    input  logic [       QpW-1:0] look_qp,
    input  logic [       QpW-1:0] look_plan,
    output logic                  decided,
    output logic [      MbYW-1:0] decided_row,
    output logic [       QpW-1:0] decided_qp,
    input  logic                  loop_go,
    input  logic [ RowQpSumW-1:0] row_qp_sum,
    input  logic [   MbRowsW-1:0] mb_rows,
    input  logic [   MbRowsW-1:0] loop_round,
    input  logic [ PicBytesW-1:0] pic_bytes,
    output logic                  loop_done,
    output logic [      Qp6W-1:0] loop_qp6,
    output logic                  idle
);

  localparam int unsigned MulAW = SolveW;
  localparam int unsigned MulBW = RatioW;
  localparam int unsigned ProductW = MulAW + MulBW;
  localparam int unsigned MulLatency = 4;
  localparam int unsigned WeightW = 30;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned SumW = 30;
  localparam int unsigned XW = Qp6W + 2;
  localparam int unsigned RemW = UnitBitsW;
  localparam int unsigned RatioSumW = UnitBitsW + 1;
  localparam int unsigned HalfW = ProductW / 2;
  localparam int unsigned DiffW = ProductW + 1;
  localparam int unsigned LenW = $clog2(DiffW + 1);
  localparam int unsigned CompareW = PicBytesW + 8;
  localparam int unsigned CountW = 5;
  localparam int unsigned StepCountW = 6;
  localparam int unsigned QuotientW = Qp6W;
  localparam int unsigned WalkW = RowQpSumW + 4;
  localparam int unsigned OctaveScale = 57;
  localparam int unsigned OctaveShift = 10;

  typedef enum logic [5:0] {
    EN_IDLE,
    EN_DEC_PLAN,
    EN_DEC_J0,
    EN_DEC_PREV,
    EN_DEC_HEAD,
    EN_DEC_READ,
    EN_DEC_ABOVE,
    EN_DEC_USED,
    EN_DEC_WEIGH,
    EN_DEC_WAIT_W,
    EN_DEC_SUM,
    EN_DEC_RATIO,
    EN_DEC_NORM,
    EN_DEC_SCALE,
    EN_DEC_SOLVE,
    EN_DEC_WAIT_S,
    EN_DEC_DIFF_LOW,
    EN_DEC_DIFF_HIGH,
    EN_DEC_NORM_Z,
    EN_DEC_SCALE_Z,
    EN_DEC_LADDER,
    EN_DEC_WAIT_L,
    EN_DEC_OFFSET,
    EN_DEC_RANGE,
    EN_DEC_STEP,
    EN_LOOP_LOAD,
    EN_LOOP_WALK,
    EN_LOOP_LADDER,
    EN_LOOP_WAIT,
    EN_LOOP_SUM,
    EN_LOOP_CLAMP
  } engine_state_e;

  // what to do with a product when it leaves the multiplier
  typedef enum logic [3:0] {
    TAG_NONE,
    TAG_HEAD,
    TAG_REST,
    TAG_ROW,
    TAG_ABOVE,
    TAG_UNDECIDED,
    TAG_SOLVE_RB,
    TAG_SOLVE_TA,
    TAG_SOLVE_VA,
    TAG_RAISE,
    TAG_LOWER
  } tag_e;

  engine_state_e                  state;
  logic          [StepCountW-1:0] step;

  function automatic logic [LenW-1:0] bit_length(input logic [DiffW-1:0] value);
    logic [LenW-1:0] length;
    length = '0;
    for (int index = 0; index < int'(DiffW); index++) begin
      if (value[index]) begin
        length = LenW'(index + 1);
      end
    end
    return length;
  endfunction

  // shift that brings a value of the given length below 2^width
  function automatic logic [LenW-1:0] fit_shift(input logic [LenW-1:0] length,
                                                input logic [LenW-1:0] width);
    return (length > width) ? length - width : '0;
  endfunction

  function automatic logic [QpW-1:0] clip(input logic signed [SQpW-1:0] value,
                                          input logic [QpW-1:0] low, input logic [QpW-1:0] high);
    if (value < $signed(SQpW'(low))) begin
      return low;
    end else if (value > $signed(SQpW'(high))) begin
      return high;
    end
    return QpW'(value);
  endfunction

  // factors of the ladders, raise factors first
  function automatic logic [RowFactorW-1:0] row_factor(input logic [StepCountW-1:0] index);
    logic [RowFactorW-1:0] factor;
    factor = '0;
    for (int entry = 0; entry < int'(RowLadderLen); entry++) begin
      if (index == StepCountW'(entry)) begin
        factor = RowRaise[entry];
      end
      if (index == StepCountW'(entry + RowLadderLen)) begin
        factor = RowLower[entry];
      end
    end
    return factor;
  endfunction

  function automatic logic [LoopFactorW-1:0] loop_factor(input logic [StepCountW-1:0] index);
    logic [LoopFactorW-1:0] factor;
    factor = '0;
    for (int entry = 0; entry < int'(LoopLadderLen); entry++) begin
      if (index == StepCountW'(entry)) begin
        factor = LoopRaise[entry];
      end
      if (index == StepCountW'(entry + LoopLadderLen)) begin
        factor = LoopLower[entry];
      end
    end
    return factor;
  endfunction

  // mantissa and right shift of the weight of x sixths of a QP
  typedef struct packed {
    logic [MantissaW-1:0] mantissa;
    logic [ShiftW-1:0]    shift;
  } weight_t;

  function automatic weight_t weight_of(input logic signed [XW-1:0] x);
    logic [XW-1:0] position;
    logic [XW+OctaveShift-1:0] scaled;
    logic [3:0] octave;
    logic [XW-1:0] index;
    weight_t result;
    if (x < -$signed(XW'(WeightClamp))) begin
      position = '0;
    end else if (x > $signed(XW'(WeightClamp))) begin
      position = XW'(2 * WeightClamp);
    end else begin
      position = XW'(x + $signed(XW'(WeightClamp)));
    end
    scaled = (XW + OctaveShift)'(position) * (XW + OctaveShift)'(OctaveScale);
    octave = 4'(scaled >> OctaveShift);
    index = position - XW'(octave) * XW'(WeightSteps);
    result.mantissa = Mantissa[0];
    for (int entry = 1; entry < int'(WeightSteps); entry++) begin
      if (index == XW'(entry)) begin
        result.mantissa = Mantissa[entry];
      end
    end
    result.shift = ShiftW'(WeightFracW + WeightClamp / WeightSteps) - ShiftW'(octave);
    return result;
  endfunction

  // decision
  logic        [     MbYW-1:0] row_n;
  logic        [     MbYW-1:0] row_j0;
  logic        [    BitsW-1:0] bits;
  logic                        still;
  logic                        first;
  logic        [    BitsW-1:0] picture_units;
  logic                        spare;
  logic        [     RemW-1:0] remaining;
  logic        [RatioSumW-1:0] ratio_a1;
  logic        [      QpW-1:0] plan_n;
  logic        [      QpW-1:0] qp_j0;
  logic        [      QpW-1:0] qp_above;
  logic        [RowEntryW-1:0] head;
  logic        [RowEntryW-1:0] total;
  logic        [RowEntryW-1:0] rest;
  logic        [RowEntryW-1:0] above_total;
  logic        [TableSumW-1:0] used;
  logic        [TableSumW-1:0] used_before;
  logic        [TableSumW-1:0] undecided;
  logic signed [       XW-1:0] x_j0;
  logic signed [       XW-1:0] x_above;
  logic signed [       XW-1:0] x_pic;
  weight_t                     weight_j0;
  weight_t                     weight_above;
  weight_t                     weight_pic;
  logic        [  WeightW-1:0] weighted_head;
  logic        [  WeightW-1:0] weighted_rest;
  logic        [  WeightW-1:0] weighted_row;
  logic        [  WeightW-1:0] weighted_above;
  logic        [  WeightW-1:0] weighted_undecided;
  logic        [     SumW-1:0] committed_rows;
  logic        [     SumW-1:0] predicted;
  logic        [     SumW-1:0] tail;
  logic        [     SumW-1:0] ratio_b1;
  logic        [     LenW-1:0] ratio_shift;
  logic        [     LenW-1:0] solve_shift;
  logic        [   RatioW-1:0] ratio_a;
  logic        [   RatioW-1:0] ratio_b;
  logic        [   SolveW-1:0] solve_r;
  logic        [   SolveW-1:0] solve_t;
  logic        [   SolveW-1:0] solve_v;
  logic        [ ProductW-1:0] product_rb;
  logic        [ ProductW-1:0] product_ta;
  logic        [ ProductW-1:0] product_va;
  logic        [    HalfW-1:0] diff_low;
  logic                        diff_borrow;
  logic        [    DiffW-1:0] diff;
  logic                        diff_positive;
  logic        [     LenW-1:0] diff_shift;
  logic        [   SolveW-1:0] solve_z;
  logic        [   SolveW-1:0] solve_vz;
  logic signed [     SQpW-1:0] offset;
  logic signed [     SQpW-1:0] ranged;

  // ladders, shared by the decision and the picture loop
  logic        [   CountW-1:0] raise_count;
  logic        [   CountW-1:0] lower_count;
  logic        [ CompareW-1:0] compare_ref;
  logic                        hit_valid;
  logic                        hit_raise;
  logic                        hit;

  // picture loop
  logic        [    WalkW-1:0] walk_rest;
  logic        [    WalkW-1:0] walk_divisor;
  logic        [QuotientW-1:0] quotient;
  logic signed [     Qp6W+1:0] loop_sum;

  // multiplier and the tags that follow its products
  logic        [    MulAW-1:0] mul_a;
  logic        [    MulBW-1:0] mul_b;
  tag_e                        issue_tag;
  logic        [   ShiftW-1:0] issue_shift;
  logic        [ ProductW-1:0] product;
  tag_e                        tag_pipe           [MulLatency];
  logic        [   ShiftW-1:0] shift_pipe         [MulLatency];
  logic                        mul_busy;
  logic        [  WeightW-1:0] product_shifted;

  gv_rc_mul #(
      .AW        (MulAW),
      .BW        (MulBW),
      .InputStage(1'b1)
  ) u_mul (
      .clk    (clk),
      .a      (mul_a),
      .b      (mul_b),
      .product(product)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      for (int stage = 0; stage < int'(MulLatency); stage++) begin
        tag_pipe[stage] <= TAG_NONE;
      end
    end else begin
      tag_pipe[0] <= issue_tag;
      for (int stage = 1; stage < int'(MulLatency); stage++) begin
        tag_pipe[stage] <= tag_pipe[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    shift_pipe[0] <= issue_shift;
    for (int stage = 1; stage < int'(MulLatency); stage++) begin
      shift_pipe[stage] <= shift_pipe[stage-1];
    end
  end

  always_comb begin
    mul_busy = 1'b0;
    for (int stage = 0; stage < int'(MulLatency); stage++) begin
      if (tag_pipe[stage] != TAG_NONE) begin
        mul_busy = 1'b1;
      end
    end
  end

  assign product_shifted = WeightW'(product >> shift_pipe[MulLatency-1]);

  // operands of the product issued in each state
  always_comb begin
    mul_a = '0;
    mul_b = '0;
    issue_tag = TAG_NONE;
    issue_shift = '0;
    unique case (state)
      EN_DEC_WEIGH: begin
        unique case (step)
          StepCountW'(0): begin
            mul_a = MulAW'(head);
            mul_b = MulBW'(weight_j0.mantissa);
            issue_shift = weight_j0.shift;
            issue_tag = TAG_HEAD;
          end
          StepCountW'(1): begin
            mul_a = MulAW'(rest);
            mul_b = MulBW'(weight_j0.mantissa);
            issue_shift = weight_j0.shift;
            issue_tag = TAG_REST;
          end
          StepCountW'(2): begin
            mul_a = MulAW'(total);
            mul_b = MulBW'(weight_j0.mantissa);
            issue_shift = weight_j0.shift;
            issue_tag = TAG_ROW;
          end
          StepCountW'(3): begin
            mul_a = MulAW'(above_total);
            mul_b = MulBW'(weight_above.mantissa);
            issue_shift = weight_above.shift;
            issue_tag = TAG_ABOVE;
          end
          default: begin
            mul_a = MulAW'(undecided);
            mul_b = MulBW'(weight_pic.mantissa);
            issue_shift = weight_pic.shift;
            issue_tag = TAG_UNDECIDED;
          end
        endcase
      end
      EN_DEC_SOLVE: begin
        unique case (step)
          StepCountW'(0): begin
            mul_a = solve_r;
            mul_b = ratio_b;
            issue_tag = TAG_SOLVE_RB;
          end
          StepCountW'(1): begin
            mul_a = solve_t;
            mul_b = ratio_a;
            issue_tag = TAG_SOLVE_TA;
          end
          default: begin
            mul_a = solve_v;
            mul_b = ratio_a;
            issue_tag = TAG_SOLVE_VA;
          end
        endcase
      end
      EN_DEC_LADDER: begin
        mul_a = solve_z;
        mul_b = MulBW'(row_factor(step));
        issue_tag = (step < StepCountW'(RowLadderLen)) ? TAG_RAISE : TAG_LOWER;
      end
      EN_LOOP_LADDER: begin
        mul_a = MulAW'(target_eff);
        mul_b = MulBW'(loop_factor(step));
        issue_tag = (step < StepCountW'(LoopLadderLen)) ? TAG_RAISE : TAG_LOWER;
      end
      default: begin
      end
    endcase
  end

  // products back from the multiplier
  always_ff @(posedge clk) begin
    unique case (tag_pipe[MulLatency-1])
      TAG_HEAD: weighted_head <= product_shifted;
      TAG_REST: weighted_rest <= product_shifted;
      TAG_ROW: weighted_row <= product_shifted;
      TAG_ABOVE: weighted_above <= product_shifted;
      TAG_UNDECIDED: weighted_undecided <= product_shifted;
      TAG_SOLVE_RB: product_rb <= product;
      TAG_SOLVE_TA: product_ta <= product;
      TAG_SOLVE_VA: product_va <= product;
      default: begin
      end
    endcase
  end

  // Ladder comparisons are registered before they are counted, to keep the
  // wide compare and the count in separate cycles.
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      hit_valid <= 1'b0;
    end else begin
      hit_valid <= (tag_pipe[MulLatency-1] == TAG_RAISE) || (tag_pipe[MulLatency-1] == TAG_LOWER);
    end
  end

  always_ff @(posedge clk) begin
    hit_raise <= tag_pipe[MulLatency-1] == TAG_RAISE;
    if (tag_pipe[MulLatency-1] == TAG_RAISE) begin
      hit <= compare_ref >= CompareW'(product);
    end else begin
      hit <= compare_ref < CompareW'(product);
    end
  end

  always_ff @(posedge clk) begin
    if (state == EN_DEC_SCALE_Z || state == EN_LOOP_LOAD) begin
      raise_count <= '0;
      lower_count <= '0;
    end else if (hit_valid && hit) begin
      if (hit_raise) begin
        raise_count <= raise_count + 1'b1;
      end else begin
        lower_count <= lower_count + 1'b1;
      end
    end
  end

  // sequence
  logic decide_take;
  logic step_last;

  assign decide_take = (state == EN_IDLE) && plan_valid && table_ready && decide_valid &&
      !start && !loop_go;
  assign decide_ready = decide_take;

  always_comb begin
    unique case (state)
      EN_DEC_WEIGH: step_last = step == StepCountW'(4);
      EN_DEC_SOLVE: step_last = step == StepCountW'(2);
      EN_DEC_LADDER: step_last = step == StepCountW'(2 * RowLadderLen - 1);
      EN_LOOP_WALK: step_last = step == StepCountW'(QuotientW - 1);
      EN_LOOP_LADDER: step_last = step == StepCountW'(2 * LoopLadderLen - 1);
      default: step_last = 1'b1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= EN_IDLE;
      step  <= '0;
    end else if (start) begin
      state <= EN_IDLE;
      step  <= '0;
    end else begin
      if (!step_last) begin
        step <= step + 1'b1;
      end else begin
        step <= '0;
      end
      unique case (state)
        EN_IDLE: begin
          if (loop_go) begin
            state <= EN_LOOP_LOAD;
          end else if (decide_take) begin
            state <= EN_DEC_PLAN;
          end
        end
        EN_DEC_PLAN: state <= EN_DEC_J0;
        EN_DEC_J0: state <= EN_DEC_PREV;
        EN_DEC_PREV: state <= EN_DEC_HEAD;
        EN_DEC_HEAD: begin
          if (read_done) begin
            state <= two_rows ? EN_DEC_READ : EN_DEC_USED;
          end
        end
        EN_DEC_READ: state <= EN_DEC_ABOVE;
        EN_DEC_ABOVE: begin
          if (read_done) begin
            state <= EN_DEC_USED;
          end
        end
        EN_DEC_USED: state <= EN_DEC_WEIGH;
        EN_DEC_WEIGH: begin
          if (step_last) begin
            state <= EN_DEC_WAIT_W;
          end
        end
        EN_DEC_WAIT_W: begin
          if (!mul_busy) begin
            state <= EN_DEC_SUM;
          end
        end
        EN_DEC_SUM: state <= EN_DEC_RATIO;
        EN_DEC_RATIO: state <= EN_DEC_NORM;
        EN_DEC_NORM: state <= EN_DEC_SCALE;
        EN_DEC_SCALE: state <= EN_DEC_SOLVE;
        EN_DEC_SOLVE: begin
          if (step_last) begin
            state <= EN_DEC_WAIT_S;
          end
        end
        EN_DEC_WAIT_S: begin
          if (!mul_busy) begin
            state <= EN_DEC_DIFF_LOW;
          end
        end
        EN_DEC_DIFF_LOW: state <= EN_DEC_DIFF_HIGH;
        EN_DEC_DIFF_HIGH: state <= EN_DEC_NORM_Z;
        EN_DEC_NORM_Z: state <= EN_DEC_SCALE_Z;
        EN_DEC_SCALE_Z: state <= EN_DEC_LADDER;
        EN_DEC_LADDER: begin
          if (step_last) begin
            state <= EN_DEC_WAIT_L;
          end
        end
        EN_DEC_WAIT_L: begin
          if (!mul_busy && !hit_valid) begin
            state <= EN_DEC_OFFSET;
          end
        end
        EN_DEC_OFFSET: state <= EN_DEC_RANGE;
        EN_DEC_RANGE: state <= EN_DEC_STEP;
        EN_DEC_STEP: state <= EN_IDLE;
        EN_LOOP_LOAD: state <= EN_LOOP_WALK;
        EN_LOOP_WALK: begin
          if (step_last) begin
            state <= EN_LOOP_LADDER;
          end
        end
        EN_LOOP_LADDER: begin
          if (step_last) begin
            state <= EN_LOOP_WAIT;
          end
        end
        EN_LOOP_WAIT: begin
          if (!mul_busy && !hit_valid) begin
            state <= EN_LOOP_SUM;
          end
        end
        EN_LOOP_SUM: state <= EN_LOOP_CLAMP;
        EN_LOOP_CLAMP: state <= EN_IDLE;
        default: state <= EN_IDLE;
      endcase
    end
  end

  // decision datapath
  assign row_j0 = two_rows ? row_n - MbYW'(2) : row_n - MbYW'(1);

  // The lookup row is registered a state ahead, so the state decode and the
  // subtraction stay off the row QP lookup of the unit, which missed the clock
  // behind them in synthesis of the whole design.
  always_ff @(posedge clk) begin
    if (decide_take) begin
      look_row <= decide_row;
    end else if (state == EN_DEC_PLAN) begin
      look_row <= row_j0;
    end else if (state == EN_DEC_J0) begin
      look_row <= row_n - 1'b1;
    end
  end

  assign read_valid = (state == EN_DEC_PLAN) || (state == EN_DEC_READ);
  assign read_row   = (state == EN_DEC_PLAN) ? row_j0 : row_n - 1'b1;

  always_ff @(posedge clk) begin
    if (decide_take) begin
      row_n <= decide_row;
      bits  <= decide_bits;
      still <= decide_still;
    end
    unique case (state)
      EN_DEC_PLAN: begin
        plan_n <= look_plan;
        // every row from k on is decided in order, so row k starts the sums
        first <= row_n == (two_rows ? MbYW'(2) : MbYW'(1));
        picture_units <= bits >> unit_shift;
      end
      EN_DEC_J0: begin
        qp_j0 <= look_qp;
        spare <= picture_units < BitsW'(budget);
        remaining <= budget - UnitBitsW'(picture_units);
      end
      EN_DEC_PREV: begin
        qp_above <= look_qp;
        ratio_a1 <= RatioSumW'(UnitBitsW'(picture_units)) + RatioSumW'(minimum_units);
      end
      EN_DEC_HEAD: begin
        if (read_done) begin
          head <= read_head;
          total <= read_total;
          above_total <= read_total;
          rest <= read_total - read_head;
        end
        x_j0 <= $signed(XW'(table_q6)) - $signed(XW'(qp_j0) * XW'(6));
        x_above <= $signed(XW'(table_q6)) - $signed(XW'(qp_above) * XW'(6));
        x_pic <= $signed(XW'(table_q6)) - $signed(XW'(q6));
      end
      EN_DEC_ABOVE: begin
        if (read_done) begin
          above_total <= read_total;
        end
      end
      EN_DEC_USED: begin
        if (first) begin
          used <= (two_rows ? TableSumW'(total) : '0) + TableSumW'(above_total);
        end else begin
          used <= used_before + TableSumW'(above_total);
        end
        weight_j0 <= weight_of(x_j0);
        weight_above <= weight_of(x_above);
        weight_pic <= weight_of(x_pic);
      end
      EN_DEC_WEIGH: begin
        if (step == '0) begin
          undecided <= table_total - used;
        end
      end
      EN_DEC_SUM: begin
        predicted <= (first ? '0 : committed_rows) + SumW'(weighted_head);
        tail <= SumW'(weighted_rest) + (two_rows ? SumW'(weighted_above) : '0);
      end
      EN_DEC_RATIO: begin
        ratio_b1 <= predicted + SumW'(minimum_units);
      end
      EN_DEC_NORM: begin
        ratio_shift <= fit_shift(bit_length(DiffW'(ratio_a1) | DiffW'(ratio_b1)), LenW'(RatioW));
        solve_shift <= fit_shift(
            bit_length(DiffW'(remaining) | DiffW'(tail) | DiffW'(weighted_undecided)), LenW'(SolveW)
        );
      end
      EN_DEC_SCALE: begin
        ratio_a <= RatioW'(DiffW'(ratio_a1) >> ratio_shift);
        ratio_b <= RatioW'(DiffW'(ratio_b1) >> ratio_shift);
        solve_r <= SolveW'(DiffW'(remaining) >> solve_shift);
        solve_t <= SolveW'(DiffW'(tail) >> solve_shift);
        solve_v <= SolveW'(DiffW'(weighted_undecided) >> solve_shift);
      end
      EN_DEC_DIFF_LOW: begin
        {diff_borrow, diff_low} <= (HalfW + 1)'(product_rb[HalfW-1:0]) -
            (HalfW + 1)'(product_ta[HalfW-1:0]);
      end
      EN_DEC_DIFF_HIGH: begin
        diff <= {
          (DiffW - HalfW)'(product_rb[ProductW-1:HalfW]) -
              (DiffW - HalfW)'(product_ta[ProductW-1:HalfW]) - (DiffW - HalfW)'(diff_borrow),
          diff_low
        };
      end
      EN_DEC_NORM_Z: begin
        diff_positive <= !diff[DiffW-1] && (diff != '0);
        diff_shift <= fit_shift(
            bit_length({1'b0, diff[DiffW-2:0]} | DiffW'(product_va)), LenW'(SolveW)
        );
      end
      EN_DEC_SCALE_Z: begin
        solve_z  <= SolveW'(diff >> diff_shift);
        solve_vz <= SolveW'(product_va >> diff_shift);
      end
      EN_DEC_OFFSET: begin
        if (!spare || !diff_positive) begin
          offset <= SQpW'(RowRange + 1);
        end else if (still && raise_count < lower_count) begin
          offset <= '0;
        end else begin
          offset <= $signed(SQpW'(raise_count)) - $signed(SQpW'(lower_count));
        end
      end
      EN_DEC_RANGE: begin
        ranged <= $signed(SQpW'(plan_n)) + offset;
        if ($signed(
                SQpW'(plan_n)
            ) + offset < $signed(
                SQpW'(pic_qp)
            ) - $signed(
                SQpW'(RowRange)
            )) begin
          ranged <= $signed(SQpW'(pic_qp)) - $signed(SQpW'(RowRange));
        end else if ($signed(
                SQpW'(plan_n)
            ) + offset > $signed(
                SQpW'(pic_qp)
            ) + $signed(
                SQpW'(RowRange + 1)
            )) begin
          ranged <= $signed(SQpW'(pic_qp)) + $signed(SQpW'(RowRange + 1));
        end
      end
      EN_DEC_STEP: begin
        committed_rows <= (first ? '0 : committed_rows) + SumW'(weighted_row);
        used_before <= used;
      end
      default: begin
      end
    endcase
  end

  // compare reference of the ladders: 256 V for a decision, 256 Pb for the loop
  always_comb begin
    if (state == EN_LOOP_LADDER || state == EN_LOOP_WAIT) begin
      compare_ref = CompareW'(pic_bytes) << 8;
    end else begin
      compare_ref = CompareW'(solve_vz) << 8;
    end
  end

  // new row QP: within the step of the row above, then the limits
  logic signed [SQpW-1:0] step_low;
  logic signed [SQpW-1:0] step_high;
  logic signed [SQpW-1:0] stepped;

  assign step_low  = $signed(SQpW'(qp_above)) - $signed(SQpW'(row_step));
  assign step_high = $signed(SQpW'(qp_above)) + $signed(SQpW'(row_step));

  always_comb begin
    if (ranged < step_low) begin
      stepped = step_low;
    end else if (ranged > step_high) begin
      stepped = step_high;
    end else begin
      stepped = ranged;
    end
  end

  assign decided = (state == EN_DEC_STEP) && !start;
  assign decided_row = row_n;
  assign decided_qp = clip(stepped, qp_min, qp_max);

  // picture loop: qm6 = (12 Kq + max(R, 2c)) div 2R by a restoring walk, then
  // the size ladder against the effective target
  always_ff @(posedge clk) begin
    unique case (state)
      EN_LOOP_LOAD: begin
        walk_rest <= (WalkW'(row_qp_sum) << 3) + (WalkW'(row_qp_sum) << 2) + WalkW'(loop_round);
        walk_divisor <= WalkW'(mb_rows) << QuotientW;
        quotient <= '0;
      end
      EN_LOOP_WALK: begin
        if (walk_rest >= walk_divisor) begin
          walk_rest <= walk_rest - walk_divisor;
          quotient  <= {quotient[QuotientW-2:0], 1'b1};
        end else begin
          quotient <= {quotient[QuotientW-2:0], 1'b0};
        end
        walk_divisor <= walk_divisor >> 1;
      end
      EN_LOOP_SUM: begin
        loop_sum <= $signed((Qp6W + 2)'(quotient)) + $signed((Qp6W + 2)'(raise_count)) -
            $signed((Qp6W + 2)'(lower_count));
      end
      EN_LOOP_CLAMP: begin
        if (loop_sum < $signed((Qp6W + 2)'(q6_low))) begin
          loop_qp6 <= q6_low;
        end else if (loop_sum > $signed((Qp6W + 2)'(q6_high))) begin
          loop_qp6 <= q6_high;
        end else begin
          loop_qp6 <= Qp6W'(loop_sum);
        end
      end
      default: begin
      end
    endcase
  end

  assign loop_done = (state == EN_LOOP_CLAMP) && !start;
  assign idle = (state == EN_IDLE) && !start;

endmodule
