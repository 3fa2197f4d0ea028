module tb_rc;
  import gv_pkg::*;
  import tb_rc_dpi::*;
  import gv_tb_pkg::*;

  localparam int unsigned WatchdogCycles = 8000000;
  localparam int unsigned NumPictures = 320;
  localparam int unsigned MinCols = 4;
  localparam int unsigned NarrowCols = 12;
  localparam int unsigned MaxCols = 160;
  localparam int unsigned MinRows = 2;
  localparam int unsigned SmallRows = 16;
  localparam int unsigned MaxRows = 128;
  localparam int unsigned QpLimit = 51;
  localparam int unsigned MaxEventBits = 19'h7ffff;
  localparam int unsigned MinIdrRatio = 4;
  localparam int unsigned MaxIdrRatio = 63;
  localparam int unsigned MaxRowStep = 7;
  localparam int unsigned InitResetCycles = 5;
  localparam int unsigned MaxResetCycles = 4;
  localparam int unsigned MaxSetupGap = 4;
  localparam int unsigned MaxOverWait = 40;
  localparam int unsigned FillerBits = 8;

  // decision point: the four stages and a margin of two
  localparam int unsigned Lookahead = 6;
  localparam int unsigned Distance = Lookahead + 1;

  // latencies of the unit document, counted from the cycle of the event,
  // handshake or pulse
  localparam int unsigned PlanCycles = 9;
  localparam int unsigned TableReadyCycles = 64;
  localparam int unsigned TakeCycles = 3;
  localparam int unsigned CommitTakeCycles = 3;
  localparam int unsigned DecideCycles[3] = '{0, 55, 59};
  localparam int unsigned EndRowCycles = 3;
  localparam int unsigned StateCycles = 16;
  localparam int unsigned LastRowCycles = 8;
  localparam int unsigned StillCycles = 70;
  localparam int unsigned AcceptCycles = 113;
  localparam int unsigned NoneCycles = 2;
  localparam int unsigned NoneSetupCycles = 10;

  // steady content: a step at the fifth picture, every picture from the
  // fifth after it within 15% of the target
  localparam int unsigned SteadyPictures = 16;
  localparam int unsigned SteadyStep = 4;
  localparam int unsigned SteadySettle = 5;
  localparam int unsigned SteadyBand = 15;

  typedef enum int {
    END_COMPLETE,
    END_EARLY,
    END_AT_ONCE,
    END_NONE
  } end_e;

  typedef enum int {
    CONTENT_NORMAL,
    CONTENT_SKIP,
    CONTENT_RIGHT,
    CONTENT_BRIGHT,
    CONTENT_STEADY
  } content_e;

  // directed pictures of the main stream, ahead of the random ones
  typedef enum int {
    STEP_RANDOM,
    STEP_TABLE,
    STEP_ALL_SKIP,
    STEP_ALL_STILL,
    STEP_FULL,
    STEP_HOLD,
    STEP_SKIP_ONLY,
    STEP_AFTER_SKIP,
    STEP_IDR,
    STEP_IDR_CLOSE,
    STEP_PERIODIC,
    STEP_RIGHT,
    STEP_FRACTION,
    STEP_STEP_CLAMP,
    STEP_RANGE_CLAMP,
    STEP_LIMIT_CLAMP,
    STEP_STEADY,
    STEP_FULL_BUCKET,
    STEP_SHORT
  } step_e;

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
  real per_qp[NumStreams];
  int unsigned sad_level[NumStreams];
  step_e last_step[NumStreams];
  step_e previous_step;
  int unsigned directed_configs = 0;
  pic_type_e last_type[NumStreams];

  // directed steps still to run, and the first step of each group
  step_e plan[$];
  logic plan_head[$];
  int unsigned plan_fraction = 0;

  // picture in flight
  gv_pic_t picture;
  step_e picture_step;
  content_e content;
  end_e picture_end;
  int unsigned end_after;
  int unsigned pictures_started = 0;
  int unsigned pictures_done = 0;
  int unsigned setup_gap = 0;
  logic setup_pending = 1'b0;
  int unsigned event_percent = 100;
  int unsigned handshake_cycle = 0;
  longint unsigned counted_sad_sum = 0;
  longint unsigned bits_sent = 0;
  int unsigned still_percent = 0;
  logic scene_jump = 1'b0;
  logic aim_allowed = 1'b0;
  logic stale_picture = 1'b0;
  logic picture_seen = 1'b0;

  // expected readiness of every row, from the reference
  logic model_active = 1'b0;
  int unsigned model_rows_ended = 0;
  logic row_final[MaxRows];
  int unsigned row_early[MaxRows];
  int unsigned row_late[MaxRows];
  int expected_qp[MaxRows];

  // expected report
  logic expect_state = 1'b0;
  logic state_seen = 1'b0;
  int unsigned state_early = 0;
  int unsigned state_end = 0;
  int unsigned state_late = 0;
  stream_e expected_stream;
  gv_stream_state_t expected_state;
  logic expected_none = 1'b0;
  logic state_late_seen = 1'b0;
  logic state_stray = 1'b0;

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
  logic request_reported = 1'b0;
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
  logic replay_pending = 1'b0;
  logic commit_ahead = 1'b0;
  gv_commit_t commit_queue[$];
  int unsigned commit_due[$];
  longint unsigned counted_mbs = 0;
  int unsigned decision_event[MaxRows];
  int unsigned decision_commit[MaxRows];
  int unsigned engine_free = 0;
  int unsigned foreign_events = 0;

  // coverage of the rules
  int unsigned rc_pictures = 0;
  int unsigned skip_pictures = 0;
  int unsigned idr_pictures = 0;
  int unsigned idr_ratio_pictures = 0;
  int unsigned unanalysed_pictures = 0;
  int unsigned early_pictures = 0;
  int unsigned filler_closes = 0;
  int unsigned scene_reports = 0;
  int unsigned skip_reports = 0;
  int unsigned holds = 0;
  int unsigned hold_skip_normal = 0;
  logic held_before_skip = 1'b0;
  int unsigned skip_after_idr = 0;
  int unsigned narrow_decisions = 0;
  int unsigned wide_decisions = 0;
  int unsigned decisions = 0;
  int unsigned plan_rows = 0;
  int unsigned end_rows = 0;
  int unsigned offsets_up = 0;
  int unsigned offsets_down = 0;
  int unsigned no_room = 0;
  int unsigned range_clamps = 0;
  int unsigned step_clamps = 0;
  int unsigned limit_clamps = 0;
  int unsigned fractions_seen = 0;
  int unsigned table_pictures = 0;
  int unsigned flat_pictures = 0;
  int unsigned floored_pictures = 0;
  int unsigned accepted = 0;
  int unsigned dropped = 0;
  int unsigned all_skip_then_full = 0;
  int unsigned still_then_full = 0;
  int unsigned right_pictures = 0;
  int unsigned still_holds = 0;
  int unsigned wide_means = 0;
  int unsigned size_steps_up = 0;
  int unsigned size_steps_down = 0;
  int unsigned replays = 0;
  int unsigned decision_replays = 0;
  int unsigned commits_ahead = 0;
  int unsigned commits_after = 0;
  int unsigned still_rows = 0;
  int unsigned aimed_offsets = 0;
  int unsigned aimed_steps = 0;
  int unsigned aimed_marks = 0;
  int unsigned resets = 0;
  int unsigned steady_checked = 0;
  int unsigned capped_full_pulls = 0;
  int unsigned short_loops = 0;

  // steady content: bits of an MB at the phase's QP, and the picture sizes
  int unsigned steady_bits = 0;
  int unsigned steady_qp = 0;
  int unsigned steady_index = 0;
  longint unsigned steady_bytes[$];
  longint unsigned steady_targets[$];

  // mid-picture reset
  int unsigned reset_picture = 0;
  int unsigned reset_mb = 0;
  int unsigned reset_hold = InitResetCycles;
  logic reset_done = 1'b0;

  task automatic report(input string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  task automatic check_cover(input string name, input int unsigned count);
    $display("tb_rc: cover %-28s %0d", name, count);
    if (count == 0) report($sformatf("cover point %s was never reached", name));
  endtask

  task automatic finish_test();
    errors += gv_chk_pkg::failures;
    $display("tb_rc: %0d pictures started, %0d reported, %0d requests (%0d wait cycles)",
             pictures_started, pictures_done, requests, request_waits);
    check_cover("rate control", rc_pictures);
    check_cover("skip-only", skip_pictures);
    check_cover("IDR", idr_pictures);
    check_cover("IDR ratio other than 8", idr_ratio_pictures);
    check_cover("IDR not analysed", unanalysed_pictures);
    check_cover("closed early", early_pictures);
    check_cover("closed by fillers", filler_closes);
    check_cover("reports without state", none_reports);
    check_cover("reports held", held_reports);
    check_cover("scene changes", scene_reports);
    check_cover("skip requests", skip_reports);
    check_cover("holds", holds);
    check_cover("hold, skip-only, normal", hold_skip_normal);
    check_cover("decisions", decisions);
    check_cover("decisions two rows ahead", narrow_decisions);
    check_cover("decisions one row ahead", wide_decisions);
    check_cover("rows planned", plan_rows);
    check_cover("rows taken at picture end", end_rows);
    check_cover("offsets up", offsets_up);
    check_cover("offsets down", offsets_down);
    check_cover("no room left", no_room);
    check_cover("range clamps", range_clamps);
    check_cover("step clamps", step_clamps);
    check_cover("limit clamps", limit_clamps);
    check_cover("every fraction", fractions_seen == 6'h3f ? 1 : 0);
    check_cover("pictures on a table", table_pictures);
    check_cover("pictures on the flat table", flat_pictures);
    check_cover("pictures with floored rows", floored_pictures);
    check_cover("tables accepted", accepted);
    check_cover("tables dropped", dropped);
    check_cover("all-skip table, full picture", all_skip_then_full);
    check_cover("still table, full picture", still_then_full);
    check_cover("detail on the right", right_pictures);
    check_cover("still pictures holding qp6", still_holds);
    check_cover("mean row offsets beyond 1", wide_means);
    check_cover("size steps up", size_steps_up);
    check_cover("size steps down", size_steps_down);
    check_cover("replays", replays);
    check_cover("replays at decision MBs", decision_replays);
    check_cover("commits ahead of their event", commits_ahead);
    check_cover("commits after their event", commits_after);
    check_cover("rows kept up by still MBs", still_rows);
    check_cover("offsets aimed", aimed_offsets);
    check_cover("size steps aimed", aimed_steps);
    check_cover("marks aimed", aimed_marks);
    check_cover("repeated requests", repeats);
    check_cover("requests before setup", early_requests);
    check_cover("foreign events", foreign_events);
    check_cover("resets", resets);
    check_cover("steady phases", steady_checked);
    check_cover("capped pulls over half full", capped_full_pulls);
    check_cover("short loops rounded up", short_loops);
    gv_tb_pkg::end_run(errors);
  endtask

  function automatic int unsigned mbs_of(input stream_e stream);
    return stream_cols[stream] * stream_rows[stream];
  endfunction

  // stream geometry: mostly narrow, so decision points fall in earlier rows
  task automatic new_geometry(input stream_e stream);
    if (chance(70)) begin
      stream_cols[stream] = pick(MinCols, NarrowCols);
      stream_rows[stream] = pick(MinRows, SmallRows);
    end else if (chance(90)) begin
      stream_cols[stream] = pick(MinCols, 40);
      stream_rows[stream] = pick(MinRows, 30);
    end else begin
      stream_cols[stream] = pick(MinCols, MaxCols);
      stream_rows[stream] = pick(MinRows, MaxRows);
    end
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
    kind = $urandom % 4;
    cfg.rc_idr_ratio = (kind == 0) ?
        6'd8 : (kind == 1) ? 6'(MinIdrRatio) : 6'(pick(MinIdrRatio, MaxIdrRatio));

    new_geometry(stream);
    mbs  = mbs_of(stream);

    // the target fits some QP inside the limits, now and then none
    kind = $urandom % 16;
    if (kind == 0) begin
      cfg.rc_target = 24'(pick(0, 63));
    end else if (kind == 1) begin
      cfg.rc_target = 24'($urandom);
    end else begin
      cfg.rc_target = 24'(mbs * pick(20, 600) / 8 + 1);
    end
    complexity[stream] = real'(pick(10, 4000));
    per_qp[stream] = 1.08 + real'(pick(0, 42)) / 100.0;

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

  // a configuration for the directed steps: rate control on, wide limits, a
  // target that a QP in the middle of the range meets
  task automatic directed_config();
    gv_stream_cfg_t cfg;
    int unsigned mbs;
    new_config(STREAM_MAIN);
    cfg = stream_cfg[STREAM_MAIN];

    // every other group decides two rows ahead
    directed_configs++;
    stream_cols[STREAM_MAIN] = directed_configs % 2 ? pick(MinCols, Distance - 1) :
        pick(Distance, NarrowCols);
    stream_rows[STREAM_MAIN] = pick(4, SmallRows);
    mbs = mbs_of(STREAM_MAIN);
    cfg.rc_enable = 1'b1;
    cfg.qp_min = QpW'(pick(0, 10));
    cfg.qp_max = QpW'(pick(40, QpLimit));
    cfg.qp_row_step = 3'(pick(1, MaxRowStep));
    complexity[STREAM_MAIN] = real'(pick(200, 2000));
    cfg.rc_target =
        24'(int'(real'(mbs) * complexity[STREAM_MAIN] / 8.0 * real'(pick(30, 300)) / 100.0) + 1);
    cfg.rc_bucket_size = 28'(int'(cfg.rc_target) * pick(2, 8));
    cfg.rc_bucket_high = 7'(pick(50, 90));
    cfg.scene_threshold = 16'(pick(50, 400));
    sad_level[STREAM_MAIN] = pick(100, 1000);
    stream_cfg[STREAM_MAIN] = cfg;
  endtask

  // the directed steps of a seed, in a random order of their groups
  task automatic plan_steps();
    int unsigned order[$];
    order = '{0, 1, 2, 3, 4, 5, 6, 7};
    order.shuffle();
    foreach (order[i]) begin
      plan_head.push_back(1'b1);
      case (order[i])
        0: plan = {plan, STEP_TABLE, STEP_ALL_SKIP, STEP_FULL, STEP_ALL_STILL, STEP_FULL};
        1: plan = {plan, STEP_TABLE, STEP_HOLD, STEP_SKIP_ONLY, STEP_AFTER_SKIP, STEP_TABLE};
        2: begin
          plan = {plan, STEP_IDR, STEP_PERIODIC, STEP_PERIODIC, STEP_IDR_CLOSE};
          plan = {plan, STEP_PERIODIC, STEP_PERIODIC, STEP_IDR};
        end
        3: plan = {plan, STEP_RIGHT, STEP_RIGHT, STEP_RIGHT, STEP_RIGHT};
        4: for (int k = 0; k < 6; k++) plan.push_back(STEP_FRACTION);
        5: plan = {plan, STEP_STEP_CLAMP, STEP_RANGE_CLAMP, STEP_RANGE_CLAMP, STEP_LIMIT_CLAMP};
        7: begin
          plan = {plan, STEP_FULL_BUCKET, STEP_FULL_BUCKET, STEP_FULL_BUCKET};
          plan = {plan, STEP_SHORT, STEP_SHORT, STEP_SHORT};
        end
        default: for (int k = 0; k < SteadyPictures; k++) plan.push_back(STEP_STEADY);
      endcase
      while (plan_head.size() < plan.size()) plan_head.push_back(1'b0);
    end
  endtask

  // a stream whose MB size depends only on the row QP
  task automatic new_steady_phase();
    gv_stream_cfg_t cfg;
    int unsigned mbs;
    directed_config();
    cfg = stream_cfg[STREAM_MAIN];
    cfg.qp_min = '0;
    cfg.qp_max = QpW'(QpLimit);
    cfg.rc_bucket_size = '0;
    cfg.rc_bucket_high = '0;
    cfg.scene_threshold = '0;
    stream_rows[STREAM_MAIN] = pick(6, SmallRows);
    mbs = mbs_of(STREAM_MAIN);
    steady_qp = pick(18, 34);
    steady_bits = pick(200, 2000);
    per_qp[STREAM_MAIN] = 1.12 + real'(pick(0, 28)) / 100.0;
    cfg.rc_target = 24'(int'(real'(mbs * steady_bits) / 8.0 * real'(pick(70, 140)) / 100.0));
    stream_cfg[STREAM_MAIN] = cfg;
    context_state[STREAM_MAIN] = '0;
    context_state[STREAM_MAIN].ref_valid = 1'b1;
    context_state[STREAM_MAIN].pics_since_idr = 16'd3;
    context_state[STREAM_MAIN].qp6 = Qp6W'(6 * steady_qp);
    steady_index = 0;
    steady_bytes.delete();
    steady_targets.delete();
  endtask

  // the steady phase: every picture from the fifth after the step inside the
  // band around its target
  task automatic check_steady();
    logic  settled;
    string text;
    settled = 1'b1;
    text = "";
    foreach (steady_bytes[k]) begin
      text = $sformatf("%s %0d/%0d", text, steady_bytes[k], steady_targets[k]);
      if (k >= SteadyStep + SteadySettle &&
          (100 * steady_bytes[k] > (100 + SteadyBand) * steady_targets[k] ||
           100 * steady_bytes[k] < (100 - SteadyBand) * steady_targets[k])) begin
        settled = 1'b0;
      end
    end
    $display("tb_rc: steady phase at %.2f per QP, bytes/target%s", per_qp[STREAM_MAIN], text);
    if (!settled) report("a steady phase left the band after the step");
    steady_checked++;
  endtask

  // state of the stream for a directed step
  task automatic directed_state(input step_e step);
    gv_stream_state_t state;
    gv_stream_cfg_t   cfg;
    state = context_state[STREAM_MAIN];
    cfg = stream_cfg[STREAM_MAIN];
    state.ref_damaged = 1'b0;
    if (step != STEP_SKIP_ONLY) state.skip_next = 1'b0;
    if (step != STEP_IDR && step != STEP_IDR_CLOSE && state.pics_since_idr == 0 && step != STEP_SKIP_ONLY &&
        step != STEP_AFTER_SKIP) begin
      state.pics_since_idr = 16'd1;
    end
    case (step)
      STEP_HOLD: begin
        // a scene change after a quiet picture, with the bucket near its mark
        state.scene_change = 1'b0;
        state.prev_sad_sum = 32'(sad_level[STREAM_MAIN] * mbs_of(STREAM_MAIN));
        state.bucket_level = 32'(longint'(cfg.rc_bucket_high) * cfg.rc_bucket_size / 100 +
                                 cfg.rc_target / 4);
        if (state.pics_since_idr == 0) state.pics_since_idr = 16'd1;
      end
      STEP_FRACTION: begin
        state.qp6 = Qp6W'(6 * pick(int'(cfg.qp_min) + 1, int'(cfg.qp_max) - 1) + plan_fraction);
        plan_fraction = (plan_fraction + 1) % 6;
      end
      STEP_FULL_BUCKET: begin
        state.prev_still = 1'b0;
        state.bucket_level = 32'(pick(int'(cfg.rc_bucket_size >> 1) + 1, int'(cfg.rc_bucket_size)));
      end
      STEP_SHORT: begin
        // two rows code fractions 1, 2, 4 and 5 a sixth or two below qp6
        state.qp6 = Qp6W'(6 * pick(int'(cfg.qp_min) + 4, int'(cfg.qp_max) - 4) +
                          (chance(50) ? pick(1, 2) : pick(4, 5)));
      end
      default: ;
    endcase
    context_state[STREAM_MAIN] = state;
  endtask

  // configuration changes of a directed step
  task automatic directed_step(input step_e step);
    gv_stream_cfg_t cfg;
    cfg = stream_cfg[STREAM_MAIN];
    case (step)
      STEP_STEP_CLAMP: begin
        cfg.qp_row_step = 3'd1;
      end
      STEP_RANGE_CLAMP: begin
        cfg.qp_row_step = 3'(MaxRowStep);
        cfg.qp_min = '0;
        cfg.qp_max = QpW'(QpLimit);
      end
      STEP_LIMIT_CLAMP: begin
        cfg.qp_max = QpW'(int'(context_state[STREAM_MAIN].qp6) / 6 + 1);
        cfg.qp_min = QpW'(int'(cfg.qp_max) > 2 ? int'(cfg.qp_max) - 2 : 0);
        cfg.qp_row_step = 3'(MaxRowStep);
      end
      STEP_TABLE, STEP_ALL_SKIP, STEP_ALL_STILL, STEP_FULL, STEP_FULL_BUCKET: begin
        cfg.scene_threshold = '0;
      end
      STEP_SHORT: begin
        cfg.scene_threshold = '0;
        stream_rows[STREAM_MAIN] = MinRows;
        if (stream_cols[STREAM_MAIN] >= Distance)
          stream_cols[STREAM_MAIN] = pick(MinCols, Distance - 1);
      end
      STEP_HOLD: begin
        cfg.scene_threshold = 16'(pick(50, 400));
      end
      STEP_IDR, STEP_IDR_CLOSE, STEP_PERIODIC: begin
        if (step != STEP_PERIODIC) cfg.rc_idr_ratio = 6'(pick(MinIdrRatio, MaxIdrRatio));
      end
      default: ;
    endcase
    stream_cfg[STREAM_MAIN] = cfg;
  endtask

  // picture of the stream's size, typed as the sequencer would
  task automatic new_picture();
    stream_e stream;
    gv_stream_state_t state;
    int unsigned kind;
    step_e step;
    logic head;

    step = STEP_RANDOM;
    head = 1'b0;
    if (pictures_started < 4) begin
      stream = stream_e'(pictures_started % NumStreams);
    end else if (plan.size() > 0 && chance(85)) begin
      stream = STREAM_MAIN;
      step   = plan.pop_front();
      head   = plan_head.pop_front();
    end else begin
      stream = plan.size() > 0 ? STREAM_PREVIEW : stream_e'(chance(75) ? 0 : 1);
    end
    if (pictures_started < 2 || step == STEP_RANDOM && chance(4)) new_config(stream);
    if (head || step != STEP_RANDOM && last_step[STREAM_MAIN] == STEP_RANDOM) directed_config();
    if (step == STEP_STEADY && (last_step[STREAM_MAIN] != STEP_STEADY ||
                                steady_index == SteadyPictures)) begin
      new_steady_phase();
    end
    if (step != STEP_RANDOM) begin
      directed_step(step);
      directed_state(step);
    end
    previous_step = last_step[stream];
    last_step[stream] = step;
    picture_step = step;

    // stream history: reset, random and damaged states now and then
    kind = (step != STEP_RANDOM) ? 50 : $urandom % 50;
    if (kind == 0) begin
      context_state[stream] = '0;
    end else if (kind == 1) begin
      context_state[stream] = random_bits#(gv_stream_state_t)::draw();
    end else if (kind == 2) begin
      context_state[stream].scene_change = ~context_state[stream].scene_change;
    end else if (kind == 3) begin
      context_state[stream].qp6 = Qp6W'($urandom);
    end
    state = context_state[stream];

    picture = random_bits#(gv_pic_t)::draw();
    picture.stream = stream;
    picture.cfg = stream_cfg[stream];
    picture.mb_cols = MbXW'(stream_cols[stream]);
    picture.mb_rows = MbRowsW'(stream_rows[stream]);
    if (step == STEP_IDR || step == STEP_IDR_CLOSE ||
        step == STEP_PERIODIC && state.pics_since_idr >= 2) begin
      picture.pic_type = PIC_IDR;
    end else if (!state.ref_valid || state.ref_damaged || step == STEP_RANDOM && chance(5)) begin
      picture.pic_type = PIC_IDR;
    end else if (state.skip_next || step == STEP_SKIP_ONLY) begin
      picture.pic_type = PIC_P_SKIP;
    end else begin
      picture.pic_type = PIC_P;
    end
    // an IDR picture after a change of geometry keeps a valid reference that
    // its window does not read, so the sequencer marks it not analysed
    picture.analysed = picture.pic_type == PIC_P;
    if (picture.pic_type == PIC_IDR && state.ref_valid) picture.analysed = !chance(30);
    picture.qp = QpW'(pick(0, QpLimit));

    // content of the picture
    case (step)
      STEP_ALL_SKIP, STEP_ALL_STILL: content = CONTENT_SKIP;
      STEP_FULL, STEP_STEP_CLAMP, STEP_HOLD: content = CONTENT_BRIGHT;
      STEP_RANGE_CLAMP: content = chance(50) ? CONTENT_BRIGHT : CONTENT_SKIP;
      STEP_RIGHT: content = CONTENT_RIGHT;
      STEP_STEADY: content = CONTENT_STEADY;
      STEP_RANDOM: begin
        kind = $urandom % 20;
        content = (kind == 0) ? CONTENT_BRIGHT : (kind == 1) ? CONTENT_SKIP :
            (kind < 4) ? CONTENT_RIGHT : CONTENT_NORMAL;
      end
      default: content = CONTENT_NORMAL;
    endcase
    if (step == STEP_STEADY) begin
      if (steady_index == SteadyStep) complexity[STREAM_MAIN] = 2.0;
      if (steady_index == 0) complexity[STREAM_MAIN] = 1.0;
      steady_index++;
    end
    scene_jump = step == STEP_HOLD || step == STEP_RANDOM && chance(5);
    aim_allowed = content != CONTENT_SKIP && content != CONTENT_STEADY &&
        (step == STEP_RANDOM || step == STEP_RIGHT || step == STEP_FRACTION ||
         step == STEP_FULL_BUCKET || step == STEP_SHORT || step ==
         STEP_STEP_CLAMP || step == STEP_RANGE_CLAMP || step == STEP_LIMIT_CLAMP);

    // the way the picture ends
    kind = (step != STEP_RANDOM) ? 40 : $urandom % 40;
    if (step == STEP_IDR_CLOSE) kind = 2;
    if (kind == 0) begin
      picture_end = END_NONE;
    end else if (kind == 1) begin
      picture_end = END_AT_ONCE;
      end_after   = pick(1, 30);
    end else if (kind < 5) begin
      picture_end = END_EARLY;
      end_after   = pick(0, mbs_of(stream) - 1);
    end else begin
      picture_end = END_COMPLETE;
    end

    // mostly still pictures, and pictures on either side of half still
    kind = $urandom % 6;
    if (step == STEP_ALL_STILL) begin
      still_percent = 100;
    end else if (step == STEP_ALL_SKIP || step == STEP_STEADY || step == STEP_HOLD ||
                 step == STEP_FULL_BUCKET || step == STEP_SHORT ||
                 step == STEP_FULL || step == STEP_TABLE) begin
      still_percent = 0;
    end else begin
      still_percent = (kind == 0) ? 100 : (kind == 1) ? pick(45, 55) : pick(0, 100);
    end

    event_percent = pick(20, 100);
    if (!reset_done && pictures_started > reset_picture) reset_picture = pictures_started;
    if (pictures_started == reset_picture) begin
      reset_mb = stream_cols[stream] + ($urandom % (mbs_of(stream) - stream_cols[stream] + 1));
    end
    pictures_started++;
  endtask

  // start of the picture in the reference, and the rows it plans
  task automatic model_start();
    gv_stream_state_t s;
    gv_stream_cfg_t   cfg;
    int               fraction;
    s   = context_state[picture.stream];
    cfg = picture.cfg;
    gv_rc_ref_config(int'(cfg.rc_enable), int'(cfg.rc_target), int'(cfg.rc_bucket_size),
                     int'(cfg.rc_bucket_high), int'(cfg.rc_idr_ratio), int'(cfg.scene_threshold),
                     int'(cfg.qp_min), int'(cfg.qp_max), int'(cfg.qp_row_step));
    gv_rc_ref_state(int'(s.ref_valid), int'(s.pics_since_idr), int'(s.qp6), int'(s.prev_sad_sum),
                    int'(s.bucket_level), int'(s.scene_change), int'(s.prev_still));
    gv_rc_ref_start(int'(picture.pic_type), int'(picture.qp), int'(picture.stream),
                    int'(picture.mb_cols), int'(picture.mb_rows), int'(picture.analysed));
    counted_sad_sum = 0;
    counted_mbs = 0;
    bits_sent = 0;
    for (int row = 0; row < MaxRows; row++) row_final[row] = 1'b0;
    for (int row = 0; row < int'(picture.mb_rows); row++) mark_row(row, handshake_cycle);

    if (verbose) begin
      $display("tb_rc: cycle %0d picture %0d stream %0d type %0d %0dx%0d end %s step %s, q6 %0d",
               handshake_cycle, pictures_started - 1, picture.stream, picture.pic_type,
               picture.mb_cols, picture.mb_rows, picture_end.name(), picture_step.name(),
               gv_rc_ref_info(InfoQ6));
    end
    if (cfg.rc_enable) rc_pictures++;
    if (picture.pic_type == PIC_P_SKIP) skip_pictures++;
    if (picture.pic_type == PIC_IDR) idr_pictures++;
    if (picture.pic_type == PIC_IDR && cfg.rc_enable && cfg.rc_idr_ratio != 6'd8) begin
      idr_ratio_pictures++;
    end
    if (picture.pic_type == PIC_IDR && s.ref_valid && !picture.analysed) unanalysed_pictures++;
    if (picture_end == END_EARLY || picture_end == END_AT_ONCE) early_pictures++;
    if (content == CONTENT_RIGHT && cfg.rc_enable) right_pictures++;
    if (cfg.rc_enable && picture.pic_type == PIC_P) begin
      fraction = gv_rc_ref_info(InfoFraction);
      if (fraction >= 0 && fraction < 6) fractions_seen |= 1 << fraction;
      if (gv_rc_ref_info(InfoTable) != 0) table_pictures++;
      else flat_pictures++;
      if (gv_rc_ref_info(InfoFloored) > 0) floored_pictures++;
      if (picture_step == STEP_FULL && previous_step == STEP_ALL_SKIP && gv_rc_ref_info(
              InfoTable
          ) != 0) begin
        all_skip_then_full++;
      end
      if (picture_step == STEP_FULL && previous_step == STEP_ALL_STILL && gv_rc_ref_info(
              InfoTable
          ) == 0) begin
        still_then_full++;
      end
    end
  endtask

  // a row whose QP the reference has made final, due in the window that the
  // unit document gives for its cause
  task automatic mark_row(input int row, input int unsigned event_cycle);
    int cause;
    int unsigned take;
    if (row < 0 || row >= MaxRows || row_final[row]) return;
    cause = gv_rc_ref_row_cause(row);
    if (cause == RowOpen) return;
    row_final[row]   = 1'b1;
    expected_qp[row] = gv_rc_ref_row_qp(row);
    case (cause)
      RowPlan: begin
        row_early[row] = handshake_cycle + PlanCycles;
        row_late[row]  = handshake_cycle + PlanCycles;
        plan_rows++;
      end
      RowDecided: begin
        // the engine takes one decision at a time, in row order, once its
        // event and commit have come and the row table is ready
        take = decision_event[row] + TakeCycles;
        if (take < decision_commit[row] + CommitTakeCycles) begin
          take = decision_commit[row] + CommitTakeCycles;
        end
        if (take < handshake_cycle + TableReadyCycles) take = handshake_cycle + TableReadyCycles;
        if (take < engine_free) take = engine_free;
        engine_free = take + DecideCycles[gv_rc_ref_info(InfoLead)];
        if (verbose) begin
          $display("tb_rc: row %0d decided, event %0d, commit %0d, taken %0d, final %0d", row,
                   decision_event[row], decision_commit[row], take, engine_free);
        end
        row_early[row] = engine_free;
        row_late[row]  = engine_free;
        count_decision(row);
      end
      default: begin
        row_early[row] = event_cycle + EndRowCycles;
        row_late[row]  = event_cycle + EndRowCycles;
        if (row_late[row] < engine_free + EndRowCycles) row_late[row] = engine_free + EndRowCycles;
        end_rows++;
      end
    endcase
  endtask

  // rows that the last call of the reference made final
  task automatic mark_decided();
    for (int row = 0; row < int'(picture.mb_rows); row++) begin
      if (!row_final[row] && gv_rc_ref_row_cause(row) == RowDecided) mark_row(row, cycle - 1);
    end
  endtask

  // cycles of the event and the commit of each decision MB
  task automatic note_event();
    int row;
    if (!acct_if.mb_valid) return;
    row = int'(acct_if.mb_addr) / int'(picture.mb_cols) + gv_rc_ref_info(InfoLead);
    if (row < int'(picture.mb_rows) && gv_rc_ref_decision_addr(row) == int'(acct_if.mb_addr)) begin
      decision_event[row] = cycle - 1;
    end
  endtask

  task automatic note_commit();
    int row;
    if (commit_if.commit.kind != COMMIT_OK || commit_if.commit.rec.stream != picture.stream) return;
    row = int'(commit_if.commit.rec.mb_addr) / int'(picture.mb_cols) + gv_rc_ref_info(InfoLead);
    if (row < int'(picture.mb_rows) && gv_rc_ref_decision_addr(
            row
        ) == int'(commit_if.commit.rec.mb_addr)) begin
      decision_commit[row] = cycle - 1;
    end
  endtask

  task automatic count_decision(input int row);
    int offset;
    int clamps;
    decisions++;
    if (gv_rc_ref_info(InfoLead) == 2) narrow_decisions++;
    else wide_decisions++;
    offset = gv_rc_ref_row_offset(row);
    clamps = gv_rc_ref_row_clamps(row);
    if (offset > 0) offsets_up++;
    if (offset < 0) offsets_down++;
    if (clamps & ClampNoRoom) no_room++;
    if (clamps & ClampRange) range_clamps++;
    if (clamps & ClampStep) step_clamps++;
    if (clamps & ClampLimit) limit_clamps++;
    if (clamps & ClampStill) still_rows++;
  endtask

  // the picture end: expected state, and the write-back of the sequencer
  task automatic model_end();
    gv_stream_state_t s;
    logic full_bucket;
    logic loop_ran;
    s = context_state[picture.stream];
    expected_state = s;
    expected_state.qp6 = Qp6W'(gv_rc_ref_result(ResQp6));
    expected_state.bucket_level = gv_rc_ref_result(ResBucketLevel);
    expected_state.scene_change = gv_rc_ref_result(ResSceneChange) != 0;
    expected_state.skip_next = gv_rc_ref_result(ResSkipNext) != 0;
    expected_state.prev_still = gv_rc_ref_result(ResPrevStill) != 0;
    expected_stream = picture.stream;
    expected_none = 1'b0;
    expect_state = 1'b1;
    state_seen = 1'b0;
    state_late_seen = 1'b0;
    over_due = 1'b1;
    over_wait = pick(0, MaxOverWait);
    for (int row = 0; row < int'(picture.mb_rows); row++) mark_row(row, cycle - 1);
    report_window(cycle - 1);

    if (verbose || picture_step == STEP_STEADY) begin
      $display(
          "tb_rc: picture %0d stream %0d type %0d: %0d bytes against %0d, qp6 %0d to %0d, Qi %0d f %0d, mean row offset %0d.%0d",
          pictures_started - 1, picture.stream, picture.pic_type, bits_sent >> 3, gv_rc_ref_info(
          InfoTarget), s.qp6, expected_state.qp6, gv_rc_ref_info(InfoQi), gv_rc_ref_info(
          InfoFraction), gv_rc_ref_info(InfoMean10) / 10, (gv_rc_ref_info(InfoMean10
          ) < 0 ? -1 : 1) * gv_rc_ref_info(InfoMean10) % 10);
    end
    if (expected_state.scene_change) scene_reports++;
    if (expected_state.skip_next) skip_reports++;
    if (gv_rc_ref_info(InfoHold) != 0) holds++;
    if (gv_rc_ref_info(InfoAccepted) != 0) accepted++;
    if (gv_rc_ref_info(InfoDropped) != 0) dropped++;
    if (gv_rc_ref_info(InfoSizeStep) > 0) size_steps_up++;
    if (gv_rc_ref_info(InfoSizeStep) < 0) size_steps_down++;
    if (picture.cfg.rc_enable && picture.pic_type == PIC_P && (gv_rc_ref_info(
            InfoMean10
        ) >= 15 || gv_rc_ref_info(
            InfoMean10
        ) <= -15)) begin
      wide_means++;
    end
    if (gv_rc_ref_info(InfoStillHeld) != 0) still_holds++;
    if (picture.cfg.rc_enable && picture.pic_type == PIC_P) begin
      full_bucket = s.bucket_level > 32'(picture.cfg.rc_bucket_size >> 1);
      loop_ran = gv_rc_ref_info(InfoComplete) != 0 && gv_rc_ref_info(InfoHold) == 0;
      if (full_bucket && (s.bucket_level >> 3) > 32'(picture.cfg.rc_target >> 5))
        capped_full_pulls++;
      if (loop_ran && gv_rc_ref_info(InfoRound) > int'(picture.mb_rows)) short_loops++;
    end
    if (picture.pic_type == PIC_P && picture.cfg.rc_enable && last_type[picture.stream] ==
        PIC_P_SKIP && previous_step == STEP_SKIP_ONLY && held_before_skip && s.scene_change &&
        gv_rc_ref_info(
            InfoComplete
        ) != 0) begin
      hold_skip_normal++;
    end
    if (picture_step == STEP_HOLD) held_before_skip = gv_rc_ref_info(InfoHold) != 0;
    else if (picture_step != STEP_SKIP_ONLY && picture.stream == STREAM_MAIN)
      held_before_skip = 1'b0;
    last_type[picture.stream] = picture.pic_type;

    if (picture_step == STEP_STEADY) begin
      steady_bytes.push_back(bits_sent >> 3);
      steady_targets.push_back(longint'(gv_rc_ref_info(InfoTarget)));
      if (steady_index == SteadyPictures) check_steady();
    end
  endtask

  // the report comes 16 cycles after pic_end, up to 8 later while the table
  // writes the last row of a picture on the table in use, 70 after a mostly
  // still picture and 113 + R after one that sets the table, once the engine
  // and the table are done; with decisions still waiting it lies between
  task automatic report_window(input int unsigned end_cycle);
    logic loop;
    int unsigned busy;
    loop = picture.cfg.rc_enable && picture.pic_type == PIC_P &&
        gv_rc_ref_info(InfoComplete) != 0 && gv_rc_ref_info(InfoHold) == 0;
    busy = end_cycle;
    if (busy < engine_free) busy = engine_free;
    if (busy < handshake_cycle + TableReadyCycles) busy = handshake_cycle + TableReadyCycles;
    state_end   = end_cycle;
    state_early = end_cycle + StateCycles;
    state_late  = busy + AcceptCycles + int'(picture.mb_rows) + LastRowCycles;
    if (busy != end_cycle) return;
    if (!loop) begin
      state_late = state_early;
      if (gv_rc_ref_info(InfoTable) != 0) state_late = state_early + LastRowCycles;
    end else if (gv_rc_ref_info(InfoStill) != 0) begin
      state_early = end_cycle + StillCycles;
      state_late  = state_early;
    end else begin
      state_early = end_cycle + AcceptCycles + int'(picture.mb_rows);
      state_late  = state_early;
    end
  endtask

  task automatic write_back();
    gv_stream_state_t state;
    state = expected_state;
    state.ref_valid = 1'b1;
    state.ref_damaged = picture_step == STEP_RANDOM && chance(3);
    state.pics_since_idr = (picture.pic_type == PIC_IDR) ? '0 : state.pics_since_idr + 1'b1;
    if (picture.analysed) state.prev_sad_sum = 32'(counted_sad_sum);
    context_state[expected_stream] = state;
  endtask

  // size of a coded MB at the row's QP
  function automatic int unsigned mb_bits(input stream_e stream, input int qp, input int x,
                                          input int width);
    real size;
    // a picture's bit sum is kept in 32 bits, which no real picture fills
    if (bits_sent >= 64'h4000_0000) return 0;
    size = complexity[stream] * (per_qp[stream] ** (26.0 - real'(qp)));
    case (content)
      CONTENT_STEADY: begin
        size = complexity[stream] * real'(steady_bits) *
            (per_qp[stream] ** (real'(steady_qp) - real'(qp)));
        return int'($floor(size));
      end
      CONTENT_SKIP: begin
        if (chance(95)) return 0;
        return pick(1, 40);
      end
      CONTENT_BRIGHT: size = size * 6.0;
      CONTENT_RIGHT: size = (2 * x >= width) ? size * 1.9 : size * 0.1;
      default: ;
    endcase
    if (chance(15)) return 0;
    if (chance(1)) return MaxEventBits;
    size = size * real'(pick(25, 175)) / 100.0;
    if (size > real'(MaxEventBits)) return MaxEventBits;
    return int'(size);
  endfunction

  function automatic logic [SadW-1:0] mb_sad(input stream_e stream);
    int unsigned level;
    level = sad_level[stream];
    if (scene_jump) level = level * 8 + 4000;
    return SadW'(pick(level / 2, level + level / 2 + 1));
  endfunction

  // a commit report of an MB, on the broadcast in this cycle when it is
  // free, else queued behind the others
  function automatic gv_commit_t mb_commit(input logic own, input commit_kind_e kind,
                                           input int unsigned addr);
    gv_commit_t report;
    report = random_bits#(gv_commit_t)::draw();
    report.kind = kind;
    report.rec.mb_addr = MbAddrW'(addr);
    report.rec.filler = chance(5);
    report.rec.unanalysed = chance(5);
    report.rec.stream = own ? picture.stream : stream_e'(~picture.stream);
    report.rec.zero_sad = mb_sad(picture.stream);
    report.rec.still = chance(still_percent);
    return report;
  endfunction

  task automatic send_commit(input gv_commit_t report, input int unsigned delay);
    if (delay == 0 && !commit_if.valid && commit_queue.size() == 0) begin
      commit_if.valid  = 1'b1;
      commit_if.commit = report;
      aim_sad();
    end else begin
      commit_queue.push_back(report);
      commit_due.push_back(cycle + (delay == 0 ? 1 : delay));
    end
  endtask

  // a commit that the scene and still statistics count
  function automatic logic counted_commit(input gv_commit_t report);
    return report.kind == COMMIT_OK && !report.rec.filler && !report.rec.unanalysed &&
        report.rec.stream == picture.stream;
  endfunction

  // SAD of the last MB's commit next to the scene threshold
  task automatic aim_sad();
    gv_stream_state_t state;
    longint signed sad;
    if (!aim_allowed || !counted_commit(commit_if.commit)) return;
    if (int'(commit_if.commit.rec.mb_addr) != mbs_of(picture.stream) - 1 || !chance(25)) return;
    state = context_state[picture.stream];
    sad   = longint'(state.prev_sad_sum) - longint'(counted_sad_sum) - 1 + $urandom % 3;
    sad += (chance(50) ? 1 : -1) * longint'(picture.cfg.scene_threshold) * (counted_mbs + 1);
    if (sad >= 0 && sad < 2 ** SadW) begin
      commit_if.commit.rec.zero_sad = SadW'(sad);
      aimed_marks++;
    end
  endtask

  // bits of the event at a boundary of what the reference decides from it:
  // the least count that reaches a chosen result, or one less
  task automatic aim_bits(input int mb_valid, input int mb_addr, input int row_end,
                          input int pic_end, inout int unsigned counter);
    int low;
    int high;
    int wanted;
    int unsigned lo;
    int unsigned hi;
    int unsigned mid;
    low  = gv_rc_ref_probe(0, mb_valid, mb_addr, row_end, pic_end);
    high = gv_rc_ref_probe(MaxEventBits, mb_valid, mb_addr, row_end, pic_end);
    if (low == ProbeNone || high == ProbeNone || low == high) return;
    wanted = (low < high) ? low + 1 + int'($urandom % (high - low)) :
        high + 1 + int'($urandom % (low - high));
    lo = 0;
    hi = MaxEventBits;
    while (lo < hi) begin
      mid = (lo + hi) / 2;
      if ((low < high) ? gv_rc_ref_probe(
              mid, mb_valid, mb_addr, row_end, pic_end
          ) >= wanted : gv_rc_ref_probe(
              mid, mb_valid, mb_addr, row_end, pic_end
          ) < wanted) begin
        hi = mid;
      end else begin
        lo = mid + 1;
      end
    end
    if (lo > 0 && chance(50)) lo--;
    acct_if.bits = 19'(lo);
    counter++;
  endtask

  // bits of a picture end next to the high mark
  task automatic aim_mark();
    gv_stream_state_t state;
    gv_stream_cfg_t   cfg;
    longint unsigned  wanted;
    state  = context_state[picture.stream];
    cfg    = picture.cfg;
    wanted = (longint'(cfg.rc_bucket_high) * cfg.rc_bucket_size) / 100 + $urandom % 2;
    wanted = 8 * (wanted + cfg.rc_target - state.bucket_level);
    if (wanted >= bits_sent && wanted - bits_sent <= MaxEventBits) begin
      acct_if.bits = 19'(wanted - bits_sent);
      aimed_marks++;
    end
  endtask

  // an MB near a decision point is replayed more often
  function automatic logic near_decision(input int unsigned addr);
    int decided;
    for (int row = 0; row < int'(picture.mb_rows); row++) begin
      decided = gv_rc_ref_decision_addr(row);
      if (decided >= 0 && int'(addr) + 1 >= decided && int'(addr) <= decided + 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic drive_event(input logic mb_valid, input int unsigned bits);
    acct_if.valid = 1'b1;
    acct_if.stream = picture.stream;
    acct_if.mb_valid = mb_valid;
    acct_if.bits = 19'(bits);
  endtask

  // the rest of an IDR picture closed early: fillers, which the writer
  // accounts without an MB, a few to an event
  task automatic drive_fillers();
    int unsigned count;
    count = pick(1, 4);
    if (count > mbs_of(picture.stream) - mbs_sent) count = mbs_of(picture.stream) - mbs_sent;
    drive_event(1'b0, count * FillerBits + (chance(10) ? pick(30, 90) : 0));
    if (chance(50)) begin
      send_commit(mb_commit(1'b1, COMMIT_OK, mbs_sent), 0);
      if (commit_if.valid) commit_if.commit.rec.filler = 1'b1;
    end
    mbs_sent += count;
    if (mbs_sent == mbs_of(picture.stream)) begin
      acct_if.pic_end = 1'b1;
      all_sent = 1'b1;
    end
  endtask

  task automatic drive_accounting();
    int unsigned cols;
    int unsigned rows;
    int unsigned addr;
    int unsigned bits;
    int unsigned delay;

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

    // commits that were held back come first, one a cycle
    if (commit_queue.size() > 0 && commit_due[0] <= cycle) begin
      commit_if.valid  = 1'b1;
      commit_if.commit = commit_queue.pop_front();
      void'(commit_due.pop_front());
      aim_sad();
    end

    if (model_active && !all_sent && chance(event_percent)) begin
      addr = next_y * cols + next_x;

      // closed at once, before the rows have a QP
      if (picture_end == END_AT_ONCE) begin
        if (cycle >= handshake_cycle + end_after) begin
          drive_event(1'b0, pick(0, 4000));
          acct_if.pic_end = 1'b1;
          all_sent = 1'b1;
        end
        return;
      end

      // an early close after the commits of the picture: one skip run in a
      // P picture, fillers in an IDR picture
      if (picture_end == END_EARLY && mbs_sent >= end_after && !commit_ahead) begin
        if (commit_queue.size() > 0) return;
        if (picture.pic_type == PIC_IDR) begin
          if (mbs_sent == end_after) filler_closes++;
          drive_fillers();
        end else begin
          drive_event(1'b0, pick(0, 60000));
          acct_if.pic_end = 1'b1;
          all_sent = 1'b1;
        end
        return;
      end

      // parameter sets and slice headers
      if (header_pending || content != CONTENT_STEADY && chance(2)) begin
        drive_event(1'b0, content == CONTENT_STEADY ? 0 : content == CONTENT_SKIP ? pick(0, 200
                    ) : pick(0, 2000));
        header_pending = 1'b0;
        return;
      end

      // commits that carry no MB bits
      if (!commit_if.valid && chance(3)) begin
        send_commit(mb_commit(chance(90), commit_kind_e'(pick(1, 3)), $urandom), 0);
        return;
      end

      // the writer's trailing bits after the last MB and its commit
      if (next_y == rows) begin
        if (commit_queue.size() > 0) return;
        drive_event(1'b0, content == CONTENT_STEADY ? 0 : pick(0, 40));
        acct_if.pic_end = 1'b1;
        if (aim_allowed && chance(50)) begin
          if (chance(60)) aim_bits(0, 0, 0, 1, aimed_steps);
          else aim_mark();
        end
        all_sent = 1'b1;
        return;
      end

      // MBs in raster order once their row has a QP
      if (rows_answered <= next_y) return;

      // a slice cap replay: the closing event, then the MB in a new slice
      if (!replay_pending && !commit_ahead && content != CONTENT_STEADY && chance(
              near_decision(addr) ? 25 : 2
          )) begin
        drive_event(1'b0, pick(1, 60));
        send_commit(mb_commit(1'b1, COMMIT_REPLAY_CAP, addr), 0);
        replay_pending = 1'b1;
        replays++;
        if (near_decision(addr)) decision_replays++;
        return;
      end

      // the commit report before, with or after the accounting event; the
      // last MB's report comes no later than the picture end
      if (!commit_ahead && !commit_if.valid && commit_queue.size() == 0 && chance(15)) begin
        send_commit(mb_commit(1'b1, COMMIT_OK, addr), 0);
        commit_ahead = 1'b1;
        commits_ahead++;
        return;
      end
      if (!commit_ahead && addr == mbs_of(picture.stream) - 1 && !trailing_end) begin
        if (commit_if.valid || commit_queue.size() > 0) return;
        send_commit(mb_commit(1'b1, COMMIT_OK, addr), 0);
      end else if (!commit_ahead) begin
        delay = pick(0, 3);
        if (delay > 0) commits_after++;
        send_commit(mb_commit(1'b1, COMMIT_OK, addr), delay);
      end
      commit_ahead = 1'b0;

      bits = mb_bits(picture.stream, answered_qp[next_y], int'(next_x), int'(cols));
      if (replay_pending) bits += pick(20, 120);
      if (bits > MaxEventBits) bits = MaxEventBits;
      replay_pending = 1'b0;
      drive_event(1'b1, bits);
      acct_if.mb_addr = MbAddrW'(addr);
      acct_if.mb_y = MbYW'(next_y);
      acct_if.row_end = next_x == cols - 1;
      acct_if.pic_end = acct_if.row_end && next_y == rows - 1 && !trailing_end;
      if (aim_allowed && !acct_if.pic_end && chance(40)) begin
        aim_bits(1, int'(addr), int'(acct_if.row_end), 0, aimed_offsets);
      end
      if (acct_if.pic_end && aim_allowed && chance(50)) begin
        if (chance(60)) aim_bits(1, int'(addr), 1, 1, aimed_steps);
        else aim_mark();
      end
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
    if (!commit_if.valid && chance(4)) send_commit(mb_commit(1'b0, COMMIT_OK, $urandom), 0);
  endtask

  // a stage asks for the next row, held until answered, and now and then
  // again for a row that has not ended
  task automatic drive_stage();
    if (rowqp_if.req_valid) return;
    request_reported = 1'b0;
    rowqp_if.row = MbYW'($urandom);

    // row 0 asked for before the first setup after reset must wait for it
    if (!picture_seen && setup_pending && chance(20)) begin
      rowqp_if.req_valid = 1'b1;
      rowqp_if.row = '0;
      request_repeat = 1'b1;
      early_requests++;
      return;
    end

    if (!model_active || all_sent) return;
    if (rows_answered < int'(picture.mb_rows) && chance(40)) begin
      rowqp_if.req_valid = 1'b1;
      rowqp_if.row = MbYW'(rows_answered);
      request_repeat = 1'b0;
    end else if (rows_answered > model_rows_ended && chance(1)) begin
      rowqp_if.req_valid = 1'b1;
      rowqp_if.row = MbYW'(pick(model_rows_ended, rows_answered - 1));
      request_repeat = 1'b1;
      repeats++;
    end
  endtask

  // rate state returned at picture end, held until taken
  task automatic check_state();
    // timing: the report rises in its window and stays until it is taken
    if (expect_state && !state_seen && !state_late_seen && state_valid !== 1'b1 &&
        cycle >= state_late) begin
      report($sformatf(
             "state_valid late, due from cycle %0d to %0d (pic_end at %0d)",
             state_early,
             state_late,
             state_end
             ));
      state_late_seen = 1'b1;
    end
    if (state_valid === 1'b1 && !expect_state && !state_stray) begin
      report("state_valid without a picture to report");
      state_stray = 1'b1;
    end
    if (state_valid !== 1'b1 && state_seen) begin
      report("state_valid fell before the report was taken");
      state_seen   = 1'b0;
      expect_state = 1'b0;
    end

    // contents, once a report
    if (state_valid === 1'b1 && expect_state && !state_seen) begin
      state_seen = 1'b1;
      if (verbose) begin
        $display("tb_rc: report at cycle %0d, window %0d to %0d, pic_end at %0d", cycle,
                 state_early, state_late, state_end);
      end
      if (cycle < state_early) begin
        report($sformatf(
               "state_valid early, due from cycle %0d to %0d (pic_end at %0d)",
               state_early,
               state_late,
               state_end
               ));
      end
      if (state_stream !== expected_stream || state_none !== expected_none) begin
        report($sformatf(
               "state for stream %0d none %b, expected %0d %b",
               state_stream,
               state_none,
               expected_stream,
               expected_none
               ));
      end else if (!expected_none && state_out !== expected_state) begin
        report($sformatf(
               "state qp6 %0d level %0d scene %b skip %b still %b, expected %0d %0d %b %b %b",
               state_out.qp6,
               state_out.bucket_level,
               state_out.scene_change,
               state_out.skip_next,
               state_out.prev_still,
               expected_state.qp6,
               expected_state.bucket_level,
               expected_state.scene_change,
               expected_state.skip_next,
               expected_state.prev_still
               ));
      end
    end

    // the sequencer now and then holds the report off for a while
    if (ready_hold > 0) begin
      ready_hold--;
      state_ready = 1'b0;
    end else if (state_valid === 1'b1 && chance(3)) begin
      ready_hold  = pick(1, 60);
      state_ready = 1'b0;
    end else begin
      state_ready = chance(60);
    end
    if (state_valid === 1'b1 && !state_ready) held_reports++;

    if (state_valid === 1'b1 && state_ready) state_stray = 1'b0;
    if (state_seen && state_valid === 1'b1 && state_ready) begin
      pictures_done++;
      if (expected_none) begin
        // the sequencer starts the stream's loop over from the job's QP
        context_state[expected_stream].qp6 = Qp6W'(6 * int'(picture.qp));
        none_reports++;
      end else begin
        write_back();
      end
      expect_state = 1'b0;
      state_seen   = 1'b0;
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
      state_seen = 1'b0;
      state_late_seen = 1'b0;
      state_end = cycle;
      state_early = cycle + NoneCycles;
      if (state_early < handshake_cycle + NoneSetupCycles) begin
        state_early = handshake_cycle + NoneSetupCycles;
      end
      state_late = state_early;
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
                 !rowqp_if.req_valid && commit_queue.size() == 0 &&
                 pictures_started < NumPictures) begin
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
      resets++;
      $display("tb_rc: reset at cycle %0d after %0d MBs of %0dx%0d", cycle, mbs_sent,
               picture.mb_cols, picture.mb_rows);
    end
  endtask

  // effects of the last clock edge on the reference, in the order the unit
  // takes them: setup, then commits, then accounting
  task automatic model_edge();
    int decided;
    if (!rst_n) begin
      model_active = 1'b0;
      expect_state = 1'b0;
      state_seen = 1'b0;
      over_due = 1'b0;
      over_sent = 1'b0;
      setup_pending = 1'b0;
      all_sent = 1'b1;
      replay_pending = 1'b0;
      commit_ahead = 1'b0;
      commit_queue.delete();
      commit_due.delete();
      rows_answered = 0;
      for (int row = 0; row < MaxRows; row++) row_final[row] = 1'b0;
      stale_picture = 1'b0;
      picture_seen  = 1'b0;
      foreach (context_state[s]) context_state[s] = random_bits#(gv_stream_state_t)::draw();
      foreach (last_step[s]) last_step[s] = STEP_RANDOM;
      gv_rc_ref_reset();
      return;
    end

    if (pic_if.valid && pic_if.ready) begin
      setup_pending = 1'b0;
      model_active = 1'b1;
      handshake_cycle = cycle - 1;
      model_rows_ended = 0;
      rows_answered = 0;
      engine_free = 0;
      commit_ahead = 1'b0;
      next_x = 0;
      next_y = 0;
      mbs_sent = 0;
      trailing_end = chance(50);
      all_sent = picture_end == END_NONE;
      header_pending = 1'b1;
      replay_pending = 1'b0;
      model_start();
      stale_picture = picture_end == END_NONE;
      picture_seen = 1'b1;
      over_sent = 1'b0;
      over_due = picture_end == END_NONE;
      over_wait = pick(0, MaxOverWait);
    end else if (model_active) begin
      if (commit_if.valid) begin
        note_commit();
        void'(gv_rc_ref_commit(
            int'(commit_if.commit.kind),
            int'(commit_if.commit.rec.filler),
            int'(commit_if.commit.rec.unanalysed),
            int'(commit_if.commit.rec.stream),
            int'(commit_if.commit.rec.zero_sad),
            int'(commit_if.commit.rec.still),
            int'(commit_if.commit.rec.mb_addr)
        ));
        mark_decided();
        if (counted_commit(commit_if.commit) && picture.analysed) begin
          counted_sad_sum += commit_if.commit.rec.zero_sad;
          counted_mbs++;
        end
      end
      if (acct_if.valid && acct_if.stream == picture.stream) begin
        note_event();
        void'(gv_rc_ref_acct(
            int'(acct_if.bits),
            int'(acct_if.mb_valid),
            int'(acct_if.mb_addr),
            int'(acct_if.row_end),
            int'(acct_if.pic_end)
        ));
        mark_decided();
        bits_sent += acct_if.bits;
        if (acct_if.row_end) model_rows_ended++;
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
        rows_answered++;
      end
      rowqp_if.req_valid = 1'b0;
    end
  endtask

  // answer to the row request in the cycle just driven
  task automatic check_request();
    logic expected_ready;
    logic may_be_ready;
    int   row;
    sampled_req_ready = rowqp_if.req_ready;
    if (!rst_n) begin
      if (rowqp_if.req_ready !== 1'b0 || state_valid !== 1'b0) begin
        report($sformatf(
               "req_ready %b and state_valid %b while rst_n is low", rowqp_if.req_ready, state_valid
               ));
      end
      return;
    end
    if (!rowqp_if.req_valid) return;

    row = int'(rowqp_if.row);
    expected_ready = picture_seen && row_final[row] && cycle >= row_late[row];
    may_be_ready = picture_seen && row_final[row] && cycle >= row_early[row];
    if (!request_reported && (rowqp_if.req_ready === 1'b1 && !may_be_ready ||
                              rowqp_if.req_ready !== 1'b1 && expected_ready)) begin
      request_reported = 1'b1;
      report($sformatf(
             "row %0d req_ready %b, expected from cycle %0d to %0d (final %b, %0d rows ended)",
             row,
             rowqp_if.req_ready,
             row_early[row],
             row_late[row],
             row_final[row],
             model_rows_ended
             ));
      // the stage takes the answer anyway, so the picture goes on
    end
    if (rowqp_if.req_ready !== 1'b1) request_waits++;
    if (rowqp_if.req_ready === 1'b1 && row_final[row] && int'(rowqp_if.qp) != expected_qp[row]) begin
      report($sformatf(
             "row %0d QP %0d, expected %0d (plan %0d, offset %0d, q6 %0d)",
             row,
             rowqp_if.qp,
             expected_qp[row],
             gv_rc_ref_row_plan(
                 row
             ),
             gv_rc_ref_row_offset(
                 row
             ),
             gv_rc_ref_info(
                 InfoQ6
             )
             ));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    plan_steps();
    reset_picture = pick(NumPictures / 2, NumPictures - 3);
    foreach (context_state[s]) context_state[s] = random_bits#(gv_stream_state_t)::draw();
    foreach (last_step[s]) last_step[s] = STEP_RANDOM;
    foreach (last_type[s]) last_type[s] = PIC_NONE;
    foreach (complexity[s]) complexity[s] = 100.0;
    foreach (per_qp[s]) per_qp[s] = 1.26;
    if (gv_rc_rules_test(seed) != 0)
      report("the rate rules of a C model differ from the rules check");
    gv_rc_ref_reset();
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
