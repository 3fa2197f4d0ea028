module tb_top;
  import tb_top_pkg::*;

  localparam int ResetCycles = 20;
  localparam longint unsigned MaxRunCycles = 4_000_000;
  localparam int CycleTarget = 900;
  localparam int unsigned MainBase = 32'h1000_0000;
  localparam int unsigned PreviewBase = 32'h2000_0000;
  localparam int unsigned LargeRing = 32'h0001_1000;
  localparam logic [31:0] IrqServiced = 32'(1) << IrqDone | 32'(1) << IrqError;
  localparam int StaticPictures = 7;
  localparam int FigureFrom = 4;
  localparam int FigureSize = 24;
  localparam int LatencyPictures = 3;
  localparam int ThroughputPictures = 4;

  // a case with many large pictures raises the bound for itself
  longint unsigned max_run_cycles = MaxRunCycles;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int seed = 1;
  string case_name;

  always #5 clk = ~clk;

  // APB
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 11:0] paddr;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;

  // AXI
  logic [  3:0] m_axi_awid;
  logic [ 31:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_awlock;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic [  3:0] m_axi_awqos;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [ 15:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  3:0] m_axi_arid;
  logic [ 31:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arlock;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic [  3:0] m_axi_arqos;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic         irq;

  gv_venc_top u_dut (.*);

  // Most MBs held by S1 to S3 in the source buffer and by the reconstruction
  // queue, reported by the throughput cases. The synthesized netlist has no
  // such names, so its run reports 0.
  int unsigned srcbuf_taken_peak = 0;
  int unsigned recq_held_peak = 0;

`ifndef GV_NETLIST
  always @(posedge clk) begin
    if (rst_n) begin
      automatic int unsigned taken = int'(5'(u_dut.u_srcbuf.s1_ptr - u_dut.u_srcbuf.release_ptr));
      automatic
      int unsigned
      held = int'(4'(u_dut.u_recq.wr_ptr - u_dut.u_recq.dbf_ptr)) + int'(u_dut.u_recq.assembling);
      if (taken > srcbuf_taken_peak) srcbuf_taken_peak = taken;
      if (held > recq_held_peak) recq_held_peak = held;
    end
  end
`endif

  // The block registers rst_n before the units take it. A two-state simulator
  // starts that register at a random value, so it is held low up to the first
  // clock edge, as the reset held at power-up would have set it.
  // The synthesized netlist has no such register name, and its run starts from
  // X to show that the reset alone brings the block to a known state.
`ifndef GV_NETLIST
  initial begin
    force u_dut.u_reset.unit_rst_n = '0;
    @(posedge clk);
    #1 release u_dut.u_reset.unit_rst_n;
  end
`endif

  tb_top_host u_host (.*);

  tb_top_regs u_regs ();
  tb_top_review u_review ();
  tb_top_corner u_corner ();
  tb_top_i4 u_i4 ();
  tb_top_rate u_rate ();
  tb_top_porch u_porch ();
  tb_top_fault u_fault ();
  tb_top_limits u_limits ();
  tb_top_hist u_hist ();
  tb_top_rcfault u_rcfault ();
  tb_top_close u_close ();

  // ports quiet in reset, an access in the first cycle after it, fixed AXI fields
  logic in_reset = 1'b1;
  int   cycles_out_of_reset = 0;

  always @(posedge clk) begin
    in_reset <= !rst_n;
    cycles_out_of_reset <= rst_n ? cycles_out_of_reset + 1 : 0;
    if (rst_n && in_reset && !psel) u_host.fail("no APB access in the first cycle after reset");
    if (!rst_n && (m_axi_awvalid || m_axi_wvalid || m_axi_bready || m_axi_arvalid || m_axi_rready || pready)) begin
      u_host.fail($sformatf(
                  "in reset: AWVALID %0b WVALID %0b BREADY %0b ARVALID %0b RREADY %0b PREADY %0b, expected all 0",
                  m_axi_awvalid,
                  m_axi_wvalid,
                  m_axi_bready,
                  m_axi_arvalid,
                  m_axi_rready,
                  pready
                  ));
    end
    if (rst_n && cycles_out_of_reset >= 2 && m_axi_rready !== 1'b1)
      u_host.fail("RREADY low outside reset");
    if (rst_n && m_axi_awvalid && (m_axi_awid != 0 || m_axi_awsize != 3'd4 || m_axi_awburst != 2'b01 || m_axi_awlock ||
                             m_axi_awcache != 4'b0011 || m_axi_awprot != 0 || m_axi_awqos != 0 || m_axi_awlen > 15))
      u_host.fail($sformatf(
                  "AW at %08h: id %0d len %0d size %0d burst %0d lock %0b cache %0h prot %0d qos %0d",
                  m_axi_awaddr,
                  m_axi_awid,
                  m_axi_awlen,
                  m_axi_awsize,
                  m_axi_awburst,
                  m_axi_awlock,
                  m_axi_awcache,
                  m_axi_awprot,
                  m_axi_awqos
                  ));
    if (rst_n && m_axi_arvalid && (m_axi_arid != 0 || m_axi_arsize != 3'd4 || m_axi_arburst != 2'b01 || m_axi_arlock ||
                             m_axi_arcache != 4'b0011 || m_axi_arprot != 0 || m_axi_arqos != 0 || m_axi_arlen > 3))
      u_host.fail($sformatf(
                  "AR at %08h: id %0d len %0d size %0d burst %0d lock %0b cache %0h prot %0d qos %0d",
                  m_axi_araddr,
                  m_axi_arid,
                  m_axi_arlen,
                  m_axi_arsize,
                  m_axi_arburst,
                  m_axi_arlock,
                  m_axi_arcache,
                  m_axi_arprot,
                  m_axi_arqos
                  ));
    if (u_host.enabled && !u_host.paused && u_host.pending.size() != 0 &&
        u_host.cycle > u_host.deadline)
      u_host.watchdog_expired();
    if (u_host.cycle > max_run_cycles)
      u_host.fatal($sformatf("run longer than %0d cycles", max_run_cycles));
  end

  task automatic reset_block(input int cycles);
    u_host.servicing = 1'b0;
    u_host.apb_lock.get(1);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    u_host.after_reset = 1'b1;
    u_host.forget_all();
    u_host.apb_lock.put(1);
    u_host.expect_reg(RegId, '1, IdValue, "first access after reset");
  endtask

  // every case starts the same way
  task automatic open_stream(input int stream, input tb_stream_cfg cfg);
    u_host.program_stream(stream, cfg);
    u_host.reg_write(RegIrqEnable, IrqServiced);
  endtask

  function automatic tb_stream_cfg stream_cfg(input int stream, input int width, input int height,
                                              input int unsigned ring);
    tb_stream_cfg cfg = new();
    cfg.width  = width;
    cfg.height = height;
    cfg.place(stream ? PreviewBase : MainBase, ring);
    return cfg;
  endfunction

  // a textured square moving over a pan, or frame index of the generated sequence named by
  // +content=NAME
  string content = "";

  function automatic tb_picture scene(input int width, input int height, input int index);
    tb_picture pic = new(width, height);
    if (content != "") return u_host.generated(content, width, height, index, seed);
    pic.texture(2 * index, index, 3);
    pic.square(6 + 5 * index, 10 + 3 * index, 16, 1'b1);
    return pic;
  endfunction

  task automatic encode(input int stream, input tb_picture pic, input int qp, input bit force_idr,
                        input string label, output tb_job job);
    job = u_host.new_job(stream, pic, qp, label);
    job.force_idr = force_idr;
    u_host.submit(job);
    u_host.wait_job(job);
  endtask

  // IDR and three P pictures of a moving square under a slice cap
  task automatic case_idr_p();
    tb_stream_cfg cfg = stream_cfg(0, 64, 64, 4096);
    tb_job job;
    cfg.slice_cap = 1000;
    cfg.mode = 1 << ModeMmapEn;
    open_stream(0, cfg);
    u_host.enable(1'b1);
    for (int k = 0; k < 4; k++)
      encode(0, scene(64, 64, k), 26, 1'b0, $sformatf("moving square picture %0d", k), job);
    u_host.close_streams();
  endtask

  // static noisy scene, then a figure walking over it
  task automatic case_static();
    tb_stream_cfg cfg = stream_cfg(0, 64, 64, LargeRing);
    tb_rng rng = new(seed);
    tb_job jobs[StaticPictures];
    int still_mbs = 0;
    int skipped = 0;
    int false_moving = 0;
    int figure_mbs = 0;
    int flagged = 0;
    cfg.mode = 1 << ModeMmapEn;
    cfg.pre_gain = 32'h0000_3020;
    cfg.pre_motion_offset = 512;
    open_stream(0, cfg);
    u_host.enable(1'b1);
    for (int k = 0; k < StaticPictures; k++) begin
      tb_picture pic = new(64, 64);
      pic.texture(0, 0, 11);
      if (k >= FigureFrom) pic.square(8 * (k - FigureFrom), 20, FigureSize, 1'b1);
      pic.add_noise(rng, 3);
      encode(0, pic, 30, 1'b0, $sformatf("static scene picture %0d", k), jobs[k]);
    end
    u_host.close_streams();

    // the porch figures of the requirements, from the motion map
    for (int k = 2; k < StaticPictures; k++) begin
      if (jobs[k].mmap.size() != 16) begin
        u_host.fail(
            $sformatf(
            "%s: motion map of %0d bytes, expected 16", jobs[k].describe(), jobs[k].mmap.size()));
        continue;
      end
      for (int mb = 0; mb < 16; mb++) begin
        int x0 = 16 * (mb % 4);
        int y0 = 16 * (mb / 4);
        int fx = 8 * (k - FigureFrom);
        bit overlap = k >= FigureFrom && fx < x0 + 16 && fx + FigureSize > x0 && 20 < y0 + 16 &&
            20 + FigureSize > y0;
        if (k < FigureFrom) begin
          still_mbs++;
          skipped += jobs[k].mmap[mb][2];
          false_moving += jobs[k].mmap[mb][0];
        end else if (overlap) begin
          figure_mbs++;
          flagged += jobs[k].mmap[mb][0];
        end
      end
    end
    $display("TB_METRIC: static_skip_percent=%0d", still_mbs ? 100 * skipped / still_mbs : 0);
    $display("TB_METRIC: static_false_moving_percent=%0d",
             still_mbs ? 100 * false_moving / still_mbs : 0);
    $display("TB_METRIC: figure_flagged_percent=%0d", figure_mbs ? 100 * flagged / figure_mbs : 0);
    if (still_mbs != 0 && 100 * skipped < 97 * still_mbs)
      u_host.fail(
          $sformatf(
          "static noisy pictures 2 to 3: %0d of %0d MBs P_Skip, expected 97%%", skipped, still_mbs
          ));
    if (still_mbs != 0 && 100 * false_moving > still_mbs)
      u_host.fail($sformatf(
                  "static noisy pictures 2 to 3: %0d of %0d MBs moving, expected 1%% at most",
                  false_moving,
                  still_mbs
                  ));
    if (figure_mbs != 0 && 100 * flagged < 95 * figure_mbs)
      u_host.fail($sformatf(
                  "moving figure pictures 4 to 6: %0d of %0d overlapped MBs moving, expected 95%%",
                  flagged,
                  figure_mbs
                  ));
  endtask

  // 100x70 needs cropping on both axes
  task automatic case_crop();
    tb_stream_cfg cfg = stream_cfg(0, 100, 70, LargeRing);
    tb_job job;
    open_stream(0, cfg);
    u_host.enable(1'b1);
    for (int k = 0; k < 3; k++)
      encode(0, scene(100, 70, k), 28, 1'b0, $sformatf("100x70 picture %0d", k), job);
    u_host.close_streams();
  endtask

  // QP 0 and 51 on smooth content, then on noise, which needs level escapes, I_PCM and a
  // capped slice, through a ring that wraps
  task automatic case_qp();
    localparam int Qps[6] = '{0, 0, 51, 51, 0, 51};
    tb_stream_cfg cfg = stream_cfg(0, 64, 32, 4096);
    tb_rng rng = new(seed);
    tb_job job;
    cfg.slice_cap = 1200;
    open_stream(0, cfg);
    u_host.enable(1'b1);
    for (int k = 0; k < 6; k++) begin
      tb_picture pic = new(64, 32);
      if (k < 4) pic.gradient(k, k / 2);
      else pic.noise_fill(rng);
      encode(0, pic, Qps[k], k == 2 || k == 4, $sformatf(
             "%s picture %0d at QP %0d", pick(k < 4, "smooth", "noise"), k, Qps[k]), job);
    end
    u_host.close_streams();
  endtask

  // main and preview jobs interleaved, one preview job aborted in the queue
  task automatic case_interleave();
    tb_stream_cfg main_cfg = stream_cfg(0, 64, 64, LargeRing);
    tb_stream_cfg preview_cfg = stream_cfg(1, 64, 32, LargeRing);
    tb_job jobs[6];
    open_stream(0, main_cfg);
    open_stream(1, preview_cfg);
    for (int k = 0; k < 6; k++) begin
      int stream = k % 2;
      jobs[k] = u_host.new_job(
          stream,
          scene(
              64, stream ? 32 : 64, k / 2
          ),
          26 + 4 * stream,
          $sformatf(
              "%s picture %0d", pick(stream, "preview", "main"), k / 2)
      );
    end
    for (int k = 0; k < 4; k++) u_host.submit(jobs[k]);
    u_host.expect_reg(RegStatus, 32'hF << StatusQueueCountLsb | 32'(1) << StatusQueueFull,
                      32'(4) << StatusQueueCountLsb | 32'(1) << StatusQueueFull, "four queued");
    u_host.abort(jobs[3], AbortQueued);
    u_host.enable(1'b1);
    u_host.wait_job(jobs[0]);
    u_host.submit(jobs[4]);
    u_host.wait_job(jobs[1]);
    u_host.submit(jobs[5]);
    u_host.drain();
    u_host.close_streams();
  endtask

  // aborts of a running P picture and of a running IDR picture
  task automatic case_abort();
    tb_stream_cfg cfg = stream_cfg(0, 64, 64, LargeRing);
    tb_rng rng = new(seed);
    tb_job job;
    open_stream(0, cfg);
    u_host.enable(1'b1);
    encode(0, scene(64, 64, 0), 26, 1'b0, "picture before the abort", job);
    for (int k = 0; k < 2; k++) begin
      tb_picture noise = new(64, 64);
      noise.noise_fill(rng);
      job = u_host.new_job(0, noise, 0,
                           pick(k, "IDR noise aborted running", "P noise aborted running"));
      job.force_idr = k;
      u_host.submit(job);
      u_host.wait_busy(job, 4000);
      repeat (rng.range(1500, 4000)) @(posedge clk);
      u_host.abort(job, AbortRunning);
      u_host.wait_job(job);
      encode(0, scene(64, 64, 1 + k), 26, 1'b0, $sformatf("picture %0d after an abort", k), job);
    end
    u_host.close_streams();
  endtask

  // reset while a picture runs, then a new job from a clean state
  task automatic case_reset();
    tb_stream_cfg cfg = stream_cfg(0, 64, 64, LargeRing);
    tb_job job;
    int writes;
    open_stream(0, cfg);
    u_host.enable(1'b1);
    encode(0, scene(64, 64, 0), 26, 1'b0, "picture before the reset", job);
    job = u_host.new_job(0, scene(64, 64, 1), 26, "picture cut by the reset");
    u_host.submit(job);
    writes = int'(u_host.u_mem.wr_bursts);
    for (int waited = 0; waited < 3000 && int'(u_host.u_mem.wr_bursts) < writes + 4; waited++)
      @(posedge clk);
    repeat ($urandom_range(0, 200)) @(posedge clk);
    u_host.close_streams();
    reset_block($urandom_range(2, 10));
    u_host.expect_reg(RegStatus, '1, '0, "STATUS after a reset in mid-picture");
    u_host.expect_reg(RegCplInfo, '1, '0, "CPL_INFO after a reset in mid-picture");
    u_host.expect_reg(ctx_addr(0, CtxState), '1, '0, "STATE after a reset in mid-picture");
    u_host.expect_reg(ctx_addr(0, CtxRingWrptr), '1, '0, "RING_WRPTR after a reset in mid-picture");
    u_host.expect_reg(ctx_addr(0, CtxSize), '1, '0, "SIZE after a reset in mid-picture");
    open_stream(0, cfg);
    u_host.enable(1'b1);
    encode(0, scene(64, 64, 2), 26, 1'b0, "picture after the reset", job);
    if (job.id != 0) u_host.fail($sformatf("first job after reset got JOB_ID %0d", job.id));
    u_host.close_streams();
  endtask

  // the same pictures at 1-cycle and at up to 150-cycle reads with write backpressure
  bit vary_backpressure = 1'b0;

  always @(posedge clk) begin
    if (vary_backpressure && u_host.cycle % 500 == 0)
      u_host.u_mem.set_write_backpressure((u_host.cycle % 1500 == 0) ? 10 : $urandom_range(0, 40));
  end

  function automatic bit same_bytes(input byte unsigned a[$], input byte unsigned b[$]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic case_latency();
    tb_stream_cfg cfg = stream_cfg(0, 64, 32, LargeRing);
    tb_job jobs[2][LatencyPictures];
    cfg.mode = 1 << ModeMmapEn;
    open_stream(0, cfg);
    u_host.enable(1'b1);
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) begin
        u_host.close_streams();
        u_host.reg_write(ctx_addr(0, CtxStreamCmd), 32'h1);
        u_host.forget_stream(0);
        u_host.u_mem.set_read_latency(1, 150);
        u_host.u_mem.set_read_gaps(10);
        u_host.u_mem.set_b_latency(1, 40);
        u_host.u_mem.set_write_backpressure(10);
        vary_backpressure = 1'b1;
      end
      for (int k = 0; k < LatencyPictures; k++)
      encode(0, scene(64, 32, k), 30, 1'b0, $sformatf("pass %0d picture %0d", pass, k),
             jobs[pass][k]);
    end
    vary_backpressure = 1'b0;
    u_host.close_streams();
    // the IDR picture without a reference writes no map, which holds other bytes in each pass
    for (int k = 0; k < LatencyPictures; k++) begin
      if (!same_bytes(
              jobs[0][k].stream_bytes, jobs[1][k].stream_bytes
          ) || (k > 0 && !same_bytes(
              jobs[0][k].mmap, jobs[1][k].mmap
          )))
        u_host.fail($sformatf(
                    "picture %0d: %0d bytes at 1-cycle reads, %0d bytes at up to 150 cycles; bytes or motion map differ",
                    k,
                    jobs[0][k].bytes,
                    jobs[1][k].bytes
                    ));
    end
  endtask

  // cycles per MB over P pictures at 176x144, with a cap that P pictures at the lower QP hit, and
  // without the cap with the motion map and its history on, as the product runs
  task automatic case_throughput(input int cap, input int qp);
    tb_stream_cfg cfg = stream_cfg(0, 176, 144, 32'h0004_0000);
    tb_job jobs[ThroughputPictures];
    longint unsigned cycles;
    int mbs;
    int replays = 0;
    cfg.slice_cap = cap;
    if (cap == 0) cfg.mode = 1 << ModeMmapEn;
    open_stream(0, cfg);
    u_host.u_mem.set_read_latency(150, 150);
    u_host.u_mem.set_write_backpressure(10);
    u_host.enable(1'b1);
    for (int k = 0; k < ThroughputPictures; k++) begin
      jobs[k] = u_host.new_job(0, scene(176, 144, k), qp, $sformatf("176x144 picture %0d", k));
      u_host.submit(jobs[k]);
    end
    u_host.drain();
    u_host.close_streams();
    cycles = jobs[ThroughputPictures-1].done_cycle - jobs[0].done_cycle;
    mbs = (ThroughputPictures - 1) * cfg.mb_cols() * cfg.mb_rows();
    for (int k = 1; k < ThroughputPictures; k++) begin
      if (jobs[k].pic_type != PicP || jobs[k].status != StOk) begin
        u_host.fail("throughput not measured: a picture after the first is not an OK P picture");
        return;
      end
      replays += jobs[k].slices - 1;
    end
    if (cap != 0 && replays == 0)
      u_host.fail($sformatf("no P picture reached the cap of %0d bytes, expected slices", cap));
    $display("TB_METRIC: cycles_per_mb%s=%0d", pick(cap != 0, "_capped", ""), cycles / mbs);
    $display("TB_METRIC: srcbuf_taken_peak%s=%0d", pick(cap != 0, "_capped", ""),
             srcbuf_taken_peak);
    $display("TB_METRIC: recq_held_peak%s=%0d", pick(cap != 0, "_capped", ""), recq_held_peak);
    if (cycles > CycleTarget * mbs)
      u_host.fail($sformatf(
                  "%0d cycles per MB over %0d P MBs with 150-cycle reads, expected %0d at most",
                  cycles / mbs,
                  mbs,
                  CycleTarget
                  ));
  endtask

  // a failed source read in the second MB row of a P picture
  task automatic case_read_error();
    tb_stream_cfg cfg = stream_cfg(0, 64, 64, LargeRing);
    tb_job job;
    logic [31:0] info;
    logic [31:0] address;
    int unsigned lo;
    open_stream(0, cfg);
    u_host.enable(1'b1);
    encode(0, scene(64, 64, 0), 26, 1'b0, "picture before the read error", job);
    job = u_host.new_job(0, scene(64, 64, 1), 26, "picture with a source read error");
    job.expect_status = StReadError;
    lo = job.src_luma + 16 * cfg.src_stride;
    u_host.fail_rows(job, 0, 0, 16, 16);
    u_host.submit(job);
    u_host.wait_job(job);
    u_host.u_mem.clear_errors();
    if (job.fillers < 1 || job.fillers > cfg.mb_cols())
      u_host.fail(
          $sformatf(
          "%s: CPL_FILLERS %0d, expected 1 to %0d", job.describe(), job.fillers, cfg.mb_cols()));
    u_host.reg_read(RegBusErrAddr, address);
    u_host.reg_read(RegBusErrInfo, info);
    if (!u_host.bus_error_irq_seen)
      u_host.fail("read error injected, IRQ_STATUS.BUS_ERROR never seen");
    if (address < lo || address >= lo + 16 * cfg.src_stride ||
        info !== (32'h8000_0000 | 32'(RespSlverr)))
      u_host.fail($sformatf(
                  "BUS_ERR_ADDR %08h BUS_ERR_INFO %08h, expected a source SLVERR in %08h..%08h",
                  address,
                  info,
                  lo,
                  lo + 16 * cfg.src_stride - 1
                  ));
    u_host.reg_write(RegIrqStatus, 32'(1) << IrqBusError);
    u_host.expect_reg(RegBusErrInfo, '1, '0, "BUS_ERR_INFO after clearing BUS_ERROR");
    encode(0, scene(64, 64, 2), 26, 1'b0, "picture after the read error", job);
    u_host.close_streams();
  endtask

  // a case module runs its case in a process of its own, which keeps each process small
  // enough for the Verilator build
  localparam int ModuleReview = 1;
  localparam int ModuleCorner = 2;
  localparam int ModuleI4 = 3;
  localparam int ModuleRate = 4;
  localparam int ModulePorch = 5;
  localparam int ModuleFault = 6;
  localparam int ModuleLimits = 7;
  localparam int ModuleHist = 8;
  localparam int ModuleRcfault = 9;
  localparam int ModuleClose = 10;

  int case_module = 0;
  bit case_done = 1'b0;

  task automatic run_in_module(input int module_id);
    case_module = module_id;
    wait (case_done);
  endtask

  function automatic string case_of_seed(input int value);
    string names[35] = '{
        "regs",
        "idr_p",
        "static",
        "crop",
        "qp",
        "interleave",
        "abort",
        "reset",
        "latency",
        "throughput",
        "read_error",
        "backpressure",
        "pcm",
        "cap_sweep",
        "cap_latency",
        "geometry",
        "intra_above",
        "streams",
        "ring_error",
        "cpl_full",
        "ring_full",
        "abort_idr",
        "tall",
        "corners",
        "wide",
        "throughput_cap",
        "light_steps",
        "cap_i4",
        "streams_rc",
        "i4_idr",
        "i4_p",
        "i4_slices",
        "i4_pcm",
        "i4_throughput",
        "pcm_skip"
    };
    int index = value % 1000;
    if (index >= 1 && index <= 35) return names[index-1];
    if (index >= 36 && index <= 47) return u_rate.name_of(index);
    if (index >= 48 && index <= 59) return u_porch.name_of(index);
    if (index >= 60 && index <= 70) return u_fault.name_of(index);
    if (index >= 71 && index <= 79) return u_hist.name_of(index);
    if (index >= 80 && index <= 89) return u_limits.name_of(index);
    if (index >= 90 && index <= 95) return u_rcfault.name_of(index);
    if (index >= 96 && index <= 99) return u_close.name_of(index);
    if (index >= 100 && index <= 109) return u_close.name_of(index);
    if (index >= 110 && index <= 119) return u_rate.name_of(index);
    return "unknown";
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("case=%s", case_name)) case_name = case_of_seed(seed);
    void'($value$plusargs("content=%s", content));
    process::self().srandom(seed);
    u_host.u_mem.set_seed(seed);
    u_host.setup(case_name);
    $display("tb_top: case %s, seed %0d, output in %s", case_name, seed, u_host.out_dir);

    // reset from an arbitrary state, then an access in the first cycle after it
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    u_host.after_reset = 1'b1;
    u_host.expect_reg(RegId, '1, IdValue, "first access after reset");

    case (case_name)
      "regs": u_regs.run();
      "idr_p": case_idr_p();
      "static": case_static();
      "crop": case_crop();
      "qp": case_qp();
      "interleave": case_interleave();
      "abort": case_abort();
      "reset": case_reset();
      "latency": case_latency();
      "throughput": case_throughput(0, 28);
      "throughput_cap": case_throughput(800, 12);
      "read_error": case_read_error();
      "backpressure", "pcm", "cap_sweep", "cap_latency", "geometry", "intra_above", "streams",
          "ring_error", "cpl_full", "ring_full", "abort_idr", "cap_i4", "streams_rc", "pcm_skip":
      run_in_module(ModuleReview);
      "tall", "corners", "wide", "light_steps": run_in_module(ModuleCorner);
      "i4_idr", "i4_p", "i4_slices", "i4_pcm", "i4_throughput": run_in_module(ModuleI4);
      default:
      if (u_rate.owns(case_name)) run_in_module(ModuleRate);
      else if (u_porch.owns(case_name)) run_in_module(ModulePorch);
      else if (u_fault.owns(case_name)) run_in_module(ModuleFault);
      else if (u_limits.owns(case_name)) run_in_module(ModuleLimits);
      else if (u_hist.owns(case_name)) run_in_module(ModuleHist);
      else if (u_rcfault.owns(case_name)) run_in_module(ModuleRcfault);
      else if (u_close.owns(case_name)) run_in_module(ModuleClose);
      else u_host.fail($sformatf("no case named %s (seed %0d)", case_name, seed));
    endcase
    u_host.final_checks();
    u_host.finish_run();
  end

endmodule
