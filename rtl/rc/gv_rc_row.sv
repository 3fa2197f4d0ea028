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
    input  logic [MbRowsW-1:0] mb_rows,
    input  logic [TargetW-1:0] target_eff,
    input  logic               in_valid,
    input  logic [   MbYW-1:0] in_row,
    input  logic [MbRowsW-1:0] in_rows_done,
    input  logic [  BitsW-1:0] in_bits,
    output logic               out_valid,
    output logic [   MbYW-1:0] out_row,
    output logic [    QpW-1:0] out_qp
);

  localparam int unsigned CommittedW = BitsW + MbRowsW;
  localparam int unsigned ShareW = TargetW + MbRowsW;
  localparam int unsigned CompareW = CommittedW + 1;
  localparam int unsigned ShareLowW = ShareW / 2;
  localparam int unsigned ShareHighW = ShareW - ShareLowW;
  localparam int unsigned FactorW = 7;
  localparam int unsigned PartW = ShareHighW + FactorW;
  localparam int unsigned CompareLowW = CompareW / 2;
  localparam int unsigned MulLatency = 3;
  localparam int unsigned Lead = MulLatency + 3;
  localparam int unsigned Factors = 10;
  localparam int unsigned Raises = 7;
  localparam int unsigned RaiseCountW = 3;
  localparam int unsigned LowerCountW = 2;
  localparam int unsigned OffsetW = 5;

  // share factors in 16ths, the raise entries first
  localparam logic [FactorW-1:0] Factor[Factors] = '{
      7'd17,
      7'd18,
      7'd20,
      7'd24,
      7'd32,
      7'd48,
      7'd64,
      7'd15,
      7'd12,
      7'd10
  };

  // committed bits times the rows, and the target times the rows ended
  logic [CommittedW-1:0] committed;
  logic [    ShareW-1:0] share;

  gv_rc_mul #(
      .AW(BitsW),
      .BW(MbRowsW)
  ) u_committed_mul (
      .clk    (clk),
      .a      (in_bits),
      .b      (mb_rows),
      .product(committed)
  );

  gv_rc_mul #(
      .AW(TargetW),
      .BW(MbRowsW)
  ) u_share_mul (
      .clk    (clk),
      .a      (target_eff),
      .b      (in_rows_done),
      .product(share)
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

  // multiples of the share against twice the committed bits, each wide add
  // and compare split in two register stages to keep the carry chains short
  logic [CompareW-1:0] committed_part;
  logic [CompareW-1:0] committed_x2;
  logic [   PartW-1:0] part_low       [Factors];
  logic [   PartW-1:0] part_high      [Factors];
  logic [CompareW-1:0] multiple       [Factors];
  logic [ Factors-1:0] low_ge;
  logic [ Factors-1:0] high_gt;
  logic [ Factors-1:0] high_eq;
  logic [ Factors-1:0] at_least;

  always_ff @(posedge clk) begin
    committed_part <= CompareW'(committed) << 1;
    committed_x2   <= committed_part;
    for (int index = 0; index < Factors; index++) begin
      part_low[index] <= PartW'(share[ShareLowW-1:0]) * PartW'(Factor[index]);
      part_high[index] <= PartW'(share[ShareW-1:ShareLowW]) * PartW'(Factor[index]);
      multiple[index][ShareLowW-1:0] <= part_low[index][ShareLowW-1:0];
      multiple[index][CompareW-1:ShareLowW] <=
          (CompareW - ShareLowW)'(part_low[index][PartW-1:ShareLowW]) +
          (CompareW - ShareLowW)'(part_high[index]);
      low_ge[index] <= committed_x2[CompareLowW-1:0] >= multiple[index][CompareLowW-1:0];
      high_gt[index] <= committed_x2[CompareW-1:CompareLowW] > multiple[index][CompareW-1:CompareLowW];
      high_eq[index] <= committed_x2[CompareW-1:CompareLowW] == multiple[index][CompareW-1:CompareLowW];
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

  logic [RaiseCountW-1:0] raise_sum;
  logic [LowerCountW-1:0] lower_sum;

  always_comb begin
    raise_sum = '0;
    for (int index = 0; index < Raises; index++) begin
      raise_sum = raise_sum + RaiseCountW'(at_least[index]);
    end
    lower_sum = '0;
    for (int index = Raises; index < Factors; index++) begin
      lower_sum = lower_sum + LowerCountW'(!at_least[index]);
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
