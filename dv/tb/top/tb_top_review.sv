module tb_top_review;
  import tb_top_pkg::*;

  localparam int unsigned LargeRing = 32'h0001_1000;
  localparam int unsigned DeepRing = 32'h0004_0000;
  localparam int BackpressurePictures = 5;
  localparam int BackpressurePeriod = 300;
  localparam int SweepSteps = 6;
  localparam int SweepFigureMb = 12;
  localparam int MinimumCap = 800;
  localparam int CapPictures = 5;
  localparam int StreamPictures = 3;
  localparam int CplJobs = 12;
  localparam int StatusPolls = 4000;
  localparam int KindPSkip = 0;
  localparam int KindPL0 = 1;
  localparam int KindI16 = 2;
  localparam int KindI4 = 3;
  localparam int KindPcm = 4;
  localparam int PredictedQpMin = 16;
  localparam int StateMmapHist = 4;

  int seed = 1;
  tb_rng rng;
  bit vary_writes = 1'b0;

  // write backpressure changed at random, the same in every simulator
  always @(posedge tb_top.clk) begin
    if (vary_writes && tb_top.u_host.cycle % BackpressurePeriod == 0)
      tb_top.u_host.u_mem.set_write_backpressure(rng.range(0, 70));
  end

  function automatic void fail(input string message);
    tb_top.u_host.fail(message);
  endfunction

  task automatic encode(input int stream, input tb_picture pic, input int qp, input bit force_idr,
                        input string label, output tb_job job);
    tb_top.encode(stream, pic, qp, force_idr, label, job);
  endtask

  // polls STATUS until (STATUS & mask) == value
  task automatic wait_status(input logic [31:0] mask, input logic [31:0] value, input string what);
    logic [31:0] status;
    for (int poll = 0; poll < StatusPolls; poll++) begin
      tb_top.u_host.reg_read(RegStatus, status);
      if ((status & mask) == value) return;
      repeat (16) @(posedge tb_top.clk);
    end
    tb_top.u_host.fatal($sformatf(
                        "%s: STATUS %03h after %0d polls, expected %03h under mask %03h",
                        what,
                        status[9:0],
                        StatusPolls,
                        value,
                        mask
                        ));
  endtask

  // RESET_STATE with nothing of the stream queued, so the next picture is IDR at ring offset 0
  task automatic restart_stream(input int stream);
    tb_top.u_host.close_streams();
    tb_top.u_host.reg_write(ctx_addr(stream, CtxStreamCmd), 32'h1);
    tb_top.u_host.forget_stream(stream);
  endtask

  function automatic bit is_intra(input int kind);
    return kind >= KindI16;
  endfunction

  // DR-1: a 4-MB-wide sequence with S4 held by write backpressure while S1 and S2 run ahead
  task automatic run_backpressure();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 64, 64, LargeRing);
    tb_job job;
    cfg.mode = 1 << ModeMmapEn;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.u_mem.set_read_latency(1, 150);
    tb_top.u_host.u_mem.set_read_gaps(10);
    tb_top.u_host.u_mem.set_ar_backpressure(20);
    tb_top.u_host.u_mem.set_b_latency(1, 60);
    vary_writes = 1'b1;
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < BackpressurePictures; k++)
      encode(0, tb_top.scene(64, 64, k), 22, 1'b0, $sformatf("backpressure picture %0d", k), job);
    vary_writes = 1'b0;
    tb_top.u_host.close_streams();
  endtask

  // DR-4: noise and flare at QP 0 force I_PCM replays and level escapes, QP 51 codes the same
  task automatic run_pcm();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 64, 64, LargeRing);
    tb_stream_cfg capped;
    tb_job jobs[6];
    int escapes14 = 0;
    int escapes15 = 0;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    encode(0, tb_top.u_host.generated("random_noise", 64, 64, 0, seed), 0, 1'b0,
           "noise IDR at QP 0", jobs[0]);
    encode(0, tb_top.u_host.generated("random_noise", 64, 64, 1, seed), 0, 1'b0, "noise P at QP 0",
           jobs[1]);
    capped = cfg.copy();
    capped.slice_cap = MinimumCap;
    tb_top.open_stream(0, capped);
    encode(0, tb_top.u_host.generated("flare", 64, 64, 3, seed), 0, 1'b1,
           "flare IDR at QP 0, cap 800", jobs[2]);
    encode(0, tb_top.u_host.generated("flare", 64, 64, 5, seed), 0, 1'b0,
           "flare P at QP 0, cap 800", jobs[3]);
    encode(0, tb_top.u_host.generated("random_noise", 64, 64, 2, seed), 51, 1'b1,
           "noise IDR at QP 51, cap 800", jobs[4]);
    encode(0, tb_top.u_host.generated("flare", 64, 64, 6, seed), 51, 1'b0,
           "flare P at QP 51, cap 800", jobs[5]);
    tb_top.u_host.close_streams();

    foreach (jobs[k]) begin
      $display(
          "tb_top: %s: %0d I_PCM MBs, %0d PCM and %0d cap replays, level_prefix 14 %0d, 15 %0d",
          jobs[k].label, jobs[k].pcm_mbs, jobs[k].model_pcm_replays, jobs[k].model_cap_replays,
          jobs[k].prefix14, jobs[k].prefix15);
      if (jobs[k].qp == 0) begin
        escapes14 += jobs[k].prefix14;
        escapes15 += jobs[k].prefix15;
      end
    end
    for (int k = 0; k < 2; k++)
      if (jobs[k].pcm_mbs == 0 || jobs[k].model_pcm_replays == 0)
        fail($sformatf(
             "%s: %0d I_PCM MBs in the stream and %0d PCM replays in the model, expected both above 0",
             jobs[k].describe(),
             jobs[k].pcm_mbs,
             jobs[k].model_pcm_replays
             ));
    if (escapes14 == 0 || escapes15 == 0)
      fail($sformatf(
           "QP 0 pictures hold level_prefix 14 %0d times and 15 %0d times, expected both",
           escapes14,
           escapes15
           ));
  endtask

  // a slice cap reached inside an Intra4x4 MB, which starts the next slice
  task automatic run_cap_i4();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 64, 64, LargeRing);
    tb_job jobs[2];
    int intra4 = 0;
    bit seen = 1'b0;
    cfg.slice_cap = MinimumCap;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < 2; k++) begin
      encode(0, tb_top.u_host.generated("flare", 64, 64, 2 + 3 * k, seed), 6, 1'b0, $sformatf(
             "flare %s at QP 6, cap 800", pick(k == 0, "IDR", "P")), jobs[k]);
      if (!jobs[k].parsed) continue;
      foreach (jobs[k].mb_kind[m]) intra4 += int'(jobs[k].mb_kind[m] == KindI4);
      foreach (jobs[k].slice_first[n])
      if (n > 0 && jobs[k].mb_kind[jobs[k].slice_first[n]] == KindI4) seen = 1'b1;
    end
    tb_top.u_host.close_streams();
    if (!seen)
      fail($sformatf(
           "flare at QP 6 with a cap of 800: %0d Intra4x4 MBs, none starts a slice after a cap",
           intra4
           ));
  endtask

  // DR-6 and R-5: the same P picture under caps one byte apart around the point where the cap is
  // reached after the last coded MB of the top row, with eight skipped MBs before the next one
  task automatic run_cap_sweep();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 64, 64, LargeRing);
    tb_job idr;
    tb_job job;
    int reach = 0;
    int first_cap = 0;
    bit split_before = 1'b0;
    bit split_after = 1'b0;
    tb_picture still = new(64, 64);
    tb_picture moved = new(64, 64);
    still.flat(100, 110, 140);
    still.noise_patch(0, 0, 64, 16, 21);
    still.noise_patch(0, 48, 16, 16, 22);
    moved.flat(100, 110, 140);
    moved.noise_patch(0, 0, 64, 16, 31);
    moved.noise_patch(0, 48, 16, 16, 32);
    // the IDR reconstruction of the flat MBs under the noise is not exact, so they need a larger
    // offset to stay still and be skipped
    cfg.pre_still_offset = 1024;
    tb_top.u_host.enable(1'b1);
    for (int step = -1; step < SweepSteps; step++) begin
      tb_stream_cfg capped = cfg.copy();
      capped.slice_cap = (step < 0) ? 0 : first_cap + step;
      tb_top.open_stream(0, cfg);
      encode(0, still, 30, 1'b0, "cap sweep IDR", idr);
      tb_top.open_stream(0, capped);
      encode(0, moved, 10, 1'b0, $sformatf("cap sweep P, cap %0d", capped.slice_cap), job);
      restart_stream(0);
      if (!job.parsed) return;
      if (step < 0) begin
        reach = job.mb_nal_end[3];
        first_cap = reach - 1;
        $display("tb_top: cap sweep: %0d bytes up to MB 3, caps %0d to %0d", reach, first_cap,
                 first_cap + SweepSteps - 1);
        if (first_cap < MinimumCap) begin
          fail($sformatf(
               "cap sweep: the slice holds %0d bytes up to MB 3, expected at least %0d",
               reach,
               MinimumCap + 1
               ));
          return;
        end
        continue;
      end
      if (3 inside {job.slice_first}) split_before = 1'b1;
      else if (SweepFigureMb inside {job.slice_first}) split_after = 1'b1;
    end
    if (!split_before || !split_after)
      fail($sformatf(
           "cap sweep %0d to %0d: a slice closed before MB 3 %0s, after MB 3 with the skip run %0s, expected both",
           first_cap,
           first_cap + SweepSteps - 1,
           pick(
               split_before, "seen", "never seen"
           ),
           pick(
               split_after, "seen", "never seen"
           )
           ));
  endtask

  // DR-3: capped slices with replays at 1-cycle and at long reads give the same statistics
  task automatic run_cap_latency();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 64, 64, LargeRing);
    tb_job jobs[2][CapPictures];
    logic [31:0] irq_status;
    int replays = 0;
    int wakes = 0;
    cfg.slice_cap = MinimumCap;
    cfg.mode = 1 << ModeMmapEn;
    cfg.pre_gain = 32'h0000_3020;
    cfg.pre_motion_offset = 512;
    cfg.wake_threshold = 2;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    for (int pass = 0; pass < 2; pass++) begin
      tb_rng noise = new(seed);
      if (pass == 1) begin
        restart_stream(0);
        tb_top.u_host.u_mem.set_read_latency(100, 150);
        tb_top.u_host.u_mem.set_read_gaps(10);
        tb_top.u_host.u_mem.set_write_backpressure(20);
        tb_top.u_host.u_mem.set_b_latency(1, 40);
      end
      for (int k = 0; k < CapPictures; k++) begin
        tb_picture pic = new(64, 64);
        pic.texture(0, 0, 11);
        if (k >= 2) pic.square(12 * (k - 2), 16, 36, 1'b1);
        pic.add_noise(noise, 8);
        encode(0, pic, 20, 1'b0, $sformatf("pass %0d capped picture %0d", pass, k), jobs[pass][k]);
      end
      tb_top.u_host.reg_read(RegIrqStatus, irq_status);
      tb_top.u_host.reg_write(RegIrqStatus, 32'(1) << IrqWakeMain);
      wakes = 0;
      for (int k = 0; k < CapPictures; k++) wakes += int'(jobs[pass][k].wake);
      if (irq_status[IrqWakeMain] != (wakes != 0))
        fail($sformatf(
             "pass %0d: IRQ_STATUS.WAKE_MAIN %0b after %0d wake events",
             pass,
             irq_status[IrqWakeMain],
             wakes
             ));
    end
    tb_top.u_host.close_streams();

    for (int k = 0; k < CapPictures; k++) begin
      tb_job a = jobs[0][k];
      tb_job b = jobs[1][k];
      if (k > 0) replays += a.model_cap_replays;
      // the IDR picture without a reference writes no map, which holds other bytes in each pass
      if (!tb_top.same_bytes(
              a.stream_bytes, b.stream_bytes
          ) || (k > 0 && !tb_top.same_bytes(
              a.mmap, b.mmap
          )) || a.floor_seen !== b.floor_seen || a.wake != b.wake)
        fail($sformatf(
             "capped picture %0d: %0d and %0d bytes, NOISE_FLOOR %0d and %0d, WAKE %0b and %0b at 1-cycle and long reads; bytes or motion map differ",
             k,
             a.bytes,
             b.bytes,
             a.floor_seen,
             b.floor_seen,
             a.wake,
             b.wake
             ));
    end
    if (replays == 0) fail("capped P pictures: no cap replay in the model, expected some");
  endtask

  // DR-7: the preview size, stride and buffers change between jobs, and each change codes IDR.
  // That IDR picture is not analysed, so it writes no map, returns FLOOR_MAX as the noise floor
  // and clears MMAP_HIST.
  task automatic run_geometry();
    tb_stream_cfg cfg = tb_top.stream_cfg(1, 64, 32, LargeRing);
    tb_job job;
    string changes[4] = '{"", "size 64x64", "buffers moved", "stride 96"};
    cfg.mode = 1 << ModeMmapEn;
    tb_top.u_host.enable(1'b1);
    for (int change = 0; change < 4; change++) begin
      if (change == 1) begin
        tb_top.u_host.u_out.split_stream(1);
        cfg = cfg.copy();
        cfg.height = 64;
      end else if (change == 2) begin
        cfg = cfg.copy();
        cfg.recon_base[0] += 32'h0008_0000;
        cfg.recon_base[1] += 32'h0008_0000;
      end else if (change == 3) begin
        cfg = cfg.copy();
        cfg.recon_stride = 96;
      end
      tb_top.open_stream(1, cfg);
      for (int k = 0; k < 2; k++) begin
        encode(1, tb_top.scene(cfg.width, cfg.height, k + 2 * change), 28, 1'b0, $sformatf(
               "preview %s picture %0d", pick(change == 0, "first", changes[change]), k), job);
        if (change > 0 && k == 0 && job.pic_type != PicIdr)
          fail($sformatf(
               "%s: %s after the %s, expected IDR",
               job.describe(),
               pic_type_name(
                   job.pic_type
               ),
               changes[change]
               ));
        if (k == 0 && (!job.floor_read || job.floor_seen !== (cfg.pre_floor >> 16) ||
                       job.state_seen[StateMmapHist] !== 1'b0))
          fail($sformatf(
               "%s: NOISE_FLOOR %0d and STATE.MMAP_HIST %0b, expected FLOOR_MAX %0d and 0",
               job.describe(),
               job.floor_seen,
               job.state_seen[StateMmapHist],
               cfg.pre_floor >> 16
               ));
      end
    end
    tb_top.u_host.close_streams();
  endtask

  // DR-2: intra MBs above skipped MBs, once with smooth and once with noisy new content
  task automatic run_intra_above();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 64, 64, LargeRing);
    tb_job job;
    tb_picture base = new(64, 64);
    bit seen = 1'b0;
    base.texture(0, 0, 3);
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    encode(0, base, 26, 1'b0, "textured IDR", job);
    for (int k = 0; k < 2; k++) begin
      tb_picture pic = base.copy();
      tb_picture top = new(64, 64);
      if (k == 0) top.gradient(0, 0);
      else top.noise_fill(rng);
      for (int i = 0; i < 64 * 32; i++) pic.luma[i] = top.luma[i];
      for (int i = 0; i < 64 * 16; i++) pic.chroma[i] = top.chroma[i];
      encode(0, pic, 26, 1'b0, pick(
             k == 0, "P with a smooth new top half", "P with a noisy new top half"), job);
      if (!job.parsed) continue;
      for (int x = 0; x < 4; x++) begin
        int above = job.mb_kind[4+x];
        int below = job.mb_kind[8+x];
        if (is_intra(above) && below inside {KindPSkip, KindPL0}) seen = 1'b1;
      end
    end
    tb_top.u_host.close_streams();
    if (!seen) fail("no intra MB in MB row 1 above a P_Skip or inter MB in row 2");
  endtask

  // DR-5: main and preview jobs interleaved give each stream its own solo results, and a main
  // job aborted in the queue changes nothing; with rate control each stream steps its own QP
  task automatic run_streams(input bit rate_control);
    tb_stream_cfg main_cfg = tb_top.stream_cfg(0, 64, 64, LargeRing);
    tb_stream_cfg preview_cfg = tb_top.stream_cfg(1, 64, 32, LargeRing);
    tb_picture pictures[2][StreamPictures];
    tb_job solo[2][StreamPictures];
    tb_job mixed[2][StreamPictures];
    tb_job dropped;
    tb_rng noise = new(seed);
    int qp[2] = '{24, 36};
    main_cfg.mode = 1 << ModeMmapEn;
    preview_cfg.mode = 1 << ModeMmapEn;
    if (rate_control) begin
      main_cfg.mode |= 1 << ModeRcEn;
      preview_cfg.mode |= 1 << ModeRcEn;
      main_cfg.rc_target = 500;
      preview_cfg.rc_target = 100;
      main_cfg.qp_min = 10;
      preview_cfg.qp_min = 20;
      main_cfg.qp_max = 40;
      preview_cfg.qp_max = 48;
      main_cfg.row_step = 2;
      preview_cfg.row_step = 3;
      main_cfg.rc_bucket = 1_000_000;
      preview_cfg.rc_bucket = 1_000_000;
      main_cfg.rc_ctrl = 32'd1500 << 16 | 32'd100;
      preview_cfg.rc_ctrl = 32'd800 << 16 | 32'd100;
      // still detection off in the preview, whose faint texture is otherwise mostly
      // still, and a mostly still reference never lowers the picture QP
      preview_cfg.pre_gain = preview_cfg.pre_gain & 32'hFF00;
      preview_cfg.pre_still_offset = 0;
    end
    for (int k = 0; k < StreamPictures; k++) begin
      pictures[0][k] = tb_top.scene(64, 64, k);
      pictures[1][k] = new(64, 32);
      pictures[1][k].texture(3 * k, 0, 5);
      pictures[1][k].add_noise(noise, 6);
    end
    tb_top.open_stream(0, main_cfg);
    tb_top.open_stream(1, preview_cfg);
    tb_top.u_host.enable(1'b1);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < StreamPictures; k++)
        encode(s, pictures[s][k], qp[s], 1'b0, $sformatf(
               "solo %s picture %0d", pick(s, "preview", "main"), k), solo[s][k]);
    restart_stream(0);
    restart_stream(1);

    // four queued with ENABLE clear, a main job aborted among them
    tb_top.u_host.enable(1'b0);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < StreamPictures; k++)
        mixed[s][k] = tb_top.u_host.new_job(
            s,
            pictures[s][k],
            qp[s],
            $sformatf(
                "interleaved %s picture %0d", pick(s, "preview", "main"), k)
        );
    // QP 0 for the coverage of jobs that end without a picture
    dropped = tb_top.u_host.new_job(0, tb_top.scene(64, 64, 7), 0, "main job aborted in the queue");
    tb_top.u_host.submit(mixed[0][0]);
    tb_top.u_host.submit(mixed[1][0]);
    tb_top.u_host.submit(mixed[0][1]);
    tb_top.u_host.submit(dropped);
    tb_top.u_host.abort(dropped, AbortQueued);
    tb_top.u_host.enable(1'b1);
    wait_status(32'(1) << StatusQueueFull, 0, "room after the first hand-over");
    tb_top.u_host.submit(mixed[1][1]);
    tb_top.u_host.wait_job(mixed[0][0]);
    wait_status(32'(1) << StatusQueueFull, 0, "room for main picture 2");
    tb_top.u_host.submit(mixed[0][2]);
    wait_status(32'(1) << StatusQueueFull, 0, "room for preview picture 2");
    tb_top.u_host.submit(mixed[1][2]);
    tb_top.u_host.drain();
    tb_top.u_host.close_streams();

    for (int s = 0; s < 2; s++) begin
      int stepped = 0;
      for (int k = 0; k < StreamPictures; k++) begin
        tb_job a = solo[s][k];
        tb_job b = mixed[s][k];
        if (a.state_read) begin
          $display("tb_top: %s: QP %0d", a.describe(), state_qp(a.state_seen));
          stepped += int'(state_qp(a.state_seen) != a.qp);
        end
        // the IDR picture without a reference writes no map, which holds other bytes in each run
        if (!tb_top.same_bytes(
                a.stream_bytes, b.stream_bytes
            ) || (k > 0 && !tb_top.same_bytes(
                a.mmap, b.mmap
            )) || a.pic_type != b.pic_type)
          fail($sformatf(
               "%s: %s of %0d bytes interleaved, %s of %0d bytes solo; bytes or motion map differ",
               b.describe(),
               pic_type_name(
                   b.pic_type
               ),
               b.bytes,
               pic_type_name(
                   a.pic_type
               ),
               a.bytes
               ));
        if (a.state_read && b.state_read &&
            (a.state_seen !== b.state_seen || a.floor_seen !== b.floor_seen))
          fail($sformatf(
               "%s: STATE %08h NOISE_FLOOR %0d interleaved, STATE %08h NOISE_FLOOR %0d solo",
               b.describe(),
               b.state_seen,
               b.floor_seen,
               a.state_seen,
               a.floor_seen
               ));
      end
      if (rate_control && stepped == 0)
        fail($sformatf(
             "%s stream: rate control kept the job QP in every picture", pick(s, "preview", "main")
             ));
    end
  endtask

  // DR-8 and R-3: one failed ring burst is retried, a burst that fails twice drops the picture
  task automatic run_ring_error();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 64, 64, LargeRing);
    tb_job job;
    logic [31:0] info;
    logic [31:0] address;
    logic [31:0] wrptr;
    logic [31:0] target;
    int unsigned errors;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    encode(0, tb_top.scene(64, 64, 0), 20, 1'b0, "picture before the ring errors", job);

    // once: the retry succeeds and the picture is published whole
    target = cfg.ring_base + 32'((tb_top.u_host.ring_ptr[0] & RingOffsetMask) + 48) & ~32'hF;
    errors = tb_top.u_host.u_mem.wr_errors;
    tb_top.u_host.u_mem.add_error(1'b1, target, target + 15, RespSlverr, 1'b0);
    encode(0, tb_top.scene(64, 64, 1), 20, 1'b0, "picture with one failed ring burst", job);
    tb_top.u_host.reg_read(RegBusErrAddr, address);
    tb_top.u_host.reg_read(RegBusErrInfo, info);
    if (tb_top.u_host.u_mem.wr_errors != errors + 1)
      fail($sformatf(
           "%s: %0d ring writes answered with SLVERR, expected 1 (error at %08h)",
           job.describe(),
           tb_top.u_host.u_mem.wr_errors - errors,
           target
           ));
    if (info !== (32'h8000_0000 | 32'(1) << BusErrIsWrite | 32'(1) << BusErrClientLsb |
                  32'(RespSlverr)) || address > target || address < cfg.ring_base)
      fail($sformatf(
           "BUS_ERR_ADDR %08h BUS_ERR_INFO %08h, expected a ring write SLVERR of a burst over %08h",
           address,
           info,
           target
           ));
    tb_top.u_host.reg_write(RegIrqStatus, 32'(1) << IrqBusError);

    // twice: RING_ERROR, the pointer stays, and the next picture is IDR
    target = cfg.ring_base + 32'((tb_top.u_host.ring_ptr[0] & RingOffsetMask) + 32) & ~32'hF;
    tb_top.u_host.u_mem.add_error(1'b1, target, target + 15, RespSlverr, 1'b1);
    job = tb_top.u_host.new_job(0, tb_top.scene(64, 64, 2), 20,
                                "picture whose ring burst fails twice");
    job.expect_status = StRingError;
    tb_top.u_host.submit(job);
    tb_top.u_host.wait_job(job);
    tb_top.u_host.u_mem.clear_errors();
    tb_top.u_host.reg_read(ctx_addr(0, CtxRingWrptr), wrptr);
    if (wrptr !== job.ring_before)
      fail($sformatf(
           "%s: RING_WRPTR %08h, expected %08h kept", job.describe(), wrptr, job.ring_before));
    tb_top.u_host.reg_read(RegBusErrInfo, info);
    if (!info[BusErrValid] || !info[BusErrIsWrite])
      fail($sformatf("%s: BUS_ERR_INFO %08h, expected a write error", job.describe(), info));
    tb_top.u_host.reg_write(RegIrqStatus, 32'(1) << IrqBusError);
    encode(0, tb_top.scene(64, 64, 3), 20, 1'b0, "picture after the dropped one", job);
    if (job.pic_type != PicIdr)
      fail($sformatf(
           "%s: %s, expected IDR after RING_ERROR", job.describe(), pic_type_name(job.pic_type)));
    encode(0, tb_top.scene(64, 64, 4), 20, 1'b0, "P picture after the IDR", job);
    tb_top.u_host.close_streams();
  endtask

  // DR-9: completions pile up to a full FIFO, then queued jobs are aborted behind it
  task automatic run_cpl_full();
    tb_stream_cfg cfg = tb_top.stream_cfg(1, 64, 32, DeepRing);
    tb_job jobs[CplJobs];
    logic [31:0] status;
    tb_top.open_stream(1, cfg);
    for (int k = 0; k < CplJobs; k++)
      jobs[k] = tb_top.u_host.new_job(1, tb_top.scene(64, 32, k), 30,
                                      $sformatf("preview picture %0d", k));
    tb_top.u_host.enable(1'b1);
    tb_top.u_host.pause_service();
    for (int k = 0; k < CplDepth; k++) begin
      wait_status(32'(1) << StatusQueueFull, 0, $sformatf("room for job %0d", k));
      tb_top.u_host.submit(jobs[k]);
    end
    wait_status(32'hF << StatusCplCountLsb, 32'(CplDepth) << StatusCplCountLsb,
                "eight completions waiting");
    for (int k = CplDepth; k < CplJobs; k++) begin
      wait_status(32'(1) << StatusQueueFull, 0, $sformatf("room for job %0d", k));
      tb_top.u_host.submit(jobs[k]);
    end
    repeat (2000) @(posedge tb_top.clk);

    // the last jobs are still queued behind the full FIFO
    tb_top.u_host.reg_read(RegStatus, status);
    if (status[7:4] != CplDepth)
      fail($sformatf("STATUS %03h before the aborts, expected CPL_COUNT 8", status[9:0]));
    if (status[3:1] == 0)
      fail($sformatf("STATUS %03h: no job queued behind the full FIFO", status[9:0]));
    for (int k = 0; k < 2 && k < int'(status[3:1]); k++)
      tb_top.u_host.abort(jobs[CplJobs-1-k], AbortQueued);
    tb_top.u_host.expect_reg(RegStatus, 32'hF << StatusCplCountLsb,
                             32'(CplDepth) << StatusCplCountLsb, "CPL_COUNT after the aborts");
    repeat (20000) @(posedge tb_top.clk);
    tb_top.u_host.expect_reg(RegStatus, 32'hF << StatusCplCountLsb,
                             32'(CplDepth) << StatusCplCountLsb,
                             "CPL_COUNT while the FIFO is full");
    for (int k = 0; k < CplJobs; k++) jobs[k].late_pop = 1'b1;
    tb_top.u_host.resume_service();
    tb_top.u_host.drain();
    tb_top.u_host.expect_reg(RegStatus, '1, '0, "STATUS after every job retired");
    tb_top.u_host.close_streams();
  endtask

  // DR-10 and R-2: the host stops reading the ring, an IDR and a P picture run out of room, and
  // a queued job finds none at its start
  task automatic run_ring_full();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 64, 64, 4096);
    tb_job job;
    tb_job next;
    cfg.slice_cap = MinimumCap;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.hold_ring[0] = 1'b1;
    tb_top.u_host.enable(1'b1);
    encode(0, tb_top.scene(64, 64, 0), 12, 1'b0, "IDR picture left in the ring", job);

    job = tb_top.u_host.new_job(
        0,
        tb_top.u_host.generated(
            "random_noise", 64, 64, 0, seed
        ),
        0,
        "noise IDR at QP 0 with the ring not read"
    );
    job.force_idr = 1'b1;
    job.expect_status = StRingFull;
    tb_top.u_host.submit(job);
    tb_top.u_host.wait_job(job);
    tb_top.u_host.release_ring(0);
    encode(0, tb_top.scene(64, 64, 1), 24, 1'b0, "picture after the full ring", job);

    // the first job fills the ring, the second is IDR and has no room for its closing cost
    job = tb_top.u_host.new_job(
        0,
        tb_top.u_host.generated(
            "random_noise", 64, 64, 1, seed
        ),
        0,
        "noise P at QP 0 with the ring not read"
    );
    job.expect_status = StRingFull;
    // QP 51 for the coverage of jobs that end without a picture
    next = tb_top.u_host.new_job(0, tb_top.scene(64, 64, 2), 51, "job queued behind it");
    next.expect_status = StRingNoRoom;
    tb_top.u_host.submit(job);
    tb_top.u_host.submit(next);
    tb_top.u_host.wait_job(next);
    tb_top.u_host.release_ring(0);
    tb_top.u_host.hold_ring[0] = 1'b0;
    encode(0, tb_top.scene(64, 64, 3), 24, 1'b0, "picture after the ring was read", job);
    if (job.pic_type != PicIdr)
      fail($sformatf("%s: %s, expected IDR", job.describe(), pic_type_name(job.pic_type)));
    tb_top.u_host.close_streams();
  endtask

  // DR-10: an abort a few MBs into an IDR picture closes it with I16x16 fillers in capped slices
  task automatic run_abort_idr();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 128, 64, LargeRing);
    tb_job job;
    cfg.slice_cap = MinimumCap;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    encode(0, tb_top.scene(128, 64, 0), 26, 1'b0, "picture before the abort", job);
    job = tb_top.u_host.new_job(
        0,
        tb_top.u_host.generated(
            "random_noise", 128, 64, 0, seed
        ),
        0,
        "noise IDR at QP 0 aborted near its start"
    );
    job.force_idr = 1'b1;
    tb_top.u_host.submit(job);
    tb_top.u_host.wait_busy(job, 4000);
    repeat (rng.range(200, 1500)) @(posedge tb_top.clk);
    tb_top.u_host.abort(job, AbortRunning);
    tb_top.u_host.wait_job(job);
    if (job.status == StAborted && job.fillers < 16)
      fail($sformatf(
           "%s: %0d fillers, expected the abort near the start of the picture",
           job.describe(),
           job.fillers
           ));
    encode(0, tb_top.scene(128, 64, 1), 26, 1'b0, "picture after the abort", job);
    if (job.pic_type != PicIdr)
      fail($sformatf(
           "%s: %s, expected IDR after the abort", job.describe(), pic_type_name(job.pic_type)));
    tb_top.u_host.close_streams();
  endtask

  // R-4: rate control raises the row QP after a costly top row, the still rows below keep the QP
  // of the last coded MB as skipped MBs, and the bottom row, a step lower, has MBs over 3,200 bits
  // that become I_PCM under them. With the skipped MB at QP 16 or more, an I_PCM MB deblocked with
  // the predicted QP instead of 0 would filter an edge that the decoder leaves.
  task automatic run_pcm_skip();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 128, 176, LargeRing);
    tb_job jobs[2];
    int cols = cfg.mb_cols();
    int seen = 0;
    cfg.mode = 1 << ModeRcEn;
    cfg.rc_target = 6000;
    cfg.rc_bucket = 1_000_000;
    cfg.rc_ctrl = 32'hFFFF << 16 | 32'd100;
    cfg.row_step = 7;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    encode(0, tb_top.u_host.generated("pcm_skip", 128, 176, 0, seed), 22, 1'b0,
           "bright still IDR at QP 22", jobs[0]);
    encode(0, tb_top.u_host.generated("pcm_skip", 128, 176, 1, seed), 24, 1'b0,
           "P with noise in the top and bottom rows under rate control", jobs[1]);
    tb_top.u_host.close_streams();
    if (!jobs[1].parsed) return;
    for (int m = cols; m < jobs[1].mb_kind.size(); m++) begin
      if (jobs[1].mb_kind[m] != KindPcm || jobs[1].mb_kind[m-cols] != KindPSkip) continue;
      $display("tb_top: I_PCM MB %0d at row QP %0d below a P_Skip MB at QP %0d", m,
               jobs[1].model_qp[m], jobs[1].mb_qp[m-cols]);
      seen += int'(jobs[1].mb_qp[m-cols] >= PredictedQpMin &&
                   jobs[1].mb_qp[m-cols] != jobs[1].model_qp[m]);
    end
    if (seen == 0)
      fail($sformatf(
           "%s: no I_PCM MB below a P_Skip MB at QP %0d or more and other than its row QP (%0d PCM replays in the model)",
           jobs[1].describe(),
           PredictedQpMin,
           jobs[1].model_pcm_replays
           ));
  endtask

  task automatic run(input string name, input int run_seed);
    seed = run_seed;
    rng  = new(seed);
    case (name)
      "backpressure": run_backpressure();
      "pcm": run_pcm();
      "cap_i4": run_cap_i4();
      "cap_sweep": run_cap_sweep();
      "cap_latency": run_cap_latency();
      "geometry": run_geometry();
      "intra_above": run_intra_above();
      "streams": run_streams(1'b0);
      "streams_rc": run_streams(1'b1);
      "ring_error": run_ring_error();
      "cpl_full": run_cpl_full();
      "ring_full": run_ring_full();
      "abort_idr": run_abort_idr();
      "pcm_skip": run_pcm_skip();
      default: fail($sformatf("no review case named %s", name));
    endcase
  endtask

  initial begin
    wait (tb_top.case_module == tb_top.ModuleReview);
    run(tb_top.case_name, tb_top.seed);
    tb_top.case_done = 1'b1;
  end

endmodule
