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

  string names[4] = '{"rows_128", "ring_start_wrap", "close_abort", "close_ring"};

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

  // The close starts a slice at the first MB not committed, and in a P picture that slice holds
  // the rest of the picture as one skip run.
  function automatic void expect_close_slices(input tb_job job);
    if (!job.parsed || job.mbs >= close_mbs()) return;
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
                           input string label, output tb_job job);
    hold_room(room);
    job = tb_top.u_host.new_job(0, pic, CapQp, label);
    job.force_idr = idr;
    job.expect_status = StRingFull;
    tb_top.u_host.submit(job);
    tb_top.u_host.wait_job(job);
    tb_top.u_host.release_ring(0);
    tb_top.u_host.hold_ring[0] = 1'b0;
    if (job.mbs == 0 || job.mbs >= close_mbs())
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

  task automatic run(input string name, input int run_seed);
    seed = run_seed;
    rng  = new(seed);
    case (name)
      "rows_128": run_rows_128();
      "ring_start_wrap": run_ring_start_wrap();
      "close_abort": run_close_abort();
      "close_ring": run_close_ring();
      default: fail($sformatf("no close case named %s", name));
    endcase
  endtask

  initial begin
    wait (tb_top.case_module == tb_top.ModuleClose);
    run(tb_top.case_name, tb_top.seed);
    tb_top.case_done = 1'b1;
  end

endmodule
