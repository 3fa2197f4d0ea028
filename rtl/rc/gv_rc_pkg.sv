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

  // signed QP arithmetic: a QP, a step of up to 12 and a row step of up to 7
  localparam int unsigned SQpW = QpW + 3;

  // signed sum of the row offsets of a picture
  localparam int unsigned RowSumW = MbRowsW + 2;

  // row table entries, the shift of a picture of the target size to 256 to 511
  // units, and the least total of a usable table
  localparam int unsigned ShareW = 12;
  localparam int unsigned ShareShiftBase = 6;
  localparam int unsigned ShareTotalMin = 32;

  // rows 0 and 1 take the picture QP, row r + 2 is set at the end of row r
  localparam int unsigned RowLead = 2;
  localparam int unsigned QpSlots = 4;
endpackage
