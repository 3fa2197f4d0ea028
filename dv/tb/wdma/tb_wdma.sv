module tb_wdma;
  import gv_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned HoldLimitCycles = 60_000;
  localparam logic [AddrW-1:0] ReconBase = 32'h0010_0000;
  localparam logic [AddrW-1:0] RingBase = 32'h0020_0000;
  localparam logic [AddrW-1:0] MmapBase = 32'h0030_7000;
  localparam int unsigned RegionPages = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic idle;
  int unsigned seed = 1;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  gv_wr_if recon_wr ();
  gv_wr_if ring_wr ();
  gv_wr_if mmap_wr ();
  gv_axi_wr_if axi ();
  gv_err_if err ();

  gv_wdma u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .recon_wr(recon_wr),
      .ring_wr (ring_wr),
      .mmap_wr (mmap_wr),
      .axi     (axi),
      .err     (err),
      .idle    (idle)
  );

  tb_wdma_client #(
      .Client     (WR_CLIENT_RECON),
      .RegionBase (ReconBase),
      .RegionPages(RegionPages)
  ) u_recon (
      .clk       (clk),
      .rst_n     (rst_n),
      .port      (recon_wr),
      .err_valid (err.valid),
      .err_report(err.err)
  );

  tb_wdma_client #(
      .Client     (WR_CLIENT_RING),
      .RegionBase (RingBase),
      .RegionPages(RegionPages)
  ) u_ring (
      .clk       (clk),
      .rst_n     (rst_n),
      .port      (ring_wr),
      .err_valid (err.valid),
      .err_report(err.err)
  );

  tb_wdma_client #(
      .Client     (WR_CLIENT_MMAP),
      .RegionBase (MmapBase),
      .RegionPages(RegionPages)
  ) u_mmap (
      .clk       (clk),
      .rst_n     (rst_n),
      .port      (mmap_wr),
      .err_valid (err.valid),
      .err_report(err.err)
  );

  gv_axi_wr_mem u_wr_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (axi)
  );

  function automatic void fail(input string message);
    errors++;
    $display("ERROR at %0t: %s", $time, message);
  endfunction

  // error reports follow the responses
  int unsigned err_pulses = 0;
  logic [NumWrClients-1:0] bvalid_all;
  logic berr_now;

  assign bvalid_all = {mmap_wr.bvalid, ring_wr.bvalid, recon_wr.bvalid};
  assign berr_now   = recon_wr.berr;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("ERROR: watchdog expired");
      gv_tb_pkg::end_run(errors + 1);
    end
    if (rst_n) begin
      if (err.valid != (|bvalid_all && berr_now)) begin
        fail($sformatf("err.valid %0b with bvalid %03b berr %0b", err.valid, bvalid_all, berr_now));
      end
      if (err.valid) begin
        err_pulses++;
        if (!err.err.is_write || !bvalid_all[err.err.client]) begin
          fail($sformatf("error report for client %0d, responses %03b", err.err.client, bvalid_all
               ));
        end
        if (err.err.resp != AXI_RESP_SLVERR && err.err.resp != AXI_RESP_DECERR) begin
          fail($sformatf("error report with response %0d", err.err.resp));
        end
      end
    end
  end

  // throughput window
  bit measuring = 1'b0;
  longint unsigned window_cycles = 0;
  longint unsigned window_beats = 0;

  always @(posedge clk) begin
    if (measuring) begin
      window_cycles <= window_cycles + 1;
      if (axi.wvalid && axi.wready) window_beats <= window_beats + 1;
    end
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_done();
    while (!(u_recon.done() && u_ring.done() && u_mmap.done() && idle)) @(posedge clk);
    wait_cycles(4);
    if (!idle) fail("not idle after traffic");
  endtask

  task automatic run_phase(input string name, input int unsigned bursts,
                           input int unsigned backpressure, input int unsigned b_min,
                           input int unsigned b_max, input int unsigned req_gap,
                           input int unsigned data_gap);
    $display("phase %s", name);
    u_wr_mem.u_mem.set_write_backpressure(backpressure);
    u_wr_mem.u_mem.set_b_latency(b_min, b_max);
    u_recon.start(bursts, req_gap, data_gap);
    u_ring.start(bursts, req_gap, data_gap);
    u_mmap.start(bursts, req_gap, data_gap);
    wait_done();
  endtask

  // every byte of every region against the scoreboard
  task automatic compare_memory();
    int unsigned mismatches = 0;
    int unsigned checked = 0;
    for (int unsigned page = 0; page < RegionPages * 4096; page++) begin
      logic [AddrW-1:0] recon_addr = ReconBase + AddrW'(page);
      logic [AddrW-1:0] ring_addr = RingBase + AddrW'(page);
      logic [AddrW-1:0] mmap_addr = MmapBase + AddrW'(page);
      if (u_recon.byte_known(recon_addr)) begin
        checked++;
        if (u_wr_mem.u_mem.read_byte(recon_addr) != u_recon.expected_byte(recon_addr)) mismatches++;
      end
      if (u_ring.byte_known(ring_addr)) begin
        checked++;
        if (u_wr_mem.u_mem.read_byte(ring_addr) != u_ring.expected_byte(ring_addr)) mismatches++;
      end
      if (u_mmap.byte_known(mmap_addr)) begin
        checked++;
        if (u_wr_mem.u_mem.read_byte(mmap_addr) != u_mmap.expected_byte(mmap_addr)) mismatches++;
      end
    end
    $display("memory: %0d bytes checked, %0d mismatches", checked, mismatches);
    if (mismatches != 0) fail($sformatf("%0d memory bytes differ from the scoreboard", mismatches));
  endtask

  initial begin
    int unsigned reset_at;
    int unsigned client_errors;
    int unsigned share[NumWrClients];
    int unsigned waited;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    u_wr_mem.u_mem.set_seed(seed);
    $display("seed %0d", seed);

    // reset from an arbitrary state
    wait_cycles(8);
    rst_n <= 1'b1;
    wait_cycles(2);

    run_phase("plain", 150, 0, 1, 4, 20, 20);
    run_phase("backpressure 10", 150, 10, 1, 20, 10, 10);
    run_phase("backpressure 50", 100, 50, 1, 20, 10, 10);

    // short bursts, so that the data channel is not what limits the bursts in flight
    u_recon.full_burst_percent = 0;
    u_ring.full_burst_percent = 0;
    u_mmap.full_burst_percent = 0;
    u_recon.max_beats = 4;
    u_ring.max_beats = 4;
    u_mmap.max_beats = 4;
    run_phase("outstanding", 120, 0, 60, 80, 0, 0);
    u_recon.full_burst_percent = 30;
    u_ring.full_burst_percent = 30;
    u_mmap.full_burst_percent = 30;
    u_recon.max_beats = MaxWriteBurstBeats;
    u_ring.max_beats = MaxWriteBurstBeats;
    u_mmap.max_beats = MaxWriteBurstBeats;
    if (u_wr_mem.u_mem.max_wr_outstanding != MaxWritesOutstanding) begin
      fail($sformatf(
           "at most %0d writes outstanding, expected %0d",
           u_wr_mem.u_mem.max_wr_outstanding,
           MaxWritesOutstanding
           ));
    end

    // the reconstruction client withholds the data of its accepted bursts until the
    // other two clients have had every burst answered
    $display("phase withheld data");
    u_wr_mem.u_mem.set_write_backpressure(10);
    u_wr_mem.u_mem.set_b_latency(1, 20);
    u_recon.hold_data = 1'b1;
    u_recon.start(6, 0, 0);
    wait_cycles(20);
    u_ring.start(150, 10, 10);
    u_mmap.start(150, 10, 10);
    begin
      waited = 0;
      while (!(u_ring.done() && u_mmap.done()) && waited < HoldLimitCycles) begin
        @(posedge clk);
        waited++;
      end
      $display("withheld data: other clients done after %0d cycles, %0d %0d bursts", waited,
               u_ring.bursts_done, u_mmap.bursts_done);
      if (waited >= HoldLimitCycles) fail("writes stalled behind a client that withholds data");
    end
    if (u_recon.unanswered() == 0) fail("no burst was waiting for withheld data");
    wait_cycles(2000);
    u_recon.hold_data = 1'b0;
    wait_done();

    // throughput with the bus always ready
    u_recon.full_burst_percent = 100;
    u_ring.full_burst_percent  = 100;
    u_mmap.full_burst_percent  = 100;
    u_wr_mem.u_mem.set_write_backpressure(0);
    u_wr_mem.u_mem.set_b_latency(1, 4);
    u_recon.start(60, 0, 0);
    u_ring.start(60, 0, 0);
    u_mmap.start(60, 0, 0);
    wait_cycles(40);
    share[0]  = u_recon.beats_sent;
    share[1]  = u_ring.beats_sent;
    share[2]  = u_mmap.beats_sent;
    measuring = 1'b1;
    wait_cycles(1500);
    measuring = 1'b0;
    share[0]  = u_recon.beats_sent - share[0];
    share[1]  = u_ring.beats_sent - share[1];
    share[2]  = u_mmap.beats_sent - share[2];
    wait_done();
    $display("throughput: %0d beats in %0d cycles, %0d %0d %0d per client", window_beats,
             window_cycles, share[0], share[1], share[2]);
    if (window_beats * 100 < window_cycles * 95) fail("write throughput below 0.95 beat per cycle");
    foreach (share[c]) begin
      if (share[c] * 4 < window_beats) fail($sformatf("client %0d got %0d beats", c, share[c]));
    end
    u_recon.full_burst_percent = 30;
    u_ring.full_burst_percent  = 30;
    u_mmap.full_burst_percent  = 30;

    // errors, once and persistent, per client
    u_wr_mem.u_mem.add_error(1'b1, ReconBase + 32'h1000, ReconBase + 32'h10ff, AXI_RESP_SLVERR,
                             1'b0);
    u_recon.add_error(ReconBase + 32'h1000, ReconBase + 32'h10ff, AXI_RESP_SLVERR, 1'b0);
    u_recon.directed.push_back(ReconBase + 32'h1000);
    u_recon.directed.push_back(ReconBase + 32'h1000);
    u_wr_mem.u_mem.add_error(1'b1, RingBase + 32'h2000, RingBase + 32'h23ff, AXI_RESP_DECERR, 1'b1);
    u_ring.add_error(RingBase + 32'h2000, RingBase + 32'h23ff, AXI_RESP_DECERR, 1'b1);
    u_ring.directed.push_back(RingBase + 32'h2100);
    u_ring.directed.push_back(RingBase + 32'h2200);
    u_wr_mem.u_mem.add_error(1'b1, MmapBase + 32'h0040, MmapBase + 32'h007f, AXI_RESP_DECERR, 1'b0);
    u_mmap.add_error(MmapBase + 32'h0040, MmapBase + 32'h007f, AXI_RESP_DECERR, 1'b0);
    u_wr_mem.u_mem.add_error(1'b1, MmapBase + 32'h3000, MmapBase + 32'h31ff, AXI_RESP_SLVERR, 1'b1);
    u_mmap.add_error(MmapBase + 32'h3000, MmapBase + 32'h31ff, AXI_RESP_SLVERR, 1'b1);
    u_mmap.directed.push_back(MmapBase + 32'h0040);
    u_mmap.directed.push_back(MmapBase + 32'h3100);
    u_mmap.directed.push_back(MmapBase + 32'h3000);
    run_phase("errors", 150, 10, 1, 30, 10, 10);
    client_errors = u_recon.bus_errors + u_ring.bus_errors + u_mmap.bus_errors;
    $display("errors: recon %0d ring %0d mmap %0d, reports %0d", u_recon.bus_errors,
             u_ring.bus_errors, u_mmap.bus_errors, err_pulses);
    if (u_recon.bus_errors != 1) fail("recon client did not see exactly one error");
    if (u_ring.bus_errors < 2) fail("ring client missed its persistent errors");
    if (u_mmap.bus_errors < 3) fail("motion map client missed its errors");
    if (err_pulses != client_errors) fail("error reports differ from error responses");
    u_wr_mem.u_mem.clear_errors();
    u_recon.clear_errors();
    u_ring.clear_errors();
    u_mmap.clear_errors();

    // reset in the middle of traffic
    u_wr_mem.u_mem.set_write_backpressure(10);
    u_wr_mem.u_mem.set_b_latency(5, 40);
    u_recon.start(200, 10, 10);
    u_ring.start(200, 10, 10);
    u_mmap.start(200, 10, 10);
    reset_at = 100 + $urandom % 400;
    wait_cycles(reset_at);
    $display("phase reset after %0d cycles", reset_at);
    rst_n <= 1'b0;
    wait_cycles(3 + $urandom % 10);
    rst_n <= 1'b1;
    wait_done();
    if (u_recon.reset_accepts + u_ring.reset_accepts + u_mmap.reset_accepts == 0) begin
      fail("no request in the first cycle after reset");
    end

    run_phase("after reset", 100, 10, 1, 10, 10, 10);
    compare_memory();

    errors += u_recon.errors + u_ring.errors + u_mmap.errors + gv_chk_pkg::failures;
    gv_tb_pkg::end_run(errors);
  end

endmodule
