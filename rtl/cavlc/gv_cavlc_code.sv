module gv_cavlc_code
  import gv_pkg::*;
  import gv_cavlc_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  sym_valid,
    output logic  sym_ready,
    input  sym_t  sym,
    output logic  code_valid,
    input  logic  code_ready,
    output code_t code
);

  localparam int unsigned UeW = MvW + 2;

  logic [UeW-1:0] ue_plus;
  logic [3:0] ue_msb;
  logic [3:0] run_len;
  logic [10:0] run_bits;
  logic [3:0] second_len;
  logic [10:0] second_bits;
  logic [LevelCodeW-1:0] level_suffix;
  logic [3:0] level_prefix;
  logic [3:0] level_suffix_size;
  code_t next_code;
  logic advance;

  // exp-Golomb code number plus one, with a single adder on every path
  always_comb begin
    ue_plus = UeW'(unsigned'(sym.value)) + 1'b1;
    if (sym.kind == SYM_SE) begin
      if (sym.value > 0) begin
        ue_plus = UeW'(unsigned'({sym.value, 1'b0}));
      end else begin
        ue_plus = UeW'(unsigned'({-sym.value, 1'b1}));
      end
    end
  end

  always_comb begin
    ue_msb = '0;
    for (int bit_index = 0; bit_index < UeW; bit_index++) begin
      if (ue_plus[bit_index]) begin
        ue_msb = 4'(bit_index);
      end
    end
  end

  gv_cavlc_run_before u_run_before (
      .zeros_left(sym.zeros_left),
      .run       (sym.run),
      .len       (run_len),
      .bits      (run_bits)
  );

  gv_cavlc_run_before u_run_second (
      .zeros_left(sym.zeros_left_second),
      .run       (sym.run_second),
      .len       (second_len),
      .bits      (second_bits)
  );

  // level_prefix and level_suffix from levelCode, with the suffixLength
  // threshold and mask formed by the emitter

  always_comb begin
    if (sym.suffix_length == '0) begin
      if (sym.level_code < LevelCodeW'(14)) begin
        level_prefix = 4'(sym.level_code);
        level_suffix_size = 4'd0;
        level_suffix = '0;
      end else if (sym.level_code < LevelCodeW'(30)) begin
        level_prefix = 4'd14;
        level_suffix_size = 4'd4;
        level_suffix = sym.level_code - LevelCodeW'(14);
      end else begin
        level_prefix = 4'd15;
        level_suffix_size = 4'd12;
        level_suffix = sym.level_code - LevelCodeW'(30);
      end
    end else if (sym.level_code < sym.level_threshold) begin
      level_prefix = 4'(sym.level_code >> sym.suffix_length);
      level_suffix_size = {1'b0, sym.suffix_length};
      level_suffix = sym.level_code & sym.suffix_mask;
    end else begin
      level_prefix = 4'd15;
      level_suffix_size = 4'd12;
      level_suffix = sym.level_code - sym.level_threshold;
    end
  end

  always_comb begin
    next_code.bits = '0;
    next_code.len = '0;
    next_code.pad = '0;
    next_code.align = sym.align;
    next_code.mb_end = 1'b0;
    next_code.desc = sym.desc;
    case (sym.kind)
      SYM_RAW: begin
        next_code.bits = sym.raw;
        next_code.len  = sym.raw_len;
        next_code.pad  = LenW'(CodeW) - sym.raw_len;
      end
      SYM_UE, SYM_SE: begin
        next_code.bits = CodeW'(ue_plus);
        next_code.len  = LenW'({ue_msb, 1'b1});
        next_code.pad  = LenW'({~ue_msb, 1'b1});
      end
      SYM_TOKEN: begin
        next_code.bits = CodeW'({sym.token_bits, 3'b000} >> (2'd3 - sym.trailing_ones))
            | CodeW'(sym.signs);
        next_code.len = LenW'(sym.token_len) + LenW'(sym.trailing_ones);
        next_code.pad = LenW'(CodeW) - LenW'(sym.token_len) - LenW'(sym.trailing_ones);
      end
      SYM_LEVEL: begin
        next_code.bits = CodeW'(level_suffix) | (CodeW'(1) << level_suffix_size);
        next_code.len  = LenW'(level_prefix) + LenW'(level_suffix_size) + 1'b1;
        next_code.pad  = LenW'(CodeW - 1) - LenW'(level_prefix) - LenW'(level_suffix_size);
      end
      SYM_TOTAL_ZEROS: begin
        next_code.bits = CodeW'(sym.tz_bits);
        next_code.len  = LenW'(sym.tz_len);
        next_code.pad  = LenW'(CodeW) - LenW'(sym.tz_len);
      end
      SYM_RUN: begin
        if (sym.run_pair) begin
          next_code.bits = (CodeW'(run_bits) << second_len) | CodeW'(second_bits);
          next_code.len  = LenW'(run_len) + LenW'(second_len);
          next_code.pad  = LenW'(CodeW) - LenW'(run_len) - LenW'(second_len);
        end else begin
          next_code.bits = CodeW'(run_bits);
          next_code.len  = LenW'(run_len);
          next_code.pad  = LenW'(CodeW) - LenW'(run_len);
        end
      end
      default: begin
        next_code.mb_end = 1'b1;
      end
    endcase
  end

  assign sym_ready = !code_valid || code_ready;
  assign advance   = sym_valid && sym_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_valid <= 1'b0;
    end else if (sym_ready) begin
      code_valid <= sym_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      code <= next_code;
    end
  end

endmodule
