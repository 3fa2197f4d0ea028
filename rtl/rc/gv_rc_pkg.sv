package gv_rc_pkg;
  import gv_pkg::*;

  // field widths of the stream configuration and state
  localparam int unsigned TargetW = 24;
  localparam int unsigned IdrRatioW = 6;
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
  localparam int unsigned PicBytesW = BitsW - 3;

  // signed QP arithmetic, wide enough for a QP plus or minus the row range
  // and the row step
  localparam int unsigned SQpW = QpW + 3;

  // targets: Tp below 2^28, the unit shift e up to 11 and the budget Bu below
  // 2^20 units
  localparam int unsigned TargetPicW = 28;
  localparam int unsigned UnitShiftW = 4;
  localparam int unsigned UnitBitsW = 20;
  localparam int unsigned UnitBitsTop = 16;
  localparam int unsigned DrainShift = 3;
  localparam int unsigned DrainCapShift = 5;

  // the decision MB lies DecideLead MBs before the first MB of its row
  localparam int unsigned DecideLead = 7;

  // row offset range around the picture QP
  localparam int unsigned RowRange = 6;

  // weight 2^(x/18) of x sixths of a QP, as a mantissa and a shift
  localparam int unsigned WeightClamp = 90;
  localparam int unsigned WeightSteps = 18;
  localparam int unsigned WeightOctaves = 2 * WeightClamp / WeightSteps + 1;
  localparam int unsigned WeightFracW = 14;
  localparam int unsigned MantissaW = 15;
  localparam logic [MantissaW-1:0] Mantissa[WeightSteps] = '{
      15'd16384,
      15'd17027,
      15'd17696,
      15'd18390,
      15'd19112,
      15'd19863,
      15'd20643,
      15'd21453,
      15'd22295,
      15'd23170,
      15'd24080,
      15'd25025,
      15'd26008,
      15'd27029,
      15'd28090,
      15'd29193,
      15'd30339,
      15'd31530
  };

  // row offset ladder, 256 times 2^((2i - 1)/6) up and 2^(-(2i - 1)/6) down
  localparam int unsigned RowFactorW = 11;
  localparam int unsigned RowLadderLen = RowRange + 1;
  localparam logic [RowFactorW-1:0] RowRaise[RowLadderLen] = '{
      11'd287,
      11'd362,
      11'd456,
      11'd575,
      11'd724,
      11'd912,
      11'd1149
  };
  localparam logic [RowFactorW-1:0] RowLower[RowLadderLen] = '{
      11'd228,
      11'd181,
      11'd144,
      11'd114,
      11'd91,
      11'd72,
      11'd57
  };

  // picture loop ladder, 256 times 2^((2i - 1)/18) up and its inverse down
  localparam int unsigned LoopFactorW = 10;
  localparam int unsigned LoopLadderLen = 18;
  localparam logic [LoopFactorW-1:0] LoopRaise[LoopLadderLen] = '{
      10'd266,
      10'd287,
      10'd310,
      10'd335,
      10'd362,
      10'd391,
      10'd422,
      10'd456,
      10'd493,
      10'd532,
      10'd575,
      10'd621,
      10'd670,
      10'd724,
      10'd782,
      10'd845,
      10'd912,
      10'd985
  };
  localparam logic [LoopFactorW-1:0] LoopLower[LoopLadderLen] = '{
      10'd246,
      10'd228,
      10'd211,
      10'd196,
      10'd181,
      10'd168,
      10'd155,
      10'd144,
      10'd133,
      10'd123,
      10'd114,
      10'd106,
      10'd98,
      10'd91,
      10'd84,
      10'd78,
      10'd72,
      10'd67
  };

  // ratio and solution operands of a decision
  localparam int unsigned RatioW = 18;
  localparam int unsigned SolveW = 24;

  // sum of the row QPs of a picture
  localparam int unsigned RowQpSumW = 13;

  // row table of a stream: entries in units of 2^e bits, their sum over a
  // picture, the picture budget Bp in bits and the shift e
  localparam int unsigned RowEntryW = 16;
  localparam int unsigned TableSumW = RowEntryW + MbYW;
  localparam int unsigned BudgetW = 31;
endpackage
