package gv_dbf_pkg;
  import gv_pkg::*;

  localparam int unsigned PixRowW = 5;
  localparam int unsigned LumaRows = 16;
  localparam int unsigned ChromaRows = 8;
  localparam int unsigned PixRows = LumaRows + ChromaRows;
  localparam int unsigned BsW = 3;
  localparam int unsigned MbBudget = 400;

  // per-MB input record
  typedef struct packed {
    logic [MbXW-1:0]       mb_x;
    logic [MbYW-1:0]       mb_y;
    logic                  left_avail;
    logic                  top_avail;
    logic                  intra;
    logic                  pcm;
    logic [QpW-1:0]        qp;
    logic [15:0]           nz;
    logic signed [MvW-1:0] mv_x;
    logic signed [MvW-1:0] mv_y;
  } gv_dbf_mb_t;

  // edge row entry, one per MB column
  typedef struct packed {
    logic                  intra;
    logic [QpW-1:0]        qp;
    logic [3:0]            nz;
    logic signed [MvW-1:0] mv_x;
    logic signed [MvW-1:0] mv_y;
  } gv_dbf_edge_t;

  localparam int unsigned EdgeW = $bits(gv_dbf_edge_t);

  // chroma QP from luma QP, chroma_qp_index_offset 0
  function automatic logic [QpW-1:0] chroma_qp(input logic [QpW-1:0] qp);
    logic [QpW-1:0] qpc;
    case (qp)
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
      default: qpc = qp;
    endcase
    return qpc;
  endfunction

  // alpha' by indexA
  function automatic logic [7:0] alpha_of(input logic [QpW-1:0] index);
    logic [7:0] value;
    case (index)
      6'd16:   value = 8'd4;
      6'd17:   value = 8'd4;
      6'd18:   value = 8'd5;
      6'd19:   value = 8'd6;
      6'd20:   value = 8'd7;
      6'd21:   value = 8'd8;
      6'd22:   value = 8'd9;
      6'd23:   value = 8'd10;
      6'd24:   value = 8'd12;
      6'd25:   value = 8'd13;
      6'd26:   value = 8'd15;
      6'd27:   value = 8'd17;
      6'd28:   value = 8'd20;
      6'd29:   value = 8'd22;
      6'd30:   value = 8'd25;
      6'd31:   value = 8'd28;
      6'd32:   value = 8'd32;
      6'd33:   value = 8'd36;
      6'd34:   value = 8'd40;
      6'd35:   value = 8'd45;
      6'd36:   value = 8'd50;
      6'd37:   value = 8'd56;
      6'd38:   value = 8'd63;
      6'd39:   value = 8'd71;
      6'd40:   value = 8'd80;
      6'd41:   value = 8'd90;
      6'd42:   value = 8'd101;
      6'd43:   value = 8'd113;
      6'd44:   value = 8'd127;
      6'd45:   value = 8'd144;
      6'd46:   value = 8'd162;
      6'd47:   value = 8'd182;
      6'd48:   value = 8'd203;
      6'd49:   value = 8'd226;
      6'd50:   value = 8'd255;
      6'd51:   value = 8'd255;
      default: value = 8'd0;
    endcase
    return value;
  endfunction

  // beta' by indexB
  function automatic logic [4:0] beta_of(input logic [QpW-1:0] index);
    logic [4:0] value;
    case (index)
      6'd16:   value = 5'd2;
      6'd17:   value = 5'd2;
      6'd18:   value = 5'd2;
      6'd19:   value = 5'd3;
      6'd20:   value = 5'd3;
      6'd21:   value = 5'd3;
      6'd22:   value = 5'd3;
      6'd23:   value = 5'd4;
      6'd24:   value = 5'd4;
      6'd25:   value = 5'd4;
      6'd26:   value = 5'd6;
      6'd27:   value = 5'd6;
      6'd28:   value = 5'd7;
      6'd29:   value = 5'd7;
      6'd30:   value = 5'd8;
      6'd31:   value = 5'd8;
      6'd32:   value = 5'd9;
      6'd33:   value = 5'd9;
      6'd34:   value = 5'd10;
      6'd35:   value = 5'd10;
      6'd36:   value = 5'd11;
      6'd37:   value = 5'd11;
      6'd38:   value = 5'd12;
      6'd39:   value = 5'd12;
      6'd40:   value = 5'd13;
      6'd41:   value = 5'd13;
      6'd42:   value = 5'd14;
      6'd43:   value = 5'd14;
      6'd44:   value = 5'd15;
      6'd45:   value = 5'd15;
      6'd46:   value = 5'd16;
      6'd47:   value = 5'd16;
      6'd48:   value = 5'd17;
      6'd49:   value = 5'd17;
      6'd50:   value = 5'd18;
      6'd51:   value = 5'd18;
      default: value = 5'd0;
    endcase
    return value;
  endfunction

  // tC0 by indexA, packed as {bS 3, bS 2, bS 1}
  function automatic logic [14:0] tc0_of(input logic [QpW-1:0] index);
    logic [14:0] value;
    case (index)
      6'd17:   value = {5'd1, 5'd0, 5'd0};
      6'd18:   value = {5'd1, 5'd0, 5'd0};
      6'd19:   value = {5'd1, 5'd0, 5'd0};
      6'd20:   value = {5'd1, 5'd0, 5'd0};
      6'd21:   value = {5'd1, 5'd1, 5'd0};
      6'd22:   value = {5'd1, 5'd1, 5'd0};
      6'd23:   value = {5'd1, 5'd1, 5'd1};
      6'd24:   value = {5'd1, 5'd1, 5'd1};
      6'd25:   value = {5'd1, 5'd1, 5'd1};
      6'd26:   value = {5'd1, 5'd1, 5'd1};
      6'd27:   value = {5'd2, 5'd1, 5'd1};
      6'd28:   value = {5'd2, 5'd1, 5'd1};
      6'd29:   value = {5'd2, 5'd1, 5'd1};
      6'd30:   value = {5'd2, 5'd1, 5'd1};
      6'd31:   value = {5'd3, 5'd2, 5'd1};
      6'd32:   value = {5'd3, 5'd2, 5'd1};
      6'd33:   value = {5'd3, 5'd2, 5'd2};
      6'd34:   value = {5'd4, 5'd2, 5'd2};
      6'd35:   value = {5'd4, 5'd3, 5'd2};
      6'd36:   value = {5'd4, 5'd3, 5'd2};
      6'd37:   value = {5'd5, 5'd3, 5'd3};
      6'd38:   value = {5'd6, 5'd4, 5'd3};
      6'd39:   value = {5'd6, 5'd4, 5'd3};
      6'd40:   value = {5'd7, 5'd5, 5'd4};
      6'd41:   value = {5'd8, 5'd5, 5'd4};
      6'd42:   value = {5'd9, 5'd6, 5'd4};
      6'd43:   value = {5'd10, 5'd7, 5'd5};
      6'd44:   value = {5'd11, 5'd8, 5'd6};
      6'd45:   value = {5'd13, 5'd8, 5'd6};
      6'd46:   value = {5'd14, 5'd10, 5'd7};
      6'd47:   value = {5'd16, 5'd11, 5'd8};
      6'd48:   value = {5'd18, 5'd12, 5'd9};
      6'd49:   value = {5'd20, 5'd13, 5'd10};
      6'd50:   value = {5'd23, 5'd15, 5'd11};
      6'd51:   value = {5'd25, 5'd17, 5'd13};
      default: value = '0;
    endcase
    return value;
  endfunction

  // line buffers: four luma rows and two chroma rows of every MB column
  localparam int unsigned LumaLineDepth = 4 * MaxMbCols;
  localparam int unsigned ChromaLineDepth = 2 * MaxMbCols;
  localparam int unsigned LumaLineAddrW = $clog2(LumaLineDepth);
  localparam int unsigned ChromaLineAddrW = $clog2(ChromaLineDepth);
  localparam int unsigned LoadCountW = 5;

  // output segments of an MB, in the order they are written
  typedef enum logic [3:0] {
    SEG_TOP_LUMA,
    SEG_TOP_CHROMA,
    SEG_LEFT_LUMA,
    SEG_LEFT_CHROMA,
    SEG_CUR_LUMA,
    SEG_CUR_CHROMA,
    SEG_LINE_LEFT,
    SEG_LINE_CUR,
    SEG_EDGE
  } seg_e;

  function automatic logic seg_is_line(input seg_e s);
    return (s == SEG_LINE_LEFT) || (s == SEG_LINE_CUR);
  endfunction

endpackage
