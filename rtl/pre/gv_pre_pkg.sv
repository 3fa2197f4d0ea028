package gv_pre_pkg;
  import gv_pkg::*;

  // histogram
  localparam int unsigned HistBins = 64;
  localparam int unsigned BinW = $clog2(HistBins);
  localparam int unsigned BinShift = 6;
  localparam int unsigned LevelShift = 8;
  localparam int unsigned LevelMax = 31;

  // thresholds: 16-bit floor times 4.4 gain, shifted, plus a 16-bit offset
  localparam int unsigned GainW = 8;
  localparam int unsigned GainFracW = 4;
  localparam int unsigned ProductW = SadW + GainW;
  localparam int unsigned ThresholdW = ProductW - GainFracW + 1;
  localparam int unsigned TargetW = MbAddrW + BinShift;

  // quadrant term of the motion decision: 14-bit SAD times 13 or 16, over 4
  localparam int unsigned QuadProductW = QuadSadW + 4;
  localparam int unsigned QuadTermW = QuadProductW - 2;

  // level threshold table and the explained test of the level rule
  localparam int unsigned LevelThresholdW = 18;
  localparam int unsigned LevelTableSize = 2 ** MmapLevelW;
  localparam int unsigned LevelCountW = MmapLevelW + 1;
  localparam int unsigned ExplainProductW = SadW + 4;

  // row buffers of the roi mask and the motion map history
  localparam int unsigned RowSlots = 3;
  localparam int unsigned RowSlotW = 2;

  // roi rows
  localparam int unsigned RoiBeatsMax = 2;
  localparam int unsigned RoiRowBits = RoiBeatsMax * AxiDataW;
  localparam int unsigned RoiColsPerBeat = AxiDataW;

  // motion map rows, one level of 5 bits kept per MB
  localparam int unsigned MapBeatsMax = MaxMbCols / AxiStrbW;
  localparam int unsigned MapRowMbs = MapBeatsMax * AxiStrbW;
  localparam int unsigned LevelLsb = 3;

  // motion map writes
  localparam int unsigned MmapGroupW = 4;
  localparam int unsigned MmapQueueDepth = 8;

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_RUN,
    PH_SETTLE,
    PH_WALK,
    PH_DRAIN,
    PH_FLUSH,
    PH_SCAN,
    PH_OUT
  } pre_phase_e;

  typedef enum logic [1:0] {
    SLOT_EMPTY,
    SLOT_FILLING,
    SLOT_READY
  } row_slot_e;

  // map byte fields
  typedef struct packed {
    logic [4:0] level;
    logic       skip;
    logic       roi;
    logic       moving;
  } gv_pre_map_t;

endpackage
