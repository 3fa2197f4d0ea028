module tb_refwin;
  import gv_pkg::*;

  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned StallCycles = 40_000;
  localparam int unsigned Latency = WinReadLatency;
  localparam int unsigned ThroughputLatency = 150;
  localparam int RangeLeft = -64;
  localparam int RangeRight = 64;
  localparam int RangeTop = -40;
  localparam int RangeBottom = 52;
  localparam int ChromaLeft = -32;
  localparam int ChromaRight = 32;
  localparam int ChromaTop = -20;
  localparam int ChromaBottom = 24;

  typedef struct {
    longint unsigned due;
    bit bad;
    int mb_x;
    int mb_y;
    int x;
    int y;
    logic [3:0][15:0][7:0] bytes;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned seed = 1;

  always #1 clk = ~clk;

  // design and its read path
  gv_rd_if rd[NumRdClients] ();
  gv_axi_rd_if axi ();
  gv_err_if err ();
  gv_win_rd_if s1_win ();
  gv_win_rd_if s2_win ();
  gv_win_crd_if s2_cwin ();

  logic start = 1'b0;
  gv_pic_t start_pic;
  logic [MbXW-1:0] start_mb_x = '0;
  logic [MbYW-1:0] start_mb_y = '0;
  logic s1_adv_valid = 1'b0;
  logic s1_adv_ready;
  logic s1_bad;
  logic s2_adv_valid = 1'b0;
  logic s2_adv_ready;
  logic s2_release = 1'b0;
  logic s2_bad;
  logic rdma_idle;

  gv_refwin u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .start_pic   (start_pic),
      .start_mb_x  (start_mb_x),
      .start_mb_y  (start_mb_y),
      .s1_adv_valid(s1_adv_valid),
      .s1_adv_ready(s1_adv_ready),
      .s1_bad      (s1_bad),
      .s1_win      (s1_win),
      .s2_adv_valid(s2_adv_valid),
      .s2_adv_ready(s2_adv_ready),
      .s2_release  (s2_release),
      .s2_bad      (s2_bad),
      .s2_win      (s2_win),
      .s2_cwin     (s2_cwin),
      .rd          (rd[RD_CLIENT_REF])
  );

  for (genvar client = 0; client < NumRdClients; client++) begin : g_idle_client
    if (client != RD_CLIENT_REF) begin : g_tie
      assign rd[client].req_valid = 1'b0;
      assign rd[client].req = '0;
      assign rd[client].flush = 1'b0;
    end
  end

  gv_rdma u_rdma (
      .clk   (clk),
      .rst_n (rst_n),
      .src_rd(rd[RD_CLIENT_SRC]),
      .ref_rd(rd[RD_CLIENT_REF]),
      .roi_rd(rd[RD_CLIENT_ROI]),
      .hist_rd(rd[RD_CLIENT_MMAP]),
      .axi   (axi),
      .err   (err),
      .idle  (rdma_idle)
  );

  gv_axi_rd_mem u_rd_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (axi)
  );

  // random numbers
  int unsigned rng = 1;

  function automatic int unsigned next_rand();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int rand_range(input int low, input int high);
    return low + int'(next_rand() % unsigned'(high - low + 1));
  endfunction

  // reference picture
  int pic_cols = 4;
  int pic_rows = 4;
  int pic_stride = 64;
  int unsigned pic_base = 32'h0001_0000;
  int unsigned pic_salt = 0;
  bit error_on = 1'b0;
  int error_row = 0;
  int error_col = 0;
  bit error_chroma = 1'b0;

  function automatic logic [7:0] luma_value(input int x, input int y);
    int unsigned value = unsigned'(x) * 7 + unsigned'(y) * 13 + ((unsigned'(x) * unsigned'(y)) >> 3);
    return 8'(value ^ (unsigned'(y) << 2) ^ pic_salt);
  endfunction

  function automatic logic [7:0] chroma_value(input int byte_x, input int y);
    int unsigned value = unsigned'(byte_x) * 5 + unsigned'(y) * 11 + (unsigned'(byte_x) >> 1);
    return 8'(value ^ (pic_salt * 3) ^ 8'h5a);
  endfunction

  task automatic load_picture();
    int width = pic_cols * 16;
    int height = pic_rows * 16;
    logic [AxiDataW-1:0] beat;
    for (int y = 0; y < height; y++) begin
      for (int beat_x = 0; beat_x < width / 16; beat_x++) begin
        for (int lane = 0; lane < 16; lane++) beat[lane*8+:8] = luma_value(beat_x * 16 + lane, y);
        u_rd_mem.u_mem.write_beat_data(pic_base + unsigned'(y * pic_stride + beat_x * 16), beat,
                                       '1);
      end
    end
    for (int y = 0; y < height / 2; y++) begin
      for (int beat_x = 0; beat_x < width / 16; beat_x++) begin
        for (int lane = 0; lane < 16; lane++) beat[lane*8+:8] = chroma_value(beat_x * 16 + lane, y);
        u_rd_mem.u_mem.write_beat_data(
            pic_base + unsigned'((height + y) * pic_stride + beat_x * 16), beat, '1);
      end
    end
  endtask

  function automatic int clip(input int value, input int low, input int high);
    return (value < low) ? low : ((value > high) ? high : value);
  endfunction

  function automatic logic [3:0][15:0][7:0] luma_block(input int mb_x, input int mb_y, input int x,
                                                       input int y);
    logic [3:0][15:0][7:0] block;
    for (int row = 0; row < 4; row++) begin
      for (int col = 0; col < 16; col++) begin
        block[row][col] = luma_value(
            clip(
                mb_x * 16 + x + col, 0, pic_cols * 16 - 1
            ),
            clip(
                mb_y * 16 + y + row, 0, pic_rows * 16 - 1)
        );
      end
    end
    return block;
  endfunction

  function automatic logic [3:0][15:0][7:0] chroma_block(input int mb_x, input int mb_y,
                                                         input int x, input int y);
    logic [3:0][15:0][7:0] block;
    int pair_x;
    int row_y;
    for (int row = 0; row < 4; row++) begin
      for (int pair = 0; pair < 8; pair++) begin
        pair_x = clip(mb_x * 8 + x + pair, 0, pic_cols * 8 - 1);
        row_y = clip(mb_y * 8 + y + row, 0, pic_rows * 8 - 1);
        block[row][2*pair] = chroma_value(2 * pair_x, row_y);
        block[row][2*pair+1] = chroma_value(2 * pair_x + 1, row_y);
      end
    end
    return block;
  endfunction

  // an MB must be reported bad when its window holds the failing beat
  function automatic bit window_has_error(input int mb_x, input int mb_y);
    int first_row;
    int last_row;
    if (!error_on) return 1'b0;
    if (error_col < mb_x - 4 || error_col > mb_x + 4) return 1'b0;
    if (error_chroma) begin
      first_row = mb_y * 8 - 20;
      last_row  = mb_y * 8 + 27;
    end else begin
      first_row = mb_y * 16 - 40;
      last_row  = mb_y * 16 + 55;
    end
    return error_row >= first_row && error_row <= last_row;
  endfunction

  // stage positions as the testbench sees them
  int s1_mb = -1;
  int s2_mb = -1;
  int s1_x;
  int s1_y;
  int s2_x;
  int s2_y;
  bit s1_is_bad;
  bit s2_is_bad;
  bit s1_live = 1'b0;
  bit s2_live = 1'b0;
  int s1_reads_left = 0;
  int s2_reads_left = 0;
  int s2_chroma_left = 0;
  int bad_mbs = 0;
  int unsigned checked = 0;
  longint unsigned last_progress = 0;

  expect_t s1_expect[$];
  expect_t s2_expect[$];
  expect_t c_expect[$];

  logic s1_req_valid = 1'b0;
  logic s2_req_valid = 1'b0;
  logic c_req_valid = 1'b0;
  int s1_req_x;
  int s1_req_y;
  int s2_req_x;
  int s2_req_y;
  int c_req_x;
  int c_req_y;
  int ready_percent = 100;

  assign s1_win.req_valid = s1_req_valid;
  assign s1_win.req_x = WinOffXW'(s1_req_x);
  assign s1_win.req_y = WinOffYW'(s1_req_y);
  assign s2_win.req_valid = s2_req_valid;
  assign s2_win.req_x = WinOffXW'(s2_req_x);
  assign s2_win.req_y = WinOffYW'(s2_req_y);
  assign s2_cwin.req_valid = c_req_valid;
  assign s2_cwin.req_x = 7'(c_req_x);
  assign s2_cwin.req_y = 6'(c_req_y);

  task automatic fail(input string message);
    errors++;
    $display("ERROR @%0d: %s", cycle, message);
  endtask

  function automatic int pick_x(input int left, input int right);
    case (next_rand() % 6)
      0: return left;
      1: return right;
      2: return rand_range(left, left + 8);
      3: return rand_range(right - 8, right);
      default: return rand_range(left, right);
    endcase
  endfunction

  // sample handshakes and responses before the edge updates them
  bit s1_hs;
  bit s2_hs;
  bit c_hs;
  bit s1_adv_hs;
  bit s2_adv_hs;

  function automatic expect_t expectation(input bit bad, input int mb_x, input int mb_y,
                                          input int x, input int y, input bit chroma);
    expect_t entry;
    entry.due = cycle + Latency;
    entry.bad = bad;
    entry.mb_x = mb_x;
    entry.mb_y = mb_y;
    entry.x = x;
    entry.y = y;
    entry.bytes = chroma ? chroma_block(mb_x, mb_y, x, y) : luma_block(mb_x, mb_y, x, y);
    return entry;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    s1_hs = rst_n && s1_req_valid && s1_win.req_ready;
    s2_hs = rst_n && s2_req_valid && s2_win.req_ready;
    c_hs = rst_n && c_req_valid && s2_cwin.req_ready;
    s1_adv_hs = rst_n && s1_adv_valid && s1_adv_ready;
    s2_adv_hs = rst_n && s2_adv_valid && s2_adv_ready;
    if (s1_hs) s1_expect.push_back(expectation(s1_is_bad, s1_x, s1_y, s1_req_x, s1_req_y, 1'b0));
    if (s2_hs) s2_expect.push_back(expectation(s2_is_bad, s2_x, s2_y, s2_req_x, s2_req_y, 1'b0));
    if (c_hs) c_expect.push_back(expectation(s2_is_bad, s2_x, s2_y, c_req_x, c_req_y, 1'b1));
    if (rst_n) begin
      check_response("S1 luma", s1_win.rsp_valid, s1_win.rsp_pixels, s1_expect);
      check_response("S2 luma", s2_win.rsp_valid, s2_win.rsp_pixels, s2_expect);
      check_response("S2 chroma", s2_cwin.rsp_valid, s2_cwin.rsp_bytes, c_expect);
    end
  end

  task automatic check_response(input string name, input logic valid,
                                input logic [3:0][15:0][7:0] bytes, ref expect_t queue[$]);
    expect_t entry;
    if (queue.size() != 0 && queue[0].due < cycle) begin
      fail($sformatf(
           "%s response missing for MB (%0d,%0d) offset (%0d,%0d)",
           name,
           queue[0].mb_x,
           queue[0].mb_y,
           queue[0].x,
           queue[0].y
           ));
      void'(queue.pop_front());
    end
    if (!valid) return;
    if (queue.size() == 0 || queue[0].due != cycle) begin
      fail($sformatf("%s response without a request", name));
      return;
    end
    entry = queue.pop_front();
    if (!entry.bad) checked++;
    if (!entry.bad && bytes !== entry.bytes) begin
      fail($sformatf(
           "%s MB (%0d,%0d) offset (%0d,%0d): got %h expected %h",
           name,
           entry.mb_x,
           entry.mb_y,
           entry.x,
           entry.y,
           bytes,
           entry.bytes
           ));
    end
  endtask

  // read generators
  always @(negedge clk) begin
    if (s1_hs) s1_req_valid = 1'b0;
    if (s2_hs) s2_req_valid = 1'b0;
    if (c_hs) c_req_valid = 1'b0;
    s1_hs = 1'b0;
    s2_hs = 1'b0;
    c_hs  = 1'b0;
    if (!s1_req_valid && s1_reads_left > 0 && (next_rand() % 100) < ready_percent) begin
      s1_reads_left--;
      s1_req_valid = 1'b1;
      s1_req_x = pick_x(RangeLeft, RangeRight);
      s1_req_y = pick_x(RangeTop, RangeBottom);
    end
    if (!s2_req_valid && s2_reads_left > 0 && (next_rand() % 100) < ready_percent) begin
      s2_reads_left--;
      s2_req_valid = 1'b1;
      s2_req_x = pick_x(RangeLeft, RangeRight);
      s2_req_y = pick_x(RangeTop, RangeBottom);
    end
    if (!c_req_valid && s2_chroma_left > 0 && (next_rand() % 100) < ready_percent) begin
      s2_chroma_left--;
      c_req_valid = 1'b1;
      c_req_x = pick_x(ChromaLeft, ChromaRight);
      c_req_y = pick_x(ChromaTop, ChromaBottom);
    end
  end

  // stage walkers
  int walk_first;
  int walk_last;
  int reads_per_mb = 12;
  int max_lag = 3;
  int work_cycles = 0;

  task automatic advance_s1(input int mb);
    s1_adv_valid = 1'b1;
    do @(negedge clk); while (!s1_adv_hs);
    s1_adv_valid = 1'b0;
    s1_mb = mb;
    s1_x = mb % pic_cols;
    s1_y = mb / pic_cols;
    s1_is_bad = s1_bad;
    s1_live = 1'b1;
    last_progress = cycle;
    if (s1_bad) bad_mbs++;
    if (!s1_bad && window_has_error(s1_x, s1_y)) begin
      fail($sformatf("S1 MB (%0d,%0d) holds a failed beat but is not reported bad", s1_x, s1_y));
    end
  endtask

  task automatic advance_s2(input int mb);
    s2_adv_valid = 1'b1;
    do @(negedge clk); while (!s2_adv_hs);
    s2_adv_valid = 1'b0;
    s2_mb = mb;
    s2_x = mb % pic_cols;
    s2_y = mb / pic_cols;
    s2_is_bad = s2_bad;
    s2_live = 1'b1;
    if (!s2_bad && window_has_error(s2_x, s2_y)) begin
      fail($sformatf("S2 MB (%0d,%0d) holds a failed beat but is not reported bad", s2_x, s2_y));
    end
  endtask

  task automatic wait_reads_done();
    while (s1_reads_left != 0 || s2_reads_left != 0 || s2_chroma_left != 0 || s1_req_valid ||
           s2_req_valid || c_req_valid || s1_expect.size() != 0 || s2_expect.size() != 0 ||
           c_expect.size() != 0) begin
      @(negedge clk);
    end
  endtask

  task automatic s1_walk();
    for (int mb = walk_first; mb <= walk_last; mb++) begin
      int lag = rand_range(0, max_lag);
      while (s2_mb < mb - lag - 1 || s1_reads_left != 0 || s1_req_valid) @(negedge clk);
      while (s1_expect.size() != 0) @(negedge clk);
      advance_s1(mb);
      s1_reads_left = reads_per_mb;
      repeat (work_cycles) @(negedge clk);
    end
    while (s1_reads_left != 0 || s1_req_valid || s1_expect.size() != 0) @(negedge clk);
  endtask

  task automatic s2_walk();
    for (int mb = walk_first; mb <= walk_last; mb++) begin
      while (s1_mb < mb || s2_reads_left != 0 || s2_chroma_left != 0 || s2_req_valid || c_req_valid)
      @(negedge clk);
      while (s2_expect.size() != 0 || c_expect.size() != 0) @(negedge clk);
      advance_s2(mb);
      s2_reads_left  = reads_per_mb;
      s2_chroma_left = reads_per_mb / 2;
      repeat (work_cycles) @(negedge clk);
    end
    while (s2_reads_left != 0 || s2_chroma_left != 0 || s2_req_valid || c_req_valid ||
           s2_expect.size() != 0 || c_expect.size() != 0) begin
      @(negedge clk);
    end
    s2_release = 1'b1;
    @(negedge clk);
    s2_release = 1'b0;
  endtask

  longint unsigned release_cycle;
  longint unsigned start_cycle;

  // picture setup
  task automatic new_picture(input int cols, input int rows);
    pic_cols   = cols;
    pic_rows   = rows;
    pic_stride = cols * 16 + 16 * rand_range(0, 3);
    pic_base   = 32'h0010_0000 + 32'h100 * unsigned'(rand_range(0, 255));
    pic_salt   = next_rand();
    load_picture();
  endtask

  task automatic start_at(input int mb);
    start_pic = '0;
    start_pic.mb_cols = MbXW'(pic_cols);
    start_pic.mb_rows = MbYW'(pic_rows);
    start_pic.ref_base = pic_base;
    start_pic.recon_stride = StrideW'(pic_stride);
    start_mb_x = MbXW'(mb % pic_cols);
    start_mb_y = MbYW'(mb / pic_cols);
    start = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
    start_pic = '0;
    s1_mb = mb - 1;
    s2_mb = mb - 1;
    s1_live = 1'b0;
    s2_live = 1'b0;
  endtask

  task automatic run_mbs(input int first, input int last);
    walk_first = first;
    walk_last  = last;
    fork
      s1_walk();
      s2_walk();
    join
  endtask

  // a replay from an earlier MB once S1 reaches stop_mb
  task automatic run_with_restart(input int stop_mb, input int replay_mb);
    walk_first = 0;
    walk_last  = stop_mb;
    fork
      s1_walk();
      s2_walk();
    join_any
    disable fork;
    s1_reads_left  = 0;
    s2_reads_left  = 0;
    s2_chroma_left = 0;
    s1_adv_valid   = 1'b0;
    s2_adv_valid   = 1'b0;
    wait_reads_done();
    $display("restart at S1 MB %0d, S2 MB %0d, replay from MB %0d", s1_mb, s2_mb, replay_mb);
    start_at(replay_mb);
    run_mbs(replay_mb, pic_cols * pic_rows - 1);
  endtask

  // no valid or ready output in any reset cycle, the first one included
  always @(posedge clk) begin
    if (!rst_n) begin
      if (s1_adv_ready || s2_adv_ready) fail("advance ready in reset");
      if (s1_win.req_ready || s2_win.req_ready || s2_cwin.req_ready) fail("read ready in reset");
      if (s1_win.rsp_valid || s2_win.rsp_valid || s2_cwin.rsp_valid) fail("response in reset");
      if (rd[RD_CLIENT_REF].req_valid || rd[RD_CLIENT_REF].flush) fail("fill request in reset");
      if (rd[RD_CLIENT_REF].req_ready || rd[RD_CLIENT_REF].data_valid)
        fail("read DMA active in reset");
      if (axi.arvalid || axi.rready) fail("AXI read channel active in reset");
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      fail("watchdog expired");
      finish();
    end
    if (rst_n && cycle - last_progress > StallCycles) begin
      fail($sformatf(
           "no MB advance for %0d cycles (S1 MB %0d, S2 MB %0d)", StallCycles, s1_mb, s2_mb));
      finish();
    end
  end

  function automatic void finish();
    $display("%0d blocks compared", checked);
    errors += u_dut.u_refwin_chk.failures;
    gv_tb_pkg::end_run(errors);
  endfunction

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    s1_adv_valid = 1'b0;
    s2_adv_valid = 1'b0;
    s1_req_valid = 1'b0;
    s2_req_valid = 1'b0;
    c_req_valid = 1'b0;
    s1_reads_left = 0;
    s2_reads_left = 0;
    s2_chroma_left = 0;
    repeat (cycles) @(negedge clk);
    s1_expect.delete();
    s2_expect.delete();
    c_expect.delete();
    rst_n = 1'b1;
    release_cycle = cycle;
    last_progress = cycle;
  endtask

  initial begin
    longint unsigned begin_cycle;
    int mbs;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = seed * 32'h9e37_79b9 + 32'h1234_5677;
    if (rng == 0) rng = 1;
    u_rd_mem.u_mem.set_seed(seed);
    u_rd_mem.u_mem.set_read_latency(1, 150);
    u_rd_mem.u_mem.set_read_gaps(10);
    u_rd_mem.u_mem.set_ar_backpressure(10);
    start_pic = '0;
    do_reset(5);

    // narrow picture, whole run, slow stages so the slots run full
    new_picture(4, 4);
    ready_percent = 70;
    work_cycles   = 1500;
    start_at(0);
    run_mbs(0, 15);
    $display("4x4 MBs done at cycle %0d", cycle);

    // bad beat inside a narrow picture
    new_picture(20, 3);
    error_on = 1'b1;
    error_chroma = next_rand() % 2 == 1;
    error_col = rand_range(0, 19);
    error_row = error_chroma ? rand_range(0, 23) : rand_range(0, 47);
    u_rd_mem.u_mem.add_error(1'b0,
                             pic_base + unsigned'(((error_chroma ? 48 : 0) + error_row) * pic_stride +
                                               error_col * 16),
                             pic_base + unsigned'(((error_chroma ? 48 : 0) + error_row) * pic_stride +
                                         error_col * 16 + 15),
                             AXI_RESP_SLVERR, 1'b1);
    start_at(0);
    run_mbs(0, 59);
    u_rd_mem.u_mem.clear_errors();
    error_on = 1'b0;
    if (bad_mbs == 0 || bad_mbs == 60) fail($sformatf("%0d of 60 MBs reported bad", bad_mbs));
    $display("bad beat at %s row %0d column %0d: %0d bad MBs", error_chroma ? "chroma" : "luma",
             error_row, error_col, bad_mbs);

    // replay in mid-row
    work_cycles = 0;
    new_picture(6, 3);
    start_at(0);
    begin
      automatic int stop = rand_range(8, 10);
      run_with_restart(stop, stop - rand_range(0, 3));
    end
    $display("replay done at cycle %0d", cycle);

    // reset in mid-fill, then a new picture of another size
    new_picture(8, 3);
    start_at(0);
    repeat (rand_range(20, 400)) @(negedge clk);
    do_reset(3);
    s1_mb = -1;
    s2_mb = -1;
    new_picture(4, 3);
    start_at(0);
    run_mbs(0, 11);
    $display("reset and new picture done at cycle %0d", cycle);

    // reset while both stages read, then a start in the first cycle out of reset
    for (int round = 0; round < 2; round++) begin
      new_picture(6, 3);
      start_at(0);
      fork
        run_mbs(0, 17);
        begin
          repeat (rand_range(100, 1500)) @(negedge clk);
          while (s1_expect.size() + s2_expect.size() + c_expect.size() == 0) @(negedge clk);
        end
      join_any
      disable fork;
      $display("reset at cycle %0d with S1 at MB %0d and S2 at MB %0d, %0d reads in flight", cycle,
               s1_mb, s2_mb, s1_expect.size() + s2_expect.size() + c_expect.size());
      do_reset(rand_range(1, 6));
      s1_mb = -1;
      s2_mb = -1;
      new_picture(5, 3);
      start_at(0);
      if (start_cycle != release_cycle) fail("start not in the first cycle after reset");
      run_mbs(0, 14);
    end
    $display("resets in mid-read done at cycle %0d", cycle);

    // wide picture, two MB rows, slow stages again
    work_cycles = 1200;
    new_picture(160, 2);
    ready_percent = 90;
    start_at(0);
    run_mbs(0, 319);
    $display("160x2 MBs done at cycle %0d", cycle);

    // throughput at a fixed read latency
    work_cycles = 0;
    u_rd_mem.u_mem.set_read_latency(ThroughputLatency, ThroughputLatency);
    u_rd_mem.u_mem.set_read_gaps(0);
    u_rd_mem.u_mem.set_ar_backpressure(0);
    ready_percent = 100;
    max_lag = 1;
    new_picture(160, 5);
    start_at(0);
    begin_cycle = cycle;
    run_mbs(0, 799);
    mbs = 800;
    $display("throughput: %0d MBs in %0d cycles, %0d cycles per MB at %0d-cycle read latency", mbs,
             cycle - begin_cycle, (cycle - begin_cycle) / mbs, ThroughputLatency);

    finish();
  end

endmodule
