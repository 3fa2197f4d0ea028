module gv_cavlc_scan
  import gv_pkg::*;
  import gv_cavlc_pkg::*;
#(
    parameter  int unsigned ItemSlots  = 3,
    localparam int unsigned ItemCountW = $clog2(ItemSlots + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
           gv_mbsyn_if.dst                  syn_in,
    output logic                            push,
    output item_t                           push_item,
    input  logic           [ItemCountW-1:0] item_count
);

  localparam int unsigned PcmTc = 16;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SCAN,
    ST_DRAIN,
    ST_DONE
  } state_e;

  state_e state;
  gv_mb_syntax_t syn;
  logic is_pcm;
  logic mb_pcm;
  logic mb_i16;
  logic [NumBlocks-1:0] remaining;
  logic [PcmWordW-1:0] pcm_word;
  logic group_active;
  logic [BlockW-1:0] group_blk;
  logic [3:0] group_idx;
  logic [1:0] pending;

  // address issue
  logic [NumBlocks-1:0] block_mask;
  logic [BlockW-1:0] first_blk;
  logic [NumBlocks-1:0] remaining_after;
  logic more_groups;
  logic credit;
  logic can_start;
  logic issue;
  logic [BlockW-1:0] issue_blk;
  logic [3:0] issue_idx;
  logic [3:0] issue_lo;
  logic issue_last;
  logic issue_mb_last;
  logic start_mb;
  logic mb_no_groups;
  logic push_head;
  logic push_group;

  // data tags, one cycle behind the address
  logic tag_valid;
  logic tag_first;
  logic tag_last;
  logic tag_mb_last;
  logic [BlockW-1:0] tag_blk;
  logic tag_pcm_first;

  // the same tags and the level, one cycle later
  logic data_valid;
  logic data_first;
  logic data_last;
  logic data_mb_last;
  logic [BlockW-1:0] data_blk;
  logic data_pcm_first;
  token_sel_e data_token;
  logic signed [LevelW-1:0] data_level;

  // compaction state
  logic [CountW-1:0] count;
  logic [1:0] trailing;
  logic trailing_open;
  logic [CountW-1:0] zeros;
  logic [15:0] sign;
  logic [15:0][MagW-1:0] mag;
  logic [15:0][RunW-1:0] run;
  logic [23:0] pcm_shift;
  logic [15:0][TcW-1:0] tc_luma;
  logic [3:0][TcW-1:0] tc_cb;
  logic [3:0][TcW-1:0] tc_cr;

  logic signed [LevelW-1:0] level_in;
  logic level_nonzero;
  logic [MagW-1:0] level_mag;
  logic [CountW-1:0] count_base;
  logic [1:0] trailing_base;
  logic trailing_open_base;
  logic [CountW-1:0] zeros_base;
  logic [CountW-1:0] count_next;
  logic [1:0] trailing_next;
  logic trailing_open_next;
  logic [CountW-1:0] zeros_next;
  logic [15:0] sign_next;
  logic [15:0][MagW-1:0] mag_next;
  logic [15:0][RunW-1:0] run_next;
  logic [15:0][TcW-1:0] tc_luma_next;
  logic [3:0][TcW-1:0] tc_cb_next;
  logic [3:0][TcW-1:0] tc_cr_next;
  block_class_e data_class;
  token_sel_e tag_token;
  gv_tc_edge_t tc_edge;

  assign syn = syn_in.syn;
  assign is_pcm = (syn.kind == MB_I_PCM);

  function automatic block_class_e class_of(input logic [BlockW-1:0] blk, input logic i16);
    if (blk == BlockW'(BlkCbDc) || blk == BlockW'(BlkCrDc)) begin
      return BLOCK_CHROMA_DC;
    end else if (blk >= BlockW'(BlkCb0) || (i16 && blk != BlockW'(BlkLumaDc))) begin
      return BLOCK_AC;
    end
    return BLOCK_FULL;
  endfunction

  // blocks of this MB in coding order
  always_comb begin
    block_mask = '0;
    if (syn.kind != MB_P_SKIP && !is_pcm) begin
      block_mask[BlkLumaDc] = (syn.kind == MB_I16);
      for (int blk = 0; blk < 16; blk++) begin
        block_mask[BlkLuma0+blk] = syn.cbp_luma[blk>>2];
      end
      block_mask[BlkCbDc] = (syn.cbp_chroma != '0);
      block_mask[BlkCrDc] = (syn.cbp_chroma != '0);
      for (int blk = 0; blk < 8; blk++) begin
        block_mask[BlkCb0+blk] = syn.cbp_chroma[1];
      end
    end
  end

  always_comb begin
    first_blk = '0;
    for (int blk = NumBlocks - 1; blk >= 0; blk--) begin
      if (remaining[blk]) begin
        first_blk = BlockW'(blk);
      end
    end
  end

  assign more_groups = mb_pcm ? 1'b1 : (remaining != '0);
  assign credit = (32'(item_count) + 32'(pending)) < ItemSlots;
  assign can_start = (state == ST_SCAN) && !group_active && more_groups && credit;
  assign issue = (state == ST_SCAN) && (group_active || can_start);
  assign issue_blk = group_active ? group_blk : first_blk;

  always_comb begin
    if (mb_pcm) begin
      issue_idx = group_active ? group_idx : 4'd0;
      issue_lo  = 4'd3;
    end else begin
      if (group_active) begin
        issue_idx = group_idx;
      end else begin
        issue_idx = (class_of(first_blk, mb_i16) == BLOCK_CHROMA_DC) ? 4'd3 : 4'd15;
      end
      issue_lo = (class_of(issue_blk, mb_i16) == BLOCK_AC) ? 4'd1 : 4'd0;
    end
  end

  assign issue_last = (issue_idx == issue_lo);

  always_comb begin
    remaining_after = remaining;
    remaining_after[issue_blk] = 1'b0;
  end

  assign issue_mb_last = mb_pcm ? (pcm_word == PcmWordW'(PcmWords - 1)) : (remaining_after == '0);

  always_comb begin
    if (mb_pcm) begin
      syn_in.lvl_addr = {pcm_word, issue_idx[1:0]};
    end else begin
      syn_in.lvl_addr = {issue_blk, issue_idx};
    end
  end

  // MB start
  assign mb_no_groups = !is_pcm && (block_mask == '0);
  // the last push of the previous MB leaves the level stage in the cycle
  // after its ready, and the head push must not meet it
  assign start_mb = (state == ST_IDLE) && syn_in.valid && !data_valid
      && (item_count < ItemCountW'(ItemSlots));
  // ready and valid stay low in reset, whatever the state registers hold
  assign syn_in.ready = rst_n && ((state == ST_DONE) || (tag_valid && tag_last && tag_mb_last));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      remaining <= '0;
      pcm_word <= '0;
      group_active <= 1'b0;
      group_blk <= '0;
      group_idx <= '0;
      pending <= '0;
      mb_pcm <= 1'b0;
      mb_i16 <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start_mb) begin
            mb_pcm <= is_pcm;
            mb_i16 <= (syn.kind == MB_I16);
            remaining <= block_mask;
            pcm_word <= '0;
            state <= mb_no_groups ? ST_DONE : ST_SCAN;
          end
        end
        ST_SCAN: begin
          if (issue) begin
            group_blk <= issue_blk;
            if (issue_last) begin
              group_active <= 1'b0;
              remaining <= remaining_after;
              if (mb_pcm) begin
                pcm_word <= pcm_word + 1'b1;
              end
              if (issue_mb_last) begin
                state <= ST_DRAIN;
              end
            end else begin
              group_active <= 1'b1;
              group_idx <= mb_pcm ? issue_idx + 1'b1 : issue_idx - 1'b1;
            end
          end
        end
        default: begin
          state <= ST_IDLE;
        end
      endcase
      case ({
        can_start && issue, push_group
      })
        2'b10:   pending <= pending + 1'b1;
        2'b01:   pending <= pending - 1'b1;
        default: pending <= pending;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= 1'b0;
      tag_first <= 1'b0;
      tag_last <= 1'b0;
      tag_mb_last <= 1'b0;
      tag_blk <= '0;
      tag_pcm_first <= 1'b0;
    end else begin
      tag_valid <= issue;
      tag_first <= can_start;
      tag_last <= issue_last;
      tag_mb_last <= issue_last && issue_mb_last;
      tag_blk <= issue_blk;
      tag_pcm_first <= (pcm_word == '0);
    end
  end

  // The level is registered before compaction, because it comes from the
  // producer's RAM through a lane multiplexer. The nC of a block follows its
  // address by two cycles, and every block has at least four levels, so its
  // neighbors' counts are final when it is taken.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_valid <= 1'b0;
      data_first <= 1'b0;
      data_last <= 1'b0;
      data_mb_last <= 1'b0;
      data_blk <= '0;
      data_pcm_first <= 1'b0;
    end else begin
      data_valid <= tag_valid;
      data_first <= tag_first;
      data_last <= tag_last;
      data_mb_last <= tag_mb_last;
      data_blk <= tag_blk;
      data_pcm_first <= tag_pcm_first;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_valid) begin
      data_level <= level_in;
      data_token <= tag_token;
    end
  end

  // compaction of one block, highest scan index first
  assign level_in = signed'(syn_in.lvl_data);
  assign level_nonzero = (data_level != '0);
  assign level_mag = (data_level < 0) ? MagW'(-data_level) : MagW'(data_level);

  assign count_base = data_first ? '0 : count;
  assign trailing_base = data_first ? '0 : trailing;
  assign trailing_open_base = data_first ? 1'b1 : trailing_open;
  assign zeros_base = data_first ? '0 : zeros;

  always_comb begin
    count_next = count_base;
    trailing_next = trailing_base;
    trailing_open_next = trailing_open_base;
    zeros_next = zeros_base;
    sign_next = sign;
    mag_next = mag;
    run_next = run;
    if (level_nonzero) begin
      sign_next[count_base[3:0]] = (data_level < 0);
      mag_next[count_base[3:0]] = level_mag;
      run_next[count_base[3:0]] = '0;
      count_next = count_base + 1'b1;
      if (trailing_open_base && (level_mag == MagW'(1)) && (trailing_base != 2'd3)) begin
        trailing_next = trailing_base + 1'b1;
      end else begin
        trailing_open_next = 1'b0;
      end
    end else if (count_base != '0) begin
      run_next[count_base[3:0]-1'b1] = run[count_base[3:0]-1'b1] + 1'b1;
      zeros_next = zeros_base + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      trailing <= '0;
      trailing_open <= 1'b0;
      zeros <= '0;
    end else if (data_valid) begin
      count <= count_next;
      trailing <= trailing_next;
      trailing_open <= trailing_open_next;
      zeros <= zeros_next;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      sign <= sign_next;
      mag <= mag_next;
      run <= run_next;
      pcm_shift <= {pcm_shift[15:0], data_level[PcmSampleW-1:0]};
    end
  end

  // total_coeff of the finished blocks, for nC and the neighbor store
  always_comb begin
    tc_luma_next = tc_luma;
    tc_cb_next   = tc_cb;
    tc_cr_next   = tc_cr;
    if (data_blk >= BlockW'(BlkLuma0) && data_blk < BlockW'(BlkCbDc)) begin
      tc_luma_next[raster(4'(data_blk-BlockW'(BlkLuma0)))] = TcW'(count_next);
    end else if (data_blk >= BlockW'(BlkCb0) && data_blk < BlockW'(BlkCr0)) begin
      tc_cb_next[data_blk-BlockW'(BlkCb0)] = TcW'(count_next);
    end else if (data_blk >= BlockW'(BlkCr0)) begin
      tc_cr_next[data_blk-BlockW'(BlkCr0)] = TcW'(count_next);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tc_luma <= '0;
      tc_cb   <= '0;
      tc_cr   <= '0;
    end else if (start_mb) begin
      tc_luma <= '0;
      tc_cb   <= '0;
      tc_cr   <= '0;
    end else if (data_valid && data_last) begin
      tc_luma <= tc_luma_next;
      tc_cb   <= tc_cb_next;
      tc_cr   <= tc_cr_next;
    end
  end

  function automatic logic [3:0] raster(input logic [3:0] blk_idx);
    return {blk_idx[3], blk_idx[1], blk_idx[2], blk_idx[0]};
  endfunction

  always_comb begin
    for (int pos = 0; pos < 4; pos++) begin
      tc_edge.luma_bottom[pos] = tc_luma_next[12+pos];
      tc_edge.luma_right[pos]  = tc_luma_next[4*pos+3];
    end
    for (int pos = 0; pos < 2; pos++) begin
      tc_edge.cb_bottom[pos] = tc_cb_next[2+pos];
      tc_edge.cb_right[pos]  = tc_cb_next[2*pos+1];
      tc_edge.cr_bottom[pos] = tc_cr_next[2+pos];
      tc_edge.cr_right[pos]  = tc_cr_next[2*pos+1];
    end
  end

  gv_cavlc_nc u_nc (
      .clk        (clk),
      .blk        (tag_blk),
      .tc_luma    (tc_luma),
      .tc_cb      (tc_cb),
      .tc_cr      (tc_cr),
      .above_avail(syn.above_avail),
      .left_avail (syn.left_avail),
      .above_luma (syn.above_tc.luma_bottom),
      .above_cb   (syn.above_tc.cb_bottom),
      .above_cr   (syn.above_tc.cr_bottom),
      .left_luma  (syn.left_tc.luma_right),
      .left_cb    (syn.left_tc.cb_right),
      .left_cr    (syn.left_tc.cr_right),
      .token_sel  (tag_token)
  );

  assign data_class = class_of(data_blk, mb_i16);

  // item assembly
  assign push_head = start_mb;
  assign push_group = data_valid && data_last;
  assign push = push_head || push_group;

  always_comb begin
    push_item = '0;
    push_item.head.rec = syn.rec;
    push_item.head.kind = syn.kind;
    push_item.head.i16_mode = syn.i16_mode;
    push_item.head.i4_prev_flag = syn.i4_prev_flag;
    push_item.head.i4_rem_mode = syn.i4_rem_mode;
    push_item.head.i4_bottom = syn.i4_bottom;
    push_item.head.chroma_mode = syn.chroma_mode;
    push_item.head.mvd_x = syn.mvd_x;
    push_item.head.mvd_y = syn.mvd_y;
    push_item.head.cbp_luma = syn.cbp_luma;
    push_item.head.cbp_chroma = syn.cbp_chroma;
    push_item.head.qp_delta = syn.qp_delta;
    push_item.block.sign = sign_next;
    push_item.block.mag = mag_next;
    push_item.block.run = run_next;
    push_item.block.total_coeff = count_next;
    push_item.block.trailing_ones = trailing_next;
    push_item.block.total_zeros = zeros_next;
    push_item.block.block_class = data_class;
    push_item.block.token_sel = data_token;
    push_item.pcm = {pcm_shift, data_level[PcmSampleW-1:0]};
    push_item.pcm_first = data_pcm_first;
    if (push_head) begin
      push_item.kind = ITEM_HEAD;
      push_item.mb_last = mb_no_groups;
    end else begin
      push_item.kind = mb_pcm ? ITEM_PCM : ITEM_BLOCK;
      push_item.mb_last = data_mb_last;
      if (mb_pcm) begin
        push_item.tc = {16{TcW'(PcmTc)}};
      end else begin
        push_item.tc = tc_edge;
      end
    end
  end

endmodule
