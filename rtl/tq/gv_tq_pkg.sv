package gv_tq_pkg;
  import gv_pkg::*;

  localparam int unsigned Lanes = 16;
  localparam int unsigned PixW = 8;
  localparam int unsigned ResW = PixW + 1;
  localparam int unsigned RowW = ResW + 3;
  localparam int unsigned CoefW = RowW + 3;
  localparam int unsigned HadW = 18;
  localparam int unsigned MagW = 16;
  localparam int unsigned MfW = 14;
  localparam int unsigned OffsetW = 23;
  localparam int unsigned SumW = 29;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned LvlW = 13;
  localparam int unsigned NormW = 5;
  localparam int unsigned ScaledW = LvlW + NormW + 1;
  localparam int unsigned DqW = 20;
  localparam int unsigned QdivW = 4;
  localparam int unsigned QmodW = 3;
  localparam int unsigned BlkNumW = LevelAddrW - 4;
  localparam int unsigned SlotW = 5;
  localparam int unsigned HoldSlots = 24;

  localparam int unsigned QbitsBase = 15;
  localparam logic [LvlW-1:0] LevelMax = LvlW'(LevelClamp);

  typedef enum logic [1:0] {
    TQ_LUMA4  = 2'd0,
    TQ_LUMA16 = 2'd1,
    TQ_CB     = 2'd2,
    TQ_CR     = 2'd3
  } tq_kind_e;

  // one 4x4 block from the S3 controller, samples in raster order
  typedef struct packed {
    tq_kind_e                   kind;
    logic [3:0]                 idx;
    logic [QpW-1:0]             qp;
    logic                       intra;
    logic                       last;
    logic [Lanes-1:0][PixW-1:0] src;
    logic [Lanes-1:0][PixW-1:0] pred;
  } gv_tq_blk_t;

  // block attributes carried down the pipeline
  typedef struct packed {
    tq_kind_e         kind;
    logic [3:0]       idx;
    logic             intra;
    logic             last;
    logic             closes;
    logic             dc;
    logic [QdivW-1:0] qp_div;
    logic [QmodW-1:0] qp_mod;
  } gv_tq_meta_t;

  // one block of levels for the level buffer, zigzag order
  typedef struct packed {
    logic [BlkNumW-1:0]           blk;
    logic [Lanes-1:0][LevelW-1:0] level;
    logic                         nz;
    logic [TcW-1:0]               total;
    logic                         mb_end;
  } gv_tq_lvl_t;

  // one reconstructed block, raster order
  typedef struct packed {
    tq_kind_e                   kind;
    logic [3:0]                 idx;
    logic                       last;
    logic [Lanes-1:0][PixW-1:0] pix;
  } gv_tq_rec_t;

  typedef struct packed {
    logic [3:0] luma;
    logic [1:0] chroma;
  } gv_tq_cbp_t;

  typedef struct packed {
    logic [QdivW-1:0] div;
    logic [QmodW-1:0] mod;
  } gv_tq_qp_split_t;

  // frame zigzag scan, scan index to raster lane
  localparam logic [Lanes-1:0][3:0] ZigzagLane = {
    4'd15,
    4'd14,
    4'd11,
    4'd7,
    4'd10,
    4'd13,
    4'd12,
    4'd9,
    4'd6,
    4'd3,
    4'd2,
    4'd5,
    4'd8,
    4'd4,
    4'd1,
    4'd0
  };

  // position class of a coefficient: 0 both even, 1 both odd, 2 mixed
  function automatic logic [1:0] lane_class(input logic row_odd, input logic col_odd);
    if (!col_odd && !row_odd) begin
      return 2'd0;
    end
    if (col_odd && row_odd) begin
      return 2'd1;
    end
    return 2'd2;
  endfunction

  // luma4x4BlkIdx to the raster position of the block inside the MB
  function automatic logic [3:0] luma_raster(input logic [3:0] idx);
    return {idx[3], idx[1], idx[2], idx[0]};
  endfunction

  // qp/6 and qp%6 by table
  function automatic gv_tq_qp_split_t qp_split(input logic [QpW-1:0] qp);
    gv_tq_qp_split_t split;
    unique case (qp) inside
      [6'd0 : 6'd5]:   split = '{div: 4'd0, mod: QmodW'(qp)};
      [6'd6 : 6'd11]:  split = '{div: 4'd1, mod: QmodW'(qp - 6'd6)};
      [6'd12 : 6'd17]: split = '{div: 4'd2, mod: QmodW'(qp - 6'd12)};
      [6'd18 : 6'd23]: split = '{div: 4'd3, mod: QmodW'(qp - 6'd18)};
      [6'd24 : 6'd29]: split = '{div: 4'd4, mod: QmodW'(qp - 6'd24)};
      [6'd30 : 6'd35]: split = '{div: 4'd5, mod: QmodW'(qp - 6'd30)};
      [6'd36 : 6'd41]: split = '{div: 4'd6, mod: QmodW'(qp - 6'd36)};
      [6'd42 : 6'd47]: split = '{div: 4'd7, mod: QmodW'(qp - 6'd42)};
      [6'd48 : 6'd53]: split = '{div: 4'd8, mod: QmodW'(qp - 6'd48)};
      default:         split = '{div: 4'd9, mod: QmodW'(qp - 6'd54)};
    endcase
    return split;
  endfunction

  // chroma qp with chroma_qp_index_offset 0, H.264 Table 8-15
  function automatic logic [QpW-1:0] chroma_qp(input logic [QpW-1:0] qp);
    logic [QpW-1:0] qpc;
    unique case (qp)
      6'd30:   qpc = 6'd29;
      6'd31:   qpc = 6'd30;
      6'd32:   qpc = 6'd31;
      6'd33:   qpc = 6'd32;
      6'd34:   qpc = 6'd32;
      6'd35:   qpc = 6'd33;
      6'd36:   qpc = 6'd34;
      6'd37:   qpc = 6'd34;
      6'd38:   qpc = 6'd35;
      6'd39:   qpc = 6'd35;
      6'd40:   qpc = 6'd36;
      6'd41:   qpc = 6'd36;
      6'd42:   qpc = 6'd37;
      6'd43:   qpc = 6'd37;
      6'd44:   qpc = 6'd37;
      6'd45:   qpc = 6'd38;
      6'd46:   qpc = 6'd38;
      6'd47:   qpc = 6'd38;
      6'd48:   qpc = 6'd39;
      6'd49:   qpc = 6'd39;
      6'd50:   qpc = 6'd39;
      6'd51:   qpc = 6'd39;
      default: qpc = (qp > 6'd51) ? 6'd39 : qp;
    endcase
    return qpc;
  endfunction

  // forward quantization multiplier
  function automatic logic [MfW-1:0] quant_mf(input logic [QmodW-1:0] mod, input logic [1:0] cls);
    logic [MfW-1:0] mf;
    unique case ({
      cls, mod
    })
      {2'd0, 3'd0} : mf = 14'd13107;
      {2'd0, 3'd1} : mf = 14'd11916;
      {2'd0, 3'd2} : mf = 14'd10082;
      {2'd0, 3'd3} : mf = 14'd9362;
      {2'd0, 3'd4} : mf = 14'd8192;
      {2'd0, 3'd5} : mf = 14'd7282;
      {2'd1, 3'd0} : mf = 14'd5243;
      {2'd1, 3'd1} : mf = 14'd4660;
      {2'd1, 3'd2} : mf = 14'd4194;
      {2'd1, 3'd3} : mf = 14'd3647;
      {2'd1, 3'd4} : mf = 14'd3355;
      {2'd1, 3'd5} : mf = 14'd2893;
      {2'd2, 3'd0} : mf = 14'd8066;
      {2'd2, 3'd1} : mf = 14'd7490;
      {2'd2, 3'd2} : mf = 14'd6554;
      {2'd2, 3'd3} : mf = 14'd5825;
      {2'd2, 3'd4} : mf = 14'd5243;
      {2'd2, 3'd5} : mf = 14'd4559;
      default: mf = '0;
    endcase
    return mf;
  endfunction

  // normAdjust4x4, so that LevelScale4x4 is 16 times this value
  function automatic logic [NormW-1:0] norm_adjust(input logic [QmodW-1:0] mod,
                                                   input logic [1:0] cls);
    logic [NormW-1:0] norm;
    unique case ({
      cls, mod
    })
      {2'd0, 3'd0} : norm = 5'd10;
      {2'd0, 3'd1} : norm = 5'd11;
      {2'd0, 3'd2} : norm = 5'd13;
      {2'd0, 3'd3} : norm = 5'd14;
      {2'd0, 3'd4} : norm = 5'd16;
      {2'd0, 3'd5} : norm = 5'd18;
      {2'd1, 3'd0} : norm = 5'd16;
      {2'd1, 3'd1} : norm = 5'd18;
      {2'd1, 3'd2} : norm = 5'd20;
      {2'd1, 3'd3} : norm = 5'd23;
      {2'd1, 3'd4} : norm = 5'd25;
      {2'd1, 3'd5} : norm = 5'd29;
      {2'd2, 3'd0} : norm = 5'd13;
      {2'd2, 3'd1} : norm = 5'd14;
      {2'd2, 3'd2} : norm = 5'd16;
      {2'd2, 3'd3} : norm = 5'd18;
      {2'd2, 3'd4} : norm = 5'd20;
      {2'd2, 3'd5} : norm = 5'd23;
      default: norm = '0;
    endcase
    return norm;
  endfunction

  // rounding offset (1 << qbits) / 3 for intra and / 6 for inter, qbits = 15 + qp/6
  function automatic logic [OffsetW-1:0] quant_offset(input logic [QdivW-1:0] div,
                                                      input logic intra);
    logic [OffsetW-1:0] offset;
    unique case ({
      intra, div
    })
      {1'b1, 4'd0} : offset = 23'd10922;
      {1'b1, 4'd1} : offset = 23'd21845;
      {1'b1, 4'd2} : offset = 23'd43690;
      {1'b1, 4'd3} : offset = 23'd87381;
      {1'b1, 4'd4} : offset = 23'd174762;
      {1'b1, 4'd5} : offset = 23'd349525;
      {1'b1, 4'd6} : offset = 23'd699050;
      {1'b1, 4'd7} : offset = 23'd1398101;
      {1'b1, 4'd8} : offset = 23'd2796202;
      {1'b0, 4'd0} : offset = 23'd5461;
      {1'b0, 4'd1} : offset = 23'd10922;
      {1'b0, 4'd2} : offset = 23'd21845;
      {1'b0, 4'd3} : offset = 23'd43690;
      {1'b0, 4'd4} : offset = 23'd87381;
      {1'b0, 4'd5} : offset = 23'd174762;
      {1'b0, 4'd6} : offset = 23'd349525;
      {1'b0, 4'd7} : offset = 23'd699050;
      {1'b0, 4'd8} : offset = 23'd1398101;
      default: offset = '0;
    endcase
    return offset;
  endfunction

endpackage
