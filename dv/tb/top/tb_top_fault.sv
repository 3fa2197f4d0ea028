module tb_top_fault;
  import tb_top_pkg::*;

  localparam int FirstIndex = 60;
  localparam int unsigned LargeRing = 32'h0001_1000;
  localparam int unsigned DeepRing = 32'h0004_0000;
  localparam int ReadSource = 0;
  localparam int ReadReference = 1;
  localparam int WriteRecon = 0;
  localparam int WriteRing = 1;
  localparam int WriteMmap = 2;
  localparam int MaxBurstBytes = 256;
  localparam int CapMbs = 4;
  localparam int CapFigureMb = 12;
  localparam int CapDistances = 5;
  localparam int AbortTries = 16;
  localparam int RatePictures = 10;
  localparam int ModelFlagCommitted = 1;
  localparam int ModelFlagAnalysed = 32;

  string names[11] = '{
      "recon_write_error",
      "mmap_write_error",
      "ring_write_error",
      "ref_read_error",
      "src_read_error_idr",
      "abort_cap",
      "fault_rc",
      "ring_error_rc",
      "read_error_edges",
      "abort_read_error",
      "read_error_replay"
  };

  int seed = 1;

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

  task automatic encode(input tb_picture pic, input int qp, input string label, output tb_job job);
    tb_top.encode(0, pic, qp, 1'b0, label, job);
  endtask

  // the job runs alone with its faults, which are cleared when it completes
  task automatic run_faulty(input tb_job job, input int status);
    job.expect_status = status;
    tb_top.u_host.submit(job);
    tb_top.u_host.wait_job(job);
    tb_top.u_host.u_mem.clear_errors();
  endtask

  // the stream opened and its first picture coded without a fault
  task automatic open_clean(input tb_stream_cfg cfg, input int qp, output tb_job job);
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    encode(tb_top.scene(cfg.width, cfg.height, 0), qp, "picture before the fault", job);
  endtask

  function automatic tb_job scene_job(input tb_stream_cfg cfg, input int index, input int qp,
                                      input string label);
    return tb_top.u_host.new_job(0, tb_top.scene(cfg.width, cfg.height, index), qp, label);
  endfunction

  function automatic tb_stream_cfg rc_cfg(input int width, input int height,
                                          input int unsigned ring, input int target);
    tb_stream_cfg cfg = tb_top.stream_cfg(0, width, height, ring);
    cfg.mode = 1 << ModeMmapEn | 1 << ModeRcEn;
    cfg.rc_target = target;
    cfg.qp_min = 10;
    cfg.qp_max = 44;
    cfg.row_step = 2;
    cfg.rc_bucket = 1_000_000;
    cfg.rc_ctrl = 32'd1500 << 16 | 32'd100;
    return cfg;
  endfunction

  // the ring burst two beats past the write pointer fails
  task automatic fail_ring_burst(input tb_stream_cfg cfg, input bit persistent,
                                 output int unsigned target);
    target = cfg.ring_base + ((tb_top.u_host.ring_ptr[0] & RingOffsetMask) + 32) & ~32'hF;
    tb_top.u_host.u_mem.add_error(1'b1, target, target + 15, RespSlverr, persistent);
  endtask

  function automatic void expect_fillers(input tb_job job, input int fillers);
    if (job.fillers != fillers)
      fail($sformatf("%s: CPL_FILLERS %0d, expected %0d", job.describe(), job.fillers, fillers));
  endfunction

  // the first error is captured with the burst that holds it, and BUS_ERROR clears the capture
  task automatic check_capture(input tb_job job, input bit is_write, input int client,
                               input int unsigned lo, input int unsigned hi);
    logic [31:0] address;
    logic [31:0] info;
    logic [31:0] expected = 32'h8000_0000 | 32'(is_write) << BusErrIsWrite |
        32'(client) << BusErrClientLsb | 32'(RespSlverr);
    tb_top.u_host.expect_reg(RegIrqStatus, 32'(1) << IrqBusError, 32'(1) << IrqBusError, $sformatf(
                             "IRQ_STATUS.BUS_ERROR after %s", job.label));
    tb_top.u_host.reg_read(RegBusErrAddr, address);
    tb_top.u_host.reg_read(RegBusErrInfo, info);
    if (info !== expected || address[3:0] != 0 || address > hi || address + MaxBurstBytes <= lo)
      fail($sformatf(
           "%s: BUS_ERR_ADDR %08h BUS_ERR_INFO %08h, expected %08h and a burst over %08h..%08h",
           job.describe(),
           address,
           info,
           expected,
           lo,
           hi
           ));
    tb_top.u_host.reg_write(RegIrqStatus, 32'(1) << IrqBusError);
    tb_top.u_host.expect_reg(RegBusErrInfo, '1, '0, "BUS_ERR_INFO after clearing BUS_ERROR");
  endtask

  // a persistent write error on rows of the reconstruction buffer that the next picture writes
  task automatic fail_recon_rows(input tb_stream_cfg cfg, input int first, input int count,
                                 output int unsigned lo, output int unsigned hi);
    int buffer = tb_top.u_host.ref_valid[0] ? 1 - tb_top.u_host.ref_buf[0] : 0;
    lo = cfg.recon_base[buffer] + 32'(first) * cfg.recon_stride;
    hi = lo + 32'(count) * cfg.recon_stride - 1;
    tb_top.u_host.u_mem.add_error(1'b1, lo, hi, RespSlverr, 1'b1);
  endtask

  // the picture after a fault, and the one after that
  task automatic recover(input tb_stream_cfg cfg, input int first, input int qp,
                         input int fault_type);
    tb_job job;
    encode(tb_top.scene(cfg.width, cfg.height, first), qp, "picture after the fault", job);
    tb_top.u_host.expect_pic_type(job, fault_type);
    encode(tb_top.scene(cfg.width, cfg.height, first + 1), qp, "second picture after the fault",
           job);
    tb_top.u_host.expect_pic_type(job, PicP);
  endtask

  // reconstruction writes fail in the middle of a P picture, luma and then chroma
  task automatic run_recon_write_error();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 64, 64, LargeRing);
    tb_job job;
    string label;
    int unsigned lo;
    int unsigned hi;
    cfg.mode = 1 << ModeMmapEn;
    open_clean(cfg, 26, job);
    for (int plane = 0; plane < 2; plane++) begin
      label = $sformatf("P picture with a failed %s write of the reconstruction",
                        pick(plane, "chroma", "luma"));
      job = scene_job(cfg, 1 + 3 * plane, 26, label);
      fail_recon_rows(cfg, plane ? 64 + 12 : 28, 4, lo, hi);
      run_faulty(job, StWriteError);
      tb_top.u_host.expect_pic_type(job, PicP);
      check_capture(job, 1'b1, WriteRecon, lo, hi);
      if (!job.recon_write_failed)
        fail($sformatf("%s: no reconstruction burst failed", job.describe()));
      recover(cfg, 2 + 3 * plane, 26, PicIdr);
    end
    tb_top.u_host.close_streams();
  endtask

  // the motion map beat of MB row 1 fails
  task automatic run_mmap_write_error();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 64, 64, LargeRing);
    tb_job job;
    int unsigned lo;
    cfg.mode = 1 << ModeMmapEn;
    open_clean(cfg, 26, job);
    job = scene_job(cfg, 1, 26, "P picture with a failed motion map write");
    lo  = cfg.mmap_base + cfg.mmap_stride();
    tb_top.u_host.u_mem.add_error(1'b1, lo, lo + 15, RespSlverr, 1'b1);
    run_faulty(job, StWriteError);
    tb_top.u_host.expect_pic_type(job, PicP);
    check_capture(job, 1'b1, WriteMmap, lo, lo + 15);
    if (!job.mmap_write_failed) fail($sformatf("%s: no motion map burst failed", job.describe()));
    recover(cfg, 2, 26, PicIdr);
    tb_top.u_host.close_streams();
  endtask

  // a ring burst early in a large P picture fails once and is retried, then fails twice
  task automatic run_ring_write_error();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 176, 144, DeepRing);
    tb_job job;
    string label;
    int unsigned target;
    cfg.mode = 1 << ModeMmapEn;
    open_clean(cfg, 20, job);
    for (int twice = 0; twice < 2; twice++) begin
      label = $sformatf("P picture whose ring burst fails %s", pick(twice, "twice", "once"));
      job   = scene_job(cfg, 1 + 3 * twice, 20, label);
      fail_ring_burst(cfg, twice[0], target);
      run_faulty(job, twice ? StRingError : StOk);
      tb_top.u_host.expect_pic_type(job, PicP);
      check_capture(job, 1'b1, WriteRing, target, target + 15);
      if (twice && job.mbs >= cfg.mb_cols() * cfg.mb_rows())
        fail($sformatf(
             "%s: CPL_MBS %0d, expected the ring error before the last MB", job.describe(), job.mbs
             ));
      recover(cfg, 2 + 3 * twice, 20, twice ? PicIdr : PicP);
    end
    tb_top.u_host.close_streams();
  endtask

  // the model leaves exactly MB rows first to last of an analysed picture out of pre-analysis
  function automatic void expect_analysed(input tb_job job, input int first, input int last);
    int cols = job.cfg.mb_cols();
    foreach (job.model_flags[mb]) begin
      bit outside = mb / cols < first || mb / cols > last;
      if ((job.model_flags[mb] & ModelFlagCommitted) != 0 &&
          ((job.model_flags[mb] & ModelFlagAnalysed) != 0) != outside) begin
        fail($sformatf(
             "%s: the model %s MB %0d, expected MB rows %0d to %0d alone left out of pre-analysis",
             job.describe(),
             pick(
                 outside, "leaves out", "analyses"
             ),
             mb,
             first,
             last
             ));
        return;
      end
    end
  endfunction

  // a failed reference read of a plane on the reconstruction that the stream reads next
  function automatic int unsigned reference_row(input tb_stream_cfg cfg, input int plane,
                                                input int row);
    return cfg.recon_base[tb_top.u_host.ref_buf[0]] +
        (plane ? cfg.recon_stride * cfg.coded_height() : 0) + 32'(row) * cfg.recon_stride;
  endfunction

  // Reference rows fail under the window of the last three MB rows of a P picture, luma and then
  // chroma. The IDR picture that follows reads its window for pre-analysis alone, and a failed
  // read there leaves the MB rows that need it out of pre-analysis, with no fillers, and forces
  // no IDR picture after it.
  task automatic run_ref_read_error();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 64, 128, LargeRing);
    tb_job job;
    string label;
    int unsigned lo;
    cfg.mode = 1 << ModeMmapEn;
    open_clean(cfg, 26, job);
    for (int plane = 0; plane < 2; plane++) begin
      label = $sformatf("P picture with failed reference %s reads", pick(plane, "chroma", "luma"));
      job = scene_job(cfg, 1 + 4 * plane, 26, label);
      lo = reference_row(cfg, plane, plane ? 60 : 120);
      tb_top.u_host.fail_rows(job, ReadReference, plane, plane ? 60 : 120, plane ? 1 : 2);
      run_faulty(job, StReadError);
      tb_top.u_host.expect_pic_type(job, PicP);
      expect_fillers(job, 3 * cfg.mb_cols());
      check_capture(job, 1'b0, ReadReference, lo, lo + (plane ? 1 : 2) * cfg.recon_stride - 1);

      // luma rows 0 and 1 lie in the windows of MB rows 0 to 2, chroma row 28 in those of 1 to 6
      label =
          $sformatf("IDR picture with failed reference %s reads", pick(plane, "chroma", "luma"));
      job = scene_job(cfg, 2 + 4 * plane, 26, label);
      lo = reference_row(cfg, plane, plane ? 28 : 0);
      tb_top.u_host.fail_rows(job, ReadReference, plane, plane ? 28 : 0, plane ? 1 : 2);
      run_faulty(job, StReadError);
      tb_top.u_host.expect_pic_type(job, PicIdr);
      expect_fillers(job, 0);
      expect_analysed(job, plane ? 1 : 0, plane ? 6 : 2);
      check_capture(job, 1'b0, ReadReference, lo, lo + (plane ? 1 : 2) * cfg.recon_stride - 1);
      recover(cfg, 3 + 4 * plane, 26, PicP);
    end
    tb_top.u_host.close_streams();
  endtask

  // failed source reads in an IDR picture, then failed reference reads in a forced IDR picture,
  // neither of which damages the reference, and only the source reads make fillers
  task automatic run_src_read_error_idr();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 64, 96, LargeRing);
    tb_job job;
    cfg.mode = 1 << ModeMmapEn;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    job = scene_job(cfg, 0, 26, "IDR picture with failed source reads");
    tb_top.u_host.fail_rows(job, ReadSource, 0, 20, 4);
    tb_top.u_host.fail_rows(job, ReadSource, 1, 40, 2);
    run_faulty(job, StReadError);
    tb_top.u_host.expect_pic_type(job, PicIdr);
    expect_fillers(job, 2 * cfg.mb_cols());
    check_capture(job, 1'b0, ReadSource, job.src_luma, job.src_chroma + 42 * cfg.src_stride);
    recover(cfg, 1, 26, PicP);

    job = scene_job(cfg, 3, 26, "forced IDR picture with failed reference reads");
    job.force_idr = 1'b1;
    tb_top.u_host.fail_rows(job, ReadReference, 0, 90, 2);
    run_faulty(job, StReadError);
    tb_top.u_host.expect_pic_type(job, PicIdr);
    expect_fillers(job, 0);
    expect_analysed(job, 3, 5);
    check_capture(job, 1'b0, ReadReference, 0, '1);
    recover(cfg, 4, 26, PicP);
    tb_top.u_host.close_streams();
  endtask

  // R-5: aborts with the open P slice a chosen number of bytes below its cap. MBs 0 to 3 are
  // coded, 4 to 11 are skipped and 12 is coded, so an abort that lands between the commits of
  // MBs 3 and 12 closes slice 0 with the skip run to the end of the picture.
  tb_picture cap_still;
  tb_picture cap_moved;

  task automatic cap_pictures();
    cap_still = new(64, 64);
    cap_moved = new(64, 64);
    cap_still.flat(100, 110, 140);
    cap_still.noise_patch(0, 0, 64, 16, 21);
    cap_still.noise_patch(0, 48, 16, 16, 22);
    cap_moved.flat(100, 110, 140);
    cap_moved.noise_patch(0, 0, 64, 16, 31);
    cap_moved.noise_patch(0, 48, 16, 16, 32);
  endtask

  // the slice that the abort closed, which lies ahead of the slice of the close
  function automatic int closed_nal_bytes(input tb_job job);
    int starts[$];
    for (int i = 0; i + 3 < job.stream_bytes.size(); i++)
    if (job.stream_bytes[i] == 0 && job.stream_bytes[i+1] == 0 && job.stream_bytes[i+2] == 0 &&
        job.stream_bytes[i+3] == 1)
      starts.push_back(i);
    starts.push_back(job.stream_bytes.size());
    if (starts.size() < 3) return 0;
    return starts[starts.size()-2] - starts[starts.size()-3];
  endfunction

  // an IDR picture, then the P picture aborted delay cycles after it starts running
  task automatic aborted_p(input tb_stream_cfg cfg, input int delay, output tb_job job);
    tb_job idr;
    tb_stream_cfg uncapped = cfg.copy();
    uncapped.slice_cap = 0;
    tb_top.open_stream(0, uncapped);
    tb_top.encode(0, cap_still, 30, 1'b1, "IDR picture before the abort", idr);
    tb_top.open_stream(0, cfg);
    job = tb_top.u_host.new_job(
        0,
        cap_moved,
        10,
        $sformatf(
            "P picture aborted %0d cycles in, cap %0d", delay, cfg.slice_cap)
    );
    tb_top.u_host.submit(job);
    tb_top.u_host.wait_busy(job, 4000);
    repeat (delay) @(posedge tb_top.clk);
    tb_top.u_host.abort(job, AbortRunning);
    tb_top.u_host.wait_job(job);
  endtask

  task automatic run_abort_cap();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 64, 64, LargeRing);
    tb_job job;
    int low = 0;
    int high;
    int delay;
    int slice_bytes = 0;
    bit placed = 1'b0;
    cap_pictures();
    cfg.pre_still_offset = 1024;
    cfg.slice_cap = 4000;
    tb_top.u_host.enable(1'b1);

    // the abort time that closes slice 0 with the skip run, found under a loose cap
    tb_top.open_stream(0, cfg);
    tb_top.encode(0, cap_still, 30, 1'b0, "IDR picture", job);
    tb_top.encode(0, cap_moved, 10, 1'b0, "P picture without an abort", job);
    high = int'(job.done_cycle - job.submit_cycle) * 3 / 4;
    for (int attempt = 0; attempt < AbortTries && !placed; attempt++) begin
      delay = (low + high) / 2;
      aborted_p(cfg, delay, job);
      if (job.status == StAborted && job.mbs >= CapMbs && job.mbs < CapFigureMb) placed = 1'b1;
      else if (job.status == StAborted && job.mbs < CapMbs) low = delay;
      else high = delay;
    end
    if (!placed) begin
      fail($sformatf(
           "no abort landed between MBs %0d and %0d in %0d tries", CapMbs, CapFigureMb, AbortTries
           ));
      tb_top.u_host.close_streams();
      return;
    end
    slice_bytes = closed_nal_bytes(job);
    if (slice_bytes < 800) begin
      fail($sformatf("the closed slice holds %0d bytes, below the smallest cap", slice_bytes));
      tb_top.u_host.close_streams();
      return;
    end
    $display("tb_top: abort_cap: abort %0d cycles in closes a slice of %0d bytes", delay,
             slice_bytes);

    // caps at 0 to 4 bytes above that slice
    for (int distance = 0; distance < CapDistances; distance++) begin
      tb_stream_cfg capped = cfg.copy();
      capped.slice_cap = slice_bytes + distance;
      aborted_p(capped, delay, job);

      // with no byte to spare MB 3 is replayed in a slice of its own, where the abort may land
      if (job.status != StAborted ||
          (distance > 0 && (job.mbs < CapMbs || job.mbs >= CapFigureMb))) begin
        fail($sformatf(
             "%s: %s after %0d MBs, expected ABORTED between MBs %0d and %0d",
             job.describe(),
             status_name(
                 job.status
             ),
             job.mbs,
             CapMbs,
             CapFigureMb
             ));
        continue;
      end
      $display("tb_top: abort_cap: cap %0d, closing slice %0d bytes, %0d below the cap",
               capped.slice_cap, closed_nal_bytes(job), capped.slice_cap - closed_nal_bytes(job));

      // the commit check keeps room for the run and its emulation prevention byte, so MB 3
      // stays in slice 0 from one byte above the closed slice on
      if (distance > 0 && capped.slice_cap - closed_nal_bytes(job) != distance)
        fail($sformatf(
             "%s: the closing slice is %0d bytes, expected %0d with MB %0d in slice 0",
             job.describe(),
             closed_nal_bytes(
                 job
             ),
             slice_bytes,
             CapMbs - 1
             ));
    end
    tb_top.encode(0, cap_still, 30, 1'b0, "picture after the aborts", job);
    tb_top.u_host.expect_pic_type(job, PicIdr);
    tb_top.u_host.close_streams();
  endtask

  // BUCKET_LEVEL against the model, which has just run the job
  task automatic check_bucket(input tb_job job);
    logic [31:0] level;
    int expected = tb_top.u_host.u_out.model_bucket_level();
    tb_top.u_host.reg_read(ctx_addr(0, CtxBucketLevel), level);
    if (int'(level) != expected)
      fail($sformatf("%s: BUCKET_LEVEL %0d, model %0d", job.describe(), level, expected));
  endtask

  // reads that the source rules leave out never fail, and a DECERR on the last chroma row of a
  // cropped picture makes its MB row fillers
  task automatic run_read_error_edges();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 100, 70, LargeRing);
    tb_job job;
    int unsigned lo;
    logic [31:0] info;
    cfg.src_stride = 144;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    job = scene_job(cfg, 0, 28, "IDR picture with failures only where the source is not read");
    for (int row = 0; row < 70 + 35; row++) begin
      lo = (row < 70 ? job.src_luma + row * cfg.src_stride :
                       job.src_chroma + (row - 70) * cfg.src_stride) + 112;
      tb_top.u_host.u_mem.add_error(1'b0, lo, lo + 31, RespSlverr, 1'b1);
    end
    lo = job.src_luma + 70 * cfg.src_stride;
    tb_top.u_host.u_mem.add_error(1'b0, lo, lo + 10 * cfg.src_stride - 1, RespSlverr, 1'b1);
    run_faulty(job, StOk);
    tb_top.u_host.reg_read(RegBusErrInfo, info);
    if (info != 0)
      fail($sformatf("%s: BUS_ERR_INFO %08h, expected no error", job.describe(), info));

    job = scene_job(cfg, 1, 28, "P picture with a DECERR on the last source chroma row");
    tb_top.u_host.fail_rows(job, ReadSource, 1, 34, 1, RespDecerr);
    run_faulty(job, StReadError);
    tb_top.u_host.expect_pic_type(job, PicP);
    expect_fillers(job, cfg.mb_cols());
    tb_top.u_host.reg_read(RegBusErrInfo, info);
    if (info !== (32'h8000_0000 | 32'(ReadSource) << BusErrClientLsb | 32'(RespDecerr)))
      fail($sformatf("%s: BUS_ERR_INFO %08h, expected a source DECERR", job.describe(), info));
    tb_top.u_host.reg_write(RegIrqStatus, 32'(1) << IrqBusError);
    recover(cfg, 2, 28, PicP);
    tb_top.u_host.close_streams();
  endtask

  // an abort of a P picture whose rows 1 and 5 to 7 are fillers of failed reads, so CPL_FILLERS
  // holds the committed fillers and those of the close
  task automatic run_abort_read_error();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 64, 128, LargeRing);
    tb_rng rng = new(seed);
    tb_job job;
    open_clean(cfg, 26, job);
    job = scene_job(cfg, 1, 26, "P picture with failed reads, aborted");
    tb_top.u_host.fail_rows(job, ReadSource, 0, 16, 16);
    tb_top.u_host.fail_rows(job, ReadReference, 0, 120, 2);
    tb_top.u_host.submit(job);
    tb_top.u_host.wait_busy(job, 4000);
    repeat (rng.range(3000, 6000)) @(posedge tb_top.clk);
    tb_top.u_host.abort(job, AbortRunning);
    tb_top.u_host.wait_job(job);
    tb_top.u_host.u_mem.clear_errors();
    if (job.status != StAborted)
      fail($sformatf("%s: %s, expected the abort to land", job.describe(), status_name(job.status)
           ));
    tb_top.u_host.reg_write(RegIrqStatus, 32'(1) << IrqBusError);
    recover(cfg, 2, 26, PicIdr);
    tb_top.u_host.close_streams();
  endtask

  // fillers of a failed source read in an IDR picture of noise at QP 0 under a cap of 800, where
  // slices close at fillers and the replayed MBs stay fillers
  task automatic run_read_error_replay();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 64, 64, LargeRing);
    tb_rng rng = new(seed);
    tb_picture noise = new(64, 64);
    tb_job job;
    cfg.slice_cap = 800;
    noise.noise_fill(rng);
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    job = tb_top.u_host.new_job(0, noise, 0, "IDR picture of noise with a failed source row");
    tb_top.u_host.fail_rows(job, ReadSource, 0, 16, 16);
    run_faulty(job, StReadError);
    expect_fillers(job, cfg.mb_cols());
    if (job.pcm_mbs == 0) fail($sformatf("%s: no I_PCM MB, expected PCM replays", job.describe()));
    if (job.slices < 2)
      fail($sformatf("%s: %0d slices, expected cap replays", job.describe(), job.slices));
    tb_top.u_host.reg_write(RegIrqStatus, 32'(1) << IrqBusError);
    recover(cfg, 1, 26, PicP);
    tb_top.u_host.close_streams();
  endtask

  // rate control through a ring burst that fails twice in mid-picture, which leaves the bucket
  // and the scene flag as they were
  task automatic run_ring_error_rc();
    tb_stream_cfg cfg = rc_cfg(176, 144, DeepRing, 900);
    tb_job job;
    int unsigned target;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < 5; k++) begin
      job = scene_job(cfg, k, 24, $sformatf("rate control picture %0d", k));
      if (k == 2) begin
        fail_ring_burst(cfg, 1'b1, target);
        run_faulty(job, StRingError);
        check_capture(job, 1'b1, WriteRing, target, target + 15);
      end else begin
        tb_top.u_host.submit(job);
        tb_top.u_host.wait_job(job);
      end
      if (k == 3) tb_top.u_host.expect_pic_type(job, PicIdr);
      check_bucket(job);
    end
    tb_top.u_host.close_streams();
  endtask

  // rate control steps the QP through a failed reference read, a failed reconstruction write and
  // a failed source read
  task automatic run_fault_rc();
    tb_stream_cfg cfg = rc_cfg(64, 64, LargeRing, 400);
    tb_job job;
    int unsigned lo;
    int unsigned hi;
    int qp_low = 51;
    int qp_high = 0;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < RatePictures; k++) begin
      job = scene_job(cfg, k, 30, $sformatf("rate control picture %0d", k));
      case (k)
        3: begin
          tb_top.u_host.fail_rows(job, ReadReference, 0, 40, 2);
          run_faulty(job, StReadError);
        end
        6: begin
          fail_recon_rows(cfg, 36, 2, lo, hi);
          run_faulty(job, StWriteError);
        end
        8: begin
          tb_top.u_host.fail_rows(job, ReadSource, 0, 50, 1);
          run_faulty(job, StReadError);
        end
        default: begin
          tb_top.u_host.submit(job);
          tb_top.u_host.wait_job(job);
        end
      endcase
      if (k inside {3, 6, 8}) tb_top.u_host.reg_write(RegIrqStatus, 32'(1) << IrqBusError);
      check_bucket(job);
      if (k inside {4, 7}) tb_top.u_host.expect_pic_type(job, PicIdr);
      qp_low  = state_qp(job.state_seen) < qp_low ? state_qp(job.state_seen) : qp_low;
      qp_high = state_qp(job.state_seen) > qp_high ? state_qp(job.state_seen) : qp_high;
    end
    tb_top.u_host.close_streams();
    if (qp_low == qp_high) fail($sformatf("rate control kept QP %0d in every picture", qp_low));
  endtask

  task automatic run(input string name, input int run_seed);
    seed = run_seed;
    case (name)
      "recon_write_error": run_recon_write_error();
      "mmap_write_error": run_mmap_write_error();
      "ring_write_error": run_ring_write_error();
      "ref_read_error": run_ref_read_error();
      "src_read_error_idr": run_src_read_error_idr();
      "abort_cap": run_abort_cap();
      "fault_rc": run_fault_rc();
      "ring_error_rc": run_ring_error_rc();
      "read_error_edges": run_read_error_edges();
      "abort_read_error": run_abort_read_error();
      "read_error_replay": run_read_error_replay();
      default: fail($sformatf("no bus faults and recovery case named %s", name));
    endcase
  endtask

  initial begin
    wait (tb_top.case_module == tb_top.ModuleFault);
    run(tb_top.case_name, tb_top.seed);
    tb_top.case_done = 1'b1;
  end

endmodule
