package gv_fme_pkg;
  import gv_pkg::*;
  import gv_ime_pkg::*;

  // costs
  localparam int unsigned SatdW = 18;
  localparam int unsigned FmeCostW = 20;
  localparam int unsigned MvdW = MvW + 1;
  localparam int unsigned SeBitsW = 5;

  // prediction buffer layout, in 16-sample words
  localparam int unsigned PredWordW = 6;
  localparam int unsigned PredAddrW = PredWordW + 1;
  localparam int unsigned PredDepth = 1 << PredAddrW;
  localparam int unsigned WordLuma = 0;
  localparam int unsigned WordSkipLuma = 16;
  localparam int unsigned WordChroma = 32;
  localparam int unsigned WordSkipChroma = 40;

  // luma pass geometry: columns ix-2 to ix+18, rows iy-2 to iy+18
  localparam int unsigned RefCols = 21;
  localparam int unsigned PassRows = 21;
  localparam int unsigned PassGroups = 6;
  localparam int unsigned LastGroupRow = 17;
  localparam int unsigned RightReadX = 3;
  localparam int unsigned GroupGap = 4;
  localparam int unsigned RowIdxW = 5;

  // chroma pass geometry: 9 pairs by 9 rows
  localparam int unsigned ChromaGroups = 3;
  localparam int unsigned ChromaLastRow = 5;
  localparam int unsigned ChromaSpan = 9;

  // bounds checked by the bound checker only
  /* verilator lint_off UNUSEDPARAM */
  localparam int FmeReadX = 64;
  localparam int FmeReadYMin = -40;
  localparam int FmeReadYMax = 52;
  localparam int ChromaReadX = 31;
  localparam int ChromaReadYMin = -19;
  localparam int ChromaReadYMax = 23;
  localparam int MvLimitX = 247;
  localparam int MvLimitY = 151;
  localparam int unsigned FmeCycleBound = 700;
  /* verilator lint_on UNUSEDPARAM */

  typedef struct packed {
    gv_ime_nbr_t above;
    gv_ime_nbr_t above_right;
    gv_ime_nbr_t above_left;
  } gv_fme_ctx_t;

  typedef struct packed {
    logic                  inter;
    logic signed [MvW-1:0] mv_x;
    logic signed [MvW-1:0] mv_y;
  } gv_fme_dec_t;

  typedef struct packed {
    logic                  inter;
    logic                  forced;
    mb_kind_e              forced_kind;
    logic                  buf_id;
    logic signed [MvW-1:0] mv_x;
    logic signed [MvW-1:0] mv_y;
    logic [SatdW-1:0]      satd;
    logic [FmeCostW-1:0]   cost;
    logic signed [MvW-1:0] mvp_x;
    logic signed [MvW-1:0] mvp_y;
    logic signed [MvW-1:0] skip_mv_x;
    logic signed [MvW-1:0] skip_mv_y;
    logic [SatdW-1:0]      skip_cost;
  } gv_fme_res_t;

  typedef enum logic [1:0] {
    PASS_SKIP  = 2'd0,
    PASS_CAND  = 2'd1,
    PASS_FINAL = 2'd2
  } pass_kind_e;

  typedef struct packed {
    pass_kind_e            kind;
    logic signed [MvW-1:0] mv_x;
    logic signed [MvW-1:0] mv_y;
  } gv_fme_pass_t;

  typedef logic [RefCols-1:0][7:0] ref_row_t;
  typedef logic [15:0][7:0] pel_row_t;

endpackage
