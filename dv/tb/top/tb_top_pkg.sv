package tb_top_pkg;

  // job words handed to the C model, in the order of tb_top_model.c
  localparam int ModelParams = 45;

  // global registers
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqEnable = 12'h014;
  localparam logic [11:0] RegBusErrAddr = 12'h018;
  localparam logic [11:0] RegBusErrInfo = 12'h01C;

  // stream context offsets
  localparam logic [11:0] CtxSize = 12'h00;
  localparam logic [11:0] CtxSrcStride = 12'h04;
  localparam logic [11:0] CtxReconStride = 12'h08;
  localparam logic [11:0] CtxReconBase0 = 12'h0C;
  localparam logic [11:0] CtxReconBase1 = 12'h10;
  localparam logic [11:0] CtxMmapBase = 12'h14;
  localparam logic [11:0] CtxRoiBase = 12'h18;
  localparam logic [11:0] CtxRingBase = 12'h1C;
  localparam logic [11:0] CtxRingSize = 12'h20;
  localparam logic [11:0] CtxSliceCap = 12'h24;
  localparam logic [11:0] CtxIdrPeriod = 12'h28;
  localparam logic [11:0] CtxMode = 12'h2C;
  localparam logic [11:0] CtxQpLimits = 12'h30;
  localparam logic [11:0] CtxRcTarget = 12'h34;
  localparam logic [11:0] CtxRcBucket = 12'h38;
  localparam logic [11:0] CtxRcCtrl = 12'h3C;
  localparam logic [11:0] CtxPreGain = 12'h40;
  localparam logic [11:0] CtxPreStillOffset = 12'h44;
  localparam logic [11:0] CtxPreMotionOffset = 12'h48;
  localparam logic [11:0] CtxPreFloor = 12'h4C;
  localparam logic [11:0] CtxWakeThreshold = 12'h50;
  localparam logic [11:0] CtxPreHist = 12'h54;
  localparam logic [11:0] CtxPreCold = 12'h58;
  localparam logic [11:0] CtxRcIdr = 12'h5C;
  localparam logic [11:0] CtxRingRdptr = 12'h60;
  localparam logic [11:0] CtxRingWrptr = 12'h64;
  localparam logic [11:0] CtxState = 12'h68;
  localparam logic [11:0] CtxNoiseFloor = 12'h6C;
  localparam logic [11:0] CtxBucketLevel = 12'h70;
  localparam logic [11:0] CtxStreamCmd = 12'h74;
  localparam logic [11:0] CtxMmapPrev = 12'h78;

  // reset values of the history registers and of RC_IDR
  localparam logic [31:0] PreHistReset = 32'h0300_F118;
  localparam logic [31:0] PreColdReset = 32'h0800_0030;
  localparam logic [31:0] RcIdrReset = 32'd6;

  // job window and completion FIFO
  localparam logic [11:0] RegJobSrcLuma = 12'h300;
  localparam logic [11:0] RegJobSrcChroma = 12'h304;
  localparam logic [11:0] RegJobCtrl = 12'h308;
  localparam logic [11:0] RegJobSubmit = 12'h30C;
  localparam logic [11:0] RegSubmitStatus = 12'h310;
  localparam logic [11:0] RegJobAbort = 12'h314;
  localparam logic [11:0] RegAbortStatus = 12'h318;
  localparam logic [11:0] RegCplInfo = 12'h380;
  localparam logic [11:0] RegCplBytes = 12'h384;
  localparam logic [11:0] RegCplRingStart = 12'h388;
  localparam logic [11:0] RegCplSlices = 12'h38C;
  localparam logic [11:0] RegCplFillers = 12'h390;
  localparam logic [11:0] RegCplMbs = 12'h394;
  localparam logic [11:0] RegCplPop = 12'h398;

  localparam logic [31:0] IdValue = 32'h4756_0100;

  // fields
  localparam int StatusBusy = 0;
  localparam int StatusQueueCountLsb = 1;
  localparam int StatusCplCountLsb = 4;
  localparam int StatusQueueFull = 8;
  localparam int StatusCplValid = 9;

  localparam int IrqDone = 0;
  localparam int IrqError = 1;
  localparam int IrqWakeMain = 2;
  localparam int IrqWakePreview = 3;
  localparam int IrqReject = 4;
  localparam int IrqBusError = 5;

  localparam int BusErrClientLsb = 2;
  localparam int BusErrIsWrite = 4;
  localparam int BusErrValid = 31;

  localparam int JobCtrlStream = 0;
  localparam int JobCtrlForceIdr = 1;
  localparam int JobCtrlQpLsb = 8;
  localparam int SubmitJobIdLsb = 8;
  localparam int SubmitAccepted = 16;

  localparam int CplStreamBit = 8;
  localparam int CplStatusLsb = 12;
  localparam int CplPicTypeLsb = 16;
  localparam int CplRefBufBit = 18;
  localparam int CplWakeBit = 19;
  localparam int CplValidBit = 31;

  localparam int StateRefValid = 0;
  localparam int StateRefBuf = 1;
  localparam int StateRefDamaged = 2;
  localparam int StateSkipNext = 3;
  localparam int StatePrevStill = 5;
  localparam int StateQp6Lsb = 6;
  localparam int StateQp6W = 9;
  localparam int StateFrameNumLsb = 16;

  localparam int ModeMmapEn = 0;
  localparam int ModeRoiEn = 1;
  localparam int ModeRcEn = 2;

  localparam logic [31:0] RingWrapBit = 32'h8000_0000;
  localparam logic [31:0] RingOffsetMask = 32'h7FFF_FFFF;

  // status codes and picture types
  localparam int StOk = 0;
  localparam int StAbortedQueued = 1;
  localparam int StAborted = 2;
  localparam int StReadError = 3;
  localparam int StWriteError = 4;
  localparam int StRingError = 5;
  localparam int StRingFull = 6;
  localparam int StRingNoRoom = 7;
  localparam int StRejQueueFull = 8;
  localparam int StRejSize = 9;
  localparam int StRejQp = 10;
  localparam int StRejAlign = 11;
  localparam int StRejStride = 12;
  localparam int StRejOverlap = 13;
  localparam int StRejRing = 14;
  localparam int StRejParam = 15;

  localparam int PicIdr = 0;
  localparam int PicP = 1;
  localparam int PicSkipOnly = 2;
  localparam int PicNone = 3;

  localparam int AbortNone = 0;
  localparam int AbortQueued = 1;
  localparam int AbortRunning = 2;

  localparam int QueueDepth = 4;
  localparam int CplDepth = 8;
  localparam int NoCapBytes = 65536;
  localparam int RingSlack = 1024;
  localparam int SubmitWaits = 7;

  // AXI responses used for injection
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  function automatic logic [11:0] ctx_addr(input int stream, input logic [11:0] offset);
    return 12'h100 + 12'(stream) * 12'h100 + offset;
  endfunction

  function automatic string status_name(input int code);
    string names[16] = '{
        "OK",
        "ABORTED_QUEUED",
        "ABORTED",
        "READ_ERROR",
        "WRITE_ERROR",
        "RING_ERROR",
        "RING_FULL",
        "RING_NO_ROOM",
        "REJ_QUEUE_FULL",
        "REJ_SIZE",
        "REJ_QP",
        "REJ_ALIGN",
        "REJ_STRIDE",
        "REJ_OVERLAP",
        "REJ_RING",
        "REJ_PARAM"
    };
    return (code >= 0 && code < 16) ? names[code] : $sformatf("code %0d", code);
  endfunction

  function automatic string pic_type_name(input int code);
    case (code)
      PicIdr: return "IDR";
      PicP: return "P";
      PicSkipOnly: return "skip-only P";
      default: return "none";
    endcase
  endfunction

  // a string ternary that keeps its length in every simulator
  function automatic string pick(input bit condition, input string yes, input string no);
    return condition ? yes : no;
  endfunction

  function automatic int mb_count(input int pixels);
    return (pixels + 15) / 16;
  endfunction

  // QP6 of a STATE word, and its whole QP
  function automatic int state_qp6(input logic [31:0] state);
    return int'(state[StateQp6Lsb+:StateQp6W]);
  endfunction

  function automatic int state_qp(input logic [31:0] state);
    return state_qp6(state) / 6;
  endfunction

  // xorshift, the same sequence in every simulator
  class tb_rng;
    bit [31:0] state;

    function new(input int unsigned seed);
      state = seed ^ 32'h6d2b_79f5;
      if (state == 0) state = 32'h1234_5679;
      repeat (8) void'(next());
    endfunction

    function bit [31:0] next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int range(input int low, input int high);
      if (high <= low) return low;
      return low + int'(next() % 32'(high - low + 1));
    endfunction

    // triangular noise in -amplitude..amplitude
    function int noise(input int amplitude);
      return range(0, amplitude) - range(0, amplitude);
    endfunction
  endclass

  function automatic byte unsigned clip8(input int value);
    return byte'((value < 0) ? 0 : (value > 255) ? 255 : value);
  endfunction

  // one NV12 picture at its displayed size
  class tb_picture;
    int width;
    int height;
    byte unsigned luma[];
    byte unsigned chroma[];

    function new(input int width, input int height);
      this.width = width;
      this.height = height;
      luma = new[width * height];
      chroma = new[width * height / 2];
    endfunction

    function void set_chroma(input int x, input int y, input int cb, input int cr);
      chroma[y*width+2*x]   = clip8(cb);
      chroma[y*width+2*x+1] = clip8(cr);
    endfunction

    function void flat(input int y, input int cb, input int cr);
      foreach (luma[i]) luma[i] = clip8(y);
      for (int row = 0; row < height / 2; row++)
      for (int col = 0; col < width / 2; col++) set_chroma(col, row, cb, cr);
    endfunction

    // smooth ramps, shifted by (shift_x, shift_y) for a pan
    function void gradient(input int shift_x, input int shift_y);
      for (int row = 0; row < height; row++) begin
        for (int col = 0; col < width; col++) begin
          int x = col + shift_x;
          int y = row + shift_y;
          luma[row*width+col] = clip8(40 + (x * 3) / 4 + y / 2 + ((x / 8 + y / 8) % 2) * 6);
        end
      end
      for (int row = 0; row < height / 2; row++)
      for (int col = 0; col < width / 2; col++)
      set_chroma(col, row, 100 + (col + shift_x / 2) / 2, 150 - (row + shift_y / 2) / 2);
    endfunction

    // value noise on an 8-pixel lattice, a texture that survives motion search
    function int lattice(input int x, input int y, input int salt);
      bit [31:0] h = 32'(x) * 32'h9E37_79B1 ^ 32'(y) * 32'h85EB_CA77 ^ 32'(salt) * 32'hC2B2_AE3D;
      h ^= h >> 15;
      h *= 32'h2C1B_3C6D;
      h ^= h >> 12;
      return int'(h[7:0]);
    endfunction

    function int texture_at(input int x, input int y, input int salt);
      int gx = (x >= 0) ? x / 8 : (x - 7) / 8;
      int gy = (y >= 0) ? y / 8 : (y - 7) / 8;
      int fx = x - gx * 8;
      int fy = y - gy * 8;
      int top = lattice(gx, gy, salt) * (8 - fx) + lattice(gx + 1, gy, salt) * fx;
      int bottom = lattice(gx, gy + 1, salt) * (8 - fx) + lattice(gx + 1, gy + 1, salt) * fx;
      return (top * (8 - fy) + bottom * fy) / 64;
    endfunction

    function void texture(input int shift_x, input int shift_y, input int salt);
      for (int row = 0; row < height; row++)
      for (int col = 0; col < width; col++)
      luma[row*width+col] = clip8(48 + texture_at(col + shift_x, row + shift_y, salt) * 5 / 8);
      for (int row = 0; row < height / 2; row++)
      for (int col = 0; col < width / 2; col++)
      set_chroma(col, row, 112 + texture_at(2 * col + shift_x, 2 * row + shift_y, salt + 1) / 8,
                 120 + texture_at(2 * col + shift_x, 2 * row + shift_y, salt + 2) / 8);
    endfunction

    function void noise_fill(tb_rng rng);
      foreach (luma[i]) luma[i] = byte'(rng.next());
      foreach (chroma[i]) chroma[i] = byte'(rng.next());
    endfunction

    function void add_noise(tb_rng rng, input int amplitude);
      foreach (luma[i]) luma[i] = clip8(int'(luma[i]) + rng.noise(amplitude));
      foreach (chroma[i]) chroma[i] = clip8(int'(chroma[i]) + rng.noise(amplitude / 2));
    endfunction

    // square at (x0, y0), clipped to the picture; textured squares carry their own pattern
    function void square(input int x0, input int y0, input int size, input bit textured);
      for (int row = y0; row < y0 + size; row++) begin
        for (int col = x0; col < x0 + size; col++) begin
          if (row >= 0 && row < height && col >= 0 && col < width) begin
            luma[row*width+col] = textured ?
                clip8(150 + texture_at(col - x0, row - y0, 7) * 3 / 8) : 8'd220;
            if (row % 2 == 0 && col % 2 == 0) set_chroma(col / 2, row / 2, 80, 190);
          end
        end
      end
    endfunction

    // per-pixel noise over a rectangle, different for every salt
    function void noise_patch(input int x0, input int y0, input int w, input int h, input int salt);
      for (int row = y0; row < y0 + h && row < height; row++)
      for (int col = x0; col < x0 + w && col < width; col++)
      luma[row*width+col] = byte'(lattice(col, row, salt));
      for (int row = y0 / 2; row < (y0 + h) / 2 && row < height / 2; row++)
      for (int col = x0 / 2; col < (x0 + w) / 2 && col < width / 2; col++)
      set_chroma(col, row, lattice(col, row, salt + 1), lattice(col, row, salt + 2));
    endfunction

    // Two smooth ramps added, each flat over its first and last margin pixels. Shifted by up to
    // the margin, the picture equals the edge-replicated original, so the best vectors of the
    // corner MBs point past the corners, and the search reaches them from any start.
    function int ramp(input int position, input int size, input int margin, input int salt);
      int clamped = (position < margin) ? margin : (position > size - 1 - margin) ?
          size - 1 - margin : position;
      int centre = size / 2;
      int detail = texture_at(clamped, 0, salt) / 16;
      return (clamped - centre) * (clamped - centre) / 10 + clamped + detail;
    endfunction

    function void separable(input int shift_x, input int shift_y, input int margin);
      for (int row = 0; row < height; row++)
      for (int col = 0; col < width; col++)
      luma[row*width+col] = clip8(
          10 + ramp(col - shift_x, width, margin, 5) + ramp(row - shift_y, height, margin, 9));
      for (int row = 0; row < height / 2; row++) begin
        for (int col = 0; col < width / 2; col++) begin
          int cb = 64 + ramp(2 * col - shift_x, width, margin, 13) / 2;
          int cr = 64 + ramp(2 * row - shift_y, height, margin, 17) / 2;
          set_chroma(col, row, cb, cr);
        end
      end
    endfunction

    function tb_picture copy();
      tb_picture other = new(width, height);
      other.luma   = luma;
      other.chroma = chroma;
      return other;
    endfunction
  endclass

  // stream context as programmed
  class tb_stream_cfg;
    int width;
    int height;
    int unsigned src_stride;
    int unsigned recon_stride;
    int unsigned recon_base[2];
    int unsigned mmap_base;
    int unsigned roi_base;
    int unsigned ring_base;
    int unsigned ring_size;
    int slice_cap;
    int idr_period;
    int mode;
    int qp_min = 0;
    int qp_max = 51;
    int row_step;
    int unsigned rc_target;
    int unsigned rc_bucket;
    int unsigned rc_ctrl;
    int unsigned rc_idr = RcIdrReset;
    int unsigned pre_gain = 32'h0000_2020;
    int unsigned pre_still_offset = 256;
    int unsigned pre_motion_offset = 512;
    int unsigned pre_floor = 32'h0800_0020;
    int unsigned wake_threshold = 32'h7FFF;
    int unsigned pre_hist = PreHistReset;
    int unsigned pre_cold = PreColdReset;

    function int mb_cols();
      return mb_count(width);
    endfunction

    function int mb_rows();
      return mb_count(height);
    endfunction

    function int coded_width();
      return 16 * mb_cols();
    endfunction

    function int coded_height();
      return 16 * mb_rows();
    endfunction

    function int unsigned recon_bytes();
      return recon_stride * coded_height() * 3 / 2;
    endfunction

    function int unsigned mmap_stride();
      return 16 * ((mb_cols() + 15) / 16);
    endfunction

    function string geometry();
      return $sformatf("%0dx%0d", width, height);
    endfunction

    function tb_stream_cfg copy();
      tb_stream_cfg other = new();
      other.width = width;
      other.height = height;
      other.src_stride = src_stride;
      other.recon_stride = recon_stride;
      other.recon_base = recon_base;
      other.mmap_base = mmap_base;
      other.roi_base = roi_base;
      other.ring_base = ring_base;
      other.ring_size = ring_size;
      other.slice_cap = slice_cap;
      other.idr_period = idr_period;
      other.mode = mode;
      other.qp_min = qp_min;
      other.qp_max = qp_max;
      other.row_step = row_step;
      other.rc_target = rc_target;
      other.rc_bucket = rc_bucket;
      other.rc_ctrl = rc_ctrl;
      other.rc_idr = rc_idr;
      other.pre_gain = pre_gain;
      other.pre_still_offset = pre_still_offset;
      other.pre_motion_offset = pre_motion_offset;
      other.pre_floor = pre_floor;
      other.wake_threshold = wake_threshold;
      other.pre_hist = pre_hist;
      other.pre_cold = pre_cold;
      return other;
    endfunction

    // buffers placed from base, recon buffers, motion map and ring in that order
    function void place(input int unsigned base, input int ring_bytes);
      src_stride = 16 * ((width + 15) / 16);
      recon_stride = coded_width();
      recon_base[0] = base;
      recon_base[1] = base + 32'h0010_0000;
      mmap_base = base + 32'h0020_0000;
      roi_base = base + 32'h0024_0000;
      ring_base = base + 32'h0030_0000;
      ring_size = ring_bytes;
    endfunction
  endclass

  // one submitted job and what was seen of it
  class tb_job;
    int serial;
    int id;
    int stream;
    int qp;
    bit force_idr;
    int unsigned src_luma;
    int unsigned src_chroma;
    tb_picture pic;
    tb_stream_cfg cfg;
    string label;
    int expect_status = StOk;
    int abort_kind = AbortNone;
    int abort_result;
    longint unsigned submit_cycle;
    longint unsigned done_cycle;
    // cycles the watchdog allows the job, or 0 for the bound of its size
    longint unsigned cycle_bound;
    bit checked;
    int status;
    int pic_type;
    int ref_buf;
    int bytes;
    int ring_start;
    logic [31:0] ring_start_word;
    int slices;
    int fillers;
    int mbs;
    bit wake;
    logic [31:0] ring_before;
    bit state_read;
    logic [31:0] state_seen;
    byte unsigned stream_bytes[$];
    byte unsigned mmap[$];
    bit ring_held;
    logic [31:0] ring_rdptr;
    bit late_pop;
    bit floor_read;
    logic [31:0] floor_seen;

    // read faults as whole rows {first, count}, and the write bursts that failed
    int src_luma_failed[2] = '{0, 0};
    int src_chroma_failed[2] = '{0, 0};
    int ref_luma_failed[2] = '{0, 0};
    int ref_chroma_failed[2] = '{0, 0};
    int mmap_read_failed[2] = '{0, 0};
    int unsigned failed_write_lo[$];
    int unsigned failed_write_hi[$];
    bit recon_write_failed;
    bit mmap_write_failed;
    // map bytes before the picture (-1 where the testbench does not know them), and the map
    // that the picture found at MMAP_PREV
    int mmap_before[$];
    byte unsigned mmap_prev[$];

    function bit read_faults();
      return src_luma_failed[1] != 0 || src_chroma_failed[1] != 0 || ref_luma_failed[1] != 0 ||
          ref_chroma_failed[1] != 0;
    endfunction

    function bit write_failed(input int unsigned addr);
      foreach (failed_write_lo[i])
      if (addr >= failed_write_lo[i] && addr <= failed_write_hi[i]) return 1'b1;
      return 1'b0;
    endfunction

    // the picture's MBs as parsed from its bytes
    bit parsed;
    int slice_first[$];
    int mb_kind[$];
    int mb_bits[$];
    int mb_nal_end[$];
    int mb_qp[$];
    int prefix14;
    int prefix15;
    int pcm_mbs;

    // the model's decisions for the same job
    bit modelled;
    int model_kind[$];
    int model_bits[$];
    int model_mv_x[$];
    int model_mv_y[$];
    int model_flags[$];
    int model_qp[$];
    int model_row_qp[$];
    int model_pcm_replays;
    int model_cap_replays;

    function string describe();
      return $sformatf(
          "%s (job %0d, %s %s QP %0d%s)",
          label,
          id,
          pick(
              stream, "preview", "main"
          ),
          cfg.geometry(),
          qp,
          pick(
              force_idr, " forced IDR", ""
          )
      );
    endfunction
  endclass

  // bit reader over an RBSP, for the few header fields the testbench checks
  class tb_bits;
    byte unsigned rbsp[$];
    int position;
    bit overrun;

    // drops the emulation prevention bytes of a NAL unit payload
    function new(input byte unsigned nal[$], input int first);
      int zeros = 0;
      for (int i = first; i < nal.size(); i++) begin
        if (zeros >= 2 && nal[i] == 8'h03) begin
          zeros = 0;
          continue;
        end
        rbsp.push_back(nal[i]);
        zeros = (nal[i] == 8'h00) ? zeros + 1 : 0;
      end
    endfunction

    function int bit1();
      if (position >= 8 * rbsp.size()) begin
        overrun = 1'b1;
        return 0;
      end
      position++;
      return int'(rbsp[(position-1)/8][7-(position-1)%8]);
    endfunction

    function int bits(input int count);
      int value = 0;
      repeat (count) value = (value << 1) | bit1();
      return value;
    endfunction

    function int ue();
      int zeros = 0;
      while (bit1() == 0 && !overrun && zeros < 32) zeros++;
      return (1 << zeros) - 1 + bits(zeros);
    endfunction
  endclass

  // The lowest level of H.264 Table A-1 that holds the picture at 30 frames per second: the
  // frame within MaxFS and MaxMBPS / 30, and each side within sqrt(8 x MaxFS) (clause A.3.1).
  // Levels 1b, 2 and 4.1 are left out, because an earlier row has the same limits.
  function automatic int level_for(input int width_mbs, input int height_mbs);
    int level_idc[13] = '{10, 11, 12, 13, 21, 22, 30, 31, 32, 40, 42, 50, 51};
    int max_mbps[13] = '{
        1485,
        3000,
        6000,
        11880,
        19800,
        20250,
        40500,
        108000,
        216000,
        245760,
        522240,
        589824,
        983040
    };
    int max_fs[13] = '{99, 396, 396, 396, 792, 1620, 1620, 3600, 5120, 8192, 8704, 22080, 36864};
    longint frame = longint'(width_mbs) * longint'(height_mbs);
    foreach (level_idc[k]) begin
      if (frame <= max_fs[k] && 30 * frame <= max_mbps[k] &&
          longint'(width_mbs) * width_mbs <= 8 * longint'(max_fs[k]) &&
          longint'(height_mbs) * height_mbs <= 8 * longint'(max_fs[k]))
        return level_idc[k];
    end
    return 0;
  endfunction

  // checks one picture's bytes as a sequence of NAL units and returns the problems found
  function automatic string check_picture_nals(input byte unsigned data[$], input bit idr,
                                               input int cap, input tb_stream_cfg cfg,
                                               output int slices);
    int starts[$];
    int types[$];
    int first_mb = -1;
    slices = 0;
    if (data.size() < 5) return $sformatf("%0d bytes, too short for a NAL unit", data.size());
    if (!(data[0] == 0 && data[1] == 0 && data[2] == 0 && data[3] == 1))
      return $sformatf(
          "starts with %02h %02h %02h %02h, not a start code", data[0], data[1], data[2], data[3]
      );
    for (int i = 0; i + 3 < data.size(); i++) begin
      if (data[i] == 0 && data[i+1] == 0 && data[i+2] == 0 && data[i+3] == 1) starts.push_back(i);
    end
    foreach (starts[n]) begin
      int begin_at = starts[n];
      int end_at = (n + 1 < starts.size()) ? starts[n+1] : data.size();
      byte unsigned header = data[begin_at+4];
      int nal_type = header & 8'h1F;
      byte unsigned nal[$];
      for (int i = begin_at; i < end_at; i++) nal.push_back(data[i]);
      if (header[7]) return $sformatf("NAL %0d has forbidden_zero_bit set", n);
      for (int i = 4; i + 2 < nal.size(); i++) begin
        if (nal[i] == 0 && nal[i+1] == 0 && nal[i+2] <= 2)
          return $sformatf("NAL %0d has 00 00 %02h at byte %0d", n, nal[i+2], i);
      end
      types.push_back(nal_type);
      if (nal_type == 1 || nal_type == 5) begin
        tb_bits reader = new(nal, 5);
        int mb = reader.ue();
        int slice_type = reader.ue();
        slices++;
        if (header[6:5] == 0) return $sformatf("slice NAL %0d has nal_ref_idc 0", n);
        if ((nal_type == 5) != idr)
          return $sformatf(
              "slice NAL %0d has type %0d in a%s picture", n, nal_type, pick(idr, "n IDR", " P")
          );
        if (slice_type % 5 != (idr ? 2 : 0))
          return $sformatf("slice NAL %0d has slice_type %0d", n, slice_type);
        if (mb <= first_mb || (first_mb < 0 && mb != 0))
          return $sformatf("slice NAL %0d starts at MB %0d after MB %0d", n, mb, first_mb);
        first_mb = mb;
        if (cap != 0 && nal.size() > cap)
          return $sformatf("slice NAL %0d is %0d bytes, over the cap of %0d", n, nal.size(), cap);
      end else if (nal_type == 7) begin
        tb_bits reader = new(nal, 5);
        int profile = reader.bits(8);
        int constraints = reader.bits(8);
        int level = reader.bits(8);
        int sps_id = reader.ue();
        int log2_frame_num = reader.ue() + 4;
        int poc_type = reader.ue();
        int refs = reader.ue();
        int gaps = reader.bit1();
        int width_mbs = reader.ue() + 1;
        int height_mbs = reader.ue() + 1;
        int frame_mbs_only = reader.bit1();
        int direct = reader.bit1();
        int cropping = reader.bit1();
        int crop[4] = '{0, 0, 0, 0};
        if (cropping) foreach (crop[k]) crop[k] = reader.ue();
        if (profile != 66 || !constraints[6])
          return $sformatf("SPS has profile %0d, constraint flags %02h", profile, constraints);
        if (poc_type != 2 || refs != 1 || !frame_mbs_only)
          return $sformatf(
              "SPS has POC type %0d, %0d references, frame_mbs_only %0d",
              poc_type,
              refs,
              frame_mbs_only
          );
        if (width_mbs != cfg.mb_cols() || height_mbs != cfg.mb_rows())
          return $sformatf("SPS codes %0dx%0d MBs for %s", width_mbs, height_mbs, cfg.geometry());
        if (16 * width_mbs - 2 * (crop[0] + crop[1]) != cfg.width ||
            16 * height_mbs - 2 * (crop[2] + crop[3]) != cfg.height)
          return $sformatf(
              "SPS crop %0d %0d %0d %0d for %s", crop[0], crop[1], crop[2], crop[3], cfg.geometry()
          );
        if (reader.overrun) return "SPS ends early";
        if (level != level_for(width_mbs, height_mbs))
          return $sformatf(
              "SPS has level_idc %0d for %0dx%0d MBs, expected %0d",
              level,
              width_mbs,
              height_mbs,
              level_for(
                  width_mbs, height_mbs
              )
          );
        if (level == 0 || sps_id > 31 || log2_frame_num > 16 || gaps != 0 || direct > 1)
          return $sformatf(
              "SPS has level %0d, id %0d, log2_max_frame_num %0d, gaps %0d",
              level,
              sps_id,
              log2_frame_num,
              gaps
          );
      end else if (nal_type != 8) begin
        return $sformatf("NAL %0d has type %0d", n, nal_type);
      end
    end
    if (idr && (types.size() < 3 || types[0] != 7 || types[1] != 8))
      return "IDR picture does not begin with SPS and PPS";
    if (slices == 0) return "no slice NAL unit";
    return "";
  endfunction

endpackage
