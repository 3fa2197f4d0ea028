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

  // picture step: raise and lower factors in 32nds of the effective target
  localparam int unsigned StepLen = 4;
  localparam int unsigned StepFactorW = 7;
  localparam logic [StepFactorW-1:0] StepRaise[StepLen] = '{7'd36, 7'd48, 7'd68, 7'd96};
  localparam logic [StepFactorW-1:0] StepLower[StepLen] = '{7'd30, 7'd22, 7'd16, 7'd11};

  // row rule in 32nds of the pro-rata budget: climb or fall by the row step
  // beyond the outer pair, an offset of 1 from the picture QP beyond the inner
  localparam int unsigned RowFactorW = 6;
  localparam logic [RowFactorW-1:0] RowClimb = 6'd36;
  localparam logic [RowFactorW-1:0] RowRaise = 6'd34;
  localparam logic [RowFactorW-1:0] RowLower = 6'd30;
  localparam logic [RowFactorW-1:0] RowFall = 6'd28;

  // largest rounded mean row offset taken into the reference QP
  localparam int unsigned MeanMax = 16;

  // row table weights of the row offsets -1, 0 and +1, in 16ths
  localparam int unsigned WeightW = 5;
  localparam logic [WeightW-1:0] WeightLower = 5'd14;
  localparam logic [WeightW-1:0] WeightEven = 5'd16;
  localparam logic [WeightW-1:0] WeightRaise = 5'd18;

  // row table entries, the shift of a picture of the target size to 256 to 511
  // units, and the least total of a usable table
  localparam int unsigned ShareW = 12;
  localparam int unsigned ShareShiftBase = 6;
  localparam int unsigned ShareTotalMin = 32;

  // rows 0 and 1 take the picture QP, row r + 2 is set at the end of row r
  localparam int unsigned RowLead = 2;
  localparam int unsigned QpSlots = 4;
endpackage
