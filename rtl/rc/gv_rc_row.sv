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
  localparam int unsigned MulLatency = 2;
  localparam int unsigned RaiseCountW = 3;
  localparam int unsigned LowerCountW = 2;
  localparam int unsigned OffsetW = 5;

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

  logic [MulLatency-1:0] mul_valid;
  logic [      MbYW-1:0] mul_row   [MulLatency];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      mul_valid <= '0;
    end else begin
      mul_valid <= {mul_valid[MulLatency-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    mul_row[0] <= in_row;
    for (int stage = 1; stage < MulLatency; stage++) begin
      mul_row[stage] <= mul_row[stage-1];
    end
  end

  // multiples of the share, in 16ths against twice the committed bits
  logic                multiple_valid;
  logic [    MbYW-1:0] multiple_row;
  logic [CompareW-1:0] committed_x2;
  logic [CompareW-1:0] share_x10;
  logic [CompareW-1:0] share_x12;
  logic [CompareW-1:0] share_x15;
  logic [CompareW-1:0] share_x17;
  logic [CompareW-1:0] share_x18;
  logic [CompareW-1:0] share_x20;
  logic [CompareW-1:0] share_x24;
  logic [CompareW-1:0] share_x32;
  logic [CompareW-1:0] share_x48;
  logic [CompareW-1:0] share_x64;
  logic [CompareW-1:0] share_wide;

  assign share_wide = CompareW'(share);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      multiple_valid <= 1'b0;
    end else begin
      multiple_valid <= mul_valid[MulLatency-1];
    end
  end

  always_ff @(posedge clk) begin
    multiple_row <= mul_row[MulLatency-1];
    committed_x2 <= CompareW'(committed) << 1;
    share_x10 <= (share_wide << 3) + (share_wide << 1);
    share_x12 <= (share_wide << 3) + (share_wide << 2);
    share_x15 <= (share_wide << 4) - share_wide;
    share_x17 <= (share_wide << 4) + share_wide;
    share_x18 <= (share_wide << 4) + (share_wide << 1);
    share_x20 <= (share_wide << 4) + (share_wide << 2);
    share_x24 <= (share_wide << 4) + (share_wide << 3);
    share_x32 <= share_wide << 5;
    share_x48 <= (share_wide << 5) + (share_wide << 4);
    share_x64 <= share_wide << 6;
  end

  // offset from the picture QP
  logic                          offset_valid;
  logic        [       MbYW-1:0] offset_row;
  logic        [RaiseCountW-1:0] raise_count;
  logic        [LowerCountW-1:0] lower_count;
  logic signed [    OffsetW-1:0] offset;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      offset_valid <= 1'b0;
    end else begin
      offset_valid <= multiple_valid;
    end
  end

  always_ff @(posedge clk) begin
    offset_row <= multiple_row;
    raise_count <= RaiseCountW'(committed_x2 >= share_x17) + RaiseCountW'(committed_x2 >= share_x18) +
        RaiseCountW'(committed_x2 >= share_x20) + RaiseCountW'(committed_x2 >= share_x24) +
        RaiseCountW'(committed_x2 >= share_x32) + RaiseCountW'(committed_x2 >= share_x48) +
        RaiseCountW'(committed_x2 >= share_x64);
    lower_count <= LowerCountW'(committed_x2 < share_x15) + LowerCountW'(committed_x2 < share_x12) +
        LowerCountW'(committed_x2 < share_x10);
  end

  assign offset = $signed(OffsetW'(raise_count)) - $signed(OffsetW'(lower_count));

  // step limit against the row above, then the stream limits
  logic signed [SQpW-1:0] above;
  logic signed [SQpW-1:0] wanted;
  logic signed [SQpW-1:0] floor_qp;
  logic signed [SQpW-1:0] ceiling_qp;
  logic signed [SQpW-1:0] limited;
  logic        [ QpW-1:0] row_qp;

  always_comb begin
    wanted = $signed(SQpW'(pic_qp)) + SQpW'(offset);
    floor_qp = above - $signed(SQpW'(row_step));
    ceiling_qp = above + $signed(SQpW'(row_step));
    limited = wanted;
    if (limited < floor_qp) begin
      limited = floor_qp;
    end
    if (limited > ceiling_qp) begin
      limited = ceiling_qp;
    end

    if (hold) begin
      row_qp = pic_qp;
    end else if (limited < $signed(SQpW'(qp_min))) begin
      row_qp = qp_min;
    end else if (limited > $signed(SQpW'(qp_max))) begin
      row_qp = qp_max;
    end else begin
      row_qp = QpW'(limited);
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
