module tb_intra;
  import gv_pkg::*;
  import gv_ime_pkg::*;
  import gv_fme_pkg::*;
  import tb_intra_dpi::*;

  localparam int ClockHalf = 5;
  localparam longint WatchdogCycles = 4000000;
  localparam int StallCycles = 20000;
  localparam int FastDecision = 3;
  localparam int MaxMbs = 128;

  typedef enum int {
    MIX_REFINE,
    MIX_STILL,
    MIX_ALL
  } mix_e;

  typedef struct {
    gv_mb_rec_t  rec;
    gv_fme_res_t res;
    int          work_cycles;
    int          costed;
    int          cost16;
    int          cost4;
    int          intra_cost;
    int          c_avail;
    int          i4_block[16];
    int          i16_mode;
    int          chroma_mode;
    int          luma_satd[4];
    int          chroma_satd[4];
    int          modes;
    longint      take_cycle;
    bit          alone;
    longint      out_cycle;
  } mb_t;

  typedef struct {
    gv_mb_rec_t rec;
    gv_s2_dec_t dec;
  } s2_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  gv_flush_if flush ();
  gv_mb_if fme_out ();
  gv_srcbuf_rd_if src_rd ();
  gv_rowbuf_rd_if row_rd ();
  gv_s2dec_if s2_out ();
  logic run_start;
  gv_pic_t run_pic;
  logic fme_take;
  gv_mb_rec_t fme_take_rec;
  gv_fme_res_t fme_res;
  logic dec_valid;
  gv_fme_dec_t dec;
  logic idle;

  int unsigned seed = 1;
  int errors = 0;
  longint cycle = 0;
  longint last_progress = 0;

  // picture and stimulus state
  int pic_cols = 4;
  int pic_rows = 3;
  pic_type_e pic_type = PIC_IDR;
  mix_e mix = MIX_ALL;
  int qp_fixed = -1;
  int gen_addr = 0;
  int gen_end = 0;
  int gen_slice_first = 0;
  int slice_of[MaxMbs];
  bit replay_cap = 1'b0;
  bit replay_pcm = 1'b0;
  int stale_left = 0;
  bit run_request = 1'b0;
  int resume_addr = 0;

  // knobs
  int src_ready_percent = 100;
  int s2_ready_percent = 100;
  int take_gap_max = 0;
  int short_percent = 20;

  // sub-pel unit model: one MB in work, one result on fme_out
  bit work_valid = 1'b0;
  mb_t work_mb;
  longint work_done = 0;
  bit out_valid = 1'b0;
  mb_t out_mb;
  longint next_take = 0;

  // expectations
  mb_t cost_q[$];
  s2_t s2_q[$];
  gv_fme_dec_t dec_q[$];
  longint cost_cycle[int];
  int fins_seen = 0;
  int i4_blocks_seen = 0;

  // flush and reset sequencing
  bit flush_request = 1'b0;
  bit flush_on_take = 1'b0;
  bit took_now = 1'b0;
  int flushes_after_take = 0;
  int flush_step = 0;
  int reset_hold = 0;
  bit take_at_release = 1'b0;

  // statistics
  int kinds[5];
  int luma_modes[4];
  int chroma_modes[4];
  int decided = 0;
  int costs_checked = 0;
  int fast_checked = 0;
  int worst_wait = 0;
  int double_takes = 0;
  int stale_taken = 0;
  int replays = 0;
  int first_cycle_takes = 0;
  int near_ties = 0;
  int i4_ties = 0;
  int still_inter = 0;
  int i4_blocks_checked = 0;
  int worst_costed = 0;
  int c_avail_seen = 0;
  int worst_uncosted = 0;

  int src_errors;
  bit held_valid;
  int held_addr;
  int row_errors;
  int row_reads;

  always #(ClockHalf) clk = ~clk;

  gv_intra u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .run_start   (run_start),
      .run_pic     (run_pic),
      .flush       (flush),
      .fme_take    (fme_take),
      .fme_take_rec(fme_take_rec),
      .fme_out     (fme_out),
      .fme_res     (fme_res),
      .dec_valid   (dec_valid),
      .dec         (dec),
      .src_rd      (src_rd),
      .row_rd      (row_rd),
      .s2_out      (s2_out),
      .idle        (idle)
  );

  tb_intra_src u_src (
      .clk          (clk),
      .rst_n        (rst_n),
      .src          (src_rd),
      .mb_cols      (pic_cols),
      .held_valid   (held_valid),
      .held_addr    (held_addr),
      .ready_percent(src_ready_percent),
      .errors       (src_errors)
  );

  tb_intra_row u_row (
      .clk    (clk),
      .rst_n  (rst_n),
      .row    (row_rd),
      .mb_cols(pic_cols),
      .reads  (row_reads),
      .errors (row_errors)
  );

  // MB whose source the unit may read: the oldest one without costs
  always_comb begin
    held_valid = (cost_q.size() != 0);
    held_addr  = held_valid ? int'(cost_q[0].rec.mb_addr) : -1;
  end

  function automatic void report(input string text);
    errors++;
    if (errors <= 30) begin
      $display("ERROR cycle %0d: %s", cycle, text);
    end
  endfunction

  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic logic signed [MvW-1:0] random_mv();
    return MvW'(rand_range(-200, 200));
  endfunction

  // next record in raster order, with random slices, kinds and replays
  function automatic mb_t next_mb();
    mb_t mb;
    int  addr;
    mb   = '{default: 0};
    addr = gen_addr;
    if (addr == 0) begin
      gen_slice_first = 0;
    end else if (replay_cap || (!replay_pcm && ($urandom % 14) == 0)) begin
      gen_slice_first = addr;
    end else if (replay_pcm) begin
      gen_slice_first = slice_of[addr];
    end
    slice_of[addr] = gen_slice_first;

    mb.rec.mb_addr = MbAddrW'(addr);
    mb.rec.mb_x = MbXW'(addr % pic_cols);
    mb.rec.mb_y = MbYW'(addr / pic_cols);
    mb.rec.slice_first_mb = MbAddrW'(gen_slice_first);
    mb.rec.first_in_slice = (addr == gen_slice_first);
    mb.rec.qp = QpW'((qp_fixed >= 0) ? qp_fixed : rand_range(0, 51));
    mb.rec.pic_type = pic_type;
    mb.rec.stream = stream_e'($urandom % 2);
    mb.rec.force_pcm = replay_pcm || ((mix == MIX_ALL) && ($urandom % 25) == 0);
    mb.rec.moving = 1'($urandom);
    mb.rec.roi = 1'($urandom);
    mb.rec.zero_sad = SadW'($urandom);
    mb.rec.epoch = flush.epoch;
    mb.rec.mv_x = MvW'($urandom);
    mb.rec.mv_y = MvW'($urandom);
    if (pic_type == PIC_P) begin
      case (mix)
        MIX_STILL: begin
          mb.rec.still  = 1'b1;
          mb.rec.filler = ($urandom % 4) == 0;
        end
        MIX_ALL: begin
          case ($urandom % 6)
            0: mb.rec.still = 1'b1;
            1: mb.rec.filler = 1'b1;
            default: ;
          endcase
        end
        default: ;
      endcase
    end else if (pic_type == PIC_IDR) begin
      mb.rec.filler = ($urandom % 10) == 0;
    end
    replay_cap = 1'b0;
    replay_pcm = 1'b0;
    gen_addr++;
    return mb;
  endfunction

  // model costs and a refinement result around them
  task automatic prepare(inout mb_t mb);
    gv_fme_res_t res;
    gv_intra_ref_mb(int'(mb.rec.mb_addr), int'(mb.rec.mb_x), int'(mb.rec.mb_y),
                    int'(mb.rec.slice_first_mb), pic_cols, int'(mb.rec.qp), int'(mb.rec.pic_type),
                    int'(mb.rec.force_pcm), int'(mb.rec.still), int'(mb.rec.filler));
    mb.costed  = gv_intra_ref_res(ResCosted);
    mb.cost16  = gv_intra_ref_res(ResIntraCost);
    mb.c_avail = gv_intra_ref_res(ResAvailC);
    mb.cost4   = 0;
    if (mb.costed != 0) begin
      mb.cost4 = tb_intra_i4_estimate(
          int'(mb.rec.mb_x),
          int'(mb.rec.mb_y),
          int'(mb.rec.qp),
          gv_intra_ref_res(
              ResAvailA
          ),
          gv_intra_ref_res(
              ResAvailB)
      );
      for (int k = 0; k < 16; k++) begin
        mb.i4_block[k] = tb_intra_i4_block(k % 4, k / 4);
      end
      i4_ties += (mb.cost4 == mb.cost16);
    end
    mb.intra_cost = (mb.cost4 < mb.cost16) ? mb.cost4 : mb.cost16;
    mb.i16_mode = gv_intra_ref_res(ResI16Mode);
    mb.chroma_mode = gv_intra_ref_res(ResChromaMode);
    mb.modes = 0;
    for (int k = 0; k < 4; k++) begin
      mb.luma_satd[k]   = gv_intra_ref_res(ResLumaSatd + k);
      mb.chroma_satd[k] = gv_intra_ref_res(ResChromaSatd + k);
      mb.modes += (mb.luma_satd[k] >= 0) + (mb.chroma_satd[k] >= 0);
    end
    for (int k = 0; k < 4; k++) begin
      for (int m = k + 1; m < 4; m++) begin
        if (mb.luma_satd[k] >= 0 && mb.luma_satd[k] == mb.luma_satd[m]) near_ties++;
        if (mb.chroma_satd[k] >= 0 && mb.chroma_satd[k] == mb.chroma_satd[m]) near_ties++;
      end
    end

    res = '0;
    res.buf_id = 1'($urandom);
    res.mvp_x = random_mv();
    res.mvp_y = random_mv();
    res.skip_mv_x = random_mv();
    res.skip_mv_y = random_mv();
    res.satd = SatdW'($urandom);
    res.skip_cost = SatdW'($urandom);
    res.forced_kind = mb_kind_e'($urandom % 2);
    if (mb.rec.pic_type == PIC_P_SKIP || (mb.rec.pic_type == PIC_P && mb.rec.filler)) begin
      res.inter = 1'b1;
      res.forced = 1'b1;
      res.forced_kind = MB_P_SKIP;
      res.mv_x = res.skip_mv_x;
      res.mv_y = res.skip_mv_y;
      mb.work_cycles = rand_range(20, 160);
    end else if (mb.rec.pic_type == PIC_P && mb.rec.still) begin
      res.inter  = 1'b1;
      res.forced = 1'b1;
      if ($urandom % 2) begin
        res.skip_mv_x   = '0;
        res.skip_mv_y   = '0;
        res.forced_kind = MB_P_SKIP;
      end else begin
        res.forced_kind = MB_P_L0;
      end
      mb.work_cycles = rand_range(20, 160);
    end else if (mb.rec.pic_type == PIC_P) begin
      res.inter = 1'b1;
      res.mv_x  = random_mv();
      res.mv_y  = random_mv();
      case ($urandom % 6)
        0: res.cost = FmeCostW'(mb.intra_cost - 1);
        1: res.cost = FmeCostW'(mb.intra_cost);
        2: res.cost = FmeCostW'(mb.intra_cost + 1);
        3: res.cost = FmeCostW'($urandom % (mb.intra_cost + 1));
        4: res.cost = FmeCostW'($urandom);
        default: res.cost = FmeCostW'(mb.intra_cost + rand_range(-300, 300));
      endcase
      mb.work_cycles = (($urandom % 100) < short_percent) ? rand_range(5, 150) :
          rand_range(200, 600);
    end else begin
      res.forced_kind = MB_P_SKIP;
      res.buf_id = 1'b0;
      res.mvp_x = '0;
      res.mvp_y = '0;
      res.skip_mv_x = '0;
      res.skip_mv_y = '0;
      res.satd = '0;
      res.skip_cost = '0;
      mb.work_cycles = rand_range(1, 3);
    end
    mb.res = res;
  endtask

  function automatic s2_t expected_of(input mb_t mb);
    s2_t out;
    int  kind;
    out.rec = mb.rec;
    out.dec = '0;
    kind = gv_intra_ref_decide(
        int'(mb.rec.force_pcm),
        int'(mb.rec.pic_type),
        int'(mb.rec.filler),
        int'(mb.rec.moving),
        int'(mb.res.inter),
        int'(mb.res.forced),
        int'(mb.res.forced_kind),
        int'(mb.res.cost),
        mb.costed,
        mb.cost16,
        mb.cost4
    );
    out.dec.kind = mb_kind_e'(kind);
    if (kind == int'(MB_P_L0) && mb.costed != 0 && !mb.rec.moving && !mb.res.forced &&
        int'(mb.res.cost) > ((mb.cost4 < mb.cost16) ? mb.cost4 : mb.cost16)) begin
      still_inter++;
    end
    out.dec.pred_valid = mb.res.inter;
    out.dec.buf_id = mb.res.buf_id;
    out.dec.mvp_x = mb.res.mvp_x;
    out.dec.mvp_y = mb.res.mvp_y;
    out.dec.skip_mv_x = mb.res.skip_mv_x;
    out.dec.skip_mv_y = mb.res.skip_mv_y;
    out.dec.c_avail = 1'(mb.c_avail);
    if (kind == int'(MB_P_SKIP) || kind == int'(MB_P_L0)) begin
      out.dec.mv_x = mb.res.mv_x;
      out.dec.mv_y = mb.res.mv_y;
    end
    // a filler takes DC modes whatever its costs found
    if (kind == int'(MB_I16)) begin
      out.dec.i16_mode = mb.rec.filler ? 2'd2 : 2'(mb.i16_mode);
      out.dec.chroma_mode = mb.rec.filler ? 2'd0 : 2'(mb.chroma_mode);
    end else if (kind == int'(MB_I4)) begin
      out.dec.chroma_mode = 2'(mb.chroma_mode);
    end
    return out;
  endfunction

  function automatic string dec_text(input gv_s2_dec_t value);
    return $sformatf(
        "kind %0d i16 %0d chroma %0d c %0d pred %0d buf %0d mv (%0d,%0d) mvp (%0d,%0d) skip (%0d,%0d)",
        value.kind,
        value.i16_mode,
        value.chroma_mode,
        value.c_avail,
        value.pred_valid,
        value.buf_id,
        int'(value.mv_x),
        int'(value.mv_y),
        int'(value.mvp_x),
        int'(value.mvp_y),
        int'(value.skip_mv_x),
        int'(value.skip_mv_y)
    );
  endfunction

  task automatic clear_state();
    work_valid = 1'b0;
    out_valid  = 1'b0;
    cost_q.delete();
    s2_q.delete();
    dec_q.delete();
    cost_cycle.delete();
    fins_seen = 0;
    i4_blocks_seen = 0;
  endtask

  // one take of the sub-pel unit model
  task automatic take_one(input bit stale);
    mb_t mb;
    if (stale) begin
      mb = '{default: 0};
      mb.rec.mb_addr = MbAddrW'(rand_range(0, gen_end - 1));
      mb.rec.mb_x = MbXW'(int'(mb.rec.mb_addr) % pic_cols);
      mb.rec.mb_y = MbYW'(int'(mb.rec.mb_addr) / pic_cols);
      mb.rec.pic_type = pic_type;
      mb.rec.epoch = flush.epoch - 1'b1;
      stale_taken++;
    end else begin
      mb = next_mb();
      prepare(mb);
      mb.take_cycle = cycle + 1;
      mb.alone = (cost_q.size() == 0);
      cost_q.push_back(mb);
      work_mb = mb;
      work_valid = 1'b1;
      work_done = cycle + mb.work_cycles;
      if (out_valid) begin
        double_takes++;
      end
    end
    fme_take <= 1'b1;
    fme_take_rec <= mb.rec;
    next_take = cycle + 1 + rand_range(0, take_gap_max);
  endtask

  // sub-pel unit model, decision and S3 side
  always @(posedge clk) begin
    cycle <= cycle + 1;
    fme_take <= 1'b0;
    run_start <= 1'b0;
    if (run_request) begin
      run_pic.mb_cols <= MbXW'(pic_cols);
      run_pic.mb_rows <= MbRowsW'(pic_rows);
      run_start <= 1'b1;
      run_request = 1'b0;
    end

    if (reset_hold > 0) begin
      reset_hold--;
      rst_n <= (reset_hold == 0);
      clear_state();
      fme_out.valid <= 1'b0;
      s2_out.ready  <= 1'b0;
      flush.flush   <= 1'b0;
      flush_step = 0;
      gen_addr   = resume_addr;
      replay_cap = (resume_addr != 0);
      if (reset_hold == 0 && gen_end != 0) begin
        run_pic.mb_cols <= MbXW'(pic_cols);
        run_pic.mb_rows <= MbRowsW'(pic_rows);
        run_start <= 1'b1;
      end
      if (reset_hold == 0 && take_at_release && gen_end != 0) begin
        take_at_release = 1'b0;
        first_cycle_takes++;
        take_one(1'b0);
      end
    end else if (!rst_n) begin
      clear_state();
      fme_out.valid <= 1'b0;
      s2_out.ready  <= 1'b0;
    end else begin
      // decisions
      if (dec_valid) begin
        if (dec_q.size() == 0) begin
          report("decision without a result taken");
        end else begin
          gv_fme_dec_t expected;
          expected = dec_q.pop_front();
          if (dec.inter !== expected.inter ||
              (expected.inter && (dec.mv_x !== expected.mv_x || dec.mv_y !== expected.mv_y))) begin
            report($sformatf(
                   "decision inter %0d mv (%0d,%0d), expected inter %0d mv (%0d,%0d)",
                   dec.inter,
                   int'(dec.mv_x),
                   int'(dec.mv_y),
                   expected.inter,
                   int'(expected.mv_x),
                   int'(expected.mv_y)
                   ));
          end
        end
      end

      // costs and mode SATDs against the model
      if (u_dut.u_cost.fin_valid) begin
        if (cost_q.size() == 0) begin
          report("mode SATD without an MB");
        end else begin
          int phase;
          int expected;
          phase = int'(u_dut.u_cost.fin_phase);
          expected = (phase < 4) ? cost_q[0].luma_satd[phase] : cost_q[0].chroma_satd[phase-4];
          fins_seen++;
          if (expected < 0 || int'(u_dut.u_cost.fin_satd) != expected) begin
            report($sformatf(
                   "MB %0d phase %0d SATD %0d, expected %0d",
                   cost_q[0].rec.mb_addr,
                   phase,
                   u_dut.u_cost.fin_satd,
                   expected
                   ));
          end
        end
      end
      // Intra4x4 block minima, in raster order
      if (u_dut.u_cost.i4_min_valid) begin
        if (cost_q.size() == 0 || i4_blocks_seen > 15) begin
          report("Intra4x4 block cost without an MB");
        end else begin
          i4_blocks_checked++;
          if (int'(u_dut.u_cost.i4_min) != cost_q[0].i4_block[i4_blocks_seen]) begin
            report($sformatf(
                   "MB %0d Intra4x4 block (%0d,%0d) cost %0d, expected %0d",
                   cost_q[0].rec.mb_addr,
                   i4_blocks_seen % 4,
                   i4_blocks_seen / 4,
                   u_dut.u_cost.i4_min,
                   cost_q[0].i4_block[i4_blocks_seen]
                   ));
          end
        end
        i4_blocks_seen++;
      end

      if (u_dut.cost_valid) begin
        if (cost_q.size() == 0) begin
          report("costs without an MB");
        end else begin
          mb_t mb;
          mb = cost_q.pop_front();
          costs_checked++;
          if (src_ready_percent == 100 && mb.alone) begin
            int spent;
            spent = int'(cycle - mb.take_cycle);
            if (mb.costed) begin
              worst_costed = (spent > worst_costed) ? spent : worst_costed;
            end else begin
              worst_uncosted = (spent > worst_uncosted) ? spent : worst_uncosted;
            end
          end
          cost_cycle[int'(mb.rec.mb_addr)] = cycle;
          if (u_dut.cost.mb_addr != mb.rec.mb_addr || int'(u_dut.cost.costed) != mb.costed ||
              int'(u_dut.cost.avail_c) != mb.c_avail ||
              (mb.costed && (int'(u_dut.cost.cost16) != mb.cost16 ||
                             int'(u_dut.cost.cost4) != mb.cost4 ||
                             int'(u_dut.cost.intra_cost) != mb.intra_cost ||
                             int'(u_dut.cost.use_i4) != int'(mb.cost4 < mb.cost16) ||
                             int'(u_dut.cost.i16_mode) != mb.i16_mode ||
                             int'(u_dut.cost.chroma_mode) != mb.chroma_mode ||
                             fins_seen != mb.modes || i4_blocks_seen != 16))) begin
            report($sformatf(
                   "MB %0d costs %0d c %0d cost16 %0d cost4 %0d modes %0d/%0d after %0d SATDs and %0d blocks, expected %0d %0d %0d %0d %0d/%0d after %0d",
                   mb.rec.mb_addr,
                   u_dut.cost.costed,
                   u_dut.cost.avail_c,
                   u_dut.cost.cost16,
                   u_dut.cost.cost4,
                   u_dut.cost.i16_mode,
                   u_dut.cost.chroma_mode,
                   fins_seen,
                   i4_blocks_seen,
                   mb.costed,
                   mb.c_avail,
                   mb.cost16,
                   mb.cost4,
                   mb.i16_mode,
                   mb.chroma_mode,
                   mb.modes
                   ));
          end
          fins_seen = 0;
          i4_blocks_seen = 0;
        end
      end

      // results taken by the unit
      if (fme_out.valid && fme_out.ready) begin
        s2_t expected;
        int  wait_cycles;
        last_progress = cycle;
        expected = expected_of(out_mb);
        s2_q.push_back(expected);
        dec_q.push_back('{
                        inter: (expected.dec.kind == MB_P_SKIP) || (expected.dec.kind == MB_P_L0),
                        mv_x: expected.dec.mv_x, mv_y: expected.dec.mv_y});
        wait_cycles = int'(cycle - out_mb.out_cycle);
        if (s2_ready_percent == 100 && cost_cycle.exists(
                int'(out_mb.rec.mb_addr)
            ) && cost_cycle[int'(out_mb.rec.mb_addr)] < out_mb.out_cycle) begin
          fast_checked++;
          worst_wait = (wait_cycles > worst_wait) ? wait_cycles : worst_wait;
          if (wait_cycles > FastDecision) begin
            report($sformatf(
                   "MB %0d decided %0d cycles after its result with costs ready",
                   out_mb.rec.mb_addr,
                   wait_cycles
                   ));
          end
        end
        cost_cycle.delete(int'(out_mb.rec.mb_addr));
        out_valid = 1'b0;
        fme_out.valid <= 1'b0;
      end

      // S3 side
      if (s2_out.valid && s2_out.ready) begin
        if (s2_q.size() == 0) begin
          report("MB on s2_out without a result taken");
        end else begin
          s2_t expected;
          expected = s2_q.pop_front();
          decided++;
          kinds[int'(s2_out.dec.kind)]++;
          if (s2_out.dec.kind == MB_I16) begin
            luma_modes[s2_out.dec.i16_mode]++;
          end
          if (s2_out.dec.kind == MB_I16 || s2_out.dec.kind == MB_I4) begin
            chroma_modes[s2_out.dec.chroma_mode]++;
          end
          c_avail_seen += s2_out.dec.c_avail;
          if (s2_out.rec !== expected.rec) begin
            report($sformatf("MB %0d record changed on s2_out", expected.rec.mb_addr));
          end
          if (s2_out.dec !== expected.dec) begin
            report($sformatf(
                   "MB %0d (%0d,%0d) decision\n  seen     %s\n  expected %s",
                   expected.rec.mb_addr,
                   expected.rec.mb_x,
                   expected.rec.mb_y,
                   dec_text(
                       s2_out.dec
                   ),
                   dec_text(
                       expected.dec
                   )
                   ));
          end
        end
      end

      // result to fme_out when the output register is free
      if (work_valid && cycle >= work_done && !out_valid && flush_step == 0) begin
        out_mb = work_mb;
        out_mb.out_cycle = cycle + 1;
        out_valid = 1'b1;
        work_valid = 1'b0;
        fme_out.valid <= 1'b1;
        fme_out.rec <= work_mb.rec;
        fme_res <= work_mb.res;
      end

      // next take when no MB is in work
      took_now = 1'b0;
      if (flush_step == 0 && !work_valid && cycle >= next_take) begin
        if (stale_left > 0) begin
          stale_left--;
          took_now = 1'b1;
          take_one(1'b1);
        end else if (gen_addr < gen_end) begin
          took_now = 1'b1;
          take_one(1'b0);
        end
      end

      // flush: hold one cycle, pulse, then replay
      flush.flush <= 1'b0;
      case (flush_step)
        1: begin
          flush.flush <= 1'b1;
          flush.epoch <= flush.epoch + 1'b1;
          flush_step = 2;
        end
        2: begin
          int low;
          clear_state();
          fme_out.valid <= 1'b0;
          low = (gen_addr > 3) ? gen_addr - 3 : 0;
          gen_addr = rand_range(low, (gen_addr < gen_end) ? gen_addr : gen_end - 1);
          if ($urandom % 2) begin
            replay_cap = 1'b1;
          end else begin
            replay_pcm = 1'b1;
          end
          stale_left = rand_range(0, 2);
          replays++;
          flush_step = 0;
        end
        default: begin
          // a flush can follow a take in the next cycle
          if (flush_request && (!flush_on_take || took_now || gen_addr >= gen_end)) begin
            flushes_after_take += took_now;
            flush_request = 1'b0;
            flush_step = 1;
          end
        end
      endcase

      s2_out.ready <= ($urandom % 100) < s2_ready_percent;
    end
  end

  task automatic start_picture(input int width, input int height, input int kind,
                               input pic_type_e type_of_pic, input mix_e mix_of_mbs,
                               input int qp_value);
    gv_intra_ref_picture(width, height, kind, int'($urandom));
    pic_cols = width / 16;
    pic_rows = height / 16;
    pic_type = type_of_pic;
    mix = mix_of_mbs;
    qp_fixed = qp_value;
    gen_addr = 0;
    gen_end = pic_cols * pic_rows;
    run_request = 1'b1;
  endtask

  task automatic wait_drained();
    last_progress = cycle;
    while (gen_addr < gen_end || work_valid || out_valid || cost_q.size() != 0 ||
           s2_q.size() != 0 || dec_q.size() != 0 || flush_step != 0 || stale_left != 0 ||
           reset_hold != 0) begin
      @(posedge clk);
      if (cycle - last_progress > StallCycles) begin
        report($sformatf(
               "no progress for %0d cycles, %0d MBs waiting for costs", StallCycles, cost_q.size()
               ));
        finish_test();
      end
    end
    repeat (4) @(posedge clk);
    if (!idle) begin
      report("idle low with no MB in the unit");
    end
  endtask

  task automatic scenario(input string name, input int width, input int height, input int kind,
                          input pic_type_e type_of_pic, input mix_e mix_of_mbs, input int qp_value);
    start_picture(width, height, kind, type_of_pic, mix_of_mbs, qp_value);
    wait_drained();
    $display("scenario %s done at cycle %0d, %0d errors", name, cycle, errors);
  endtask

  // a scenario whose content must make one intra kind win most intra MBs, so
  // that the content keeps doing what it was made for
  task automatic intra_scenario(input string name, input int width, input int height,
                                input int kind, input pic_type_e type_of_pic, input int qp_value,
                                input mb_kind_e winner);
    int i4_before;
    int i16_before;
    int i4_count;
    int i16_count;
    i4_before  = kinds[MB_I4];
    i16_before = kinds[MB_I16];
    scenario(name, width, height, kind, type_of_pic, MIX_REFINE, qp_value);
    i4_count  = kinds[MB_I4] - i4_before;
    i16_count = kinds[MB_I16] - i16_before;
    $display("  %0d Intra4x4 and %0d I16x16 MBs", i4_count, i16_count);
    // every MB's decision is checked against the reference, so a tie of the two
    // counts is no fault, only fewer MBs of the expected kind
    if ((winner == MB_I4) ? (i4_count < i16_count) : (i16_count < i4_count)) begin
      report($sformatf(
             "scenario %s: %0d Intra4x4 and %0d I16x16 MBs, expected at least as many %s",
             name,
             i4_count,
             i16_count,
             (winner == MB_I4) ? "Intra4x4" : "I16x16"
             ));
    end
  endtask

  task automatic finish_test();
    errors += src_errors + row_errors + int'(gv_chk_pkg::failures);
    $display("decided %0d MBs: P_Skip %0d, P_L0 %0d, I16 %0d, I4 %0d, I_PCM %0d", decided,
             kinds[0], kinds[1], kinds[2], kinds[3], kinds[4]);
    $display("%0d Intra4x4 block costs checked, %0d MBs with equal intra costs, %0d with C",
             i4_blocks_checked, i4_ties, c_avail_seen);
    $display("I16 modes %0d %0d %0d %0d, chroma modes %0d %0d %0d %0d, %0d equal mode SATDs",
             luma_modes[0], luma_modes[1], luma_modes[2], luma_modes[3], chroma_modes[0],
             chroma_modes[1], chroma_modes[2], chroma_modes[3], near_ties);
    $display("%0d cost entries checked, %0d above-row reads, %0d decisions with costs ready",
             costs_checked, row_reads, fast_checked);
    $display("worst wait with costs ready %0d cycles (limit %0d)", worst_wait, FastDecision);
    $display("worst cycles from take to costs: %0d costed, %0d without costs", worst_costed,
             worst_uncosted);
    $display(
        "%0d takes with a result waiting, %0d stale takes, %0d replays, %0d takes in the first cycle after reset",
        double_takes, stale_taken, replays, first_cycle_takes);
    $display("%0d flushes in the cycle after a take", flushes_after_take);
    $display("%0d MBs not moving kept inter against a lower intra cost", still_inter);
    if (still_inter == 0) begin
      report("no MB that is not moving was kept inter against a lower intra cost");
    end
    gv_tb_pkg::end_run(errors);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    fme_out.valid = 1'b0;
    fme_take = 1'b0;
    run_start = 1'b0;
    run_pic = '0;
    flush.flush = 1'b0;
    flush.epoch = '0;
    s2_out.ready = 1'b0;

    reset_hold = 5;
    repeat (8) @(posedge clk);

    // IDR pictures: every MB costed, decisions wait for the costs, fillers take DC
    scenario("idr_random", 64, 48, PicRandom, PIC_IDR, MIX_ALL, -1);
    scenario("idr_smooth", 96, 64, PicSmooth, PIC_IDR, MIX_ALL, -1);
    scenario("idr_stripes", 128, 64, PicStripes, PIC_IDR, MIX_ALL, -1);
    scenario("idr_extreme", 64, 64, PicExtreme, PIC_IDR, MIX_ALL, -1);
    scenario("idr_flat", 64, 32, PicFlat, PIC_IDR, MIX_ALL, 51);

    // content where Intra4x4 wins, and smooth content where I16x16 wins
    intra_scenario("idr_diagonal", 96, 64, PicDiagonal, PIC_IDR, -1, MB_I4);
    intra_scenario("idr_texture", 64, 64, PicTexture, PIC_IDR, 20, MB_I4);
    intra_scenario("idr_smooth_51", 64, 48, PicSmooth, PIC_IDR, 51, MB_I16);
    intra_scenario("idr_flat_i16", 64, 32, PicFlat, PIC_IDR, 30, MB_I16);
    scenario("p_diagonal", 96, 64, PicDiagonal, PIC_P, MIX_ALL, -1);

    // equal costs at every slice start, where the tie goes to I16x16
    begin
      int ties_before;
      ties_before = i4_ties;
      scenario("idr_tie", 64, 48, PicLevel, PIC_IDR, MIX_ALL, 36);
      scenario("p_tie", 64, 48, PicLevel, PIC_P, MIX_REFINE, 36);
      if (i4_ties == ties_before) begin
        report("no MB with equal Intra4x4 and I16x16 costs");
      end
    end
    scenario("p_texture", 64, 48, PicTexture, PIC_P, MIX_REFINE, 10);

    // P pictures with refined, still, filler and PCM MBs
    scenario("p_stripes", 96, 64, PicStripes, PIC_P, MIX_ALL, -1);
    scenario("p_smooth", 64, 48, PicSmooth, PIC_P, MIX_REFINE, 0);
    scenario("p_extreme", 64, 48, PicExtreme, PIC_P, MIX_REFINE, 51);
    scenario("p_still", 96, 32, PicRandom, PIC_P, MIX_STILL, -1);
    scenario("p_flat", 64, 48, PicFlat, PIC_P, MIX_ALL, 26);
    scenario("skip_only", 64, 32, PicRandom, PIC_P_SKIP, MIX_ALL, -1);
    scenario("no_pic", 64, 32, PicRandom, PIC_NONE, MIX_ALL, -1);

    // short refinements, so that results often wait for the costs
    short_percent = 80;
    scenario("p_short", 128, 48, PicSmooth, PIC_P, MIX_ALL, -1);
    short_percent = 20;

    // backpressure and gaps everywhere, on a wide picture
    src_ready_percent = 30;
    s2_ready_percent = 40;
    take_gap_max = 30;
    scenario("wide_slow", 256, 64, PicStripes, PIC_P, MIX_ALL, -1);
    scenario("idr_slow", 256, 48, PicExtreme, PIC_IDR, MIX_ALL, -1);
    src_ready_percent = 70;
    s2_ready_percent = 70;
    take_gap_max = 5;

    // flushes with cap and PCM replays, and stale records after them
    for (int round = 0; round < 8; round++) begin
      start_picture(96, 64, (round % 2) ? PicSmooth : PicStripes,
                    (round % 3 == 0) ? PIC_IDR : PIC_P, MIX_ALL, -1);
      repeat (rand_range(50, 2500)) @(posedge clk);
      flush_on_take = (round % 2) == 0;
      flush_request = 1'b1;
      wait_drained();
      $display("scenario %s done at cycle %0d, %0d errors", "flush", cycle, errors);
    end

    // reset in mid-picture, then a take in the first cycle after reset
    // the last round resumes with a slice that starts in MB row 2, so the
    // width must come from the run's setup
    for (int round = 0; round < 3; round++) begin
      start_picture(64, 48, PicSmooth, (round == 1) ? PIC_P : PIC_IDR, MIX_ALL, -1);
      repeat (rand_range(100, 1500)) @(posedge clk);
      take_at_release = 1'b1;
      resume_addr = (round == 2) ? 2 * pic_cols + 1 : 0;
      reset_hold = 3;
      wait_drained();
      resume_addr = 0;
      $display("scenario %s done at cycle %0d, %0d errors", "reset", cycle, errors);
    end

    finish_test();
  end

  // watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    report("watchdog expired");
    finish_test();
  end

endmodule
