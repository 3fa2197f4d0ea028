module tb_cavlc;
  import gv_pkg::*;
  import gv_tb_pkg::*;
  import gv_cavlc_syn_pkg::*;

  localparam int InfoNbits = 0;
  localparam int InfoMbBits = 2;
  localparam int ClockHalf = 5;
  localparam int StallLimit = 20000;
  localparam int MvdMax = 2047;
  localparam int MvdMin = -2048;
  localparam int DenseMbs = 40;
  localparam int CoeffsPerMb = 384;

  import "DPI-C" function int gv_cavlc_compare(
    input int syn[SynSize],
    input int lvl[LevelCount],
    input int bits[MaxBits],
    input int nbits,
    input int tc_seen[TcSize]
  );
  import "DPI-C" function int gv_cavlc_table_check();
  import "DPI-C" function void gv_cavlc_cov_reset();
  import "DPI-C" function void gv_cavlc_cov_report();

  class mb_item;
    int number;
    int syn[SynSize];
    int lvl[LevelCount];
    int bits[MaxBits];
    int nbits;
    int tc[TcSize];
    int align_pos;
    int mb_bits;
    gv_mb_rec_t rec;
    logic [3:0][3:0] i4_bottom;
  endclass

  logic clk;
  logic rst_n;

  gv_mbsyn_if syn_if ();
  gv_bits_if bits_if ();

  gv_cavlc u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .syn_in(syn_if.dst),
      .bits_out(bits_if.src)
  );

  int seed;
  int mb_target;
  int errors;
  int cycle;
  int last_progress;

  // testbench counters
  int mbs_sent;
  int mbs_checked;
  int mbs_dropped;
  int chunks;
  int stall_cycles;
  int garbage_mbs;
  int resets;
  int syn_accepts;
  int accepts_since_reset;
  int checked_since_reset;
  int max_mb_bits;
  int max_chunks;

  mb_item expected[$];

  // producer and output controls
  int ready_percent;
  bit dense_mode;
  bit hold_output;
  int stalled_resets;

  initial begin
    clk = 1'b0;
    forever #ClockHalf clk = ~clk;
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // level buffer, answered one cycle after the address
  logic signed [LevelW-1:0] level_buffer[LevelCount];

  always_ff @(posedge clk) begin
    if (int'(syn_if.lvl_addr) < LevelCount) syn_if.lvl_data <= level_buffer[syn_if.lvl_addr];
    else syn_if.lvl_data <= LevelW'($urandom);
  end

  // level generation
  function automatic int gen_magnitude(int style);
    int pick;
    pick = urange(0, 99);
    case (style)
      0: return pick < 75 ? 1 : urange(2, 3);
      1:
      if (pick < 40) return 1;
      else if (pick < 70) return urange(2, 15);
      else if (pick < 90) return urange(16, 200);
      else return urange(201, LevelClamp);
      2: return pick < 25 ? LevelClamp : urange(1, LevelClamp);
      default: return pick < 50 ? LevelClamp : urange(LevelClamp - 40, LevelClamp);
    endcase
  endfunction

  function automatic int gen_level(int style);
    int magnitude;
    magnitude = gen_magnitude(style);
    return chance(50) ? -magnitude : magnitude;
  endfunction

  // places a chosen number of levels at random scan positions first..first+size-1 of a block
  function automatic void gen_block(inout int lvl[LevelCount], input int block, input int first,
                                    input int size, input int style, input int fill);
    int count;
    int positions[16];
    int swap;
    int other;
    case (fill)
      0: count = urange(0, 3);
      1: count = urange(0, size);
      2: count = urange(size / 2, size);
      default: count = size;
    endcase
    for (int i = 0; i < size; i++) begin
      positions[i] = first + i;
      lvl[block*16+first+i] = 0;
    end
    // a contiguous run reaches every total_zeros value, scattered levels every run_before
    if (chance(30)) begin
      other = urange(0, size - count);
      for (int i = 0; i < count; i++) lvl[block*16+first+other+i] = gen_level(style);
      return;
    end
    for (int i = size - 1; i > 0; i--) begin
      other = urange(0, i);
      swap = positions[i];
      positions[i] = positions[other];
      positions[other] = swap;
    end
    for (int i = 0; i < count; i++) lvl[block*16+positions[i]] = gen_level(style);
  endfunction

  // levels outside the coded blocks and positions are stray values when garbage is set
  function automatic void gen_levels(input int syn[SynSize], output int lvl[LevelCount],
                                     input bit garbage);
    int kind;
    int style;
    int fill;
    int pick;
    kind = syn[SynKind];
    for (int i = 0; i < LevelCount; i++) lvl[i] = garbage ? gen_level(1) : 0;
    if (kind == MB_I_PCM) begin
      for (int i = 0; i < PcmSamples; i++) lvl[i] = chance(10) ? 0 : urange(0, 255);
      return;
    end
    if (kind == MB_P_SKIP) return;
    pick  = urange(0, 99);
    style = pick < 40 ? 0 : pick < 70 ? 1 : pick < 90 ? 2 : 3;
    pick  = urange(0, 99);
    fill  = pick < 35 ? 0 : pick < 70 ? 1 : pick < 85 ? 2 : 3;
    if (dense_mode) begin
      style = 0;
      fill  = 3;
    end
    if (kind == MB_I16) gen_block(lvl, BlkLumaDc, 0, 16, style, fill);
    for (int b = 0; b < 16; b++) begin
      if (syn[SynCbpLuma][b/4]) begin
        if (kind == MB_I16) gen_block(lvl, BlkLuma0 + b, 1, 15, style, fill);
        else gen_block(lvl, BlkLuma0 + b, 0, 16, style, fill);
      end
    end
    if (syn[SynCbpChroma] != 0) begin
      gen_block(lvl, BlkCbDc, 0, 4, style, fill);
      gen_block(lvl, BlkCrDc, 0, 4, style, fill);
    end
    if (syn[SynCbpChroma] == 2) begin
      for (int b = BlkCb0; b < BlkCr0 + 4; b++) gen_block(lvl, b, 1, 15, style, fill);
    end
  endfunction

  // syntax generation; fields that the MB does not code get random values
  function automatic void gen_syntax(output int syn[SynSize]);
    int pick;
    int kind;
    pick = urange(0, 99);
    if (pick < 10) kind = MB_P_SKIP;
    else if (pick < 38) kind = MB_P_L0;
    else if (pick < 60) kind = MB_I16;
    else if (pick < 90) kind = MB_I4;
    else kind = MB_I_PCM;
    syn[SynKind] = kind;
    syn[SynSliceI] = (kind == MB_P_SKIP || kind == MB_P_L0) ? 0 : int'(chance(50));
    syn[SynI16Mode] = urange(0, 3);
    syn[SynChromaMode] = urange(0, 3);
    for (int axis = 0; axis < 2; axis++) begin
      pick = urange(0, 99);
      if (pick < 10) syn[SynMvdX+axis] = MvdMin;
      else if (pick < 20) syn[SynMvdX+axis] = MvdMax;
      else if (pick < 60) syn[SynMvdX+axis] = urange(-8, 8);
      else syn[SynMvdX+axis] = urange(MvdMin, MvdMax);
    end
    if (dense_mode) begin
      kind = chance(50) ? MB_P_L0 : MB_I4;
      syn[SynKind] = kind;
      syn[SynSliceI] = 0;
    end
    syn[SynCbpLuma]   = kind == MB_I16 ? (chance(50) ? 15 : 0) : urange(0, 15);
    syn[SynCbpChroma] = urange(0, 2);
    if (dense_mode) begin
      syn[SynCbpLuma]   = 15;
      syn[SynCbpChroma] = 2;
    end
    pick = urange(0, 99);
    if (pick < 10) syn[SynQpDelta] = -26;
    else if (pick < 20) syn[SynQpDelta] = 25;
    else syn[SynQpDelta] = urange(-26, 25);
    syn[SynAboveAvail] = int'(chance(70));
    syn[SynLeftAvail]  = int'(chance(70));
    for (int b = 0; b < 16; b++) begin
      syn[SynI4Prev+b] = int'(chance(50));
      syn[SynI4Rem+b]  = urange(0, 7);
    end
    for (int i = 0; i < 8; i++) begin
      syn[SynAboveTc+i] = chance(20) ? 16 : urange(0, 16);
      syn[SynLeftTc+i]  = chance(20) ? 0 : urange(0, 16);
    end
  endfunction

  function automatic gv_tc_edge_t random_edge();
    gv_tc_edge_t edge_tc;
    for (int i = 0; i < 4; i++) begin
      edge_tc.luma_bottom[i] = TcW'(urange(0, 16));
      edge_tc.luma_right[i]  = TcW'(urange(0, 16));
    end
    for (int i = 0; i < 2; i++) begin
      edge_tc.cb_bottom[i] = TcW'(urange(0, 16));
      edge_tc.cb_right[i]  = TcW'(urange(0, 16));
      edge_tc.cr_bottom[i] = TcW'(urange(0, 16));
      edge_tc.cr_right[i]  = TcW'(urange(0, 16));
    end
    return edge_tc;
  endfunction

  function automatic gv_mb_rec_t random_rec(bit slice_i, bit pcm, bit skip);
    gv_mb_rec_t rec;
    rec = gv_mb_rec_t'({$urandom, $urandom, $urandom});
    rec.pic_type = slice_i ? PIC_IDR : (skip && chance(50) ? PIC_P_SKIP : PIC_P);
    rec.force_pcm = pcm;
    rec.filler = 1'b0;
    return rec;
  endfunction

  function automatic gv_mb_syntax_t to_struct(input int syn[SynSize], input gv_mb_rec_t rec);
    gv_mb_syntax_t value;
    value.i4_bottom = 16'($urandom);
    value.above_tc  = random_edge();
    value.left_tc   = random_edge();
    return syntax_fields(value, syn, rec);
  endfunction

  function automatic gv_mb_syntax_t random_syntax();
    gv_mb_syntax_t value;
    int words[SynSize];
    gen_syntax(words);
    value = to_struct(words, random_rec(1'b0, 1'b0, 1'b0));
    return value;
  endfunction

  // producer

  task automatic send_mb(input int number);
    mb_item item;
    int info[InfoSize];
    int gap;
    bit garbage;
    item = new();
    item.number = number;
    gen_syntax(item.syn);
    garbage = chance(30) && !dense_mode;
    if (garbage) garbage_mbs++;
    gen_levels(item.syn, item.lvl, garbage);
    item.rec = random_rec(item.syn[SynSliceI][0], item.syn[SynKind] == MB_I_PCM,
                          item.syn[SynKind] == MB_P_SKIP);
    item.i4_bottom = 16'($urandom);
    item.nbits = gv_cavlc_write(item.syn, item.lvl, item.bits, item.tc, info);
    item.align_pos = info[InfoAlignPos];
    item.mb_bits = info[InfoMbBits];
    if (item.nbits < 0) fail($sformatf("model rejected MB %0d", number));
    if (item.mb_bits > max_mb_bits) max_mb_bits = item.mb_bits;

    for (int i = 0; i < LevelCount; i++) level_buffer[i] <= LevelW'(item.lvl[i]);
    syn_if.syn <= to_struct(item.syn, item.rec);
    syn_if.syn.i4_bottom <= item.i4_bottom;
    syn_if.valid <= 1'b1;
    expected.push_back(item);
    mbs_sent++;

    do @(posedge clk); while (!(syn_if.valid && syn_if.ready) && rst_n);

    // a released buffer is scrambled, so a late read returns wrong levels
    gap = chance(50) || dense_mode ? 0 : urange(1, 4);
    if (gap > 0) begin
      syn_if.valid <= 1'b0;
      syn_if.syn   <= random_syntax();
      for (int i = 0; i < LevelCount; i++) level_buffer[i] <= LevelW'($urandom);
      repeat (gap) @(posedge clk);
    end
  endtask

  // the queue is cleared here rather than in the monitor, which races with the first MB after reset
  task automatic apply_reset(input int length);
    rst_n <= 1'b0;
    syn_if.valid <= 1'b0;
    repeat (length) @(posedge clk);
    mbs_dropped += expected.size();
    expected.delete();
    accepts_since_reset = 0;
    checked_since_reset = 0;
    clear_mb();
    rst_n <= 1'b1;
  endtask

  // backpressure on the chunk output
  always @(posedge clk) begin
    if (cycle % 512 == 0) begin
      case (urange(
          0, 3
      ))
        0: ready_percent <= 100;
        1: ready_percent <= 80;
        2: ready_percent <= 40;
        default: ready_percent <= 10;
      endcase
    end
    bits_if.ready <= !hold_output && (dense_mode || chance(ready_percent));
  end

  // monitor
  int got_bits[MaxBits];
  int got_count;
  int got_chunks;
  int align_seen;
  int align_offset;
  logic first_chunk;
  logic held_valid;
  logic [31:0] held_bits;
  logic [5:0] held_len;
  logic held_align;
  logic held_last;
  gv_mb_rec_t held_rec;
  mb_kind_e held_kind;
  logic [MbBitsW-1:0] held_mb_bits;
  gv_tc_edge_t held_tc;
  gv_mb_rec_t first_rec;
  logic [3:0][3:0] first_i4_bottom;
  mb_kind_e first_kind;
  logic [MbBitsW-1:0] first_mb_bits;
  gv_tc_edge_t first_tc;
  int reset_cycles;

  function automatic void clear_mb();
    got_count = 0;
    got_chunks = 0;
    align_seen = 0;
    align_offset = -1;
    first_chunk = 1'b1;
  endfunction

  function automatic void tc_to_ints(input gv_tc_edge_t tc, output int words[TcSize]);
    for (int i = 0; i < 4; i++) begin
      words[i]   = int'(tc.luma_bottom[i]);
      words[4+i] = int'(tc.luma_right[i]);
    end
    for (int i = 0; i < 2; i++) begin
      words[8+i]  = int'(tc.cb_bottom[i]);
      words[10+i] = int'(tc.cb_right[i]);
      words[12+i] = int'(tc.cr_bottom[i]);
      words[14+i] = int'(tc.cr_right[i]);
    end
  endfunction

  function automatic void finish_mb();
    mb_item item;
    int seen_tc[TcSize];
    int mismatches;
    if (expected.size() == 0) begin
      fail("an MB was emitted that was never presented");
      return;
    end
    item = expected.pop_front();
    mbs_checked++;
    if (got_chunks > max_chunks) max_chunks = got_chunks;
    checked_since_reset++;
    if (accepts_since_reset < checked_since_reset)
      fail($sformatf("MB %0d ended before its ready handshake", item.number));

    if (first_kind != mb_kind_e'(item.syn[SynKind]))
      fail($sformatf("MB %0d mb_kind %0d, expected %0d", item.number, first_kind, item.syn[SynKind]
           ));
    if (first_i4_bottom != item.i4_bottom)
      fail($sformatf(
           "MB %0d i4_bottom %h, expected %h", item.number, first_i4_bottom, item.i4_bottom));
    if (first_rec != item.rec)
      fail($sformatf("MB %0d rec differs from the presented one", item.number));
    if (int'(first_mb_bits) != item.mb_bits)
      fail($sformatf("MB %0d mb_bits %0d, expected %0d", item.number, first_mb_bits, item.mb_bits));
    tc_to_ints(first_tc, seen_tc);
    for (int i = 0; i < TcSize; i++)
    if (seen_tc[i] != item.tc[i])
      fail($sformatf("MB %0d tc[%0d] %0d, expected %0d", item.number, i, seen_tc[i], item.tc[i]));

    if (got_count != item.nbits) begin
      fail($sformatf(
           "MB %0d (kind %0d) carries %0d bits, expected %0d",
           item.number,
           item.syn[SynKind],
           got_count,
           item.nbits
           ));
    end else begin
      for (int i = 0; i < got_count; i++) begin
        if (got_bits[i] != item.bits[i]) begin
          fail($sformatf(
               "MB %0d (kind %0d) first differs at bit %0d of %0d",
               item.number,
               item.syn[SynKind],
               i,
               got_count
               ));
          break;
        end
      end
    end
    if (item.align_pos >= 0 && (align_seen != 1 || align_offset != item.align_pos))
      fail($sformatf(
           "MB %0d alignment requested %0d times at bit %0d, expected once at %0d",
           item.number,
           align_seen,
           align_offset,
           item.align_pos
           ));
    if (item.align_pos < 0 && align_seen != 0)
      fail($sformatf("MB %0d requests alignment", item.number));

    // decode what the coder emitted and compare it with the presented MB
    if (got_count <= MaxBits) begin
      mismatches = gv_cavlc_compare(item.syn, item.lvl, got_bits, got_count, seen_tc);
      if (mismatches != 0)
        fail($sformatf("MB %0d decodes with %0d mismatches", item.number, mismatches));
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      reset_cycles++;
      if (reset_cycles > 1 && (bits_if.valid === 1'b1 || syn_if.ready === 1'b1))
        fail("valid or ready asserted during reset");
      held_valid = 1'b0;
      last_progress = cycle;
    end else begin
      reset_cycles = 0;
      if (syn_if.valid && syn_if.ready) begin
        syn_accepts++;
        accepts_since_reset++;
        last_progress = cycle;
      end

      // held chunk must not change before it is taken
      if (held_valid) begin
        if (bits_if.valid !== 1'b1) fail("chunk withdrawn before ready");
        else if (bits_if.bits != held_bits || bits_if.len != held_len ||
                 bits_if.align != held_align || bits_if.mb_last != held_last)
          fail("chunk changed before ready");
        else if (bits_if.rec != held_rec || bits_if.mb_kind != held_kind ||
                 bits_if.mb_bits != held_mb_bits || bits_if.tc != held_tc)
          fail("rec, mb_kind, mb_bits or tc changed before ready");
      end
      held_valid = bits_if.valid && !bits_if.ready;
      held_bits = bits_if.bits;
      held_len = bits_if.len;
      held_align = bits_if.align;
      held_last = bits_if.mb_last;
      held_rec = bits_if.rec;
      held_kind = bits_if.mb_kind;
      held_mb_bits = bits_if.mb_bits;
      held_tc = bits_if.tc;
      if (bits_if.valid && !bits_if.ready) stall_cycles++;

      if (bits_if.valid && bits_if.ready) begin
        chunks++;
        got_chunks++;
        last_progress = cycle;
        if (first_chunk) begin
          first_rec = bits_if.rec;
          first_kind = bits_if.mb_kind;
          first_mb_bits = bits_if.mb_bits;
          first_tc = bits_if.tc;
          first_i4_bottom = bits_if.i4_bottom;
          first_chunk = 1'b0;
        end else if (bits_if.rec != first_rec || bits_if.mb_kind != first_kind ||
                     bits_if.mb_bits != first_mb_bits || bits_if.tc != first_tc ||
                     bits_if.i4_bottom != first_i4_bottom) begin
          fail("rec, mb_kind, mb_bits, tc or i4_bottom changed within an MB");
        end
        if (bits_if.len > 32) fail($sformatf("chunk length %0d", bits_if.len));
        if (bits_if.len == 0 && !(bits_if.mb_last && got_chunks == 1 &&
                                  bits_if.mb_kind == MB_P_SKIP))
          fail("empty chunk outside a P_Skip MB");
        if (bits_if.mb_kind == MB_P_SKIP && !(bits_if.len == 0 && bits_if.mb_last))
          fail("P_Skip MB is not one empty chunk");
        if (bits_if.align) begin
          align_seen++;
          align_offset = got_count;
        end
        for (int i = int'(bits_if.len) - 1; i >= 0; i--) begin
          if (got_count < MaxBits) got_bits[got_count] = int'(bits_if.bits[i]);
          got_count++;
        end
        if (bits_if.mb_last) begin
          finish_mb();
          clear_mb();
        end
      end
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (rst_n && cycle - last_progress > StallLimit) begin
      $display("ERROR: no progress for %0d cycles at cycle %0d (%0d MBs sent, %0d checked)",
               StallLimit, cycle, mbs_sent, mbs_checked);
      gv_tb_pkg::end_run(errors + 1);
    end
  end

  initial begin
    int reset_at;
    int dense_start;
    int dense_cycles;
    int stall_reset_at;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mbs=%d", mb_target)) mb_target = 3000;
    void'($urandom(seed));
    $display("tb_cavlc: seed %0d, %0d MBs", seed, mb_target);

    errors = 0;
    cycle = 0;
    last_progress = 0;
    ready_percent = 100;
    hold_output = 1'b0;
    syn_if.valid = 1'b0;
    syn_if.syn = random_syntax();
    bits_if.ready = 1'b0;
    for (int i = 0; i < LevelCount; i++) level_buffer[i] = '0;
    clear_mb();
    gv_cavlc_cov_reset();
    if (gv_cavlc_table_check() != 0) fail("model tables are inconsistent");

    rst_n = 1'b0;
    apply_reset(5);

    // two resets in mid-traffic, each followed by an MB in the first cycle after it. The first
    // is one cycle long and lands while a chunk waits for ready.
    stall_reset_at = urange(mb_target / 5, mb_target / 3);
    reset_at = urange(mb_target / 2, 2 * mb_target / 3);
    for (int number = 0; number < mb_target; number++) begin
      send_mb(number);
      if (number == stall_reset_at) begin
        syn_if.valid <= 1'b0;
        hold_output = 1'b1;
        for (int wait_cycles = 0; wait_cycles < 200 && bits_if.valid !== 1'b1; wait_cycles++)
        @(posedge clk);
        if (bits_if.valid === 1'b1) stalled_resets++;
        $display("tb_cavlc: one-cycle reset at cycle %0d", cycle);
        apply_reset(1);
        hold_output = 1'b0;
        resets++;
      end
      if (number == reset_at) begin
        syn_if.valid <= 1'b0;
        repeat (urange(0, 60)) @(posedge clk);
        $display("tb_cavlc: reset at cycle %0d", cycle);
        apply_reset(urange(1, 4));
        resets++;
      end
    end

    syn_if.valid <= 1'b0;
    while (expected.size() != 0 && cycle - last_progress <= StallLimit) @(posedge clk);
    repeat (10) @(posedge clk);
    if (bits_if.valid === 1'b1) fail("chunk presented after the last MB");

    // throughput on MBs whose 384 coefficients are all small and nonzero, without backpressure
    dense_mode = 1'b1;
    repeat (2) @(posedge clk);
    dense_start = cycle;
    for (int number = 0; number < DenseMbs; number++) send_mb(mb_target + number);
    syn_if.valid <= 1'b0;
    while (expected.size() != 0 && cycle - last_progress <= StallLimit) @(posedge clk);
    dense_cycles = cycle - dense_start;
    $display("tb_cavlc: %0d dense MBs in %0d cycles, %0.2f cycles per coefficient", DenseMbs,
             dense_cycles, real'(dense_cycles) / real'(DenseMbs * CoeffsPerMb));
    repeat (10) @(posedge clk);

    $display("tb_cavlc: %0d MBs sent, %0d checked, %0d dropped by reset, %0d chunks", mbs_sent,
             mbs_checked, mbs_dropped, chunks);
    $display(
        "tb_cavlc: %0d stalled chunk cycles, %0d MBs with stray levels, %0d resets (%0d with a chunk waiting)",
        stall_cycles, garbage_mbs, resets, stalled_resets);
    $display("tb_cavlc: largest MB %0d bits, most chunks in an MB %0d, %0d cycles", max_mb_bits,
             max_chunks, cycle);
    gv_cavlc_cov_report();
    if (mbs_checked + mbs_dropped != mbs_sent) fail("not every MB was checked");
    errors += gv_chk_pkg::failures;
    gv_tb_pkg::end_run(errors);
  end

endmodule
