module tb_rc;
  import gv_pkg::*;
  import tb_rc_dpi::*;
  import gv_tb_pkg::*;

  localparam int unsigned WatchdogCycles = 4000000;
  localparam int unsigned NumPictures = 300;
  localparam int unsigned MinCols = 4;
  localparam int unsigned MaxCols = 160;
  localparam int unsigned MinRows = 2;
  localparam int unsigned MaxRows = 128;
  localparam int unsigned SmallCols = 12;
  localparam int unsigned SmallRows = 12;
  localparam int unsigned RowLead = 2;
  localparam int unsigned QpLimit = 51;
  localparam int unsigned MaxEventBits = 19'h7ffff;
  localparam int unsigned InitResetCycles = 5;
  localparam int unsigned MaxResetCycles = 4;
  localparam int unsigned MaxSetupGap = 4;
  localparam int unsigned StepFactors = 8;
  localparam int unsigned SweepPictures = 2 * StepFactors;

  // steady pictures whose sizes at two neighbouring QPs lie on both sides of
  // a band edge, first the upper edge and then the lower one: 8 bytes of
  // picture for each 7 of target above it and 87 for each 100 below it
  localparam int unsigned SettlePictures = 30;
  localparam int unsigned SettleEnd = SweepPictures + 2 * SettlePictures;
  localparam int unsigned SettleFinal = 6;
  localparam real SettleAbove = 1.16;
  localparam real SettleBelow = 0.87;

  // latencies of the unit document, counted from the cycle of the event
  localparam int unsigned QpReadyCycles = 14;
  localparam int unsigned RowReadyCycles = 15;
  localparam int unsigned StateCycles = 10;
  localparam int unsigned NoneCycles = 2;
  localparam int unsigned MaxOverWait = 40;

  // ways a picture ends
  typedef enum int {
    END_COMPLETE,
    END_EARLY,
    END_AT_ONCE,
    END_NONE
  } end_e;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  gv_stream_state_t state_in;
  logic             pic_over = 1'b0;
  logic             state_valid;
  logic             state_ready = 1'b0;
  stream_e          state_stream;
  logic             state_none;
  gv_stream_state_t state_out;

  gv_pic_if pic_if ();
  gv_acct_if acct_if ();
  gv_commit_if commit_if ();
  gv_rowqp_if rowqp_if ();

  gv_rc u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .pic_in      (pic_if),
      .acct        (acct_if),
      .commit      (commit_if),
      .row_qp      (rowqp_if),
      .state_in    (state_in),
      .pic_over    (pic_over),
      .state_valid (state_valid),
      .state_ready (state_ready),
      .state_stream(state_stream),
      .state_none  (state_none),
      .state_out   (state_out)
  );

  always #5 clk = ~clk;

  int unsigned seed = 1;
  logic verbose = 1'b0;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  // stream contexts, as the sequencer keeps them
  gv_stream_state_t context_state[NumStreams];
  gv_stream_cfg_t stream_cfg[NumStreams];
  int unsigned stream_cols[NumStreams];
  int unsigned stream_rows[NumStreams];
  real complexity[NumStreams];
  int unsigned sad_level[NumStreams];
  int unsigned lit_pictures[NumStreams];

  // picture in flight
  gv_pic_t picture;
  end_e picture_end;
  int unsigned end_after_mbs;
  int unsigned pictures_started = 0;
  int unsigned pictures_done = 0;
  int unsigned setup_gap = 0;
  logic setup_pending = 1'b0;
  int unsigned event_percent = 100;
  int unsigned handshake_cycle = 0;
  longint unsigned counted_sad_sum = 0;
  longint unsigned counted_mbs = 0;
  longint unsigned bits_sent = 0;
  int unsigned aimed = 0;
  logic analysed = 1'b0;
  logic resized = 1'b0;
  logic stale_picture = 1'b0;
  logic picture_seen = 1'b0;

  // expected behaviour from the reference model
  logic model_active = 1'b0;
  int model_qp = 0;
  int unsigned model_rows_ended = 0;
  int unsigned ready_rows = 0;
  int unsigned ready_rows_at[$];
  int unsigned ready_cycle_at[$];
  logic expect_state = 1'b0;
  int unsigned state_cycle = 0;
  stream_e expected_stream;
  gv_stream_state_t expected_state;
  logic expected_none = 1'b0;
  logic state_mismatch = 1'b0;

  // the sequencer's end of the picture, and its acceptance of the report
  logic over_due = 1'b0;
  logic over_sent = 1'b0;
  int unsigned over_wait = 0;
  int unsigned ready_hold = 0;
  int unsigned held_reports = 0;
  int unsigned none_reports = 0;

  // requesting stage
  int unsigned rows_answered = 0;
  int answered_qp[MaxRows];
  logic request_repeat = 1'b0;
  logic sampled_req_ready = 1'b0;
  int unsigned requests = 0;
  int unsigned request_waits = 0;
  int unsigned repeats = 0;
  int unsigned early_requests = 0;

  // writer accounting and commits
  logic trailing_end = 1'b0;
  int unsigned next_x = 0;
  int unsigned next_y = 0;
  int unsigned mbs_sent = 0;
  logic all_sent = 1'b1;
  logic header_pending = 1'b0;
  int unsigned foreign_events = 0;

  // coverage of the rules
  int unsigned rc_pictures = 0;
  int unsigned shaped_pictures = 0;
  int unsigned skip_pictures = 0;
  int unsigned idr_pictures = 0;
  int unsigned resized_pictures = 0;
  int unsigned early_pictures = 0;
  int unsigned scene_reports = 0;
  int unsigned skip_reports = 0;
  int unsigned row_changes = 0;
  int unsigned rows_beyond_up = 0;
  int unsigned rows_beyond_down = 0;
  int unsigned still_references = 0;
  int unsigned held_steps = 0;
  int unsigned wide_means = 0;
  int unsigned held_means = 0;
  int unsigned settled_phases = 0;

  // still MBs of the picture, in percent of its commits
  int unsigned still_percent = 0;

  // steady phase: bits of an MB at the phase's QP, and the picture QPs
  logic steady = 1'b0;
  int unsigned steady_bits = 0;
  int unsigned steady_qp = 0;
  int settle_qp[$];
  longint unsigned settle_bytes = 0;

  // mid-picture reset
  int unsigned reset_picture = 0;
  int unsigned reset_mb = 0;
  int unsigned reset_hold = InitResetCycles;
  logic reset_done = 1'b0;

  // effective target of a stream state, as the unit document defines it
  function automatic longint unsigned target_of(input gv_stream_cfg_t cfg,
                                                input gv_stream_state_t state);
    longint unsigned drain;
    drain = longint'(state.bucket_level) >> 3;
    if (drain > (longint'(cfg.rc_target) >> 5)) drain = longint'(cfg.rc_target) >> 5;
    return longint'(cfg.rc_target) - drain;
  endfunction

  // factors of the picture step in 64ths, raise entries first
  function automatic int unsigned step_factor(input int unsigned index);
    int unsigned factors[StepFactors] = '{73, 96, 136, 192, 57, 44, 32, 22};
    return factors[index];
  endfunction

  // factors of the row offsets in 32nds, the band edges twice as often
  function automatic int unsigned row_factor();
    int unsigned factors[$] = '{28, 28, 30, 34, 36, 36, 54, 81, 122, 182, 273, 410, 615, 19, 12, 8};
    return factors[$urandom%factors.size()];
  endfunction

  // a size next to a boundary: the least value that reaches factor * base /
  // divisor, or one less
  function automatic longint unsigned boundary(
      input longint unsigned factor, input longint unsigned base, input longint unsigned divisor);
    longint unsigned value;
    value = (factor * base + divisor - 1) / divisor;
    if (value > 0 && chance(50)) value--;
    return value;
  endfunction

  task automatic report(input string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  task automatic finish_test();
    errors += gv_chk_pkg::failures;
    $display("tb_rc: %0d pictures started, %0d reported, %0d with rate control, %0d skip-only,",
             pictures_started, pictures_done, rc_pictures, skip_pictures);
    $display(
        "tb_rc: %0d IDR, %0d closed early, %0d scene changes, %0d skip requests, %0d row QP changes",
        idr_pictures, early_pictures, scene_reports, skip_reports, row_changes);
    $display("tb_rc: %0d IDR pictures with a reference of another geometry", resized_pictures);
    $display(
        "tb_rc: %0d row requests (%0d wait cycles, %0d repeated, %0d early), %0d foreign events",
        requests, request_waits, repeats, early_requests, foreign_events);
    $display("tb_rc: %0d values aimed at a boundary, %0d reports without state, %0d cycles held",
             aimed, none_reports, held_reports);
    $display("tb_rc: %0d pictures with row shares from the table", shaped_pictures);
    $display("tb_rc: %0d rows two or more above the picture QP, %0d two or more below",
             rows_beyond_up, rows_beyond_down);
    $display(
        "tb_rc: %0d still references, %0d steps held by one, %0d mean offsets beyond 1, %0d held",
        still_references, held_steps, wide_means, held_means);
    $display("tb_rc: %0d of 2 steady phases settled", settled_phases);
    if (rc_pictures == 0 || skip_pictures == 0 || early_pictures == 0 || scene_reports == 0 ||
        row_changes == 0 || none_reports == 0 || held_reports == 0 || shaped_pictures == 0 ||
        rows_beyond_up == 0 || rows_beyond_down == 0 || still_references == 0 ||
        held_steps == 0 || wide_means == 0 || held_means == 0 || resized_pictures == 0) begin
      report("a rule was never exercised");
    end
    if (settled_phases != 2) report("a steady phase was not checked");
    gv_tb_pkg::end_run(errors);
  endtask

  // stream configuration: limits, target, bucket and thresholds
  task automatic new_config(input stream_e stream);
    gv_stream_cfg_t cfg;
    gv_pic_t raw;
    int unsigned kind;
    int unsigned mbs;

    raw = random_bits#(gv_pic_t)::draw();
    cfg = raw.cfg;
    cfg.rc_enable = chance(85);
    kind = $urandom % 8;
    if (kind == 0) begin
      cfg.qp_min = '0;
      cfg.qp_max = QpW'(QpLimit);
    end else if (kind == 1) begin
      cfg.qp_min = QpW'(pick(0, QpLimit));
      cfg.qp_max = cfg.qp_min;
    end else begin
      cfg.qp_min = QpW'(pick(0, 30));
      cfg.qp_max = QpW'(pick(int'(cfg.qp_min), QpLimit));
    end
    cfg.qp_row_step = 3'($urandom);

    if (chance(50)) begin
      stream_cols[stream] = pick(MinCols, SmallCols);
      stream_rows[stream] = pick(MinRows, SmallRows);
    end else if (chance(90)) begin
      stream_cols[stream] = pick(MinCols, 40);
      stream_rows[stream] = pick(MinRows, 30);
    end else begin
      stream_cols[stream] = pick(MinCols, MaxCols);
      stream_rows[stream] = pick(MinRows, MaxRows);
    end
    mbs  = stream_cols[stream] * stream_rows[stream];

    // the target fits some QP inside the limits, now and then none
    kind = $urandom % 16;
    if (kind == 0) begin
      cfg.rc_target = '0;
    end else if (kind == 1) begin
      cfg.rc_target = 24'($urandom);
    end else if (kind == 2) begin
      cfg.rc_target = 24'(pick(1, 63));
    end else begin
      cfg.rc_target = 24'(mbs * pick(20, 600) / 8 + 1);
    end
    complexity[stream] = real'(pick(10, 4000));

    kind = $urandom % 8;
    if (kind == 0) begin
      cfg.rc_bucket_size = '0;
    end else if (kind == 1) begin
      cfg.rc_bucket_size = 28'($urandom);
    end else begin
      cfg.rc_bucket_size = 28'(int'(cfg.rc_target) * pick(1, 12));
    end
    kind = $urandom % 6;
    cfg.rc_bucket_high = (kind == 0) ? 7'd0 : (kind == 1) ? 7'd100 : 7'(pick(20, 99));
    kind = $urandom % 5;
    cfg.scene_threshold = (kind == 0) ? 16'd0 : (kind == 1) ? 16'($urandom) : 16'(pick(1, 600));
    sad_level[stream] = pick(0, 2000);
    stream_cfg[stream] = cfg;
  endtask

  // picture of the stream's size, typed as the sequencer would
  task automatic new_picture();
    stream_e stream;
    gv_stream_state_t state;
    int unsigned kind;

    if (pictures_started < 4) begin
      stream = stream_e'(pictures_started % NumStreams);
    end else begin
      stream = stream_e'(chance(75) ? 0 : 1);
    end
    steady = pictures_started >= SweepPictures && pictures_started < SettleEnd;
    if (pictures_started < 2 || !steady && chance(4)) new_config(stream);

    // first a sweep of both sides of every picture QP table entry, from a
    // state that takes the step
    if (pictures_started < SweepPictures) begin
      stream = STREAM_MAIN;
      if (pictures_started == 0) new_config(stream);
      stream_cfg[stream].rc_enable = 1'b1;
      stream_cfg[stream].qp_min = '0;
      stream_cfg[stream].qp_max = QpW'(QpLimit);
      stream_cfg[stream].rc_target = 24'(pick(1, 2 ** 24 - 1));
      context_state[stream].ref_valid = 1'b1;
      context_state[stream].ref_damaged = 1'b0;
      context_state[stream].skip_next = 1'b0;
      context_state[stream].pics_since_idr = 16'(pick(1, 1000));
      context_state[stream].prev_qp = QpW'(pick(12, 39));
      context_state[stream].bucket_level = chance(50) ? '0 : $urandom;
      context_state[stream].prev_bytes = 32'
          ((longint'(step_factor(pictures_started / 2)) *
            target_of(stream_cfg[stream], context_state[stream]) + 63) / 64 - pictures_started % 2);
    end

    if (steady) begin
      stream = STREAM_MAIN;
      if ((pictures_started - SweepPictures) % SettlePictures == 0) new_steady_phase();
    end

    // stream history: reset, random and damaged states now and then
    kind = (pictures_started < SweepPictures || steady) ? 50 : $urandom % 50;
    if (kind == 0) begin
      context_state[stream] = '0;
    end else if (kind == 1) begin
      context_state[stream] = random_bits#(gv_stream_state_t)::draw();
    end else if (kind == 2) begin
      context_state[stream].scene_change = ~context_state[stream].scene_change;
    end
    // previous size next to a step of the picture QP table
    if (pictures_started >= SweepPictures && !steady && chance(30)) begin
      context_state[stream].prev_bytes = 32'(boundary(
          step_factor(
              $urandom % StepFactors
          ),
          target_of(
              stream_cfg[stream], context_state[stream]
          ),
          64
      ));
      aimed++;
    end
    state = context_state[stream];

    picture = random_bits#(gv_pic_t)::draw();
    picture.stream = stream;
    picture.cfg = stream_cfg[stream];
    picture.mb_cols = MbXW'(stream_cols[stream]);
    picture.mb_rows = MbRowsW'(stream_rows[stream]);
    if (!state.ref_valid || state.ref_damaged || pictures_started >= SettleEnd && chance(4)) begin
      picture.pic_type = PIC_IDR;
    end else if (state.skip_next) begin
      picture.pic_type = PIC_P_SKIP;
    end else begin
      picture.pic_type = PIC_P;
    end
    // an IDR picture after a change of geometry keeps a valid reference that
    // its window does not read, so the sequencer marks it not analysed
    picture.analysed = picture.pic_type == PIC_P;
    if (picture.pic_type == PIC_IDR && state.ref_valid) picture.analysed = !chance(50);
    picture.qp = QpW'(pick(0, QpLimit));

    // illumination steps and scene cuts
    if (steady) begin
      lit_pictures[stream] = 0;
    end else if (chance(5)) begin
      lit_pictures[stream] = 1;
      complexity[stream]   = complexity[stream] * 1.5;
    end else if (lit_pictures[stream] > 0) begin
      lit_pictures[stream]--;
    end

    kind = (pictures_started < SettleEnd) ? 40 : $urandom % 40;
    if (kind == 0) begin
      picture_end = END_NONE;
    end else if (kind == 1) begin
      picture_end   = END_AT_ONCE;
      end_after_mbs = pick(1, 30);
    end else if (kind < 5) begin
      picture_end   = END_EARLY;
      end_after_mbs = pick(0, stream_cols[stream] * stream_rows[stream] - 1);
    end else begin
      picture_end = END_COMPLETE;
    end

    // mostly still pictures, and pictures on either side of half still
    kind = $urandom % 6;
    still_percent = steady ? 0 : (kind == 0) ? 100 : (kind == 1) ? pick(45, 55) : pick(0, 100);

    event_percent = pick(30, 100);
    if (pictures_started == reset_picture) begin
      reset_mb = stream_cols[stream] + ($urandom % (stream_cols[stream] *
                                                   (stream_rows[stream] - 1)));
    end
    pictures_started++;
  endtask

  // a stream whose MB size depends only on the row QP, halving every 6 QP,
  // with the target placed so that the first QP misses the dead band and the
  // next one in the direction of the step lies inside it
  task automatic new_steady_phase();
    gv_stream_cfg_t cfg;
    int unsigned mbs;
    real ratio;
    cfg = stream_cfg[STREAM_MAIN];
    cfg.rc_enable = 1'b1;
    cfg.qp_min = '0;
    cfg.qp_max = QpW'(QpLimit);
    cfg.qp_row_step = 3'(pick(1, 3));
    cfg.rc_bucket_size = '0;
    cfg.rc_bucket_high = '0;
    cfg.scene_threshold = '0;
    stream_cols[STREAM_MAIN] = pick(MinCols, SmallCols);
    stream_rows[STREAM_MAIN] = pick(4, SmallRows);
    mbs = stream_cols[STREAM_MAIN] * stream_rows[STREAM_MAIN];
    steady_qp = pick(12, 40);
    steady_bits = pick(200, 2000);
    ratio = (pictures_started == SweepPictures) ? SettleAbove : SettleBelow;
    cfg.rc_target = 24'(int'(real'(mbs * steady_bits) / 8.0 / ratio + 0.5));
    stream_cfg[STREAM_MAIN] = cfg;
    context_state[STREAM_MAIN] = '0;
    context_state[STREAM_MAIN].ref_valid = 1'b1;
    context_state[STREAM_MAIN].pics_since_idr = 16'd3;
    context_state[STREAM_MAIN].prev_qp = QpW'(steady_qp);
    context_state[STREAM_MAIN].prev_bytes = 32'(cfg.rc_target);
    settle_qp.delete();
  endtask

  // the phase settles: one QP over its last pictures, never back at the QP it
  // left, at most three changes, and the last size inside the dead band
  task automatic check_settled();
    int unsigned changes;
    logic settled;
    longint unsigned target;
    string text;
    changes = 0;
    settled = 1'b1;
    target = longint'(stream_cfg[STREAM_MAIN].rc_target);
    text = "";
    foreach (settle_qp[k]) begin
      text = $sformatf("%s %0d", text, settle_qp[k]);
      if (k > 0 && settle_qp[k] != settle_qp[k-1]) changes++;
      if (k > 1 && settle_qp[k] == int'(steady_qp)) settled = 1'b0;
      if (k >= SettlePictures - SettleFinal && settle_qp[k] != settle_qp[SettlePictures-1]) begin
        settled = 1'b0;
      end
    end
    if (changes > 3 || 64 * settle_bytes < 57 * target || 64 * settle_bytes >= 73 * target) begin
      settled = 1'b0;
    end
    $display("tb_rc: steady phase from QP %0d, target %0d, last %0d bytes, picture QPs%s",
             steady_qp, target, settle_bytes, text);
    if (!settled) report("the picture QP of a steady phase did not settle inside the dead band");
    settled_phases++;
  endtask

  // start of the picture in the model
  task automatic model_start();
    gv_stream_state_t s;
    gv_stream_cfg_t   cfg;
    s   = context_state[picture.stream];
    cfg = picture.cfg;
    gv_rc_ref_config(int'(cfg.rc_enable), int'(cfg.rc_target), int'(cfg.rc_bucket_size),
                     int'(cfg.rc_bucket_high), int'(cfg.scene_threshold), int'(cfg.qp_min),
                     int'(cfg.qp_max), int'(cfg.qp_row_step));
    // The reference counts every IDR picture with a valid reference as
    // analysed. A picture that the sequencer marked otherwise is given a SAD sum
    // of 0 and none of its commits, which leaves its scene and still flags clear
    // exactly as for a picture that is not analysed.
    analysed = picture.analysed;
    resized  = picture.pic_type == PIC_IDR && s.ref_valid && !analysed;
    gv_rc_ref_state(int'(s.ref_valid), int'(s.pics_since_idr), int'(s.prev_qp), int'(s.prev_bytes),
                    resized ? 0 : int'(s.prev_sad_sum), int'(s.bucket_level), int'(s.scene_change),
                    int'(s.prev_still));
    model_qp = gv_rc_ref_start(int'(picture.pic_type), int'(picture.qp), int'(picture.stream),
                               int'(picture.mb_rows));
    counted_sad_sum = 0;
    counted_mbs = 0;
    bits_sent = 0;
    if (verbose) begin
      $display("tb_rc: cycle %0d picture %0d stream %0d type %0d %0dx%0d end %s, QP %0d",
               handshake_cycle, pictures_started, picture.stream, picture.pic_type,
               picture.mb_cols, picture.mb_rows, picture_end.name(), model_qp);
    end
    if (cfg.rc_enable) rc_pictures++;
    if (gv_rc_ref_shaped() != 0) shaped_pictures++;
    if (picture.pic_type == PIC_P_SKIP) skip_pictures++;
    if (picture.pic_type == PIC_IDR) idr_pictures++;
    if (resized) resized_pictures++;
    if (picture_end == END_EARLY || picture_end == END_AT_ONCE) early_pictures++;
  endtask

  // the picture end: expected state, and the write-back of the sequencer
  task automatic model_end();
    gv_stream_state_t s;
    s = context_state[picture.stream];
    expected_state = s;
    expected_state.prev_qp = QpW'(gv_rc_ref_result(ResPrevQp));
    expected_state.prev_bytes = gv_rc_ref_result(ResPrevBytes);
    expected_state.bucket_level = gv_rc_ref_result(ResBucketLevel);
    expected_state.scene_change = gv_rc_ref_result(ResSceneChange) != 0;
    expected_state.skip_next = gv_rc_ref_result(ResSkipNext) != 0;
    expected_state.prev_still = gv_rc_ref_result(ResPrevStill) != 0;
    expected_stream = picture.stream;
    expected_none = 1'b0;
    expect_state = 1'b1;
    state_mismatch = 1'b0;
    over_due = 1'b1;
    over_wait = pick(0, MaxOverWait);
    state_cycle = ((cycle - 1 >= handshake_cycle + QpReadyCycles - 1) ? cycle - 1 :
                   handshake_cycle + QpReadyCycles - 1) + StateCycles;
    if (verbose) begin
      $display("tb_rc: cycle %0d picture end, %0d rows, state due at %0d", cycle - 1,
               model_rows_ended, state_cycle);
    end
    if (expected_state.scene_change) scene_reports++;
    if (expected_state.skip_next) skip_reports++;

    // still references and the rounded mean, where they changed the result
    if (picture.cfg.rc_enable && model_rows_ended == picture.mb_rows &&
        picture.pic_type != PIC_P_SKIP) begin
      if (expected_state.prev_still) still_references++;
      if (s.prev_still && gv_rc_ref_result(ResStep) < 0) held_steps++;
      if (gv_rc_ref_result(ResMean) >= 2 || gv_rc_ref_result(ResMean) <= -2) wide_means++;
      if (expected_state.prev_still && gv_rc_ref_result(
              ResMean
          ) < 0 && picture.pic_type == PIC_P) begin
        held_means++;
      end
    end

    if (steady) begin
      settle_qp.push_back(model_qp);
      settle_bytes = bits_sent >> 3;
      if (settle_qp.size() == SettlePictures) check_settled();
    end
  endtask

  task automatic write_back();
    gv_stream_state_t state;
    state = expected_state;
    state.ref_valid = 1'b1;
    state.ref_damaged = !steady && chance(3);
    state.pics_since_idr = (picture.pic_type == PIC_IDR) ? '0 : state.pics_since_idr + 1'b1;
    if (analysed) state.prev_sad_sum = 32'(counted_sad_sum);
    context_state[expected_stream] = state;
  endtask

  // effects of the last clock edge on the model, in the order the unit
  // takes them: setup, then commits, then accounting
  task automatic model_edge();
    if (!rst_n) begin
      model_active = 1'b0;
      expect_state = 1'b0;
      over_due = 1'b0;
      over_sent = 1'b0;
      setup_pending = 1'b0;
      all_sent = 1'b1;
      rows_answered = 0;
      ready_rows = 0;
      ready_rows_at.delete();
      ready_cycle_at.delete();
      stale_picture = 1'b0;
      picture_seen  = 1'b0;
      foreach (context_state[s]) context_state[s] = random_bits#(gv_stream_state_t)::draw();
      gv_rc_ref_reset();
      return;
    end

    if (pic_if.valid && pic_if.ready) begin
      setup_pending = 1'b0;
      model_active = 1'b1;
      handshake_cycle = cycle - 1;
      model_rows_ended = 0;
      rows_answered = 0;
      ready_rows = 0;
      ready_rows_at.delete();
      ready_cycle_at.delete();
      ready_rows_at.push_back(int'(picture.mb_rows) < RowLead ? picture.mb_rows : RowLead);
      ready_cycle_at.push_back(handshake_cycle + QpReadyCycles);
      next_x = 0;
      next_y = 0;
      mbs_sent = 0;
      trailing_end = chance(50);
      all_sent = picture_end == END_NONE;
      header_pending = 1'b1;
      model_start();
      stale_picture = picture_end == END_NONE;
      picture_seen = 1'b1;
      over_sent = 1'b0;
      over_due = picture_end == END_NONE;
      over_wait = pick(0, MaxOverWait);
    end else if (model_active) begin
      if (commit_if.valid && !resized) begin
        gv_rc_ref_commit(int'(commit_if.commit.kind), int'(left_out(commit_if.commit.rec)),
                         int'(commit_if.commit.rec.stream), int'(commit_if.commit.rec.zero_sad),
                         int'(commit_if.commit.rec.still));
        if (analysed && counted_here()) begin
          counted_sad_sum += commit_if.commit.rec.zero_sad;
          counted_mbs++;
        end
      end
      if (acct_if.valid && acct_if.stream == picture.stream) begin
        gv_rc_ref_acct(int'(acct_if.bits), int'(acct_if.row_end), int'(acct_if.pic_end));
        bits_sent += acct_if.bits;
        if (acct_if.row_end) begin
          if (model_rows_ended + RowLead < picture.mb_rows) begin
            ready_rows_at.push_back(model_rows_ended + RowLead + 1);
            ready_cycle_at.push_back(cycle - 1 + RowReadyCycles);
          end
          model_rows_ended++;
        end
        if (acct_if.pic_end) begin
          model_active = 1'b0;
          model_end();
        end
      end
    end

    if (rowqp_if.req_valid && sampled_req_ready) begin
      requests++;
      if (!request_repeat) begin
        answered_qp[rows_answered] = int'(rowqp_if.qp);
        if (picture.cfg.rc_enable && gv_rc_ref_row_qp(rows_answered) >= model_qp + 2) begin
          rows_beyond_up++;
        end
        if (picture.cfg.rc_enable && gv_rc_ref_row_qp(rows_answered) <= model_qp - 2) begin
          rows_beyond_down++;
        end
        if (rows_answered > 0 && answered_qp[rows_answered] != answered_qp[rows_answered-1]) begin
          row_changes++;
        end
        rows_answered++;
      end
      rowqp_if.req_valid = 1'b0;
    end
  endtask

  // rate state returned at picture end, held until taken
  task automatic check_state();
    logic due;
    due = expect_state && cycle >= state_cycle;
    if (state_valid !== due) begin
      report($sformatf(
             "state_valid %b, expected %b (due at cycle %0d)", state_valid, due, state_cycle));
    end else if (due && !state_mismatch) begin
      if (state_stream !== expected_stream || state_none !== expected_none) begin
        report($sformatf(
               "state for stream %0d none %b, expected %0d %b",
               state_stream,
               state_none,
               expected_stream,
               expected_none
               ));
        state_mismatch = 1'b1;
      end
      if (!expected_none && state_out !== expected_state) begin
        report($sformatf(
               "state prev_qp %0d prev_bytes %0d level %0d scene %b skip %b still %b, expected %0d %0d %0d %b %b %b",
               state_out.prev_qp,
               state_out.prev_bytes,
               state_out.bucket_level,
               state_out.scene_change,
               state_out.skip_next,
               state_out.prev_still,
               expected_state.prev_qp,
               expected_state.prev_bytes,
               expected_state.bucket_level,
               expected_state.scene_change,
               expected_state.skip_next,
               expected_state.prev_still
               ));
        state_mismatch = 1'b1;
      end
    end

    // the sequencer now and then holds the report off for a while
    if (ready_hold > 0) begin
      ready_hold--;
      state_ready = 1'b0;
    end else if (due && cycle == state_cycle && chance(10)) begin
      ready_hold  = pick(1, 60);
      state_ready = 1'b0;
    end else begin
      state_ready = chance(60);
    end
    if (due && cycle > state_cycle && !state_ready && ready_hold == 0) held_reports++;

    if (due && state_ready) begin
      pictures_done++;
      if (expected_none) begin
        none_reports++;
      end else begin
        write_back();
      end
      expect_state = 1'b0;
    end
  endtask

  // the sequencer ends the picture after the writer's last event of it
  task automatic drive_over();
    pic_over = 1'b0;
    if (!over_due) return;
    if (over_wait > 0) begin
      over_wait--;
      return;
    end
    pic_over  = 1'b1;
    over_due  = 1'b0;
    over_sent = 1'b1;
    if (picture_end == END_NONE) begin
      model_active = 1'b0;
      expected_stream = picture.stream;
      expected_none = 1'b1;
      expect_state = 1'b1;
      state_mismatch = 1'b0;
      state_cycle = cycle + NoneCycles;
    end
  endtask

  task automatic drive_idle();
    pic_if.valid = 1'b0;
    pic_if.ready = 1'b0;
    acct_if.valid = 1'b0;
    commit_if.valid = 1'b0;
    rowqp_if.req_valid = 1'b0;
    pic_over = 1'b0;
    state_in = ~context_state[picture.stream];
  endtask

  task automatic drive_setup();
    if (setup_pending) begin
      pic_if.ready = chance(60);
    end else if (!model_active && (over_sent || !picture_seen) && !over_due && !expect_state &&
                 !rowqp_if.req_valid && pictures_started < NumPictures) begin
      if (setup_gap > 0) begin
        setup_gap--;
      end else begin
        new_picture();
        setup_gap = pick(0, MaxSetupGap);
        setup_pending = 1'b1;
        pic_if.ready = chance(50);
      end
    end
    pic_if.valid = setup_pending;
    if (setup_pending) begin
      pic_if.pic = picture;
    end else begin
      pic_if.pic   = random_bits#(gv_pic_t)::draw();
      pic_if.ready = chance(50);
    end
    // the wrong stream's state outside the handshake
    state_in = (pic_if.valid && pic_if.ready) ? context_state[picture.stream] :
        random_bits#(gv_stream_state_t)::draw();
  endtask

  // a stage asks for the next row no earlier than one row ahead of the lag,
  // and now and then again for a row that has not ended
  task automatic drive_stage();
    int unsigned ahead;
    if (rowqp_if.req_valid) return;
    rowqp_if.row = MbYW'($urandom);

    // row 0 asked for before the first setup after reset must wait for it
    if (!picture_seen && setup_pending && chance(20)) begin
      rowqp_if.req_valid = 1'b1;
      rowqp_if.row = '0;
      request_repeat = 1'b1;
      early_requests++;
      return;
    end

    // beyond the lag only where the rows will end, as in a stage whose
    // picture is never closed early
    if (!model_active || all_sent) return;
    ahead = picture_end == END_COMPLETE ? 2 : 0;
    if (rows_answered < int'(picture.mb_rows) && rows_answered < model_rows_ended + RowLead + ahead &&
        chance(
            40
        )) begin
      rowqp_if.req_valid = 1'b1;
      rowqp_if.row = MbYW'(rows_answered);
      request_repeat = 1'b0;
    end else if (rows_answered > model_rows_ended && chance(5)) begin
      rowqp_if.req_valid = 1'b1;
      rowqp_if.row = MbYW'(pick(model_rows_ended, rows_answered - 1));
      request_repeat = 1'b1;
      repeats++;
    end
  endtask

  // size of a coded MB at the row's QP, halving every 6 QP
  function automatic int unsigned mb_bits(input stream_e stream, input int qp);
    real size;
    int unsigned kind;
    if (steady)
      return int'($floor(real'(steady_bits) * (2.0 ** ((real'(steady_qp) - real'(qp)) / 6.0))));
    kind = $urandom % 256;
    if (kind < 40) return 0;
    if (kind == 255) return MaxEventBits;
    size = complexity[stream] * (2.0 ** ((26.0 - real'(qp)) / 6.0));
    if (lit_pictures[stream] > 0) size = size * 6.0;
    size = size * real'(pick(25, 175)) / 100.0;
    if (size > real'(MaxEventBits)) return MaxEventBits;
    return int'(size);
  endfunction

  function automatic logic [SadW-1:0] mb_sad(input stream_e stream);
    int unsigned level;
    level = sad_level[stream];
    if (lit_pictures[stream] > 0) level = level * 8 + 4000;
    return SadW'(pick(level / 2, level + level / 2 + 1));
  endfunction

  // fillers and unanalysed MBs stay out of the picture statistics
  function automatic logic left_out(input gv_mb_rec_t rec);
    return rec.filler || rec.unanalysed;
  endfunction

  // a commit of the picture's own stream that its statistics take
  function automatic logic counted_here();
    return commit_if.commit.kind == COMMIT_OK && !left_out(commit_if.commit.rec) &&
        commit_if.commit.rec.stream == picture.stream;
  endfunction

  task automatic drive_commit(input logic own);
    commit_if.valid = 1'b1;
    commit_if.commit.kind = chance(85) ? COMMIT_OK : commit_kind_e'($urandom % 4);
    commit_if.commit.rec.filler = chance(5);
    commit_if.commit.rec.unanalysed = chance(5);
    commit_if.commit.rec.stream = own ? picture.stream : stream_e'(~picture.stream);
    commit_if.commit.rec.zero_sad = mb_sad(picture.stream);
    commit_if.commit.rec.still = chance(still_percent);
  endtask

  // bits or SAD of a row's last MB next to a boundary of the row table, the
  // high mark or the scene threshold
  task automatic aim_event();
    gv_stream_state_t state;
    gv_stream_cfg_t cfg;
    longint unsigned wanted;
    longint signed sad;
    state = context_state[picture.stream];
    cfg   = picture.cfg;
    if (!acct_if.pic_end) begin
      wanted = boundary(row_factor(), target_of(cfg, state) * gv_rc_ref_share(next_y),
                        4 * gv_rc_ref_share_total());
      if (wanted >= bits_sent && wanted - bits_sent <= MaxEventBits) begin
        acct_if.bits = 19'(wanted - bits_sent);
        aimed++;
      end
      return;
    end
    if (chance(50)) begin
      wanted = (longint'(cfg.rc_bucket_high) * cfg.rc_bucket_size) / 100 + $urandom % 2;
      wanted = 8 * (wanted + cfg.rc_target - state.bucket_level);
      if (wanted >= bits_sent && wanted - bits_sent <= MaxEventBits) begin
        acct_if.bits = 19'(wanted - bits_sent);
        aimed++;
      end
    end else if (counted_here()) begin
      sad = longint'(state.prev_sad_sum) - longint'(counted_sad_sum) - 1 + $urandom % 3;
      sad += (chance(50) ? 1 : -1) * longint'(cfg.scene_threshold) * (counted_mbs + 1);
      if (sad >= 0 && sad < 2 ** SadW) begin
        commit_if.commit.rec.zero_sad = SadW'(sad);
        aimed++;
      end
    end
  endtask

  task automatic drive_accounting();
    int unsigned cols;
    int unsigned rows;

    cols = int'(picture.mb_cols);
    rows = int'(picture.mb_rows);
    acct_if.valid = 1'b0;
    acct_if.mb_valid = 1'b0;
    acct_if.row_end = 1'b0;
    acct_if.pic_end = 1'b0;
    acct_if.stream = stream_e'($urandom % NumStreams);
    acct_if.mb_addr = MbAddrW'($urandom);
    acct_if.mb_y = MbYW'($urandom);
    acct_if.bytes = 16'($urandom);
    acct_if.bits = 19'($urandom);
    commit_if.valid = 1'b0;
    commit_if.commit = random_bits#(gv_commit_t)::draw();

    if (model_active && !all_sent && chance(event_percent)) begin
      // closed at once, before the rows have a QP
      if (picture_end == END_AT_ONCE && cycle >= handshake_cycle + end_after_mbs) begin
        acct_if.valid = 1'b1;
        acct_if.stream = picture.stream;
        acct_if.bits = 19'(pick(0, 4000));
        acct_if.pic_end = 1'b1;
        all_sent = 1'b1;
        if (chance(50)) drive_commit(1'b1);
        return;
      end
      if (picture_end == END_AT_ONCE) return;

      // an early close codes the rest of the picture in one last event
      if (picture_end == END_EARLY && mbs_sent == end_after_mbs) begin
        acct_if.valid = 1'b1;
        acct_if.stream = picture.stream;
        acct_if.bits = 19'(pick(0, 60000));
        acct_if.pic_end = 1'b1;
        all_sent = 1'b1;
        return;
      end

      // parameter sets and slice headers
      if (header_pending || !steady && chance(2)) begin
        acct_if.valid  = 1'b1;
        acct_if.stream = picture.stream;
        acct_if.bits   = steady ? '0 : 19'(pick(0, 2000));
        header_pending = 1'b0;
        if (chance(30)) drive_commit(1'b1);
        return;
      end

      // replays and commits that carry no MB bits
      if (chance(3)) begin
        drive_commit(chance(90));
        return;
      end

      // the writer's trailing bits after the last MB, as a picture end of its own
      if (next_y == rows) begin
        acct_if.valid = 1'b1;
        acct_if.stream = picture.stream;
        acct_if.bits = steady ? '0 : 19'(pick(0, 40));
        acct_if.pic_end = 1'b1;
        if (!steady && chance(30)) aim_event();
        all_sent = 1'b1;
        return;
      end

      // MBs in raster order once their row has a QP
      if (rows_answered > next_y) begin
        acct_if.valid = 1'b1;
        acct_if.stream = picture.stream;
        acct_if.mb_valid = 1'b1;
        acct_if.mb_addr = MbAddrW'(next_y * cols + next_x);
        acct_if.mb_y = MbYW'(next_y);
        acct_if.bits = 19'(mb_bits(picture.stream, answered_qp[next_y]));
        acct_if.row_end = next_x == cols - 1;
        acct_if.pic_end = acct_if.row_end && next_y == rows - 1 && !trailing_end;
        drive_commit(chance(97));
        if (acct_if.row_end && !steady && chance(30)) aim_event();
        mbs_sent++;
        if (acct_if.pic_end) all_sent = 1'b1;
        if (acct_if.row_end) begin
          next_x = 0;
          next_y++;
        end else begin
          next_x++;
        end
        return;
      end
    end

    // the other stream's events pass by, with any flags, but none reach a
    // picture that never ends
    if (!stale_picture && chance(4)) begin
      acct_if.valid = 1'b1;
      acct_if.stream = stream_e'(~picture.stream);
      acct_if.mb_valid = chance(50);
      acct_if.row_end = chance(30);
      acct_if.pic_end = chance(20);
      foreign_events++;
    end
    if (chance(4)) drive_commit(1'b0);
  endtask

  // drive one cycle
  task automatic drive_cycle();
    logic reset_now;
    if (reset_hold > 0) begin
      reset_hold--;
      drive_idle();
      if (reset_hold > 0) begin
        rst_n = 1'b0;
      end else begin
        // picture setup offered in the first cycle after reset
        rst_n = 1'b1;
        new_picture();
        setup_gap = pick(0, MaxSetupGap);
        setup_pending = 1'b1;
        pic_if.valid = 1'b1;
        pic_if.ready = chance(50);
        pic_if.pic = picture;
        state_in = context_state[picture.stream];
      end
      return;
    end

    // the reset waits for a cycle with no request held
    reset_now = !reset_done && model_active && pictures_started == reset_picture + 1 &&
        mbs_sent >= reset_mb && !rowqp_if.req_valid;

    rst_n = 1'b1;
    drive_setup();
    drive_stage();
    drive_accounting();
    drive_over();

    // reset with the picture in flight and its traffic still driven
    if (reset_now) begin
      rst_n = 1'b0;
      reset_hold = pick(1, MaxResetCycles);
      rowqp_if.req_valid = 1'b1;
      rowqp_if.row = '0;
      request_repeat = 1'b1;
      early_requests++;
      reset_done = 1'b1;
      $display("tb_rc: reset at cycle %0d after %0d MBs of %0dx%0d", cycle, mbs_sent,
               picture.mb_cols, picture.mb_rows);
    end
  endtask

  // answer to the row request in the cycle just driven
  task automatic check_request();
    logic expected_ready;
    int   expected_qp;
    sampled_req_ready = rowqp_if.req_ready;
    if (!rst_n) begin
      if (rowqp_if.req_ready !== 1'b0 || state_valid !== 1'b0) begin
        report($sformatf(
               "req_ready %b and state_valid %b while rst_n is low", rowqp_if.req_ready, state_valid
               ));
      end
      return;
    end

    while (ready_cycle_at.size() > 0 && ready_cycle_at[0] <= cycle) begin
      ready_rows = ready_rows_at.pop_front();
      void'(ready_cycle_at.pop_front());
    end

    if (!rowqp_if.req_valid) return;
    expected_ready = picture_seen && int'(rowqp_if.row) < ready_rows;
    if (rowqp_if.req_ready !== expected_ready) begin
      report($sformatf(
             "row %0d req_ready %b with %0d rows ended, expected %b",
             rowqp_if.row,
             rowqp_if.req_ready,
             model_rows_ended,
             expected_ready
             ));
    end
    if (!expected_ready) request_waits++;
    if (verbose && !expected_ready && request_waits % 1000 == 0) begin
      $display("tb_rc: cycle %0d row %0d waits, %0d ready, %0d ended, %0d answered, active %b",
               cycle, rowqp_if.row, ready_rows, model_rows_ended, rows_answered, model_active);
    end
    if (rowqp_if.req_ready) begin
      expected_qp = gv_rc_ref_row_qp(int'(rowqp_if.row));
      if (int'(rowqp_if.qp) != expected_qp) begin
        report($sformatf(
               "row %0d QP %0d, expected %0d (picture QP %0d)",
               rowqp_if.row,
               rowqp_if.qp,
               expected_qp,
               model_qp
               ));
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    reset_picture = pick(SettleEnd + 3, NumPictures - 3);
    foreach (context_state[s]) context_state[s] = random_bits#(gv_stream_state_t)::draw();
    foreach (lit_pictures[s]) lit_pictures[s] = 0;
    picture = '0;
    pic_if.pic = '0;
    rowqp_if.row = '0;
    acct_if.stream = STREAM_MAIN;
    acct_if.mb_valid = 1'b0;
    acct_if.mb_addr = '0;
    acct_if.mb_y = '0;
    acct_if.row_end = 1'b0;
    acct_if.pic_end = 1'b0;
    acct_if.bytes = '0;
    acct_if.bits = '0;
    commit_if.commit = '0;
    drive_idle();

    forever begin
      @(negedge clk);
      cycle++;
      model_edge();
      check_state();
      if (pictures_started >= NumPictures && !model_active && !setup_pending && !expect_state &&
          !over_due && reset_hold == 0 && rst_n) begin
        finish_test();
      end
      drive_cycle();
      #1;
      check_request();
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      report($sformatf("watchdog expired, %0d of %0d pictures reported", pictures_done, NumPictures
             ));
      finish_test();
    end
  end

endmodule
