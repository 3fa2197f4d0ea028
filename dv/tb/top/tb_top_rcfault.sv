module tb_top_rcfault;
  import tb_top_pkg::*;

  import "DPI-C" function int tb_top_open(
    input string path,
    input string mode
  );
  import "DPI-C" function int tb_top_get(input int slot);
  import "DPI-C" function void tb_top_close(input int slot);
  import "DPI-C" function int tb_top_model_field(input int index);
  import "DPI-C" function int tb_top_model_mb(
    input int index,
    input int field
  );
  import "DPI-C" function int tb_top_model_commit(
    input int index,
    input int field
  );

  localparam int FirstIndex = 90;
  localparam int unsigned RateRing = 32'h0002_0000;
  localparam int ModelPicQp = 22;
  localparam int ModelCommitCount = 21;
  localparam int ModelCommitReplayCap = 1;
  localparam int ModelMbRowQp = 7;
  localparam int FirstQp = 30;

  // Reads take 20 to 150 cycles and the memory refuses a write address or beat in 30% of cycles,
  // so that decisions, row QP requests and commits meet at other cycles than with an ideal memory.
  localparam int ReadLatencyMin = 20;
  localparam int ReadLatencyMax = 150;
  localparam int WriteBackpressure = 30;

  // the decision MB of a row lies this many MBs before the first MB of the row it decides
  localparam int DecisionDistance = 7;

  // bucket of eight targets, high mark 80%, scene threshold 2000, QP 10 to 45, and still
  // detection off so that rate control steers every MB
  localparam int BucketTargets = 8;
  localparam int BucketHigh = 80;
  localparam int SceneThreshold = 2000;
  localparam int QpMin = 10;
  localparam int QpMax = 45;
  localparam int unsigned PreGain = 32'h0000_3000;

  // width, height and pictures of each narrow sequence
  localparam int NarrowSizes[3][3] = '{'{64, 160, 10}, '{96, 112, 6}, '{112, 96, 6}};
  localparam int unsigned NarrowTarget = 500;

  // width, height and target of each capped sequence, whose cap is swept so that some replays
  // land on the decision MB
  localparam int CapPictures = 12;
  localparam int CapSizes[2][3] = '{'{176, 144, 6000}, '{64, 160, 3000}};
  localparam int CapSweep[4] = '{800, 850, 900, 950};

  // width, height and target of the sequences with aborts and ring exhaustion
  localparam int FaultSizes[2][3] = '{'{176, 144, 2000}, '{64, 160, 3000}};
  localparam int FaultTries = 4;
  localparam int RingFaultCap = 800;
  localparam int RingCloseCost = 64;

  // two streams of different width, interleaved four deep
  localparam int StreamPictures = 8;
  localparam int unsigned MainTarget = 1500;
  localparam int unsigned PreviewTarget = 400;
  localparam int MainIdrPeriod = 5;

  // IDR targets at both ends of IDR_RATIO
  localparam int IdrPictures = 7;
  localparam int IdrPeriod = 3;
  localparam int unsigned IdrTarget = 1400;
  localparam int IdrRowStep = 6;
  localparam int IdrRatioMax = 63;
  localparam int IdrRatioMin = 4;

  string names[6] = '{
      "rate_narrow",
      "rate_cap_decision",
      "rate_abort_row",
      "rate_ring_row",
      "rate_interleave",
      "rate_idr_ratio"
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

  // rows between the decision MB and the row it decides, and its column
  function automatic int decision_rows(input int cols);
    return (DecisionDistance + cols - 1) / cols;
  endfunction

  function automatic int decision_column(input int cols);
    return decision_rows(cols) * cols - DecisionDistance;
  endfunction

  function automatic tb_stream_cfg rate_cfg(input int stream, input int width, input int height,
                                            input int unsigned target, input int unsigned ring);
    tb_stream_cfg cfg = tb_top.stream_cfg(stream, width, height, ring);
    cfg.mode = 1 << ModeRcEn | 1 << ModeMmapEn;
    cfg.rc_target = target;
    cfg.rc_bucket = BucketTargets * target;
    cfg.rc_ctrl = BucketHigh | SceneThreshold << 16;
    cfg.qp_min = QpMin;
    cfg.qp_max = QpMax;
    cfg.row_step = 1;
    cfg.pre_gain = PreGain;
    cfg.pre_still_offset = 0;
    return cfg;
  endfunction

  // frames of a generated sequence, written into the run folder
  task automatic load(input string name, input int width, input int height, input int frames,
                      input int sigma, output tb_picture pictures[$]);
    string folder = $sformatf("%s/content", tb_top.u_host.out_dir);
    string size = $sformatf("%0dx%0d", width, height);
    string path = {folder, "/", name, "_", size, ".nv12"};
    int slot;
    int value = 0;
    if ($system(
            $sformatf(
                "python3 dv/tests/cases/gen_cases.py %s --size %s --frames %0d --seed %0d --sigma %0d --case %s > /dev/null",
                folder,
                size,
                frames,
                seed,
                sigma,
                name
            )
        ) != 0)
      tb_top.u_host.fatal($sformatf("content generator failed on %s at %s", name, size));
    slot = tb_top_open(path, "rb");
    for (int k = 0; k < frames; k++) begin
      tb_picture pic = new(width, height);
      foreach (pic.luma[i]) begin
        value = tb_top_get(slot);
        pic.luma[i] = byte'(value);
      end
      foreach (pic.chroma[i]) begin
        value = tb_top_get(slot);
        pic.chroma[i] = byte'(value);
      end
      pictures.push_back(pic);
    end
    tb_top_close(slot);
    if (slot < 0 || value < 0)
      tb_top.u_host.fatal($sformatf("content %s has fewer than %0d frames", path, frames));
  endtask

  // the model's picture QP and row QPs of the job it ran last
  function automatic void report(input tb_job job, input tb_stream_cfg cfg);
    string rows = "";
    for (int r = 0; r < cfg.mb_rows(); r++)
    rows = $sformatf("%s %0d", rows, tb_top_model_mb(r * cfg.mb_cols(), ModelMbRowQp));
    $display("tb_top: %s: %s, QP %0d, rows%s, %0d bytes against %0d, %0d of %0d MBs",
             job.describe(), pic_type_name(job.pic_type), tb_top_model_field(ModelPicQp), rows,
             job.bytes, cfg.rc_target, job.mbs, cfg.mb_cols() * cfg.mb_rows());
  endfunction

  task automatic encode(input tb_stream_cfg cfg, input tb_picture pic, input string label,
                        output tb_job job);
    tb_top.encode(0, pic, FirstQp, 1'b0, label, job);
    report(job, cfg);
  endtask

  task automatic run_faulty(input tb_stream_cfg cfg, input tb_job job);
    tb_top.u_host.submit(job);
    tb_top.u_host.wait_job(job);
    report(job, cfg);
  endtask

  // Sequences 4, 6 and 7 MBs wide. At 4 MBs row n is decided in column 1 of row n - 2 and rows 0
  // and 1 take their planned QP, at 6 MBs the decision MB is the last of the row two up, and at 7
  // MBs the first of the row above. Each change of size makes an IDR picture, and the first P
  // picture after it has no table.
  task automatic run_narrow();
    tb_job job;
    for (int size = 0; size < $size(NarrowSizes); size++) begin
      int width = NarrowSizes[size][0];
      int height = NarrowSizes[size][1];
      int cols = width / 16;
      tb_picture pictures[$];
      tb_stream_cfg cfg = rate_cfg(0, width, height, NarrowTarget, RateRing);
      load("pan_step", width, height, NarrowSizes[size][2], 6, pictures);
      if (size > 0) tb_top.u_host.u_out.split_stream(0);
      tb_top.open_stream(0, cfg);
      tb_top.u_host.enable(1'b1);
      $display("tb_top: rate_narrow: %0dx%0d, row n decided at column %0d of row n - %0d", width,
               height, decision_column(cols), decision_rows(cols));
      for (int k = 0; k < NarrowSizes[size][2]; k++) begin
        encode(cfg, pictures[k], $sformatf("%0dx%0d picture %0d", width, height, k), job);
        if (k == 0) tb_top.u_host.expect_pic_type(job, PicIdr);
      end
    end
    tb_top.u_host.close_streams();
  endtask

  // Cap replays of the decision MB, whose bits then open a new slice: at 176x144 the MB six places
  // before the end of a row, which decides the next row, and at 64x160 column 1, which decides the
  // row two below. The cap is swept over the pictures, and the case fails if the model replays no
  // decision MB at either size.
  task automatic run_cap_decision();
    for (int size = 0; size < $size(CapSizes); size++) begin
      int width = CapSizes[size][0];
      int height = CapSizes[size][1];
      int cols = width / 16;
      int column = decision_column(cols);
      int hits = 0;
      int replays = 0;
      tb_picture pictures[$];
      tb_stream_cfg cfg = rate_cfg(0, width, height, CapSizes[size][2], RateRing);
      load("pan_step", width, height, CapPictures, 8, pictures);
      if (size > 0) tb_top.u_host.u_out.split_stream(0);
      cfg.slice_cap = CapSweep[0];
      tb_top.open_stream(0, cfg);
      tb_top.u_host.enable(1'b1);
      for (int k = 0; k < CapPictures; k++) begin
        tb_job job;
        string at = "";
        if (k > 0) begin
          cfg = cfg.copy();
          cfg.slice_cap = CapSweep[k%$size(CapSweep)];
          tb_top.u_host.reg_write(ctx_addr(0, CtxSliceCap), 32'(cfg.slice_cap));
          tb_top.u_host.cfg[0] = cfg;
        end
        encode(cfg, pictures[k], $sformatf(
               "%0dx%0d picture %0d under a cap of %0d", width, height, k, cfg.slice_cap), job);
        for (int n = 0; n < tb_top_model_field(ModelCommitCount); n++) begin
          int mb = tb_top_model_commit(n, 0);
          if (tb_top_model_commit(n, 1) != ModelCommitReplayCap) continue;
          replays++;
          at = $sformatf("%s %0d", at, mb);
          if (mb % cols == column && mb / cols + decision_rows(cols) < cfg.mb_rows()) hits++;
        end
        $display("tb_top: %s: cap replays at MB%s", job.describe(), at);
      end
      $display(
          "tb_top: rate_cap_decision: %0dx%0d, %0d cap replays, %0d of them of a decision MB (column %0d)",
          width, height, replays, hits, column);
      if (hits == 0)
        fail($sformatf(
             "the model replays no decision MB (column %0d) at %0dx%0d in %0d cap replays, so the case misses its condition",
             column,
             width,
             height,
             replays
             ));
    end
    tb_top.u_host.close_streams();
  endtask

  // the picture after a fault is IDR, and the one after it P
  task automatic recover(input tb_stream_cfg cfg, input tb_picture pictures[$], input bit damaged,
                         inout int next);
    tb_job job;
    encode(cfg, pictures[next], $sformatf("picture %0d after the fault", next), job);
    tb_top.u_host.expect_pic_type(job, damaged ? PicIdr : PicP);
    next++;
    encode(cfg, pictures[next], $sformatf("picture %0d, second after the fault", next), job);
    tb_top.u_host.expect_pic_type(job, PicP);
    next++;
  endtask

  // Aborts of P pictures under rate control at 176x144 and at 64x160, aimed at columns before and
  // after the decision MB from the cycles per MB of the last full picture. The case fails if no
  // abort lands inside a row at either size.
  task automatic run_abort_row();
    tb_rng rng = new(seed);
    for (int size = 0; size < $size(FaultSizes); size++) begin
      int width = FaultSizes[size][0];
      int height = FaultSizes[size][1];
      tb_picture pictures[$];
      tb_stream_cfg cfg = rate_cfg(0, width, height, FaultSizes[size][2], RateRing);
      int cols = cfg.mb_cols();
      int column = decision_column(cols);
      int total = cols * cfg.mb_rows();
      int next = 0;
      int landed = 0;
      longint unsigned per_mb = 0;
      load("pan_step", width, height, 2 + 3 * FaultTries, 4, pictures);
      if (size > 0) tb_top.u_host.u_out.split_stream(0);
      tb_top.open_stream(0, cfg);
      tb_top.u_host.enable(1'b1);
      for (int k = 0; k < 2; k++) begin
        tb_job job;
        encode(cfg, pictures[next], $sformatf("%0dx%0d picture %0d", width, height, next), job);
        per_mb = (job.done_cycle - job.submit_cycle) / total;
        next++;
      end

      for (int attempt = 0; attempt < FaultTries; attempt++) begin
        tb_job job;
        int row = rng.range(2, cfg.mb_rows() - 3);
        int aim = row * cols + (attempt % 2 ? column + 2 : column - 2);
        job = tb_top.u_host.new_job(
            0,
            pictures[next],
            FirstQp,
            $sformatf(
                "%0dx%0d picture %0d aborted near MB %0d", width, height, next, aim)
        );
        next++;
        tb_top.u_host.submit(job);
        tb_top.u_host.wait_busy(job, 4000);
        repeat (per_mb * aim) @(posedge tb_top.clk);
        tb_top.u_host.abort(job, AbortRunning);
        tb_top.u_host.wait_job(job);
        report(job, cfg);
        if (job.status == StAborted && job.mbs % cols != 0) begin
          int last = (job.mbs - 1) % cols;
          landed++;
          $display(
              "tb_top: rate_abort_row: %0dx%0d, abort after MB %0d, column %0d, %s the decision MB",
              width, height, job.mbs - 1, last,
              last < column ? "before" : last == column ? "at" : "after");
        end
        recover(cfg, pictures, job.status == StAborted, next);
      end
      if (landed == 0)
        fail($sformatf(
             "no abort of %0d at %0dx%0d landed inside a row, so the case misses its condition",
             FaultTries,
             width,
             height
             ));
    end
    tb_top.u_host.close_streams();
  endtask

  // Ring exhaustion in P pictures under rate control at 176x144 and at 64x160: the host holds the
  // ring and leaves a third of the target more room than the job start needs, so that the writer
  // closes the picture part way. A close at a row end is tried again with more room.
  task automatic run_ring_row();
    for (int size = 0; size < $size(FaultSizes); size++) begin
      int width = FaultSizes[size][0];
      int height = FaultSizes[size][1];
      int target = FaultSizes[size][2];
      tb_picture pictures[$];
      tb_stream_cfg cfg = rate_cfg(0, width, height, target, RateRing);
      int cols = cfg.mb_cols();
      int next = 0;
      int landed = 0;
      int room = RingCloseCost + RingFaultCap + target / 3;
      cfg.slice_cap = RingFaultCap;
      load("pan_step", width, height, 2 + 3 * FaultTries, 4, pictures);
      if (size > 0) tb_top.u_host.u_out.split_stream(0);
      tb_top.open_stream(0, cfg);
      tb_top.u_host.enable(1'b1);
      for (int k = 0; k < 2; k++) begin
        tb_job job;
        encode(cfg, pictures[next], $sformatf("%0dx%0d picture %0d", width, height, next), job);
        next++;
      end

      for (int attempt = 0; attempt < FaultTries && landed == 0; attempt++) begin
        tb_job job;
        logic [31:0] rdptr = tb_top.u_host.advance(tb_top.u_host.ring_ptr[0], room, cfg.ring_size);
        tb_top.u_host.hold_ring[0] = 1'b1;
        tb_top.u_host.reg_write(ctx_addr(0, CtxRingRdptr), rdptr ^ RingWrapBit);
        tb_top.u_host.ring_rdptr[0] = rdptr ^ RingWrapBit;
        job = tb_top.u_host.new_job(
            0,
            pictures[next],
            FirstQp,
            $sformatf(
                "%0dx%0d picture %0d with %0d bytes of ring room", width, height, next, room)
        );
        job.expect_status = StRingFull;
        next++;
        run_faulty(cfg, job);
        tb_top.u_host.hold_ring[0] = 1'b0;
        tb_top.u_host.release_ring(0);
        if (job.mbs % cols != 0) begin
          landed++;
          $display("tb_top: rate_ring_row: %0dx%0d, ring exhausted after MB %0d, column %0d",
                   width, height, job.mbs - 1, (job.mbs - 1) % cols);
        end
        room += target / 8;
        recover(cfg, pictures, 1'b1, next);
      end
      if (landed == 0)
        fail($sformatf(
             "the ring ran out at a row end in %0d tries at %0dx%0d, so the case misses its condition",
             FaultTries,
             width,
             height
             ));
    end
    tb_top.u_host.close_streams();
  endtask

  // Noise in a picture of two MB rows with the largest and the smallest IDR target, and a row step
  // of 6, so that the offset of row 1 is not held by the step. At IDR_RATIO 63 the first IDR
  // picture codes near its target on the flat table, whose entries (W * U and (c + 1) * U) pass
  // 65,535 bits. The P pictures fill the bucket, so skip-only pictures follow them.
  task automatic run_idr_ratio();
    tb_picture pictures[$];
    tb_stream_cfg cfg = rate_cfg(0, 640, 32, IdrTarget, RateRing);
    tb_job job;
    load("random_noise", 640, 32, 2 * IdrPictures, 8, pictures);
    cfg.idr_period = IdrPeriod;
    cfg.row_step   = IdrRowStep;
    tb_top.u_host.enable(1'b1);
    for (int pass = 0; pass < 2; pass++) begin
      cfg = cfg.copy();
      cfg.rc_idr = pass ? IdrRatioMin : IdrRatioMax;
      if (pass) begin
        tb_top.u_host.close_streams();
        tb_top.u_host.reg_write(ctx_addr(0, CtxStreamCmd), 32'h1);
        tb_top.u_host.forget_stream(0);
      end
      tb_top.open_stream(0, cfg);
      for (int k = 0; k < IdrPictures; k++)
      encode(cfg, pictures[pass*IdrPictures+k], $sformatf(
             "picture %0d at IDR_RATIO %0d", k, cfg.rc_idr), job);
    end
    tb_top.u_host.close_streams();
  endtask

  // Main 176x144 with an IDR period and preview 64x96, whose rows are decided two rows up, both
  // under rate control with jobs of both streams queued four deep.
  task automatic run_interleave();
    tb_picture pictures[2][$];
    tb_stream_cfg cfgs[2];
    tb_job jobs[2][StreamPictures];
    cfgs[0] = rate_cfg(0, 176, 144, MainTarget, RateRing);
    cfgs[0].idr_period = MainIdrPeriod;
    cfgs[1] = rate_cfg(1, 64, 96, PreviewTarget, RateRing);
    cfgs[1].row_step = 2;
    load("pan_step", 176, 144, StreamPictures, 4, pictures[0]);
    load("illumination_step", 64, 96, StreamPictures, 6, pictures[1]);
    for (int s = 0; s < 2; s++) begin
      tb_top.open_stream(s, cfgs[s]);
      for (int k = 0; k < StreamPictures; k++)
      jobs[s][k] = tb_top.u_host.new_job(
          s, pictures[s][k], FirstQp, $sformatf("%s picture %0d", pick(s, "preview", "main"), k));
    end
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < StreamPictures; k++) begin
      for (int s = 0; s < 2; s++) begin
        if (k >= 2) tb_top.u_host.wait_job(jobs[s][k-2]);
        tb_top.u_host.submit(jobs[s][k]);
      end
    end
    tb_top.u_host.drain();
    tb_top.u_host.close_streams();
  endtask

  task automatic run(input string name, input int run_seed);
    seed = run_seed;
    tb_top.u_host.u_mem.set_read_latency(ReadLatencyMin, ReadLatencyMax);
    tb_top.u_host.u_mem.set_b_latency(1, ReadLatencyMin);
    tb_top.u_host.u_mem.set_write_backpressure(WriteBackpressure);
    case (name)
      "rate_narrow": run_narrow();
      "rate_cap_decision": run_cap_decision();
      "rate_abort_row": run_abort_row();
      "rate_ring_row": run_ring_row();
      "rate_interleave": run_interleave();
      "rate_idr_ratio": run_idr_ratio();
      default: fail($sformatf("no rate control fault case named %s", name));
    endcase
  endtask

  initial begin
    wait (tb_top.case_module == tb_top.ModuleRcfault);
    run(tb_top.case_name, tb_top.seed);
    tb_top.case_done = 1'b1;
  end

endmodule
