module gv_bsw_hdr
  import gv_pkg::*;
  import gv_bsw_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  hdr_cmd_e                cmd,
    // verilator lint_off UNUSEDSIGNAL
    // only the geometry, type and numbering fields enter a header
    input  gv_pic_t                 pic,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [        7:0] level_idc,
    input  logic      [MbAddrW-1:0] first_mb,
    input  logic      [    QpW-1:0] slice_qp,
    input  logic      [  MbAddrW:0] run,
    output logic                    busy,
    output logic                    out_valid,
    input  logic                    out_ready,
    output gv_chunk_t               out_chunk
);

  typedef enum logic [2:0] {
    FIELD_U,
    FIELD_UE,
    FIELD_RAW,
    FIELD_TRAIL
  } field_kind_e;

  typedef struct packed {
    field_kind_e kind;
    logic [31:0] value;
    logic [5:0]  len;
    logic        last;
  } field_t;

  localparam int unsigned StepW = 5;

  hdr_cmd_e cmd_q;
  logic [StepW-1:0] step;
  logic second_half;
  logic active;
  field_t field;
  logic is_idr;
  logic crop;
  logic [7:0] nal_byte;
  logic signed [7:0] qp_delta;
  logic [7:0] qp_code;
  logic [3:0] crop_right_code;
  logic [3:0] crop_bottom_code;
  logic [MbAddrW:0] first_mb_code;

  logic [UeValueW-1:0] code;
  logic [4:0] prefix;
  logic two_part;
  gv_chunk_t chunk;
  logic advance;

  assign is_idr = (pic.pic_type == PIC_IDR);
  assign crop = (pic.crop_right != '0) || (pic.crop_bottom != '0);
  assign qp_delta = $signed({2'b00, slice_qp}) - 8'sd26;
  assign crop_right_code = 4'(pic.crop_right[3:1]) + 4'd1;
  assign crop_bottom_code = 4'(pic.crop_bottom[3:1]) + 4'd1;

  always_comb begin
    case (cmd_q)
      HDR_SPS: nal_byte = NalSps;
      HDR_PPS: nal_byte = NalPps;
      default: nal_byte = is_idr ? NalIdr : NalNonIdr;
    endcase
  end

  // syntax tables, a ue field holds its value plus one, the code word to send
  function automatic field_t make(field_kind_e kind, logic [31:0] value, logic [5:0] len,
                                  logic last);
    field_t f;
    f.kind  = kind;
    f.value = value;
    f.len   = len;
    f.last  = last;
    return f;
  endfunction

  always_comb begin
    field = make(FIELD_U, '0, '0, 1'b1);
    if ((cmd_q == HDR_SPS || cmd_q == HDR_PPS || cmd_q == HDR_SLICE) && step < 5'd2) begin
      field = (step == 5'd0) ? make(FIELD_RAW, StartCode, 6'd32, 1'b0) :
          make(FIELD_RAW, {24'd0, nal_byte}, 6'd8, 1'b0);
    end else begin
      case (cmd_q)
        HDR_SPS: begin
          case (step)
            5'd2: field = make(FIELD_U, 32'd66, 6'd8, 1'b0);
            5'd3: field = make(FIELD_U, 32'hc0, 6'd8, 1'b0);
            5'd4: field = make(FIELD_U, {24'd0, level_idc}, 6'd8, 1'b0);
            5'd5: field = make(FIELD_UE, 32'd1, 6'd0, 1'b0);
            5'd6: field = make(FIELD_UE, 32'd13, 6'd0, 1'b0);
            5'd7: field = make(FIELD_UE, 32'd3, 6'd0, 1'b0);
            5'd8: field = make(FIELD_UE, 32'd2, 6'd0, 1'b0);
            5'd9: field = make(FIELD_U, 32'd0, 6'd1, 1'b0);
            5'd10: field = make(FIELD_UE, 32'(pic.mb_cols), 6'd0, 1'b0);
            5'd11: field = make(FIELD_UE, 32'(pic.mb_rows), 6'd0, 1'b0);
            5'd12: field = make(FIELD_U, 32'd3, 6'd2, 1'b0);
            5'd13: field = make(FIELD_U, 32'(crop), 6'd1, 1'b0);
            5'd14: field = make(FIELD_UE, 32'd1, crop ? 6'd0 : 6'd63, 1'b0);
            5'd15: field = make(FIELD_UE, 32'(crop_right_code), crop ? 6'd0 : 6'd63, 1'b0);
            5'd16: field = make(FIELD_UE, 32'd1, crop ? 6'd0 : 6'd63, 1'b0);
            5'd17: field = make(FIELD_UE, 32'(crop_bottom_code), crop ? 6'd0 : 6'd63, 1'b0);
            5'd18: field = make(FIELD_U, 32'd0, 6'd1, 1'b0);
            default: field = make(FIELD_TRAIL, 32'd0, 6'd0, 1'b1);
          endcase
        end
        HDR_PPS: begin
          case (step)
            5'd2: field = make(FIELD_UE, 32'd1, 6'd0, 1'b0);
            5'd3: field = make(FIELD_UE, 32'd1, 6'd0, 1'b0);
            5'd4: field = make(FIELD_U, 32'd0, 6'd2, 1'b0);
            5'd5: field = make(FIELD_UE, 32'd1, 6'd0, 1'b0);
            5'd6: field = make(FIELD_UE, 32'd1, 6'd0, 1'b0);
            5'd7: field = make(FIELD_UE, 32'd1, 6'd0, 1'b0);
            5'd8: field = make(FIELD_U, 32'd0, 6'd3, 1'b0);
            5'd9: field = make(FIELD_UE, 32'd1, 6'd0, 1'b0);
            5'd10: field = make(FIELD_UE, 32'd1, 6'd0, 1'b0);
            5'd11: field = make(FIELD_UE, 32'd1, 6'd0, 1'b0);
            5'd12: field = make(FIELD_U, 32'd0, 6'd3, 1'b0);
            default: field = make(FIELD_TRAIL, 32'd0, 6'd0, 1'b1);
          endcase
        end
        HDR_SLICE: begin
          case (step)
            5'd2: field = make(FIELD_UE, 32'(first_mb_code), 6'd0, 1'b0);
            5'd3: field = make(FIELD_UE, is_idr ? 32'd3 : 32'd1, 6'd0, 1'b0);
            5'd4: field = make(FIELD_UE, 32'd1, 6'd0, 1'b0);
            5'd5: field = make(FIELD_U, 32'(pic.frame_num), 6'(FrameNumW), 1'b0);
            5'd6: field = make(FIELD_UE, 32'(pic.idr_pic_id) + 32'd1, is_idr ? 6'd0 : 6'd63, 1'b0);
            // IDR: both marking flags, P: override, list modification and adaptive flags
            5'd7: field = make(FIELD_U, 32'd0, is_idr ? 6'd2 : 6'd3, 1'b0);
            default: field = make(FIELD_UE, 32'(qp_code), 6'd0, 1'b1);
          endcase
        end
        HDR_RUN: field = make(FIELD_UE, 32'(run) + 32'd1, 6'd0, 1'b1);
        default: field = make(FIELD_TRAIL, 32'd0, 6'd0, 1'b1);
      endcase
    end
  end

  // a len of 63 on a ue field marks an absent field, sent as an empty chunk
  always_comb begin
    // ue values stay below 2^16
    code = UeValueW'(field.value);
    prefix = ue_prefix(code);
    two_part = (field.kind == FIELD_UE || field.kind == FIELD_TRAIL) && (field.len != 6'd63);

    chunk = '0;
    case (field.kind)
      FIELD_U: begin
        chunk.bits = field.value;
        chunk.len  = field.len;
      end
      FIELD_RAW: begin
        chunk.bits = field.value;
        chunk.len  = field.len;
        chunk.raw  = 1'b1;
      end
      FIELD_TRAIL: begin
        chunk.bits  = 32'd1;
        chunk.len   = second_half ? 6'd0 : 6'd1;
        chunk.align = second_half;
      end
      default: begin
        if (field.len == 6'd63) begin
          chunk.len = '0;
        end else if (!second_half) begin
          chunk.len = 6'(prefix);
        end else begin
          chunk.bits = 32'(code);
          chunk.len  = 6'(prefix) + 1'b1;
        end
      end
    endcase
  end

  assign advance = active && (!out_valid || out_ready);
  assign busy = active || out_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_q <= HDR_TRAIL;
      step <= '0;
      second_half <= 1'b0;
      active <= 1'b0;
      out_valid <= 1'b0;
      out_chunk <= '0;
      qp_code <= '0;
      first_mb_code <= '0;
    end else begin
      // slice_qp and first_mb hold steady while a slice header is sent, so both
      // are registered to keep them off the long path through the field mux
      qp_code <= (qp_delta > 8'sd0) ? 8'({qp_delta, 1'b0}) : 8'(-{qp_delta, 1'b0}) + 8'd1;
      first_mb_code <= first_mb + 1'b1;

      if (out_valid && out_ready) begin
        out_valid <= 1'b0;
      end

      if (start && !busy) begin
        cmd_q <= cmd;
        step <= '0;
        second_half <= 1'b0;
        active <= 1'b1;
      end else if (advance) begin
        out_valid <= 1'b1;
        out_chunk <= chunk;
        if (two_part && !second_half) begin
          second_half <= 1'b1;
        end else begin
          second_half <= 1'b0;
          step <= step + 1'b1;
          if (field.last) begin
            active <= 1'b0;
          end
        end
      end
    end
  end

endmodule
