module tb_rdma;
  import gv_pkg::*;

  localparam logic [AddrW-1:0] MemBase = 32'h0001_0000;
  localparam int unsigned MemSize = 32'h0004_0000;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned StallLimit = 4000;
  localparam int unsigned DrainLimit = 20_000;
  localparam int unsigned FlushLimit = 2000;
  localparam int unsigned ThroughputLatency = 150;

  typedef enum int {
    MODE_RANDOM,
    MODE_THROUGHPUT
  } traffic_mode_e;

  typedef enum int {
    BEAT_GOOD,
    BEAT_BAD,
    BEAT_MAYBE_BAD
  } beat_class_e;

  typedef struct {
    logic [AxiDataW-1:0] data;
    logic [AddrW-1:0]    addr;
    int unsigned         burst;
    beat_class_e         kind;
    bit                  last;
    logic [RdTagW-1:0]   tag;
  } beat_t;

  typedef struct {
    logic [AddrW-1:0] lo;
    logic [AddrW-1:0] hi;
    logic [1:0]       resp;
    bit               persistent;
  } error_range_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic idle;
  int unsigned seed = 1;
  int unsigned failures = 0;
  longint unsigned cycle = 0;

  gv_rd_if rd[NumRdClients] ();

  // plain copies of the client interfaces, indexable by a variable
  logic req_valid_s[NumRdClients];
  logic req_ready_s[NumRdClients];
  gv_rd_req_t req_s[NumRdClients];
  logic data_valid_s[NumRdClients];
  logic [AxiDataW-1:0] data_s[NumRdClients];
  logic data_bad_s[NumRdClients];
  logic data_last_s[NumRdClients];
  logic [RdTagW-1:0] data_tag_s[NumRdClients];
  logic flush_s[NumRdClients];
  logic flush_done_s[NumRdClients];
  gv_axi_rd_if axi ();
  gv_err_if err ();

  // traffic control
  bit enable[NumRdClients];
  bit flush_cmd[NumRdClients];
  bit directed_pending[NumRdClients];
  gv_rd_req_t directed_req[NumRdClients];
  longint unsigned present_cycle[NumRdClients];
  longint unsigned accept_cycle[NumRdClients];
  traffic_mode_e mode = MODE_RANDOM;
  int unsigned gap_percent = 0;
  logic [AddrW-1:0] window_base = MemBase;
  int unsigned window_size = MemSize;

  // scoreboard
  beat_t expected[NumRdClients][$];
  int unsigned burst_seq[NumRdClients];
  int unsigned last_burst[NumRdClients];
  bit last_burst_bad[NumRdClients];
  int unsigned requests[NumRdClients];
  int unsigned beats_seen[NumRdClients];
  int unsigned bad_beats = 0;
  int unsigned err_reports = 0;
  int unsigned client_err_reports[NumRdClients];
  bit bad_start[NumRdClients][logic [AddrW-1:0]];
  error_range_t ranges[$];
  error_range_t all_ranges[$];
  longint unsigned last_progress = 0;
  bit in_reset = 1'b0;
  bit reset_request[NumRdClients];
  longint unsigned release_cycle = 0;

  always #1 clk = ~clk;

  gv_rdma u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .src_rd(rd[RD_CLIENT_SRC]),
      .ref_rd(rd[RD_CLIENT_REF]),
      .roi_rd(rd[RD_CLIENT_ROI]),
      .hist_rd(rd[RD_CLIENT_MMAP]),
      .axi   (axi),
      .err   (err),
      .idle  (idle)
  );

  gv_axi_rd_mem u_rd_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (axi)
  );

  function automatic void fail(input string message);
    failures++;
    $display("ERROR %0t: %s", $time, message);
  endfunction

  // request generation
  function automatic gv_rd_req_t make_request();
    gv_rd_req_t  request;
    int unsigned span;
    int unsigned offset;
    request.tag = RdTagW'($urandom);
    if (mode == MODE_THROUGHPUT) begin
      request.row_beats = 5'd16;
      request.rows = 8'd4;
      request.stride = 16'h1000;
    end else begin
      request.row_beats = 5'(1 + $urandom_range(0, 15));
      request.rows = ($urandom_range(0, 7) == 0) ? 8'(1 + $urandom_range(0, 31)) :
          8'(1 + $urandom_range(0, 3));
      case ($urandom_range(
          0, 3
      ))
        0: request.stride = 16'(16 * (int'(request.row_beats) + $urandom_range(0, 255)));
        1: request.stride = 16'(16 * $urandom_range(0, 8));
        default: request.stride = 16'(16 * (int'(request.row_beats) + $urandom_range(0, 63)));
      endcase
    end
    span = (int'(request.rows) - 1) * int'(request.stride) + 16 * int'(request.row_beats);
    if (span > window_size) begin
      request.rows = 8'd1;
      span = 16 * int'(request.row_beats);
    end
    if ($urandom_range(0, 2) == 0) begin
      // start just below a 4 KB boundary
      offset = 4096 * $urandom_range(1, window_size / 4096) - 16 * $urandom_range(1, 8);
      if (offset + span > window_size) offset = 0;
    end else begin
      offset = 16 * $urandom_range(0, (window_size - span) / 16);
    end
    request.addr = window_base + offset;
    return request;
  endfunction

  function automatic beat_class_e classify(input logic [AddrW-1:0] addr, input int unsigned beats);
    beat_class_e kind = BEAT_GOOD;
    logic [AddrW-1:0] last = addr + 16 * beats - 1;
    foreach (ranges[i]) begin
      if (addr <= ranges[i].hi && last >= ranges[i].lo) begin
        if (ranges[i].persistent) return BEAT_BAD;
        kind = BEAT_MAYBE_BAD;
      end
    end
    return kind;
  endfunction

  // expected beats, split into bursts independently of the design
  task automatic push_expected(input int c, input gv_rd_req_t request);
    for (int row = 0; row < int'(request.rows); row++) begin
      logic [AddrW-1:0] row_addr = request.addr + row * int'(request.stride);
      int beat = 0;
      while (beat < int'(request.row_beats)) begin
        logic [AddrW-1:0] addr = row_addr + 16 * beat;
        int count = int'(request.row_beats) - beat;
        int to_page = 256 - int'(addr[11:4]);
        beat_class_e kind;
        if (count > MaxReadBurstBeats) count = MaxReadBurstBeats;
        if (count > to_page) count = to_page;
        kind = classify(addr, count);
        if (kind != BEAT_GOOD) bad_start[c][addr] = 1'b1;
        burst_seq[c]++;
        for (int k = 0; k < count; k++) begin
          beat_t entry;
          entry.addr = addr + 16 * k;
          entry.data = u_rd_mem.u_mem.read_beat_data(entry.addr);
          entry.burst = burst_seq[c];
          entry.kind = kind;
          entry.last = (row == int'(request.rows) - 1) && (beat + k == int'(request.row_beats) - 1);
          entry.tag = request.tag;
          expected[c].push_back(entry);
        end
        beat += count;
      end
    end
  endtask

  task automatic check_beat(input int c);
    beat_t entry;
    bit bad = data_bad_s[c];
    last_progress = cycle;
    beats_seen[c]++;
    if (expected[c].size() == 0) begin
      fail($sformatf("client %0d: beat with nothing expected", c));
      return;
    end
    entry = expected[c].pop_front();
    if (data_last_s[c] !== entry.last) begin
      fail($sformatf(
           "client %0d: data_last %0b at %08h, expected %0b",
           c,
           data_last_s[c],
           entry.addr,
           entry.last
           ));
    end
    if (data_tag_s[c] !== entry.tag) begin
      fail($sformatf(
           "client %0d: tag %02h at %08h, expected %02h", c, data_tag_s[c], entry.addr, entry.tag));
    end
    if (entry.burst == last_burst[c] && bad != last_burst_bad[c]) begin
      fail($sformatf("client %0d: bad flag changes inside the burst at %08h", c, entry.addr));
    end
    last_burst[c] = entry.burst;
    last_burst_bad[c] = bad;
    if (bad) bad_beats++;
    case (entry.kind)
      BEAT_GOOD: if (bad) fail($sformatf("client %0d: beat %08h marked bad", c, entry.addr));
      BEAT_BAD:  if (!bad) fail($sformatf("client %0d: beat %08h not marked bad", c, entry.addr));
      default:   ;
    endcase
    if (!bad && data_s[c] !== entry.data) begin
      fail($sformatf(
           "client %0d: data at %08h is %032h, expected %032h", c, entry.addr, data_s[c], entry.data
           ));
    end
  endtask

  // client drivers and monitors
  for (genvar c = 0; c < NumRdClients; c++) begin : g_client
    assign rd[c].req_valid = req_valid_s[c];
    assign rd[c].req = req_s[c];
    assign rd[c].flush = flush_s[c];
    assign req_ready_s[c] = rd[c].req_ready;
    assign data_valid_s[c] = rd[c].data_valid;
    assign data_s[c] = rd[c].data;
    assign data_bad_s[c] = rd[c].data_bad;
    assign data_last_s[c] = rd[c].data_last;
    assign data_tag_s[c] = rd[c].data_tag;
    assign flush_done_s[c] = rd[c].flush_done;

    always @(posedge clk) begin
      if (!rst_n) begin
        // a directed request is presented in reset and held into the cycles after it
        expected[c].delete();
        if (directed_pending[c]) begin
          directed_pending[c] = 1'b0;
          reset_request[c] = 1'b1;
          present_cycle[c] = cycle;
          req_valid_s[c] <= 1'b1;
          req_s[c] <= directed_req[c];
        end else if (!reset_request[c]) begin
          req_valid_s[c] <= 1'b0;
          req_s[c] <= '0;
        end
      end else begin
        if (data_valid_s[c]) begin
          if (flush_s[c]) fail($sformatf("client %0d: data while flushing", c));
          check_beat(c);
        end
        if (flush_s[c]) expected[c].delete();
        if (req_valid_s[c] && req_ready_s[c]) begin
          requests[c]++;
          reset_request[c] = 1'b0;
          accept_cycle[c]  = cycle;
          if (!flush_s[c]) push_expected(c, req_s[c]);
        end
        if (!req_valid_s[c] || req_ready_s[c]) begin
          if (directed_pending[c]) begin
            directed_pending[c] = 1'b0;
            present_cycle[c] = cycle;
            req_valid_s[c] <= 1'b1;
            req_s[c] <= directed_req[c];
          end else if (enable[c] && $urandom_range(0, 99) >= gap_percent) begin
            req_valid_s[c] <= 1'b1;
            req_s[c] <= make_request();
          end else begin
            req_valid_s[c] <= 1'b0;
          end
        end
      end
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        flush_s[c] <= 1'b0;
      end else if (flush_s[c] && flush_done_s[c]) begin
        flush_s[c] <= 1'b0;
      end else if (flush_cmd[c]) begin
        flush_s[c] <= 1'b1;
      end
    end
  end

  // error reports
  always @(posedge clk) begin
    if (rst_n && err.valid) begin
      automatic bit known = 1'b0;
      err_reports++;
      if (err.err.is_write) fail("read error reported as a write");
      if (err.err.client >= NumRdClients) fail("error report names no client");
      else begin
        client_err_reports[err.err.client]++;
        if (!bad_start[err.err.client].exists(err.err.addr)) begin
          fail($sformatf(
               "error report at %08h names client %0d, which read no failing burst there",
               err.err.addr,
               err.err.client
               ));
        end
      end
      foreach (all_ranges[i]) begin
        if (err.err.addr <= all_ranges[i].hi && err.err.addr + 63 >= all_ranges[i].lo &&
            err.err.resp == all_ranges[i].resp) begin
          known = 1'b1;
        end
      end
      if (!known) fail($sformatf("error report at %08h matches no injected error", err.err.addr));
    end
  end

  // no valid or ready output in any reset cycle, the first one included
  always @(posedge clk) begin
    in_reset <= !rst_n;
    if (rst_n && in_reset) release_cycle = cycle;
    if (!rst_n) begin
      if (axi.arvalid) fail("ARVALID in reset");
      if (axi.rready) fail("RREADY in reset");
      if (err.valid) fail("error report in reset");
      foreach (req_ready_s[i]) begin
        if (req_ready_s[i]) fail($sformatf("client %0d: request ready in reset", i));
        if (data_valid_s[i]) fail($sformatf("client %0d: data in reset", i));
        if (flush_done_s[i]) fail($sformatf("client %0d: flush_done in reset", i));
      end
    end
  end

  // watchdogs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("ERROR: watchdog expired after %0d cycles", cycle);
      gv_tb_pkg::end_run(failures + 1);
    end
    if (pending_beats() != 0 && cycle - last_progress > StallLimit) begin
      fail($sformatf("no read data for %0d cycles", StallLimit));
      last_progress = cycle;
    end
  end

  function automatic bit requests_waiting();
    foreach (req_valid_s[c]) begin
      if (req_valid_s[c]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned total_beats();
    int unsigned total = 0;
    foreach (beats_seen[c]) total += beats_seen[c];
    return total;
  endfunction

  function automatic int unsigned pending_beats();
    int unsigned total = 0;
    foreach (expected[c]) total += expected[c].size();
    return total;
  endfunction

  // test steps
  task automatic run_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_traffic(input bit on);
    foreach (enable[c]) enable[c] = on;
  endtask

  task automatic drain(input string step);
    int unsigned waited = 0;
    set_traffic(1'b0);
    run_cycles(2);
    while (waited < DrainLimit &&
           (pending_beats() != 0 || !idle || u_rd_mem.u_mem.rd_outstanding != 0 || requests_waiting())) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= DrainLimit) begin
      fail($sformatf(
           "%s: not drained, %0d beats pending, idle %0b, %0d bursts at memory",
           step,
           pending_beats(),
           idle,
           u_rd_mem.u_mem.rd_outstanding
           ));
    end
  endtask

  task automatic reset_for(input int unsigned count);
    rst_n <= 1'b0;
    run_cycles(count);
    rst_n <= 1'b1;
    last_progress = cycle;
  endtask

  task automatic flush_client(input int c);
    int unsigned waited = 0;
    flush_cmd[c] = 1'b1;
    do @(posedge clk); while (!flush_s[c]);
    flush_cmd[c] = 1'b0;
    while (flush_s[c] && waited < FlushLimit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= FlushLimit) fail($sformatf("client %0d: no flush_done", c));
  endtask

  task automatic add_error(input logic [AddrW-1:0] lo, input logic [AddrW-1:0] hi,
                           input logic [1:0] resp, input bit persistent);
    error_range_t range;
    range.lo = lo;
    range.hi = hi;
    range.resp = resp;
    range.persistent = persistent;
    ranges.push_back(range);
    all_ranges.push_back(range);
    u_rd_mem.u_mem.add_error(1'b0, lo, hi, resp, persistent);
  endtask

  task automatic fill_memory();
    for (logic [AddrW-1:0] addr = MemBase; addr < MemBase + MemSize; addr += BeatBytes) begin
      u_rd_mem.u_mem.write_beat_data(addr, {$urandom, $urandom, $urandom, $urandom}, '1);
    end
  endtask

  // a request presented during reset is refused there and in the first cycle out of
  // it, and accepted in the next one
  task automatic first_access(input int c, input int unsigned reset_cycles);
    int unsigned beats_before;
    directed_req[c].addr = MemBase + 32'h0ff0;
    directed_req[c].stride = 16'h0200;
    directed_req[c].row_beats = 5'd6;
    directed_req[c].rows = 8'd3;
    directed_req[c].tag = 8'h5a;
    directed_pending[c] = 1'b1;
    rst_n <= 1'b0;
    @(posedge clk);
    // beats of the traffic before the reset are counted by now
    beats_before = beats_seen[c];
    reset_for(reset_cycles);
    drain("first access");
    if (accept_cycle[c] != release_cycle + 1 || present_cycle[c] >= release_cycle) begin
      fail($sformatf(
           "client %0d: request presented at cycle %0d accepted at %0d, reset released at %0d",
           c,
           present_cycle[c],
           accept_cycle[c],
           release_cycle
           ));
    end
    if (beats_seen[c] - beats_before != 18) begin
      fail($sformatf("client %0d: first access delivered %0d beats", c, beats_seen[c] - beats_before
           ));
    end
  endtask

  task automatic throughput();
    longint unsigned sum = 0;
    int unsigned low = MaxReadsOutstanding;
    int unsigned measured = 3000;
    int unsigned beats_before;
    int unsigned beats_after;
    mode = MODE_THROUGHPUT;
    gap_percent = 0;
    u_rd_mem.u_mem.set_read_latency(ThroughputLatency, ThroughputLatency);
    u_rd_mem.u_mem.set_read_gaps(0);
    u_rd_mem.u_mem.set_ar_backpressure(0);
    u_rd_mem.u_mem.max_rd_outstanding = 0;
    set_traffic(1'b1);
    run_cycles(400);
    beats_before = total_beats();
    repeat (measured) begin
      @(negedge clk);
      sum += u_rd_mem.u_mem.rd_outstanding;
      if (u_rd_mem.u_mem.rd_outstanding < low) low = u_rd_mem.u_mem.rd_outstanding;
    end
    beats_after = total_beats();
    $display(
        "throughput: read latency %0d, outstanding reads mean %0.2f min %0d max %0d, %0.3f beats per cycle",
        ThroughputLatency, real'(sum) / measured, low, u_rd_mem.u_mem.max_rd_outstanding,
        real'(beats_after - beats_before) / measured);
    if (u_rd_mem.u_mem.max_rd_outstanding != MaxReadsOutstanding) begin
      fail($sformatf("outstanding reads reached %0d", u_rd_mem.u_mem.max_rd_outstanding));
    end
    if (real'(sum) / measured < MaxReadsOutstanding - 1) fail("outstanding reads not sustained");
    drain("throughput");
    mode = MODE_RANDOM;
  endtask

  task automatic error_injection();
    int unsigned errors_before = u_rd_mem.u_mem.rd_errors;
    int unsigned reports_before = err_reports;
    window_base = MemBase + 32'h8000;
    window_size = 32'h4000;
    add_error(window_base + 32'h0130, window_base + 32'h015f, AXI_RESP_SLVERR, 1'b1);
    add_error(window_base + 32'h0ff8, window_base + 32'h1008, AXI_RESP_DECERR, 1'b1);
    add_error(window_base + 32'h2044, window_base + 32'h2044, AXI_RESP_SLVERR, 1'b0);
    add_error(window_base + 32'h3010, window_base + 32'h3030, AXI_RESP_DECERR, 1'b0);
    u_rd_mem.u_mem.set_read_latency(1, 60);
    u_rd_mem.u_mem.set_read_gaps(20);
    u_rd_mem.u_mem.set_ar_backpressure(20);
    set_traffic(1'b1);
    run_cycles(8000);
    drain("error injection");
    if (u_rd_mem.u_mem.rd_errors - errors_before != err_reports - reports_before) begin
      fail($sformatf(
           "%0d error bursts returned, %0d reported",
           u_rd_mem.u_mem.rd_errors - errors_before,
           err_reports - reports_before
           ));
    end
    $display("error injection: %0d error bursts, %0d bad beats delivered",
             u_rd_mem.u_mem.rd_errors - errors_before, bad_beats);
    if (u_rd_mem.u_mem.rd_errors == errors_before) fail("no error burst was injected");
    u_rd_mem.u_mem.clear_errors();
    ranges.delete();
    window_base = MemBase;
    window_size = MemSize;
  endtask

  task automatic flushes();
    u_rd_mem.u_mem.set_read_latency(40, 150);
    u_rd_mem.u_mem.set_read_gaps(10);
    u_rd_mem.u_mem.set_ar_backpressure(10);
    set_traffic(1'b1);
    for (int round = 0; round < 2; round++) begin
      for (int c = 0; c < NumRdClients; c++) begin
        run_cycles($urandom_range(150, 600));
        flush_client(c);
      end
    end
    run_cycles(1000);
    drain("flush");
  endtask

  task automatic resets();
    u_rd_mem.u_mem.set_read_latency(10, 150);
    u_rd_mem.u_mem.set_read_gaps(10);
    u_rd_mem.u_mem.set_ar_backpressure(10);
    for (int round = 0; round < 3; round++) begin
      set_traffic(1'b1);
      run_cycles($urandom_range(300, 1200));
      reset_for($urandom_range(1, 6));
    end
    set_traffic(1'b1);
    run_cycles(1500);
    drain("reset");

    // reset in mid-traffic with a request waiting in every client, one of them
    // held through the reset
    for (int c = 0; c < NumRdClients; c++) begin
      set_traffic(1'b1);
      run_cycles($urandom_range(300, 1200));
      set_traffic(1'b0);
      first_access(c, $urandom_range(1, 6));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    u_rd_mem.u_mem.set_seed(seed);
    set_traffic(1'b0);
    foreach (flush_cmd[c]) flush_cmd[c] = 1'b0;
    foreach (directed_pending[c]) directed_pending[c] = 1'b0;
    foreach (client_err_reports[c]) client_err_reports[c] = 0;
    fill_memory();

    first_access(RD_CLIENT_SRC, 4);

    u_rd_mem.u_mem.set_read_latency(1, 8);
    set_traffic(1'b1);
    run_cycles(4000);
    // drain against a subordinate that answers at once, so the progress rule applies
    u_rd_mem.u_mem.set_read_latency(1, 1);
    drain("short latency");

    u_rd_mem.u_mem.set_read_latency(20, 150);
    u_rd_mem.u_mem.set_read_gaps(25);
    u_rd_mem.u_mem.set_ar_backpressure(30);
    gap_percent = 30;
    set_traffic(1'b1);
    run_cycles(10000);
    drain("long latency");
    gap_percent = 0;

    throughput();
    error_injection();
    flushes();
    resets();

    for (int c = 0; c < NumRdClients; c++) begin
      $display("client %0d: %0d requests, %0d beats, %0d error reports", c, requests[c],
               beats_seen[c], client_err_reports[c]);
      if (requests[c] == 0 || beats_seen[c] == 0) fail($sformatf("client %0d: no traffic", c));
      if (client_err_reports[c] == 0) fail($sformatf("client %0d: no error report", c));
    end
    $display("error reports %0d, cycles %0d", err_reports, cycle);
    gv_tb_pkg::end_run(failures);
  end

endmodule
