package gv_cavlc_pkg;
  import gv_pkg::*;

  // levels arrive clamped to +-2063, so a magnitude fits in 12 bits
  localparam int unsigned MagW = 12;
  localparam int unsigned RunW = 4;
  localparam int unsigned CountW = 5;
  localparam int unsigned BlockW = 5;
  localparam int unsigned LevelCodeW = 13;
  localparam int unsigned CodeW = 32;
  localparam int unsigned LenW = 6;
  localparam int unsigned NumBlocks = 27;
  localparam int unsigned PcmWords = 96;
  localparam int unsigned PcmWordW = $clog2(PcmWords);
  localparam int unsigned PcmSampleW = 8;

  typedef enum logic [2:0] {
    TOKEN_NC0,
    TOKEN_NC2,
    TOKEN_NC4,
    TOKEN_NC8,
    TOKEN_CHROMA_DC
  } token_sel_e;

  // maxNumCoeff of a block: 16, 15 (AC) or 4 (chroma DC)
  typedef enum logic [1:0] {
    BLOCK_FULL,
    BLOCK_AC,
    BLOCK_CHROMA_DC
  } block_class_e;

  typedef enum logic [1:0] {
    ITEM_HEAD,
    ITEM_BLOCK,
    ITEM_PCM
  } item_kind_e;

  // nonzero levels in coding order (highest scan index first), with the zeros below each
  typedef struct packed {
    logic [15:0]           sign;
    logic [15:0][MagW-1:0] mag;
    logic [15:0][RunW-1:0] run;
    logic [CountW-1:0]     total_coeff;
    logic [1:0]            trailing_ones;
    logic [CountW-1:0]     total_zeros;
    block_class_e          block_class;
    token_sel_e            token_sel;
  } block_t;

  typedef struct packed {
    gv_mb_rec_t            rec;
    mb_kind_e              kind;
    logic [1:0]            i16_mode;
    logic [15:0]           i4_prev_flag;
    logic [15:0][2:0]      i4_rem_mode;
    logic [3:0][3:0]       i4_bottom;
    logic [1:0]            chroma_mode;
    logic signed [MvW-1:0] mvd_x;
    logic signed [MvW-1:0] mvd_y;
    logic [3:0]            cbp_luma;
    logic [1:0]            cbp_chroma;
    logic signed [6:0]     qp_delta;
  } head_t;

  typedef struct packed {
    item_kind_e       kind;
    logic             mb_last;
    head_t            head;
    block_t           block;
    logic [CodeW-1:0] pcm;
    logic             pcm_first;
    gv_tc_edge_t      tc;
  } item_t;

  typedef enum logic [2:0] {
    SYM_RAW,
    SYM_UE,
    SYM_SE,
    SYM_TOKEN,
    SYM_LEVEL,
    SYM_TOTAL_ZEROS,
    SYM_RUN,
    SYM_END
  } sym_kind_e;

  typedef struct packed {
    gv_mb_rec_t      rec;
    mb_kind_e        kind;
    gv_tc_edge_t     tc;
    logic [3:0][3:0] i4_bottom;
  } mb_desc_t;

  // one syntax element for the code stage
  typedef struct packed {
    sym_kind_e             kind;
    logic [CodeW-1:0]      raw;
    logic [LenW-1:0]       raw_len;
    logic signed [MvW:0]   value;
    logic [LevelCodeW-1:0] level_code;
    logic [2:0]            suffix_length;
    logic [LevelCodeW-1:0] level_threshold;
    logic [LevelCodeW-1:0] suffix_mask;
    logic [4:0]            token_len;
    logic [15:0]           token_bits;
    logic [1:0]            trailing_ones;
    logic [2:0]            signs;
    logic [3:0]            tz_len;
    logic [8:0]            tz_bits;
    logic [RunW-1:0]       zeros_left;
    logic [RunW-1:0]       run;
    logic                  run_pair;
    logic [RunW-1:0]       zeros_left_second;
    logic [RunW-1:0]       run_second;
    logic                  align;
    mb_desc_t              desc;
  } sym_t;

  // pad is CodeW - len, formed beside len so that the packer's alignment
  // shift is selected from a register
  typedef struct packed {
    logic [CodeW-1:0] bits;
    logic [LenW-1:0]  len;
    logic [LenW-1:0]  pad;
    logic             align;
    logic             mb_end;
    mb_desc_t         desc;
  } code_t;

endpackage
