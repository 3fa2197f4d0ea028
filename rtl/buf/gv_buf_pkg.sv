package gv_buf_pkg;
  import gv_pkg::*;

  // source fetch: MB columns per request, rows per MB
  localparam int unsigned FetchCols = 4;
  localparam int unsigned SrcLumaRows = 16;
  localparam int unsigned SrcChromaRows = 8;
  localparam int unsigned SrcRows = SrcLumaRows + SrcChromaRows;
  localparam int unsigned SrcRowW = 5;
  localparam int unsigned SrcGroups = SrcRows / 4;

  // tag of a source read, returned with every beat
  typedef struct packed {
    logic [1:0] spare;
    logic [2:0] crop_half;
    logic       row_end;
    logic [1:0] count_minus1;
  } gv_src_tag_t;

  // reconstruction queue: 4x4 block rows of an MB (4 luma, 2 chroma)
  localparam int unsigned RecBlockRows = 6;
  localparam int unsigned RecBanks = 4;
  localparam int unsigned RecBlockRowW = 3;

  // reference copy of an early close: two MB slots beside the ring
  localparam int unsigned CopySlots = 2;

  // reads of one client that the read DMA can hold at once: two in its
  // request queue, one in its splitter, one per burst in flight and one whose
  // last beat is in its data register
  localparam int unsigned WindowReadsMax = MaxReadsOutstanding + 4;
  localparam int unsigned WindowReadsW = $clog2(WindowReadsMax + 1);

  typedef struct packed {
    logic [RdTagW-3:0] spare;
    logic              chroma;
    logic              slot;
  } gv_copy_tag_t;

endpackage
