module gv_rc_table
  import gv_pkg::*;
  import gv_rc_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  setup,
    input  stream_e               setup_stream,
    input  logic    [MbRowsW-1:0] setup_rows,
    input  logic    [TargetW-1:0] setup_target,
    input  logic                  setup_writes,
    input  logic                  setup_usable,
    output logic    [ ShareW-1:0] share_total,
    input  logic                  read,
    input  logic    [   MbYW-1:0] read_row,
    output logic    [ ShareW-1:0] share,
    input  logic                  row_valid,
    input  logic    [   MbYW-1:0] row_index,
    input  logic    [  BitsW-1:0] row_bits,
    input  logic    [    QpW-1:0] row_qp,
    input  logic    [    QpW-1:0] pic_qp,
    input  logic                  complete
);

  localparam int unsigned EntryMax = (1 << ShareW) - 1;
  localparam int unsigned TableAddrW = MbYW + 1;
  localparam int unsigned OctaveBias = WeightSpan / WeightSteps;
  localparam int unsigned OctaveW = $clog2(2 * OctaveBias + 1);
  localparam int unsigned PositionW = $clog2(2 * WeightSpan + 1);
  localparam int unsigned StepIndexW = $clog2(WeightSteps);
  localparam int unsigned OctaveShift = 10;
  localparam int unsigned OctaveFactor = ((1 << OctaveShift) + WeightSteps - 1) / WeightSteps;
  localparam int unsigned OctaveProductW = PositionW + OctaveShift;
  localparam int unsigned WeightFracW = 4;
  localparam int unsigned ShiftedW = BitsW + 2 * OctaveBias;
  localparam int unsigned WeightedW = ShiftedW + WeightW;
  localparam int unsigned DropW = OctaveBias + WeightFracW;
  localparam int unsigned SmoothW = ShareW + 2;
  localparam int unsigned SumW = 40;
  localparam int unsigned YLowW = 20;
  localparam int unsigned YHighW = SumW - YLowW;
  localparam int unsigned MulLatency = 4;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned LenW = $clog2(TargetW + 1);

  // valid flag, row count and total of each stream's table
  logic    [NumStreams-1:0] table_valid;
  logic    [   MbRowsW-1:0] table_rows  [NumStreams];
  logic    [    ShareW-1:0] table_total [NumStreams];

  // picture
  stream_e                  stream;
  logic    [   MbRowsW-1:0] rows;
  logic                     writes;
  logic    [    ShiftW-1:0] shift;
  logic    [      LenW-1:0] target_len;
  logic                     shaped;

  always_comb begin
    target_len = '0;
    for (int bit_index = 0; bit_index < TargetW; bit_index++) begin
      if (setup_target[bit_index]) begin
        target_len = LenW'(bit_index + 1);
      end
    end
  end

  // The pipelines and flags are cleared one cycle after the setup, which
  // arrives late at the port. No row of the new picture ends that soon.
  logic setup_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_q <= 1'b0;
    end else begin
      setup_q <= setup;
    end
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      stream <= setup_stream;
      rows <= setup_rows;
      writes <= setup_writes;
      shift <= (target_len > LenW'(ShareShiftBase)) ? ShiftW'(target_len - LenW'(ShareShiftBase)) :
          '0;
      shaped <= setup_usable && table_valid[setup_stream] &&
          (table_rows[setup_stream] == setup_rows) &&
          (table_total[setup_stream] >= ShareW'(ShareTotalMin));
      if (setup_usable && table_valid[setup_stream] && (table_rows[setup_stream] == setup_rows) &&
          (table_total[setup_stream] >= ShareW'(ShareTotalMin))) begin
        share_total <= table_total[setup_stream];
      end else begin
        share_total <= ShareW'(setup_rows);
      end
    end
  end

  // entries, read at the row end before the picture's own entry is written
  logic                  write_valid;
  logic [TableAddrW-1:0] write_addr;
  logic [    ShareW-1:0] write_data;
  logic [    ShareW-1:0] read_data;
  logic                  read_q;
  logic [      MbYW-1:0] read_row_q;

  gv_ram_1r1w #(
      .Width(ShareW),
      .Depth(NumStreams * MaxMbRows)
  ) u_ram (
      .clk  (clk),
      .we   (write_valid),
      .waddr(write_addr),
      .wdata(write_data),
      .re   (read),
      .raddr({stream, read_row}),
      .rdata(read_data)
  );

  // the rows so far stand in for the table when it is not used
  always_ff @(posedge clk) begin
    read_q <= read;
    read_row_q <= read_row;
    if (read_q) begin
      share <= shaped ? read_data : ShareW'(read_row_q) + 1'b1;
    end
  end

  // Weight of the row offset k from the picture QP. The position k + 24 of
  // the clamped offset is split into octaves of 6 steps, with x * 171 / 1024
  // standing in for x / 6, which it equals for x up to 48. The row's bits are
  // shifted left by the octave (k / 6 + 4) and the product right by 8, so the
  // product keeps every bit that the rule's shift right keeps.
  logic signed [          SQpW-1:0] offset;
  logic        [     PositionW-1:0] position;
  logic        [OctaveProductW-1:0] position_scaled;
  logic        [       OctaveW-1:0] octave;
  logic        [    StepIndexW-1:0] step_index;
  logic        [       WeightW-1:0] weight;
  logic        [      ShiftedW-1:0] shifted;

  always_comb begin
    offset = $signed(SQpW'(row_qp)) - $signed(SQpW'(pic_qp));
    if (offset < -$signed(SQpW'(WeightSpan))) begin
      position = '0;
    end else if (offset > $signed(SQpW'(WeightSpan))) begin
      position = PositionW'(2 * WeightSpan);
    end else begin
      position = PositionW'(offset + $signed(SQpW'(WeightSpan)));
    end
    position_scaled = OctaveProductW'(position) * OctaveProductW'(OctaveFactor);
    octave = OctaveW'(position_scaled >> OctaveShift);
    step_index = StepIndexW'(position - PositionW'(octave) * PositionW'(WeightSteps));
    weight = WeightMantissa[0];
    for (int index = 1; index < WeightSteps; index++) begin
      if (step_index == StepIndexW'(index)) begin
        weight = WeightMantissa[index];
      end
    end
    shifted = ShiftedW'(row_bits) << octave;
  end

  // The multiplier registers the shifted bits and the weight at its input.
  // Only the bits from 8 up enter the sum, which is kept modulo 2^40.
  // verilator lint_off UNUSEDSIGNAL
  logic [WeightedW-1:0] weighted;
  // verilator lint_on UNUSEDSIGNAL

  gv_rc_mul #(
      .AW        (ShiftedW),
      .BW        (WeightW),
      .InputStage(1'b1)
  ) u_weight_mul (
      .clk    (clk),
      .a      (shifted),
      .b      (weight),
      .product(weighted)
  );

  logic [MulLatency-1:0] mul_valid;
  logic [MulLatency-1:0] mul_last;
  logic [      MbYW-1:0] mul_row   [  MulLatency];
  logic [    ShareW-1:0] mul_share [MulLatency-1];

  always_ff @(posedge clk) begin
    if (!rst_n || setup_q) begin
      mul_valid <= '0;
    end else begin
      mul_valid <= {mul_valid[MulLatency-2:0], row_valid && writes};
    end
  end

  // the row's share comes a cycle after its row end, so it joins one stage late
  always_ff @(posedge clk) begin
    mul_last <= {mul_last[MulLatency-2:0], (MbRowsW'(row_index) + 1'b1) == rows};
    mul_row[0] <= row_index;
    mul_share[0] <= share;
    for (int stage = 1; stage < MulLatency; stage++) begin
      mul_row[stage] <= mul_row[stage-1];
    end
    for (int stage = 1; stage < MulLatency - 1; stage++) begin
      mul_share[stage] <= mul_share[stage-1];
    end
  end

  // weighted sum of the rows so far, with a pending carry between its halves
  logic [ YLowW-1:0] sum_low;
  logic              sum_carry;
  logic [YHighW-1:0] sum_high;
  logic [  SumW-1:0] addend;

  assign addend = SumW'(weighted[WeightedW-1:DropW]);

  always_ff @(posedge clk) begin
    if (setup_q) begin
      sum_low   <= '0;
      sum_carry <= 1'b0;
      sum_high  <= '0;
    end else if (mul_valid[MulLatency-1]) begin
      {sum_carry, sum_low} <= (YLowW + 1)'(sum_low) + (YLowW + 1)'(addend[YLowW-1:0]);
      sum_high <= sum_high + YHighW'(sum_carry) + addend[SumW-1:YLowW];
    end
  end

  // entry: the sum scaled down and saturated
  logic               sum_valid;
  logic               sum_last;
  logic [   MbYW-1:0] sum_row;
  logic               scale_valid;
  logic               scale_last;
  logic [   MbYW-1:0] scale_row;
  logic [   SumW-1:0] scaled;
  logic [ ShareW-1:0] sum_share;
  logic [SmoothW-1:0] scale_share;

  always_ff @(posedge clk) begin
    if (!rst_n || setup_q) begin
      sum_valid   <= 1'b0;
      scale_valid <= 1'b0;
    end else begin
      sum_valid   <= mul_valid[MulLatency-1];
      scale_valid <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    sum_last <= mul_last[MulLatency-1];
    sum_row <= mul_row[MulLatency-1];
    scale_last <= sum_last;
    scale_row <= sum_row;
    scaled <= {sum_high + YHighW'(sum_carry), sum_low} >> shift;
    sum_share <= mul_share[MulLatency-2];
    scale_share <= SmoothW'(sum_share) * SmoothW'(3) + SmoothW'(2);
  end

  logic              last_done;
  logic [ShareW-1:0] last_entry;
  logic              ended;
  logic [ShareW-1:0] entry;
  logic [ShareW-1:0] own_entry;
  logic [ShareW-1:0] smoothed;

  // a shaped picture moves the entry a quarter of the way to its own
  assign own_entry = (scaled > SumW'(EntryMax)) ? ShareW'(EntryMax) : ShareW'(scaled);
  assign smoothed = ShareW'((SmoothW'(own_entry) + scale_share) >> 2);
  assign entry = shaped ? smoothed : own_entry;

  always_ff @(posedge clk) begin
    if (!rst_n || setup_q) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= scale_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (scale_valid) begin
      write_addr <= {stream, scale_row};
      write_data <= entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || setup_q) begin
      last_done <= 1'b0;
      ended <= 1'b0;
    end else if (scale_valid && scale_last) begin
      last_done <= !(ended || (complete && writes));
      last_entry <= entry;
      ended <= 1'b0;
    end else if (complete && writes) begin
      last_done <= 1'b0;
      ended <= !last_done;
    end
  end

  // the last entry and the picture end may come in either order
  logic              finish;
  logic [ShareW-1:0] finish_total;

  assign finish = (scale_valid && scale_last && (ended || (complete && writes))) ||
      (!(scale_valid && scale_last) && complete && writes && last_done);
  assign finish_total = (scale_valid && scale_last) ? entry : last_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_valid <= '0;
    end else if (finish) begin
      table_valid[stream] <= 1'b1;
    end else if (row_valid && writes && row_index == '0) begin
      // the first row end of a picture that writes the table clears it
      table_valid[stream] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      table_rows[stream]  <= rows;
      table_total[stream] <= finish_total;
    end
  end

endmodule
