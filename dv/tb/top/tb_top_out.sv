module tb_top_out;
  import tb_top_pkg::*;

  localparam logic [7:0] MmapPoison = 8'hEE;
  localparam int ModelParams = 27;
  localparam int ModelStatus = 0;
  localparam int ModelPicType = 1;
  localparam int ModelRefBuf = 2;
  localparam int ModelWake = 3;
  localparam int ModelBytes = 4;
  localparam int ModelRingStart = 5;
  localparam int ModelSlices = 7;
  localparam int ModelFillers = 8;
  localparam int ModelMbs = 9;
  localparam int ModelState = 10;
  localparam int ModelReconWritten = 13;
  localparam int ModelReconBuf = 15;
  localparam int ModelMmapPitch = 18;
  import "DPI-C" function int tb_top_open(
    input string path,
    input string mode
  );
  import "DPI-C" function void tb_top_put(
    input int slot,
    input int value
  );
  import "DPI-C" function int tb_top_get(input int slot);
  import "DPI-C" function void tb_top_close(input int slot);
  import "DPI-C" function int tb_top_decode(
    input string stream,
    input string yuv
  );
  import "DPI-C" function int tb_top_model_encode(
    input int stream,
    input int params[ModelParams],
    input string source
  );
  import "DPI-C" function int tb_top_model_field(input int index);
  import "DPI-C" function int tb_top_model_nal(input int index);
  import "DPI-C" function int tb_top_model_recon(
    input int plane,
    input int index
  );
  import "DPI-C" function int tb_top_model_mmap(input int index);
  import "DPI-C" function void tb_top_model_reset(input int stream);

  // a decoded frame is compared with this crop of the reference buffer
  class tb_expect;
    tb_job job;
    bit compare;
    byte unsigned frame[];
  endclass

  // stream files, a new one after every reset of the stream
  int epoch[2];
  int stream_slot[2] = '{-1, -1};
  tb_expect frames[2][$];
  int model_missing = 0;
  int model_skipped = 0;
  bit model_lost[2];

  // the picture's bytes out of the ring, its motion map and its reference crop
  task automatic collect(input tb_job job, input bit last_of_stream);
    int s = job.stream;
    tb_stream_cfg c = job.cfg;
    int offset;
    int slices;
    string problem;
    tb_expect expect_frame = new();

    offset = job.ring_start;
    for (int i = 0; i < job.bytes; i++) begin
      job.stream_bytes.push_back(tb_top.u_host.u_mem.read_byte(c.ring_base + 32'(offset)));
      offset = (offset + 1) % int'(c.ring_size);
    end

    problem = check_picture_nals(job.stream_bytes, job.pic_type == PicIdr, c.slice_cap, c, slices);
    if (problem != "") tb_top.u_host.fail($sformatf("%s: %s", job.describe(), problem));
    else if (slices != job.slices)
      tb_top.u_host.fail(
          $sformatf(
          "%s: CPL_SLICES %0d, the bytes hold %0d slices", job.describe(), job.slices, slices));

    if (stream_slot[s] < 0) stream_slot[s] = tb_top_open(stream_path(s, ".264"), "wb");
    foreach (job.stream_bytes[i]) tb_top_put(stream_slot[s], job.stream_bytes[i]);

    // the map is poisoned after it is read, so a byte the next picture leaves alone stands out
    if (c.mode[ModeMmapEn]) begin
      for (int row = 0; row < c.mb_rows(); row++) begin
        for (int col = 0; col < c.mb_cols(); col++) begin
          int unsigned addr = c.mmap_base + 32'(row) * c.mmap_stride() + 32'(col);
          job.mmap.push_back(tb_top.u_host.u_mem.read_byte(addr));
          if (last_of_stream) tb_top.u_host.u_mem.write_byte(addr, MmapPoison);
        end
      end
    end

    expect_frame.job = job;
    expect_frame.compare = job.status == StOk;
    expect_frame.frame = new[c.width * c.height * 3 / 2];
    for (int row = 0; row < c.height * 3 / 2; row++) begin
      int unsigned base = c.recon_base[job.ref_buf] + 32'(row) * c.recon_stride;
      if (row >= c.height) base += (c.coded_height() - c.height) * c.recon_stride;
      for (int col = 0; col < c.width; col++)
      expect_frame.frame[row*c.width+col] = tb_top.u_host.u_mem.read_byte(base + 32'(col));
    end
    frames[s].push_back(expect_frame);
  endtask

  function automatic string stream_path(input int stream, input string suffix);
    return $sformatf("%s/stream%0d_%0d%s", tb_top.u_host.out_dir, stream, epoch[stream], suffix);
  endfunction

  // ffmpeg decodes each stream, and every frame of an OK picture equals its reference crop
  task automatic close_streams();
    for (int s = 0; s < 2; s++) begin
      int slot;
      int frame_bytes;
      int index = 0;
      if (stream_slot[s] < 0) continue;
      tb_top_close(stream_slot[s]);
      stream_slot[s] = -1;
      if (tb_top_decode(stream_path(s, ".264"), stream_path(s, ".yuv")) != 0) begin
        tb_top.u_host.fail(
            $sformatf("ffmpeg rejects %s (%0d pictures)", stream_path(s, ".264"), frames[s].size()
            ));
        frames[s].delete();
        continue;
      end
      slot = tb_top_open(stream_path(s, ".yuv"), "rb");
      for (int n = 0; n < frames[s].size(); n++) begin
        tb_expect expected = frames[s][n];
        int first_bad = -1;
        int bad = 0;
        int seen;
        frame_bytes = expected.frame.size();
        for (int i = 0; i < frame_bytes; i++) begin
          seen = tb_top_get(slot);
          if (seen < 0) break;
          if (expected.compare && byte'(seen) != expected.frame[i]) begin
            if (first_bad < 0) first_bad = i;
            bad++;
          end
        end
        if (seen < 0) begin
          tb_top.u_host.fail($sformatf(
                             "stream %0d: ffmpeg gave %0d frames, %0d pictures were published",
                             s,
                             index,
                             frames[s].size()
                             ));
          break;
        end
        if (bad != 0) describe_mismatch(expected, first_bad, bad);
        index++;
      end
      if (index == frames[s].size() && tb_top_get(slot) >= 0)
        tb_top.u_host.fail($sformatf(
                           "stream %0d: ffmpeg gave more frames than the %0d pictures published",
                           s,
                           frames[s].size()
                           ));
      tb_top_close(slot);
      frames[s].delete();
    end
  endtask

  function automatic void describe_mismatch(input tb_expect expected, input int first_bad,
                                            input int bad);
    tb_stream_cfg c = expected.job.cfg;
    int luma_bytes = c.width * c.height;
    string plane = pick((first_bad < luma_bytes), "luma", "chroma");
    int local_index = (first_bad < luma_bytes) ? first_bad : first_bad - luma_bytes;
    tb_top.u_host.fail($sformatf(
                       "%s: decoded frame differs from reconstruction buffer %0d in %0d bytes, first %s (%0d, %0d)",
                       expected.job.describe(),
                       expected.job.ref_buf,
                       bad,
                       plane,
                       local_index % c.width,
                       local_index / c.width
                       ));
  endfunction

  // reference model: the same job and source give the same completion, bytes, reconstruction
  // and motion map
  function automatic void model_params(input tb_job job, output int params[ModelParams]);
    tb_stream_cfg c = job.cfg;
    params[0]  = c.height << 16 | c.width;
    params[1]  = int'(c.src_stride);
    params[2]  = int'(c.recon_stride);
    params[3]  = int'(c.recon_base[0]);
    params[4]  = int'(c.recon_base[1]);
    params[5]  = int'(c.mmap_base);
    params[6]  = int'(c.roi_base);
    params[7]  = int'(c.ring_base);
    params[8]  = int'(c.ring_size);
    params[9]  = c.slice_cap;
    params[10] = c.idr_period;
    params[11] = c.mode;
    params[12] = c.qp_min | c.qp_max << 8 | c.row_step << 16;
    params[13] = int'(c.rc_target);
    params[14] = int'(c.rc_bucket);
    params[15] = int'(c.rc_ctrl);
    params[16] = int'(c.pre_gain);
    params[17] = int'(c.pre_still_offset);
    params[18] = int'(c.pre_motion_offset);
    params[19] = int'(c.pre_floor);
    params[20] = int'(c.wake_threshold);
    params[21] = int'(job.ring_before);
    params[22] = int'(job.ring_before);
    params[23] = int'(job.src_luma);
    params[24] = int'(job.src_chroma);
    params[25] = int'(tb_top.u_host.job_ctrl(job));
    params[26] = (job.status == StAborted) ? job.mbs : -1;
  endfunction

  function automatic void model_field(input tb_job job, input string name, input int seen,
                                      input int index);
    int expected = tb_top_model_field(index);
    if (seen != expected)
      tb_top.u_host.fail($sformatf("%s: %s %0h, model %0h", job.describe(), name, seen, expected));
  endfunction

  task automatic run_model(input tb_job job);
    int params[ModelParams];
    int code;
    int s = job.stream;
    tb_stream_cfg c = job.cfg;

    // the model has no input for a bus error, so it loses step with the stream after one
    if (model_lost[s] || job.status == StReadError) begin
      model_lost[s] = 1'b1;
      model_skipped++;
      return;
    end
    model_params(job, params);
    code = tb_top_model_encode(s, params,
                               $sformatf("%s/src_%0d.yuv", tb_top.u_host.out_dir, job.serial));
    if (code < 0) begin
      model_missing++;
      return;
    end
    model_field(job, "status", job.status, ModelStatus);
    model_field(job, "PIC_TYPE", job.pic_type, ModelPicType);
    model_field(job, "REF_BUF", job.ref_buf, ModelRefBuf);
    model_field(job, "WAKE", int'(job.wake), ModelWake);
    model_field(job, "CPL_BYTES", job.bytes, ModelBytes);
    model_field(job, "CPL_SLICES", job.slices, ModelSlices);
    model_field(job, "CPL_FILLERS", job.fillers, ModelFillers);
    model_field(job, "CPL_MBS", job.mbs, ModelMbs);
    if (job.bytes != 0) model_field(job, "CPL_RING_START", job.ring_start, ModelRingStart);
    if (job.state_read) model_field(job, "STATE", int'(job.state_seen), ModelState);

    // bytes, then the reconstruction at coded size, then every motion map byte the model writes
    foreach (job.stream_bytes[i]) begin
      if (int'(job.stream_bytes[i]) != tb_top_model_nal(i)) begin
        tb_top.u_host.fail($sformatf(
                           "%s: stream byte %0d of %0d is %02h, model %02h",
                           job.describe(),
                           i,
                           job.bytes,
                           job.stream_bytes[i],
                           tb_top_model_nal(
                               i
                           )
                           ));
        break;
      end
    end
    if (tb_top_model_field(ModelReconWritten) != 0) begin
      int buffer = tb_top_model_field(ModelReconBuf);
      int bad = 0;
      int first_bad = -1;
      for (int plane = 0; plane < 2; plane++) begin
        int rows = plane ? c.coded_height() / 2 : c.coded_height();
        int unsigned base = c.recon_base[buffer] + (plane ? c.recon_stride * c.coded_height() : 0);
        for (int row = 0; row < rows; row++) begin
          for (int col = 0; col < c.coded_width(); col++) begin
            int index = row * c.coded_width() + col;
            if (int'(tb_top.u_host.u_mem.read_byte(
                    base + 32'(row) * c.recon_stride + 32'(col)
                )) != tb_top_model_recon(
                    plane, index
                )) begin
              if (first_bad < 0) first_bad = plane * c.coded_width() * c.coded_height() + index;
              bad++;
            end
          end
        end
      end
      if (bad != 0)
        tb_top.u_host.fail($sformatf(
                           "%s: reconstruction buffer %0d differs from the model in %0d bytes, first at byte %0d",
                           job.describe(),
                           buffer,
                           bad,
                           first_bad
                           ));
    end
    if (c.mode[ModeMmapEn]) begin
      int pitch = tb_top_model_field(ModelMmapPitch);
      for (int row = 0; row < c.mb_rows(); row++) begin
        for (int col = 0; col < c.mb_cols(); col++) begin
          int expected = tb_top_model_mmap(row * pitch + col);
          int seen = int'(job.mmap[row*c.mb_cols()+col]);
          if (expected >= 0 && seen != expected) begin
            tb_top.u_host.fail($sformatf(
                               "%s: motion map of MB (%0d, %0d) is %02h, model %02h",
                               job.describe(),
                               col,
                               row,
                               seen,
                               expected
                               ));
            return;
          end
        end
      end
    end
  endtask

  function automatic void new_epoch(input int stream);
    epoch[stream]++;
    model_lost[stream] = 1'b0;
    tb_top_model_reset(stream);
  endfunction

  // failures that belong to the run rather than to one job
  function automatic int summary();
    if (model_skipped != 0)
      $display(
          "tb_top: %0d pictures from an AXI read error on were not compared with the model",
          model_skipped
      );
    if (model_missing == 0) return 0;
    $display(
        "ERROR: %s: the model could not run %0d jobs, so their bytes, reconstruction and motion map were not compared",
        tb_top.u_host.case_name, model_missing);
    return 1;
  endfunction

endmodule
