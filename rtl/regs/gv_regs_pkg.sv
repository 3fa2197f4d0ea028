package gv_regs_pkg;

  localparam logic [31:0] IdValue = 32'h4756_0100;

  // global block
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqEnable = 12'h014;
  localparam logic [11:0] RegBusErrAddr = 12'h018;
  localparam logic [11:0] RegBusErrInfo = 12'h01C;

  // stream contexts
  localparam logic [3:0] CtxMainPage = 4'h1;
  localparam logic [3:0] CtxPreviewPage = 4'h2;
  localparam logic [7:0] CtxSize = 8'h00;
  localparam logic [7:0] CtxSrcStride = 8'h04;
  localparam logic [7:0] CtxReconStride = 8'h08;
  localparam logic [7:0] CtxReconBase0 = 8'h0C;
  localparam logic [7:0] CtxReconBase1 = 8'h10;
  localparam logic [7:0] CtxMmapBase = 8'h14;
  localparam logic [7:0] CtxRoiBase = 8'h18;
  localparam logic [7:0] CtxRingBase = 8'h1C;
  localparam logic [7:0] CtxRingSize = 8'h20;
  localparam logic [7:0] CtxSliceCap = 8'h24;
  localparam logic [7:0] CtxIdrPeriod = 8'h28;
  localparam logic [7:0] CtxMode = 8'h2C;
  localparam logic [7:0] CtxQpLimits = 8'h30;
  localparam logic [7:0] CtxRcTarget = 8'h34;
  localparam logic [7:0] CtxRcBucket = 8'h38;
  localparam logic [7:0] CtxRcCtrl = 8'h3C;
  localparam logic [7:0] CtxPreGain = 8'h40;
  localparam logic [7:0] CtxPreStillOffset = 8'h44;
  localparam logic [7:0] CtxPreMotionOffset = 8'h48;
  localparam logic [7:0] CtxPreFloor = 8'h4C;
  localparam logic [7:0] CtxWakeThreshold = 8'h50;
  localparam logic [7:0] CtxPreHist = 8'h54;
  localparam logic [7:0] CtxPreCold = 8'h58;
  localparam logic [7:0] CtxRcIdr = 8'h5C;
  localparam logic [7:0] CtxRingRdPtr = 8'h60;
  localparam logic [7:0] CtxRingWrPtr = 8'h64;
  localparam logic [7:0] CtxState = 8'h68;
  localparam logic [7:0] CtxNoiseFloor = 8'h6C;
  localparam logic [7:0] CtxBucketLevel = 8'h70;
  localparam logic [7:0] CtxStreamCmd = 8'h74;
  localparam logic [7:0] CtxMmapPrev = 8'h78;

  // job submission window
  localparam logic [11:0] RegJobSrcLuma = 12'h300;
  localparam logic [11:0] RegJobSrcChroma = 12'h304;
  localparam logic [11:0] RegJobCtrl = 12'h308;
  localparam logic [11:0] RegJobSubmit = 12'h30C;
  localparam logic [11:0] RegSubmitStatus = 12'h310;
  localparam logic [11:0] RegJobAbort = 12'h314;
  localparam logic [11:0] RegAbortStatus = 12'h318;

  // completion FIFO
  localparam logic [11:0] RegCplInfo = 12'h380;
  localparam logic [11:0] RegCplBytes = 12'h384;
  localparam logic [11:0] RegCplRingStart = 12'h388;
  localparam logic [11:0] RegCplSlices = 12'h38C;
  localparam logic [11:0] RegCplFillers = 12'h390;
  localparam logic [11:0] RegCplMbs = 12'h394;
  localparam logic [11:0] RegCplPop = 12'h398;

  // field positions
  localparam int unsigned CtrlEnableBit = 0;

  localparam int unsigned StatusBusyBit = 0;
  localparam int unsigned StatusQueueCountLsb = 1;
  localparam int unsigned StatusCplCountLsb = 4;
  localparam int unsigned StatusQueueFullBit = 8;
  localparam int unsigned StatusCplValidBit = 9;

  localparam int unsigned IrqDoneBit = 0;
  localparam int unsigned IrqErrorBit = 1;
  localparam int unsigned IrqWakeMainBit = 2;
  localparam int unsigned IrqWakePreviewBit = 3;
  localparam int unsigned IrqRejectBit = 4;
  localparam int unsigned IrqBusErrorBit = 5;
  localparam int unsigned IrqW = 6;

  localparam int unsigned BusErrRespLsb = 0;
  localparam int unsigned BusErrClientLsb = 2;
  localparam int unsigned BusErrIsWriteBit = 4;
  localparam int unsigned BusErrValidBit = 31;

  localparam int unsigned SizeWidthLsb = 0;
  localparam int unsigned SizeHeightLsb = 16;
  localparam int unsigned ModeMmapEnBit = 0;
  localparam int unsigned ModeRoiEnBit = 1;
  localparam int unsigned ModeRcEnBit = 2;
  localparam int unsigned QpMinLsb = 0;
  localparam int unsigned QpMaxLsb = 8;
  localparam int unsigned QpRowStepLsb = 16;
  localparam int unsigned RcBucketHighLsb = 0;
  localparam int unsigned RcSceneThresholdLsb = 16;
  localparam int unsigned RcIdrRatioLsb = 0;
  localparam int unsigned StillGainLsb = 0;
  localparam int unsigned MotionGainLsb = 8;
  localparam int unsigned FloorPercentileLsb = 0;
  localparam int unsigned FloorMaxLsb = 16;
  localparam int unsigned LevelGainLsb = 0;
  localparam int unsigned LevelStepLsb = 8;
  localparam int unsigned ExplainLsb = 12;
  localparam int unsigned LevelOffsetLsb = 16;
  localparam int unsigned ColdGainLsb = 0;
  localparam int unsigned ColdOffsetLsb = 16;

  // pre-analysis settings after reset, with which the porch targets are met
  localparam logic [7:0] StillGainReset = 8'h20;
  localparam logic [7:0] MotionGainReset = 8'h20;
  localparam logic [15:0] StillOffsetReset = 16'd256;
  localparam logic [15:0] MotionOffsetReset = 16'd512;
  localparam logic [5:0] FloorPercentileReset = 6'd32;
  localparam logic [15:0] FloorMaxReset = 16'd2048;
  localparam logic [7:0] LevelGainReset = 8'h18;
  localparam logic [3:0] LevelStepReset = 4'd1;
  localparam logic [3:0] ExplainReset = 4'd15;
  localparam logic [15:0] LevelOffsetReset = 16'd768;
  localparam logic [7:0] ColdGainReset = 8'h30;
  localparam logic [15:0] ColdOffsetReset = 16'd2048;

  // an IDR picture is given twice the P target after reset
  localparam logic [5:0] IdrRatioReset = 6'd6;

  localparam int unsigned StateRefValidBit = 0;
  localparam int unsigned StateRefBufBit = 1;
  localparam int unsigned StateRefDamagedBit = 2;
  localparam int unsigned StateSkipNextBit = 3;
  localparam int unsigned StateMmapHistBit = 4;
  localparam int unsigned StatePrevStillBit = 5;
  localparam int unsigned StateQp6Lsb = 6;
  localparam int unsigned StateFrameNumLsb = 16;
  localparam int unsigned StreamCmdResetStateBit = 0;

  localparam int unsigned JobCtrlStreamBit = 0;
  localparam int unsigned JobCtrlForceIdrBit = 1;
  localparam int unsigned JobCtrlQpLsb = 8;
  localparam int unsigned JobSubmitBit = 0;
  localparam int unsigned SubmitStatusLsb = 0;
  localparam int unsigned SubmitJobIdLsb = 8;
  localparam int unsigned SubmitAcceptedBit = 16;
  localparam int unsigned AbortJobIdLsb = 0;

  localparam int unsigned CplJobIdLsb = 0;
  localparam int unsigned CplStreamBit = 8;
  localparam int unsigned CplStatusLsb = 12;
  localparam int unsigned CplPicTypeLsb = 16;
  localparam int unsigned CplRefBufBit = 18;
  localparam int unsigned CplWakeBit = 19;
  localparam int unsigned CplValidBit = 31;
  localparam int unsigned CplRingOffsetW = 31;
  localparam int unsigned CplPopBit = 0;

  // abort outcomes
  typedef enum logic [1:0] {
    ABORT_NONE    = 2'd0,
    ABORT_QUEUED  = 2'd1,
    ABORT_RUNNING = 2'd2
  } abort_result_e;

  // queue and check limits
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned CplDepth = 8;
  localparam int unsigned MinSliceCap = 800;
  localparam int unsigned NoCapBytes = 65536;
  localparam int unsigned RingSlackBytes = 1024;
  localparam int unsigned MaxBucketHigh = 100;
  localparam int unsigned MinIdrRatio = 4;
  localparam int unsigned AlignBits = 4;

  // byte-lane merge of an APB write
  function automatic logic [31:0] merge_bytes(input logic [31:0] old_word, input logic [31:0] data,
                                              input logic [3:0] strb);
    logic [31:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[8*lane+:8] = strb[lane] ? data[8*lane+:8] : old_word[8*lane+:8];
    end
    return merged;
  endfunction

endpackage
