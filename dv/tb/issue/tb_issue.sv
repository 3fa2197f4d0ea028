module tb_issue;
  import gv_pkg::*;
  import gv_tb_pkg::*;
  import gv_ime_pkg::*;
  import gv_fme_pkg::*;

  localparam int unsigned WatchdogCycles = 600000;
  localparam int unsigned StallCycles = 5000;
  localparam int unsigned NumPictures = 100;
  localparam int unsigned InitResetCycles = 4;
  localparam int unsigned MaxResetCycles = 4;
  localparam int unsigned ImeBufferDepth = 2;
  localparam int unsigned DownstreamDepth = 4;
  localparam int unsigned AdvCooldown = 2;
  // rate control decides row n at the commit of MB n * cols - DecideLead and
  // answers up to MaxDecideLag cycles later
  localparam int DecideLead = 7;
  localparam int unsigned MaxDecideLag = 120;
  localparam int unsigned StoreColumns = MaxMbCols;
  localparam int unsigned EndIdleCycles = 200;

  // first picture: steady flow with fixed stage times, to measure the issue overhead
  localparam int unsigned FastCols = 20;
  localparam int unsigned FastRows = 4;
  localparam int unsigned FastBusy = 40;
  localparam int unsigned FastCommitLatency = 24;
  localparam int unsigned OverheadLimit = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // unit under test
  logic                      run_start;
  gv_pic_t                   run_pic;
  logic        [MbAddrW-1:0] run_mb_addr;
  logic        [   MbXW-1:0] run_mb_x;
  logic        [   MbYW-1:0] run_mb_y;
  logic                      run_first_in_slice;
  logic                      run_force_pcm;
  logic                      run_window;
  logic                      run_stop;
  logic                      s1_adv_valid;
  logic                      s1_adv_ready;
  logic                      src_next_ready;
  logic                      src_bad;
  logic                      s1_bad;
  logic                      s2_bad;
  gv_ime_ctx_t               s1_ctx;
  gv_ime_res_t               ime_res;
  logic                      s2_adv_valid;
  logic                      s2_adv_ready;
  logic                      s2_release;
  gv_ime_res_t               s2_ime_res;
  gv_fme_ctx_t               s2_ctx;
  logic                      idle;

  gv_flush_if flush_if ();
  gv_commit_if commit_if ();
  gv_rowqp_if rowqp_if ();
  gv_nbr_rd_if nbr_issue_if ();
  gv_nbr_rd_if nbr_s3_if ();
  gv_mb_if s1_if ();
  gv_mb_if ime_out_if ();
  gv_mb_if s2_if ();

  gv_issue u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .run_start         (run_start),
      .run_pic           (run_pic),
      .run_mb_addr       (run_mb_addr),
      .run_mb_x          (run_mb_x),
      .run_mb_y          (run_mb_y),
      .run_first_in_slice(run_first_in_slice),
      .run_force_pcm     (run_force_pcm),
      .run_window        (run_window),
      .run_stop          (run_stop),
      .flush             (flush_if),
      .commit            (commit_if),
      .row_qp            (rowqp_if),
      .nbr_rd            (nbr_issue_if),
      .s1_adv_valid      (s1_adv_valid),
      .s1_adv_ready      (s1_adv_ready),
      .src_next_ready    (src_next_ready),
      .src_bad           (src_bad),
      .s1_bad            (s1_bad),
      .s1_mb             (s1_if),
      .s1_ctx            (s1_ctx),
      .ime_out           (ime_out_if),
      .ime_res           (ime_res),
      .s2_adv_valid      (s2_adv_valid),
      .s2_adv_ready      (s2_adv_ready),
      .s2_bad            (s2_bad),
      .s2_release        (s2_release),
      .s2_mb             (s2_if),
      .s2_ime_res        (s2_ime_res),
      .s2_ctx            (s2_ctx),
      .idle              (idle)
  );

  gv_nbr u_nbr (
      .clk     (clk),
      .rst_n   (rst_n),
      .commit  (commit_if),
      .rd_issue(nbr_issue_if),
      .rd_s3   (nbr_s3_if)
  );

  typedef struct packed {
    logic                  inter;
    logic signed [MvW-1:0] mv_x;
    logic signed [MvW-1:0] mv_y;
  } motion_t;

  typedef struct packed {
    gv_mb_rec_t  rec;
    gv_ime_res_t res;
  } ime_result_t;

  typedef struct {
    gv_mb_rec_t  rec;
    int unsigned picture;
    longint      due;
  } downstream_t;

  typedef struct {
    longint      due;
    int unsigned picture;
    int          row;
  } decision_t;

  typedef enum {
    SEQ_GAP,
    SEQ_RUN,
    SEQ_REPLAY,
    SEQ_FLUSHED,
    SEQ_ABORT
  } seq_state_e;

  int unsigned seed = 1;
  int unsigned errors = 0;
  longint cycle = 0;

  // sequencer
  seq_state_e seq_state = SEQ_GAP;
  int unsigned seq_wait = 0;
  gv_pic_t picture;
  int unsigned picture_id = 0;
  int unsigned pictures_started = 0;
  int unsigned pictures_done = 0;
  int unsigned pictures_aborted = 0;
  int cols = 4;
  int rows = 2;
  int total = 8;
  logic pic_window = 1'b0;
  logic [EpochW-1:0] epoch = '0;
  int slice_first = 0;
  logic fast_mode = 1'b0;
  logic abort_planned = 1'b0;
  int abort_at = 0;
  int replay_mb = 0;
  commit_kind_e replay_kind = COMMIT_REPLAY_CAP;
  int unsigned runs = 0;
  int unsigned replays = 0;

  // expected issue order of the run
  logic run_active = 1'b0;
  logic run_first = 1'b0;
  logic run_fis = 1'b0;
  logic run_pcm = 1'b0;
  int next_issue = 0;
  int issued = 0;
  int unsigned qp_table[MaxMbRows];
  logic [MaxMbRows-1:0] row_asked;

  // commits of the current picture
  int committed = 0;
  motion_t committed_motion[int];
  gv_nbr_t column_model[StoreColumns];
  logic [StoreColumns-1:0] column_known = '0;

  // stubs
  logic ime_busy = 1'b0;
  int unsigned ime_count = 0;
  gv_mb_rec_t ime_rec;
  ime_result_t ime_buffer[$];
  longint ime_free_since = 0;
  logic fme_busy = 1'b0;
  int unsigned fme_count = 0;
  gv_mb_rec_t fme_rec;
  int unsigned fme_picture = 0;
  gv_fme_ctx_t s1_contexts[$];
  int s1_addresses[$];
  downstream_t downstream[$];
  logic win_started = 1'b0;
  int win_total = 0;
  int s1_pos = 0;
  int s2_pos = 0;
  int unsigned s1_cool = 0;
  int unsigned s2_cool = 0;
  logic win_held = 1'b0;
  int unsigned win_stall = 0;
  int unsigned win_hold = 0;
  logic src_active = 1'b0;
  int src_held = 0;
  int unsigned src_delay = 0;
  logic rc_active = 1'b0;
  int unsigned rc_picture = 0;
  int rc_rows_final = 0;
  decision_t decisions[$];
  logic s3_due = 1'b0;
  int unsigned same_cycle_reads = 0;
  int s3_column = 0;
  logic s3_known = 1'b0;
  gv_nbr_t s3_expect;

  // commit driven in this cycle
  logic commit_drive = 1'b0;
  downstream_t commit_entry;

  // random rates of the current picture
  int unsigned ime_max = 40;
  int unsigned fme_max = 40;
  int unsigned win_percent = 70;
  int unsigned src_max = 10;
  int unsigned commit_percent = 60;
  int unsigned commit_latency = 20;
  int unsigned replay_percent = 2;

  // failed reads of the picture, by MB: the source, the S1 window and the S2
  // window (chroma), the same at every refetch
  bit bad_src[];
  bit bad_s1[];
  bit bad_s2[];
  int unsigned fillers_s1 = 0;
  int unsigned fillers_s2 = 0;
  int unsigned bad_pictures = 0;

  // reset in mid-traffic
  int unsigned reset_picture = 0;
  int reset_mb = 0;
  int unsigned reset_hold = InitResetCycles;
  logic reset_done = 1'b0;
  logic start_after_reset = 1'b0;

  // measurements
  longint overhead_sum = 0;
  int unsigned overhead_count = 0;
  longint fast_first = 0;
  longint fast_last = 0;
  int unsigned interlock_waits = 0;
  int unsigned stale_banks = 0;
  logic request_seen = 1'b0;
  int unsigned end_wait = 0;
  int unsigned request_run = 0;

  function automatic logic [31:0] random_word();
    return $urandom;
  endfunction

  task automatic report(input string text);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  task automatic finish_test();
    errors += gv_chk_pkg::failures;
    $display(
        "tb_issue: %0d pictures (%0d aborted, %0d with read errors), %0d runs, %0d replays, %0d fillers at S1 and %0d at S2, overhead %0d.%01d cycles per MB over %0d MBs, %0d interlock waits, %0d advances kept across a flush",
        pictures_done, pictures_aborted, bad_pictures, runs, replays, fillers_s1, fillers_s2,
        (overhead_count == 0) ? 0 : overhead_sum / overhead_count,
        (overhead_count == 0) ? 0 : ((overhead_sum * 10) / overhead_count) % 10, overhead_count,
        interlock_waits, stale_banks);
    $display("tb_issue: %0d S3 reads of a column in the cycle of its commit", same_cycle_reads);
    if (same_cycle_reads == 0) report("no S3 read met a commit of its column");
    gv_tb_pkg::end_run(errors);
  endtask

  // model of the rules: search mode and above neighbours
  function automatic ime_mode_e expected_mode(input logic force_pcm);
    if (picture.pic_type == PIC_P) return force_pcm ? IME_ZERO_ONLY : IME_SEARCH;
    if (picture.pic_type == PIC_IDR && pic_window) return IME_ZERO_ONLY;
    return IME_BYPASS;
  endfunction

  function automatic gv_ime_nbr_t expected_nbr(input int addr, input logic present);
    gv_ime_nbr_t nbr;
    nbr = '0;
    if (present && addr >= slice_first) begin
      nbr.avail = 1'b1;
      if (committed_motion.exists(addr)) begin
        nbr.inter = committed_motion[addr].inter;
        nbr.mv_x  = committed_motion[addr].mv_x;
        nbr.mv_y  = committed_motion[addr].mv_y;
      end
    end
    return nbr;
  endfunction

  function automatic string nbr_text(input gv_ime_nbr_t nbr);
    return $sformatf("avail %b inter %b mv (%0d, %0d)", nbr.avail, nbr.inter, nbr.mv_x, nbr.mv_y);
  endfunction

  task automatic check_nbr(input string name, input gv_ime_nbr_t got, input gv_ime_nbr_t want,
                           input int addr, input logic data_known);
    if (got.avail !== want.avail || (data_known && got !== want)) begin
      report(
          $sformatf(
          "MB %0d neighbour %s: %s, expected %s", issued_addr(), name, nbr_text(got), nbr_text(want)
          ));
    end
    if (want.avail && !committed_motion.exists(addr)) begin
      report($sformatf("MB %0d neighbour %s (MB %0d) not committed", issued_addr(), name, addr));
    end
  endtask

  function automatic int issued_addr();
    return int'(s1_if.rec.mb_addr);
  endfunction

  // picture setup
  task automatic new_picture();
    int unsigned kind;
    logic [$bits(gv_pic_t)-1:0] raw;
    raw = '0;
    for (int i = 0; i < $bits(gv_pic_t); i += 32) raw = (raw << 32) | random_word();
    picture = raw;
    fast_mode = (pictures_started == 0);
    kind = $urandom % 8;
    if (fast_mode) begin
      cols = FastCols;
      rows = FastRows;
    end else if (pictures_started == 1) begin
      cols = MaxMbCols;
      rows = 2;
    end else if (kind == 0) begin
      cols = pick(4, 30);
      rows = pick(2, 4);
    end else begin
      cols = pick(4, 8);
      rows = pick(2, 5);
    end
    total = cols * rows;
    picture.mb_cols = MbXW'(cols);
    picture.mb_rows = MbRowsW'(rows);
    kind = $urandom % 8;
    if (fast_mode || kind < 4) begin
      picture.pic_type = PIC_P;
      pic_window = 1'b1;
    end else if (kind < 6) begin
      picture.pic_type = PIC_IDR;
      pic_window = chance(50);
    end else begin
      picture.pic_type = PIC_P_SKIP;
      pic_window = 1'b1;
    end
    picture.stream = stream_e'($urandom % NumStreams);
    foreach (qp_table[row]) qp_table[row] = pick(0, QpMax);
    committed_motion.delete();
    committed = 0;
    picture_id++;
    pictures_started++;

    if (fast_mode) begin
      ime_max = 0;
      fme_max = 0;
      win_percent = 100;
      src_max = 0;
      commit_percent = 100;
      commit_latency = FastCommitLatency;
      replay_percent = 0;
      abort_planned = 1'b0;
    end else begin
      ime_max = pick(0, 3) * 20;
      fme_max = pick(0, 3) * 20;
      win_percent = pick(20, 100);
      src_max = pick(0, 20);
      commit_percent = pick(20, 100);
      commit_latency = pick(0, 60);
      replay_percent = pick(0, 6);
      abort_planned = chance(12);
      abort_at = pick(0, total - 1);
    end
    if (pictures_started == reset_picture) begin
      reset_mb = pick(0, total - 1);
    end
    draw_bad();

    // the rate control answers for this picture from now on
    rc_active = 1'b1;
    rc_picture = picture_id;
    rc_rows_final = (DecideLead - 1) / cols + 1;
    slice_first = 0;
    drive_run_start(0, 1'b1, 1'b0);
  endtask

  // a third of the pictures meet read errors, in a few MBs each
  task automatic draw_bad();
    int unsigned percent;
    percent = (!fast_mode && chance(35)) ? pick(1, 12) : 0;
    if (percent != 0) bad_pictures++;
    bad_src = new[total];
    bad_s1  = new[total];
    bad_s2  = new[total];
    for (int k = 0; k < total; k++) begin
      bad_src[k] = chance(percent);
      bad_s1[k]  = chance(percent);
      bad_s2[k]  = bad_s1[k] || chance(percent);
    end
  endtask

  // an MB is a filler when it or an MB to its left in its row needs failed
  // data, unless it is forced to I_PCM; S1 knows the source and its own window
  function automatic logic expected_filler(input int addr, input logic force_pcm,
                                           input logic with_s2);
    int row_start;
    if (force_pcm) return 1'b0;
    row_start = addr - addr % cols;
    for (int m = row_start; m <= addr; m++) begin
      if (bad_src[m] || (pic_window && (bad_s1[m] || (with_s2 && bad_s2[m])))) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic drive_run_start(input int addr, input logic first_in_slice, input logic force_pcm);
    run_start = 1'b1;
    run_pic = picture;
    run_mb_addr = MbAddrW'(addr);
    run_mb_x = MbXW'(addr % cols);
    run_mb_y = MbYW'(addr / cols);
    run_first_in_slice = first_in_slice;
    run_force_pcm = force_pcm;
    run_window = pic_window;
  endtask

  // effects of a run start on the models, after the edge
  task automatic take_run_start();
    int addr;
    addr = int'(run_mb_addr);
    runs++;
    run_active = 1'b1;
    run_first = 1'b1;
    run_fis = run_first_in_slice;
    run_pcm = run_force_pcm;
    next_issue = addr;
    issued = 0;
    row_asked = '0;
    if (run_first_in_slice) slice_first = addr;
    committed  = addr;
    src_active = 1'b1;
    src_held   = addr;
    src_delay  = pick(0, src_max);
    if (win_held) win_hold = pick(0, 4);
    if (run_window) begin
      win_started = 1'b1;
      win_total = total;
      s1_pos = addr - 1;
      s2_pos = addr - 1;
      s1_cool = AdvCooldown;
      s2_cool = AdvCooldown;
    end
  endtask

  task automatic take_flush();
    // the window now and then stays busy until after the next start, so that
    // an advance left pending completes in the new run
    win_held = chance(50);
    win_hold = 0;
    ime_busy = 1'b0;
    ime_buffer.delete();
    fme_busy = 1'b0;
    s1_contexts.delete();
    s1_addresses.delete();
    downstream.delete();
    run_active = 1'b0;
  endtask

  task automatic clear_models();
    take_flush();
    seq_state = SEQ_GAP;
    seq_wait = 0;
    win_started = 1'b0;
    win_held = 1'b0;
    src_active = 1'b0;
    rc_active = 1'b0;
    decisions.delete();
    column_known = '0;
    s3_due = 1'b0;
    request_seen = 1'b0;
    ime_free_since = cycle;
  endtask

  // sequencer: pictures, replays after a replay report, aborts
  task automatic drive_sequencer();
    case (seq_state)
      SEQ_GAP: begin
        if (pictures_started >= NumPictures) return;
        if (seq_wait > 0) begin
          seq_wait--;
        end else if (!ime_busy && ime_buffer.size() == 0 && s1_contexts.size() == 0 &&
                     !rowqp_if.req_valid) begin
          // rate control answers every row of a picture after its end and
          // before the next setup, so a request left by an abort is answered
          new_picture();
          seq_state = SEQ_RUN;
        end
      end
      SEQ_RUN: begin
        if (abort_planned && next_issue >= abort_at && chance(20)) begin
          run_stop  = 1'b1;
          seq_state = SEQ_ABORT;
          seq_wait  = pick(0, 12);
        end
      end
      SEQ_REPLAY: begin
        if (seq_wait > 0) begin
          seq_wait--;
        end else begin
          epoch = epoch + 1'b1;
          flush_if.flush = 1'b1;
          seq_state = SEQ_FLUSHED;
          seq_wait = pick(0, 6);
        end
      end
      SEQ_FLUSHED: begin
        if (seq_wait > 0) begin
          seq_wait--;
        end else begin
          drive_run_start(replay_mb, replay_kind == COMMIT_REPLAY_CAP,
                          replay_kind == COMMIT_REPLAY_PCM);
          seq_state = SEQ_RUN;
        end
      end
      SEQ_ABORT: begin
        if (seq_wait > 0) begin
          seq_wait--;
        end else begin
          epoch = epoch + 1'b1;
          flush_if.flush = 1'b1;
          pictures_aborted++;
          pictures_done++;
          rc_rows_final = MaxMbRows;
          seq_state = SEQ_GAP;
          seq_wait = pick(0, 10);
        end
      end
      default: begin
      end
    endcase
    flush_if.epoch = epoch;
  endtask

  // stub outputs for this cycle
  task automatic drive_stubs();
    ime_result_t head;
    // integer search
    s1_if.ready = !ime_busy && !flush_if.flush;
    ime_out_if.valid = (ime_buffer.size() != 0) && !flush_if.flush;
    if (ime_buffer.size() != 0) begin
      head = ime_buffer[0];
      ime_out_if.rec = head.rec;
      ime_res = head.res;
    end else begin
      ime_out_if.rec = {random_word(), random_word(), random_word(), random_word()};
      ime_res = {random_word(), random_word(), random_word(), random_word()};
    end

    // sub-pel refinement
    s2_if.ready = !fme_busy && !flush_if.flush;

    // window: low in the start cycle and for two cycles after a start or an advance
    s1_adv_ready = win_started && !win_held && (win_stall == 0) && !(run_start && run_window) && (s1_cool == 0) &&
        (s1_pos + 1 < win_total) && chance(win_percent);
    s2_adv_ready = win_started && !win_held && (win_stall == 0) && !(run_start && run_window) && (s2_cool == 0) &&
        (s2_pos + 1 <= s1_pos) && chance(win_percent);

    // source buffer
    src_next_ready = src_active && (src_delay == 0) && (src_held < total);

    // bad marks, random where they have no meaning
    src_bad = src_next_ready ? bad_src[src_held] : chance(50);
    s1_bad = (win_started && s1_pos >= 0 && s1_pos < total) ? bad_s1[s1_pos] : chance(50);
    s2_bad = (win_started && s2_pos >= 0 && s2_pos < total) ? bad_s2[s2_pos] : chance(50);

    // rate control: a row is final once the MB that decides it has committed
    rowqp_if.req_ready = rc_active && (int'(rowqp_if.row) < rc_rows_final);
    rowqp_if.qp = QpW'(qp_table[rowqp_if.row]);

    // S3 reads of the neighbour store, now and then of the column being
    // committed, whose answer must be the entry before the commit
    nbr_s3_if.req_valid = chance(30);
    nbr_s3_if.req_mb_x = MbXW'(pick(0, StoreColumns - 1));
    if (commit_if.valid && commit_if.commit.kind == COMMIT_OK &&
        column_known[commit_if.commit.rec.mb_x] && chance(
            20
        )) begin
      nbr_s3_if.req_valid = 1'b1;
      nbr_s3_if.req_mb_x  = commit_if.commit.rec.mb_x;
    end
  endtask

  // writer: commit reports in order, now and then a replay
  task automatic drive_commit();
    downstream_t entry;
    gv_commit_t report_value;
    logic [$bits(gv_commit_t)-1:0] raw;
    commit_drive = 1'b0;
    commit_if.valid = 1'b0;
    raw = '0;
    for (int i = 0; i < $bits(gv_commit_t); i += 32) raw = (raw << 32) | random_word();
    commit_if.commit = raw;
    if (flush_if.flush || downstream.size() == 0) return;
    if (!(seq_state == SEQ_RUN || seq_state == SEQ_ABORT || seq_state == SEQ_GAP)) return;
    entry = downstream[0];
    if (entry.due > cycle || !chance(commit_percent)) return;

    report_value = commit_if.commit;
    report_value.rec = entry.rec;
    report_value.kind = COMMIT_OK;
    if (entry.picture == picture_id && seq_state == SEQ_RUN && chance(replay_percent)) begin
      if (!entry.rec.force_pcm && chance(50)) begin
        report_value.kind = COMMIT_REPLAY_PCM;
      end else if (!entry.rec.first_in_slice) begin
        report_value.kind = COMMIT_REPLAY_CAP;
      end
    end
    report_value.mb_kind = mb_kind_e'(pick(0, 4));
    if (report_value.mb_kind == MB_I16 || report_value.mb_kind == MB_I4 ||
        report_value.mb_kind == MB_I_PCM) begin
      report_value.rec.mv_x = '0;
      report_value.rec.mv_y = '0;
    end else begin
      report_value.rec.mv_x = MvW'(pick(0, 400)) - MvW'(200);
      report_value.rec.mv_y = MvW'(pick(0, 200)) - MvW'(100);
    end
    commit_if.valid = 1'b1;
    commit_if.commit = report_value;
    commit_drive = 1'b1;
    commit_entry = entry;
  endtask

  task automatic drive_cycle();
    run_start = 1'b0;
    run_stop = 1'b0;
    flush_if.flush = 1'b0;

    if (reset_hold > 0) begin
      reset_hold--;
      rst_n = 1'b0;
      clear_models();
      // traffic offered while in reset must not be taken
      s1_if.ready = chance(50);
      ime_out_if.valid = chance(50);
      s2_if.ready = chance(50);
      s1_adv_ready = chance(50);
      s2_adv_ready = chance(50);
      src_next_ready = chance(50);
      src_bad = chance(50);
      s1_bad = chance(50);
      s2_bad = chance(50);
      rowqp_if.req_ready = chance(50);
      commit_if.valid = 1'b0;
      nbr_s3_if.req_valid = 1'b0;
      if (reset_hold == 0) start_after_reset = 1'b1;
      return;
    end
    rst_n = 1'b1;

    // a picture starts in the first cycle after a reset
    if (start_after_reset) begin
      start_after_reset = 1'b0;
      if (pictures_started < NumPictures) begin
        new_picture();
        seq_state = SEQ_RUN;
      end
    end else begin
      drive_sequencer();
    end
    drive_commit();
    drive_stubs();

    // reset with MBs in flight
    if (!reset_done && pictures_started == reset_picture && seq_state == SEQ_RUN &&
        next_issue >= reset_mb && !run_start) begin
      reset_done = 1'b1;
      pictures_done++;
      reset_hold = pick(1, MaxResetCycles);
      rst_n = 1'b0;
      clear_models();
      reset_hold--;
      if (reset_hold == 0) start_after_reset = 1'b1;
      $display("tb_issue: reset at cycle %0d in picture %0d at MB %0d", cycle, pictures_started,
               next_issue);
    end
  endtask

  // checks of the MB offered to S1 at its handshake
  task automatic check_s1();
    gv_mb_rec_t want;
    int addr;
    int x;
    int y;
    logic d_known;
    addr = next_issue;
    x = addr % cols;
    y = addr / cols;
    if (!run_active) begin
      report($sformatf("MB %0d issued outside a run", s1_if.rec.mb_addr));
      return;
    end
    want = '0;
    want.mb_addr = MbAddrW'(addr);
    want.mb_x = MbXW'(x);
    want.mb_y = MbYW'(y);
    want.slice_first_mb = MbAddrW'(slice_first);
    want.qp = QpW'(qp_table[y]);
    want.pic_type = picture.pic_type;
    want.stream = picture.stream;
    want.first_in_slice = run_first && run_fis;
    want.force_pcm = run_first && run_pcm;
    want.filler = expected_filler(addr, want.force_pcm, 1'b0);
    want.epoch = epoch;
    if (want.filler) fillers_s1++;
    if (s1_if.rec !== want) begin
      report($sformatf(
             "record of MB %0d (%0d, %0d) slice %0d qp %0d pcm %b first %b filler %b epoch %0d, expected MB %0d slice %0d qp %0d pcm %b first %b filler %b epoch %0d",
             s1_if.rec.mb_addr,
             s1_if.rec.mb_x,
             s1_if.rec.mb_y,
             s1_if.rec.slice_first_mb,
             s1_if.rec.qp,
             s1_if.rec.force_pcm,
             s1_if.rec.first_in_slice,
             s1_if.rec.filler,
             s1_if.rec.epoch,
             addr,
             slice_first,
             qp_table[y],
             want.force_pcm,
             want.first_in_slice,
             want.filler,
             epoch
             ));
    end
    if (s1_ctx.mode !== expected_mode(want.force_pcm)) begin
      report($sformatf(
             "MB %0d mode %0d, expected %0d", addr, s1_ctx.mode, expected_mode(want.force_pcm)));
    end

    // the store has lost D at a run start inside a row, where only a replay
    // forced to I_PCM can find it available
    d_known = !(run_first && x > 0);
    check_nbr("B", s1_ctx.above, expected_nbr(addr - cols, y > 0), addr - cols, 1'b1);
    check_nbr("C", s1_ctx.above_right, expected_nbr(addr - cols + 1, y > 0 && x < cols - 1),
              addr - cols + 1, 1'b1);
    check_nbr("D", s1_ctx.above_left, expected_nbr(addr - cols - 1, y > 0 && x > 0),
              addr - cols - 1, d_known);
    if (!d_known && s1_ctx.above_left.avail && !want.force_pcm) begin
      report($sformatf("MB %0d starts a run with D available and is not forced to I_PCM", addr));
    end

    if (addr - cols + 1 >= committed) begin
      report($sformatf("MB %0d issued with %0d committed", addr, committed));
    end
    if (addr - cols + 1 == committed - 1) interlock_waits++;
    if (pic_window && s1_pos != addr) begin
      report($sformatf("MB %0d issued with the S1 window at MB %0d", addr, s1_pos));
    end
    if (!src_next_ready || src_held != addr) begin
      report($sformatf(
             "MB %0d issued with the source buffer holding MB %0d (ready %b)",
             addr,
             src_held,
             src_next_ready
             ));
    end
  endtask

  task automatic check_s2();
    gv_fme_ctx_t want_ctx;
    ime_result_t head;
    gv_mb_rec_t  want;
    if (ime_buffer.size() == 0 || s1_contexts.size() == 0) begin
      report($sformatf("MB %0d passed to S2 with nothing in S1", s2_if.rec.mb_addr));
      return;
    end
    head = ime_buffer[0];
    want_ctx = s1_contexts[0];
    want = head.rec;
    want.filler = expected_filler(int'(want.mb_addr), want.force_pcm, 1'b1);
    if (want.filler) fillers_s2++;
    if (s2_if.rec.filler !== want.filler) begin
      report($sformatf(
             "MB %0d passed to S2 with filler %b, expected %b (S1 gave %b)",
             want.mb_addr,
             s2_if.rec.filler,
             want.filler,
             head.rec.filler
             ));
    end
    if (s2_if.rec !== want || s2_ime_res !== head.res) begin
      report($sformatf(
             "MB %0d passed to S2 as MB %0d or with another result",
             head.rec.mb_addr,
             s2_if.rec.mb_addr
             ));
    end
    if (s2_ctx !== want_ctx || s1_addresses[0] != int'(s2_if.rec.mb_addr)) begin
      report($sformatf("MB %0d passed to S2 with the context of another MB", s2_if.rec.mb_addr));
    end
    if (pic_window && s2_pos != int'(s2_if.rec.mb_addr)) begin
      report($sformatf("MB %0d passed to S2 with the S2 window at MB %0d", s2_if.rec.mb_addr, s2_pos
             ));
    end
  endtask

  task automatic check_reset_quiet();
    if (s1_adv_valid !== 1'b0 || s1_if.valid !== 1'b0 || ime_out_if.ready !== 1'b0 ||
        s2_adv_valid !== 1'b0 || s2_if.valid !== 1'b0 || rowqp_if.req_valid !== 1'b0 ||
        nbr_issue_if.req_valid !== 1'b0) begin
      report("a valid or ready output is high in reset");
    end
  endtask

  // handshakes of this cycle and their effects on the models
  task automatic sample_cycle();
    logic s1_fire;
    logic s2_fire;
    logic s1_adv_fire;
    logic s2_adv_fire;
    logic qp_fire;
    ime_result_t result;
    downstream_t entry;
    gv_nbr_t column_entry;

    if (!rst_n) begin
      check_reset_quiet();
      return;
    end

    s1_fire = s1_if.valid && s1_if.ready;
    s2_fire = s2_if.valid && s2_if.ready;
    s1_adv_fire = s1_adv_valid && s1_adv_ready;
    s2_adv_fire = s2_adv_valid && s2_adv_ready;
    qp_fire = rowqp_if.req_valid && rowqp_if.req_ready;

    // S3 read answered one cycle after its request, with the entry as it was
    // before a commit in the request cycle
    if (s3_due && s3_known && nbr_s3_if.rsp !== s3_expect) begin
      report($sformatf("neighbour store column %0d read by S3 differs from the model", s3_column));
    end
    s3_due = nbr_s3_if.req_valid;
    s3_column = int'(nbr_s3_if.req_mb_x);
    s3_known = column_known[s3_column];
    s3_expect = column_model[s3_column];
    if (s3_due && s3_known && commit_if.valid && commit_if.commit.kind == COMMIT_OK &&
        int'(commit_if.commit.rec.mb_x) == s3_column) begin
      same_cycle_reads++;
    end

    if (s1_fire) check_s1();
    if (s2_fire) check_s2();
    if (ime_out_if.valid && ime_out_if.ready && !s2_fire) begin
      report("the S1 result was taken without an S2 handshake");
    end
    if (s1_adv_fire && win_started && (ime_busy || s1_if.valid)) begin
      report("the S1 window advanced with the search unit busy");
    end
    if (s2_adv_fire && win_started && fme_busy) begin
      report("the S2 window advanced with the sub-pel unit busy");
    end
    // a request raised in an earlier run is answered but not counted
    if (rowqp_if.req_valid && !request_seen) begin
      request_seen = 1'b1;
      request_run  = runs;
    end
    if (qp_fire) begin
      request_seen = 1'b0;
      if (request_run == runs) begin
        if (row_asked[rowqp_if.row]) begin
          report($sformatf("row %0d QP asked for twice in one run", rowqp_if.row));
        end
        row_asked[rowqp_if.row] = 1'b1;
      end
    end

    // window
    if (win_held && run_active) begin
      if (win_hold == 0) win_held = 1'b0;
      else win_hold--;
    end
    // fills now and then keep both stages waiting
    if (win_stall > 0) win_stall--;
    else if (!fast_mode && chance(2)) win_stall = pick(10, 80);
    if (s1_cool > 0) s1_cool--;
    if (s2_cool > 0) s2_cool--;
    if (s1_adv_fire) begin
      s1_pos++;
      s1_cool = AdvCooldown;
    end
    if (s2_adv_fire) begin
      s2_pos++;
      s2_cool = AdvCooldown;
    end

    // source buffer
    if (src_delay > 0) src_delay--;

    // integer search
    if (ime_out_if.valid && ime_out_if.ready) void'(ime_buffer.pop_front());
    if (ime_busy) begin
      if (ime_count > 0) begin
        ime_count--;
      end else if (ime_buffer.size() < ImeBufferDepth) begin
        result.rec = ime_rec;
        result.rec.zero_sad = SadW'(random_word());
        result.rec.still = chance(30);
        result.rec.moving = chance(30);
        result.rec.roi = chance(30);
        result.res = {random_word(), random_word(), random_word(), random_word()};
        ime_buffer.push_back(result);
        ime_busy = 1'b0;
        ime_free_since = cycle + 1;
      end
    end
    if (s1_fire) begin
      if (fast_mode && issued > 0) begin
        overhead_sum += cycle - ime_free_since;
        overhead_count++;
        fast_last = cycle;
      end
      if (fast_mode && issued == 0) fast_first = cycle;
      ime_busy  = 1'b1;
      ime_rec   = s1_if.rec;
      ime_count = fast_mode ? FastBusy : pick(0, ime_max);
      s1_contexts.push_back('{s1_ctx.above, s1_ctx.above_right, s1_ctx.above_left});
      s1_addresses.push_back(int'(s1_if.rec.mb_addr));
      src_held++;
      src_delay = pick(0, src_max);
      run_first = 1'b0;
      next_issue++;
      issued++;
      if (next_issue >= total) run_active = 1'b0;
    end

    // sub-pel refinement, then S3 and S4
    if (fme_busy) begin
      if (fme_count > 0) begin
        fme_count--;
      end else if (downstream.size() < DownstreamDepth) begin
        entry.rec = fme_rec;
        entry.picture = fme_picture;
        entry.due = cycle + commit_latency;
        downstream.push_back(entry);
        fme_busy = 1'b0;
      end
    end
    if (s2_fire) begin
      fme_busy = 1'b1;
      fme_rec = s2_if.rec;
      fme_picture = picture_id;
      fme_count = fast_mode ? FastBusy : pick(0, fme_max);
      void'(s1_contexts.pop_front());
      void'(s1_addresses.pop_front());
      // the next picture may start while this one drains
      if (int'(s2_if.rec.mb_addr) == total - 1 && seq_state == SEQ_RUN && !fast_mode && chance(
              40
          )) begin
        pictures_done++;
        seq_state = SEQ_GAP;
        seq_wait  = pick(0, 4);
      end
    end

    // commit report
    if (commit_drive) begin
      void'(downstream.pop_front());
      if (commit_if.commit.kind == COMMIT_OK) begin
        column_entry = '0;
        column_entry.inter = commit_if.commit.mb_kind inside {MB_P_L0, MB_P_SKIP};
        column_entry.intra = commit_if.commit.mb_kind inside {MB_I16, MB_I4, MB_I_PCM};
        column_entry.pcm = commit_if.commit.mb_kind == MB_I_PCM;
        column_entry.i4 = commit_if.commit.mb_kind == MB_I4;
        column_entry.mv_x = commit_if.commit.rec.mv_x;
        column_entry.mv_y = commit_if.commit.rec.mv_y;
        column_entry.qp = commit_if.commit.rec.qp;
        column_entry.luma_bottom = commit_if.commit.tc.luma_bottom;
        column_entry.cb_bottom = commit_if.commit.tc.cb_bottom;
        column_entry.cr_bottom = commit_if.commit.tc.cr_bottom;
        column_entry.i4_bottom = commit_if.commit.i4_bottom;
        column_model[commit_if.commit.rec.mb_x] = column_entry;
        column_known[commit_if.commit.rec.mb_x] = 1'b1;
        if (commit_entry.picture == picture_id) begin
          if (int'(commit_if.commit.rec.mb_addr) != committed) begin
            report($sformatf("commit generator out of order at MB %0d", committed));
          end
          committed_motion[committed] = '{column_entry.inter, column_entry.mv_x, column_entry.mv_y};
          committed++;
        end
        if (commit_entry.picture == picture_id &&
            (int'(commit_if.commit.rec.mb_addr) + DecideLead) % cols == 0) begin
          decisions.push_back('{cycle + pick(0, MaxDecideLag), commit_entry.picture,
                              (int'(commit_if.commit.rec.mb_addr) + DecideLead) / cols});
        end
        if (commit_entry.picture == picture_id && committed == total && seq_state == SEQ_RUN) begin
          pictures_done++;
          seq_state = SEQ_GAP;
          seq_wait  = pick(0, 10);
        end
      end else begin
        replays++;
        replay_mb = int'(commit_if.commit.rec.mb_addr);
        replay_kind = commit_if.commit.kind;
        committed = replay_mb;
        seq_state = SEQ_REPLAY;
        seq_wait = pick(0, 5);
      end
    end

    // rate control decisions, behind the commits and in their order
    while (decisions.size() != 0 && decisions[0].due <= cycle) begin
      if (decisions[0].picture == rc_picture && decisions[0].row >= rc_rows_final) begin
        rc_rows_final = decisions[0].row + 1;
      end
      void'(decisions.pop_front());
    end

    if (flush_if.flush && (s1_adv_valid || s2_adv_valid)) stale_banks++;
    if (run_stop) run_active = 1'b0;
    if (flush_if.flush) take_flush();
    if (run_start) take_run_start();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reset_picture = pick(4, NumPictures - 2);
    picture = '0;
    run_pic = '0;
    run_start = 1'b0;
    run_stop = 1'b0;
    run_mb_addr = '0;
    run_mb_x = '0;
    run_mb_y = '0;
    run_first_in_slice = 1'b0;
    run_force_pcm = 1'b0;
    run_window = 1'b0;
    flush_if.flush = 1'b0;
    flush_if.epoch = '0;
    commit_if.valid = 1'b0;
    commit_if.commit = '0;
    nbr_s3_if.req_valid = 1'b0;
    nbr_s3_if.req_mb_x = '0;
    s1_if.ready = 1'b0;
    ime_out_if.valid = 1'b0;
    ime_out_if.rec = '0;
    ime_res = '0;
    s2_if.ready = 1'b0;
    s1_adv_ready = 1'b0;
    s2_adv_ready = 1'b0;
    src_next_ready = 1'b0;
    src_bad = 1'b0;
    s1_bad = 1'b0;
    s2_bad = 1'b0;
    rowqp_if.req_ready = 1'b0;
    rowqp_if.qp = '0;

    forever begin
      @(negedge clk);
      cycle++;
      if (pictures_done >= NumPictures && seq_state == SEQ_GAP && downstream.size() == 0 &&
          !fme_busy && reset_hold == 0 && rst_n) begin
        // an advance left pending by an abort completes on its own
        if (!idle && end_wait < EndIdleCycles) begin
          end_wait++;
        end else begin
          if (!idle) report("the unit is not idle after the last picture");
          if (overhead_count == 0) begin
            report("no overhead measured");
          end else if (overhead_sum > longint'(OverheadLimit) * overhead_count) begin
            report($sformatf(
                   "issue overhead %0d cycles over %0d MBs, limit %0d per MB",
                   overhead_sum,
                   overhead_count,
                   OverheadLimit
                   ));
          end
          finish_test();
        end
      end
      drive_cycle();
      #1;
      sample_cycle();
    end
  end

  task automatic dump_state();
    $display(
        "tb_issue: sequencer %s, next MB %0d of %0d, %0d committed, %0d downstream, rows final %0d, idle %b",
        seq_state.name(), next_issue, total, committed, downstream.size(), rc_rows_final, idle);
    $display("tb_issue: S1 advance %b, window at %0d of %0d, row request %b for %0d, %0d columns",
             s1_adv_valid, s1_pos, win_total, rowqp_if.req_valid, rowqp_if.row, cols);
  endtask

  // a run that makes no progress is reported at once
  longint last_progress = 0;
  always @(posedge clk) begin
    if (!rst_n || seq_state != SEQ_RUN || (s1_if.valid && s1_if.ready) || commit_if.valid) begin
      last_progress <= cycle;
    end else if (cycle - last_progress > StallCycles) begin
      report($sformatf("no MB issued or committed for %0d cycles", StallCycles));
      dump_state();
      finish_test();
    end
  end

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      report($sformatf("watchdog expired, %0d of %0d pictures done", pictures_done, NumPictures));
      dump_state();
      finish_test();
    end
  end

endmodule
