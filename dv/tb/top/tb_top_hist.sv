module tb_top_hist;
  import tb_top_pkg::*;

  localparam int FirstIndex = 71;
  localparam int unsigned LargeRing = 32'h0001_1000;
  localparam int unsigned SmallRing = 32'h0000_0800;
  localparam int StateMmapHist = 4;
  localparam int ReadMmap = 3;
  localparam int WriteMmap = 2;
  localparam int LevelLsb = 3;
  localparam int LevelMax = 31;
  localparam int LevelStepLsb = 8;
  localparam int LevelStepOther = 3;
  localparam int MovingBit = 0;
  localparam int RoiBit = 1;
  localparam int SkipBit = 2;
  localparam int KindPSkip = 0;
  localparam int ModelFlagCommitted = 1;
  localparam int ModelFlagHistory = 64;
  localparam int Qp = 28;
  localparam int CapPictures = 7;
  localparam int StreamRounds = 7;

  // a column of fresh black and white noise that no vector explains, so its level rises as far
  // as the rules let it, in a column of its own for each stream
  localparam int ProbeColumn[2] = '{1, 2};

  // a column brightened by a step that the cold threshold of a measured floor would flag
  localparam int ShadeColumn = 3;
  localparam int ShadeOffset = 16;

  // the figure that walks in and stands at the door, swaying one pixel a picture
  localparam int DoorWidth = 96;
  localparam int DoorHeight = 64;
  localparam int DoorStill = 3;
  localparam int DoorWalk = 4;
  localparam int DoorStand = 10;
  localparam int DoorX = 34;
  localparam int DoorY = 16;
  localparam int DoorFigureWidth = 28;
  localparam int DoorFigureHeight = 40;
  localparam int DoorStep = 10;
  localparam int DoorLow = 96;
  localparam int DoorHigh = 144;

  string names[9] = '{
      "hist_buffers",
      "hist_rules",
      "hist_write_error",
      "hist_read_error",
      "hist_cap_replay",
      "hist_streams",
      "hist_door",
      "hist_abort",
      "hist_ring_full"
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

  // content

  // A flat grey scene with fresh sensor noise, and the probe column when asked. Black and white
  // noise is as far from every grey block as from another noise block, so no vector explains it.
  function automatic tb_picture scene(input int width, input int height, input bit probe,
                                      input int salt, input int stream = 0);
    tb_picture pic = new(width, height);
    pic.flat(128, 128, 128);
    pic.add_noise(rng, 3);
    if (probe) binary_patch(pic, 16 * ProbeColumn[stream], 0, 16, height, salt);
    return pic;
  endfunction

  // the scene with a square of grey texture that moves from picture to picture
  function automatic tb_picture figure_scene(input int width, input int height, input bit probe,
                                             input int salt, input int x, input int y,
                                             input int size, input int stream = 0);
    tb_picture pic = new(width, height);
    pic.flat(128, 128, 128);
    for (int row = y; row < y + size && row < height; row++)
    for (int col = x; col < x + size && col < width; col++)
    if (row >= 0 && col >= 0)
      pic.luma[row*width+col] = 8'(80 + pic.texture_at(col - x, row - y, 7) * 3 / 8);
    pic.add_noise(rng, 3);
    if (probe) binary_patch(pic, 16 * ProbeColumn[stream], 0, 16, height, salt);
    return pic;
  endfunction

  // the scene with one MB column brighter by ShadeOffset, a SAD of about 256 x ShadeOffset
  function automatic tb_picture shaded_scene(input int width, input int height, input int salt);
    tb_picture pic = scene(width, height, 1'b0, salt);
    for (int row = 0; row < height; row++)
    for (int col = 16 * ShadeColumn; col < 16 * ShadeColumn + 16; col++)
    pic.luma[row*width+col] = pic.luma[row*width+col] + 8'(ShadeOffset);
    return pic;
  endfunction

  function automatic void binary_patch(input tb_picture pic, input int x0, input int y0,
                                       input int w, input int h, input int salt);
    for (int row = y0; row < y0 + h && row < pic.height; row++)
    for (int col = x0; col < x0 + w && col < pic.width; col++)
    pic.luma[row*pic.width+col] = pic.lattice(col, row, salt) >= 128 ? 8'd255 : 8'd0;
  endfunction

  // vertical stripes of period 8, so that a shift of one pixel changes a quarter of them
  function automatic void stripes(input tb_picture pic, input int x0, input int y0, input int w,
                                  input int h);
    for (int row = y0; row < y0 + h; row++) begin
      for (int col = x0; col < x0 + w; col++) begin
        if (row < 0 || row >= pic.height || col < 0 || col >= pic.width) continue;
        pic.luma[row*pic.width+col] = ((col - x0) % 8 < 4) ? 8'(DoorLow) : 8'(DoorHigh);
        if (row % 2 == 0 && col % 2 == 0) pic.set_chroma(col / 2, row / 2, 90, 170);
      end
    end
  endfunction

  // what the interface says of each stream's history, kept as the jobs complete

  bit hist_valid[2];
  bit prev_known[2];
  int unsigned prev_base[2];
  bit ref_known[2];
  tb_stream_cfg ref_cfg[2];
  byte unsigned prev_map[2][$];

  // the ROI mask of each stream as the cases write it
  bit roi_mask[2][$];

  function automatic void forget(input int stream);
    hist_valid[stream] = 1'b0;
    prev_known[stream] = 1'b0;
    ref_known[stream]  = 1'b0;
    prev_map[stream].delete();
  endfunction

  // RESET_STATE with nothing of the stream queued
  task automatic restart(input int stream);
    tb_top.u_host.close_streams();
    tb_top.u_host.reg_write(ctx_addr(stream, CtxStreamCmd), 32'h1);
    tb_top.u_host.forget_stream(stream);
    forget(stream);
    tb_top.u_host.expect_reg(ctx_addr(stream, CtxState), 32'(1) << StateMmapHist, '0,
                             "STATE.MMAP_HIST after RESET_STATE");
  endtask

  function automatic bit maps_overlap(input tb_stream_cfg c, input int unsigned a,
                                      input int unsigned b);
    longint unsigned bytes = longint'(c.mmap_stride()) * c.mb_rows();
    return longint'(a) < longint'(b) + bytes && longint'(b) < longint'(a) + bytes;
  endfunction

  function automatic bit same_geometry(input tb_job job);
    tb_stream_cfg c = job.cfg;
    tb_stream_cfg r = ref_cfg[job.stream];
    return ref_known[job.stream] && c.width == r.width && c.height == r.height &&
        c.recon_stride == r.recon_stride && c.recon_base[0] == r.recon_base[0] &&
        c.recon_base[1] == r.recon_base[1];
  endfunction

  // an IDR picture is analysed only on a reference of its own geometry, which its window reads
  function automatic bit analysed(input tb_job job);
    return job.pic_type == PicP || (job.pic_type == PicIdr && same_geometry(job));
  endfunction

  function automatic bit has_history(input tb_job job);
    tb_stream_cfg c = job.cfg;
    int s = job.stream;
    if (!analysed(job) || !c.mode[ModeMmapEn] || !hist_valid[s] || !prev_known[s]) return 1'b0;
    if (!ref_known[s] || ref_cfg[s].width != c.width || ref_cfg[s].height != c.height) return 1'b0;
    return c.mmap_base == prev_base[s] || !maps_overlap(c, c.mmap_base, prev_base[s]);
  endfunction

  function automatic bit in_roi(input int stream, input int mb);
    if (!tb_top.u_host.cfg[stream].mode[ModeRoiEn]) return 1'b1;
    return mb < roi_mask[stream].size() && roi_mask[stream][mb];
  endfunction

  // probe MBs without and with history, those that rose by LEVEL_STEP, and the MBs of the last
  // early close that were moving in the old map
  int probes[2] = '{0, 0};
  int probes_stepped[2] = '{0, 0};
  int early_old_moving = 0;

  // Every byte of the map against the level rules, which need no model. With history the level
  // rises by at most LEVEL_STEP, and a probe MB rises by that much unless the search explains
  // it. Without history a moving probe MB starts from level 0, and a still one takes its own SAD
  // level, which the noise holds at the top.
  function automatic void check_levels(input tb_job job, input bit history, input bit probe,
                                       output int jumped);
    tb_stream_cfg c = job.cfg;
    int s = job.stream;
    int cols = c.mb_cols();
    bit early = job.status inside {StAborted, StRingFull, StRingError};
    int step = int'(c.pre_hist[LevelStepLsb+:4]);
    jumped = 0;
    if (job.mmap.size() != cols * c.mb_rows()) begin
      fail($sformatf(
           "%s: motion map of %0d bytes, expected %0d",
           job.describe(),
           job.mmap.size(),
           cols * c.mb_rows()
           ));
      return;
    end
    if (history && prev_map[s].size() != job.mmap.size()) begin
      fail($sformatf("%s: no earlier map of the stream to compare the levels with", job.describe()
           ));
      return;
    end
    foreach (job.mmap[mb]) begin
      int x = mb % cols;
      int y = mb / cols;
      bit mb_history = history && !(y >= job.mmap_read_failed[0] &&
                                    y < job.mmap_read_failed[0] + job.mmap_read_failed[1]);
      byte unsigned now = job.mmap[mb];
      int level = int'(now >> LevelLsb);
      int old = mb_history ? int'(prev_map[s][mb] >> LevelLsb) : 0;
      int top = (old + step > LevelMax) ? LevelMax : old + step;
      if (job.write_failed(c.mmap_base + 32'(y * c.mmap_stride() + x))) continue;
      if (early && mb >= job.mbs) begin
        byte unsigned expected = 8'(old << LevelLsb) | 8'(in_roi(
            s, mb
        )) << RoiBit | 8'(job.pic_type == PicP) << SkipBit;
        if (mb_history) early_old_moving += int'(prev_map[s][mb][MovingBit]);
        if (now != expected)
          fail($sformatf(
               "%s: MB (%0d, %0d) after the %0d committed MBs wrote %02h over %02h, expected %02h (%s level, moving clear)",
               job.describe(),
               x,
               y,
               job.mbs,
               now,
               prev_map[s].size() ? prev_map[s][mb] : 8'h00,
               expected,
               pick(
                   mb_history, "old", "zero"
               )
               ));
        continue;
      end
      if (now[RoiBit] != in_roi(s, mb))
        fail($sformatf(
             "%s: ROI bit of MB (%0d, %0d) is %0d, the mask holds %0d",
             job.describe(),
             x,
             y,
             now[RoiBit],
             in_roi(
                 s, mb
             )
             ));
      if (mb < job.model_flags.size() && (job.model_flags[mb] & ModelFlagCommitted) != 0 &&
          ((job.model_flags[mb] & ModelFlagHistory) != 0) != mb_history)
        fail($sformatf(
             "%s: the model decides MB (%0d, %0d) %0s history, the rules %0s",
             job.describe(),
             x,
             y,
             pick(
                 (job.model_flags[mb] & ModelFlagHistory) != 0, "with", "without"
             ),
             pick(
                 mb_history, "give it history", "give it none"
             )
             ));
      if (job.parsed && mb < job.mb_kind.size() && now[SkipBit] != (job.mb_kind[mb] == KindPSkip))
        fail($sformatf(
             "%s: skip bit of MB (%0d, %0d) is %0d, the MB is %0sP_Skip in the stream",
             job.describe(),
             x,
             y,
             now[SkipBit],
             pick(
                 job.mb_kind[mb] == KindPSkip, "", "not "
             )
             ));
      jumped += int'(level > top);
      if (probe && x == ProbeColumn[s]) begin
        probes[mb_history]++;
        // without history a moving probe starts from level 0 and a still one from its SAD
        probes_stepped[mb_history] += int'(mb_history ?
            level == top : level == (now[MovingBit] ? 0 : LevelMax));
      end
      if (mb_history && level > top)
        fail($sformatf(
             "%s: level of MB (%0d, %0d) rose from %0d to %0d with history, expected %0d at most",
             job.describe(),
             x,
             y,
             old,
             level,
             top
             ));
      else if (probe && x == ProbeColumn[s] && mb_history && level != top && level != old)
        fail($sformatf(
             "%s: probe MB (%0d, %0d) has level %0d after %0d with history, expected %0d or %0d",
             job.describe(),
             x,
             y,
             level,
             old,
             top,
             old
             ));
      else if (probe && x == ProbeColumn[s] && !mb_history &&
               level != (now[MovingBit] ? 0 : LevelMax))
        fail($sformatf(
             "%s: probe MB (%0d, %0d) has level %0d without history, expected %0d",
             job.describe(),
             x,
             y,
             level,
             now[MovingBit] ? 0 : LevelMax
             ));
    end
  endfunction

  // the history rules for a job just checked by the host, then STATE.MMAP_HIST and MMAP_PREV
  task automatic note(input tb_job job, input bit probe, input int expect_history = -1);
    tb_stream_cfg c = job.cfg;
    int s = job.stream;
    bit coded = !(job.status inside {StAbortedQueued, StRingNoRoom});
    bit history = has_history(job);
    bit looked = coded && analysed(job) && c.mode[ModeMmapEn];
    int jumped = 0;
    logic [31:0] state;
    logic [31:0] base;
    if (expect_history >= 0 && history != expect_history[0])
      fail($sformatf(
           "%s: the case expects the picture %0s history, the rules give it %0s",
           job.describe(),
           pick(
               expect_history[0], "with", "without"
           ),
           pick(
               history, "history", "none"
           )
           ));
    early_old_moving = 0;
    if (looked) check_levels(job, history, probe, jumped);
    $display("tb_top: %s: %s, history %0d, %0d MBs above the history bound", job.describe(), pick(
             looked, "analysed with the map", "map not checked"), history, jumped);
    if (coded) begin
      hist_valid[s] = analysed(job) && c.mode[ModeMmapEn] && !job.mmap_write_failed;
      prev_known[s] = 1'b1;
      prev_base[s]  = c.mmap_base;
      ref_known[s]  = 1'b1;
      ref_cfg[s]    = c;
      if (c.mode[ModeMmapEn]) prev_map[s] = job.mmap;
    end
    if (tb_top.u_host.later_job_of(s) || !prev_known[s]) return;
    tb_top.u_host.reg_read(ctx_addr(s, CtxState), state);
    tb_top.u_host.reg_read(ctx_addr(s, CtxMmapPrev), base);
    if (state[StateMmapHist] != hist_valid[s] || base != prev_base[s])
      fail($sformatf(
           "%s: STATE.MMAP_HIST %0d and MMAP_PREV %08h, expected %0d and %08h",
           job.describe(),
           state[StateMmapHist],
           base,
           hist_valid[s],
           prev_base[s]
           ));
  endtask

  task automatic encode(input int stream, input tb_picture pic, input bit probe, input string label,
                        output tb_job job, input int expect_history = -1, input int qp = Qp);
    tb_top.encode(stream, pic, qp, 1'b0, label, job);
    note(job, probe, expect_history);
  endtask

  function automatic void expect_type(input tb_job job, input int pic_type);
    if (job.pic_type != pic_type)
      fail($sformatf(
           "%s: %s, expected %s",
           job.describe(),
           pic_type_name(
               job.pic_type
           ),
           pic_type_name(
               pic_type
           )
           ));
  endfunction

  function automatic tb_stream_cfg map_cfg(input int stream, input int width, input int height,
                                           input int unsigned ring);
    tb_stream_cfg cfg = tb_top.stream_cfg(stream, width, height, ring);
    cfg.mode = 1 << ModeMmapEn;
    return cfg;
  endfunction

  // The history settings are written even where they equal the reset values, so that the cases
  // decide with the settings that the model is given whatever the reset values.
  task automatic start_stream(input int stream, input tb_stream_cfg cfg);
    tb_top.open_stream(stream, cfg);
    write_history_settings(stream, cfg);
  endtask

  task automatic reprogram(input int stream, input tb_stream_cfg cfg);
    tb_top.u_host.program_stream(stream, cfg);
    write_history_settings(stream, cfg);
  endtask

  task automatic write_history_settings(input int stream, input tb_stream_cfg cfg);
    tb_top.u_host.reg_write(ctx_addr(stream, CtxPreHist), cfg.pre_hist);
    tb_top.u_host.reg_write(ctx_addr(stream, CtxPreCold), cfg.pre_cold);
  endtask

  // the stream's context with only its map base moved, which poisons the new map
  task automatic move_map(input int stream, input int unsigned base);
    tb_stream_cfg cfg = tb_top.u_host.cfg[stream].copy();
    cfg.mmap_base = base;
    reprogram(stream, cfg);
  endtask

  // cases

  // A probe, the picture that takes the column back, a still picture and a probe again, so that
  // the still picture brings the level down before the second probe. The first probe has the
  // history that the case expects after its change, the rest have it in any case.
  task automatic probe_run(input int stream, input int first, input int count, input string label,
                           input int first_history, input int phase = 0);
    tb_stream_cfg c = tb_top.u_host.cfg[stream];
    tb_job job;
    for (int k = 0; k < count; k++) begin
      bit probe = (k + phase) % 3 == 0;
      encode(stream, scene(c.width, c.height, probe, first + k, stream), probe, $sformatf(
             "%s picture %0d%s", label, k, pick(probe, " (probe)", "")), job,
             k == 0 ? first_history : 1);
    end
  endtask

  // the map updated in place, then two buffers in turn with another LEVEL_STEP
  task automatic run_buffers();
    tb_stream_cfg cfg = map_cfg(0, 64, 64, LargeRing);
    int unsigned buffers[2] = '{cfg.mmap_base + 32'h0000_1000, cfg.mmap_base};
    tb_job job;
    start_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    encode(0, scene(64, 64, 1'b0, 0), 1'b0, "IDR picture", job, 0);
    probe_run(0, 1, 6, "in place", 0);
    for (int k = 0; k < 7; k++) begin
      bit probe = k % 3 == 0;
      tb_stream_cfg moved = tb_top.u_host.cfg[0].copy();
      moved.mmap_base = buffers[k%2];
      moved.pre_hist[LevelStepLsb+:4] = 4'(LevelStepOther);
      reprogram(0, moved);
      encode(0, scene(64, 64, probe, 10 + k), probe, $sformatf(
             "buffer %0d picture %0d%s", k % 2, k, pick(probe, " (probe)", "")), job, 1);
    end
    tb_top.u_host.close_streams();
  endtask

  // NOISE_FLOOR after a picture that was not analysed
  function automatic void expect_floor_max(input tb_job job);
    int floor_max = int'(job.cfg.pre_floor >> 16);
    if (!job.floor_read)
      fail($sformatf("%s: NOISE_FLOOR not read after the picture", job.describe()));
    else if (job.floor_seen !== 32'(floor_max))
      fail($sformatf(
           "%s: NOISE_FLOOR %0d, expected FLOOR_MAX %0d", job.describe(), job.floor_seen, floor_max
           ));
  endfunction

  // The shaded column of a P picture without history must be decided against the cold threshold
  // of FLOOR_MAX. Its SAD level lies above the cold threshold of the smallest measured floor (64),
  // so a moving bit there shows a floor measured on a picture that was not analysed.
  function automatic void expect_cold_shade(input tb_job job);
    tb_stream_cfg c = job.cfg;
    int cols = c.mb_cols();
    int low_threshold = ((64 * int'(c.pre_cold[7:0])) >> 4) + int'(c.pre_cold >> 16);
    if (job.mmap.size() != cols * c.mb_rows()) return;
    for (int y = 0; y < c.mb_rows(); y++) begin
      int mb = y * cols + ShadeColumn;
      int level = int'(job.mmap[mb] >> LevelLsb);
      if (job.mmap[mb][MovingBit] || 256 * level <= low_threshold)
        fail($sformatf(
             "%s: shaded MB (%0d, %0d) has level %0d and moving bit %0d, expected a SAD above %0d and not moving under the cold threshold of FLOOR_MAX",
             job.describe(),
             ShadeColumn,
             y,
             level,
             job.mmap[mb][MovingBit],
             low_threshold
             ));
    end
  endfunction

  // each rule that takes the history away, and the pictures after it that have it again
  task automatic run_rules();
    tb_stream_cfg cfg = map_cfg(0, 64, 64, LargeRing);
    tb_job job;
    start_stream(0, cfg);
    tb_top.u_host.enable(1'b1);

    // first P picture
    encode(0, scene(64, 64, 1'b0, 0), 1'b0, "IDR picture", job, 0);
    probe_run(0, 1, 4, "first P", 0);

    // geometry change: the IDR picture after it is not analysed, so the P picture after that
    // has no history and takes its floor from FLOOR_MAX
    tb_top.u_host.u_out.split_stream(0);
    cfg = cfg.copy();
    cfg.height = 48;
    start_stream(0, cfg);
    encode(0, scene(64, 48, 1'b0, 10), 1'b0, "IDR picture after the size change", job, 0);
    expect_type(job, PicIdr);
    expect_floor_max(job);
    encode(0, shaded_scene(64, 48, 11), 1'b0, "first P picture after the size change", job, 0);
    expect_type(job, PicP);
    expect_cold_shade(job);
    probe_run(0, 12, 4, "size changed", 1);

    // MMAP_EN off, then on
    cfg = cfg.copy();
    cfg.mode = 0;
    start_stream(0, cfg);
    encode(0, scene(64, 48, 1'b0, 20), 1'b0, "MMAP_EN clear", job, 0);
    cfg = cfg.copy();
    cfg.mode = 1 << ModeMmapEn;
    start_stream(0, cfg);
    probe_run(0, 21, 4, "MMAP_EN set again", 0);

    // a base one row past the last map, which overlaps it, then a base that ends where the
    // last map begins
    move_map(0, cfg.mmap_base + 32'(cfg.mmap_stride()));
    probe_run(0, 30, 3, "overlapping map", 0);
    move_map(0, tb_top.u_host.cfg[0].mmap_base - 32'(cfg.mmap_stride() * cfg.mb_rows()));
    probe_run(0, 40, 1, "adjacent map", 1);
    tb_top.u_host.close_streams();
  endtask

  // a failed write of map row 1, then the IDR picture after it, analysed without history
  task automatic run_write_error();
    tb_stream_cfg cfg = map_cfg(0, 64, 64, LargeRing);
    tb_job job;
    int unsigned lo;
    logic [31:0] address;
    logic [31:0] info;
    start_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    encode(0, scene(64, 64, 1'b0, 0), 1'b0, "IDR picture", job, 0);
    probe_run(0, 1, 3, "first P", 0);

    job = tb_top.u_host.new_job(0, scene(64, 64, 1'b1, 4), Qp,
                                "P picture with a failed motion map write (probe)");
    job.expect_status = StWriteError;
    lo = cfg.mmap_base + cfg.mmap_stride();
    tb_top.u_host.u_mem.add_error(1'b1, lo, lo + 15, RespSlverr, 1'b1);
    tb_top.u_host.submit(job);
    tb_top.u_host.wait_job(job);
    tb_top.u_host.u_mem.clear_errors();
    if (!job.mmap_write_failed) fail($sformatf("%s: no motion map burst failed", job.describe()));
    tb_top.u_host.reg_read(RegBusErrAddr, address);
    tb_top.u_host.reg_read(RegBusErrInfo, info);
    if (info !== (32'h8000_0000 | 32'(1) << BusErrIsWrite | 32'(WriteMmap) << BusErrClientLsb |
                  32'(RespSlverr)) || address != lo)
      fail($sformatf(
           "%s: BUS_ERR_ADDR %08h BUS_ERR_INFO %08h, expected a motion map write at %08h",
           job.describe(),
           address,
           info,
           lo
           ));
    tb_top.u_host.reg_write(RegIrqStatus, 32'(1) << IrqBusError);
    note(job, 1'b1, 1);

    // the next picture is IDR because the write failed, and pre-analysis runs on it
    job = tb_top.u_host.new_job(0, scene(64, 64, 1'b1, 5), Qp,
                                "IDR picture after the map write error (probe)");
    tb_top.u_host.submit(job);
    tb_top.u_host.wait_job(job);
    expect_type(job, PicIdr);
    note(job, 1'b1, 0);
    probe_run(0, 6, 3, "after the map write error", 1, 1);
    tb_top.u_host.close_streams();
  endtask

  // the reads of map row 2 fail in a six-row P picture
  task automatic run_read_error();
    tb_stream_cfg cfg = map_cfg(0, 64, 96, LargeRing);
    tb_job job;
    int unsigned lo;
    logic [31:0] address;
    logic [31:0] info;
    start_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    encode(0, scene(64, 96, 1'b0, 0), 1'b0, "IDR picture", job, 0);
    probe_run(0, 1, 3, "first P", 0);

    job = tb_top.u_host.new_job(0, scene(64, 96, 1'b1, 4), Qp,
                                "P picture with a failed motion map read (probe)");
    job.expect_status = StReadError;
    lo = cfg.mmap_base + 2 * cfg.mmap_stride();
    tb_top.u_host.fail_map_rows(job, 2, 1);
    tb_top.u_host.submit(job);
    tb_top.u_host.wait_job(job);
    tb_top.u_host.u_mem.clear_errors();
    expect_type(job, PicP);
    if (job.fillers != 0)
      fail($sformatf(
           "%s: CPL_FILLERS %0d, expected none for a map read error", job.describe(), job.fillers));
    tb_top.u_host.reg_read(RegBusErrAddr, address);
    tb_top.u_host.reg_read(RegBusErrInfo, info);
    if (info !== (32'h8000_0000 | 32'(ReadMmap) << BusErrClientLsb | 32'(RespSlverr)) ||
        address != lo)
      fail($sformatf(
           "%s: BUS_ERR_ADDR %08h BUS_ERR_INFO %08h, expected a motion map read at %08h",
           job.describe(),
           address,
           info,
           lo
           ));
    tb_top.u_host.reg_write(RegIrqStatus, 32'(1) << IrqBusError);
    note(job, 1'b1, 1);

    // the map it wrote is history for the next picture, which is P
    job =
        tb_top.u_host.new_job(0, scene(64, 96, 1'b0, 5), Qp, "P picture after the map read error");
    tb_top.u_host.submit(job);
    tb_top.u_host.wait_job(job);
    expect_type(job, PicP);
    note(job, 1'b0, 1);
    probe_run(0, 6, 3, "after the map read error", 1, 2);
    tb_top.u_host.close_streams();
  endtask

  // slices capped at 800 bytes in P pictures with history, each replay refetching from an MB
  // behind the map row that the search has reached, at 1-cycle reads and again at long reads
  task automatic run_cap_replay();
    tb_stream_cfg cfg = map_cfg(0, 64, 64, LargeRing);
    tb_job jobs[2][CapPictures];
    int replays = 0;
    int crossing = 0;
    cfg.slice_cap = 800;
    start_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    for (int pass = 0; pass < 2; pass++) begin
      rng = new(seed);
      if (pass == 1) begin
        restart(0);
        tb_top.u_host.u_mem.set_read_latency(100, 150);
        tb_top.u_host.u_mem.set_read_gaps(10);
        tb_top.u_host.u_mem.set_write_backpressure(20);
        tb_top.u_host.u_mem.set_b_latency(1, 40);
      end
      for (int k = 0; k < CapPictures; k++) begin
        bit probe = k % 3 == 1;
        tb_top.encode(
            0, figure_scene(64, 64, probe, k, 4 + 6 * k, 8 + 4 * k, 24), 12, 1'b0, $sformatf(
            "pass %0d capped picture %0d%s", pass, k, pick(probe, " (probe)", "")), jobs[pass][k]);
        note(jobs[pass][k], probe, k <= 1 ? 0 : 1);
      end
    end
    tb_top.u_host.close_streams();

    for (int k = 0; k < CapPictures; k++) begin
      tb_job a = jobs[0][k];
      tb_job b = jobs[1][k];
      if (k > 1) begin
        replays += a.model_cap_replays;
        foreach (a.slice_first[n]) crossing += int'(n > 0 && a.slice_first[n] % 4 != 0);
      end
      // the IDR picture without a reference writes no map, which holds other bytes in each pass
      if (!tb_top.same_bytes(
              a.stream_bytes, b.stream_bytes
          ) || (k > 0 && !tb_top.same_bytes(
              a.mmap, b.mmap
          )))
        fail($sformatf(
             "capped picture %0d: %0d and %0d bytes at 1-cycle and long reads; bytes or motion map differ",
             k,
             a.bytes,
             b.bytes
             ));
    end
    $display("TB_METRIC: hist_cap_replays=%0d", replays);
    $display("TB_METRIC: hist_cap_slices_inside_rows=%0d", crossing);
    if (replays == 0) fail("P pictures with history: no cap replay in the model, expected some");
    if (crossing == 0)
      fail(
          "P pictures with history: no slice starts after the first MB of a row, so no replay went back a map row");
  endtask

  // main and preview in turn, the main map updated in place and the preview map in two buffers,
  // each stream with its probes in a column and at a phase of its own
  task automatic run_streams();
    tb_stream_cfg main_cfg = map_cfg(0, 64, 64, LargeRing);
    tb_stream_cfg preview_cfg = map_cfg(1, 64, 32, LargeRing);
    int unsigned buffers[2] = '{preview_cfg.mmap_base, preview_cfg.mmap_base + 32'h0000_0800};
    start_stream(0, main_cfg);
    start_stream(1, preview_cfg);
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < StreamRounds; k++) begin
      tb_job jobs[2];
      bit probe[2] = '{k % 3 == 1, k % 3 == 2};
      move_map(1, buffers[k%2]);
      jobs[0] = tb_top.u_host.new_job(
          0,
          scene(
              64, 64, probe[0], k, 0
          ),
          Qp,
          $sformatf(
              "main picture %0d%s", k, pick(probe[0], " (probe)", ""))
      );
      jobs[1] = tb_top.u_host.new_job(
          1,
          scene(
              64, 32, probe[1], 50 + k, 1
          ),
          Qp + 2,
          $sformatf(
              "preview picture %0d%s", k, pick(probe[1], " (probe)", ""))
      );
      tb_top.u_host.submit(jobs[0]);
      tb_top.u_host.submit(jobs[1]);
      for (int s = 0; s < 2; s++) begin
        tb_top.u_host.wait_job(jobs[s]);
        note(jobs[s], probe[s], k <= 1 ? 0 : 1);
      end
    end
    tb_top.u_host.close_streams();
  endtask

  // DR-12: a figure walks in and stands at the door for ten pictures, swaying by one pixel, which
  // the integer search explains, so its MBs keep their level and stay flagged
  function automatic int door_x(input int index);
    int sway[4] = '{0, 1, 0, -1};
    if (index < DoorWalk) return DoorX - DoorStep * (DoorWalk - index);
    return DoorX + sway[(index-DoorWalk)%4];
  endfunction

  task automatic run_door();
    tb_stream_cfg cfg = map_cfg(0, DoorWidth, DoorHeight, LargeRing);
    int cols = cfg.mb_cols();
    int covered = 0;
    int flagged = 0;
    int standing_covered = 0;
    int standing_flagged = 0;
    start_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < DoorStill + DoorWalk + DoorStand; k++) begin
      tb_picture pic = new(DoorWidth, DoorHeight);
      tb_job job;
      int figure = k - DoorStill;
      int x = door_x(figure);
      int picture_covered = 0;
      int picture_flagged = 0;
      string levels = "";
      pic.texture(0, 0, 11);
      if (figure >= 0) stripes(pic, x, DoorY, DoorFigureWidth, DoorFigureHeight);
      pic.add_noise(rng, 3);
      encode(0, pic, 1'b0, $sformatf(
             "door picture %0d, figure %s", k, pick(figure < 0, "away", $sformatf("at x %0d", x))),
             job, k <= 1 ? 0 : 1);
      if (figure < 0 || job.mmap.size() != cols * cfg.mb_rows()) continue;
      if (figure > 0 && x == door_x(figure - 1)) continue;
      foreach (job.mmap[mb]) begin
        int mb_x = 16 * (mb % cols);
        int mb_y = 16 * (mb / cols);
        int left = x < 0 ? 0 : x;
        if (left < mb_x + 16 && x + DoorFigureWidth > mb_x && DoorY < mb_y + 16 &&
            DoorY + DoorFigureHeight > mb_y) begin
          picture_covered++;
          picture_flagged += job.mmap[mb][MovingBit];
          levels = {levels, $sformatf(" %0d", job.mmap[mb] >> LevelLsb)};
        end
      end
      $display("tb_top: door picture %0d: %0d of %0d figure MBs flagged, levels%s", k,
               picture_flagged, picture_covered, levels);
      covered += picture_covered;
      flagged += picture_flagged;
      if (figure >= DoorWalk) begin
        standing_covered += picture_covered;
        standing_flagged += picture_flagged;
      end
      if (100 * picture_flagged < 95 * picture_covered)
        fail($sformatf(
             "%s: %0d of %0d MBs under the moving figure flagged, expected 95%%",
             job.describe(),
             picture_flagged,
             picture_covered
             ));
    end
    tb_top.u_host.close_streams();
    $display("TB_METRIC: door_flagged_percent=%0d", covered ? 100 * flagged / covered : 0);
    $display("TB_METRIC: door_standing_flagged_percent=%0d",
             standing_covered ? 100 * standing_flagged / standing_covered : 0);
  endtask

  // DR-16: early closes of a P and of an IDR picture carry the old level into the map, with the
  // moving bit clear and the skip and ROI bits of the closed picture

  // ROI mask of every other MB column, shifted by one column when phase is set
  task automatic set_roi(input int stream, input bit phase);
    tb_stream_cfg c = tb_top.u_host.cfg[stream];
    int row_bytes = 16 * ((c.mb_cols() + 127) / 128);
    roi_mask[stream].delete();
    for (int y = 0; y < c.mb_rows(); y++) begin
      for (int b = 0; b < row_bytes; b++) begin
        byte unsigned mask = '0;
        for (int i = 0; i < 8; i++) mask[i] = ((8 * b + i) % 2) ^ phase;
        tb_top.u_host.u_mem.write_byte(c.roi_base + 32'(y * row_bytes + b), mask);
      end
      for (int x = 0; x < c.mb_cols(); x++) roi_mask[stream].push_back(x % 2 ^ phase);
    end
  endtask

  // the old map had moving MBs where the early close wrote, so the cleared moving bit shows
  function automatic void expect_old_moving(input tb_job job);
    $display("tb_top: %s: %0d MBs of the early close were moving in the old map", job.describe(),
             early_old_moving);
    if (early_old_moving == 0)
      fail($sformatf("%s: no MB of the early close was moving in the old map", job.describe()));
  endfunction

  // the picture, aborted a share of the last picture's run time after it starts
  task automatic aborted(input tb_picture pic, input bit force_idr, input longint unsigned span,
                         input string label, output tb_job job);
    job = tb_top.u_host.new_job(0, pic, Qp, label);
    job.force_idr = force_idr;
    tb_top.u_host.submit(job);
    tb_top.u_host.wait_busy(job, 4000);
    repeat (span) @(posedge tb_top.clk);
    tb_top.u_host.abort(job, AbortRunning);
    tb_top.u_host.wait_job(job);
    if (job.status != StAborted || job.mbs >= job.cfg.mb_cols() * job.cfg.mb_rows())
      fail($sformatf(
           "%s: %s after %0d MBs, expected the abort to close the picture early",
           job.describe(),
           status_name(
               job.status
           ),
           job.mbs
           ));
  endtask

  task automatic run_abort();
    tb_stream_cfg cfg = map_cfg(0, 64, 128, LargeRing);
    tb_job job;
    longint unsigned span;
    cfg.mode = 1 << ModeMmapEn | 1 << ModeRoiEn;
    start_stream(0, cfg);
    set_roi(0, 1'b0);
    tb_top.u_host.enable(1'b1);
    encode(0, scene(64, 128, 1'b0, 0), 1'b0, "IDR picture", job, 0);
    encode(0, scene(64, 128, 1'b0, 1), 1'b0, "first P picture", job, 0);
    encode(0, figure_scene(64, 128, 1'b0, 2, 8, 84, 32), 1'b0, "P picture with a figure", job, 1);
    span = (job.done_cycle - job.submit_cycle) / 3;

    // the figure moves on in a P picture that is closed early, under a new ROI mask
    set_roi(0, 1'b1);
    aborted(figure_scene(64, 128, 1'b0, 3, 20, 80, 32), 1'b0, span,
            "P picture with the figure, aborted", job);
    note(job, 1'b0, 1);
    expect_old_moving(job);

    // the IDR picture after it has history, and is closed early too
    set_roi(0, 1'b0);
    aborted(scene(64, 128, 1'b1, 4), 1'b1, span, "IDR picture after the abort (probe), aborted",
            job);
    note(job, 1'b1, 1);
    encode(0, scene(64, 128, 1'b0, 5), 1'b0, "IDR picture after the second abort", job, 1);
    expect_type(job, PicIdr);
    encode(0, scene(64, 128, 1'b1, 6), 1'b1, "P picture after the aborts (probe)", job, 1);
    tb_top.u_host.close_streams();
  endtask

  // the ring runs out in a P picture of noise above a figure, which is closed early
  task automatic run_ring_full();
    tb_stream_cfg cfg = map_cfg(0, 64, 64, SmallRing);
    tb_job job;
    tb_picture pic;
    cfg.mode = 1 << ModeMmapEn | 1 << ModeRoiEn;
    cfg.slice_cap = 800;
    start_stream(0, cfg);
    set_roi(0, 1'b0);
    tb_top.u_host.enable(1'b1);
    encode(0, scene(64, 64, 1'b0, 0), 1'b0, "IDR picture", job, 0);
    encode(0, scene(64, 64, 1'b0, 1), 1'b0, "first P picture", job, 0);
    encode(0, figure_scene(64, 64, 1'b0, 2, 8, 36, 24), 1'b0, "P picture with a figure", job, 1);

    set_roi(0, 1'b1);
    tb_top.u_host.hold_ring[0] = 1'b1;
    pic = figure_scene(64, 64, 1'b0, 3, 20, 34, 24);
    binary_patch(pic, 0, 0, 64, 32, 3);
    job = tb_top.u_host.new_job(0, pic, 0, "P picture of noise over the figure at QP 0, ring held");
    job.expect_status = StRingFull;
    tb_top.u_host.submit(job);
    tb_top.u_host.wait_job(job);
    tb_top.u_host.release_ring(0);
    tb_top.u_host.hold_ring[0] = 1'b0;
    note(job, 1'b0, 1);
    expect_old_moving(job);

    set_roi(0, 1'b0);
    encode(0, scene(64, 64, 1'b1, 4), 1'b1, "IDR picture after the full ring (probe)", job, 1);
    expect_type(job, PicIdr);
    encode(0, scene(64, 64, 1'b0, 5), 1'b0, "P picture after the full ring", job, 1);
    tb_top.u_host.close_streams();
  endtask

  function automatic void summary();
    $display("TB_METRIC: hist_probe_mbs_cold=%0d", probes[0]);
    $display("TB_METRIC: hist_probe_mbs_history=%0d", probes[1]);
    $display("TB_METRIC: hist_probe_mbs_history_stepped=%0d", probes_stepped[1]);
    if (probes_stepped[1] == 0 && probes[1] != 0)
      fail($sformatf("none of %0d probe MBs with history rose by LEVEL_STEP", probes[1]));
  endfunction

  task automatic run(input string name, input int run_seed);
    seed = run_seed;
    rng  = new(seed);
    case (name)
      "hist_buffers": run_buffers();
      "hist_rules": run_rules();
      "hist_write_error": run_write_error();
      "hist_read_error": run_read_error();
      "hist_cap_replay": run_cap_replay();
      "hist_streams": run_streams();
      "hist_door": run_door();
      "hist_abort": run_abort();
      "hist_ring_full": run_ring_full();
      default: fail($sformatf("no motion-map history case named %s", name));
    endcase
    summary();
  endtask

  initial begin
    wait (tb_top.case_module == tb_top.ModuleHist);
    run(tb_top.case_name, tb_top.seed);
    tb_top.case_done = 1'b1;
  end

endmodule
