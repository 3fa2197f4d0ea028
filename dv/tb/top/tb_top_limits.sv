module tb_top_limits;
  import tb_top_pkg::*;

  localparam int FirstIndex = 80;
  localparam int unsigned LargeRing = 32'h0001_1000;
  localparam int unsigned DeepRing = 32'h0004_0000;
  localparam int unsigned BigSourceBase = 32'h5000_0000;
  localparam int unsigned BigSourceSlot = 32'h0010_0000;
  localparam int unsigned BigSourceChroma = 32'h0008_0000;
  localparam int unsigned RejectLuma = 32'h4800_0000;
  localparam int unsigned RejectChroma = 32'h4801_0000;
  localparam int ModelBucketLevel = 12;
  localparam int KindPSkip = 0;
  localparam int KindPcm = 4;
  localparam int PredictedQpMin = 16;
  localparam int PreviewInFlight = 2;
  localparam int ContentWidth = 96;
  localparam int ContentHeight = 64;
  localparam int StepFrames = 8;
  localparam int StepAt = 4;
  localparam int FloorMax = 512;

  import "DPI-C" function int tb_top_model_check(input int params[ModelParams]);
  import "DPI-C" function int tb_top_model_field(input int index);

  int seed = 1;

  function automatic void fail(input string message);
    tb_top.u_host.fail(message);
  endfunction

  function automatic string name_of(input int index);
    case (index - FirstIndex)
      0: return "zero";
      1: return "flare";
      2: return "extremes";
      3: return "reject";
      4: return "vga";
      5: return "strip";
      6: return "rc_cap";
      7: return "rc_skip";
      8: return "rc_scene";
      9: return "rc_pcm_skip";
      default: return "unknown";
    endcase
  endfunction

  function automatic bit owns(input string name);
    for (int i = FirstIndex; i < FirstIndex + 20; i++) if (name_of(i) == name) return 1'b1;
    return 1'b0;
  endfunction

  task automatic encode(input int stream, input tb_picture pic, input int qp, input bit force_idr,
                        input string label, output tb_job job);
    tb_top.encode(stream, pic, qp, force_idr, label, job);
  endtask

  // content

  function automatic tb_picture flat_picture(input int width, input int height, input int value);
    tb_picture pic = new(width, height);
    pic.flat(value, value, value);
    return pic;
  endfunction

  // a dim night-mode scene with a lamp flare whose core saturates, no colour
  function automatic tb_picture flare_picture(input int width, input int height, input int cx,
                                              input int cy, input int radius, tb_rng rng);
    tb_picture pic = new(width, height);
    pic.texture(0, 0, 5);
    for (int row = 0; row < height; row++) begin
      for (int col = 0; col < width; col++) begin
        longint d2 = longint'(col - cx) * (col - cx) + longint'(row - cy) * (row - cy);
        int halo = int'(600 * longint'(radius) * radius / (longint'(radius) * radius + d2));
        pic.luma[row*width+col] =
            clip8(20 + int'(pic.luma[row*width+col]) / 3 + halo + rng.noise(4));
      end
    end
    foreach (pic.chroma[i]) pic.chroma[i] = 8'd128;
    return pic;
  endfunction

  function automatic int saturated_share(input tb_picture pic);
    int count = 0;
    foreach (pic.luma[i]) count += int'(pic.luma[i] == 8'd255);
    return 100 * count / pic.luma.size();
  endfunction

  // the levels that needed escapes, and the I_PCM MBs, of the pictures of a case
  function automatic void report_levels(input tb_job jobs[$]);
    int prefix14 = 0;
    int prefix15 = 0;
    int pcm = 0;
    foreach (jobs[k]) begin
      prefix14 += jobs[k].prefix14;
      prefix15 += jobs[k].prefix15;
      pcm += jobs[k].pcm_mbs;
    end
    $display("tb_top: level_prefix 14 %0d, level_prefix 15 %0d, I_PCM MBs %0d", prefix14, prefix15,
             pcm);
  endfunction

  task automatic encode_content(input tb_picture pic, input int qp, input bit force_idr,
                                input string label, input int pic_type, ref tb_job jobs[$]);
    tb_job job;
    encode(0, pic, qp, force_idr, label, job);
    tb_top.u_host.expect_pic_type(job, pic_type);
    jobs.push_back(job);
  endtask

  // an ordinary picture after the content, then the levels of the case
  task automatic close_content(input tb_job jobs[$], input int index);
    tb_job job;
    encode(0, tb_top.scene(ContentWidth, ContentHeight, index), 26, 1'b0, "textured picture after",
           job);
    tb_top.u_host.expect_pic_type(job, PicP);
    tb_top.u_host.close_streams();
    report_levels(jobs);
  endtask

  // all-zero, flare and saturated pictures at QP 0 and 51, then an ordinary picture after them
  task automatic run_zero();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, ContentWidth, ContentHeight, LargeRing);
    tb_job jobs[$];
    cfg.mode = 1 << ModeMmapEn;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < 4; k++) begin
      int qp = (k < 2) ? 0 : 51;
      encode_content(flat_picture(ContentWidth, ContentHeight, 0), qp, k == 2, $sformatf(
                     "all-zero %s at QP %0d", pick(k % 2 == 0, "IDR", "P"), qp),
                     (k % 2 == 0) ? PicIdr : PicP, jobs);
    end
    close_content(jobs, 1);
  endtask

  task automatic run_flare();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, ContentWidth, ContentHeight, LargeRing);
    tb_rng rng = new(seed);
    tb_job jobs[$];
    cfg.mode = 1 << ModeMmapEn;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    for (int pass = 0; pass < 2; pass++) begin
      int qp = pass ? 51 : 0;
      tb_picture pic = flare_picture(ContentWidth, ContentHeight, 58, 22, 14, rng);
      $display("tb_top: flare picture with %0d%% of luma at 255", saturated_share(pic));
      encode_content(pic, qp, pass == 1, $sformatf("flare IDR at QP %0d", qp), PicIdr, jobs);
      encode_content(flare_picture(ContentWidth, ContentHeight, 52, 26, 22, rng), qp, 1'b0,
                     $sformatf("grown flare P at QP %0d", qp), PicP, jobs);
      encode_content(flat_picture(ContentWidth, ContentHeight, 255), qp, 1'b0, $sformatf(
                     "saturated P at QP %0d", qp), PicP, jobs);
    end
    close_content(jobs, 1);
  endtask

  // P pictures that swing between 0 and 255, under a slice cap
  task automatic run_extremes();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, ContentWidth, ContentHeight, LargeRing);
    tb_rng rng = new(seed);
    tb_job jobs[$];
    int qps[6] = '{0, 0, 0, 51, 51, 0};
    int values[6] = '{0, 255, 0, 255, 0, -1};
    cfg.slice_cap = 1000;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < 6; k++) begin
      tb_picture pic = (values[k] < 0) ? flare_picture(
          ContentWidth, ContentHeight, 30, 40, 18, rng
      ) : flat_picture(
          ContentWidth, ContentHeight, values[k]
      );
      encode_content(
          pic, qps[k], 1'b0, $sformatf(
          "%s at QP %0d", pick(values[k] < 0, "flare", $sformatf("flat %0d", values[k])), qps[k]),
          k ? PicP : PicIdr, jobs);
    end
    close_content(jobs, 2);
  endtask

  // large pictures, with their sources outside the testbench's usual slots

  task automatic encode_big(input int stream, input tb_picture pic, input int qp,
                            input string label, output tb_job job);
    job = tb_top.u_host.new_job(stream, pic, qp, label);
    job.src_luma = BigSourceBase + 32'(job.serial % 4) * BigSourceSlot;
    job.src_chroma = job.src_luma + BigSourceChroma;
    tb_top.u_host.submit(job);
    tb_top.u_host.wait_job(job);
  endtask

  task automatic run_big(input int stream, input int width, input int height, input int pictures,
                         input int cap);
    tb_stream_cfg cfg = tb_top.stream_cfg(stream, width, height, DeepRing);
    tb_rng rng = new(seed);
    tb_job job;
    longint unsigned first_cycle;
    cfg.mode = 1 << ModeMmapEn;
    cfg.slice_cap = cap;
    // a pan raises the noise floor until every MB looks still, so the floor is clamped
    cfg.pre_floor = 32'(FloorMax) << 16 | 32'd32;
    tb_top.open_stream(stream, cfg);
    tb_top.u_host.enable(1'b1);
    first_cycle = tb_top.u_host.cycle;
    for (int k = 0; k < pictures; k++) begin
      tb_picture pic = tb_top.scene(width, height, k);
      pic.add_noise(rng, 2);
      encode_big(stream, pic, 28, $sformatf("%s picture %0d", cfg.geometry(), k), job);
      tb_top.u_host.expect_pic_type(job, k ? PicP : PicIdr);
    end
    $display("TB_METRIC: %s_cycles=%0d", cfg.geometry(), tb_top.u_host.cycle - first_cycle);
    tb_top.u_host.close_streams();
  endtask

  // submission checks

  class tb_limit_entry;
    string what;
    int code;
    tb_stream_cfg cfg;
    int unsigned luma = RejectLuma;
    int unsigned chroma = RejectChroma;
    int qp = 26;
  endclass

  tb_limit_entry entries[$];
  tb_stream_cfg  legal;

  function automatic tb_limit_entry entry(input string what, input int code);
    tb_limit_entry item = new();
    item.what = what;
    item.code = code;
    item.cfg  = legal.copy();
    entries.push_back(item);
    return item;
  endfunction

  // the largest picture with every other field legal
  function automatic void limit_size(tb_limit_entry item, input int width, input int height);
    item.cfg.width = width;
    item.cfg.height = height;
    item.cfg.src_stride = 16 * ((width + 15) / 16);
    item.cfg.recon_stride = item.cfg.coded_width();
    item.cfg.recon_base[0] = 32'h6000_0000;
    item.cfg.recon_base[1] = 32'h6100_0000;
    item.cfg.mmap_base = 32'h6200_0000;
    item.cfg.ring_base = 32'h6300_0000;
    item.cfg.ring_size = 32'h0004_0000;
    item.luma = 32'h6400_0000;
    item.chroma = 32'h6500_0000;
  endfunction

  // Each entry breaks one check, so the first failing check gives its code. Entries that
  // end in REJ_PARAM break only BUCKET_HIGH, to show that the fields before it pass.
  function automatic void build_entries();
    tb_limit_entry item;
    int unsigned   recon = legal.recon_bytes();
    int unsigned   mmap = legal.mmap_stride() * legal.mb_rows();
    int unsigned   luma = legal.src_stride * legal.height;
    int unsigned   chroma = luma / 2;
    int unsigned   minimum_ring = 4 * legal.mb_cols() * legal.mb_rows() + RingSlack;
    entries.delete();

    // sizes
    item = entry("odd width 65", StRejSize);
    item.cfg.width = 65;
    item = entry("odd height 33", StRejSize);
    item.cfg.height = 33;
    item = entry("width 62", StRejSize);
    item.cfg.width = 62;
    item = entry("width 0", StRejSize);
    item.cfg.width = 0;
    item = entry("width 2562", StRejSize);
    limit_size(item, 2562, 32);
    item = entry("height 30", StRejSize);
    item.cfg.height = 30;
    item = entry("height 2050", StRejSize);
    limit_size(item, 64, 2050);
    item = entry("odd width 65 and QP 52", StRejSize);
    item.cfg.width = 65;
    item.qp = 52;
    item = entry("2560x2048 with BUCKET_HIGH 101", StRejParam);
    limit_size(item, 2560, 2048);
    item.cfg.rc_ctrl = 101;
    item = entry("64x32 with BUCKET_HIGH 101", StRejParam);
    item.cfg.rc_ctrl = 101;

    // QP and its limits
    item = entry("QP 52", StRejQp);
    item.qp = 52;
    item = entry("QP 63", StRejQp);
    item.qp = 63;
    item = entry("QP_MIN 52", StRejQp);
    item.cfg.qp_min = 52;
    item.cfg.qp_max = 52;
    item = entry("QP_MAX 52", StRejQp);
    item.cfg.qp_max = 52;
    item = entry("QP_MAX 63", StRejQp);
    item.cfg.qp_max = 63;
    item = entry("QP_MIN 30 above QP_MAX 20", StRejQp);
    item.cfg.qp_min = 30;
    item.cfg.qp_max = 20;
    item = entry("QP 52 and JOB_SRC_LUMA off by 8", StRejQp);
    item.qp = 52;
    item.luma += 8;
    item = entry("QP 51 within QP_MIN and QP_MAX 51, BUCKET_HIGH 101", StRejParam);
    item.qp = 51;
    item.cfg.qp_min = 51;
    item.cfg.qp_max = 51;
    item.cfg.rc_ctrl = 101;

    // alignment
    item = entry("JOB_SRC_LUMA off by 8", StRejAlign);
    item.luma += 8;
    item = entry("JOB_SRC_CHROMA off by 4", StRejAlign);
    item.chroma += 4;
    item = entry("RECON_BASE0 off by 1", StRejAlign);
    item.cfg.recon_base[0] += 1;
    item = entry("RECON_BASE1 off by 2", StRejAlign);
    item.cfg.recon_base[1] += 2;
    item = entry("MMAP_BASE off by 8 with MMAP_EN", StRejAlign);
    item.cfg.mmap_base += 8;
    item = entry("ROI_BASE off by 4 with ROI_EN", StRejAlign);
    item.cfg.roi_base += 4;
    item.cfg.mode |= 1 << ModeRoiEn;
    item = entry("RING_BASE off by 8", StRejAlign);
    item.cfg.ring_base += 8;
    item = entry("SRC_STRIDE 72", StRejAlign);
    item.cfg.src_stride = 72;
    item = entry("RECON_STRIDE 72", StRejAlign);
    item.cfg.recon_stride = 72;
    item = entry("RING_SIZE off by 8", StRejAlign);
    item.cfg.ring_size += 8;
    item = entry("SRC_STRIDE 40 below the width and off by 8", StRejAlign);
    item.cfg.src_stride = 40;
    item = entry("MMAP_BASE off by 8 without MMAP_EN, BUCKET_HIGH 101", StRejParam);
    item.cfg.mmap_base += 8;
    item.cfg.mode = 0;
    item.cfg.rc_ctrl = 101;
    item = entry("ROI_BASE off by 4 without ROI_EN, BUCKET_HIGH 101", StRejParam);
    item.cfg.roi_base += 4;
    item.cfg.rc_ctrl = 101;

    // strides
    item = entry("SRC_STRIDE 48 below width 64", StRejStride);
    item.cfg.src_stride = 48;
    item = entry("RECON_STRIDE 48 below width 64", StRejStride);
    item.cfg.recon_stride = 48;
    item = entry("width 66 with RECON_STRIDE 64, below the coded width 80", StRejStride);
    item.cfg.width = 66;
    item.cfg.src_stride = 80;
    item.cfg.recon_stride = 64;
    item = entry("width 100 with SRC_STRIDE 96", StRejStride);
    item.cfg.width = 100;
    item.cfg.src_stride = 96;
    item.cfg.recon_stride = 112;
    item = entry("width 66 with SRC_STRIDE 80 and RECON_STRIDE 80, BUCKET_HIGH 101", StRejParam);
    item.cfg.width = 66;
    item.cfg.src_stride = 80;
    item.cfg.recon_stride = 80;
    item.cfg.rc_ctrl = 101;
    item = entry("SRC_STRIDE 48 and RECON_BASE1 on RECON_BASE0", StRejStride);
    item.cfg.src_stride = 48;
    item.cfg.recon_base[1] = item.cfg.recon_base[0];

    // every pair of written buffers, and every written buffer against each source plane
    item = entry("RECON_BASE1 in the last beat of buffer 0", StRejOverlap);
    item.cfg.recon_base[1] = legal.recon_base[0] + recon - 16;
    item = entry("RECON_BASE0 in the last beat of buffer 1", StRejOverlap);
    item.cfg.recon_base[0] = legal.recon_base[1] + recon - 16;
    item = entry("motion map in the last beat of buffer 0", StRejOverlap);
    item.cfg.mmap_base = legal.recon_base[0] + recon - 16;
    item = entry("ring in the last beat of buffer 0", StRejOverlap);
    item.cfg.ring_base = legal.recon_base[0] + recon - 16;
    item = entry("buffer 1 over the motion map's last beat", StRejOverlap);
    item.cfg.recon_base[1] = legal.mmap_base + mmap - 16;
    item = entry("buffer 1 over the ring's last beat", StRejOverlap);
    item.cfg.recon_base[1] = legal.ring_base + legal.ring_size - 16;
    item = entry("motion map over the ring's last beat", StRejOverlap);
    item.cfg.mmap_base = legal.ring_base + legal.ring_size - 16;
    item = entry("source luma over the last beat of buffer 0", StRejOverlap);
    item.luma = legal.recon_base[0] + recon - 16;
    item = entry("source chroma ending in the first beat of buffer 0", StRejOverlap);
    item.chroma = legal.recon_base[0] - chroma + 16;
    item = entry("buffer 1 over the last beat of source luma", StRejOverlap);
    item.cfg.recon_base[1] = RejectLuma + luma - 16;
    item = entry("buffer 1 on source chroma", StRejOverlap);
    item.cfg.recon_base[1] = RejectChroma;
    item = entry("motion map over the last beat of source luma", StRejOverlap);
    item.cfg.mmap_base = RejectLuma + luma - 16;
    item = entry("source chroma over the motion map's last beat", StRejOverlap);
    item.chroma = legal.mmap_base + mmap - 16;
    item = entry("source luma over the ring's last beat", StRejOverlap);
    item.luma = legal.ring_base + legal.ring_size - 16;
    item = entry("ring over the last beat of source chroma", StRejOverlap);
    item.cfg.ring_base = RejectChroma + chroma - 16;
    item = entry("buffer 1 on buffer 0 and a ring too small", StRejOverlap);
    item.cfg.recon_base[1] = legal.recon_base[0];
    item.cfg.ring_size = 32'h1000;
    item = entry("buffer 1 right after buffer 0, BUCKET_HIGH 101", StRejParam);
    item.cfg.recon_base[1] = legal.recon_base[0] + recon;
    item.cfg.rc_ctrl = 101;
    item = entry("motion map on buffer 0 without MMAP_EN, BUCKET_HIGH 101", StRejParam);
    item.cfg.mmap_base = legal.recon_base[0];
    item.cfg.mode = 0;
    item.cfg.rc_ctrl = 101;
    item = entry("source planes overlapping each other, BUCKET_HIGH 101", StRejParam);
    item.chroma = RejectLuma + 16;
    item.cfg.rc_ctrl = 101;
    item = entry("ring past the top of the address space over buffer 0 at 0, BUCKET_HIGH 101",
                 StRejParam);
    item.cfg.recon_base[0] = 0;
    item.cfg.ring_base = 32'hFFFF_0000;
    item.cfg.ring_size = 32'h0002_0000;
    item.cfg.rc_ctrl = 101;

    // ring and cap
    item = entry("RING_SIZE 16 below the uncapped minimum", StRejRing);
    item.cfg.ring_size = minimum_ring + NoCapBytes - 16;
    item = entry("RING_SIZE at the uncapped minimum, BUCKET_HIGH 101", StRejParam);
    item.cfg.ring_size = minimum_ring + NoCapBytes;
    item.cfg.rc_ctrl = 101;
    item = entry("SLICE_CAP 799", StRejRing);
    item.cfg.slice_cap = 799;
    item = entry("SLICE_CAP 1", StRejRing);
    item.cfg.slice_cap = 1;
    item = entry("SLICE_CAP 800 with RING_SIZE 16 below its minimum", StRejRing);
    item.cfg.slice_cap = 800;
    item.cfg.ring_size = minimum_ring + 800 - 16;
    item = entry("SLICE_CAP 800 with RING_SIZE at its minimum, BUCKET_HIGH 101", StRejParam);
    item.cfg.slice_cap = 800;
    item.cfg.ring_size = minimum_ring + 800;
    item.cfg.rc_ctrl = 101;
    item = entry("SLICE_CAP 65535 with RING_SIZE below its minimum", StRejRing);
    item.cfg.slice_cap = 65535;
    item.cfg.ring_size = 16 * ((minimum_ring + 65535) / 16);
    item = entry("SLICE_CAP 799 and BUCKET_HIGH 101", StRejRing);
    item.cfg.slice_cap = 799;
    item.cfg.rc_ctrl = 101;

    // parameters
    item = entry("BUCKET_HIGH 127", StRejParam);
    item.cfg.rc_ctrl = 127;
    item = entry("BUCKET_HIGH 101 with rate control on", StRejParam);
    item.cfg.rc_ctrl = 101;
    item.cfg.mode |= 1 << ModeRcEn;
    item.cfg.rc_target = 1000;
    item.cfg.rc_bucket = 4000;
  endfunction

  // the stream context as registers, without adding its buffers to the testbench's map
  task automatic write_context(input int stream, input tb_stream_cfg c);
    logic [31:0] qp_limits = 32'(c.qp_min) | 32'(c.qp_max) << 8 | 32'(c.row_step) << 16;
    tb_top.u_host.reg_write(ctx_addr(stream, CtxSize), 32'(c.height) << 16 | 32'(c.width));
    tb_top.u_host.reg_write(ctx_addr(stream, CtxSrcStride), c.src_stride);
    tb_top.u_host.reg_write(ctx_addr(stream, CtxReconStride), c.recon_stride);
    tb_top.u_host.reg_write(ctx_addr(stream, CtxReconBase0), c.recon_base[0]);
    tb_top.u_host.reg_write(ctx_addr(stream, CtxReconBase1), c.recon_base[1]);
    tb_top.u_host.reg_write(ctx_addr(stream, CtxMmapBase), c.mmap_base);
    tb_top.u_host.reg_write(ctx_addr(stream, CtxRoiBase), c.roi_base);
    tb_top.u_host.reg_write(ctx_addr(stream, CtxRingBase), c.ring_base);
    tb_top.u_host.reg_write(ctx_addr(stream, CtxRingSize), c.ring_size);
    tb_top.u_host.reg_write(ctx_addr(stream, CtxSliceCap), 32'(c.slice_cap));
    tb_top.u_host.reg_write(ctx_addr(stream, CtxMode), 32'(c.mode));
    tb_top.u_host.reg_write(ctx_addr(stream, CtxQpLimits), qp_limits);
    tb_top.u_host.reg_write(ctx_addr(stream, CtxRcTarget), c.rc_target);
    tb_top.u_host.reg_write(ctx_addr(stream, CtxRcBucket), c.rc_bucket);
    tb_top.u_host.reg_write(ctx_addr(stream, CtxRcCtrl), c.rc_ctrl);
  endtask

  function automatic int model_check(input tb_limit_entry item);
    tb_job job = new();
    int params[ModelParams];
    job.cfg = item.cfg;
    job.qp = item.qp;
    job.src_luma = item.luma;
    job.src_chroma = item.chroma;
    tb_top.u_host.u_out.model_params(job, params);
    return tb_top_model_check(params);
  endfunction

  task automatic reject(input tb_limit_entry item, input int stream);
    tb_job job = tb_top.u_host.new_job(stream, null, item.qp, item.what);
    int model_code = (item.code == StRejQueueFull) ? item.code : model_check(item);
    if (model_code != item.code)
      fail($sformatf(
           "%s: the model's check gives %s, the specification %s",
           item.what,
           status_name(
               model_code
           ),
           status_name(
               item.code
           )
           ));
    job.src_luma   = item.luma;
    job.src_chroma = item.chroma;
    write_context(stream, item.cfg);
    tb_top.u_host.submit_reject(job, item.code, item.what);
    tb_top.u_host.expect_reg(RegIrqStatus, 32'(1) << IrqReject, 32'(1) << IrqReject, {
                             item.what, ": IRQ_STATUS.REJECT"});
    tb_top.u_host.reg_write(RegIrqStatus, 32'(1) << IrqReject);
    tb_top.u_host.expect_reg(RegIrqStatus, 32'(1) << IrqReject, '0, {
                             item.what, ": IRQ_STATUS.REJECT after its clear"});
  endtask

  function automatic int pending_of(input int stream);
    int count = 0;
    foreach (tb_top.u_host.pending[i]) count += int'(tb_top.u_host.pending[i].stream == stream);
    return count;
  endfunction

  // a job of the stream that keeps coding while the other one is refused
  tb_job others[$];

  task automatic submit_other(input int stream);
    int index = others.size();
    tb_job job = tb_top.u_host.new_job(
        stream,
        tb_top.scene(
            64, 32, index
        ),
        30,
        $sformatf(
            "%s picture %0d", pick(stream, "preview", "main"), index)
    );
    tb_top.u_host.submit(job);
    others.push_back(job);
  endtask

  // every illegal job of one stream refused while the other stream's pictures keep coming
  task automatic reject_all(input int stream, tb_rng rng);
    logic [31:0] state_before;
    int count = 0;
    tb_top.u_host.drain();
    tb_top.u_host.reg_read(ctx_addr(stream, CtxState), state_before);
    build_entries();
    foreach (entries[n]) begin
      if (pending_of(1 - stream) < PreviewInFlight) begin
        submit_other(1 - stream);
        count++;
      end
      reject(entries[n], stream);
      repeat (rng.range(0, 600)) @(posedge tb_top.clk);
    end
    write_context(stream, legal);
    $display("tb_top: %0d illegal %s submissions refused while %0d %s pictures were submitted",
             entries.size(), pick(stream, "preview", "main"), count, pick(stream, "main", "preview"
             ));
    tb_top.u_host.expect_reg(ctx_addr(stream, CtxState), '1, state_before, $sformatf(
                             "STATE of stream %0d after its rejections", stream));
  endtask

  task automatic run_reject();
    tb_stream_cfg main = tb_top.stream_cfg(0, 64, 32, LargeRing);
    tb_stream_cfg preview = tb_top.stream_cfg(1, 64, 32, LargeRing);
    tb_job job;
    logic [31:0] status;
    tb_rng rng = new(seed);
    main.mode = 1 << ModeMmapEn;
    preview.mode = 1 << ModeMmapEn;
    tb_top.open_stream(0, main);
    tb_top.open_stream(1, preview);
    tb_top.u_host.enable(1'b1);
    encode(0, tb_top.scene(64, 32, 0), 26, 1'b0, "main picture before the rejections", job);

    legal = main;
    reject_all(0, rng);
    legal = preview;
    reject_all(1, rng);

    // a full queue, filled by preview jobs while the hand-over is held
    tb_top.u_host.drain();
    tb_top.u_host.enable(1'b0);
    tb_top.u_host.reg_read(RegStatus, status);
    for (int queued = int'(status[StatusQueueCountLsb+:3]); queued < QueueDepth; queued++)
      submit_other(1);
    begin
      tb_limit_entry full = new();
      full.what = "main job on a full queue";
      full.code = StRejQueueFull;
      full.cfg  = main.copy();
      tb_top.u_host.submit_reject(tb_top.u_host.new_job(0, null, 26, full.what), StRejQueueFull,
                                  full.what);
      full.what = "preview job on a full queue";
      tb_top.u_host.submit_reject(tb_top.u_host.new_job(1, null, 30, full.what), StRejQueueFull,
                                  full.what);
      full.what = "main job on a full queue with QP 52";
      full.qp   = 52;
      reject(full, 0);
    end
    tb_top.u_host.enable(1'b1);
    tb_top.u_host.drain();

    // the next main pictures are P pictures, the second at the QP limits
    encode(0, tb_top.scene(64, 32, 1), 26, 1'b0, "main picture after the rejections", job);
    tb_top.u_host.expect_pic_type(job, PicP);
    main.qp_min  = 51;
    main.qp_max  = 51;
    main.rc_ctrl = 100;
    tb_top.u_host.program_stream(0, main);
    encode(0, tb_top.scene(64, 32, 2), 51, 1'b0,
           "main picture at QP 51, QP_MIN 51, BUCKET_HIGH 100", job);
    tb_top.u_host.expect_pic_type(job, PicP);
    tb_top.u_host.drain();
    foreach (others[k])
      if (others[k].status != StOk || !others[k].modelled)
        fail($sformatf("%s: not coded and compared with the model", others[k].describe()));
    $display("tb_top: %0d pictures of the other stream coded and compared with the model",
             others.size());
    tb_top.u_host.close_streams();
  endtask

  // rate control

  function automatic tb_stream_cfg rate_cfg(input int width, input int height,
                                            input int unsigned target, input int unsigned bucket,
                                            input int high, input int threshold);
    tb_stream_cfg cfg = tb_top.stream_cfg(0, width, height, DeepRing);
    cfg.mode = 1 << ModeMmapEn | 1 << ModeRcEn;
    cfg.rc_target = target;
    cfg.rc_bucket = bucket;
    cfg.rc_ctrl = 32'(threshold) << 16 | 32'(high);
    return cfg;
  endfunction

  function automatic int picture_qp(input tb_job job);
    return state_qp(job.state_seen);
  endfunction

  // BUCKET_LEVEL after the picture, against the model's level
  task automatic check_bucket(input tb_job job, output int level);
    logic [31:0] value;
    tb_top.u_host.reg_read(ctx_addr(0, CtxBucketLevel), value);
    level = int'(value);
    if (job.modelled && level != tb_top_model_field(ModelBucketLevel))
      fail($sformatf(
           "%s: BUCKET_LEVEL %0d, model %0d",
           job.describe(),
           level,
           tb_top_model_field(
               ModelBucketLevel
           )
           ));
  endtask

  // every NAL unit of a picture, found again from its bytes
  function automatic int largest_slice(input tb_job job, output int slices);
    int starts[$];
    int largest = 0;
    slices = 0;
    for (int i = 0; i + 3 < job.stream_bytes.size(); i++)
    if (job.stream_bytes[i] == 0 && job.stream_bytes[i+1] == 0 && job.stream_bytes[i+2] == 0 &&
          job.stream_bytes[i+3] == 1)
      starts.push_back(i);
    foreach (starts[n]) begin
      int size = ((n + 1 < starts.size()) ? starts[n+1] : job.stream_bytes.size()) - starts[n];
      int nal_type = (starts[n] + 4 < job.stream_bytes.size()) ?
          int'(job.stream_bytes[starts[n]+4] & 8'h1F) : -1;
      if (nal_type inside {1, 5}) begin
        slices++;
        if (size > largest) largest = size;
      end
    end
    return largest;
  endfunction

  task automatic run_rc_cap();
    tb_stream_cfg cfg = rate_cfg(176, 144, 3000, 12000, 0, 0);
    tb_rng rng = new(seed);
    tb_job job;
    int level;
    int largest = 0;
    int slices = 0;
    int capped = 0;
    cfg.slice_cap = 800;
    cfg.qp_min = 10;
    cfg.qp_max = 44;
    cfg.row_step = 2;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < 6; k++) begin
      tb_picture pic = tb_top.scene(176, 144, k);
      int count;
      int size;
      pic.add_noise(rng, 6);
      encode(0, pic, 20, 1'b0, $sformatf("176x144 picture %0d", k), job);
      check_bucket(job, level);
      size = largest_slice(job, count);
      $display("tb_top: picture %0d: QP %0d, %0d bytes, %0d slices, largest %0d bytes, bucket %0d",
               k, picture_qp(job), job.bytes, count, size, level);
      if (size > cfg.slice_cap)
        fail($sformatf(
             "%s: a slice NAL unit of %0d bytes, over the cap of %0d",
             job.describe(),
             size,
             cfg.slice_cap
             ));
      if (count != job.slices)
        fail($sformatf(
             "%s: %0d slice NAL units in the bytes, CPL_SLICES %0d",
             job.describe(),
             count,
             job.slices
             ));
      largest = (size > largest) ? size : largest;
      slices += count;
      capped += int'(count > 1);
    end
    tb_top.u_host.close_streams();
    $display("TB_METRIC: rc_cap_largest_slice=%0d", largest);
    $display("TB_METRIC: rc_cap_slices=%0d", slices);
    if (capped < 2)
      fail($sformatf("only %0d pictures reached the cap, expected every picture to", capped));
  endtask

  // a bucket that fills and asks for skip-only pictures
  task automatic run_rc_skip();
    tb_stream_cfg cfg = rate_cfg(64, 64, 60, 600, 50, 0);
    tb_rng rng = new(seed);
    tb_job jobs[10];
    int levels[10];
    int skip_only = 0;
    bit full = 1'b0;
    cfg.qp_min   = 20;
    cfg.qp_max   = 51;
    cfg.row_step = 2;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < 10; k++) begin
      tb_picture pic = tb_top.scene(64, 64, k);
      pic.add_noise(rng, 8);
      encode(0, pic, 30, 1'b0, $sformatf("noisy picture %0d", k), jobs[k]);
      check_bucket(jobs[k], levels[k]);
      full |= levels[k] == int'(cfg.rc_bucket);
      $display("tb_top: picture %0d: %s, QP %0d, %0d bytes, bucket %0d, SKIP_NEXT %0d", k,
               pic_type_name(jobs[k].pic_type), picture_qp(jobs[k]), jobs[k].bytes, levels[k],
               jobs[k].state_seen[StateSkipNext]);
    end
    tb_top.u_host.close_streams();

    for (int k = 1; k < 10; k++) begin
      if (jobs[k].pic_type != PicSkipOnly) continue;
      skip_only++;
      if (jobs[k-1].pic_type != PicP || !jobs[k-1].state_seen[StateSkipNext])
        fail($sformatf(
             "%s: skip-only after a %s picture with SKIP_NEXT %0d",
             jobs[k].describe(),
             pic_type_name(
                 jobs[k-1].pic_type
             ),
             jobs[k-1].state_seen[StateSkipNext]
             ));
      foreach (jobs[k].mb_kind[m]) begin
        if (jobs[k].mb_kind[m] == KindPSkip) continue;
        fail($sformatf(
             "%s: MB %0d of a skip-only picture has kind %0d",
             jobs[k].describe(),
             m,
             jobs[k].mb_kind[m]
             ));
        break;
      end
      if (jobs[k].state_seen[StateSkipNext])
        fail($sformatf("%s: a skip-only picture asks for another", jobs[k].describe()));
    end
    $display("TB_METRIC: rc_skip_only_pictures=%0d", skip_only);
    if (!full) fail($sformatf("BUCKET_LEVEL never reached RC_BUCKET %0d", cfg.rc_bucket));
    if (skip_only == 0) fail("no skip-only picture with the bucket over its high mark");
    if (jobs[9].pic_type == PicSkipOnly && jobs[8].pic_type == PicSkipOnly)
      fail("two skip-only pictures in a row");
  endtask

  // an illumination step, with the scene threshold set and then cleared
  task automatic run_rc_scene();
    int qps  [2][StepFrames];
    int sizes[2][StepFrames];
    for (int pass = 0; pass < 2; pass++) begin
      tb_stream_cfg cfg = rate_cfg(ContentWidth, ContentHeight, 250, 5000, 0, pass ? 0 : 2000);
      tb_job job;
      int level;
      cfg.qp_min   = 10;
      cfg.qp_max   = 51;
      cfg.row_step = 1;
      if (pass == 1) begin
        tb_top.u_host.reg_write(ctx_addr(0, CtxStreamCmd), 32'h1);
        tb_top.u_host.forget_stream(0);
      end
      tb_top.open_stream(0, cfg);
      tb_top.u_host.enable(1'b1);
      for (int k = 0; k < StepFrames; k++) begin
        tb_picture pic = tb_top.u_host.generated(
            "illumination_step", ContentWidth, ContentHeight, k, seed
        );
        encode(0, pic, 30, 1'b0, $sformatf(
               "pass %0d picture %0d%s", pass, k, pick(k == StepAt, ", the step", "")), job);
        tb_top.u_host.expect_pic_type(job, k ? PicP : PicIdr);
        check_bucket(job, level);
        qps[pass][k]   = picture_qp(job);
        sizes[pass][k] = job.bytes;
        $display("tb_top: pass %0d picture %0d: QP %0d, %0d bytes, bucket %0d", pass, k,
                 qps[pass][k], job.bytes, level);
      end
      tb_top.u_host.close_streams();
    end

    // with the threshold the step picture is flagged and held, so the QP it leaves is the one
    // before it; without the threshold its size moves the fractional QP up in its own report
    $display("TB_METRIC: rc_scene_qp_after_step=%0d", qps[0][StepAt+1]);
    $display("TB_METRIC: rc_scene_qp_after_step_without_threshold=%0d", qps[1][StepAt+1]);
    if (qps[0][StepAt] != qps[0][StepAt-1])
      fail($sformatf(
           "reference QP %0d after the step picture of %0d bytes, expected the scene change to hold %0d",
           qps[0][StepAt],
           sizes[0][StepAt],
           qps[0][StepAt-1]
           ));
    if (qps[1][StepAt] <= qps[1][StepAt-1])
      fail($sformatf(
           "QP %0d after the step picture of %0d bytes without a scene threshold, expected a raise from %0d",
           qps[1][StepAt],
           sizes[1][StepAt],
           qps[1][StepAt-1]
           ));
    if (qps[0][StepAt+1] >= qps[1][StepAt+1])
      fail($sformatf(
           "reference QP %0d after the step with the scene threshold and %0d without, expected the held step to leave it lower",
           qps[0][StepAt+1],
           qps[1][StepAt+1]
           ));
  endtask

  // R-4: the costly top row raises the rows below it, whose still MBs are skipped at the QP of the
  // MB changed at the end of MB row 2. The bottom row, lower, starts with a changed MB coded at its
  // row QP, and its noisy MBs become I_PCM with that QP as their prediction, so each lies below a
  // P_Skip MB of another QP. With the P_Skip MB at QP 16 or more, an I_PCM MB deblocked with its row
  // or predicted QP instead of 0 would filter their edge, which the decoder leaves.
  // The P_Skip MB is taken above and not on the left, because inside a slice a P_Skip MB on the
  // left is the I_PCM MB's predecessor, whose QP is always the I_PCM MB's prediction.
  task automatic run_rc_pcm_skip();
    tb_stream_cfg cfg = rate_cfg(128, 176, 7000, 1_000_000, 100, 16'hFFFF);
    tb_job jobs[2];
    int cols = cfg.mb_cols();
    int seen = 0;
    cfg.row_step = 7;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    encode(0, tb_top.u_host.generated("pcm_skip_coded", 128, 176, 0, seed), 22, 1'b0,
           "bright still IDR at QP 22", jobs[0]);
    encode(0, tb_top.u_host.generated("pcm_skip_coded", 128, 176, 1, seed), 22, 1'b0,
           "P with noise in the top and bottom rows, the bottom row led by a coded MB", jobs[1]);
    tb_top.u_host.close_streams();

    for (int m = cols; m < jobs[1].mb_kind.size() && m < jobs[1].model_row_qp.size(); m++) begin
      int above = jobs[1].mb_qp[m-cols];
      if (jobs[1].mb_kind[m] != KindPcm || jobs[1].mb_kind[m-cols] != KindPSkip) continue;
      $display(
          "tb_top: I_PCM MB %0d at row QP %0d and predicted QP %0d below a P_Skip MB at QP %0d", m,
          jobs[1].model_row_qp[m], jobs[1].mb_qp[m], above);
      seen += int'(above >= PredictedQpMin && above != jobs[1].model_row_qp[m] &&
                   above != jobs[1].mb_qp[m]);
    end
    $display("TB_METRIC: rc_pcm_skip_mbs=%0d", seen);
    if (seen == 0)
      fail($sformatf(
           "%s: no I_PCM MB below a P_Skip MB at QP %0d or more and other than the I_PCM MB's row and predicted QP (%0d PCM replays in the model)",
           jobs[1].describe(),
           PredictedQpMin,
           jobs[1].model_pcm_replays
           ));
  endtask

  task automatic run(input string name, input int run_seed);
    seed = run_seed;
    case (name)
      "zero": run_zero();
      "flare": run_flare();
      "extremes": run_extremes();
      "reject": run_reject();
      "vga": run_big(1, 640, 480, 3, 0);
      "strip": run_big(0, 2560, 64, 3, 1500);
      "rc_cap": run_rc_cap();
      "rc_skip": run_rc_skip();
      "rc_scene": run_rc_scene();
      "rc_pcm_skip": run_rc_pcm_skip();
      default: fail($sformatf("no content and parameter limits case named %s", name));
    endcase
  endtask

  initial begin
    wait (tb_top.case_module == tb_top.ModuleLimits);
    run(tb_top.case_name, tb_top.seed);
    tb_top.case_done = 1'b1;
  end

endmodule
