module gv_cavlc_emit
  import gv_pkg::*;
  import gv_cavlc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic item_valid,
    output logic item_ready,
    input item_t item,
    input logic [4:0] token_len,
    input logic [15:0] token_bits,
    input logic [3:0] tz_len,
    input logic [8:0] tz_bits,
    output logic sym_valid,
    input logic sym_ready,
    output sym_t sym
);

  typedef enum logic [3:0] {
    PH_FIRST,
    PH_PRED,
    PH_CHROMA,
    PH_MVD_X,
    PH_MVD_Y,
    PH_CBP,
    PH_QP,
    PH_LEVEL,
    PH_TOTAL_ZEROS,
    PH_RUN,
    PH_END
  } phase_e;

  localparam logic [4:0] MbTypeIPcm = 5'd25;
  localparam logic [4:0] MbTypeI16Base = 5'd1;
  localparam logic [4:0] MbTypeIntraOffsetP = 5'd5;
  localparam logic [2:0] MaxSuffixLength = 3'd6;

  phase_e phase;
  phase_e phase_next;
  logic [3:0] index;
  logic [3:0] index_next;
  logic [CountW-1:0] index_plus;
  logic [2:0] suffix_length;
  logic [2:0] suffix_length_next;
  logic [RunW-1:0] zeros_left;
  logic [RunW-1:0] zeros_left_next;
  gv_mb_rec_t mb_rec;
  logic [3:0][3:0] mb_i4_bottom;
  mb_kind_e mb_kind;

  head_t head;
  // the item buffer looks up the tables of token_sel itself
  // verilator lint_off UNUSEDSIGNAL
  block_t block;
  // verilator lint_on UNUSEDSIGNAL
  logic islice;
  logic intra;
  logic [4:0] mb_type;
  logic [4:0] mb_type_coded;
  logic [5:0] cbp_code;
  logic has_residual;
  logic [CountW-1:0] max_coeff;
  logic [MagW-1:0] level_mag;
  logic level_sign;
  logic level_first;
  logic [LevelCodeW-1:0] level_code;
  logic [2:0] suffix_after;
  logic [MagW-1:0] suffix_limit;
  logic [RunW-1:0] run_now;
  logic [RunW-1:0] zeros_after_run;
  logic [RunW-1:0] run_second;
  logic [RunW-1:0] zeros_after_second;
  logic run_pair;
  logic [CountW-1:0] index_plus_two;
  logic [2:0] signs;
  logic step;
  logic item_done;
  logic out_load;
  sym_t sym_next;
  phase_e after_levels;
  phase_e after_block;

  assign head   = item.head;
  assign block  = item.block;

  // mb_type
  assign islice = (head.rec.pic_type == PIC_IDR);
  assign intra  = (head.kind == MB_I4) || (head.kind == MB_I16) || (head.kind == MB_I_PCM);

  always_comb begin
    case (head.kind)
      MB_I16:
      mb_type = MbTypeI16Base + 5'(head.i16_mode) + 5'({head.cbp_chroma, 2'b00})
          + ((head.cbp_luma == 4'hF) ? 5'd12 : 5'd0);
      MB_I_PCM: mb_type = MbTypeIPcm;
      default: mb_type = '0;
    endcase
  end

  assign mb_type_coded = (intra && !islice) ? mb_type + MbTypeIntraOffsetP : mb_type;

  gv_cavlc_cbp_map u_cbp_map (
      .intra     (head.kind == MB_I4),
      .cbp_chroma(head.cbp_chroma),
      .cbp_luma  (head.cbp_luma),
      .code_num  (cbp_code)
  );

  assign has_residual = (head.cbp_luma != '0) || (head.cbp_chroma != '0);

  // block limits
  always_comb begin
    case (block.block_class)
      BLOCK_AC: max_coeff = CountW'(15);
      BLOCK_CHROMA_DC: max_coeff = CountW'(4);
      default: max_coeff = CountW'(16);
    endcase
  end

  always_comb begin
    case (block.trailing_ones)
      2'd1: signs = {2'b00, block.sign[0]};
      2'd2: signs = {1'b0, block.sign[0], block.sign[1]};
      2'd3: signs = {block.sign[0], block.sign[1], block.sign[2]};
      default: signs = '0;
    endcase
  end

  // levelCode and the suffixLength that follows it
  assign level_first = (index == 4'(block.trailing_ones)) && (block.trailing_ones != 2'd3);
  assign level_code = {level_mag, 1'b0} - (level_sign ? LevelCodeW'(1) : LevelCodeW'(2))
      - (level_first ? LevelCodeW'(2) : LevelCodeW'(0));
  assign suffix_after = (suffix_length == '0) ? 3'd1 : suffix_length;
  assign suffix_limit = MagW'(3) << (suffix_after - 1'b1);

  assign index_plus = CountW'(index) + 1'b1;
  assign zeros_after_run = zeros_left - run_now;

  // two run_before codes per cycle while zeros are left for both
  assign index_plus_two = CountW'(index) + CountW'(2);
  assign zeros_after_second = zeros_after_run - run_second;
  assign run_pair = (index_plus < block.total_coeff - 1'b1) && (zeros_after_run != '0);

  always_comb begin
    if (block.total_coeff < max_coeff) begin
      after_levels = PH_TOTAL_ZEROS;
    end else begin
      after_levels = item.mb_last ? PH_END : PH_FIRST;
    end
  end

  assign after_block = item.mb_last ? PH_END : PH_FIRST;

  always_comb begin
    sym_next = '0;
    sym_next.desc.rec = mb_rec;
    sym_next.desc.kind = mb_kind;
    sym_next.desc.tc = item.tc;
    sym_next.desc.i4_bottom = mb_i4_bottom;
    sym_next.token_len = token_len;
    sym_next.token_bits = token_bits;
    sym_next.trailing_ones = block.trailing_ones;
    sym_next.signs = signs;
    sym_next.tz_len = tz_len;
    sym_next.tz_bits = tz_bits;
    sym_next.zeros_left = zeros_left;
    sym_next.run = run_now;
    sym_next.run_pair = run_pair;
    sym_next.zeros_left_second = zeros_after_run;
    sym_next.run_second = run_second;
    sym_next.level_code = level_code;
    sym_next.suffix_length = suffix_length;
    sym_next.level_threshold = LevelCodeW'(15) << suffix_length;
    sym_next.suffix_mask = (LevelCodeW'(1) << suffix_length) - 1'b1;
    phase_next = phase;
    index_next = index;
    suffix_length_next = suffix_length;
    zeros_left_next = zeros_left;
    item_done = 1'b0;
    case (phase)
      PH_FIRST: begin
        case (item.kind)
          ITEM_HEAD: begin
            sym_next.kind = SYM_UE;
            sym_next.value = (MvW + 1)'(mb_type_coded);
            index_next = '0;
            case (head.kind)
              MB_I4:   phase_next = PH_PRED;
              MB_I16:  phase_next = PH_CHROMA;
              MB_P_L0: phase_next = PH_MVD_X;
              default: begin
                item_done  = 1'b1;
                phase_next = PH_FIRST;
              end
            endcase
            if (head.kind == MB_P_SKIP) begin
              sym_next.kind = SYM_END;
              sym_next.desc.rec = head.rec;
              sym_next.desc.kind = head.kind;
              sym_next.desc.i4_bottom = head.i4_bottom;
            end
          end
          ITEM_PCM: begin
            sym_next.kind = SYM_RAW;
            sym_next.raw = item.pcm;
            sym_next.raw_len = LenW'(CodeW);
            sym_next.align = item.pcm_first;
            if (item.mb_last) begin
              phase_next = PH_END;
            end else begin
              item_done = 1'b1;
            end
          end
          default: begin
            sym_next.kind = SYM_TOKEN;
            index_next = 4'(block.trailing_ones);
            suffix_length_next = ((block.total_coeff > CountW'(10)) && (block.trailing_ones != 2'd3))
                ? 3'd1 : 3'd0;
            if (block.total_coeff == '0) begin
              phase_next = after_block;
            end else if (block.total_coeff > CountW'(block.trailing_ones)) begin
              phase_next = PH_LEVEL;
            end else begin
              phase_next = after_levels;
            end
            item_done = (phase_next == PH_FIRST);
          end
        endcase
      end

      // Intra4x4 prediction modes
      PH_PRED: begin
        sym_next.kind = SYM_RAW;
        if (head.i4_prev_flag[index]) begin
          sym_next.raw = CodeW'(1);
          sym_next.raw_len = LenW'(1);
        end else begin
          sym_next.raw = CodeW'(head.i4_rem_mode[index]);
          sym_next.raw_len = LenW'(4);
        end
        index_next = index + 1'b1;
        if (index == 4'd15) begin
          phase_next = PH_CHROMA;
        end
      end

      PH_CHROMA: begin
        sym_next.kind = SYM_UE;
        sym_next.value = (MvW + 1)'(head.chroma_mode);
        phase_next = (head.kind == MB_I16) ? PH_QP : PH_CBP;
      end

      PH_MVD_X: begin
        sym_next.kind = SYM_SE;
        sym_next.value = (MvW + 1)'(head.mvd_x);
        phase_next = PH_MVD_Y;
      end

      PH_MVD_Y: begin
        sym_next.kind = SYM_SE;
        sym_next.value = (MvW + 1)'(head.mvd_y);
        phase_next = PH_CBP;
      end

      PH_CBP: begin
        sym_next.kind  = SYM_UE;
        sym_next.value = (MvW + 1)'(cbp_code);
        if (has_residual) begin
          phase_next = PH_QP;
        end else begin
          phase_next = item.mb_last ? PH_END : PH_FIRST;
          item_done  = !item.mb_last;
        end
      end

      PH_QP: begin
        sym_next.kind = SYM_SE;
        sym_next.value = (MvW + 1)'(head.qp_delta);
        phase_next = item.mb_last ? PH_END : PH_FIRST;
        item_done = !item.mb_last;
      end

      // levels after the trailing ones
      PH_LEVEL: begin
        sym_next.kind = SYM_LEVEL;
        suffix_length_next = suffix_after;
        if ((level_mag > suffix_limit) && (suffix_after < MaxSuffixLength)) begin
          suffix_length_next = suffix_after + 1'b1;
        end
        index_next = index + 1'b1;
        if (index_plus == block.total_coeff) begin
          phase_next = after_levels;
          item_done  = (after_levels == PH_FIRST);
        end
      end

      PH_TOTAL_ZEROS: begin
        sym_next.kind = SYM_TOTAL_ZEROS;
        index_next = '0;
        zeros_left_next = RunW'(block.total_zeros);
        if ((block.total_zeros != '0) && (block.total_coeff > CountW'(1))) begin
          phase_next = PH_RUN;
        end else begin
          phase_next = after_block;
          item_done  = !item.mb_last;
        end
      end

      PH_RUN: begin
        sym_next.kind = SYM_RUN;
        if (run_pair) begin
          index_next = 4'(index_plus_two);
          zeros_left_next = zeros_after_second;
        end else begin
          index_next = 4'(index_plus);
          zeros_left_next = zeros_after_run;
        end
        if (!run_pair || (index_plus_two == block.total_coeff - 1'b1)
            || (zeros_after_second == '0)) begin
          phase_next = after_block;
          item_done  = !item.mb_last;
        end
      end

      default: begin
        sym_next.kind = SYM_END;
        phase_next = PH_FIRST;
        item_done = 1'b1;
      end
    endcase
  end

  // one element per step
  assign out_load = !sym_valid || sym_ready;
  assign step = item_valid && out_load;
  assign item_ready = step && item_done;

  // the header kind and record are held until the MB's end symbol
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= PH_FIRST;
      index <= '0;
      suffix_length <= '0;
      zeros_left <= '0;
      sym_valid <= 1'b0;
      mb_kind <= MB_P_SKIP;
    end else begin
      if (out_load) begin
        sym_valid <= item_valid;
      end
      if (step) begin
        phase <= phase_next;
        index <= index_next;
        suffix_length <= suffix_length_next;
        zeros_left <= zeros_left_next;
        if ((phase == PH_FIRST) && (item.kind == ITEM_HEAD)) begin
          mb_kind <= head.kind;
        end
      end
    end
  end

  // The level and the two runs of the next step are fetched a step ahead, so
  // that the finish test of an item does not pass the index multiplexers.
  // PH_LEVEL is entered only from PH_FIRST and PH_RUN only from
  // PH_TOTAL_ZEROS, each on the same item, so two candidates cover each.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_mag <= '0;
      level_sign <= 1'b0;
      run_now <= '0;
      run_second <= '0;
    end else if (step) begin
      if (phase == PH_LEVEL) begin
        level_mag  <= block.mag[4'(index+4'd1)];
        level_sign <= block.sign[4'(index+4'd1)];
      end else begin
        level_mag  <= block.mag[4'(block.trailing_ones)];
        level_sign <= block.sign[4'(block.trailing_ones)];
      end
      if (phase != PH_RUN) begin
        run_now <= block.run[0];
        run_second <= block.run[1];
      end else if (run_pair) begin
        run_now <= block.run[4'(index+4'd2)];
        run_second <= block.run[4'(index+4'd3)];
      end else begin
        run_now <= block.run[4'(index+4'd1)];
        run_second <= block.run[4'(index+4'd2)];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      sym <= sym_next;
      if ((phase == PH_FIRST) && (item.kind == ITEM_HEAD)) begin
        mb_rec <= head.rec;
        mb_i4_bottom <= head.i4_bottom;
      end
    end
  end

endmodule
