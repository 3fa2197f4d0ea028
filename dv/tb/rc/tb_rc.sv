module tb_rc;
  import gv_pkg::*;

  localparam int unsigned WatchdogCycles = 1000000;
  localparam int unsigned NumPictures = 16;
  localparam int unsigned MinCols = 4;
  localparam int unsigned MaxCols = 160;
  localparam int unsigned MinRows = 2;
  localparam int unsigned MaxRows = 128;
  localparam int unsigned SmallCols = 24;
  localparam int unsigned SmallRows = 16;
  localparam int unsigned RowLead = 2;
  localparam int unsigned QpLimit = 51;
  localparam int unsigned InitResetCycles = 5;
  localparam int unsigned MaxResetCycles = 4;
  localparam int unsigned MaxSetupGap = 4;
  localparam int unsigned MaxEventBits = 19'h7ffff;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  gv_stream_state_t state_in;
  logic             state_valid;
  stream_e          state_stream;
  gv_stream_state_t state_out;

  gv_pic_if pic_if ();
  gv_acct_if acct_if ();
  gv_rowqp_if rowqp_if ();

  gv_rc u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .pic_in      (pic_if),
      .acct        (acct_if),
      .row_qp      (rowqp_if),
      .state_in    (state_in),
      .state_valid (state_valid),
      .state_stream(state_stream),
      .state_out   (state_out)
  );

  always #5 clk = ~clk;

  int unsigned      seed = 1;
  int unsigned      errors = 0;
  int unsigned      cycle = 0;

  // rate state of each stream, kept here in place of the stream context
  gv_stream_state_t context_state                [NumStreams];

  // picture sequence
  gv_pic_t          picture;
  int unsigned      pictures_started = 0;
  int unsigned      pictures_done = 0;
  int unsigned      setup_gap = 0;
  logic             setup_pending = 1'b0;
  int unsigned      event_percent = 100;

  // model of the unit
  logic             model_active = 1'b0;
  int unsigned      model_rows_ended = 0;
  longint unsigned  model_pic_bits = 0;
  gv_stream_state_t model_start_state;
  logic             expect_state = 1'b0;
  stream_e          expected_stream;
  gv_stream_state_t expected_state;

  // requesting stage
  int unsigned      rows_answered = 0;
  logic             request_repeat = 1'b0;
  logic             sampled_req_ready = 1'b0;
  int unsigned      requests = 0;
  int unsigned      request_waits = 0;
  int unsigned      repeats = 0;
  int unsigned      early_requests = 0;

  // writer accounting
  int unsigned      next_x = 0;
  int unsigned      next_y = 0;
  int unsigned      mbs_sent = 0;
  logic             all_sent = 1'b1;
  logic             header_pending = 1'b0;
  int unsigned      foreign_events = 0;

  // mid-picture reset
  int unsigned      reset_picture = 0;
  int unsigned      reset_mb = 0;
  int unsigned      reset_hold = InitResetCycles;
  logic             reset_done = 1'b0;

  function automatic int unsigned pick(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic gv_stream_state_t random_state();
    logic [$bits(gv_stream_state_t)-1:0] raw;
    raw = '0;
    for (int i = 0; i < $bits(gv_stream_state_t); i += 32) raw = (raw << 32) | $urandom;
    return raw;
  endfunction

  function automatic gv_pic_t random_picture();
    logic [$bits(gv_pic_t)-1:0] raw;
    raw = '0;
    for (int i = 0; i < $bits(gv_pic_t); i += 32) raw = (raw << 32) | $urandom;
    return raw;
  endfunction

  // mostly ordinary MB sizes, with empty, large and full-width events
  function automatic int unsigned random_bits();
    int unsigned kind;
    kind = $urandom % 256;
    if (kind < 16) return 0;
    if (kind < 32) return pick(4096, 131071);
    if (kind == 255) return MaxEventBits;
    return pick(1, 4095);
  endfunction

  task automatic report(input string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  task automatic finish_test();
    errors += gv_chk_pkg::failures;
    $display(
        "tb_rc: %0d pictures started, %0d completed, %0d row requests (%0d wait cycles, %0d repeated, %0d early), %0d foreign events",
        pictures_started, pictures_done, requests, request_waits, repeats, early_requests,
        foreign_events);
    if (errors == 0) begin
      $display("TB_RESULT: PASS");
      $finish;
    end else begin
      $display("TB_RESULT: FAIL %0d errors", errors);
      $fatal(1, "tb_rc failed");
    end
  endtask

  // picture of random size, stream and QP
  task automatic new_picture();
    int unsigned cols;
    int unsigned rows;
    int unsigned size_kind;
    int unsigned qp_kind;

    size_kind = $urandom % 4;
    if (pictures_started == 0) begin
      cols = MaxCols;
      rows = MaxRows;
    end else if (pictures_started == 1) begin
      cols = MinCols;
      rows = MinRows;
    end else if (size_kind == 0) begin
      cols = pick(MinCols, MaxCols);
      rows = pick(MinRows, MaxRows);
    end else begin
      cols = pick(MinCols, SmallCols);
      rows = pick(MinRows, SmallRows);
    end

    picture = random_picture();
    picture.mb_cols = MbXW'(cols);
    picture.mb_rows = MbRowsW'(rows);
    if (pictures_started < 4) begin
      picture.stream = stream_e'(pictures_started % NumStreams);
    end else begin
      picture.stream = stream_e'($urandom % NumStreams);
    end

    // QP 0 and 51 at the limits, otherwise anywhere inside random limits
    qp_kind = $urandom % 8;
    if (qp_kind == 0) begin
      picture.cfg.qp_min = '0;
      picture.cfg.qp_max = QpW'(pick(0, QpLimit));
      picture.qp = '0;
    end else if (qp_kind == 1) begin
      picture.cfg.qp_min = QpW'(pick(0, QpLimit));
      picture.cfg.qp_max = QpW'(QpLimit);
      picture.qp = QpW'(QpLimit);
    end else begin
      picture.cfg.qp_min = QpW'(pick(0, QpLimit));
      picture.cfg.qp_max = QpW'(pick(int'(picture.cfg.qp_min), QpLimit));
      picture.qp = QpW'(pick(int'(picture.cfg.qp_min), int'(picture.cfg.qp_max)));
    end

    event_percent = pick(30, 100);
    if (pictures_started == reset_picture) begin
      reset_mb = cols + ($urandom % (cols * (rows - 1)));
    end
    pictures_started++;
  endtask

  // effects of the last clock edge on the model
  task automatic model_edge();
    if (!rst_n) begin
      model_active = 1'b0;
      expect_state = 1'b0;
      setup_pending = 1'b0;
      all_sent = 1'b1;
      rows_answered = 0;
      foreach (context_state[s]) context_state[s] = random_state();
      return;
    end

    if (pic_if.valid && pic_if.ready) begin
      setup_pending = 1'b0;
      model_active = 1'b1;
      model_rows_ended = 0;
      model_pic_bits = 0;
      model_start_state = context_state[picture.stream];
      rows_answered = 0;
      next_x = 0;
      next_y = 0;
      mbs_sent = 0;
      all_sent = 1'b0;
      header_pending = 1'b1;
    end else if (model_active && acct_if.valid && acct_if.stream == picture.stream) begin
      model_pic_bits += acct_if.bits;
      if (acct_if.row_end) model_rows_ended++;
      if (acct_if.pic_end) begin
        expected_state = model_start_state;
        expected_state.prev_qp = picture.qp;
        expected_state.prev_bytes = 32'(model_pic_bits >> 3);
        expected_stream = picture.stream;
        expect_state = 1'b1;
        model_active = 1'b0;
      end
    end

    if (rowqp_if.req_valid && sampled_req_ready) begin
      requests++;
      if (!request_repeat) rows_answered++;
      rowqp_if.req_valid = 1'b0;
    end
  endtask

  // rate state returned at picture end
  task automatic check_state();
    if (state_valid !== expect_state) begin
      report($sformatf("state_valid %b, expected %b", state_valid, expect_state));
    end else if (expect_state) begin
      if (state_stream !== expected_stream) begin
        report($sformatf("state for stream %0d, expected %0d", state_stream, expected_stream));
      end
      if (state_out !== expected_state) begin
        report($sformatf(
               "state prev_qp %0d prev_bytes %0d, expected %0d and %0d",
               state_out.prev_qp,
               state_out.prev_bytes,
               expected_state.prev_qp,
               expected_state.prev_bytes
               ));
        $display("  returned %h", state_out);
        $display("  expected %h", expected_state);
      end
      pictures_done++;
    end
    if (expect_state) context_state[expected_stream] = expected_state;
    expect_state = 1'b0;
  endtask

  task automatic drive_idle();
    pic_if.valid = 1'b0;
    pic_if.ready = 1'b0;
    acct_if.valid = 1'b0;
    rowqp_if.req_valid = 1'b0;
    state_in = ~context_state[picture.stream];
  endtask

  task automatic drive_setup();
    if (setup_pending) begin
      pic_if.ready = chance(60);
    end else if (!model_active && !expect_state && pictures_started < NumPictures) begin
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
      pic_if.pic.qp = QpW'($urandom);
      pic_if.pic.stream = stream_e'($urandom % NumStreams);
      pic_if.ready = chance(50);
    end
    // the wrong stream's state outside the handshake
    state_in = (pic_if.valid && pic_if.ready) ? context_state[picture.stream] :
        context_state[~picture.stream];
  endtask

  // a stage asks for the next row no earlier than one row ahead of the lag,
  // and now and then for a row it already has
  task automatic drive_stage();
    if (rowqp_if.req_valid) return;
    rowqp_if.row = MbYW'($urandom);

    // row 0 asked for before the picture setup is taken must wait for it
    if (!model_active && setup_pending && chance(20)) begin
      rowqp_if.req_valid = 1'b1;
      rowqp_if.row = '0;
      request_repeat = 1'b0;
      early_requests++;
      return;
    end

    if (!model_active || all_sent) return;
    if (rows_answered < int'(picture.mb_rows) && rows_answered <= model_rows_ended + RowLead + 1 &&
        chance(
            40
        )) begin
      rowqp_if.req_valid = 1'b1;
      rowqp_if.row = MbYW'(rows_answered);
      request_repeat = 1'b0;
    end else if (rows_answered > 0 && chance(5)) begin
      rowqp_if.req_valid = 1'b1;
      rowqp_if.row = MbYW'($urandom % rows_answered);
      request_repeat = 1'b1;
      repeats++;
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

    // slice headers, then MBs in raster order once their row has a QP
    if (model_active && !all_sent && chance(event_percent)) begin
      if (header_pending || chance(2)) begin
        acct_if.valid  = 1'b1;
        acct_if.stream = picture.stream;
        acct_if.bits   = 19'(pick(0, 2000));
        header_pending = 1'b0;
        return;
      end
      if (rows_answered > next_y) begin
        acct_if.valid = 1'b1;
        acct_if.stream = picture.stream;
        acct_if.mb_valid = 1'b1;
        acct_if.mb_addr = MbAddrW'(next_y * cols + next_x);
        acct_if.mb_y = MbYW'(next_y);
        acct_if.bits = 19'(random_bits());
        acct_if.row_end = next_x == cols - 1;
        acct_if.pic_end = acct_if.row_end && next_y == rows - 1;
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

    // the other stream's events pass by, with any flags
    if (chance(4)) begin
      acct_if.valid = 1'b1;
      acct_if.stream = stream_e'(~picture.stream);
      acct_if.mb_valid = chance(50);
      acct_if.row_end = chance(30);
      acct_if.pic_end = chance(20);
      foreign_events++;
    end
  endtask

  // drive one cycle, then check the answer to the row request
  task automatic drive_cycle();
    logic reset_now;
    if (reset_hold > 0) begin
      reset_hold--;
      drive_idle();
      if (reset_hold > 0) begin
        rst_n = 1'b0;
      end else begin
        // picture setup in the first cycle after reset
        rst_n = 1'b1;
        new_picture();
        setup_gap = pick(0, MaxSetupGap);
        setup_pending = 1'b1;
        pic_if.valid = 1'b1;
        pic_if.ready = 1'b1;
        pic_if.pic = picture;
        state_in = context_state[picture.stream];
      end
      return;
    end

    // the reset waits for a cycle with no request held, so that it meets an
    // answerable request for row 0
    reset_now = !reset_done && model_active && pictures_started == reset_picture + 1 &&
        mbs_sent >= reset_mb && !rowqp_if.req_valid;

    rst_n = 1'b1;
    drive_setup();
    drive_stage();
    drive_accounting();

    // reset with the picture in flight and its traffic still driven
    if (reset_now) begin
      rst_n = 1'b0;
      reset_hold = pick(1, MaxResetCycles);
      rowqp_if.req_valid = 1'b1;
      rowqp_if.row = '0;
      request_repeat = 1'b1;
      reset_done = 1'b1;
      $display("tb_rc: reset at cycle %0d after %0d MBs of %0dx%0d", cycle, mbs_sent,
               picture.mb_cols, picture.mb_rows);
    end
  endtask

  task automatic check_request();
    logic expected_ready;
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
    expected_ready = model_active && int'(rowqp_if.row) < model_rows_ended + RowLead;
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
    if (rowqp_if.req_ready && rowqp_if.qp !== picture.qp) begin
      report($sformatf("row %0d QP %0d, expected %0d", rowqp_if.row, rowqp_if.qp, picture.qp));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reset_picture = pick(3, NumPictures - 3);
    foreach (context_state[s]) context_state[s] = random_state();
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
    drive_idle();

    forever begin
      @(negedge clk);
      cycle++;
      model_edge();
      check_state();
      if (pictures_started >= NumPictures && !model_active && !setup_pending && !expect_state &&
          reset_hold == 0 && rst_n) begin
        if (pictures_done + 1 != pictures_started) begin
          report($sformatf("%0d pictures completed of %0d started", pictures_done, pictures_started
                 ));
        end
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
      report($sformatf("watchdog expired, %0d of %0d pictures done", pictures_done, NumPictures));
      finish_test();
    end
  end

endmodule
