package gv_rc_pkg;
  import gv_pkg::*;

  // field widths of the stream configuration and state
  localparam int unsigned TargetW = 24;
  localparam int unsigned BucketW = 28;
  localparam int unsigned HighW = 7;
  localparam int unsigned SceneW = 16;
  localparam int unsigned StepW = 3;
  localparam int unsigned BucketLevelW = 32;
  localparam int unsigned BitsW = 32;
  localparam int unsigned BitsLowW = 20;
  localparam int unsigned BitsHighW = BitsW - BitsLowW;
  localparam int unsigned AcctBitsW = 19;
  localparam int unsigned SadSumW = 32;
  localparam int unsigned SadLowW = 20;
  localparam int unsigned SadHighW = SadSumW - SadLowW;
  localparam int unsigned SadCountW = MbAddrW;

  // signed QP arithmetic: a QP and a step, row step or mean row offset of up
  // to 16 either way
  localparam int unsigned SQpW = QpW + 3;

  // signed sum of the row offsets of a picture, each offset up to a whole QP
  // range either way
  localparam int unsigned RowSumW = MbRowsW + QpW;

  // picture step: raise and lower factors in 64ths of the effective target
  localparam int unsigned StepLen = 4;
  localparam int unsigned StepFactorW = 8;
  localparam int unsigned StepScale = 6;
  localparam logic [StepFactorW-1:0] StepRaise[StepLen] = '{8'd73, 8'd96, 8'd136, 8'd192};
  localparam logic [StepFactorW-1:0] StepLower[StepLen] = '{8'd57, 8'd44, 8'd32, 8'd22};

  // effective target: the bucket pulls at most a 32nd of the target
  localparam int unsigned DrainShift = 3;
  localparam int unsigned DrainCapShift = 5;

  // Row offset ladder in 32nds of the pro-rata budget, in ascending order.
  // Each factor that the committed bits reach adds 1, so the offset is the
  // count less the number of lower factors.
  localparam int unsigned RowLen = 14;
  localparam int unsigned RowLowerLen = 5;
  localparam int unsigned RowFactorW = 10;
  localparam logic [RowFactorW-1:0] RowFactor[RowLen] = '{
      10'd8,
      10'd12,
      10'd19,
      10'd28,
      10'd30,
      10'd34,
      10'd36,
      10'd54,
      10'd81,
      10'd122,
      10'd182,
      10'd273,
      10'd410,
      10'd615
  };

  // largest rounded mean row offset taken into the reference QP
  localparam int unsigned MeanMax = 16;

  // Row table weight 2^(k/6) for the row offset k, as a mantissa of
  // 16 * 2^(j/6) and a shift of k/6 octaves, with k clamped to the span.
  localparam int unsigned WeightW = 5;
  localparam int unsigned WeightSpan = 24;
  localparam int unsigned WeightSteps = 6;
  localparam logic [WeightW-1:0] WeightMantissa[WeightSteps] = '{
      5'd16,
      5'd18,
      5'd20,
      5'd23,
      5'd25,
      5'd29
  };

  // row table entries, the shift of a picture of the target size to 256 to 511
  // units, and the least total of a usable table
  localparam int unsigned ShareW = 12;
  localparam int unsigned ShareShiftBase = 6;
  localparam int unsigned ShareTotalMin = 32;

  // rows 0 and 1 take the picture QP, row r + 2 is set at the end of row r
  localparam int unsigned RowLead = 2;
  localparam int unsigned QpSlots = 4;
  // row table of a stream: entries in units of 2^e bits, their sum over a
  // picture, the picture budget Bp in bits and the shift e
  localparam int unsigned RowEntryW = 16;
  localparam int unsigned TableSumW = RowEntryW + MbYW;
  localparam int unsigned BudgetW = 31;
endpackage
