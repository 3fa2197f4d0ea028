module tb_top_porch;
  import tb_top_pkg::*;

  import "DPI-C" function int tb_top_open(
    input string path,
    input string mode
  );
  import "DPI-C" function int tb_top_get(input int slot);
  import "DPI-C" function void tb_top_close(input int slot);

  localparam int FirstSeed = 48;
  localparam int Strengths[3] = '{6, 12, 18};
  localparam int Qps[3] = '{0, 28, 51};
  localparam int Width = 176;
  localparam int Height = 144;
  localparam int Pictures = 12;
  localparam int unsigned PorchRing = 32'h0002_0000;

  // the figure of the porch cases, as porch_cases.sh draws it
  localparam int FigureFrom = 2;
  localparam int FigureX = 10;
  localparam int FigureY = 24;
  localparam int FigureWidth = 64;
  localparam int FigureHeight = 96;
  localparam int FigureStep = 6;

  // the ROI case: a smaller figure crossing a region in the middle of the picture
  localparam int RoiPictures = 16;
  localparam int RoiStrength = 12;
  localparam int RoiQp = 28;
  localparam int RoiFrom = 2;
  localparam int RoiFigureX = 0;
  localparam int RoiFigureY = 40;
  localparam int RoiFigureWidth = 32;
  localparam int RoiFigureHeight = 48;
  localparam int RoiStep = 12;
  localparam int RoiFirstColumn = 4;
  localparam int RoiLastColumn = 6;
  localparam int RoiFirstRow = 2;
  localparam int RoiLastRow = 5;
  localparam int WakeThreshold = 4;

  // the I_PCM case: noise strong enough for I_PCM replays at QP 0, an IDR picture every second
  localparam int PcmStrength = 18;
  localparam int PcmPictures = 6;

  // the porch and figure with rate control on the preview stream at a doorbell target, at the
  // size, with the figure and with the rate settings of the history runs of the model
  localparam int RateWidth = 640;
  localparam int RateHeight = 480;
  localparam int RatePictures = 8;
  localparam int RateStrength = 12;
  localparam int RateFigureX = 40;
  localparam int RateFigureY = 160;
  localparam int RateFigureWidth = 160;
  localparam int RateFigureHeight = 256;
  localparam int RateTarget = 2000;
  localparam int RateBucketTargets = 8;
  localparam int RateBucketHigh = 80;
  localparam int RateSceneThreshold = 2000;
  localparam int RateQpMin = 10;
  localparam int RateQpMax = 51;
  localparam int RateRowStep = 2;
  localparam int RateFirstQp = 30;
  localparam int unsigned RateRing = 32'h0008_0000;

  // the picture threshold of the product (PRE_GAIN and PRE_MOTION_OFFSET at reset), which the
  // stream settings of the testbench do not hold
  localparam int unsigned ProductPreGain = 32'h0000_2020;
  localparam int unsigned ProductMotionOffset = 512;

  // model flags and kinds as the model reports them
  localparam int ModelFlagMoving = 4;
  localparam int ModelKindSkip = 0;

  int seed = 1;

  // size and figure of the running case
  int frame_width = Width;
  int frame_height = Height;
  int figure_x = FigureX;
  int figure_y = FigureY;
  int figure_width = FigureWidth;
  int figure_height = FigureHeight;

  function automatic void fail(input string message);
    tb_top.u_host.fail(message);
  endfunction

  function automatic string name_of(input int index);
    int porch = index - FirstSeed;
    if (porch >= 0 && porch < 9)
      return $sformatf("porch_noise%0d_qp%0d", Strengths[porch/3], Qps[porch%3]);
    if (porch == 9) return "porch_roi_wake";
    if (porch == 10) return "porch_pcm";
    if (porch == 11) return "porch_rc";
    return "unknown";
  endfunction

  function automatic bit owns(input string name);
    for (int index = FirstSeed; index < FirstSeed + 12; index++)
    if (name == name_of(index)) return 1'b1;
    return 1'b0;
  endfunction

  task automatic run(input string name, input int run_seed);
    seed = run_seed;
    for (int porch = 0; porch < 9; porch++)
      if (name == name_of(FirstSeed + porch)) begin
        case_porch(Strengths[porch/3], Qps[porch%3]);
        return;
      end
    if (name == "porch_roi_wake") case_roi_wake();
    else if (name == "porch_pcm") case_pcm();
    else if (name == "porch_rc") case_rc();
    else fail($sformatf("no pre-analysis and the static porch case named %s", name));
  endtask

  // content

  function automatic string content_path(input string kind, input int strength);
    return $sformatf(
        "%s/content/porch_%s_s%0d_%0dx%0d.nv12",
        tb_top.u_host.out_dir,
        kind,
        strength,
        frame_width,
        frame_height
    );
  endfunction

  // every frame of a sequence from porch_cases.sh, written into the run folder
  task automatic load_content(input string arguments, input string path, input int frames,
                              output tb_picture pictures[$]);
    int slot;
    int value = 0;
    void'($system(
        $sformatf(
            "sh dv/tests/cases/porch_cases.sh %s/content %0dx%0d %0d %s > /dev/null",
            tb_top.u_host.out_dir,
            frame_width,
            frame_height,
            frames,
            arguments
        )
    ));
    slot = tb_top_open(path, "rb");
    for (int k = 0; k < frames; k++) begin
      tb_picture pic = new(frame_width, frame_height);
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
      tb_top.u_host.fatal($sformatf("porch content %s has fewer than %0d frames", path, frames));
  endtask

  function automatic bit covers(input int index, input int from, input int x, input int y,
                                input int width, input int height, input int step, input int mb_x,
                                input int mb_y);
    int left = x + step * (index - from);
    int right = left + width;
    if (index < from) return 1'b0;
    if (left < 0) left = 0;
    if (right > frame_width) right = frame_width;
    return left < right && left < 16 * mb_x + 16 && right > 16 * mb_x && y < 16 * mb_y + 16 &&
        y + height > 16 * mb_y;
  endfunction

  function automatic bit figure_covers(input int index, input int mb_x, input int mb_y);
    return covers(index, FigureFrom, figure_x, figure_y, figure_width, figure_height, FigureStep,
                  mb_x, mb_y);
  endfunction

  // the three porch figures of the requirements, from the motion map and from the model

  typedef struct {
    int still_mbs;
    int skipped;
    int false_moving;
    int figure_mbs;
    int flagged;
  } porch_count_t;

  // MBs that the figure covers in neither this picture nor the one before are still scene
  function automatic void count(input tb_job jobs[$], input bit figure, inout porch_count_t rtl,
                                inout porch_count_t model);
    int mbs = mb_count(frame_width) * mb_count(frame_height);
    porch_count_t picture_rtl;
    porch_count_t picture_model;
    foreach (jobs[k]) begin
      tb_job job = jobs[k];
      if (job.pic_type != PicP) continue;
      if (job.mmap.size() != mbs || job.model_kind.size() != job.mmap.size()) begin
        fail($sformatf(
             "%s: motion map of %0d bytes and %0d MBs of the model, expected %0d each",
             job.describe(),
             job.mmap.size(),
             job.model_kind.size(),
             mbs
             ));
        continue;
      end
      picture_rtl   = '{default: 0};
      picture_model = '{default: 0};
      foreach (job.mmap[mb]) begin
        int x = mb % mb_count(frame_width);
        int y = mb / mb_count(frame_width);
        bit rtl_moving = job.mmap[mb][0];
        bit model_moving = (job.model_flags[mb] & ModelFlagMoving) != 0;
        if (figure && figure_covers(k, x, y)) begin
          picture_rtl.figure_mbs++;
          picture_rtl.flagged += rtl_moving;
          picture_model.figure_mbs++;
          picture_model.flagged += model_moving;
        end else if (!figure || !figure_covers(k - 1, x, y)) begin
          picture_rtl.still_mbs++;
          picture_rtl.skipped += job.mmap[mb][2];
          picture_rtl.false_moving += rtl_moving;
          picture_model.still_mbs++;
          picture_model.skipped += job.model_kind[mb] == ModelKindSkip;
          picture_model.false_moving += model_moving;
        end
      end
      $display(
          "tb_top: %s: false motion %0d (model %0d) of %0d still MBs, figure flagged %0d (model %0d) of %0d",
          job.describe(), picture_rtl.false_moving, picture_model.false_moving,
          picture_rtl.still_mbs, picture_rtl.flagged, picture_model.flagged,
          picture_rtl.figure_mbs);
      add(rtl, picture_rtl);
      add(model, picture_model);
    end
  endfunction

  function automatic void add(inout porch_count_t sum, input porch_count_t part);
    sum.still_mbs += part.still_mbs;
    sum.skipped += part.skipped;
    sum.false_moving += part.false_moving;
    sum.figure_mbs += part.figure_mbs;
    sum.flagged += part.flagged;
  endfunction

  function automatic string percent(input int part, input int whole);
    return whole ? $sformatf("%0d.%0d%%", 100 * part / whole, (1000 * part / whole) % 10) : "none";
  endfunction

  function automatic void report(input string label, input string side, input porch_count_t c);
    $display(
        "tb_top: porch %s %s: P_Skip %s (%0d of %0d), false motion %s (%0d), figure flagged %s (%0d of %0d)",
        label, side, percent(c.skipped, c.still_mbs), c.skipped, c.still_mbs, percent(
        c.false_moving, c.still_mbs), c.false_moving, percent(c.flagged, c.figure_mbs), c.flagged,
        c.figure_mbs);
  endfunction

  function automatic void judge(input string label, input porch_count_t c);
    if (c.still_mbs == 0) fail($sformatf("porch %s: no still MB in a P picture", label));
    if (100 * c.skipped < 97 * c.still_mbs)
      fail($sformatf(
           "porch %s: %0d of %0d still MBs P_Skip, expected 97%%", label, c.skipped, c.still_mbs));
    if (100 * c.false_moving > c.still_mbs)
      fail($sformatf(
           "porch %s: %0d of %0d still MBs moving, expected 1%% at most",
           label,
           c.false_moving,
           c.still_mbs
           ));
    if (100 * c.flagged < 95 * c.figure_mbs)
      fail($sformatf(
           "porch %s: %0d of %0d figure MBs moving, expected 95%%", label, c.flagged, c.figure_mbs
           ));
  endfunction

  // the static porch at one noise strength on the main stream, then the walking figure over the
  // same noise on the preview stream, all at one QP
  task automatic case_porch(input int strength, input int qp);
    tb_picture still[$];
    tb_picture walking[$];
    tb_job jobs[2][$];
    porch_count_t rtl = '{default: 0};
    porch_count_t model = '{default: 0};
    string label = $sformatf("noise %0d QP %0d", strength, qp);

    load_content($sformatf("%0d", strength), content_path("static", strength), Pictures, still);
    load_content($sformatf(
                 "%0d %0d %0d %0d %0d %0d %0d",
                 strength,
                 FigureFrom,
                 FigureX,
                 FigureY,
                 FigureWidth,
                 FigureHeight,
                 FigureStep
                 ), content_path("figure", strength), Pictures, walking);
    for (int stream = 0; stream < 2; stream++) begin
      tb_stream_cfg cfg = tb_top.stream_cfg(stream, Width, Height, PorchRing);
      cfg.mode = 1 << ModeMmapEn;
      product_settings(cfg);
      expect_product_settings(stream);
      tb_top.open_stream(stream, cfg);
      write_history_settings(stream, cfg);
    end
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < Pictures; k++) begin
      tb_job job;
      tb_top.encode(0, still[k], qp, 1'b0, $sformatf("porch %s picture %0d", label, k), job);
      jobs[0].push_back(job);
    end
    for (int k = 0; k < Pictures; k++) begin
      tb_job job;
      tb_top.encode(1, walking[k], qp, 1'b0, $sformatf("figure %s picture %0d", label, k), job);
      jobs[1].push_back(job);
    end
    tb_top.u_host.close_streams();

    count(jobs[0], 1'b0, rtl, model);
    count(jobs[1], 1'b1, rtl, model);
    report(label, "RTL", rtl);
    report(label, "model", model);
    judge(label, rtl);
  endtask

  // The porch cases run with the motion map and the pre-analysis and history settings of reset,
  // which they read back before the stream is programmed.
  function automatic void product_settings(input tb_stream_cfg cfg);
    cfg.pre_gain = ProductPreGain;
    cfg.pre_motion_offset = ProductMotionOffset;
  endfunction

  task automatic expect_product_settings(input int stream);
    tb_top.u_host.expect_reg(ctx_addr(stream, CtxPreGain), '1, ProductPreGain, "PRE_GAIN at reset");
    tb_top.u_host.expect_reg(ctx_addr(stream, CtxPreMotionOffset), '1, ProductMotionOffset,
                             "PRE_MOTION_OFFSET at reset");
    tb_top.u_host.expect_reg(ctx_addr(stream, CtxPreHist), '1, PreHistReset, "PRE_HIST at reset");
    tb_top.u_host.expect_reg(ctx_addr(stream, CtxPreCold), '1, PreColdReset, "PRE_COLD at reset");
  endtask

  // Written as well, so that the RTL decides with the settings that the model is given even when
  // its reset values differ, which the read back above reports.
  task automatic write_history_settings(input int stream, input tb_stream_cfg cfg);
    tb_top.u_host.reg_write(ctx_addr(stream, CtxPreHist), cfg.pre_hist);
    tb_top.u_host.reg_write(ctx_addr(stream, CtxPreCold), cfg.pre_cold);
  endtask

  // the walking figure on the preview stream with rate control steering it, and the product's
  // pre-analysis and history settings
  task automatic case_rc();
    tb_picture walking[$];
    tb_stream_cfg cfg;
    tb_job jobs[$];
    porch_count_t rtl = '{default: 0};
    porch_count_t model = '{default: 0};
    string label = $sformatf("noise %0d rate control at %0d bytes", RateStrength, RateTarget);
    longint total = 0;
    frame_width = RateWidth;
    frame_height = RateHeight;
    figure_x = RateFigureX;
    figure_y = RateFigureY;
    figure_width = RateFigureWidth;
    figure_height = RateFigureHeight;
    load_content($sformatf(
                 "%0d %0d %0d %0d %0d %0d %0d",
                 RateStrength,
                 FigureFrom,
                 figure_x,
                 figure_y,
                 figure_width,
                 figure_height,
                 FigureStep
                 ), content_path("figure", RateStrength), RatePictures, walking);
    cfg = tb_top.stream_cfg(1, frame_width, frame_height, RateRing);
    cfg.mode = 1 << ModeMmapEn | 1 << ModeRcEn;
    cfg.rc_target = RateTarget;
    cfg.rc_bucket = RateBucketTargets * RateTarget;
    cfg.rc_ctrl = RateBucketHigh | RateSceneThreshold << 16;
    cfg.qp_min = RateQpMin;
    cfg.qp_max = RateQpMax;
    cfg.row_step = RateRowStep;
    product_settings(cfg);
    expect_product_settings(1);
    tb_top.open_stream(1, cfg);
    write_history_settings(1, cfg);
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < RatePictures; k++) begin
      tb_job job;
      tb_top.encode(1, walking[k], RateFirstQp, 1'b0, $sformatf("rate figure picture %0d", k), job);
      $display("tb_top: porch %s picture %0d: %s, %0d bytes, QP %0d", label, k, pic_type_name(
               job.pic_type), job.bytes, state_qp(job.state_seen));
      total += job.bytes;
      jobs.push_back(job);
    end
    tb_top.u_host.close_streams();

    count(jobs, 1'b1, rtl, model);
    report(label, "RTL", rtl);
    report(label, "model", model);
    $display("TB_METRIC: porch_rc_mean_bytes=%0d", total / RatePictures);
    judge(label, rtl);
  endtask

  // I_PCM replays at QP 0 in P pictures and in IDR pictures searched at the zero vector, whose
  // motion map bytes and floor must keep the search's SAD
  task automatic case_pcm();
    tb_picture walking[$];
    tb_stream_cfg cfg = tb_top.stream_cfg(0, Width, Height, PorchRing);
    int replays[2] = '{0, 0};
    load_content($sformatf(
                 "%0d %0d %0d %0d %0d %0d %0d",
                 PcmStrength,
                 FigureFrom,
                 FigureX,
                 FigureY,
                 FigureWidth,
                 FigureHeight,
                 FigureStep
                 ), content_path("figure", PcmStrength), PcmPictures, walking);
    cfg.mode = 1 << ModeMmapEn;
    cfg.idr_period = 2;
    tb_top.open_stream(0, cfg);
    write_history_settings(0, cfg);
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < PcmPictures; k++) begin
      tb_job job;
      tb_top.encode(0, walking[k], 0, 1'b0, $sformatf("PCM picture %0d", k), job);
      if (k > 0) replays[job.pic_type==PicIdr] += job.model_pcm_replays;
    end
    tb_top.u_host.close_streams();
    $display("TB_METRIC: porch_pcm_replays_p=%0d", replays[0]);
    $display("TB_METRIC: porch_pcm_replays_idr=%0d", replays[1]);
    if (replays[0] == 0 || replays[1] == 0)
      fail($sformatf(
           "%0d I_PCM replays in P pictures and %0d in IDR pictures with a reference, expected some of each",
           replays[0],
           replays[1]
           ));
  endtask

  // ROI mask and wake: the figure walks from the left, through the region and out of it again

  function automatic bit inside_roi(input int mb_x, input int mb_y);
    return mb_x >= RoiFirstColumn && mb_x <= RoiLastColumn && mb_y >= RoiFirstRow &&
        mb_y <= RoiLastRow;
  endfunction

  task automatic case_roi_wake();
    tb_picture walking[$];
    tb_stream_cfg cfg = tb_top.stream_cfg(0, Width, Height, PorchRing);
    int row_bytes = 16 * ((cfg.mb_cols() + 127) / 128);
    int wakes = 0;
    int outside_only = 0;

    load_content($sformatf(
                 "%0d %0d %0d %0d %0d %0d %0d",
                 RoiStrength,
                 RoiFrom,
                 RoiFigureX,
                 RoiFigureY,
                 RoiFigureWidth,
                 RoiFigureHeight,
                 RoiStep
                 ), content_path("figure", RoiStrength), RoiPictures, walking);
    cfg.mode = 1 << ModeMmapEn | 1 << ModeRoiEn;
    cfg.wake_threshold = WakeThreshold;
    tb_top.open_stream(0, cfg);
    write_history_settings(0, cfg);
    for (int y = 0; y < cfg.mb_rows(); y++) begin
      for (int b = 0; b < row_bytes; b++) begin
        byte unsigned mask = '0;
        for (int bit_index = 0; bit_index < 8; bit_index++)
        mask[bit_index] = inside_roi(8 * b + bit_index, y);
        tb_top.u_host.u_mem.write_byte(cfg.roi_base + 32'(y * row_bytes + b), mask);
      end
    end
    tb_top.u_host.reg_write(RegIrqStatus, 32'(1) << IrqWakeMain);
    tb_top.u_host.enable(1'b1);

    for (int k = 0; k < RoiPictures; k++) begin
      tb_job job;
      logic [31:0] irq_status;
      int moving_inside = 0;
      int moving_outside = 0;
      int model_inside = 0;
      bit expected;
      tb_top.encode(0, walking[k], RoiQp, 1'b0, $sformatf("ROI picture %0d", k), job);
      tb_top.u_host.reg_read(RegIrqStatus, irq_status);
      tb_top.u_host.reg_write(RegIrqStatus, 32'(1) << IrqWakeMain);
      if (job.mmap.size() != cfg.mb_cols() * cfg.mb_rows()) begin
        fail($sformatf("%s: motion map of %0d bytes", job.describe(), job.mmap.size()));
        continue;
      end
      foreach (job.mmap[mb]) begin
        bit roi = inside_roi(mb % cfg.mb_cols(), mb / cfg.mb_cols());
        if (job.pic_type != PicP) continue;
        if (job.mmap[mb][1] != roi)
          fail($sformatf(
               "%s: ROI bit of MB %0d is %0d, the mask holds %0d",
               job.describe(),
               mb,
               job.mmap[mb][1],
               roi
               ));
        if (job.mmap[mb][0] && roi) moving_inside++;
        if (job.mmap[mb][0] && !roi) moving_outside++;
        if (mb < job.model_flags.size() && (job.model_flags[mb] & ModelFlagMoving) != 0 && roi)
          model_inside++;
      end
      expected = model_inside >= WakeThreshold;
      $display("tb_top: ROI picture %0d: %0d moving MBs inside the region, %0d outside, wake %0d",
               k, moving_inside, moving_outside, job.wake);
      if (job.wake != expected || irq_status[IrqWakeMain] != expected)
        fail($sformatf(
             "%s: %0d moving MBs inside the region (model %0d), threshold %0d: WAKE %0d and IRQ_STATUS.WAKE_MAIN %0d, expected %0d",
             job.describe(),
             moving_inside,
             model_inside,
             WakeThreshold,
             job.wake,
             irq_status[IrqWakeMain],
             expected
             ));
      wakes += job.wake;
      outside_only += moving_outside >= WakeThreshold && moving_inside == 0;
    end
    tb_top.u_host.close_streams();

    $display("TB_METRIC: roi_wake_pictures=%0d", wakes);
    if (wakes == 0) fail("the figure crossed the region and no picture raised the wake event");
    if (outside_only == 0)
      fail("no picture had motion outside the region only, so the case shows no missing wake");
  endtask

  initial begin
    wait (tb_top.case_module == tb_top.ModulePorch);
    run(tb_top.case_name, tb_top.seed);
    tb_top.case_done = 1'b1;
  end

endmodule
