package gv_bsw_pkg;
  import gv_pkg::*;

  // nal_unit_type values with nal_ref_idc 3
  localparam logic [7:0] NalSps = 8'h67;
  localparam logic [7:0] NalPps = 8'h68;
  localparam logic [7:0] NalIdr = 8'h65;
  localparam logic [7:0] NalNonIdr = 8'h61;
  localparam logic [31:0] StartCode = 32'h0000_0001;

  // byte budgets
  localparam int unsigned StageBytes = 1024;
  localparam int unsigned MbLayerMaxBits = 3200;
  localparam int unsigned HeaderReserve = 96;
  localparam int unsigned PCloseReserve = 64;
  localparam int unsigned FillerReserve = 4;
  localparam int unsigned UncappedSlice = 640;

  localparam int unsigned ByteCountW = 16;
  localparam int unsigned AcctBitsW = ByteCountW + 3;
  localparam int unsigned UeValueW = 17;

  typedef enum logic [2:0] {
    HDR_SPS   = 3'd0,
    HDR_PPS   = 3'd1,
    HDR_SLICE = 3'd2,
    HDR_RUN   = 3'd3,
    HDR_TRAIL = 3'd4
  } hdr_cmd_e;

  // one bit chunk towards the packer
  typedef struct packed {
    logic [31:0] bits;
    logic [5:0]  len;
    logic        align;
    logic        raw;
    logic        mb;
  } gv_chunk_t;

  // position of the leading one of a ue(v) code word, so the code has 2n+1 bits
  function automatic logic [4:0] ue_prefix(input logic [UeValueW-1:0] code);
    logic [4:0] n;
    n = '0;
    for (int i = 0; i < UeValueW; i++) begin
      if (code[i]) begin
        n = 5'(i);
      end
    end
    return n;
  endfunction

  function automatic logic [5:0] ue_len(input logic [UeValueW-2:0] value);
    logic [4:0] n;
    n = ue_prefix({1'b0, value} + 1'b1);
    return {n, 1'b1};
  endfunction

  // closing bytes with the worst-case emulation prevention: one byte for the
  // first and for every further third byte, so n + 1 + (n - 1) / 3
  function automatic logic [3:0] close_bytes(input logic [2:0] n);
    logic [3:0] total;
    case (n)
      3'd0: total = 4'd0;
      3'd1: total = 4'd2;
      3'd2: total = 4'd3;
      3'd3: total = 4'd4;
      3'd4: total = 4'd6;
      3'd5: total = 4'd7;
      3'd6: total = 4'd8;
      default: total = 4'd10;
    endcase
    return total;
  endfunction

  // smallest level whose frame size, 30 fps macroblock rate and aspect limits hold
  function automatic logic [7:0] level_for(input logic [MbAddrW-1:0] frame_mbs,
                                           input logic [MbXW-1:0] cols,
                                           input logic [MbRowsW-1:0] rows);
    logic [MbXW:0] side;
    side = (cols > MbXW'(rows)) ? {1'b0, cols} : (MbXW + 1)'(rows);
    if (frame_mbs <= 49 && side <= 28) return 8'd10;
    if (frame_mbs <= 100 && side <= 56) return 8'd11;
    if (frame_mbs <= 200 && side <= 56) return 8'd12;
    if (frame_mbs <= 396 && side <= 56) return 8'd13;
    if (frame_mbs <= 660 && side <= 79) return 8'd21;
    if (frame_mbs <= 675 && side <= 113) return 8'd22;
    if (frame_mbs <= 1350 && side <= 113) return 8'd30;
    if (frame_mbs <= 3600 && side <= 169) return 8'd31;
    if (frame_mbs <= 5120 && side <= 202) return 8'd32;
    if (frame_mbs <= 8192 && side <= 256) return 8'd40;
    if (frame_mbs <= 8704 && side <= 263) return 8'd42;
    if (frame_mbs <= 19660 && side <= 420) return 8'd50;
    return 8'd51;
  endfunction

endpackage
