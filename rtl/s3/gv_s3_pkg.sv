package gv_s3_pkg;
  import gv_pkg::*;

  localparam int unsigned PixW = 8;
  localparam int unsigned Lanes = 16;
  localparam int unsigned LumaRows = 16;
  localparam int unsigned ChromaRows = 8;
  localparam int unsigned MbRows = LumaRows + ChromaRows;
  localparam int unsigned RowIdxW = 5;
  localparam int unsigned MbBlocks = 24;
  localparam int unsigned BlkCountW = 5;

  // level buffer: two banks of 32 block words, levels stored in 13 bits
  localparam int unsigned StoredLevelW = 13;
  localparam int unsigned LvlBlkW = LevelAddrW - 4;
  localparam int unsigned LvlDepth = 2 << LvlBlkW;
  localparam int unsigned LvlWordW = Lanes * StoredLevelW;

  // actual QP of recent MBs, indexed by the low address bits
  localparam int unsigned QpHistW = 4;
  localparam int unsigned QpHistDepth = 1 << QpHistW;

  // plane prediction accumulators
  localparam int unsigned PlaneW = 17;
  localparam int unsigned PlaneCoefW = 12;

  typedef logic [Lanes-1:0][PixW-1:0] row_t;

  typedef enum logic [1:0] {
    I16_VERTICAL   = 2'd0,
    I16_HORIZONTAL = 2'd1,
    I16_DC         = 2'd2,
    I16_PLANE      = 2'd3
  } i16_mode_e;

  typedef enum logic [1:0] {
    CHROMA_DC         = 2'd0,
    CHROMA_HORIZONTAL = 2'd1,
    CHROMA_VERTICAL   = 2'd2,
    CHROMA_PLANE      = 2'd3
  } chroma_mode_e;

  // neighbour samples for the intra predictors, chroma as Cb in lanes 0 to 7
  // and Cr in lanes 8 to 15
  typedef struct packed {
    row_t            above_luma;
    row_t            above_chroma;
    logic [PixW-1:0] corner_luma;
    logic [PixW-1:0] corner_cb;
    logic [PixW-1:0] corner_cr;
  } gv_s3_above_t;

  typedef struct packed {
    row_t luma;
    row_t chroma;
  } gv_s3_left_t;

  // total_coeff of the right column blocks, top first
  typedef struct packed {
    logic [3:0][TcW-1:0] luma;
    logic [1:0][TcW-1:0] cb;
    logic [1:0][TcW-1:0] cr;
  } gv_s3_right_tc_t;

  // luma4x4BlkIdx to the raster position of the block inside the MB
  function automatic logic [3:0] luma_raster(input logic [3:0] idx);
    return {idx[3], idx[1], idx[2], idx[0]};
  endfunction

  // interleaved CbCr row to Cb in lanes 0 to 7 and Cr in lanes 8 to 15
  function automatic row_t split_chroma(input row_t interleaved);
    row_t split;
    for (int pair = 0; pair < Lanes / 2; pair++) begin
      split[pair]         = interleaved[2*pair];
      split[Lanes/2+pair] = interleaved[2*pair+1];
    end
    return split;
  endfunction

  // small constant multiples as shifts and adds, for k from -8 to 8
  function automatic logic signed [PlaneW-1:0] times_small(input logic signed [PlaneW-1:0] value,
                                                           input int k);
    logic signed [PlaneW-1:0] magnitude;
    int unsigned size;
    size = (k < 0) ? -k : k;
    unique case (size)
      0: magnitude = '0;
      1: magnitude = value;
      2: magnitude = value <<< 1;
      3: magnitude = (value <<< 1) + value;
      4: magnitude = value <<< 2;
      5: magnitude = (value <<< 2) + value;
      6: magnitude = (value <<< 2) + (value <<< 1);
      7: magnitude = (value <<< 3) - value;
      default: magnitude = value <<< 3;
    endcase
    return (k < 0) ? -magnitude : magnitude;
  endfunction

  // (value + 2^(shift-1)) >> shift on a sum of samples
  function automatic logic [PixW-1:0] round_shift(input logic [12:0] sum, input int shift);
    logic [12:0] rounded;
    rounded = sum + 13'(1 << (shift - 1));
    return PixW'(rounded >> shift);
  endfunction

  function automatic logic [PixW-1:0] clip_pixel(input logic signed [PlaneW-1:0] value);
    logic signed [PlaneW-6:0] scaled;
    scaled = (PlaneW - 5)'(value >>> 5);
    if (scaled < 0) begin
      return '0;
    end
    if (scaled > 255) begin
      return 8'd255;
    end
    return scaled[PixW-1:0];
  endfunction

endpackage
