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
    row_t                 above_luma;
    row_t                 above_chroma;
    logic [PixW-1:0]      corner_luma;
    logic [PixW-1:0]      corner_cb;
    logic [PixW-1:0]      corner_cr;
    logic [3:0][PixW-1:0] right_luma;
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

  // Intra4x4 modes and costs
  localparam int unsigned I4Modes = 9;
  localparam int unsigned I4ModeW = 4;
  localparam int unsigned I4DcMode = 2;
  localparam int unsigned I4IssueSteps = 5;
  localparam int unsigned SatdW = 17;
  localparam int unsigned CostW = 16;
  localparam int unsigned PenaltyW = 11;

  // Intra4x4 prediction candidates of one block. The edge runs from the
  // bottom left sample up to the corner and along the row above, p[-1,3] at
  // index 0, p[-1,-1] at 4 and p[7,-1] at 12. Every predicted sample is one
  // edge sample, one average of two neighbouring edge samples, one 3-tap
  // filtered edge sample (the ends repeat their last sample) or the DC value.
  localparam int unsigned EdgeLen = 13;
  localparam int unsigned CornerPos = 4;
  localparam int unsigned Tap2Base = EdgeLen;
  localparam int unsigned Tap3Base = Tap2Base + EdgeLen - 1;
  localparam int unsigned CandDc = Tap3Base + EdgeLen;
  localparam int unsigned Cands = CandDc + 1;

  typedef logic [Cands-1:0][PixW-1:0] i4_cand_t;

  // candidate of sample (x, y) of a block under mode, H.264 clause 8.3.1.2
  function automatic int unsigned i4_select(input int mode, input int x, input int y);
    int z;
    unique case (mode)
      0: return 5 + x;
      1: return 3 - y;
      3: return Tap3Base + 6 + x + y;
      4: return Tap3Base + 4 + x - y;
      5: begin
        z = 2 * x - y;
        if (z >= 0) begin
          return ((z % 2) == 0) ? (Tap2Base + 4 + x - y / 2) : (Tap3Base + 4 + x - y / 2);
        end
        return (z == -1) ? (Tap3Base + 4) : (Tap3Base + 5 - y);
      end
      6: begin
        z = 2 * y - x;
        if (z >= 0) begin
          return ((z % 2) == 0) ? (Tap2Base + 3 - y + x / 2) : (Tap3Base + 4 - y + x / 2);
        end
        return (z == -1) ? (Tap3Base + 4) : (Tap3Base + 3 + x);
      end
      7: return ((y % 2) == 0) ? (Tap2Base + 5 + x + y / 2) : (Tap3Base + 6 + x + y / 2);
      8: begin
        z = x + 2 * y;
        if (z < 5) begin
          return ((z % 2) == 0) ? (Tap2Base + 2 - y - x / 2) : (Tap3Base + 2 - y - x / 2);
        end
        return (z == 5) ? Tap3Base : 0;
      end
      default: return CandDc;
    endcase
  endfunction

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
