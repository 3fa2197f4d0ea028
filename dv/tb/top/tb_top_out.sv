module tb_top_out;
  import tb_top_pkg::*;

  localparam logic [7:0] MmapPoison = 8'hEE;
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
  localparam int ModelNoiseFloor = 11;
  localparam int ModelBucketLevel = 12;
  localparam int ModelMmapPitch = 18;
  localparam int ModelMbCount = 20;
  localparam int ModelCommitCount = 21;
  localparam int ModelMbKind = 0;
  localparam int ModelMbBits = 1;
  localparam int ModelMbMvX = 2;
  localparam int ModelMbMvY = 3;
  localparam int ModelMbFlags = 4;
  localparam int ModelMbQp = 6;
  localparam int ModelMbRowQp = 7;
  localparam int ModelCommitReplayCap = 1;
  localparam int ModelCommitReplayPcm = 2;
  localparam int ModelFlagCommitted = 1;
  localparam int ParsedSlices = 1;
  localparam int ParsedPrefix14 = 2;
  localparam int ParsedPrefix15 = 3;
  localparam int ParsedPcmMbs = 4;
  localparam int ParsedMbKind = 5;
  localparam int ParsedMbBits = 6;
  localparam int ParsedMbNalEnd = 8;
  localparam int ParsedSliceFirst = 9;
  localparam int ParsedMbQp = 10;
  localparam int MaxMbBits = 3200;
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
  import "DPI-C" function void tb_top_model_hist_regs(
    input int stream,
    input int pre_hist,
    input int pre_cold
  );
  import "DPI-C" function void tb_top_model_mmap_image(
    input int stream,
    input int index,
    input int value
  );
  import "DPI-C" function void tb_top_model_mmap_read_error(
    input int stream,
    input int first_row,
    input int rows
  );
  import "DPI-C" function int tb_top_model_patch(
    input int stream,
    input int plane,
    input int x,
    input int y,
    input int value
  );
  import "DPI-C" function void tb_top_model_roi(
    input int stream,
    input int index,
    input int value
  );
  import "DPI-C" function int tb_top_model_mb(
    input int index,
    input int field
  );
  import "DPI-C" function int tb_top_model_commit(
    input int index,
    input int field
  );
  import "DPI-C" function void tb_top_parse_byte(input int value);
  import "DPI-C" function int tb_top_parse_picture(
    input int stream,
    input int cols,
    input int rows
  );
  import "DPI-C" function string tb_top_parse_error();
  import "DPI-C" function int tb_top_parsed(
    input int field,
    input int index
  );
  import "DPI-C" function void tb_top_parse_reset(input int stream);

  // a decoded frame is compared with this crop of the reference buffer
  class tb_expect;
    tb_job job;
    bit compare;
    byte unsigned frame[];
  endclass

  // stream files, a new one after every reset of the stream, and parts of one stream that
  // changes its size, because the decoder scales every later frame to the first size
  int epoch[2] = '{0, 0};
  int part[2] = '{0, 0};
  bit split[2] = '{1'b0, 1'b0};
  int stream_slot[2] = '{-1, -1};
  int whole_slot[2] = '{-1, -1};
  bit whole_started[2] = '{1'b0, 1'b0};
  tb_expect frames[2][$];
  int model_missing = 0;
  int late_pops = 0;
  int masked_bytes = 0;

  // motion map bytes as memory holds them, from the poison written at stream setup and every
  // map read back after a picture, and MMAP_PREV of each stream
  byte unsigned map_shadow[int unsigned];
  int unsigned map_prev_base[2] = '{0, 0};

  // the picture's bytes out of the ring, its motion map and its reference crop
  task automatic collect(input tb_job job);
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

    parse(job);

    if (stream_slot[s] < 0) stream_slot[s] = tb_top_open(stream_path(s, ".264"), "wb");
    foreach (job.stream_bytes[i]) tb_top_put(stream_slot[s], job.stream_bytes[i]);
    if (whole_slot[s] < 0)
      whole_slot[s] = tb_top_open(whole_path(s, ".264"), pick(whole_started[s], "ab", "wb"));
    whole_started[s] = 1'b1;
    foreach (job.stream_bytes[i]) tb_top_put(whole_slot[s], job.stream_bytes[i]);

    read_mmap(job);

    expect_frame.job = job;
    // An early-closed picture reconstructs as the decoder shows it, and so do fillers of a failed
    // source read. Those of a failed reference read in a P picture predict from what the bus
    // returned, and an IDR picture makes none of them.
    expect_frame.compare = job.status inside {StOk, StReadError, StAborted, StRingFull} &&
        (job.pic_type == PicIdr || (job.ref_luma_failed[1] == 0 && job.ref_chroma_failed[1] == 0))
        && !job.late_pop;
    expect_frame.frame = new[c.width * c.height * 3 / 2];
    for (int row = 0; row < c.height * 3 / 2; row++) begin
      int unsigned base = c.recon_base[job.ref_buf] + 32'(row) * c.recon_stride;
      if (row >= c.height) base += (c.coded_height() - c.height) * c.recon_stride;
      for (int col = 0; col < c.width; col++)
      expect_frame.frame[row*c.width+col] = tb_top.u_host.u_mem.read_byte(base + 32'(col));
    end
    frames[s].push_back(expect_frame);
  endtask

  // The map stays in memory, because the next picture of the stream reads it as history. The
  // map read at MMAP_PREV comes from the shadow, so it must be read back before the next picture
  // of the stream writes it. A picture dropped after a ring error has written its map too. A
  // skip-only picture keeps MMAP_PREV.
  task automatic read_mmap(input tb_job job);
    tb_stream_cfg c = job.cfg;
    int unsigned  prev_base = map_prev_base[job.stream];
    if (job.pic_type != PicSkipOnly) map_prev_base[job.stream] = c.mmap_base;
    if (!c.mode[ModeMmapEn]) return;
    for (int row = 0; row < c.mb_rows(); row++) begin
      for (int col = 0; col < c.mb_cols(); col++) begin
        int unsigned at = 32'(row) * c.mmap_stride() + 32'(col);
        job.mmap_prev.push_back(map_shadow.exists(prev_base + at
                                ) ? map_shadow[prev_base+at] : 8'h00);
      end
    end
    for (int row = 0; row < c.mb_rows(); row++) begin
      for (int col = 0; col < c.mb_cols(); col++) begin
        int unsigned  addr = c.mmap_base + 32'(row) * c.mmap_stride() + 32'(col);
        byte unsigned seen = tb_top.u_host.u_mem.read_byte(addr);
        job.mmap_before.push_back(map_shadow.exists(addr) ? int'(map_shadow[addr]) : -1);
        job.mmap.push_back(seen);
        map_shadow[addr] = seen;
      end
    end
  endtask

  // every MB of the picture from its own bytes: kind, macroblock_layer() bits and escapes
  function automatic void parse(input tb_job job);
    tb_stream_cfg c = job.cfg;
    int slices;
    foreach (job.stream_bytes[i]) tb_top_parse_byte(int'(job.stream_bytes[i]));
    if (tb_top_parse_picture(job.stream, c.mb_cols(), c.mb_rows()) != 0) begin
      tb_top.u_host.fail(
          $sformatf("%s: slice data does not parse: %s", job.describe(), tb_top_parse_error()));
      return;
    end
    job.parsed = 1'b1;
    slices = tb_top_parsed(ParsedSlices, 0);
    for (int n = 0; n < slices; n++) job.slice_first.push_back(tb_top_parsed(ParsedSliceFirst, n));
    for (int m = 0; m < c.mb_cols() * c.mb_rows(); m++) begin
      job.mb_kind.push_back(tb_top_parsed(ParsedMbKind, m));
      job.mb_bits.push_back(tb_top_parsed(ParsedMbBits, m));
      job.mb_nal_end.push_back(tb_top_parsed(ParsedMbNalEnd, m));
      job.mb_qp.push_back(tb_top_parsed(ParsedMbQp, m));
      if (job.mb_bits[m] > MaxMbBits)
        tb_top.u_host.fail($sformatf(
                           "%s: MB %0d has %0d bits in macroblock_layer(), over the %0d-bit limit",
                           job.describe(),
                           m,
                           job.mb_bits[m],
                           MaxMbBits
                           ));
    end
    job.prefix14 = tb_top_parsed(ParsedPrefix14, 0);
    job.prefix15 = tb_top_parsed(ParsedPrefix15, 0);
    job.pcm_mbs  = tb_top_parsed(ParsedPcmMbs, 0);
  endfunction

  function automatic string stream_path(input int stream, input string suffix);
    return $sformatf(
        "%s/stream%0d_%0d%s%s",
        tb_top.u_host.out_dir,
        stream,
        epoch[stream],
        pick(
            part[stream] != 0, $sformatf("_%0d", part[stream]), ""
        ),
        suffix
    );
  endfunction

  function automatic string whole_path(input int stream, input string suffix);
    return
        $sformatf("%s/stream%0d_%0d_all%s", tb_top.u_host.out_dir, stream, epoch[stream], suffix);
  endfunction

  // the frames so far are decoded on their own, and the whole stream at close_streams
  task automatic split_stream(input int stream);
    decode_part(stream);
    split[stream] = 1'b1;
  endtask

  // ffmpeg decodes each stream, and every frame of an OK picture equals its reference crop
  task automatic close_streams();
    for (int s = 0; s < 2; s++) begin
      decode_part(s);
      if (whole_slot[s] < 0) continue;
      tb_top_close(whole_slot[s]);
      whole_slot[s] = -1;
      if (split[s] && tb_top_decode(whole_path(s, ".264"), whole_path(s, ".yuv")) != 0)
        tb_top.u_host.fail(
            $sformatf(
            "ffmpeg rejects %s, the whole stream across its size changes", whole_path(s, ".264")));
      split[s] = 1'b0;
    end
  endtask

  task automatic decode_part(input int s);
    int slot;
    int frame_bytes;
    int index = 0;
    if (stream_slot[s] < 0) return;
    tb_top_close(stream_slot[s]);
    stream_slot[s] = -1;
    if (tb_top_decode(stream_path(s, ".264"), stream_path(s, ".yuv")) != 0) begin
      tb_top.u_host.fail(
          $sformatf("ffmpeg rejects %s (%0d pictures)", stream_path(s, ".264"), frames[s].size()));
      frames[s].delete();
      part[s]++;
      return;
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
      tb_top.u_host.fail(
          $sformatf(
          "stream %0d: ffmpeg gave more frames than the %0d pictures published", s, frames[s].size()
          ));
    tb_top_close(slot);
    frames[s].delete();
    part[s]++;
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
    logic [127:0] failed_beat = tb_top.u_host.u_mem.error_beat();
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
    params[21] = int'(job.ring_held ? job.ring_rdptr : job.ring_before);
    params[22] = int'(job.ring_before);
    params[23] = int'(job.src_luma);
    params[24] = int'(job.src_chroma);
    params[25] = int'(tb_top.u_host.job_ctrl(job));
    params[26] = (job.status == StAborted) ? job.mbs : -1;
    params[27] = int'(job.status == StAborted && job.mbs inside {job.slice_first});
    params[28] = job.src_luma_failed[0];
    params[29] = job.src_luma_failed[1];
    params[30] = job.src_chroma_failed[0];
    params[31] = job.src_chroma_failed[1];
    params[32] = job.ref_luma_failed[0];
    params[33] = job.ref_luma_failed[1];
    params[34] = job.ref_chroma_failed[0];
    params[35] = job.ref_chroma_failed[1];
    params[36] = int'(job.status == StRingError);
    params[37] = job.mbs;
    params[38] = int'(job.recon_write_failed);
    params[39] = int'(job.mmap_write_failed);
    params[40] = int'(failed_beat[31:0]);
    params[41] = int'(failed_beat[63:32]);
    params[42] = int'(failed_beat[95:64]);
    params[43] = int'(failed_beat[127:96]);
    params[44] = int'(c.rc_idr);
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

    model_params(job, params);
    tb_top_model_hist_regs(s, int'(c.pre_hist), int'(c.pre_cold));
    tb_top_model_mmap_read_error(s, job.mmap_read_failed[0], job.mmap_read_failed[1]);
    foreach (job.mmap_prev[i])
      tb_top_model_mmap_image(s, (i / c.mb_cols()) * int'(c.mmap_stride()) + i % c.mb_cols(),
                              int'(job.mmap_prev[i]));
    if (c.mode[ModeRoiEn])
      for (int i = 0; i < 16 * ((c.mb_cols() + 127) / 128) * c.mb_rows(); i++)
        tb_top_model_roi(s, i, int'(tb_top.u_host.u_mem.read_byte(c.roi_base + 32'(i))));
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
    if (job.floor_read) model_field(job, "NOISE_FLOOR", int'(job.floor_seen), ModelNoiseFloor);
    model_decisions(job);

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
    if (job.late_pop) begin
      late_pops++;
    end else if (tb_top_model_field(ModelReconWritten) != 0) begin
      int buffer = tb_top_model_field(ModelReconBuf);
      int bad = 0;
      int first_bad = -1;
      for (int plane = 0; plane < 2; plane++) begin
        int rows = plane ? c.coded_height() / 2 : c.coded_height();
        int unsigned base = c.recon_base[buffer] + (plane ? c.recon_stride * c.coded_height() : 0);
        for (int row = 0; row < rows; row++) begin
          for (int col = 0; col < c.coded_width(); col++) begin
            int index = row * c.coded_width() + col;
            int unsigned addr = base + 32'(row) * c.recon_stride + 32'(col);
            int seen = int'(tb_top.u_host.u_mem.read_byte(addr));
            // a failed burst leaves memory as it was, and the next picture reads it so
            if (job.write_failed(addr)) begin
              masked_bytes++;
              if (tb_top_model_patch(
                      s, plane ? 1 + col % 2 : 0, plane ? col / 2 : col, row, seen
                  ) != 0)
                tb_top.u_host.fail(
                    $sformatf(
                    "%s: the model has no reference sample for byte %08h", job.describe(), addr));
              continue;
            end
            if (seen != tb_top_model_recon(plane, index)) begin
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
          int earlier = job.mmap_before[row*c.mb_cols()+col];
          if (job.write_failed(c.mmap_base + 32'(row * c.mmap_stride() + col))) continue;
          if (expected < 0 && earlier >= 0 && seen != earlier) begin
            tb_top.u_host.fail($sformatf(
                               "%s: motion map of MB (%0d, %0d) written with %02h over %02h, model writes none",
                               job.describe(),
                               col,
                               row,
                               seen,
                               earlier
                               ));
            return;
          end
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

  // BUCKET_LEVEL of the last job that the model ran
  function automatic int model_bucket_level();
    return tb_top_model_field(ModelBucketLevel);
  endfunction

  // QP6 of the stream state after the last job that the model ran
  function automatic int model_qp6();
    return state_qp6(tb_top_model_field(ModelState));
  endfunction

  // the model's MB decisions, kept with the job, and every MB's kind and bits as parsed
  function automatic void model_decisions(input tb_job job);
    int count = tb_top_model_field(ModelMbCount);
    job.modelled = 1'b1;
    for (int m = 0; m < count; m++) begin
      job.model_kind.push_back(tb_top_model_mb(m, ModelMbKind));
      job.model_bits.push_back(tb_top_model_mb(m, ModelMbBits));
      job.model_mv_x.push_back(tb_top_model_mb(m, ModelMbMvX));
      job.model_mv_y.push_back(tb_top_model_mb(m, ModelMbMvY));
      job.model_flags.push_back(tb_top_model_mb(m, ModelMbFlags));
      job.model_qp.push_back(tb_top_model_mb(m, ModelMbQp));
      job.model_row_qp.push_back(tb_top_model_mb(m, ModelMbRowQp));
    end
    for (int n = 0; n < tb_top_model_field(ModelCommitCount); n++) begin
      job.model_cap_replays += int'(tb_top_model_commit(n, 1) == ModelCommitReplayCap);
      job.model_pcm_replays += int'(tb_top_model_commit(n, 1) == ModelCommitReplayPcm);
    end
    if (!job.parsed || job.mb_kind.size() != count) return;
    for (int m = 0; m < count; m++) begin
      if ((job.model_flags[m] & ModelFlagCommitted) == 0) continue;
      if (job.mb_kind[m] != job.model_kind[m] || job.mb_bits[m] != job.model_bits[m]) begin
        tb_top.u_host.fail($sformatf(
                           "%s: MB %0d parsed as kind %0d with %0d bits at QP %0d, model kind %0d with %0d bits at QP %0d",
                           job.describe(),
                           m,
                           job.mb_kind[m],
                           job.mb_bits[m],
                           job.mb_qp[m],
                           job.model_kind[m],
                           job.model_bits[m],
                           job.model_qp[m]
                           ));
        return;
      end
    end
  endfunction

  function automatic void new_epoch(input int stream);
    epoch[stream]++;
    part[stream] = 0;
    whole_started[stream] = 1'b0;
    tb_top_parse_reset(stream);
    tb_top_model_reset(stream);
  endfunction

  // failures that belong to the run rather than to one job
  function automatic int summary();
    if (masked_bytes != 0)
      $display(
          "tb_top: %0d bytes of the reconstruction lie in failed write bursts and were not compared",
          masked_bytes
      );
    if (late_pops != 0)
      $display(
          "tb_top: %0d pictures were popped after later pictures had reused their reconstruction buffers; their bytes were compared, their reconstruction was not",
          late_pops
      );
    if (model_missing == 0) return 0;
    $display(
        "ERROR: %s: the model could not run %0d jobs, so their bytes, reconstruction and motion map were not compared",
        tb_top.u_host.case_name, model_missing);
    return 1;
  endfunction

endmodule
