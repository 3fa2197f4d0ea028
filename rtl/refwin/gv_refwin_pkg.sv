package gv_refwin_pkg;
  import gv_pkg::*;

  // slot ring
  localparam int unsigned NumSlots = 16;
  localparam int unsigned SlotW = 4;
  localparam int unsigned SeqW = 16;
  localparam int unsigned GroupCols = 4;
  localparam int unsigned WinCols = 4;

  // luma slots of 16 pixels by 96 rows (y0-40 to y0+55)
  localparam int unsigned LumaRows = 96;
  localparam int unsigned LumaTop = 40;

  // chroma slots of 8 CbCr pairs by 48 rows (y0/2-20 to y0/2+27)
  localparam int unsigned ChromaRows = 48;
  localparam int unsigned ChromaTop = 20;

  localparam int unsigned RowW = 7;
  localparam int unsigned ElemOffW = 9;
  localparam int unsigned ChromaOffXW = 7;
  localparam int unsigned ChromaOffYW = 6;
  localparam int unsigned RowIndexW = 12;
  localparam int unsigned DescDepth = 8;

  // one outstanding fill request
  typedef struct packed {
    logic             chroma;
    logic [SlotW-1:0] slot;
    logic [2:0]       cols;
    logic [RowW-1:0]  first_row;
  } gv_refwin_desc_t;

  // geometry of a port's current MB, fixed at the advance
  typedef struct packed {
    logic [SlotW-1:0] base_slot;
    logic [2:0]       cols_left;
    logic [2:0]       cols_right;
    logic [RowW-1:0]  luma_top;
    logic [RowW-1:0]  luma_bottom;
    logic [RowW-1:0]  chroma_top;
    logic [RowW-1:0]  chroma_bottom;
  } gv_refwin_ctx_t;

  // element of the slot pair that each output element of a read takes, for
  // slots of 2^shift elements, clamped to the columns around the MB
  localparam int unsigned MaxElems = 16;
  localparam int unsigned MaxIndexW = 5;

  function automatic logic [MaxElems-1:0][MaxIndexW-1:0] elem_index_of(
      input logic signed [ElemOffW-1:0] x, input logic [2:0] cols_left,
      input logic [2:0] cols_right, input int unsigned shift);
    logic signed [ElemOffW-1:0] left_limit;
    logic signed [ElemOffW-1:0] right_limit;
    logic signed [ElemOffW-1:0] first_elem;
    logic signed [ElemOffW-1:0] elem;
    logic signed [ElemOffW-1:0] first_start;
    left_limit = -ElemOffW'(signed'({1'b0, cols_left}) <<< shift);
    right_limit = signed'(((ElemOffW'(cols_right) + ElemOffW'(1)) << shift) - ElemOffW'(1));
    first_elem = (x < left_limit) ? left_limit : ((x > right_limit) ? right_limit : x);
    first_start = (first_elem >>> shift) <<< shift;
    elem_index_of = '0;
    for (int index = 0; index < MaxElems; index++) begin
      elem = x + ElemOffW'(index);
      elem = (elem < left_limit) ? left_limit : ((elem > right_limit) ? right_limit : elem);
      elem_index_of[index] = MaxIndexW'(elem - first_start);
    end
  endfunction

  // slot tag
  typedef struct packed {
    logic            valid;
    logic            bad;
    logic [MbYW-1:0] mb_y;
    logic [MbXW-1:0] mb_x;
  } gv_refwin_tag_t;

endpackage
