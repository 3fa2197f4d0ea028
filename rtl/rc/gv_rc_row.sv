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
  localparam int unsigned FactorW = 6;
  localparam int unsigned PartW = PieceW + FactorW;
  localparam int unsigned CompareLowW = CompareW / 2;
  localparam int unsigned MulLatency = 3;
  localparam int unsigned Lead = MulLatency + 3;
  localparam int unsigned Factors = 6;
  localparam int unsigned Raises = 3;
  localparam int unsigned CountW = 2;
  localparam int unsigned OffsetW = 4;

  // budget factors in quarters, the raise entries first
  localparam logic [FactorW-1:0] Factor[Factors] = '{6'd34, 6'd38, 6'd43, 6'd30, 6'd27, 6'd24};

  // committed bits times the table total, and the target times the row's share
  logic [CommittedW-1:0] committed;
  logic [   BudgetW-1:0] budget;

  gv_rc_mul #(
      .AW     (BitsW),
      .BW     (ShareW),
      .StaticB(1'b1)
  ) u_committed_mul (
      .clk    (clk),
      .a      (in_bits),
      .b      (share_total),
      .product(committed)
  );

  gv_rc_mul #(
      .AW(TargetW),
      .BW(ShareW)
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

  // multiples of the budget against four times the committed bits, each wide
  // add and compare split in two register stages to keep the carry chains short
  logic [CompareW-1:0] committed_part;
  logic [CompareW-1:0] committed_x4;
  logic [   PartW-1:0] part_low       [Factors];
  logic [   PartW-1:0] part_middle    [Factors];
  logic [   PartW-1:0] part_high      [Factors];
  logic [CompareW-1:0] multiple       [Factors];
  logic [ Factors-1:0] low_ge;
  logic [ Factors-1:0] high_gt;
  logic [ Factors-1:0] high_eq;
  logic [ Factors-1:0] at_least;

  always_ff @(posedge clk) begin
    committed_part <= CompareW'(committed) << 2;
    committed_x4   <= committed_part;
    for (int index = 0; index < Factors; index++) begin
      part_low[index] <= PartW'(budget[PieceW-1:0]) * PartW'(Factor[index]);
      part_middle[index] <= PartW'(budget[2*PieceW-1:PieceW]) * PartW'(Factor[index]);
      part_high[index] <= PartW'(budget[BudgetW-1:2*PieceW]) * PartW'(Factor[index]);
      // the low and high parts do not overlap, so only the middle one is added
      multiple[index][PieceW-1:0] <= part_low[index][PieceW-1:0];
      multiple[index][CompareW-1:PieceW] <=
          ((CompareW - PieceW)'(part_high[index]) << PieceW |
           (CompareW - PieceW)'(part_low[index][PartW-1:PieceW])) +
          (CompareW - PieceW)'(part_middle[index]);
      low_ge[index] <= committed_x4[CompareLowW-1:0] >= multiple[index][CompareLowW-1:0];
      high_gt[index] <= committed_x4[CompareW-1:CompareLowW] > multiple[index][CompareW-1:CompareLowW];
      high_eq[index] <= committed_x4[CompareW-1:CompareLowW] == multiple[index][CompareW-1:CompareLowW];
    end
  end

  assign at_least = high_gt | (high_eq & low_ge);

  // offset from the picture QP
  logic                      offset_valid;
  logic        [   MbYW-1:0] offset_row;
  logic signed [OffsetW-1:0] offset;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      offset_valid <= 1'b0;
    end else begin
      offset_valid <= lead_valid[Lead-1];
    end
  end

  logic [CountW-1:0] raise_sum;
  logic [CountW-1:0] lower_sum;

  always_comb begin
    raise_sum = '0;
    for (int index = 0; index < Raises; index++) begin
      raise_sum = raise_sum + CountW'(at_least[index]);
    end
    lower_sum = '0;
    for (int index = Raises; index < Factors; index++) begin
      lower_sum = lower_sum + CountW'(!at_least[index]);
    end
  end

  assign offset = $signed(OffsetW'(raise_sum)) - $signed(OffsetW'(lower_sum));

  // The wanted QP is compared with both step limits and clipped before the
  // loop through the row above, which then holds only 7-bit compares and the
  // final select. This relies on the row above lying inside the limits.
  logic signed [SQpW-1:0] wanted;
  logic signed [SQpW-1:0] wanted_low;
  logic signed [SQpW-1:0] wanted_high;
  logic        [ QpW-1:0] wanted_clipped;
  logic signed [SQpW-1:0] step_floor;
  logic signed [SQpW-1:0] step_ceiling;

  assign wanted = $signed(SQpW'(pic_qp)) + SQpW'(offset);

  always_ff @(posedge clk) begin
    offset_row  <= lead_row[Lead-1];
    wanted_low  <= wanted + $signed(SQpW'(row_step));
    wanted_high <= wanted - $signed(SQpW'(row_step));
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
  logic        [ QpW-1:0] row_qp;

  always_comb begin
    if (hold) begin
      row_qp = pic_qp;
    end else if (wanted_low < above) begin
      row_qp = (above < step_floor) ? qp_min : QpW'(above - $signed(SQpW'(row_step)));
    end else if (wanted_high > above) begin
      row_qp = (above > step_ceiling) ? qp_max : QpW'(above + $signed(SQpW'(row_step)));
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
