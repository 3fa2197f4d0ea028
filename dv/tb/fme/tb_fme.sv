module tb_fme;
  import gv_pkg::*;
  import gv_ime_pkg::*;
  import gv_fme_pkg::*;
  import tb_fme_dpi::*;

  localparam int ClockHalf = 5;
  localparam longint WatchdogCycles = 3000000;
  localparam int StallCycles = 20000;
  localparam int PredWords = 48;

  // model argument and result slots
  localparam int ArgMbX = 0;
  localparam int ArgMbY = 1;
  localparam int ArgQp = 2;
  localparam int ArgWork = 3;
  localparam int ArgImeX = 4;
  localparam int ArgImeY = 5;
  localparam int ArgNbr = 6;

  localparam int ResMvpX = 0;
  localparam int ResMvpY = 1;
  localparam int ResSkipX = 2;
  localparam int ResSkipY = 3;
  localparam int ResSkipCost = 4;
  localparam int ResMvX = 5;
  localparam int ResMvY = 6;
  localparam int ResSatd = 7;
  localparam int ResCost = 8;
  localparam int ResForced = 9;
  localparam int ResForcedKind = 10;

  localparam int WorkRefine = 0;
  localparam int WorkStill = 1;
  localparam int WorkSkipOnly = 2;
  localparam int WorkBypass = 3;

  typedef enum int {
    VEC_SMALL,
    VEC_EDGE,
    VEC_SHIFT
  } vec_mode_e;

  typedef enum int {
    MIX_REFINE,
    MIX_STILL,
    MIX_ALL
  } work_mix_e;

  typedef struct {
    gv_mb_rec_t  rec;
    gv_ime_res_t ime;
    gv_fme_ctx_t ctx;
    bit          stale;
    longint      start;
    longint      refused;
    bit          seen;
  } mb_t;

  typedef struct {
    bit       buffer;
    bit [7:0] data[PredWords][16];
  } pred_t;

  typedef struct {
    gv_fme_dec_t dec;
    longint      due;
  } dec_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  gv_mb_if mb_in ();
  gv_mb_if mb_out ();
  gv_ime_res_t ime_in;
  gv_fme_ctx_t ctx_in;
  gv_fme_res_t res_out;
  logic dec_valid;
  gv_fme_dec_t dec;
  gv_win_rd_if win ();
  gv_win_crd_if cwin ();
  gv_src_rd_if src ();
  gv_fme_pred_if pred ();
  gv_flush_if flush ();
  logic idle;

  int unsigned seed = 1;
  int errors = 0;
  longint cycle = 0;
  longint last_progress = 0;

  int cur_mb_x = 0;
  int cur_mb_y = 0;
  int win_ready_percent = 100;
  int out_ready_percent = 100;
  int in_valid_percent = 100;
  int dec_delay_max = 0;
  int read_gap_percent = 0;

  mb_t stim_q[$];
  mb_t exp_q[$];
  dec_t dec_q[$];
  pred_t pred_q[$];

  logic [EpochW-1:0] epoch = '0;
  gv_fme_dec_t last_dec;
  bit expected_buf = 1'b0;
  bit hold = 1'b0;
  bit flush_request = 1'b0;
  int flush_step = 0;
  bit first_after_reset = 1'b0;
  int read_word = 0;
  bit issue_pending = 1'b0;
  int issue_word = 0;
  bit check_pending = 1'b0;
  int check_word = 0;
  int words_checked = 0;

  int taken_after_reset = 0;
  int reset_cycles = 0;
  int flushes_mid_mb = 0;
  int worst_refine = 0;
  int worst_still = 0;
  int results_seen = 0;
  int refined_seen = 0;
  int shift_hits = 0;
  int shift_x = 0;
  int shift_y = 0;

  always #(ClockHalf) clk = ~clk;

  gv_fme u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .mb_in    (mb_in),
      .ime_in   (ime_in),
      .ctx_in   (ctx_in),
      .mb_out   (mb_out),
      .res_out  (res_out),
      .dec_valid(dec_valid),
      .dec      (dec),
      .win      (win),
      .cwin     (cwin),
      .src      (src),
      .pred     (pred),
      .flush    (flush),
      .idle     (idle)
  );

  tb_fme_win u_win (
      .clk          (clk),
      .rst_n        (rst_n),
      .win          (win),
      .mb_x         (cur_mb_x),
      .mb_y         (cur_mb_y),
      .ready_percent(win_ready_percent),
      .seed         (seed ^ 32'h5a5a_0001)
  );

  tb_fme_cwin u_cwin (
      .clk          (clk),
      .rst_n        (rst_n),
      .cwin         (cwin),
      .mb_x         (cur_mb_x),
      .mb_y         (cur_mb_y),
      .ready_percent(win_ready_percent),
      .seed         (seed ^ 32'h5a5a_0002)
  );

  tb_fme_src u_src (
      .clk  (clk),
      .rst_n(rst_n),
      .src  (src),
      .mb_x (cur_mb_x),
      .mb_y (cur_mb_y)
  );

  function automatic void report(input string text);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, text);
    end
  endfunction

  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic int work_of(input gv_mb_rec_t rec);
    if (rec.pic_type == PIC_P && !rec.filler && !rec.still) return WorkRefine;
    if (rec.pic_type == PIC_P && !rec.filler) return WorkStill;
    if (rec.pic_type == PIC_P || rec.pic_type == PIC_P_SKIP) return WorkSkipOnly;
    return WorkBypass;
  endfunction

  // model of one MB, with neighbour A from the last decision
  function automatic gv_fme_res_t expected_of(input mb_t mb, input gv_fme_res_t seen,
                                              output bit [7:0] words[PredWords][16]);
    gv_fme_res_t res;
    gv_ime_nbr_t nbr[4];
    int work;
    res  = '0;
    work = work_of(mb.rec);
    for (int word = 0; word < PredWords; word++) begin
      for (int k = 0; k < 16; k++) begin
        words[word][k] = '0;
      end
    end
    if (work == WorkBypass) begin
      return res;
    end

    nbr[0].avail = (mb.rec.mb_x != 0) && (mb.rec.mb_addr != mb.rec.slice_first_mb);
    nbr[0].inter = last_dec.inter;
    nbr[0].mv_x = last_dec.mv_x;
    nbr[0].mv_y = last_dec.mv_y;
    nbr[1] = mb.ctx.above;
    nbr[2] = mb.ctx.above_right;
    nbr[3] = mb.ctx.above_left;

    void'(gv_fme_model_arg(ArgMbX, int'(mb.rec.mb_x)));
    void'(gv_fme_model_arg(ArgMbY, int'(mb.rec.mb_y)));
    void'(gv_fme_model_arg(ArgQp, int'(mb.rec.qp)));
    void'(gv_fme_model_arg(ArgWork, work));
    void'(gv_fme_model_arg(ArgImeX, int'(mb.ime.mv_x)));
    void'(gv_fme_model_arg(ArgImeY, int'(mb.ime.mv_y)));
    for (int n = 0; n < 4; n++) begin
      void'(gv_fme_model_arg(ArgNbr + 4 * n, int'(nbr[n].avail)));
      void'(gv_fme_model_arg(ArgNbr + 4 * n + 1, int'(nbr[n].inter)));
      void'(gv_fme_model_arg(ArgNbr + 4 * n + 2, int'(nbr[n].mv_x)));
      void'(gv_fme_model_arg(ArgNbr + 4 * n + 3, int'(nbr[n].mv_y)));
    end
    void'(gv_fme_model_run());

    res.inter = 1'b1;
    res.forced = 1'(gv_fme_model_res(ResForced));
    res.forced_kind = res.forced ? mb_kind_e'(gv_fme_model_res(ResForcedKind)) : seen.forced_kind;
    res.buf_id = expected_buf;
    res.mv_x = MvW'(gv_fme_model_res(ResMvX));
    res.mv_y = MvW'(gv_fme_model_res(ResMvY));
    res.satd = SatdW'(gv_fme_model_res(ResSatd));
    res.cost = FmeCostW'(gv_fme_model_res(ResCost));
    res.mvp_x = MvW'(gv_fme_model_res(ResMvpX));
    res.mvp_y = MvW'(gv_fme_model_res(ResMvpY));
    res.skip_mv_x = MvW'(gv_fme_model_res(ResSkipX));
    res.skip_mv_y = MvW'(gv_fme_model_res(ResSkipY));
    res.skip_cost = SatdW'(gv_fme_model_res(ResSkipCost));
    for (int word = 0; word < PredWords; word++) begin
      for (int k = 0; k < 16; k++) begin
        words[word][k] = 8'(gv_fme_model_pred(word, k));
      end
    end
    return res;
  endfunction

  function automatic string res_text(input gv_fme_res_t res);
    return $sformatf(
        "inter %0d forced %0d kind %0d buf %0d mv (%0d,%0d) satd %0d cost %0d mvp (%0d,%0d) skip (%0d,%0d) skip_cost %0d",
        res.inter,
        res.forced,
        res.forced_kind,
        res.buf_id,
        int'(res.mv_x),
        int'(res.mv_y),
        res.satd,
        res.cost,
        int'(res.mvp_x),
        int'(res.mvp_y),
        int'(res.skip_mv_x),
        int'(res.skip_mv_y),
        res.skip_cost
    );
  endfunction

  task automatic clear_state();
    exp_q.delete();
    dec_q.delete();
    pred_q.delete();
    last_dec      = '0;
    expected_buf  = 1'b0;
    read_word     = 0;
    words_checked = 0;
    issue_pending = 1'b0;
    check_pending = 1'b0;
  endtask

  // result, decision and prediction buffer side
  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (!rst_n) begin
      clear_state();
      mb_out.ready <= 1'b0;
      dec_valid <= 1'b0;
      dec <= '0;
      pred.rd_valid <= 1'b0;
      pred.rd_buf <= 1'b0;
      pred.rd_word <= '0;
      pred.release_buf <= 1'b0;
      flush.flush <= 1'b0;
      flush_step = 0;
      first_after_reset = 1'b1;
      reset_cycles++;
      if (reset_cycles > 1 && (mb_in.ready || mb_out.valid || win.req_valid || cwin.req_valid ||
                               src.req_valid)) begin
        report("a ready or valid output high in reset");
      end
    end else begin
      if (first_after_reset && mb_in.valid) begin
        if (!mb_in.ready) begin
          report("mb_in.ready low in the first cycle after reset");
        end else begin
          taken_after_reset++;
        end
      end
      first_after_reset = 1'b0;
      reset_cycles = 0;

      // input handshake
      if (mb_in.valid && mb_in.ready) begin
        cur_mb_x <= int'(mb_in.rec.mb_x);
        cur_mb_y <= int'(mb_in.rec.mb_y);
        if (mb_in.rec.epoch == flush.epoch) begin
          mb_t entry;
          entry.rec = mb_in.rec;
          entry.ime = ime_in;
          entry.ctx = ctx_in;
          entry.stale = 1'b0;
          entry.start = -1;
          entry.refused = 0;
          entry.seen = 1'b0;
          exp_q.push_back(entry);
        end
      end

      // start and refused cycles of the MB in the unit
      if (exp_q.size() != 0 && !exp_q[$].seen) begin
        if (src.req_valid && exp_q[$].start < 0) begin
          exp_q[$].start = cycle;
        end
        if (exp_q[$].start >= 0 && ((win.req_valid && !win.req_ready) ||
                                    (cwin.req_valid && !cwin.req_ready))) begin
          exp_q[$].refused++;
        end
      end
      if (mb_out.valid && exp_q.size() != 0 && !exp_q[0].seen) begin
        int spent;
        exp_q[0].seen = 1'b1;
        spent = int'(cycle - exp_q[0].start - exp_q[0].refused);
        if (exp_q[0].start >= 0) begin
          if (work_of(exp_q[0].rec) == WorkRefine) begin
            worst_refine = (spent > worst_refine) ? spent : worst_refine;
          end else if (work_of(exp_q[0].rec) != WorkBypass) begin
            worst_still = (spent > worst_still) ? spent : worst_still;
          end
          if (spent > int'(FmeCycleBound)) begin
            report($sformatf("MB %0d took %0d cycles", exp_q[0].rec.mb_addr, spent));
          end
        end
      end

      // output handshake
      if (mb_out.valid && mb_out.ready) begin
        last_progress = cycle;
        if (exp_q.size() == 0) begin
          report("result without an accepted MB");
        end else begin
          mb_t         entry;
          gv_fme_res_t expected;
          pred_t       words;
          dec_t        decision;
          entry = exp_q.pop_front();
          results_seen++;
          if (mb_out.rec != entry.rec) begin
            report($sformatf(
                   "MB %0d record changed to MB %0d", entry.rec.mb_addr, mb_out.rec.mb_addr));
          end
          expected = expected_of(entry, res_out, words.data);
          if (res_out != expected) begin
            report($sformatf(
                   "MB %0d (%0d,%0d) qp %0d work %0d ime (%0d,%0d)\n  expected %s\n  seen     %s",
                   entry.rec.mb_addr,
                   entry.rec.mb_x,
                   entry.rec.mb_y,
                   entry.rec.qp,
                   work_of(
                       entry.rec
                   ),
                   int'(entry.ime.mv_x),
                   int'(entry.ime.mv_y),
                   res_text(
                       expected
                   ),
                   res_text(
                       res_out
                   )
                   ));
          end
          if (work_of(entry.rec) == WorkRefine) begin
            refined_seen++;
            if (res_out.mv_x == MvW'(shift_x) && res_out.mv_y == MvW'(shift_y)) begin
              shift_hits++;
            end
          end
          if (expected.inter) begin
            words.buffer = expected_buf;
            pred_q.push_back(words);
            expected_buf = !expected_buf;
          end

          // the decision: chosen, P_Skip or intra
          decision.due = cycle + rand_range(0, dec_delay_max);
          decision.dec = '0;
          if (expected.inter) begin
            case ($urandom % 4)
              0: decision.dec = '0;
              1: begin
                decision.dec.inter = 1'b1;
                decision.dec.mv_x  = expected.skip_mv_x;
                decision.dec.mv_y  = expected.skip_mv_y;
              end
              default: begin
                decision.dec.inter = 1'b1;
                decision.dec.mv_x  = expected.mv_x;
                decision.dec.mv_y  = expected.mv_y;
              end
            endcase
          end
          dec_q.push_back(decision);
        end
      end

      // prediction buffer read, data sampled two edges after the request is driven
      if (check_pending && pred_q.size() != 0) begin
        for (int k = 0; k < 16; k++) begin
          if (pred.rd_data[k] !== pred_q[0].data[check_word][k]) begin
            report($sformatf(
                   "buffer %0d word %0d sample %0d expected %0d seen %0d",
                   pred_q[0].buffer,
                   check_word,
                   k,
                   pred_q[0].data[check_word][k],
                   pred.rd_data[k]
                   ));
            break;
          end
        end
        words_checked++;
      end
      check_pending = issue_pending;
      check_word = issue_word;
      issue_pending = 1'b0;
      pred.rd_valid <= 1'b0;
      pred.release_buf <= 1'b0;
      if (!hold && pred_q.size() != 0) begin
        if (words_checked == PredWords) begin
          pred.release_buf <= 1'b1;
          void'(pred_q.pop_front());
          read_word = 0;
          words_checked = 0;
          check_pending = 1'b0;
        end else if (read_word < PredWords && ($urandom % 100) >= read_gap_percent) begin
          pred.rd_valid <= 1'b1;
          pred.rd_buf   <= pred_q[0].buffer;
          pred.rd_word  <= PredWordW'(read_word);
          issue_pending = 1'b1;
          issue_word    = read_word;
          read_word++;
        end
      end

      // decisions in order
      dec_valid <= 1'b0;
      if (!hold && dec_q.size() != 0 && cycle >= dec_q[0].due) begin
        dec_t decision;
        decision = dec_q.pop_front();
        dec_valid <= 1'b1;
        dec <= decision.dec;
        last_dec = decision.dec;
      end

      // flush: quiet one cycle, pulse, then forget
      flush.flush <= 1'b0;
      case (flush_step)
        1: begin
          if (exp_q.size() != 0 && exp_q[$].start >= 0 && !exp_q[$].seen) begin
            flushes_mid_mb++;
          end
          flush.flush <= 1'b1;
          flush.epoch <= flush.epoch + 1'b1;
          flush_step = 2;
        end
        2: begin
          if (mb_in.ready) begin
            report("mb_in.ready high in the flush cycle");
          end
          clear_state();
          hold       = 1'b0;
          flush_step = 0;
        end
        default: begin
          if (flush_request) begin
            flush_request = 1'b0;
            hold          = 1'b1;
            flush_step    = 1;
          end
        end
      endcase

      mb_out.ready <= !hold && (($urandom % 100) < out_ready_percent);
    end
  end

  // input driver, which also offers records in reset
  always @(posedge clk) begin
    if (!mb_in.valid || mb_in.ready) begin
      if (stim_q.size() != 0 && ($urandom % 100) < in_valid_percent) begin
        mb_t entry;
        entry = stim_q.pop_front();
        entry.rec.epoch = entry.stale ? flush.epoch - 1'b1 : flush.epoch;
        mb_in.valid <= 1'b1;
        mb_in.rec   <= entry.rec;
        ime_in      <= entry.ime;
        ctx_in      <= entry.ctx;
      end else begin
        mb_in.valid <= 1'b0;
      end
    end
  end

  // neighbour and vector generators
  function automatic int random_mv(input vec_mode_e mode, input int limit, input int shift);
    case (mode)
      VEC_EDGE: begin
        case ($urandom % 3)
          0: return limit;
          1: return -limit;
          default: return rand_range(-limit, limit);
        endcase
      end
      VEC_SHIFT: return shift + rand_range(-6, 6);
      default:   return rand_range(-40, 40);
    endcase
  endfunction

  function automatic gv_ime_nbr_t random_nbr(input vec_mode_e mode);
    gv_ime_nbr_t nbr;
    nbr.avail = ($urandom % 5) != 0;
    nbr.inter = ($urandom % 4) != 0;
    nbr.mv_x  = MvW'(random_mv(mode, MvLimitX, shift_x));
    nbr.mv_y  = MvW'(random_mv(mode, MvLimitY, shift_y));
    if (($urandom % 6) == 0) begin
      nbr.mv_x = '0;
      nbr.mv_y = '0;
    end
    return nbr;
  endfunction

  function automatic int integer_mv(input vec_mode_e mode, input int range, input int shift);
    int value;
    case (mode)
      VEC_EDGE: begin
        case ($urandom % 3)
          0: value = range;
          1: value = -range;
          default: value = rand_range(-range, range);
        endcase
      end
      VEC_SHIFT: value = ((shift + 2) >>> 2) + rand_range(-1, 1);
      default:   value = rand_range(-8, 8);
    endcase
    return 4 * value;
  endfunction

  // one picture of MBs in raster order, with random slices
  task automatic queue_picture(input int mb_cols, input int mb_rows, input vec_mode_e mode,
                               input work_mix_e mix, input int qp_fixed, input int stale_percent);
    int slice_first = 0;
    for (int mb_y = 0; mb_y < mb_rows; mb_y++) begin
      for (int mb_x = 0; mb_x < mb_cols; mb_x++) begin
        mb_t entry;
        int  addr;
        int  qp_choice;
        addr = mb_y * mb_cols + mb_x;
        if (addr != 0 && ($urandom % 10) == 0) begin
          slice_first = addr;
        end
        entry = '{default: 0};
        entry.rec.mb_addr = MbAddrW'(addr);
        entry.rec.mb_x = MbXW'(mb_x);
        entry.rec.mb_y = MbYW'(mb_y);
        entry.rec.slice_first_mb = MbAddrW'(slice_first);
        entry.rec.first_in_slice = (addr == slice_first);
        qp_choice = int'($urandom % 4);
        entry.rec.qp = QpW'((qp_fixed >= 0) ? qp_fixed : (qp_choice == 0 ? 0 :
                                                         (qp_choice == 1 ? 26 :
                                                         (qp_choice == 2 ? 51 : rand_range(0, 51))))
            );
        entry.rec.pic_type = PIC_P;
        entry.rec.stream = STREAM_MAIN;
        entry.rec.zero_sad = SadW'($urandom);
        entry.rec.moving = 1'($urandom);
        entry.rec.roi = 1'($urandom);
        if (mix == MIX_STILL) begin
          entry.rec.still  = 1'b1;
          entry.rec.filler = ($urandom % 4) == 0;
        end else if (mix == MIX_ALL) begin
          case ($urandom % 8)
            0: entry.rec.still = 1'b1;
            1: entry.rec.filler = 1'b1;
            2: entry.rec.pic_type = PIC_P_SKIP;
            3: entry.rec.pic_type = PIC_IDR;
            4: entry.rec.pic_type = PIC_NONE;
            default: ;
          endcase
        end
        entry.ime.mv_x = MvW'(integer_mv(mode, SearchRangeX, shift_x));
        entry.ime.mv_y = MvW'(integer_mv(mode, SearchRangeY, shift_y));
        entry.ime.cost = CostW'($urandom);
        entry.ime.sad = SadW'($urandom);
        entry.ime.mvp_x = MvW'($urandom);
        entry.ime.mvp_y = MvW'($urandom);
        entry.ime.candidates = CandW'($urandom);
        entry.ctx.above = random_nbr(mode);
        entry.ctx.above_right = random_nbr(mode);
        entry.ctx.above_left = random_nbr(mode);
        entry.stale = ($urandom % 100) < stale_percent;
        entry.start = -1;
        stim_q.push_back(entry);
      end
    end
  endtask

  task automatic wait_drained();
    last_progress = cycle;
    while (stim_q.size() != 0 || exp_q.size() != 0 || dec_q.size() != 0 || pred_q.size() != 0 ||
           mb_in.valid || flush_step != 0) begin
      @(posedge clk);
      if (cycle - last_progress > StallCycles) begin
        report($sformatf("no result for %0d cycles, %0d MBs waiting", StallCycles, exp_q.size()));
        stim_q.delete();
        finish_test();
      end
    end
    repeat (4) @(posedge clk);
    if (!idle) begin
      report("idle low with no MB in the unit");
    end
  endtask

  task automatic scenario(input string name, input int kind, input int width, input int height,
                          input vec_mode_e mode, input work_mix_e mix, input int qp_fixed,
                          input int stale_percent);
    gv_fme_model_picture(width, height, kind, int'($urandom), shift_x, shift_y);
    queue_picture(width / 16, height / 16, mode, mix, qp_fixed, stale_percent);
    wait_drained();
    $display("scenario %-10s done at cycle %0d, %0d errors", name, cycle, errors);
  endtask

  task automatic finish_test();
    $display("flushes in mid-MB %0d, MBs taken in the first cycle after reset %0d", flushes_mid_mb,
             taken_after_reset);
    $display("worst cycles per MB: refined %0d, still %0d (bound %0d); %0d results, %0d refined",
             worst_refine, worst_still, FmeCycleBound, results_seen, refined_seen);
    gv_tb_pkg::end_run(errors);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    mb_in.valid = 1'b0;
    flush.flush = 1'b0;
    flush.epoch = '0;
    last_dec = '0;

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // random content with the window always ready, for the cycle bound
    scenario("random", 0, 96, 64, VEC_SMALL, MIX_REFINE, -1, 0);

    // backpressure everywhere
    win_ready_percent = 70;
    out_ready_percent = 60;
    in_valid_percent = 70;
    dec_delay_max = 20;
    read_gap_percent = 30;
    scenario("smooth", 1, 96, 64, VEC_SMALL, MIX_REFINE, -1, 0);

    // known quarter-pel motion
    shift_x = rand_range(-40, 40);
    shift_y = rand_range(-24, 24);
    shift_hits = 0;
    refined_seen = 0;
    scenario("shift", 2, 96, 64, VEC_SHIFT, MIX_REFINE, 0, 0);
    $display("shift (%0d,%0d) found in %0d of %0d refined MBs", shift_x, shift_y, shift_hits,
             refined_seen);

    // search range edges and past the picture corners
    scenario("edges", 1, 64, 48, VEC_EDGE, MIX_REFINE, -1, 0);
    scenario("edges_rnd", 0, 64, 32, VEC_EDGE, MIX_ALL, -1, 0);

    // still, filler, skip-only and bypassed MBs, QP 0, 26 and 51
    scenario("still", 1, 96, 48, VEC_SMALL, MIX_STILL, -1, 0);
    scenario("flat", 3, 64, 32, VEC_SMALL, MIX_ALL, -1, 0);
    scenario("qp0", 1, 64, 32, VEC_SMALL, MIX_ALL, 0, 0);
    scenario("qp26", 0, 64, 32, VEC_EDGE, MIX_REFINE, 26, 0);
    scenario("qp51", 1, 64, 32, VEC_SMALL, MIX_REFINE, 51, 0);

    // a larger picture with a slow window
    win_ready_percent = 25;
    scenario("wide", 1, 256, 128, VEC_EDGE, MIX_ALL, -1, 0);
    win_ready_percent = 70;

    // records of an old epoch are dropped
    scenario("stale", 1, 96, 32, VEC_SMALL, MIX_ALL, -1, 25);

    // flushes in mid-MB
    for (int round = 0; round < 4; round++) begin
      win_ready_percent = (round == 3) ? 20 : 70;
      gv_fme_model_picture(96, 64, 1, int'($urandom), 0, 0);
      queue_picture(6, 4, VEC_SMALL, MIX_ALL, -1, 0);
      repeat (rand_range(200, 3000)) @(posedge clk);
      flush_request = 1'b1;
      wait_drained();
      $display("scenario flush       done at cycle %0d, %0d errors", cycle, errors);
    end

    // reset in mid-MB, then an MB in the first cycle after reset
    for (int round = 0; round < 2; round++) begin
      gv_fme_model_picture(96, 64, 0, int'($urandom), 0, 0);
      queue_picture(6, 4, VEC_SMALL, MIX_REFINE, -1, 0);
      in_valid_percent = 100;
      repeat (rand_range(300, 2000)) @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      wait_drained();
      $display("scenario reset       done at cycle %0d, %0d errors", cycle, errors);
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
