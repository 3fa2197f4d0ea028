module gv_rc_row
  import gv_pkg::*;
  import gv_rc_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               load,
    input  logic               hold,
    input  logic [    QpW-1:0] pic_qp,
    input  logic [    QpW-1:0] qp_min,
    input  logic [    QpW-1:0] qp_max,
    input  logic [  StepW-1:0] row_step,
    input  logic [ ShareW-1:0] share_total,
    input  logic [TargetW-1:0] target_eff,
    input  logic               in_valid,
    input  logic [   MbYW-1:0] in_row,
    input  logic [ ShareW-1:0] in_share,
    input  logic [  BitsW-1:0] in_bits,
    output logic               out_valid,
    output logic [   MbYW-1:0] out_row,
    output logic [    QpW-1:0] out_qp
);

  localparam int unsigned CommittedW = BitsW + ShareW;
  localparam int unsigned BudgetW = TargetW + ShareW;
  localparam int unsigned CompareW = CommittedW + 3;
  localparam int unsigned PieceW = BudgetW / 3;
  localparam int unsigned FactorW = RowFactorW;
  localparam int unsigned PartW = PieceW + FactorW;
  localparam int unsigned GapW = PieceW - FactorW;
  localparam int unsigned MiddleW = 2 * PieceW + FactorW;
  localparam int unsigned TopW = PartW - FactorW;
  localparam int unsigned CompareLowW = CompareW / 2;
  localparam int unsigned MulLatency = 4;
  localparam int unsigned Lead = MulLatency + 4;
  localparam int unsigned Factors = RowLen;
  localparam int unsigned CountW = $clog2(Factors + 1);

  // committed bits times the table total, and the target times the row's share
  logic [CommittedW-1:0] committed;
  logic [   BudgetW-1:0] budget;

  gv_rc_mul #(
      .AW        (BitsW),
      .BW        (ShareW),
      .InputStage(1'b1)
  ) u_committed_mul (
      .clk    (clk),
      .a      (in_bits),
      .b      (share_total),
      .product(committed)
  );

  gv_rc_mul #(
      .AW        (TargetW),
      .BW        (ShareW),
      .InputStage(1'b1)
  ) u_budget_mul (
      .clk    (clk),
      .a      (target_eff),
      .b      (in_share),
      .product(budget)
  );

  logic [Lead-1:0] lead_valid;
  logic [MbYW-1:0] lead_row   [Lead];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      lead_valid <= '0;
    end else begin
      lead_valid <= {lead_valid[Lead-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    lead_row[0] <= in_row;
    for (int stage = 1; stage < Lead; stage++) begin
      lead_row[stage] <= lead_row[stage-1];
    end
  end

  // Multiples of the budget against four times the committed bits. Each
  // factor takes its own copy of the budget, the budget is multiplied in three
  // pieces, and the pieces are added over two stages before the split compare.
  logic [CompareW-1:0] committed_x4  [      3];
  logic [ BudgetW-1:0] budget_copy   [Factors];
  logic [   PartW-1:0] part_low      [Factors];
  logic [   PartW-1:0] part_middle   [Factors];
  logic [   PartW-1:0] part_high     [Factors];
  logic [ MiddleW-1:0] multiple_low  [Factors];
  logic                multiple_carry[Factors];
  logic [    TopW-1:0] multiple_top  [Factors];
  logic [CompareW-1:0] multiple      [Factors];
  logic [ Factors-1:0] low_ge;
  logic [ Factors-1:0] high_gt;
  logic [ Factors-1:0] high_eq;
  logic [ Factors-1:0] at_least;

  for (genvar index = 0; index < Factors; index++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk) begin
      budget_copy[index] <= budget;
    end
  end

  always_comb begin
    for (int index = 0; index < Factors; index++) begin
      multiple[index] = {
        (CompareW - MiddleW)'(multiple_top[index] + TopW'(multiple_carry[index])),
        multiple_low[index]
      };
    end
  end

  always_ff @(posedge clk) begin
    committed_x4[0] <= CompareW'(committed) << 2;
    committed_x4[1] <= committed_x4[0];
    committed_x4[2] <= committed_x4[1];
    for (int index = 0; index < Factors; index++) begin
      part_low[index] <= PartW'(budget_copy[index][PieceW-1:0]) * PartW'(RowFactor[index]);
      part_middle[index] <= PartW'(budget_copy[index][2*PieceW-1:PieceW]) * PartW'(RowFactor[index]);
      part_high[index] <= PartW'(budget_copy[index][BudgetW-1:2*PieceW]) * PartW'(RowFactor[index]);
      // the low and high parts do not overlap, so only the middle one is added
      multiple_low[index][PieceW-1:0] <= part_low[index][PieceW-1:0];
      {multiple_carry[index], multiple_low[index][MiddleW-1:PieceW]} <=
          (PartW + 1)'({part_high[index][FactorW-1:0], GapW'(0), part_low[index][PartW-1:PieceW]}) +
          (PartW + 1)'(part_middle[index]);
      multiple_top[index] <= part_high[index][PartW-1:FactorW];
      low_ge[index] <= committed_x4[2][CompareLowW-1:0] >= multiple[index][CompareLowW-1:0];
      high_gt[index] <= committed_x4[2][CompareW-1:CompareLowW] > multiple[index][CompareW-1:CompareLowW];
      high_eq[index] <= committed_x4[2][CompareW-1:CompareLowW] == multiple[index][CompareW-1:CompareLowW];
    end
  end

  assign at_least = high_gt | (high_eq & low_ge);

  // The offset is the count of factors reached less the number of lower
  // factors. The picture QP, the row step and that number are summed beside
  // the count, which then takes one add.
  logic                     offset_valid;
  logic        [  MbYW-1:0] offset_row;
  logic        [CountW-1:0] reached;
  logic signed [  SQpW-1:0] base;
  logic signed [  SQpW-1:0] base_low;
  logic signed [  SQpW-1:0] base_high;
  logic signed [  SQpW-1:0] wanted;
  logic signed [  SQpW-1:0] wanted_low;
  logic signed [  SQpW-1:0] wanted_high;
  logic        [   QpW-1:0] wanted_clipped;
  logic signed [  SQpW-1:0] step_floor;
  logic signed [  SQpW-1:0] step_ceiling;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      offset_valid <= 1'b0;
    end else begin
      offset_valid <= lead_valid[Lead-1];
    end
  end

  always_comb begin
    reached = '0;
    for (int index = 0; index < Factors; index++) begin
      reached = reached + CountW'(at_least[index]);
    end
  end

  assign base = $signed(SQpW'(pic_qp)) - $signed(SQpW'(RowLowerLen));
  assign base_low = base + $signed(SQpW'(row_step));
  assign base_high = base - $signed(SQpW'(row_step));
  assign wanted = base + $signed(SQpW'(reached));

  // The wanted QP is compared with both step limits and clipped before the
  // loop through the row above, which then holds only 7-bit compares and the
  // final select. This relies on the row above lying inside the limits.
  always_ff @(posedge clk) begin
    offset_row  <= lead_row[Lead-1];
    wanted_low  <= base_low + $signed(SQpW'(reached));
    wanted_high <= base_high + $signed(SQpW'(reached));
    if (wanted < $signed(SQpW'(qp_min))) begin
      wanted_clipped <= qp_min;
    end else if (wanted > $signed(SQpW'(qp_max))) begin
      wanted_clipped <= qp_max;
    end else begin
      wanted_clipped <= QpW'(wanted);
    end
    step_floor   <= $signed(SQpW'(qp_min)) + $signed(SQpW'(row_step));
    step_ceiling <= $signed(SQpW'(qp_max)) - $signed(SQpW'(row_step));
  end

  // step limit against the row above, then the stream limits
  logic signed [SQpW-1:0] above;
  logic        [ QpW-1:0] row_down;
  logic        [ QpW-1:0] row_up;
  logic        [ QpW-1:0] row_qp;

  always_comb begin
    row_down = (above < step_floor) ? qp_min : QpW'(above - $signed(SQpW'(row_step)));
    row_up   = (above > step_ceiling) ? qp_max : QpW'(above + $signed(SQpW'(row_step)));
    if (hold) begin
      row_qp = pic_qp;
    end else if (wanted_low < above) begin
      row_qp = row_down;
    end else if (wanted_high > above) begin
      row_qp = row_up;
    end else begin
      row_qp = wanted_clipped;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= offset_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      above <= SQpW'(pic_qp);
    end else if (offset_valid) begin
      above <= SQpW'(row_qp);
    end
    if (offset_valid) begin
      out_row <= offset_row + MbYW'(RowLead);
      out_qp  <= row_qp;
    end
  end

endmodule
