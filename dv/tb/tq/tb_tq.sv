module tb_tq;
  import gv_pkg::*;
  import gv_tq_pkg::*;

  import "DPI-C" function void gv_ref_fwd4x4(
    input  int res16 [16],
    output int coef16[16]
  );
  import "DPI-C" function void gv_ref_quant4x4(
    input  int coef16 [16],
    input  int qp,
    input  int intra,
    input  int ac_only,
    output int level16[16]
  );
  import "DPI-C" function void gv_ref_luma_dc(
    input  int dc16   [16],
    input  int qp,
    output int level16[16],
    output int dcrec16[16]
  );
  import "DPI-C" function void gv_ref_chroma_dc(
    input  int dc4   [4],
    input  int qpc,
    input  int intra,
    output int level4[4],
    output int dcrec4[4]
  );
  import "DPI-C" function void gv_ref_dequant_idct4x4(
    input  int level16[16],
    input  int qp,
    input  int use_dc,
    input  int dc,
    output int res16  [16]
  );
  import "DPI-C" function int gv_ref_chroma_qp(input int qp);
  import "DPI-C" function void gv_ref_recon4x4(
    input  int pred16 [16],
    input  int res16  [16],
    output int recon16[16]
  );

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned MaxBypassLatency = 16;
  localparam int unsigned RecIds = 24;

  typedef enum int {
    MB_INTRA4,
    MB_INTER,
    MB_INTRA16
  } mb_mode_e;

  typedef enum int {
    CONTENT_SMALL,
    CONTENT_FULL,
    CONTENT_PLUS,
    CONTENT_MINUS,
    CONTENT_CHECKER,
    CONTENT_FLAT
  } content_e;

  typedef struct packed {
    logic [BlkNumW-1:0]           blk;
    logic [Lanes-1:0][LevelW-1:0] level;
  } lvl_exp_t;

  typedef struct packed {
    logic [4:0]                 id;
    logic [Lanes-1:0][PixW-1:0] pix;
  } rec_exp_t;

  logic        clk;
  logic        rst_n;
  logic        in_valid;
  logic        in_ready;
  gv_tq_blk_t  in_blk;
  logic        lvl_valid;
  gv_tq_lvl_t  lvl;
  logic        rec_valid;
  gv_tq_rec_t  rec;
  logic        cbp_valid;
  gv_tq_cbp_t  cbp;
  logic        idle;

  int unsigned seed;
  int          errors;
  longint      cycle;
  bit          stop_stim;
  logic        taken;

  lvl_exp_t    lvl_q              [     $];
  rec_exp_t    rec_q              [     $];
  gv_tq_cbp_t  cbp_q              [     $];
  longint      accept_cycle       [RecIds];
  int unsigned max_bypass_latency;
  int unsigned lvl_seen;
  int unsigned rec_seen;
  int unsigned clamp_seen;

  gv_tq dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_blk   (in_blk),
      .lvl_valid(lvl_valid),
      .lvl      (lvl),
      .rec_valid(rec_valid),
      .rec      (rec),
      .cbp_valid(cbp_valid),
      .cbp      (cbp),
      .idle     (idle)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      errors++;
      finish_test();
    end
  end

  function automatic void report(input string text);
    $display("ERROR: %s (cycle %0d)", text, cycle);
    errors++;
  endfunction

  function automatic int rec_id(input tq_kind_e kind, input logic [3:0] idx);
    unique case (kind)
      TQ_CB:   return 16 + int'(idx[1:0]);
      TQ_CR:   return 20 + int'(idx[1:0]);
      default: return int'(idx);
    endcase
  endfunction

  always @(posedge clk) begin
    taken <= in_valid && in_ready;
  end

  // output monitors
  always @(posedge clk) begin
    if (rst_n && lvl_valid) begin
      int found;
      found = -1;
      lvl_seen++;
      foreach (lvl_q[index]) begin
        if (found < 0 && lvl_q[index].blk == lvl.blk) begin
          found = index;
        end
      end
      if (found < 0) begin
        report($sformatf("unexpected level block %0d", lvl.blk));
      end else begin
        int count;
        count = 0;
        for (int index = 0; index < Lanes; index++) begin
          if (lvl_q[found].level[index] != '0) begin
            count++;
          end
          if ($signed(
                  lvl_q[found].level[index]
              ) == LevelClamp || $signed(
                  lvl_q[found].level[index]
              ) == -LevelClamp) begin
            clamp_seen++;
          end
        end
        if (lvl.level != lvl_q[found].level) begin
          report($sformatf("level block %0d differs", lvl.blk));
          for (int index = 0; index < Lanes; index++) begin
            $display("  [%0d] got %0d exp %0d", index, $signed(lvl.level[index]),
                     $signed(lvl_q[found].level[index]));
          end
        end
        if (int'(lvl.total) != count || lvl.nz != (count != 0)) begin
          report($sformatf(
                 "level block %0d total %0d nz %0d, expected %0d", lvl.blk, lvl.total, lvl.nz, count
                 ));
        end
        lvl_q.delete(found);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rec_valid) begin
      int found;
      int id;
      found = -1;
      id = rec_id(rec.kind, rec.idx);
      rec_seen++;
      if (rec.kind == TQ_LUMA4) begin
        longint latency;
        latency = cycle - accept_cycle[id];
        if (latency > longint'(max_bypass_latency)) begin
          max_bypass_latency = 32'(latency);
        end
      end
      foreach (rec_q[index]) begin
        if (found < 0 && int'(rec_q[index].id) == id) begin
          found = index;
        end
      end
      if (found < 0) begin
        report($sformatf("unexpected reconstruction of block %0d", id));
      end else begin
        if (rec.pix != rec_q[found].pix) begin
          report($sformatf("reconstruction of block %0d differs", id));
          for (int index = 0; index < Lanes; index++) begin
            $display("  [%0d] got %0d exp %0d", index, rec.pix[index], rec_q[found].pix[index]);
          end
        end
        rec_q.delete(found);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && cbp_valid) begin
      if (cbp_q.size() == 0) begin
        report("unexpected coded block pattern");
      end else begin
        if (cbp != cbp_q[0]) begin
          report($sformatf(
                 "cbp luma %h chroma %0d, expected %h %0d",
                 cbp.luma,
                 cbp.chroma,
                 cbp_q[0].luma,
                 cbp_q[0].chroma
                 ));
        end
        void'(cbp_q.pop_front());
      end
    end
  end

  // stimulus, driven at the falling edge so that the rising edge samples it cleanly
  task automatic send_block(input gv_tq_blk_t blk, input int gap);
    in_valid = 1'b0;
    repeat (gap) @(negedge clk);
    if (stop_stim) return;
    in_blk   = blk;
    in_valid = 1'b1;
    do @(negedge clk); while (!taken && !stop_stim);
    in_valid = 1'b0;
    if (taken) begin
      accept_cycle[rec_id(blk.kind, blk.idx)] = cycle - 1;
    end
  endtask

  function automatic void make_block(input content_e content, output int src[16],
                                     output int pred[16]);
    int range;
    range = (content == CONTENT_SMALL) ? 12 : 255;
    for (int lane = 0; lane < Lanes; lane++) begin
      unique case (content)
        CONTENT_PLUS: begin
          src[lane]  = 255;
          pred[lane] = 0;
        end
        CONTENT_MINUS: begin
          src[lane]  = 0;
          pred[lane] = 255;
        end
        CONTENT_CHECKER: begin
          src[lane]  = (((lane >> 2) + lane) & 1) ? 255 : 0;
          pred[lane] = 255 - src[lane];
        end
        CONTENT_FLAT: begin
          src[lane]  = 200;
          pred[lane] = 40;
        end
        default: begin
          int value;
          pred[lane] = $urandom_range(255, 0);
          value = pred[lane] + $urandom_range(2 * range, 0) - range;
          src[lane] = (value < 0) ? 0 : ((value > 255) ? 255 : value);
        end
      endcase
    end
  endfunction

  // luma4x4BlkIdx to the raster position of its block, H.264 clause 6.4.3
  function automatic int raster_of(input int idx);
    int x;
    int y;
    x = ((idx / 4) % 2) * 2 + idx % 2;
    y = ((idx / 4) / 2) * 2 + (idx % 4) / 2;
    return y * 4 + x;
  endfunction

  // one MB: compute the expected results, then feed the blocks
  task automatic run_mb(input mb_mode_e mode, input int qp, input content_e content,
                        input bit serial, input int max_gap);
    int src[24][16];
    int pred[24][16];
    int levels[24][16];
    int res[16];
    int coef[16];
    int resid[16];
    int recon[16];
    int dc16[16];
    int dclevel16[16];
    int dcrec16[16];
    int dc4[4];
    int dclevel4[4];
    int dcrec4[4];
    int intra;
    int qpc;
    bit interleave;
    int order[24];
    gv_tq_cbp_t expected_cbp;
    lvl_exp_t lvl_item;
    rec_exp_t rec_item;

    intra = (mode == MB_INTER) ? 0 : 1;
    qpc = gv_ref_chroma_qp(qp);
    interleave = $urandom_range(1, 0);
    expected_cbp = '0;

    for (int blk = 0; blk < 24; blk++) begin
      content_e blk_content;
      blk_content = content;
      if (content == CONTENT_FULL && $urandom_range(3, 0) == 0) begin
        blk_content = CONTENT_SMALL;
      end
      make_block(blk_content, src[blk], pred[blk]);
    end

    // luma
    for (int blk = 0; blk < 16; blk++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        res[lane] = src[blk][lane] - pred[blk][lane];
      end
      gv_ref_fwd4x4(res, coef);
      gv_ref_quant4x4(coef, qp, intra, (mode == MB_INTRA16) ? 1 : 0, levels[blk]);
      dc16[raster_of(blk)] = coef[0];
      for (int index = 0; index < Lanes; index++) begin
        if (levels[blk][index] != 0) begin
          if (mode == MB_INTRA16) begin
            expected_cbp.luma = 4'hf;
          end else begin
            expected_cbp.luma[blk/4] = 1'b1;
          end
        end
      end
    end
    if (mode == MB_INTRA16) begin
      gv_ref_luma_dc(dc16, qp, dclevel16, dcrec16);
      for (int index = 0; index < Lanes; index++) begin
        lvl_item.level[index] = LevelW'(dclevel16[index]);
      end
      lvl_item.blk = BlkNumW'(BlkLumaDc);
      lvl_q.push_back(lvl_item);
    end
    for (int blk = 0; blk < 16; blk++) begin
      for (int index = 0; index < Lanes; index++) begin
        lvl_item.level[index] = LevelW'(levels[blk][index]);
      end
      lvl_item.blk = BlkNumW'(BlkLuma0 + blk);
      lvl_q.push_back(lvl_item);
      if (mode == MB_INTRA16) begin
        gv_ref_dequant_idct4x4(levels[blk], qp, 1, dcrec16[raster_of(blk)], resid);
      end else begin
        gv_ref_dequant_idct4x4(levels[blk], qp, 0, 0, resid);
      end
      gv_ref_recon4x4(pred[blk], resid, recon);
      rec_item.id = 5'(blk);
      for (int lane = 0; lane < Lanes; lane++) begin
        rec_item.pix[lane] = PixW'(recon[lane]);
      end
      rec_q.push_back(rec_item);
    end

    // chroma, Cb then Cr
    for (int comp = 0; comp < 2; comp++) begin
      for (int blk = 0; blk < 4; blk++) begin
        int slot;
        slot = 16 + comp * 4 + blk;
        for (int lane = 0; lane < Lanes; lane++) begin
          res[lane] = src[slot][lane] - pred[slot][lane];
        end
        gv_ref_fwd4x4(res, coef);
        gv_ref_quant4x4(coef, qpc, intra, 1, levels[slot]);
        dc4[blk] = coef[0];
        for (int index = 0; index < Lanes; index++) begin
          if (levels[slot][index] != 0) begin
            expected_cbp.chroma = 2'd2;
          end
          lvl_item.level[index] = LevelW'(levels[slot][index]);
        end
        lvl_item.blk = BlkNumW'(((comp == 0) ? BlkCb0 : BlkCr0) + blk);
        lvl_q.push_back(lvl_item);
      end
      gv_ref_chroma_dc(dc4, qpc, intra, dclevel4, dcrec4);
      lvl_item.level = '0;
      for (int index = 0; index < 4; index++) begin
        lvl_item.level[index] = LevelW'(dclevel4[index]);
        if (dclevel4[index] != 0 && expected_cbp.chroma == 2'd0) begin
          expected_cbp.chroma = 2'd1;
        end
      end
      lvl_item.blk = BlkNumW'((comp == 0) ? BlkCbDc : BlkCrDc);
      lvl_q.push_back(lvl_item);
      for (int blk = 0; blk < 4; blk++) begin
        int slot;
        slot = 16 + comp * 4 + blk;
        gv_ref_dequant_idct4x4(levels[slot], qpc, 1, dcrec4[blk], resid);
        gv_ref_recon4x4(pred[slot], resid, recon);
        rec_item.id = 5'(slot);
        for (int lane = 0; lane < Lanes; lane++) begin
          rec_item.pix[lane] = PixW'(recon[lane]);
        end
        rec_q.push_back(rec_item);
      end
    end
    cbp_q.push_back(expected_cbp);

    // block order: luma by index, chroma sequential or interleaved
    for (int blk = 0; blk < 16; blk++) begin
      order[blk] = blk;
    end
    for (int blk = 0; blk < 8; blk++) begin
      order[16+blk] = interleave ? (16 + (blk % 2) * 4 + blk / 2) : (16 + blk);
    end

    for (int step = 0; step < 24; step++) begin
      gv_tq_blk_t blk;
      int slot;
      slot = order[step];
      if (stop_stim) return;
      if (slot < 16) begin
        blk.kind = (mode == MB_INTRA16) ? TQ_LUMA16 : TQ_LUMA4;
        blk.idx  = 4'(slot);
      end else begin
        blk.kind = (slot < 20) ? TQ_CB : TQ_CR;
        blk.idx  = 4'((slot - 16) % 4);
      end
      blk.qp    = QpW'(qp);
      blk.intra = intra[0];
      blk.last  = (step == 23);
      for (int lane = 0; lane < Lanes; lane++) begin
        blk.src[lane]  = PixW'(src[slot][lane]);
        blk.pred[lane] = PixW'(pred[slot][lane]);
      end
      send_block(blk, (max_gap > 0) ? $urandom_range(max_gap, 0) : 0);
      if (serial && slot < 16 && mode != MB_INTRA16) begin
        wait_rec(slot);
      end
    end
  endtask

  // the Intra4x4 loop waits for each reconstruction before the next block
  task automatic wait_rec(input int id);
    int guard;
    guard = 0;
    do begin
      @(negedge clk);
      guard++;
    end while (!(rec_valid && rec_id(
        rec.kind, rec.idx
    ) == id) && guard < 100 && !stop_stim);
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    repeat (2) @(negedge clk);
    while ((!idle || lvl_q.size() != 0 || rec_q.size() != 0 || cbp_q.size() != 0) && guard < 2000)
    begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 2000) begin
      report($sformatf(
             "did not drain: %0d level, %0d reconstruction, %0d cbp pending",
             lvl_q.size(),
             rec_q.size(),
             cbp_q.size()
             ));
      lvl_q.delete();
      rec_q.delete();
      cbp_q.delete();
    end
  endtask

  function automatic mb_mode_e random_mode();
    unique case ($urandom_range(
        2, 0
    ))
      0: return MB_INTRA4;
      1: return MB_INTER;
      default: return MB_INTRA16;
    endcase
  endfunction

  task automatic do_reset(input int cycles);
    rst_n    = 1'b0;
    in_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    lvl_q.delete();
    rec_q.delete();
    cbp_q.delete();
    rst_n = 1'b1;
  endtask

  function automatic void finish_test();
    errors += gv_chk_pkg::failures;
    gv_tb_pkg::end_run(errors);
  endfunction

  initial begin
    longint start;
    longint span;
    int mbs;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    stop_stim = 1'b0;
    max_bypass_latency = 0;
    lvl_seen = 0;
    rec_seen = 0;
    clamp_seen = 0;
    in_valid = 1'b0;
    in_blk = '0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // first block in the first cycle after reset
    run_mb(MB_INTER, 26, CONTENT_SMALL, 1'b0, 0);
    wait_idle();

    // every qp, each mode
    for (int qp = 0; qp <= 51; qp++) begin
      run_mb(random_mode(), qp, ($urandom_range(1, 0) != 0) ? CONTENT_FULL : CONTENT_SMALL, 1'b1,
             2);
    end
    wait_idle();

    // extremes that reach the level clamp
    for (int mode = 0; mode < 3; mode++) begin
      for (int content = CONTENT_PLUS; content <= CONTENT_FLAT; content++) begin
        run_mb(mb_mode_e'(mode), 0, content_e'(content), 1'b0, 0);
        run_mb(mb_mode_e'(mode), 51, content_e'(content), 1'b0, 0);
        run_mb(mb_mode_e'(mode), $urandom_range(12, 0), content_e'(content), 1'b0, 1);
      end
    end
    wait_idle();
    if (clamp_seen == 0) begin
      report("no level reached the clamp");
    end

    // random mix with gaps
    for (int mb = 0; mb < 40; mb++) begin
      run_mb(random_mode(), $urandom_range(51, 0), ($urandom_range(3, 0
             ) == 0) ? content_e'($urandom_range(CONTENT_FLAT, 0)) : CONTENT_FULL, $urandom_range(
             1, 0), $urandom_range(3, 0));
    end
    wait_idle();

    // throughput, back to back
    for (int mode = 0; mode < 3; mode++) begin
      mbs   = 8;
      start = cycle;
      for (int mb = 0; mb < mbs; mb++) begin
        run_mb(mb_mode_e'(mode), $urandom_range(51, 0), CONTENT_FULL, mode == MB_INTRA4, 0);
      end
      wait_idle();
      span = cycle - start;
      $display("mode %0d: %0d cycles per MB", mode, span / mbs);
      if (span / mbs > 600) begin
        report("S3 budget exceeded");
      end
    end

    // reset in mid-block, then traffic again
    for (int trial = 0; trial < 4; trial++) begin
      int delay;
      delay = $urandom_range(30, 3);
      fork
        run_mb(random_mode(), $urandom_range(51, 0), CONTENT_FULL, 1'b0, 1);
        begin
          repeat (delay) @(negedge clk);
          stop_stim = 1'b1;
          do_reset($urandom_range(4, 1));
        end
      join
      stop_stim = 1'b0;
      @(negedge clk);
      if (!idle) begin
        report("not idle after reset");
      end
      run_mb(random_mode(), $urandom_range(51, 0), CONTENT_FULL, 1'b0, 0);
      wait_idle();
    end

    $display("levels %0d, reconstructions %0d, clamped levels %0d, 4x4 latency %0d cycles",
             lvl_seen, rec_seen, clamp_seen, max_bypass_latency);
    if (max_bypass_latency > MaxBypassLatency) begin
      report("4x4 reconstruction latency above target");
    end
    finish_test();
  end

endmodule
