package gv_ime_pkg;
  import gv_pkg::*;

  // search bounds
  localparam int unsigned IterMax = 20;
  localparam int unsigned CandW = 7;
  localparam int unsigned IterW = 5;
  // bounds checked by the bound checker only
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned CandMax = 2 + 4 + (IterMax - 1) * 3;
  localparam int unsigned CycleBound = 620;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned GroupsPerCand = 4;

  // full-pel positions and costs
  localparam int unsigned PosXW = 8;
  localparam int unsigned PosYW = 7;
  localparam int unsigned CostW = 18;
  localparam int unsigned LambdaW = 7;
  localparam int unsigned MvBitsW = 5;
  localparam int unsigned MvCostW = 13;

  typedef enum logic [1:0] {
    IME_SEARCH    = 2'd0,
    IME_ZERO_ONLY = 2'd1,
    IME_BYPASS    = 2'd2
  } ime_mode_e;

  typedef struct packed {
    logic                  avail;
    logic                  inter;
    logic signed [MvW-1:0] mv_x;
    logic signed [MvW-1:0] mv_y;
  } gv_ime_nbr_t;

  typedef struct packed {
    ime_mode_e   mode;
    gv_ime_nbr_t above;
    gv_ime_nbr_t above_right;
    gv_ime_nbr_t above_left;
  } gv_ime_ctx_t;

  typedef struct packed {
    logic still;
    logic moving;
    logic roi;
  } gv_ime_pa_t;

  typedef struct packed {
    logic signed [MvW-1:0] mv_x;
    logic signed [MvW-1:0] mv_y;
    logic [CostW-1:0]      cost;
    logic [SadW-1:0]       sad;
    logic signed [MvW-1:0] mvp_x;
    logic signed [MvW-1:0] mvp_y;
    logic [CandW-1:0]      candidates;
  } gv_ime_res_t;

  // candidate kinds on the SAD pipeline
  typedef enum logic [1:0] {
    CAND_ZERO    = 2'd0,
    CAND_PRED    = 2'd1,
    CAND_DIAMOND = 2'd2
  } cand_kind_e;

  typedef struct packed {
    cand_kind_e              kind;
    logic                    last;
    logic [1:0]              group;
    logic signed [PosXW-1:0] x;
    logic signed [PosYW-1:0] y;
  } gv_ime_tag_t;

  // lambda per QP, round(sqrt(0.85 * 2^((qp - 12) / 3))) and at least 1
  // verilog_format: off
  localparam logic [LambdaW-1:0] LambdaTable[QpMax+1] = '{
      7'd1,  7'd1,  7'd1,  7'd1,  7'd1,  7'd1,  7'd1,  7'd1,  7'd1,  7'd1,
      7'd1,  7'd1,  7'd1,  7'd1,  7'd1,  7'd1,  7'd1,  7'd2,  7'd2,  7'd2,
      7'd2,  7'd3,  7'd3,  7'd3,  7'd4,  7'd4,  7'd5,  7'd5,  7'd6,  7'd7,
      7'd7,  7'd8,  7'd9,  7'd10, 7'd12, 7'd13, 7'd15, 7'd17, 7'd19, 7'd21,
      7'd23, 7'd26, 7'd30, 7'd33, 7'd37, 7'd42, 7'd47, 7'd53, 7'd59, 7'd66,
      7'd74, 7'd83
  };
  // verilog_format: on

  // a qp above 51 is refused at submission and takes the last entry here
  function automatic logic [LambdaW-1:0] lambda_of(input logic [QpW-1:0] qp);
    return (qp > QpW'(QpMax)) ? LambdaTable[QpMax] : LambdaTable[qp];
  endfunction

endpackage
