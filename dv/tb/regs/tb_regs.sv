module tb_regs;
  import gv_pkg::*;

  localparam time ClkPeriod = 10ns;
  localparam int unsigned WatchdogCycles = 400000;

  // register map, as the host sees it
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] CTRL = 12'h004;
  localparam logic [11:0] STATUS = 12'h008;
  localparam logic [11:0] IRQ_STATUS = 12'h010;
  localparam logic [11:0] IRQ_ENABLE = 12'h014;
  localparam logic [11:0] BUS_ERR_ADDR = 12'h018;
  localparam logic [11:0] BUS_ERR_INFO = 12'h01C;
  localparam logic [11:0] CTX_BASE[2] = '{12'h100, 12'h200};
  localparam logic [11:0] SIZE = 12'h00;
  localparam logic [11:0] SRC_STRIDE = 12'h04;
  localparam logic [11:0] RECON_STRIDE = 12'h08;
  localparam logic [11:0] RECON_BASE0 = 12'h0C;
  localparam logic [11:0] RECON_BASE1 = 12'h10;
  localparam logic [11:0] MMAP_BASE = 12'h14;
  localparam logic [11:0] ROI_BASE = 12'h18;
  localparam logic [11:0] RING_BASE = 12'h1C;
  localparam logic [11:0] RING_SIZE = 12'h20;
  localparam logic [11:0] SLICE_CAP = 12'h24;
  localparam logic [11:0] IDR_PERIOD = 12'h28;
  localparam logic [11:0] MODE = 12'h2C;
  localparam logic [11:0] QP_LIMITS = 12'h30;
  localparam logic [11:0] RC_TARGET = 12'h34;
  localparam logic [11:0] RC_BUCKET = 12'h38;
  localparam logic [11:0] RC_CTRL = 12'h3C;
  localparam logic [11:0] PRE_GAIN = 12'h40;
  localparam logic [11:0] PRE_STILL_OFFSET = 12'h44;
  localparam logic [11:0] PRE_MOTION_OFFSET = 12'h48;
  localparam logic [11:0] PRE_FLOOR = 12'h4C;
  localparam logic [11:0] WAKE_THRESHOLD = 12'h50;
  localparam logic [11:0] PRE_HIST = 12'h54;
  localparam logic [11:0] PRE_COLD = 12'h58;
  localparam logic [11:0] RC_IDR = 12'h5C;
  localparam logic [11:0] RING_RDPTR = 12'h60;
  localparam logic [11:0] RING_WRPTR = 12'h64;
  localparam logic [11:0] STATE = 12'h68;
  localparam logic [11:0] NOISE_FLOOR = 12'h6C;
  localparam logic [11:0] BUCKET_LEVEL = 12'h70;
  localparam logic [11:0] STREAM_CMD = 12'h74;
  localparam logic [11:0] MMAP_PREV = 12'h78;
  localparam logic [11:0] JOB_SRC_LUMA = 12'h300;
  localparam logic [11:0] JOB_SRC_CHROMA = 12'h304;
  localparam logic [11:0] JOB_CTRL = 12'h308;
  localparam logic [11:0] JOB_SUBMIT = 12'h30C;
  localparam logic [11:0] SUBMIT_STATUS = 12'h310;
  localparam logic [11:0] JOB_ABORT = 12'h314;
  localparam logic [11:0] ABORT_STATUS = 12'h318;
  localparam logic [11:0] CPL_INFO = 12'h380;
  localparam logic [11:0] CPL_BYTES = 12'h384;
  localparam logic [11:0] CPL_RING_START = 12'h388;
  localparam logic [11:0] CPL_SLICES = 12'h38C;
  localparam logic [11:0] CPL_FILLERS = 12'h390;
  localparam logic [11:0] CPL_MBS = 12'h394;
  localparam logic [11:0] CPL_POP = 12'h398;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic irq;
  int unsigned seed = 1;
  int errors = 0;
  longint unsigned cycle = 0;

  always #(ClkPeriod / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("watchdog: no end after %0d cycles", WatchdogCycles);
      gv_tb_pkg::end_run(errors + gv_chk_pkg::failures + 1);
    end
  end

  // interfaces and DUT
  gv_apb_if apb_if ();
  gv_job_if job_if ();
  gv_cpl_if cpl_if ();
  gv_ctl_if ctl_if ();
  gv_state_if state_if ();
  gv_ring_if ring_if ();
  gv_err_if rd_err_if ();
  gv_err_if wr_err_if ();

  gv_regs dut (
      .clk   (clk),
      .rst_n (rst_n),
      .apb   (apb_if.sub),
      .job   (job_if.src),
      .cpl   (cpl_if.dst),
      .ctl   (ctl_if.regs),
      .state (state_if.regs),
      .ring  (ring_if.regs),
      .rd_err(rd_err_if.dst),
      .wr_err(wr_err_if.dst),
      .irq   (irq)
  );

  gv_apb_bfm bfm (
      .clk    (clk),
      .psel   (apb_if.psel),
      .penable(apb_if.penable),
      .pwrite (apb_if.pwrite),
      .paddr  (apb_if.paddr),
      .pwdata (apb_if.pwdata),
      .pstrb  (apb_if.pstrb),
      .pprot  (apb_if.pprot),
      .prdata (apb_if.prdata),
      .pready (apb_if.pready),
      .pslverr(apb_if.pslverr)
  );

  task automatic fail(input string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, msg);
  endtask

  // register model

  logic [31:0] ctx_word[2][logic [11:0]];
  logic [31:0] glob_word[logic [11:0]];

  function automatic logic [31:0] ctx_mask(input logic [11:0] offset);
    case (offset)
      SIZE: return 32'h0FFF_0FFF;
      SRC_STRIDE, RECON_STRIDE, SLICE_CAP, IDR_PERIOD: return 32'h0000_FFFF;
      RECON_BASE0, RECON_BASE1, MMAP_BASE, ROI_BASE, RING_BASE, RING_SIZE: return 32'hFFFF_FFFF;
      MODE: return 32'h0000_0007;
      QP_LIMITS: return 32'h0007_3F3F;
      RC_TARGET: return 32'h00FF_FFFF;
      RC_BUCKET: return 32'h0FFF_FFFF;
      RC_CTRL: return 32'hFFFF_007F;
      PRE_GAIN, PRE_STILL_OFFSET, PRE_MOTION_OFFSET: return 32'h0000_FFFF;
      PRE_FLOOR: return 32'hFFFF_003F;
      WAKE_THRESHOLD: return 32'h0000_7FFF;
      PRE_HIST: return 32'hFFFF_FFFF;
      PRE_COLD: return 32'hFFFF_00FF;
      RC_IDR: return 32'h0000_003F;
      RING_RDPTR: return 32'hFFFF_FFFF;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] glob_mask(input logic [11:0] addr);
    case (addr)
      CTRL: return 32'h1;
      IRQ_ENABLE: return 32'h3F;
      JOB_SRC_LUMA, JOB_SRC_CHROMA: return 32'hFFFF_FFFF;
      JOB_CTRL: return 32'h0000_3F03;
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit ctx_mapped(input logic [11:0] offset);
    return offset <= 12'h78;
  endfunction

  function automatic bit is_mapped(input logic [11:0] addr);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    if (word[11:8] == 4'h1 || word[11:8] == 4'h2) return ctx_mapped({4'h0, word[7:0]});
    case (word)
      ID, CTRL, STATUS, IRQ_STATUS, IRQ_ENABLE, BUS_ERR_ADDR, BUS_ERR_INFO: return 1;
      JOB_SRC_LUMA, JOB_SRC_CHROMA, JOB_CTRL, JOB_SUBMIT, SUBMIT_STATUS, JOB_ABORT, ABORT_STATUS:
      return 1;
      CPL_INFO, CPL_BYTES, CPL_RING_START, CPL_SLICES, CPL_FILLERS, CPL_MBS, CPL_POP: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic logic [31:0] lane_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // RW registers only; commands are modelled by the tasks that issue them
  function automatic void model_write(input logic [11:0] addr, input logic [31:0] data,
                                      input logic [3:0] strb);
    logic [11:0] word;
    logic [31:0] lanes;
    word  = {addr[11:2], 2'b00};
    lanes = lane_mask(strb);
    if (word[11:8] == 4'h1 || word[11:8] == 4'h2) begin
      int s;
      logic [11:0] offset;
      s = word[11:8] - 1;
      offset = {4'h0, word[7:0]};
      if (ctx_mask(offset) != 0) begin
        ctx_word[s][offset] = ((ctx_word[s][offset] & ~lanes) | (data & lanes)) & ctx_mask(offset);
      end
    end else if (glob_mask(word) != 0) begin
      glob_word[word] = ((glob_word[word] & ~lanes) | (data & lanes)) & glob_mask(word);
    end
  endfunction

  function automatic logic [31:0] model_rw(input logic [11:0] addr);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    if (word[11:8] == 4'h1 || word[11:8] == 4'h2) begin
      return ctx_word[word[11:8]-1][{4'h0, word[7:0]}];
    end
    return glob_word[word];
  endfunction

  function automatic bit is_rw(input logic [11:0] addr);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    if (word[11:8] == 4'h1 || word[11:8] == 4'h2) return ctx_mask({4'h0, word[7:0]}) != 0;
    return glob_mask(word) != 0;
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < 2; s++) begin
      for (int offset = 0; offset < 256; offset += 4) begin
        ctx_word[s][offset] = '0;
      end
      // pre-analysis defaults of the interface document
      ctx_word[s][PRE_GAIN] = 32'h0000_2020;
      ctx_word[s][PRE_STILL_OFFSET] = 32'd256;
      ctx_word[s][PRE_MOTION_OFFSET] = 32'd512;
      ctx_word[s][PRE_FLOOR] = (32'd2048 << 16) | 32'd32;
      ctx_word[s][PRE_HIST] = (32'd768 << 16) | (32'd15 << 12) | (32'd1 << 8) | 32'h18;
      ctx_word[s][PRE_COLD] = (32'd2048 << 16) | 32'h30;
      ctx_word[s][RC_IDR] = 32'd6;
    end
    foreach (glob_word[a]) glob_word[a] = '0;
    glob_word[CTRL] = '0;
    glob_word[IRQ_ENABLE] = '0;
    glob_word[JOB_SRC_LUMA] = '0;
    glob_word[JOB_SRC_CHROMA] = '0;
    glob_word[JOB_CTRL] = '0;
  endfunction

  // configuration captured into a job, from the model's words
  function automatic gv_stream_cfg_t model_cfg(input int s);
    gv_stream_cfg_t cfg;
    cfg.width = ctx_word[s][SIZE][11:0];
    cfg.height = ctx_word[s][SIZE][27:16];
    cfg.src_stride = ctx_word[s][SRC_STRIDE][15:0];
    cfg.recon_stride = ctx_word[s][RECON_STRIDE][15:0];
    cfg.recon_base0 = ctx_word[s][RECON_BASE0];
    cfg.recon_base1 = ctx_word[s][RECON_BASE1];
    cfg.mmap_base = ctx_word[s][MMAP_BASE];
    cfg.roi_base = ctx_word[s][ROI_BASE];
    cfg.ring_base = ctx_word[s][RING_BASE];
    cfg.ring_size = ctx_word[s][RING_SIZE];
    cfg.slice_cap = ctx_word[s][SLICE_CAP][15:0];
    cfg.idr_period = ctx_word[s][IDR_PERIOD][15:0];
    cfg.mmap_enable = ctx_word[s][MODE][0];
    cfg.roi_enable = ctx_word[s][MODE][1];
    cfg.rc_enable = ctx_word[s][MODE][2];
    cfg.qp_min = ctx_word[s][QP_LIMITS][5:0];
    cfg.qp_max = ctx_word[s][QP_LIMITS][13:8];
    cfg.qp_row_step = ctx_word[s][QP_LIMITS][18:16];
    cfg.rc_target = ctx_word[s][RC_TARGET][23:0];
    cfg.rc_bucket_size = ctx_word[s][RC_BUCKET][27:0];
    cfg.rc_bucket_high = ctx_word[s][RC_CTRL][6:0];
    cfg.scene_threshold = ctx_word[s][RC_CTRL][31:16];
    cfg.rc_idr_ratio = ctx_word[s][RC_IDR][5:0];
    cfg.still_gain = ctx_word[s][PRE_GAIN][7:0];
    cfg.motion_gain = ctx_word[s][PRE_GAIN][15:8];
    cfg.still_offset = ctx_word[s][PRE_STILL_OFFSET][15:0];
    cfg.motion_offset = ctx_word[s][PRE_MOTION_OFFSET][15:0];
    cfg.floor_percentile = ctx_word[s][PRE_FLOOR][5:0];
    cfg.floor_max = ctx_word[s][PRE_FLOOR][31:16];
    cfg.wake_threshold = ctx_word[s][WAKE_THRESHOLD][14:0];
    cfg.level_gain = ctx_word[s][PRE_HIST][7:0];
    cfg.level_step = ctx_word[s][PRE_HIST][11:8];
    cfg.explain = ctx_word[s][PRE_HIST][15:12];
    cfg.level_offset = ctx_word[s][PRE_HIST][31:16];
    cfg.cold_gain = ctx_word[s][PRE_COLD][7:0];
    cfg.cold_offset = ctx_word[s][PRE_COLD][31:16];
    return cfg;
  endfunction

  function automatic gv_job_t model_job(input logic [7:0] job_id);
    gv_job_t job;
    int s;
    s = glob_word[JOB_CTRL][0];
    job.job_id = job_id;
    job.stream = stream_e'(s);
    job.src_luma = glob_word[JOB_SRC_LUMA];
    job.src_chroma = glob_word[JOB_SRC_CHROMA];
    job.qp = glob_word[JOB_CTRL][13:8];
    job.force_idr = glob_word[JOB_CTRL][1];
    job.abort = 1'b0;
    job.cfg = model_cfg(s);
    return job;
  endfunction

  // submission check, first failing rule in priority order
  function automatic bit overlaps(input longint a, input longint a_len, input longint b,
                                  input longint b_len);
    if (a_len == 0 || b_len == 0) return 0;
    return (a < b + b_len) && (b < a + a_len);
  endfunction

  function automatic status_e model_check(input int queued);
    int s;
    longint w, h, cw, ch, mb_cols, mb_rows, qp, qmin, qmax, src_stride, recon_stride;
    longint cap, ring_size, mmap_en, roi_en;
    longint base[6];
    longint len[6];
    bit used[6];
    s = glob_word[JOB_CTRL][0];
    w = ctx_word[s][SIZE] & 32'hFFF;
    h = (ctx_word[s][SIZE] >> 16) & 32'hFFF;
    qp = glob_word[JOB_CTRL][13:8];
    qmin = ctx_word[s][QP_LIMITS][5:0];
    qmax = ctx_word[s][QP_LIMITS][13:8];
    src_stride = ctx_word[s][SRC_STRIDE];
    recon_stride = ctx_word[s][RECON_STRIDE];
    cap = ctx_word[s][SLICE_CAP];
    ring_size = ctx_word[s][RING_SIZE];
    mmap_en = ctx_word[s][MODE][0];
    roi_en = ctx_word[s][MODE][1];
    cw = (w + 15) / 16 * 16;
    ch = (h + 15) / 16 * 16;
    mb_cols = cw / 16;
    mb_rows = ch / 16;

    if (queued >= 4) return STATUS_REJ_QUEUE_FULL;
    if (w % 2 != 0 || h % 2 != 0 || w < 64 || w > 2560 || h < 32 || h > 2048) begin
      return STATUS_REJ_SIZE;
    end
    if (qp > 51 || qmin > 51 || qmax > 51 || qmin > qmax) return STATUS_REJ_QP;
    if (glob_word[JOB_SRC_LUMA] % 16 != 0 || glob_word[JOB_SRC_CHROMA] % 16 != 0 ||
        ctx_word[s][RECON_BASE0] % 16 != 0 || ctx_word[s][RECON_BASE1] % 16 != 0 ||
        (mmap_en != 0 && ctx_word[s][MMAP_BASE] % 16 != 0) ||
        (roi_en != 0 && ctx_word[s][ROI_BASE] % 16 != 0) || ctx_word[s][RING_BASE] % 16 != 0 ||
        src_stride % 16 != 0 || recon_stride % 16 != 0 || ring_size % 16 != 0) begin
      return STATUS_REJ_ALIGN;
    end
    if (src_stride < w || recon_stride < cw) return STATUS_REJ_STRIDE;

    base[0] = glob_word[JOB_SRC_LUMA];
    len[0]  = src_stride * h;
    base[1] = glob_word[JOB_SRC_CHROMA];
    len[1]  = src_stride * h / 2;
    base[2] = ctx_word[s][RECON_BASE0];
    len[2]  = recon_stride * ch * 3 / 2;
    base[3] = ctx_word[s][RECON_BASE1];
    len[3]  = len[2];
    base[4] = ctx_word[s][MMAP_BASE];
    len[4]  = ((mb_cols + 15) / 16 * 16) * mb_rows;
    base[5] = ctx_word[s][RING_BASE];
    len[5]  = ring_size;
    for (int i = 0; i < 6; i++) used[i] = 1;
    used[4] = (mmap_en != 0);
    for (int i = 0; i < 6; i++) begin
      for (int j = i + 1; j < 6; j++) begin
        if (j >= 2 && used[i] && used[j] && overlaps(base[i], len[i], base[j], len[j])) begin
          return STATUS_REJ_OVERLAP;
        end
      end
    end
    if (ring_size < 4 * mb_cols * mb_rows + 1024 + (cap == 0 ? 65536 : cap) ||
        (cap != 0 && cap < 800)) begin
      return STATUS_REJ_RING;
    end
    if (ctx_word[s][PRE_FLOOR][5:0] > 63 || ctx_word[s][RC_CTRL][6:0] > 100 ||
        ctx_word[s][RC_IDR][5:0] < 4) begin
      return STATUS_REJ_PARAM;
    end
    return STATUS_OK;
  endfunction

  // host access helpers

  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [3:0] strb = 4'hF);
    logic err;
    bfm.write(addr, data, strb, err);
    if (err !== !is_mapped(addr)) begin
      fail($sformatf("write 0x%03h: PSLVERR %0b, expected %0b", addr, err, !is_mapped(addr)));
    end
    model_write(addr, data, strb);
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    bfm.read(addr, data, err);
    if (err !== !is_mapped(addr)) begin
      fail($sformatf("read 0x%03h: PSLVERR %0b, expected %0b", addr, err, !is_mapped(addr)));
    end
    if (!is_mapped(addr) && data !== 32'h0) begin
      fail($sformatf("read 0x%03h unmapped: data 0x%08h", addr, data));
    end
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] expected,
                          input string what = "");
    logic [31:0] data;
    rd(addr, data);
    if (data !== expected) begin
      fail($sformatf("read 0x%03h %s: 0x%08h, expected 0x%08h", addr, what, data, expected));
    end
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // sequencer, writer and DMA stand-in

  typedef enum int {
    SEQ_IDLE,
    SEQ_RUN,
    SEQ_POST
  } seq_state_e;

  bit seq_auto = 0;
  int seq_ready_pct = 50;
  int seq_run_max = 12;
  bit seq_hold = 0;
  int seq_error_pct = 10;
  bit seq_ring_forced = 0;
  logic [31:0] seq_ring_start;
  seq_state_e seq_state;
  gv_job_t seq_job;
  int seq_timer;
  bit seq_aborted;
  gv_job_t received[$];
  gv_cpl_t posted[$];
  gv_stream_state_t exp_state[2];
  logic [31:0] exp_wr_ptr[2];
  logic [7:0] abort_pulses[$];

  function automatic gv_cpl_t make_cpl(input gv_job_t job, input bit aborted_running);
    gv_cpl_t cpl;
    cpl.job_id = job.job_id;
    cpl.stream = job.stream;
    if (job.abort) begin
      cpl.status = STATUS_ABORTED_QUEUED;
    end else if (aborted_running) begin
      cpl.status = STATUS_ABORTED;
    end else if ($urandom_range(99) < seq_error_pct) begin
      cpl.status = status_e'($urandom_range(3, 7));
    end else begin
      cpl.status = STATUS_OK;
    end
    cpl.pic_type = pic_type_e'($urandom_range(3));
    cpl.ref_buf = 1'($urandom);
    cpl.bytes = $urandom;
    cpl.ring_start = seq_ring_forced ? seq_ring_start : $urandom;
    cpl.slices = 16'($urandom);
    cpl.fillers = 15'($urandom);
    cpl.committed_mbs = 15'($urandom);
    cpl.wake = 1'($urandom);
    return cpl;
  endfunction

  function automatic gv_stream_state_t random_state();
    gv_stream_state_t value;
    logic [$bits(gv_stream_state_t)-1:0] bits;
    for (int i = 0; i < $bits(gv_stream_state_t); i += 32) begin
      bits[i+:32] = $urandom;
    end
    value = bits;
    return value;
  endfunction

  always @(posedge clk) begin
    if (rst_n && ctl_if.abort === 1'b1) begin
      abort_pulses.push_back(ctl_if.abort_job_id);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_state <= SEQ_IDLE;
      seq_aborted <= 1'b0;
      job_if.ready <= 1'b0;
      cpl_if.valid <= 1'b0;
      ctl_if.busy <= 1'b0;
      ctl_if.running <= 1'b0;
      ctl_if.running_job_id <= '0;
      ctl_if.running_stream <= STREAM_MAIN;
      ctl_if.wake <= 1'b0;
      state_if.wr_valid <= 1'b0;
      ring_if.publish <= 1'b0;
    end else if (seq_auto) begin
      state_if.wr_valid <= 1'b0;
      ring_if.publish <= 1'b0;
      ctl_if.wake <= 1'b0;
      case (seq_state)
        SEQ_IDLE: begin
          if (job_if.valid && job_if.ready) begin
            received.push_back(job_if.job);
            seq_job <= job_if.job;
            seq_timer <= $urandom_range(seq_run_max);
            seq_aborted <= 1'b0;
            seq_state <= SEQ_RUN;
            job_if.ready <= 1'b0;
            ctl_if.busy <= 1'b1;
            ctl_if.running <= 1'b1;
            ctl_if.running_job_id <= job_if.job.job_id;
            ctl_if.running_stream <= job_if.job.stream;
          end else begin
            job_if.ready <= ($urandom_range(99) < seq_ready_pct);
          end
        end
        SEQ_RUN: begin
          bit aborted;
          aborted = seq_aborted || (ctl_if.abort && ctl_if.abort_job_id == seq_job.job_id);
          seq_aborted <= aborted;
          if (seq_timer == 0 && !seq_hold) begin
            gv_cpl_t cpl;
            gv_stream_state_t next_state;
            cpl = make_cpl(seq_job, aborted);
            posted.push_back(cpl);
            cpl_if.valid <= 1'b1;
            cpl_if.cpl <= cpl;
            seq_state <= SEQ_POST;
            if (!seq_job.abort) begin
              next_state = random_state();
              exp_state[seq_job.stream] = next_state;
              exp_wr_ptr[seq_job.stream] = $urandom;
              state_if.wr_valid <= 1'b1;
              state_if.wr_stream <= seq_job.stream;
              state_if.wr_state <= next_state;
              ring_if.publish <= 1'b1;
              ring_if.publish_stream <= seq_job.stream;
              ring_if.publish_ptr <= exp_wr_ptr[seq_job.stream];
              if ($urandom_range(3) == 0) begin
                ctl_if.wake <= 1'b1;
                ctl_if.wake_stream <= seq_job.stream;
              end
            end
          end else if (seq_timer != 0) begin
            seq_timer <= seq_timer - 1;
          end
        end
        default: begin
          if (cpl_if.ready) begin
            cpl_if.valid <= 1'b0;
            ctl_if.busy <= 1'b0;
            ctl_if.running <= 1'b0;
            seq_state <= SEQ_IDLE;
          end
        end
      endcase
    end
  end

  // job and completion bookkeeping

  gv_job_t expected_jobs[$];
  int abort_result[int];
  int queued_abort[int];

  function automatic void note_abort(input logic [7:0] id, input int result);
    if (result == 0) return;
    if (!abort_result.exists(int'(id)) || abort_result[int'(id)] != 1) begin
      abort_result[int'(id)] = result;
    end
    if (result == 1) queued_abort[int'(id)] = 1;
  endfunction
  int status_seen[16];
  int accepted = 0;
  int retired = 0;
  logic [7:0] next_id = 0;

  task automatic write_job_regs(input int s, input logic [31:0] luma, input logic [31:0] chroma,
                                input int qp, input bit force_idr);
    wr(JOB_SRC_LUMA, luma);
    wr(JOB_SRC_CHROMA, chroma);
    wr(JOB_CTRL, (qp << 8) | (force_idr << 1) | s);
  endtask

  // submit and check the outcome against the model
  task automatic submit(input int queued, output bit ok);
    logic err;
    logic [31:0] status_word;
    status_e expected;
    expected = model_check(queued);
    bfm.write(JOB_SUBMIT, 32'h1, 4'hF, err);
    if (err) fail("JOB_SUBMIT: PSLVERR");
    if (bfm.last_wait != 7) fail($sformatf("JOB_SUBMIT: %0d wait states", bfm.last_wait));
    rd(SUBMIT_STATUS, status_word);
    if (status_word[3:0] !== expected) begin
      fail($sformatf("submission status %0d, expected %0d", status_word[3:0], expected));
    end
    ok = (status_word[3:0] == STATUS_OK);
    status_seen[status_word[3:0]]++;
    if (status_word[16] !== ok) fail("SUBMIT_STATUS.ACCEPTED mismatch");
    if (ok) begin
      if (status_word[15:8] !== next_id) begin
        fail($sformatf("job id %0d, expected %0d", status_word[15:8], next_id));
      end
      expected_jobs.push_back(model_job(next_id));
      next_id++;
      accepted++;
    end
  endtask

  // pop one completion, check it against what the sequencer posted
  task automatic pop_check(output bit popped);
    logic [31:0] info;
    gv_cpl_t cpl;
    popped = 0;
    rd(CPL_INFO, info);
    if (!info[31]) return;
    if (posted.size() == 0) begin
      fail("completion visible with none posted");
      return;
    end
    cpl = posted.pop_front();
    if (info !== {1'b1, 11'b0, cpl.wake, cpl.ref_buf, cpl.pic_type, cpl.status, 3'b0, cpl.stream,
                  cpl.job_id}) begin
      fail($sformatf("CPL_INFO 0x%08h for job %0d", info, cpl.job_id));
    end
    rd_check(CPL_BYTES, cpl.bytes, "bytes");
    rd_check(CPL_RING_START, {1'b0, cpl.ring_start[30:0]}, "ring start");
    rd_check(CPL_SLICES, 32'(cpl.slices), "slices");
    rd_check(CPL_FILLERS, 32'(cpl.fillers), "fillers");
    rd_check(CPL_MBS, 32'(cpl.committed_mbs), "mbs");
    if (cpl.job_id !== 8'(retired)) begin
      fail($sformatf("retired job %0d, expected %0d", cpl.job_id, 8'(retired)));
    end
    if (abort_result.exists(int'(cpl.job_id))) begin
      if (abort_result[int'(cpl.job_id)] == 1 && cpl.status != STATUS_ABORTED_QUEUED) begin
        fail($sformatf("job %0d aborted in the queue retired with %0d", cpl.job_id, cpl.status));
      end
      abort_result.delete(int'(cpl.job_id));
    end else if (cpl.status == STATUS_ABORTED_QUEUED || cpl.status == STATUS_ABORTED) begin
      fail($sformatf("job %0d retired aborted without an abort", cpl.job_id));
    end
    wr(CPL_POP, 32'h1);
    retired++;
    popped = 1;
  endtask

  // run the stand-in until every accepted job retired
  task automatic drain();
    bit popped;
    int guard;
    guard = 0;
    while (retired < accepted) begin
      pop_check(popped);
      if (!popped) idle(4);
      guard++;
      if (guard > 5000) begin
        fail("drain: jobs never retired");
        return;
      end
    end
  endtask

  // jobs handed over match the captured parameters, in order
  task automatic check_received();
    while (received.size() > 0) begin
      gv_job_t got;
      gv_job_t exp;
      got = received.pop_front();
      if (expected_jobs.size() == 0) begin
        fail($sformatf("job %0d handed over but never accepted", got.job_id));
        continue;
      end
      exp = expected_jobs.pop_front();
      exp.abort = queued_abort.exists(int'(exp.job_id));
      queued_abort.delete(int'(exp.job_id));
      if (got.abort && !exp.abort) fail($sformatf("job %0d handed over aborted", got.job_id));
      got.abort = exp.abort;
      if (got !== exp) begin
        fail($sformatf("job %0d handed over with other parameters than submitted", got.job_id));
      end
    end
  endtask

  // configurations

  task automatic write_cfg_valid(input int s, input int w, input int h);
    int cw, ch, stride, recon_stride, recon_bytes;
    logic [11:0] base;
    base = CTX_BASE[s];
    cw = (w + 15) / 16 * 16;
    ch = (h + 15) / 16 * 16;
    stride = cw + 16 * $urandom_range(0, 2);
    recon_stride = cw + 16 * $urandom_range(0, 2);
    recon_bytes = recon_stride * ch * 3 / 2;
    wr(base + SIZE, (h << 16) | w);
    wr(base + SRC_STRIDE, stride);
    wr(base + RECON_STRIDE, recon_stride);
    wr(base + RECON_BASE0, 32'h2000_0000 + s * 32'h0400_0000);
    wr(base + RECON_BASE1, 32'h2000_0000 + s * 32'h0400_0000 + 32'(recon_bytes) + 32'h100);
    wr(base + MMAP_BASE, 32'h3000_0000 + s * 32'h0010_0000);
    wr(base + ROI_BASE, 32'h3100_0000 + s * 32'h0010_0000);
    wr(base + RING_BASE, 32'h4000_0000 + s * 32'h0100_0000);
    wr(base + RING_SIZE, 32'h0010_0000);
    wr(base + SLICE_CAP, 1200);
    wr(base + IDR_PERIOD, 30);
    wr(base + MODE, 32'h3);
    wr(base + QP_LIMITS, (1 << 16) | (45 << 8) | 20);
    wr(base + RC_TARGET, 20000);
    wr(base + RC_BUCKET, 400000);
    wr(base + RC_CTRL, (500 << 16) | 90);
    wr(base + RC_IDR, $urandom_range(4, 12));
    wr(base + PRE_GAIN, 32'h3018);
    wr(base + PRE_STILL_OFFSET, 64);
    wr(base + PRE_MOTION_OFFSET, 256);
    wr(base + PRE_FLOOR, (4000 << 16) | 32);
    wr(base + WAKE_THRESHOLD, 20);
    write_job_regs(s, 32'h1000_0000 + s * 32'h0400_0000, 32'h1200_0000 + s * 32'h0400_0000, 30, 0);
  endtask

  // a random context: mostly legal, with a few rules broken on purpose
  task automatic write_cfg_random(input int s);
    int w, h, cw, ch, stride, recon_stride, mb_cols, mb_rows, cap, ring;
    longint recon_bytes;
    logic [31:0] luma, chroma, recon0, recon1, mmap, roi, ring_base;
    int qp, qmin, qmax, high, idr_ratio, mode;
    logic [11:0] base;
    base = CTX_BASE[s];
    w = 2 * $urandom_range(32, 200);
    h = 2 * $urandom_range(16, 120);
    if ($urandom_range(9) == 0) w = 2 * $urandom_range(32, 1280);
    if ($urandom_range(9) == 0) h = 2 * $urandom_range(16, 1024);
    cw = (w + 15) / 16 * 16;
    ch = (h + 15) / 16 * 16;
    mb_cols = cw / 16;
    mb_rows = ch / 16;
    stride = cw + 16 * $urandom_range(0, 3);
    recon_stride = cw + 16 * $urandom_range(0, 3);
    recon_bytes = longint'(recon_stride) * ch * 3 / 2;
    luma = 32'h1000_0000 + 16 * $urandom_range(0, 4096);
    chroma = luma + stride * h + 16 * $urandom_range(0, 64);
    recon0 = 32'h2000_0000 + 16 * $urandom_range(0, 4096);
    recon1 = recon0 + 32'(recon_bytes) + 16 * $urandom_range(0, 64);
    mmap = 32'h3000_0000 + 16 * $urandom_range(0, 4096);
    roi = 32'h3100_0000 + 16 * $urandom_range(0, 4096);
    ring_base = 32'h4000_0000 + 16 * $urandom_range(0, 4096);
    cap = ($urandom_range(3) == 0) ? 0 : $urandom_range(800, 60000);
    ring = 4 * mb_cols * mb_rows + 1024 + (cap == 0 ? 65536 : cap);
    ring = (ring + 15) / 16 * 16 + 16 * $urandom_range(0, 256);
    qmin = $urandom_range(0, 30);
    qmax = $urandom_range(qmin, 51);
    qp = $urandom_range(0, 51);
    high = $urandom_range(0, 100);
    idr_ratio = $urandom_range(4, 63);
    mode = $urandom_range(0, 7);

    // broken rules
    case ($urandom_range(
        0, 15
    ))
      0: w = w + 1;
      1: h = ($urandom_range(1) == 0) ? h + 1 : 2 * $urandom_range(1, 15);
      2: w = ($urandom_range(1) == 0) ? 2 * $urandom_range(1, 31) : 2 * $urandom_range(1281, 2047);
      3: qp = $urandom_range(52, 63);
      4: begin
        qmin = $urandom_range(20, 51);
        qmax = $urandom_range(0, qmin - 1);
      end
      5: qmax = $urandom_range(52, 63);
      6: begin
        case ($urandom_range(
            0, 6
        ))
          0: luma += $urandom_range(1, 15);
          1: chroma += $urandom_range(1, 15);
          2: recon1 += $urandom_range(1, 15);
          3: mmap += $urandom_range(1, 15);
          4: roi += $urandom_range(1, 15);
          5: stride += $urandom_range(1, 15);
          default: ring += $urandom_range(1, 15);
        endcase
      end
      7: stride = (cw > 64 && $urandom_range(1) == 0) ? (w / 16) * 16 - 16 : stride;
      8: recon_stride = (cw / 16 - 1) * 16;
      9: begin
        case ($urandom_range(
            0, 5
        ))
          0: recon1 = recon0 + 16 * $urandom_range(0, 100);
          1: ring_base = recon0 + 16 * $urandom_range(0, 100);
          2: mmap = recon1 + 16 * $urandom_range(0, 3);
          3: ring_base = luma + 16 * $urandom_range(0, 100);
          4: mmap = chroma - 16 * $urandom_range(0, 3);
          default: recon0 = ring_base + 32'(ring) - 16;
        endcase
      end
      10: ring = ring - 16 * $urandom_range(1, 64) - 4 * mb_cols * mb_rows;
      11: cap = $urandom_range(1, 799);
      12: high = $urandom_range(101, 127);
      13: begin
        chroma = luma + 16 * $urandom_range(0, 8);
      end
      14: idr_ratio = $urandom_range(0, 3);
      default: ;
    endcase
    if ($urandom_range(7) == 0) qp = $urandom_range(52, 63);
    if ($urandom_range(7) == 0) high = $urandom_range(101, 127);
    if (ring < 0) ring = 16;

    wr(base + SIZE, (h << 16) | w);
    wr(base + SRC_STRIDE, stride);
    wr(base + RECON_STRIDE, recon_stride);
    wr(base + RECON_BASE0, recon0);
    wr(base + RECON_BASE1, recon1);
    wr(base + MMAP_BASE, mmap);
    wr(base + ROI_BASE, roi);
    wr(base + RING_BASE, ring_base);
    wr(base + RING_SIZE, ring);
    wr(base + SLICE_CAP, cap);
    wr(base + MODE, mode);
    wr(base + QP_LIMITS, (qmax << 8) | qmin);
    wr(base + RC_CTRL, ($urandom_range(0, 65535) << 16) | high);
    wr(base + RC_IDR, idr_ratio);
    wr(base + PRE_FLOOR, $urandom);
    write_job_regs(s, luma, chroma, qp, 1'($urandom));
  endtask

  // tests

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    idle(cycles);
    seq_auto = 0;
    posted.delete();
    received.delete();
    expected_jobs.delete();
    abort_result.delete();
    queued_abort.delete();
    abort_pulses.delete();
    accepted = 0;
    retired = 0;
    next_id = 0;
    exp_state[0] = '0;
    exp_state[1] = '0;
    exp_wr_ptr[0] = '0;
    exp_wr_ptr[1] = '0;
    model_reset();
    rst_n <= 1'b1;
  endtask

  task automatic sweep_idle(input string phase);
    for (int a = 0; a < 4096; a += 4) begin
      logic [31:0] expected;
      expected = is_rw(12'(a)) ? model_rw(12'(a)) : (a == ID ? 32'h4756_0100 : 32'h0);
      rd_check(12'(a), expected, phase);
    end
  endtask

  task automatic test_registers();
    logic [11:0] rw_list[$];
    logic [11:0] ro_list[$];
    for (int a = 0; a < 4096; a += 4) begin
      if (is_rw(12'(a))) rw_list.push_back(12'(a));
      else if (is_mapped(
              12'(a)
          ) && !(12'(a) inside {JOB_SUBMIT, JOB_ABORT, CPL_POP, IRQ_STATUS,
                                CTX_BASE[0] + STREAM_CMD, CTX_BASE[1] + STREAM_CMD})) begin
        ro_list.push_back(12'(a));
      end
    end
    for (int n = 0; n < 600; n++) begin
      logic [11:0] addr;
      logic [31:0] data;
      data = $urandom;
      case ($urandom_range(
          0, 9
      ))
        0: addr = ro_list[$urandom_range(0, ro_list.size()-1)];
        1: addr = 12'($urandom) & 12'hFFC;
        2: addr = rw_list[$urandom_range(0, rw_list.size()-1)] | 12'($urandom_range(0, 3));
        default: addr = rw_list[$urandom_range(0, rw_list.size()-1)];
      endcase
      if ({addr[11:2], 2'b00} == CTRL) data[0] = 1'b0;
      if (!is_mapped(
              addr
          ) || !(addr inside {JOB_SUBMIT, JOB_ABORT, CPL_POP, IRQ_STATUS, CTX_BASE[0] + STREAM_CMD,
                              CTX_BASE[1] + STREAM_CMD})) begin
        wr(addr, data, 4'($urandom));
      end
      addr = rw_list[$urandom_range(0, rw_list.size()-1)];
      rd_check(addr, model_rw(addr), "read back");
    end
    sweep_idle("after writes");

    // commands with their byte unstrobed do nothing
    write_cfg_valid(0, 176, 144);
    wr(JOB_SUBMIT, 32'h1, 4'hE);
    rd_check(SUBMIT_STATUS, 32'h0, "submit without its byte");
    wr(JOB_SUBMIT, 32'hFFFF_FFFE);
    rd_check(SUBMIT_STATUS, 32'h0, "submit with bit 0 clear");
    rd_check(STATUS, 32'h0, "no job queued");
  endtask

  task automatic test_checks();
    bit ok;
    logic [31:0] word;
    // each rule alone
    for (int rule = 0; rule < 13; rule++) begin
      int s;
      logic [11:0] base;
      s = rule % 2;
      base = CTX_BASE[s];
      write_cfg_valid(s, 176, 144);
      case (rule)
        0: wr(base + SIZE, (144 << 16) | 177);
        1: wr(base + SIZE, (30 << 16) | 176);
        2: wr(JOB_CTRL, (52 << 8) | s);
        3: wr(base + QP_LIMITS, (20 << 8) | 21);
        4: wr(base + RECON_BASE1, model_rw(base + RECON_BASE1) + 8);
        5: wr(base + SRC_STRIDE, 160);
        6: wr(base + RECON_BASE1, model_rw(base + RECON_BASE0) + 32'h1000);
        7: wr(base + RING_SIZE, 2400);
        8: wr(base + SLICE_CAP, 799);
        9: wr(base + RC_CTRL, 101);
        10: wr(base + MMAP_BASE, model_rw(base + RING_BASE) + 32'h0F_FFF0);
        11: wr(base + RC_IDR, 3);
        default: wr(JOB_SRC_CHROMA, model_rw(base + RING_BASE) - 16);
      endcase
      submit(0, ok);
      if (ok) fail($sformatf("rule %0d: illegal job accepted", rule));
    end

    // exactly at the limits
    write_cfg_valid(1, 64, 32);
    wr(CTX_BASE[1] + RING_SIZE, 4 * 4 * 2 + 1024 + 1200 - 16);
    wr(CTX_BASE[1] + RC_CTRL, 100);
    submit(0, ok);
    if (ok) fail("ring one beat short accepted");
    wr(CTX_BASE[1] + RING_SIZE, 4 * 4 * 2 + 1024 + 1200);
    wr(CTX_BASE[1] + RC_IDR, 3);
    submit(0, ok);
    if (ok) fail("IDR_RATIO 3 accepted");
    wr(CTX_BASE[1] + RC_IDR, 4);
    submit(0, ok);
    if (!ok) fail("smallest legal job rejected");
    write_cfg_valid(0, 2560, 2048);
    wr(CTX_BASE[0] + SLICE_CAP, 800);
    wr(CTX_BASE[0] + QP_LIMITS, (51 << 8) | 51);
    wr(JOB_CTRL, 51 << 8);
    submit(1, ok);
    if (!ok) fail("largest legal job rejected");

    // priority: break every rule, then mend them in order
    write_cfg_valid(0, 176, 144);
    wr(CTX_BASE[0] + RC_IDR, 0);
    wr(CTX_BASE[0] + RC_CTRL, 120);
    wr(CTX_BASE[0] + SLICE_CAP, 100);
    wr(CTX_BASE[0] + RECON_BASE1, model_rw(CTX_BASE[0] + RECON_BASE0));
    wr(CTX_BASE[0] + RECON_STRIDE, 160);
    wr(CTX_BASE[0] + RECON_BASE0, model_rw(CTX_BASE[0] + RECON_BASE0) + 4);
    wr(CTX_BASE[0] + QP_LIMITS, 52 << 8);
    wr(CTX_BASE[0] + SIZE, (144 << 16) | 175);
    for (int k = 0; k < 9; k++) begin
      submit(2, ok);
      case (k)
        0: wr(CTX_BASE[0] + SIZE, (144 << 16) | 176);
        1: wr(CTX_BASE[0] + QP_LIMITS, 40 << 8);
        2: wr(CTX_BASE[0] + RECON_BASE0, model_rw(CTX_BASE[0] + RECON_BASE0) - 4);
        3: wr(CTX_BASE[0] + RECON_STRIDE, 192);
        4: wr(CTX_BASE[0] + RECON_BASE1, model_rw(CTX_BASE[0] + RECON_BASE0) + 32'h10_0000);
        5: wr(CTX_BASE[0] + SLICE_CAP, 1000);
        6: wr(CTX_BASE[0] + RC_CTRL, 100);
        7: wr(CTX_BASE[0] + RC_IDR, 63);
        default: ;
      endcase
    end
    if (accepted != 3) fail($sformatf("priority walk: %0d accepted, expected 3", accepted));

    // fill the queue, then one more
    submit(3, ok);
    if (!ok) fail("fourth job rejected");
    rd_check(STATUS, (1 << 8) | (4 << 1), "queue full");
    write_cfg_valid(1, 64, 32);
    submit(4, ok);
    word = 0;
    rd(IRQ_STATUS, word);
    if (!word[4]) fail("REJECT not raised");

    // random contexts, draining as the queue fills
    seq_auto = 1;
    seq_ready_pct = 100;
    seq_run_max = 6;
    wr(CTRL, 1);
    drain();
    wr(CTRL, 0);
    seq_auto = 0;
    check_received();

    // edges of the ring floor without a cap, the motion map row and the chroma plane
    write_cfg_valid(1, 64, 32);
    wr(CTX_BASE[1] + SLICE_CAP, 0);
    wr(CTX_BASE[1] + RING_SIZE, 4 * 4 * 2 + 1024 + 65536 - 16);
    submit(accepted - retired, ok);
    if (ok) fail("uncapped ring one beat short accepted");
    wr(CTX_BASE[1] + RING_SIZE, 4 * 4 * 2 + 1024 + 65536);
    submit(accepted - retired, ok);
    if (!ok) fail("uncapped ring at its floor rejected");
    wr(CTX_BASE[1] + RING_BASE, model_rw(CTX_BASE[1] + MMAP_BASE) + 16);
    submit(accepted - retired, ok);
    if (ok) fail("ring inside the padded motion map accepted");
    wr(CTX_BASE[1] + RING_BASE, model_rw(JOB_SRC_CHROMA) + 1008);
    submit(accepted - retired, ok);
    if (ok) fail("ring inside the chroma plane accepted");

    for (int n = 0; n < 300; n++) begin
      int s;
      s = $urandom_range(0, 1);
      write_cfg_random(s);
      submit(accepted - retired, ok);
      if (ok && $urandom_range(1) == 0) begin
        // registers written after submission must not reach the queued job
        wr(CTX_BASE[s] + SIZE, $urandom);
        wr(CTX_BASE[s] + RING_BASE, $urandom);
        wr(CTX_BASE[s] + RC_IDR, $urandom);
        wr(JOB_SRC_LUMA, $urandom);
        wr(JOB_CTRL, $urandom);
      end
      if (accepted - retired == 4 || n == 299) begin
        seq_auto = 1;
        wr(CTRL, 1);
        drain();
        wr(CTRL, 0);
        seq_auto = 0;
        check_received();
      end
    end
  endtask

  // completion FIFO back-pressure and an abort of a queued job while it is full
  task automatic test_cpl_full();
    bit ok;
    bit popped;
    logic [31:0] word;
    logic [7:0] stuck_id;
    logic [7:0] queued_id;
    write_cfg_valid(0, 64, 32);
    seq_auto = 1;
    seq_ready_pct = 100;
    seq_run_max = 3;
    seq_error_pct = 0;
    wr(CTRL, 1);
    for (int n = 0; n < 9; n++) begin
      submit(0, ok);
      idle(12);
    end
    idle(20);
    rd(STATUS, word);
    if (word[7:4] !== 4'd8 || !word[9]) fail($sformatf("STATUS 0x%08h with a full FIFO", word));
    if (!word[0]) fail("sequencer not shown busy while its completion waits");
    if (cpl_if.valid !== 1'b1 || cpl_if.ready !== 1'b0) fail("completion not held back");
    stuck_id = next_id - 1;

    // two more jobs wait in the queue
    submit(0, ok);
    submit(0, ok);
    queued_id = next_id - 1;
    rd_check(STATUS, 32'h1 | (2 << 1) | (8 << 4) | (1 << 9), "FIFO full, two queued");
    wr(JOB_ABORT, queued_id);
    if (bfm.last_wait != 0) fail("abort stalled APB");
    rd_check(ABORT_STATUS, 1, "abort of a queued job");
    note_abort(queued_id, 1);
    wr(JOB_ABORT, stuck_id);
    rd_check(ABORT_STATUS, 2, "abort of the job waiting to retire");
    note_abort(stuck_id, 2);
    idle(3);
    if (abort_pulses.size() != 1 || abort_pulses[0] != stuck_id) begin
      fail($sformatf("running abort not sent: %p, expected %0d", abort_pulses, stuck_id));
    end
    abort_pulses.delete();
    drain();
    check_received();
    wr(CTRL, 0);
    seq_auto = 0;
    seq_error_pct = 10;
    rd_check(STATUS, 32'h0, "all retired");
  endtask

  // a picture that starts after the ring offset wrapped: the writer reports the
  // start with its wrap bit, and CPL_RING_START holds the offset alone
  task automatic test_cpl_ring_start();
    bit ok;
    write_cfg_valid(0, 64, 32);
    seq_auto = 1;
    seq_ready_pct = 100;
    seq_run_max = 3;
    seq_error_pct = 0;
    seq_ring_forced = 1;
    seq_ring_start = 32'h8000_056A;
    wr(CTRL, 1);
    submit(0, ok);
    idle(20);
    rd_check(CPL_RING_START, 32'h0000_056A, "ring start after a wrap");
    seq_ring_start = 32'h7FFF_FFF0;
    submit(0, ok);
    idle(20);
    drain();
    check_received();
    wr(CTRL, 0);
    seq_auto = 0;
    seq_error_pct = 10;
    seq_ring_forced = 0;
    rd_check(CPL_RING_START, 32'h0, "empty FIFO");
  endtask

  // abort against hand-over and against completion, then a running abort
  task automatic test_abort_races();
    bit ok;
    logic err;
    logic [7:0] id;
    write_cfg_valid(1, 64, 32);
    seq_auto = 0;
    job_if.ready <= 1'b0;
    wr(CTRL, 1);
    submit(0, ok);
    id = next_id - 1;

    // ready in the access cycle of the abort write
    fork
      bfm.write(JOB_ABORT, 32'(id), 4'hF, err);
      begin
        @(posedge clk);
        job_if.ready <= 1'b1;
        @(negedge clk);
        if (!(job_if.valid && apb_if.psel && dut.pready_q)) fail("hand-over race not lined up");
        @(posedge clk);
        job_if.ready <= 1'b0;
      end
    join
    rd_check(ABORT_STATUS, 2, "abort meeting hand-over");
    if (abort_pulses.size() != 1 || abort_pulses[0] != id) fail("hand-over abort not sent");
    abort_pulses.delete();
    if (job_if.valid !== 1'b0) fail("job still queued after hand-over");

    // the job completes in the access cycle of its abort
    if (expected_jobs.size() != 1 || expected_jobs[0].job_id != id) fail("hand-over job lost");
    void'(expected_jobs.pop_front());
    fork
      bfm.write(JOB_ABORT, 32'(id), 4'hF, err);
      begin
        gv_cpl_t cpl;
        gv_job_t held;
        held.job_id = id;
        held.stream = STREAM_PREVIEW;
        held.abort = 1'b0;
        cpl = make_cpl(held, 1'b0);
        cpl.status = STATUS_OK;
        @(posedge clk);
        cpl_if.valid <= 1'b1;
        cpl_if.cpl   <= cpl;
        posted.push_back(cpl);
        @(negedge clk);
        if (!(cpl_if.ready && apb_if.psel && dut.pready_q)) fail("completion race not lined up");
        @(posedge clk);
        cpl_if.valid <= 1'b0;
      end
    join
    rd_check(ABORT_STATUS, 0, "abort meeting completion");
    idle(2);
    if (abort_pulses.size() != 0) fail("abort sent for a completed job");
    begin
      bit popped;
      pop_check(popped);
      if (!popped) fail("raced completion missing");
    end

    // running job aborted
    seq_auto = 1;
    seq_hold = 1;
    seq_ready_pct = 100;
    submit(0, ok);
    id = next_id - 1;
    idle(6);
    wr(JOB_ABORT, id);
    rd_check(ABORT_STATUS, 2, "abort of the running job");
    note_abort(id, 2);
    wr(JOB_ABORT, id + 8'd1);
    rd_check(ABORT_STATUS, 0, "abort of an unknown job");
    wr(JOB_ABORT, id - 8'd1);
    rd_check(ABORT_STATUS, 0, "abort of a retired job");
    seq_hold = 0;
    drain();
    wr(CTRL, 0);
    seq_auto = 0;
    check_received();
    abort_pulses.delete();
  endtask

  task automatic test_irq_and_errors();
    logic [31:0] word;
    logic err;
    wr(IRQ_STATUS, 32'h3F);
    wr(IRQ_ENABLE, 32'h3F);
    rd_check(IRQ_STATUS, 0, "cleared");
    if (irq !== 1'b0) fail("irq with nothing pending");

    // wake events
    ctl_if.wake <= 1'b1;
    ctl_if.wake_stream <= STREAM_PREVIEW;
    @(posedge clk);
    ctl_if.wake <= 1'b0;
    @(posedge clk);
    rd_check(IRQ_STATUS, 32'h8, "wake preview");
    if (irq !== 1'b1) fail("irq not raised");
    wr(IRQ_ENABLE, 32'h37);
    if (irq !== 1'b0) fail("masked irq raised");
    wr(IRQ_STATUS, 32'h8, 4'hE);
    rd_check(IRQ_STATUS, 32'h8, "clear without its byte");
    wr(IRQ_STATUS, 32'h8);
    rd_check(IRQ_STATUS, 32'h0, "wake cleared");

    // first error captured, read error wins a tie
    rd_err_if.err   <= '{is_write: 1'b0, client: 2'd1, resp: AXI_RESP_SLVERR, addr: 32'h1234_5670};
    wr_err_if.err   <= '{is_write: 1'b1, client: 2'd2, resp: AXI_RESP_DECERR, addr: 32'h89AB_CDE0};
    rd_err_if.valid <= 1'b1;
    wr_err_if.valid <= 1'b1;
    @(posedge clk);
    rd_err_if.valid <= 1'b0;
    @(posedge clk);
    wr_err_if.valid <= 1'b0;
    rd_check(BUS_ERR_ADDR, 32'h1234_5670, "read error wins");
    rd_check(BUS_ERR_INFO, 32'h8000_0000 | (1 << 2) | 2, "read error info");
    rd_check(IRQ_STATUS, 32'h20, "bus error");
    if (irq !== 1'b1) fail("irq not raised for a bus error");
    wr(IRQ_STATUS, 32'h20);
    rd_check(BUS_ERR_INFO, 32'h0, "cleared info");
    wr_err_if.valid <= 1'b1;
    @(posedge clk);
    wr_err_if.valid <= 1'b0;
    rd_check(BUS_ERR_ADDR, 32'h89AB_CDE0, "write error");
    rd_check(BUS_ERR_INFO, 32'h8000_0000 | (1 << 4) | (2 << 2) | 3, "write error info");

    // an error in the cycle of the clear is captured
    rd_err_if.err.addr <= 32'h0BAD_0000;
    fork
      bfm.write(IRQ_STATUS, 32'h20, 4'hF, err);
      begin
        @(posedge clk);
        rd_err_if.valid <= 1'b1;
        @(posedge clk);
        rd_err_if.valid <= 1'b0;
      end
    join
    rd_check(BUS_ERR_ADDR, 32'h0BAD_0000, "error meeting its clear");
    rd_check(IRQ_STATUS, 32'h20, "bus error kept");
    wr(IRQ_STATUS, 32'h3F);
    rd_check(BUS_ERR_INFO, 32'h0, "cleared again");
    wr(IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_stream_cmd();
    bit ok;
    logic err;
    gv_stream_state_t value;
    // a job of the main stream sits in the queue
    write_cfg_valid(0, 64, 32);
    submit(0, ok);
    // two states whose history bits differ, so that each bit is seen set and clear
    for (int round = 0; round < 2; round++) begin
      value = random_state();
      value.mmap_hist_valid = (round == 0);
      value.prev_still = (round != 0);
      state_if.wr_valid <= 1'b1;
      state_if.wr_stream <= STREAM_MAIN;
      state_if.wr_state <= value;
      ring_if.publish <= 1'b1;
      ring_if.publish_stream <= STREAM_MAIN;
      ring_if.publish_ptr <= 32'h8000_0120;
      @(posedge clk);
      state_if.wr_valid <= 1'b0;
      ring_if.publish   <= 1'b0;
      wr(CTX_BASE[0] + RING_RDPTR, 32'h8000_0040);
      if (ring_if.rd_ptr[0] !== 32'h8000_0040) fail("ring rd_ptr port");
      if (ring_if.wr_ptr[0] !== 32'h8000_0120) fail("ring wr_ptr port");
      rd_check(CTX_BASE[0] + RING_WRPTR, 32'h8000_0120, "published pointer");
      rd_check(CTX_BASE[0] + STATE, {
               value.frame_num,
               1'b0,
               value.qp6,
               value.prev_still,
               value.mmap_hist_valid,
               value.skip_next,
               value.ref_damaged,
               value.ref_buf,
               value.ref_valid
               }, "state");
      rd_check(CTX_BASE[0] + NOISE_FLOOR, 32'(value.noise_floor), "noise floor");
      rd_check(CTX_BASE[0] + BUCKET_LEVEL, value.bucket_level, "bucket level");
      rd_check(CTX_BASE[0] + MMAP_PREV, value.mmap_prev_base, "previous map base");
    end

    bfm.write(CTX_BASE[0] + STREAM_CMD, 32'h1, 4'hF, err);
    if (!err) fail("RESET_STATE accepted with a queued job");
    rd_check(CTX_BASE[0] + NOISE_FLOOR, 32'(value.noise_floor), "state kept after refusal");
    bfm.write(CTX_BASE[1] + STREAM_CMD, 32'h1, 4'hF, err);
    if (err) fail("RESET_STATE refused for an idle stream");
    bfm.write(CTX_BASE[0] + STREAM_CMD, 32'h1, 4'h2, err);
    if (err) fail("STREAM_CMD without its byte refused");

    // the job runs and is held; the command is still refused
    seq_auto = 1;
    seq_hold = 1;
    wr(CTRL, 1);
    idle(8);
    if (dut.u_queue.count != 0) fail("job not taken");
    bfm.write(CTX_BASE[0] + STREAM_CMD, 32'h1, 4'hF, err);
    if (!err) fail("RESET_STATE accepted with a running job");
    seq_hold = 0;
    drain();
    wr(CTRL, 0);
    seq_auto = 0;
    check_received();
    bfm.write(CTX_BASE[0] + STREAM_CMD, 32'h1, 4'hF, err);
    if (err) fail("RESET_STATE refused after the job retired");
    ctx_word[0][RING_RDPTR] = 0;
    rd_check(CTX_BASE[0] + STATE, 0, "state cleared");
    rd_check(CTX_BASE[0] + RING_WRPTR, 0, "write pointer cleared");
    rd_check(CTX_BASE[0] + RING_RDPTR, 0, "read pointer cleared");
    rd_check(CTX_BASE[0] + BUCKET_LEVEL, 0, "bucket cleared");
    rd_check(CTX_BASE[0] + MMAP_PREV, 0, "previous map base cleared");
  endtask

  // mixed traffic with every outcome checked at retirement
  task automatic test_random_traffic(input int ops);
    bit ok;
    bit popped;
    logic [31:0] word;
    seq_auto = 1;
    seq_hold = 0;
    seq_ready_pct = 30;
    seq_run_max = 40;
    write_cfg_valid(0, 176, 144);
    write_cfg_valid(1, 64, 32);
    wr(CTRL, 1);
    for (int n = 0; n < ops; n++) begin
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2: begin
          if (accepted - received.size() < 4) begin
            int s;
            s = $urandom_range(0, 1);
            if ($urandom_range(3) == 0) begin
              write_cfg_random(s);
            end else begin
              write_job_regs(s, 32'h1000_0000 + s * 32'h0400_0000,
                             32'h1200_0000 + s * 32'h0400_0000, $urandom_range(0, 51),
                             1'($urandom));
            end
            submit(0, ok);
          end
        end
        3: begin
          logic [7:0] id;
          id = next_id - 8'($urandom_range(0, 6));
          wr(JOB_ABORT, id);
          rd(ABORT_STATUS, word);
          if (word[1:0] == 3) fail("ABORT_STATUS 3");
          note_abort(id, word[1:0]);
        end
        4, 5, 6: pop_check(popped);
        7: begin
          rd(STATUS, word);
          if (word[3:1] > 4 || word[7:4] > 8) fail($sformatf("STATUS 0x%08h", word));
        end
        8: wr(CTX_BASE[$urandom_range(0, 1)] + RC_TARGET, $urandom);
        default: idle($urandom_range(1, 20));
      endcase
    end
    drain();
    check_received();
    wr(CTRL, 0);
    seq_auto = 0;
  endtask

  // reset with jobs queued and completions pending, then an access right away
  task automatic test_reset_traffic();
    bit ok;
    logic [31:0] word;
    logic err;
    seq_auto = 1;
    seq_ready_pct = 100;
    seq_run_max = 2;
    write_cfg_valid(0, 64, 32);
    wr(CTRL, 1);
    for (int n = 0; n < 3; n++) submit(0, ok);
    idle(30);
    wr(CTRL, 0);
    for (int n = 0; n < 2; n++) submit(0, ok);
    rd(STATUS, word);
    if (word[3:1] == 0 || word[7:4] == 0) fail("reset test: no traffic pending");
    wr(IRQ_ENABLE, 32'h3F);
    @(posedge clk);
    apply_reset(3);
    bfm.read(STATUS, word, err);
    if (word !== 32'h0 || err) fail($sformatf("first access after reset: STATUS 0x%08h", word));
    if (irq !== 1'b0) fail("irq after reset");
    sweep_idle("after reset in traffic");
  endtask

  initial begin
    logic [31:0] word;
    logic err;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_regs: seed %0d", seed);
    rd_err_if.valid = 1'b0;
    wr_err_if.valid = 1'b0;
    rd_err_if.err   = '0;
    wr_err_if.err   = '0;
    model_reset();
    rst_n = 1'b0;
    idle(5);
    @(posedge clk);
    rst_n <= 1'b1;

    // an access in the first cycle after reset
    bfm.read(ID, word, err);
    if (word !== 32'h4756_0100 || err) fail($sformatf("ID 0x%08h", word));

    sweep_idle("reset values");
    test_registers();
    test_checks();
    test_cpl_full();
    test_cpl_ring_start();
    test_abort_races();
    test_irq_and_errors();
    test_stream_cmd();
    test_random_traffic(400);
    test_reset_traffic();

    if (bfm.timeouts != 0) fail("APB transfers timed out");
    errors += gv_chk_pkg::failures;
    $display("submissions by status code: %p", status_seen);
    foreach (status_seen[code]) begin
      if ((code == 0 || code >= 8) && status_seen[code] == 0) begin
        fail($sformatf("no submission ended with status %0d", code));
      end
    end
    gv_tb_pkg::end_run(errors);
  end

endmodule
