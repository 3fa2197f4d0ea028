module tb_top_close;
  import tb_top_pkg::*;

  import "DPI-C" function int tb_top_model_field(input int index);
  import "DPI-C" function int tb_top_model_commit(
    input int index,
    input int field
  );

  localparam int FirstIndex = 96;
  localparam int unsigned LargeRing = 32'h0001_1000;
  localparam int unsigned DeepRing = 32'h0004_0000;
  localparam int MinimumCap = 800;
  localparam int ModelRingStart = 5;
  localparam int ModelCommitCount = 21;
  localparam int ModelCommitReplayCap = 1;

  // A flat picture codes in under 300 cycles per MB, so a 128-row picture that takes more than
  // 1,000 per MB has hung.
  localparam int TallCyclesBase = 20_000;
  localparam int TallCyclesPerMb = 1_000;
  localparam int TallQp = 51;

  // the ring of the least legal size wraps twice
  localparam int RingBytesPerMb = 4;
  localparam int WrapPictures = 12;
  localparam int WrapQp = 10;
  localparam int WrapsNeeded = 2;

  // closes at 96x48, each in a stream of its own after RESET_STATE
  localparam int CloseWidth = 96;
  localparam int CloseHeight = 48;
  localparam int CloseQp = 26;
  localparam int CapQp = 20;
  localparam int AbortTries = 6;
  localparam int PerMille = 1000;
  localparam int ReplayWait = 200_000;

  // ring room at the start of a job, as the start check needs it
  localparam int PCloseCost = 64;
  localparam int IdrCloseCost = 96;
  localparam int IdrCloseCostPerMb = 4;

  // closes under read latency at 64x32, with the motion map on
  localparam int LatencyWidth = 64;
  localparam int LatencyHeight = 32;
  localparam int LatencyRounds = 10;
  localparam int ReadLatencyLow = 4;
  localparam int ReadLatencyTopLow = 40;
  localparam int ReadLatencyTopHigh = 150;
  localparam int WriteLatency = 2;
  localparam int DetailQp = 10;
  localparam int MovedQpLow = 4;
  localparam int MovedQpHigh = 14;
  localparam int MoveX = 3;
  localparam int MoveY = 1;
  localparam int MovedNoise = 10;
  localparam int AbortDelayLow = 300;
  localparam int AbortDelayHigh = 6000;

  // The close drains the bus, reads 24 reference beats for each MB left and deblocks every MB of
  // the picture. A budget of 1,000 cycles per MB holds the reads at 150 cycles and the filter's
  // 400, and 4,000 more hold the drain of 16 reads and the stream state, so 12,000 at 64x32.
  localparam int CloseCyclesBase = 4_000;
  localparam int CloseCyclesPerMb = 1_000;

  // A ring close is not seen at the ports, so its bound counts from the JOB_SUBMIT write and
  // adds the 3,000 cycles between jobs and the 980 cycles per MB of the frame rate.
  localparam int PictureCyclesBase = 3_000;
  localparam int PictureCyclesPerMb = 980;

  // aborts around the hand-over from an IDR to a P picture at 4-cycle reads
  localparam int HandoverQp = 30;
  localparam int HandoverLatency = 4;
  localparam int HandoverReach = 16;
  localparam int HandoverExtraTries = 8;
  localparam int ApbLead = 2;

  // ring closes in a 16 KB ring that the host holds, and aborts of skip-only pictures, asked
  // for by a bucket of 600 bytes against a target of 60
  localparam int unsigned HeldRing = 32'h0000_4000;
  localparam int RingRounds = 12;
  localparam int RingWidth = 160;
  localparam int RingNoise = 40;
  localparam int RingRoomTop = 1400;
  localparam int SkipRounds = 6;
  localparam int SkipTarget = 60;
  localparam int SkipBucket = 600;
  localparam int SkipHigh = 50;
  localparam int SkipAbortLow = 50;
  localparam int SkipAbortEarly = 700;
  localparam int SkipAbortHigh = 2000;

  string names[7] = '{
      "rows_128",
      "ring_start_wrap",
      "close_abort",
      "close_ring",
      "close_latency",
      "close_handover",
      "close_ring_latency"
  };

  int seed = 1;
  tb_rng rng;

  function automatic void fail(input string message);
    tb_top.u_host.fail(message);
  endfunction

  function automatic string name_of(input int index);
    int k = index - FirstIndex;
    if (k >= 0 && k < $size(names)) return names[k];
    return "unknown";
  endfunction

  function automatic bit owns(input string name);
    foreach (names[k]) if (names[k] == name) return 1'b1;
    return 1'b0;
  endfunction

  task automatic encode(input tb_picture pic, input int qp, input bit force_idr, input string label,
                        output tb_job job);
    tb_top.encode(0, pic, qp, force_idr, label, job);
  endtask

  // RESET_STATE with nothing of the stream queued, so the next picture is IDR at ring offset 0
  task automatic restart();
    tb_top.u_host.close_streams();
    tb_top.u_host.reg_write(ctx_addr(0, CtxStreamCmd), 32'h1);
    tb_top.u_host.forget_stream(0);
  endtask

  // source luma bursts of the watched job; a burst address seen twice is a refetch after a replay
  bit watching = 1'b0;
  int unsigned watch_lo;
  int unsigned watch_hi;
  int refetches = 0;
  bit fetched[int unsigned];

  always @(posedge tb_top.clk) begin
    if (watching && tb_top.m_axi_arvalid && tb_top.m_axi_arready &&
        tb_top.m_axi_araddr >= watch_lo && tb_top.m_axi_araddr < watch_hi) begin
      if (fetched.exists(tb_top.m_axi_araddr)) refetches++;
      else fetched[tb_top.m_axi_araddr] = 1'b1;
    end
  end

  // edges of the last JOB_SUBMIT and JOB_ABORT writes, and the cycles in which irq rose
  longint unsigned submit_edge = 0;
  longint unsigned abort_edge = 0;
  longint unsigned irq_rises[$];
  logic irq_seen = 1'b0;

  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n && tb_top.psel && tb_top.penable && tb_top.pready && tb_top.pwrite) begin
      if (tb_top.paddr == RegJobSubmit) submit_edge = tb_top.u_host.cycle;
      if (tb_top.paddr == RegJobAbort) abort_edge = tb_top.u_host.cycle;
    end
    if (tb_top.irq === 1'b1 && irq_seen !== 1'b1) irq_rises.push_back(tb_top.u_host.cycle);
    irq_seen = tb_top.irq;
  end

  // 128 MB rows

  function automatic tb_picture grey(input int width, input int height);
    tb_picture pic = new(width, height);
    pic.flat(128, 128, 128);
    pic.add_noise(rng, 2);
    return pic;
  endfunction

  task automatic run_rows_128();
    tb_stream_cfg main_cfg = tb_top.stream_cfg(0, 64, 2048, DeepRing);
    tb_stream_cfg preview_cfg = tb_top.stream_cfg(1, 64, 2034, DeepRing);
    tb_job jobs[2];
    main_cfg.mode = 1 << ModeMmapEn;
    tb_top.open_stream(0, main_cfg);
    tb_top.open_stream(1, preview_cfg);
    tb_top.u_host.enable(1'b1);
    for (int s = 0; s < 2; s++) begin
      tb_stream_cfg c = s ? preview_cfg : main_cfg;
      jobs[s] = tb_top.u_host.new_job(s, grey(c.width, c.height), TallQp,
                                      $sformatf("flat %s picture", c.geometry()));
      jobs[s].cycle_bound = longint'(TallCyclesBase + TallCyclesPerMb * c.mb_cols() * c.mb_rows());
      tb_top.u_host.submit(jobs[s]);
    end
    tb_top.u_host.drain();
    tb_top.u_host.close_streams();
    foreach (jobs[s]) begin
      longint unsigned start = (s == 0) ? jobs[0].submit_cycle : jobs[0].done_cycle;
      $display("tb_top: %s: %0d cycles", jobs[s].describe(), jobs[s].done_cycle - start);
      tb_top.u_host.expect_pic_type(jobs[s], PicIdr);
    end
  endtask

  // CPL_RING_START after the ring wraps

  task automatic run_ring_start_wrap();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 64, 32, 0);
    tb_stream_cfg short_cfg;
    tb_job job;
    logic [31:0] start_pointer;
    logic [31:0] end_pointer;
    int wraps = 0;
    cfg.slice_cap = MinimumCap;
    cfg.ring_size = RingBytesPerMb * cfg.mb_cols() * cfg.mb_rows() + RingSlack + MinimumCap;

    // one beat less is refused
    short_cfg = cfg.copy();
    short_cfg.ring_size = cfg.ring_size - 16;
    tb_top.open_stream(0, short_cfg);
    job =
        tb_top.u_host.new_job(0, tb_top.scene(64, 32, 0), WrapQp, "job with a ring one beat short");
    tb_top.u_host.submit_reject(job, StRejRing, $sformatf("a ring of %0d bytes", short_cfg.ring_size
                                ));

    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < WrapPictures; k++) begin
      tb_top.u_host.reg_read(ctx_addr(0, CtxRingWrptr), start_pointer);
      encode(tb_top.scene(64, 32, k), WrapQp, 1'b0, $sformatf(
             "picture %0d in a ring of %0d bytes", k, cfg.ring_size), job);
      tb_top.u_host.reg_read(ctx_addr(0, CtxRingWrptr), end_pointer);
      if (job.ring_start_word !== (start_pointer & RingOffsetMask))
        fail($sformatf(
             "%s: CPL_RING_START %08h, expected %08h from RING_WRPTR %08h before the picture",
             job.describe(),
             job.ring_start_word,
             start_pointer & RingOffsetMask,
             start_pointer
             ));
      if (job.modelled && job.ring_start_word !== 32'(tb_top_model_field(ModelRingStart)))
        fail($sformatf(
             "%s: CPL_RING_START %08h, model %08h",
             job.describe(),
             job.ring_start_word,
             tb_top_model_field(
                 ModelRingStart
             )
             ));
      wraps += int'(end_pointer[31] != start_pointer[31]);
    end
    if (wraps < WrapsNeeded)
      fail($sformatf(
           "the write offset wrapped %0d times in %0d pictures, expected %0d",
           wraps,
           WrapPictures,
           WrapsNeeded
           ));
    tb_top.u_host.close_streams();
  endtask

  // early closes

  function automatic tb_picture close_scene(input int index);
    return tb_top.scene(CloseWidth, CloseHeight, index);
  endfunction

  // noise over the top MB row, so that a P picture at CapQp passes the cap of 800 there
  function automatic tb_picture noisy_scene(input int index);
    tb_picture pic = close_scene(index);
    pic.noise_patch(0, 0, CloseWidth, 16, 40 + index);
    return pic;
  endfunction

  function automatic int close_mbs();
    return mb_count(CloseWidth) * mb_count(CloseHeight);
  endfunction

  function automatic int job_mbs(input tb_job job);
    return job.cfg.mb_cols() * job.cfg.mb_rows();
  endfunction

  // The close starts a slice at the first MB not committed, and in a P picture that slice holds
  // the rest of the picture as one skip run.
  function automatic void expect_close_slices(input tb_job job);
    if (!job.parsed || job.mbs >= job_mbs(job)) return;
    if (!(job.mbs inside {job.slice_first}))
      fail($sformatf(
           "%s: %s after %0d MBs and no slice starts at MB %0d, expected the close in a new slice",
           job.describe(),
           status_name(
               job.status
           ),
           job.mbs,
           job.mbs
           ));
    else if (job.pic_type != PicIdr && job.slice_first[$] != job.mbs)
      fail($sformatf(
           "%s: the last slice starts at MB %0d, expected one slice from MB %0d, the first MB of the close",
           job.describe(),
           job.slice_first[$],
           job.mbs
           ));
  endfunction

  // the picture after an early close is IDR
  task automatic recover(input int index, input string what);
    tb_job job;
    encode(close_scene(index), CloseQp, 1'b0, $sformatf("picture after %s", what), job);
    tb_top.u_host.expect_pic_type(job, PicIdr);
  endtask

  // a new stream with an IDR and a P picture; span is the run time of the picture like the one
  // that follows
  task automatic lead_in(input tb_picture first, input tb_picture second, input int qp,
                         input bit idr_next, output longint unsigned span);
    tb_job job;
    restart();
    encode(first, qp, 1'b0, "IDR picture", job);
    span = job.done_cycle - job.submit_cycle;
    encode(second, qp, 1'b0, "P picture", job);
    if (!idr_next) span = job.done_cycle - job.submit_cycle;
  endtask

  // JOB_ABORT share per mille of the run time of a like picture after the job starts
  task automatic abort_at(input tb_picture pic, input bit idr, input int share,
                          input longint unsigned span, input string label, output tb_job job);
    job = tb_top.u_host.new_job(0, pic, CloseQp, label);
    job.force_idr = idr;
    tb_top.u_host.submit(job);
    tb_top.u_host.wait_busy(job, 4000);
    repeat (span * longint'(share) / PerMille) @(posedge tb_top.clk);
    tb_top.u_host.abort(job, AbortRunning);
    tb_top.u_host.wait_job(job);
    expect_close_slices(job);
  endtask

  // aborts aimed by bisection of the time until one closes with first to last MBs committed
  task automatic abort_inside(input bit idr, input int first, input int last, input string where);
    int low = 0;
    int high = PerMille * 3 / 4;
    int share = PerMille * (first + last + 2) / (2 * close_mbs());
    bit landed = 1'b0;
    for (int attempt = 0; attempt < AbortTries && !landed; attempt++) begin
      longint unsigned span;
      tb_job job;
      string label = $sformatf(
          "%s aborted at %0d/%0d of its run, aimed %s",
          pick(
              idr, "forced IDR", "P"
          ),
          share,
          PerMille,
          where
      );
      lead_in(close_scene(0), close_scene(1), CloseQp, idr, span);
      abort_at(close_scene(2), idr, share, span, label, job);
      recover(3, "an abort");
      if (job.status == StAborted && job.mbs >= first && job.mbs <= last) begin
        landed = 1'b1;
        $display("tb_top: %s: landed after %0d MBs", label, job.mbs);
      end else if (job.status == StAborted && job.mbs < first) begin
        low = share;
      end else begin
        high = share;
      end
      share = (low + high) / 2;
    end
    if (!landed)
      fail($sformatf(
           "no %s abort landed %s, with %0d to %0d MBs committed, in %0d tries",
           pick(
               idr, "IDR", "P"
           ),
           where,
           first,
           last,
           AbortTries
           ));
  endtask

  // The abort follows the first refetch of the source, which comes after the cap has closed the
  // slice and before the replayed MB commits, so no slice is open at the close.
  task automatic abort_after_cap();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, CloseWidth, CloseHeight, LargeRing);
    longint unsigned span;
    tb_job job;
    bit replayed = 1'b0;
    cfg.slice_cap = MinimumCap;
    tb_top.open_stream(0, cfg);
    lead_in(noisy_scene(0), noisy_scene(1), CapQp, 1'b0, span);
    job = tb_top.u_host.new_job(0, noisy_scene(2), CapQp, "P picture aborted at its cap replay");
    watch_lo = job.src_luma;
    watch_hi = job.src_luma + cfg.src_stride * cfg.height;
    fetched.delete();
    refetches = 0;
    watching  = 1'b1;
    tb_top.u_host.submit(job);
    for (int waited = 0; waited < ReplayWait && refetches == 0 && !job.checked; waited++)
      @(posedge tb_top.clk);
    watching = 1'b0;
    if (refetches == 0) begin
      fail($sformatf("%s: no source refetch seen, expected a cap replay", job.describe()));
      tb_top.u_host.wait_job(job);
      return;
    end
    tb_top.u_host.abort(job, AbortRunning);
    tb_top.u_host.wait_job(job);
    expect_close_slices(job);
    for (int n = 0; n < tb_top_model_field(ModelCommitCount); n++) begin
      int mb_addr = tb_top_model_commit(n, 0);
      int kind = tb_top_model_commit(n, 1);
      replayed |= mb_addr == job.mbs && kind == ModelCommitReplayCap;
    end
    if (job.status != StAborted || job.mbs == 0 || !replayed)
      fail($sformatf(
           "%s: %s after %0d MBs, expected ABORTED at an MB that the model replays for the cap",
           job.describe(),
           status_name(
               job.status
           ),
           job.mbs
           ));
    recover(3, "the abort at the cap replay");
  endtask

  task automatic run_close_abort();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, CloseWidth, CloseHeight, LargeRing);
    int cols = mb_count(CloseWidth);
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    abort_inside(1'b0, 1, cols - 1, "inside MB row 0");
    abort_inside(1'b0, cols + 1, 2 * cols - 1, "inside MB row 1");
    abort_inside(1'b1, cols + 1, 2 * cols - 1, "inside MB row 1");
    abort_after_cap();
    tb_top.u_host.close_streams();
  endtask

  // The host holds RING_RDPTR so that the job starts with exactly the room of the start check.
  task automatic hold_room(input int unsigned room);
    tb_stream_cfg c = tb_top.u_host.cfg[0];
    logic [31:0] pointer = tb_top.u_host.advance(
        tb_top.u_host.ring_ptr[0], room, c.ring_size
    ) ^ RingWrapBit;
    tb_top.u_host.hold_ring[0]  = 1'b1;
    tb_top.u_host.ring_rdptr[0] = pointer;
    tb_top.u_host.reg_write(ctx_addr(0, CtxRingRdptr), pointer);
  endtask

  task automatic ring_full(input tb_picture pic, input bit idr, input int unsigned room,
                           input string label, output tb_job job, input int qp = CapQp,
                           input longint unsigned bound = 0);
    hold_room(room);
    job = tb_top.u_host.new_job(0, pic, qp, label);
    job.force_idr = idr;
    job.expect_status = StRingFull;
    tb_top.u_host.submit(job);
    if (bound != 0) wait_close(job, submit_edge, bound, "JOB_SUBMIT write");
    tb_top.u_host.wait_job(job);
    tb_top.u_host.release_ring(0);
    tb_top.u_host.hold_ring[0] = 1'b0;
    if (job.mbs == 0 || job.mbs >= job_mbs(job))
      fail($sformatf(
           "%s: %s after %0d MBs, expected the ring to run out inside the picture",
           job.describe(),
           status_name(
               job.status
           ),
           job.mbs
           ));
    expect_close_slices(job);
  endtask

  task automatic run_close_ring();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, CloseWidth, CloseHeight, LargeRing);
    longint unsigned span;
    tb_job job;
    cfg.slice_cap = MinimumCap;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    lead_in(close_scene(0), close_scene(1), CapQp, 1'b0, span);
    ring_full(noisy_scene(2), 1'b0, PCloseCost + MinimumCap, "P picture with the least room", job);
    recover(3, "a full ring");
    ring_full(close_scene(4), 1'b1, IdrCloseCost + IdrCloseCostPerMb * close_mbs() + MinimumCap,
              "forced IDR picture with the least room", job);
    recover(5, "a full ring");
    tb_top.u_host.close_streams();
  endtask

  // closes under read latency

  function automatic longint unsigned close_bound(input tb_stream_cfg cfg);
    return longint'(CloseCyclesBase + CloseCyclesPerMb * cfg.mb_cols() * cfg.mb_rows());
  endfunction

  function automatic longint unsigned picture_bound(input tb_stream_cfg cfg);
    return longint'(PictureCyclesBase + PictureCyclesPerMb * cfg.mb_cols() * cfg.mb_rows()) +
        close_bound(cfg);
  endfunction

  // The completion must be pushed within bound cycles of the event at cycle from. A hang ends the
  // run, because every later job would wait behind it.
  task automatic wait_close(input tb_job job, input longint unsigned from,
                            input longint unsigned bound, input string event_name);
    longint unsigned deadline = from + bound;
    int reads = int'(tb_top.u_host.u_mem.rd_bursts);
    int writes = int'(tb_top.u_host.u_mem.wr_bursts);
    logic [31:0] status;
    while (job.done_cycle == 0 && tb_top.u_host.cycle <= deadline) @(posedge tb_top.clk);
    if (job.done_cycle == 0) begin
      tb_top.u_host.reg_read(RegStatus, status);
      tb_top.u_host.fatal($sformatf(
                          "%s: no completion %0d cycles after the %s at cycle %0d, at cycle %0d (STATUS %03h, %0d AXI reads and %0d writes meanwhile)",
                          job.describe(),
                          bound,
                          event_name,
                          from,
                          tb_top.u_host.cycle,
                          status[9:0],
                          int'(tb_top.u_host.u_mem.rd_bursts) - reads,
                          int'(tb_top.u_host.u_mem.wr_bursts) - writes
                          ));
    end
    tb_top.u_host.wait_job(job);
    $display("tb_top: %s: completion seen %0d cycles after the %s", job.describe(),
             job.done_cycle - from, event_name);
    if (job.done_cycle > deadline)
      fail($sformatf(
           "%s: completion seen at cycle %0d, %0d cycles after the %s at cycle %0d, expected %0d at most",
           job.describe(),
           job.done_cycle,
           job.done_cycle - from,
           event_name,
           from,
           bound
           ));
  endtask

  task automatic set_cap(input int cap);
    tb_stream_cfg cfg = tb_top.u_host.cfg[0].copy();
    cfg.slice_cap = cap;
    tb_top.u_host.cfg[0] = cfg;
    tb_top.u_host.reg_write(ctx_addr(0, CtxSliceCap), 32'(cap));
  endtask

  // read latency drawn per burst up to a top drawn for the run, writes answered after 2 cycles
  task automatic draw_latency();
    int top = rng.range(ReadLatencyTopLow, ReadLatencyTopHigh);
    tb_top.u_host.u_mem.set_read_latency(ReadLatencyLow, top);
    tb_top.u_host.u_mem.set_b_latency(WriteLatency, WriteLatency);
    $display("tb_top: reads answered after %0d to %0d cycles", ReadLatencyLow, top);
  endtask

  // a textured square over a texture, the square and texture moved together
  function automatic tb_picture detailed(input int shift_x, input int shift_y,
                                         input int width = LatencyWidth,
                                         input int height = LatencyHeight);
    tb_picture pic = new(width, height);
    pic.texture(-shift_x, -shift_y, 5);
    pic.square(24 + shift_x, 6 + shift_y, 20, 1'b1);
    return pic;
  endfunction

  function automatic tb_picture moved(input int noise = MovedNoise, input int width = LatencyWidth,
                                      input int height = LatencyHeight);
    tb_picture pic = detailed(MoveX, MoveY, width, height);
    pic.add_noise(rng, noise);
    return pic;
  endfunction

  // ABORT_STATUS 0 is right only once the job's completion has been pushed, which raises irq
  // after the host has cleared it for the job before
  function automatic void expect_done_before_abort(input tb_job job);
    bit pushed = 1'b0;
    foreach (irq_rises[i]) pushed |= irq_rises[i] > submit_edge && irq_rises[i] <= abort_edge;
    if (job.abort_result == AbortNone && !pushed)
      fail($sformatf(
           "%s: ABORT_STATUS 0 at cycle %0d, but no completion was pushed since its JOB_SUBMIT write",
           job.describe(),
           abort_edge
           ));
  endfunction

  // JOB_ABORT delay cycles after the JOB_SUBMIT write, the service of earlier jobs done
  task automatic abort_after(input tb_picture pic, input int qp, input int delay,
                             input string label, output tb_job job);
    longint unsigned submitted;
    job = tb_top.u_host.new_job(0, pic, qp, label);
    irq_rises.delete();
    tb_top.u_host.submit(job);
    submitted = submit_edge;
    while (tb_top.u_host.cycle < submitted + longint'(delay) - ApbLead) @(posedge tb_top.clk);
    tb_top.u_host.abort_either(job);
    expect_done_before_abort(job);
    $display("tb_top: %s: JOB_ABORT %0d cycles after JOB_SUBMIT, ABORT_STATUS %0d", job.describe(),
             abort_edge - submitted, job.abort_result);
    wait_close(job, abort_edge, close_bound(job.cfg), "JOB_ABORT write");
    expect_close_slices(job);
  endtask

  function automatic void count_outcome(input tb_job job, inout int closed, inout int late);
    if (job.status == StAborted && job.mbs < job_mbs(job)) closed++;
    else late++;
  endfunction

  task automatic run_close_latency();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, LatencyWidth, LatencyHeight, DeepRing);
    int closed = 0;
    int late = 0;
    cfg.mode = 1 << ModeMmapEn;
    tb_top.open_stream(0, cfg);
    draw_latency();
    tb_top.u_host.enable(1'b1);
    for (int round = 0; round < LatencyRounds; round++) begin
      int cap = (round % 2) ? 0 : MinimumCap;
      int qp = rng.range(MovedQpLow, MovedQpHigh);
      tb_job job;
      set_cap(cap);
      encode(detailed(0, 0), DetailQp, 1'b1, $sformatf("round %0d IDR picture", round), job);
      abort_after(moved(), qp, rng.range(AbortDelayLow, AbortDelayHigh), $sformatf(
                  "round %0d P picture under a cap of %0d", round, cap), job);
      count_outcome(job, closed, late);
    end
    tb_top.u_host.close_streams();
    $display("tb_top: %0d of %0d P pictures closed early, %0d complete", closed, LatencyRounds,
             late);
    if (closed == 0) fail("no abort landed inside a P picture, so no close ran under latency");
  endtask

  // One try of RESET_STATE, an IDR and a P picture, with the P picture aborted wanted cycles from
  // the cycle in which irq rises for the IDR picture's completion. The service waits until the
  // abort, so that it does not hold the APB bus in the cycles aimed at.
  task automatic handover_try(input int wanted, inout longint unsigned to_completion,
                              inout int lead, output int offset, output tb_job p);
    tb_stream_cfg cfg = tb_top.u_host.cfg[0];
    string label = $sformatf("P picture aimed %0d cycles from the IDR completion", wanted);
    longint unsigned submitted;
    longint unsigned called;
    longint unsigned target;
    tb_job idr;
    restart();
    irq_rises.delete();
    tb_top.u_host.pause_service();
    idr = tb_top.u_host.new_job(0, detailed(0, 0), HandoverQp, "IDR picture before the abort");
    tb_top.u_host.submit(idr);
    submitted = submit_edge;
    p = tb_top.u_host.new_job(0, detailed(0, 0), HandoverQp, label);
    tb_top.u_host.submit(p);

    target = submitted + to_completion + longint'(wanted);
    while (tb_top.u_host.cycle + longint'(lead) < target) @(posedge tb_top.clk);
    called = tb_top.u_host.cycle;
    tb_top.u_host.abort_either(p);
    lead = int'(abort_edge - called);
    for (int waited = 0; irq_rises.size() == 0 && waited < picture_bound(cfg); waited++)
      @(posedge tb_top.clk);
    if (irq_rises.size() == 0) begin
      tb_top.u_host.fatal($sformatf(
                          "%s: no interrupt %0d cycles after its JOB_SUBMIT write at cycle %0d",
                          idr.describe(),
                          picture_bound(
                              cfg
                          ),
                          submitted
                          ));
      return;
    end

    offset = int'(longint'(abort_edge) - longint'(irq_rises[0]));
    to_completion = irq_rises[0] - submitted;
    $display("tb_top: %s: JOB_ABORT at cycle %0d, %0d from the IDR completion, ABORT_STATUS %0d",
             p.describe(), abort_edge, offset, p.abort_result);
    if (p.abort_result == AbortNone)
      fail($sformatf(
           "%s: ABORT_STATUS 0 at %0d cycles from the IDR completion, expected the job queued or running",
           p.describe(),
           offset
           ));
    tb_top.u_host.resume_service();
    wait_close(p, (abort_edge > irq_rises[0]) ? abort_edge : irq_rises[0], close_bound(cfg),
               "JOB_ABORT write or IDR completion");
    tb_top.u_host.drain();
    expect_close_slices(p);
  endtask

  // A first pair without abort gives the aim of the first try, and every try takes the
  // completion cycle that it saw as the aim of the next. Offsets missed on the first pass get
  // one more pass of up to HandoverExtraTries tries.
  task automatic run_close_handover();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, LatencyWidth, LatencyHeight, LargeRing);
    tb_job job;
    longint unsigned to_completion;
    int lead = ApbLead;
    int got[int];
    int queued = 0;
    int running = 0;
    int tries = 0;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.u_mem.set_read_latency(HandoverLatency, HandoverLatency);
    tb_top.u_host.enable(1'b1);

    restart();
    irq_rises.delete();
    job = tb_top.u_host.new_job(0, detailed(0, 0), HandoverQp, "IDR picture without abort");
    tb_top.u_host.submit(job);
    to_completion = submit_edge;
    job = tb_top.u_host.new_job(0, detailed(0, 0), HandoverQp, "P picture without abort");
    tb_top.u_host.submit(job);
    tb_top.u_host.drain();
    if (irq_rises.size() == 0) begin
      tb_top.u_host.fatal("no interrupt seen for the IDR picture without abort");
      return;
    end
    to_completion = irq_rises[0] - to_completion;
    $display("tb_top: irq rises %0d cycles after the IDR picture's JOB_SUBMIT write",
             to_completion);

    for (int pass = 0; pass < 2; pass++) begin
      for (int wanted = -HandoverReach; wanted <= HandoverReach; wanted++) begin
        int offset;
        if (got.exists(wanted) || tries >= 2 * HandoverReach + 1 + HandoverExtraTries) continue;
        tries++;
        handover_try(wanted, to_completion, lead, offset, job);
        if (offset >= -HandoverReach && offset <= HandoverReach) got[offset] = 1;
        queued += int'(job.abort_result == AbortQueued);
        running += int'(job.abort_result == AbortRunning);
      end
    end
    tb_top.u_host.close_streams();
    $display(
        "tb_top: %0d tries, %0d offsets of %0d reached, %0d aborts in the queue and %0d running",
        tries, got.size(), 2 * HandoverReach + 1, queued, running);
    for (int offset = -HandoverReach; offset <= HandoverReach; offset++)
      if (!got.exists(offset))
        fail($sformatf("no try aborted the P picture %0d cycles from the IDR completion", offset));
    if (running == 0) fail("no abort found the P picture running");
  endtask

  // a stream of its own with rate control, whose bucket asks for a skip-only picture after
  // every P picture
  function automatic tb_stream_cfg skip_cfg();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, LatencyWidth, LatencyHeight, DeepRing);
    cfg.mode = 1 << ModeMmapEn | 1 << ModeRcEn;
    cfg.rc_target = SkipTarget;
    cfg.rc_bucket = SkipBucket;
    cfg.rc_ctrl = SkipHigh;
    return cfg;
  endfunction

  task automatic run_close_ring_latency();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, RingWidth, LatencyHeight, HeldRing);
    int closed = 0;
    int late = 0;
    tb_job job;
    cfg.mode = 1 << ModeMmapEn;
    cfg.slice_cap = MinimumCap;
    tb_top.open_stream(0, cfg);
    draw_latency();
    tb_top.u_host.enable(1'b1);

    // ring closes of P pictures
    for (int round = 0; round < RingRounds; round++) begin
      int qp = rng.range(MovedQpLow, MovedQpHigh);
      int room = rng.range(PCloseCost + MinimumCap, RingRoomTop);
      string label = $sformatf("round %0d P picture with %0d bytes of room", round, room);
      encode(detailed(0, 0, RingWidth), DetailQp, 1'b1, $sformatf("round %0d IDR picture", round),
             job);
      ring_full(moved(RingNoise, RingWidth), 1'b0, room, label, job, qp, picture_bound(cfg));
    end

    // aborts of skip-only pictures
    restart();
    tb_top.open_stream(0, skip_cfg());
    for (int round = 0; round < SkipRounds; round++) begin
      int early = rng.range(SkipAbortLow, SkipAbortEarly);
      int later = rng.range(SkipAbortEarly, SkipAbortHigh);
      encode(detailed(0, 0), DetailQp, 1'b1, $sformatf("round %0d IDR picture", round), job);
      encode(moved(), DetailQp, 1'b0, $sformatf("round %0d P picture that fills the bucket", round),
             job);
      if (!job.state_read || !job.state_seen[StateSkipNext]) begin
        fail($sformatf(
             "%s: STATE.SKIP_NEXT clear, expected a skip-only picture next", job.describe()));
        continue;
      end
      abort_after(detailed(MoveX, MoveY), DetailQp, (round % 2) ? later : early, $sformatf(
                  "round %0d skip-only picture", round), job);
      tb_top.u_host.expect_pic_type(job, PicSkipOnly);
      count_outcome(job, closed, late);
    end
    tb_top.u_host.close_streams();
    $display("tb_top: %0d of %0d skip-only pictures closed early, %0d complete", closed,
             SkipRounds, late);
    if (closed == 0) fail("no abort landed inside a skip-only picture");
  endtask

  task automatic run(input string name, input int run_seed);
    seed = run_seed;
    rng  = new(seed);
    case (name)
      "rows_128": run_rows_128();
      "ring_start_wrap": run_ring_start_wrap();
      "close_abort": run_close_abort();
      "close_ring": run_close_ring();
      "close_latency": run_close_latency();
      "close_handover": run_close_handover();
      "close_ring_latency": run_close_ring_latency();
      default: fail($sformatf("no close case named %s", name));
    endcase
  endtask

  initial begin
    wait (tb_top.case_module == tb_top.ModuleClose);
    run(tb_top.case_name, tb_top.seed);
    tb_top.case_done = 1'b1;
  end

endmodule
