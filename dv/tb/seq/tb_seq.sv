module tb_seq;
  import gv_pkg::*;
  import gv_tb_pkg::*;

  localparam int unsigned NumJobs = 90;
  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned StallCycles = 100_000;
  localparam int unsigned AbortReaction = 4;
  localparam int unsigned NumResets = 4;
  localparam int unsigned InitResetCycles = 5;
  localparam int unsigned MaxResetCycles = 4;
  localparam int unsigned MaxTail = 30;
  localparam int unsigned CapPercent = 4;
  localparam int unsigned PcmPercent = 3;
  localparam int unsigned LatePercent = 15;

  typedef enum int unsigned {
    SC_NORMAL,
    SC_QUEUED_ABORT,
    SC_LATE_MARK,
    SC_ABORT_SETUP,
    SC_ABORT_RUN,
    SC_ABORT_LATE,
    SC_RING_FULL,
    SC_RING_ERROR,
    SC_NO_ROOM,
    SC_RECON_ERROR,
    SC_MMAP_ERROR,
    SC_DBF_ERROR,
    SC_RING_WRITE_ERROR,
    SC_READ_ERROR,
    SC_REF_ERROR,
    SC_MAP_READ_ERROR,
    SC_STRAY_ABORT,
    SC_COUNT
  } scenario_e;

  typedef enum int unsigned {
    W_IDLE,
    W_ROOM,
    W_RUN,
    W_CLOSING,
    W_DONE
  } writer_e;

  typedef enum int unsigned {
    P_IDLE,
    P_BUSY,
    P_END,
    P_OUT
  } pre_e;

  typedef enum int unsigned {
    D_IDLE,
    D_OPEN,
    D_FINISH
  } dbf_e;

  typedef struct {
    gv_job_t     job;
    scenario_e   scenario;
    int unsigned event_mb;
    logic        primed;
    logic        map_tried;
  } tb_job_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  gv_job_if job_if ();
  gv_cpl_if cpl_if ();
  gv_ctl_if ctl_if ();
  gv_state_if state_if ();
  gv_pic_if pic_pre_if ();
  gv_pic_if pic_bsw_if ();
  gv_pic_if pic_dbf_if ();
  gv_flush_if flush_if ();
  gv_commit_if commit_if ();
  gv_picdone_if done_if ();

  gv_stream_state_t               pre_state_in;
  logic                           run_start;
  gv_pic_t                        run_pic;
  logic             [MbAddrW-1:0] run_mb_addr;
  logic             [   MbXW-1:0] run_mb_x;
  logic             [   MbYW-1:0] run_mb_y;
  logic                           run_first_in_slice;
  logic                           run_force_pcm;
  logic                           run_window;
  logic                           run_stop;
  logic                           close_req;
  logic                           recq_close_fill;
  logic                           pre_pic_end;
  logic                           pre_pic_empty;
  logic                           pre_state_valid;
  logic                           pre_state_ready;
  gv_stream_state_t               pre_state_out;
  logic             [MbAddrW-1:0] pre_moving_count;
  logic                           pre_pic_wake;
  logic                           pre_wake;
  stream_e                        pre_wake_stream;
  logic                           rc_state_valid;
  logic                           rc_state_ready;
  stream_e                        rc_state_stream;
  logic                           rc_state_none;
  gv_stream_state_t               rc_state_out;
  gv_stream_state_t               rc_state_in;
  logic                           dbf_pic_done;
  logic                           dbf_pic_err;
  logic                           rd_err_valid;
  gv_bus_err_t                    rd_err;
  logic                           wr_err_valid;
  gv_bus_err_t                    wr_err;
  logic                           pipe_idle;
  logic                           rdma_idle;
  logic                           wdma_idle;

  gv_seq u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .job               (job_if),
      .cpl               (cpl_if),
      .ctl               (ctl_if),
      .state             (state_if),
      .pic_pre           (pic_pre_if),
      .pic_bsw           (pic_bsw_if),
      .pic_dbf           (pic_dbf_if),
      .pre_state_in      (pre_state_in),
      .run_start         (run_start),
      .run_pic           (run_pic),
      .run_mb_addr       (run_mb_addr),
      .run_mb_x          (run_mb_x),
      .run_mb_y          (run_mb_y),
      .run_first_in_slice(run_first_in_slice),
      .run_force_pcm     (run_force_pcm),
      .run_window        (run_window),
      .run_stop          (run_stop),
      .flush             (flush_if),
      .commit            (commit_if),
      .done              (done_if),
      .close_req         (close_req),
      .recq_close_fill   (recq_close_fill),
      .pre_pic_end       (pre_pic_end),
      .pre_pic_empty     (pre_pic_empty),
      .pre_state_valid   (pre_state_valid),
      .pre_state_ready   (pre_state_ready),
      .pre_state_out     (pre_state_out),
      .pre_moving_count  (pre_moving_count),
      .pre_pic_wake      (pre_pic_wake),
      .pre_wake          (pre_wake),
      .pre_wake_stream   (pre_wake_stream),
      .rc_state_valid    (rc_state_valid),
      .rc_state_ready    (rc_state_ready),
      .rc_state_stream   (rc_state_stream),
      .rc_state_none     (rc_state_none),
      .rc_state_out      (rc_state_out),
      .rc_state_in       (rc_state_in),
      .dbf_pic_done      (dbf_pic_done),
      .dbf_pic_err       (dbf_pic_err),
      .rd_err_valid      (rd_err_valid),
      .rd_err            (rd_err),
      .wr_err_valid      (wr_err_valid),
      .wr_err            (wr_err),
      .pipe_idle         (pipe_idle),
      .rdma_idle         (rdma_idle),
      .wdma_idle         (wdma_idle)
  );

  int unsigned                    seed = 1;
  int unsigned                    errors = 0;
  int unsigned                    cycle = 0;
  int unsigned                    last_progress = 0;

  // outputs of the unit as the coming clock edge sees them
  logic                           s_job_ready;
  logic                           s_cpl_valid;
  gv_cpl_t                        s_cpl;
  logic                           s_state_wr;
  stream_e                        s_state_wr_stream;
  gv_stream_state_t               s_state_wr_data;
  logic                           s_pic_pre_valid;
  logic                           s_pic_bsw_valid;
  logic                           s_pic_dbf_valid;
  gv_pic_t                        s_pic_pre;
  gv_pic_t                        s_pic_bsw;
  gv_pic_t                        s_pic_dbf;
  gv_stream_state_t               s_pre_state_in;
  gv_stream_state_t               s_rc_state_in;
  logic                           s_run_start;
  gv_pic_t                        s_run_pic;
  logic             [MbAddrW-1:0] s_run_mb_addr;
  logic             [   MbXW-1:0] s_run_mb_x;
  logic             [   MbYW-1:0] s_run_mb_y;
  logic                           s_run_first;
  logic                           s_run_pcm;
  logic                           s_run_window;
  logic                           s_run_stop;
  logic                           s_flush;
  logic             [ EpochW-1:0] s_epoch;
  logic                           s_done_ready;
  logic                           s_close_req;
  logic                           s_close_fill;
  logic                           s_pre_pic_end;
  logic                           s_pre_state_ready;
  logic                           s_rc_state_ready;
  logic                           s_running;
  logic                           s_busy;
  logic             [ JobIdW-1:0] s_running_job_id;
  stream_e                        s_running_stream;
  logic                           s_wake;
  stream_e                        s_wake_stream;

  // register file stand-in: stream states, jobs waiting, abort requests
  gv_stream_state_t               store                              [NumStreams];
  gv_stream_cfg_t                 stream_cfg                         [NumStreams];
  tb_job_t                        waiting                            [         $];
  logic             [ JobIdW-1:0] next_job_id = '0;
  int unsigned                    jobs_made = 0;
  int unsigned                    enable_gap = 0;
  int unsigned                    offer_gap = 0;
  logic                           first_after_reset = 1'b0;
  logic                           mark_pending = 1'b0;
  int unsigned                    mark_delay = 0;
  int unsigned                    big_job = 0;

  // job held by the unit and what the model expects of it
  logic                           held = 1'b0;
  tb_job_t                        hj;
  gv_stream_state_t               h_state;
  gv_pic_t                        h_pic;
  logic                           h_idr;
  logic                           h_window;
  logic                           h_buffer;
  int unsigned                    h_total;
  int unsigned                    h_fire_edge;
  logic                           h_pre_taken_pic;
  logic                           h_bsw_taken_pic;
  logic                           h_dbf_taken_pic;
  logic                           h_started;
  int unsigned                    h_start_edge;
  logic                           h_done;
  int unsigned                    h_done_edge;
  status_e                        h_done_status;
  logic             [       31:0] h_done_bytes;
  logic             [       31:0] h_done_ring_start;
  logic             [       15:0] h_done_slices;
  logic             [MbAddrW-1:0] h_done_fillers;
  logic             [MbAddrW-1:0] h_done_committed;
  logic                           h_done_idr_next;
  logic                           h_rc_reported;
  logic                           h_rc_none;
  gv_stream_state_t               h_rc_report;
  logic                           h_pre_result;
  logic             [   SadW-1:0] h_pre_floor;
  logic             [       31:0] h_pre_sad;
  logic                           h_pre_wake;
  logic                           h_rd_err;
  logic                           h_ref_err;
  logic                           h_map_wr_err;
  logic                           h_analysed;
  int unsigned                    h_err_fillers;
  logic                           h_wr_err;
  logic                           h_dbf_done;
  logic                           h_stopped;
  logic                           h_flush_after_stop;
  logic                           h_closed_commit;
  logic                           h_close_seen;
  logic                           h_close_fill;
  int unsigned                    h_pic_ends;
  logic                           h_state_written;
  logic                           h_drained;
  logic                           h_abort_sent;
  int unsigned                    h_abort_edge;
  logic                           h_error_sent;
  logic                           h_cpl_seen;
  int unsigned                    taken_count = 0;

  // writer and pipeline stand-in
  writer_e                        w_state = W_IDLE;
  gv_pic_t                        w_pic;
  gv_stream_state_t               w_rc_base;
  int unsigned                    w_wait = 0;
  logic                           w_abort = 1'b0;
  logic                           w_mb_busy = 1'b0;
  int unsigned                    w_mb_latency = 4;
  logic                           w_slice_open = 1'b0;
  int unsigned                    w_committed = 0;
  int unsigned                    w_slices = 0;
  status_e                        w_status;
  logic             [       31:0] w_bytes;
  logic             [       31:0] w_ring_start;
  int unsigned                    w_fillers = 0;
  logic                           w_idr_next = 1'b0;
  logic                           pipe_active = 1'b0;
  int unsigned                    next_mb = 0;
  logic                           mb_first = 1'b0;
  logic                           mb_pcm = 1'b0;
  logic             [ EpochW-1:0] run_epoch = '0;
  logic                           restart_due = 1'b0;
  int unsigned                    restart_mb = 0;
  logic                           restart_first = 1'b0;
  logic                           restart_pcm = 1'b0;
  logic             [ EpochW-1:0] restart_old_epoch = '0;
  logic                           restart_flushed = 1'b0;
  logic             [ EpochW-1:0] model_epoch = '0;

  // rate control stand-in: a report for every picture the writer took, with
  // state after a pic_end event and without it after an end that had none
  logic                           r_open = 1'b0;
  logic                           r_ended = 1'b0;
  logic                           r_due = 1'b0;
  int unsigned                    r_wait = 0;
  logic                           r_valid = 1'b0;
  logic                           r_none = 1'b0;
  gv_stream_state_t               r_out;
  int unsigned                    late_reports = 0;
  int unsigned                    none_reports = 0;

  // pre-analysis and deblocking stand-ins
  pre_e                           p_state = P_IDLE;
  gv_stream_state_t               p_state_in;
  gv_stream_state_t               p_out;
  logic                           p_out_wake;
  int unsigned                    p_wait = 0;
  dbf_e                           d_state = D_IDLE;
  int unsigned                    d_count = 0;
  int unsigned                    d_total = 0;
  int unsigned                    d_wait = 0;
  logic                           d_err = 1'b0;
  logic                           last_pre_wake = 1'b0;
  stream_e                        last_pre_wake_stream = STREAM_MAIN;
  int unsigned                    pipe_tail = 0;
  int unsigned                    rdma_tail = 0;
  int unsigned                    wdma_tail = 0;

  // reset plan
  int unsigned                    reset_hold = InitResetCycles;
  int unsigned                    reset_job                          [ NumResets];
  int unsigned                    reset_phase = 0;
  int unsigned                    reset_after = 0;
  logic                           reset_armed = 1'b0;
  int unsigned                    resets_done = 0;

  // statistics
  int unsigned                    cpl_count = 0;
  int unsigned                    status_count                       [        16];
  int unsigned                    scenario_count                     [  SC_COUNT];
  int unsigned                    cap_replays = 0;
  int unsigned                    pcm_replays = 0;
  int unsigned                    idr_pictures = 0;
  int unsigned                    ref_errors_p = 0;
  int unsigned                    ref_errors_idr = 0;
  int unsigned                    read_fillers = 0;
  int unsigned                    skip_pictures = 0;
  int unsigned                    skip_history_kept = 0;
  int unsigned                    wakes = 0;
  int unsigned                    largest = 0;
  int unsigned                    hist_same_base = 0;
  int unsigned                    hist_apart = 0;
  int unsigned                    hist_overlap = 0;
  int unsigned                    map_read_errors = 0;
  int unsigned                    idr_not_analysed = 0;
  int unsigned                    idr_history_dropped = 0;

  function automatic logic [31:0] aligned_address();
    return {$urandom} & 32'hffff_fff0;
  endfunction

  function automatic gv_bus_err_t random_bus_err();
    logic [63:0] raw;
    raw = {$urandom, $urandom};
    return raw[$bits(gv_bus_err_t)-1:0];
  endfunction

  function automatic gv_stream_cfg_t random_cfg();
    gv_stream_cfg_t cfg;
    cfg = random_bits#(gv_stream_cfg_t)::draw();
    cfg.width = DimW'(2 * pick(MinWidth / 2, 160));
    cfg.height = DimW'(2 * pick(MinHeight / 2, 120));
    cfg.recon_stride = StrideW'(16 * pick(20, 200));
    cfg.recon_base0 = aligned_address();
    cfg.recon_base1 = aligned_address();
    case ($urandom % 6)
      0, 1: cfg.idr_period = '0;
      2: cfg.idr_period = 16'd1;
      3: cfg.idr_period = 16'd3;
      4: cfg.idr_period = 16'd7;
      default: cfg.idr_period = 16'(pick(2, 65535));
    endcase
    return cfg;
  endfunction

  // picture setup from the job and the stream state
  // mb_rows rows of mb_cols rounded up to 16 bytes
  function automatic longint map_size(input gv_stream_cfg_t cfg);
    int unsigned cols;
    cols = (int'(cfg.width) + 15) / 16;
    return longint'((int'(cfg.height) + 15) / 16) * longint'((cols + 15) / 16 * 16);
  endfunction

  task automatic model_setup(input gv_job_t job, input gv_stream_state_t st, output gv_pic_t pic,
                             output logic idr, output logic window, output logic buffer,
                             output int unsigned total, output logic analysed);
    int unsigned cols;
    int unsigned rows;
    logic same;
    logic period;
    logic hist_base;
    longint size;
    cols = (int'(job.cfg.width) + 15) / 16;
    rows = (int'(job.cfg.height) + 15) / 16;
    same = job.cfg.width == st.ref_width && job.cfg.height == st.ref_height &&
        job.cfg.recon_stride == st.ref_recon_stride && job.cfg.recon_base0 == st.ref_recon_base0 &&
        job.cfg.recon_base1 == st.ref_recon_base1;
    period = job.cfg.idr_period != 0 && int'(st.pics_since_idr) + 1 >= int'(job.cfg.idr_period);
    idr = !st.ref_valid || job.force_idr || st.ref_damaged || period || !same;
    buffer = st.ref_valid ? !st.ref_buf : 1'b0;
    window = !idr || (st.ref_valid && same);
    total = cols * rows;
    analysed = idr ? (st.ref_valid && same) : !st.skip_next;
    size = map_size(job.cfg);
    hist_base = job.cfg.mmap_base == st.mmap_prev_base ||
        longint'(job.cfg.mmap_base) + size <= longint'(st.mmap_prev_base) ||
        longint'(st.mmap_prev_base) + size <= longint'(job.cfg.mmap_base);

    pic = '0;
    pic.job_id = job.job_id;
    pic.stream = job.stream;
    pic.pic_type = idr ? PIC_IDR : (st.skip_next ? PIC_P_SKIP : PIC_P);
    pic.new_sps = idr;
    pic.qp = job.qp;
    pic.mb_cols = MbXW'(cols);
    pic.mb_rows = MbRowsW'(rows);
    pic.crop_right = 4'(16 * cols - int'(job.cfg.width));
    pic.crop_bottom = 4'(16 * rows - int'(job.cfg.height));
    pic.frame_num = idr ? '0 : FrameNumW'(int'(st.frame_num) + 1);
    pic.idr_pic_id = st.idr_pic_id;
    pic.src_luma = job.src_luma;
    pic.src_chroma = job.src_chroma;
    pic.src_stride = job.cfg.src_stride;
    pic.ref_base = st.ref_buf ? job.cfg.recon_base1 : job.cfg.recon_base0;
    pic.recon_base = buffer ? job.cfg.recon_base1 : job.cfg.recon_base0;
    pic.recon_stride = job.cfg.recon_stride;
    pic.analysed = analysed;
    pic.mmap_hist = analysed && job.cfg.mmap_enable && st.mmap_hist_valid && hist_base;
    pic.mmap_prev_base = st.mmap_prev_base;
    pic.cfg = job.cfg;
  endtask

  // stream state written back at the end of the held job
  function automatic gv_stream_state_t model_state();
    gv_stream_state_t next;
    next = h_state;
    next.ref_valid = 1'b1;
    next.ref_buf = h_buffer;
    next.ref_damaged = h_done_idr_next || h_wr_err || (h_ref_err && !h_idr);
    next.ref_width = hj.job.cfg.width;
    next.ref_height = hj.job.cfg.height;
    next.ref_recon_stride = hj.job.cfg.recon_stride;
    next.ref_recon_base0 = hj.job.cfg.recon_base0;
    next.ref_recon_base1 = hj.job.cfg.recon_base1;
    next.frame_num = h_pic.frame_num;
    if (h_idr) begin
      next.idr_pic_id = h_state.idr_pic_id + 1'b1;
      next.pics_since_idr = '0;
    end else begin
      next.pics_since_idr = h_state.pics_since_idr + 1'b1;
    end
    next.noise_floor  = h_pre_floor;
    next.prev_sad_sum = h_pre_sad;
    if (h_pic.pic_type != PIC_P_SKIP) begin
      next.mmap_hist_valid = h_analysed && hj.job.cfg.mmap_enable && !h_map_wr_err;
      next.mmap_prev_base  = hj.job.cfg.mmap_base;
    end
    if (!h_rc_none) begin
      next.qp6 = h_rc_report.qp6;
      next.bucket_level = h_rc_report.bucket_level;
      next.scene_change = h_rc_report.scene_change;
      next.skip_next = h_rc_report.skip_next;
      next.prev_still = h_rc_report.prev_still;
    end else begin
      next.qp6 = Qp6W'(6 * int'(hj.job.qp));
    end
    return next;
  endfunction

  function automatic gv_cpl_t model_cpl();
    gv_cpl_t cpl;
    cpl = '0;
    cpl.job_id = hj.job.job_id;
    cpl.stream = hj.job.stream;
    if (hj.job.abort) begin
      cpl.status   = STATUS_ABORTED_QUEUED;
      cpl.pic_type = PIC_NONE;
      cpl.ref_buf  = h_state.ref_buf;
      return cpl;
    end
    if (h_done_status != STATUS_OK) cpl.status = h_done_status;
    else if (h_rd_err) cpl.status = STATUS_READ_ERROR;
    else if (h_wr_err) cpl.status = STATUS_WRITE_ERROR;
    else cpl.status = STATUS_OK;
    if (h_done_status == STATUS_RING_NO_ROOM) begin
      cpl.pic_type = PIC_NONE;
      cpl.ref_buf  = h_state.ref_buf;
    end else begin
      cpl.pic_type = h_pic.pic_type;
      cpl.ref_buf  = h_buffer;
    end
    cpl.bytes = h_done_bytes;
    cpl.ring_start = h_done_ring_start;
    cpl.slices = h_done_slices;
    cpl.fillers = h_done_fillers + MbAddrW'(h_err_fillers);
    cpl.committed_mbs = h_done_committed;
    cpl.wake = h_pre_wake;
    return cpl;
  endfunction

  // which rule of the map base decided a picture that meets the other conditions
  task automatic count_history();
    if (h_idr && h_state.ref_valid && !h_window) begin
      idr_not_analysed++;
      if (hj.job.cfg.mmap_enable && h_state.mmap_hist_valid) idr_history_dropped++;
    end
    if (!h_analysed || !hj.job.cfg.mmap_enable || !h_state.mmap_hist_valid) return;
    if (hj.job.cfg.mmap_base == h_state.mmap_prev_base) hist_same_base++;
    else if (h_pic.mmap_hist) hist_apart++;
    else hist_overlap++;
  endtask

  task automatic report(input string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  task automatic finish_test();
    errors += gv_chk_pkg::failures;
    $display("tb_seq: %0d jobs taken, %0d completions, %0d resets, %0d IDR and %0d skip pictures",
             taken_count, cpl_count, resets_done, idr_pictures, skip_pictures);
    $display("tb_seq: %0d cap and %0d PCM replays, %0d wake events, largest picture %0d MBs",
             cap_replays, pcm_replays, wakes, largest);
    $display(
        "tb_seq: %0d window read errors in P pictures and %0d in IDR pictures, %0d fillers committed",
        ref_errors_p, ref_errors_idr, read_fillers);
    $display("tb_seq: %0d rate reports after every other unit was done, %0d without state",
             late_reports, none_reports);
    $display("tb_seq: history taken at the same map base %0d, at a separate one %0d times,",
             hist_same_base, hist_apart);
    $display("tb_seq: refused for overlapping maps %0d times, %0d motion map read errors",
             hist_overlap, map_read_errors);
    $display("tb_seq: %0d skip-only pictures kept a valid map history", skip_history_kept);
    $display("tb_seq: %0d IDR pictures with a reference of another geometry, %0d %s",
             idr_not_analysed, idr_history_dropped, "of them after a valid map history");
    if (ref_errors_p == 0) report("no window read error in a P picture");
    if (skip_history_kept == 0) report("no skip-only picture kept a valid map history");
    if (idr_history_dropped == 0) begin
      report("no IDR picture with a reference of another geometry after a valid map history");
    end
    if (hist_same_base == 0 || hist_apart == 0 || hist_overlap == 0) begin
      report("a rule of the map base was never exercised");
    end
    if (late_reports == 0) report("no rate report came after the other units were done");
    if (none_reports == 0) report("no rate report without state");
    for (int s = 0; s < 16; s++) begin
      if (status_count[s] != 0) begin
        $display("tb_seq: status %0d: %0d completions", s, status_count[s]);
      end
    end
    for (int s = 0; s < int'(SC_COUNT); s++) begin
      if (scenario_count[s] == 0) report($sformatf("scenario %0d never completed", s));
    end
    gv_tb_pkg::end_run(errors);
  endtask

  // new job at the end of the waiting list
  task automatic make_job();
    tb_job_t t;
    stream_e stream;
    int unsigned total;
    stream = stream_e'($urandom % NumStreams);
    if (chance(10)) begin
      case ($urandom % 5)
        0: stream_cfg[stream].width = DimW'(2 * pick(MinWidth / 2, 160));
        1: stream_cfg[stream].height = DimW'(2 * pick(MinHeight / 2, 120));
        2: stream_cfg[stream].recon_stride = StrideW'(16 * pick(20, 200));
        3: stream_cfg[stream].recon_base0 = aligned_address();
        default: stream_cfg[stream].recon_base1 = aligned_address();
      endcase
    end
    if (chance(5)) stream_cfg[stream].idr_period = 16'(pick(0, 5));
    // the map in place, another buffer, or MMAP_EN toggled
    if (chance(8)) stream_cfg[stream].mmap_base = aligned_address();
    if (chance(8)) stream_cfg[stream].mmap_enable = !stream_cfg[stream].mmap_enable;
    t.job = '0;
    t.primed = 1'b0;
    // most jobs wait a cycle for a map history, the others may follow their predecessor at once
    t.map_tried = chance(30);
    t.job.job_id = next_job_id;
    t.job.stream = stream;
    t.job.src_luma = aligned_address();
    t.job.src_chroma = aligned_address();
    t.job.qp = QpW'(pick(0, QpMax));
    t.job.force_idr = chance(6);
    t.job.abort = 1'b0;
    t.job.cfg = stream_cfg[stream];

    // the largest picture once, to cover the MB count and the crop of full size
    if (jobs_made == big_job) begin
      t.job.cfg.width  = DimW'(MaxWidth);
      t.job.cfg.height = DimW'(MaxHeight - 2);
    end

    if (jobs_made < 2 * int'(SC_COUNT)) t.scenario = scenario_e'(jobs_made % int'(SC_COUNT));
    else if (chance(35)) t.scenario = SC_NORMAL;
    else t.scenario = scenario_e'(pick(1, int'(SC_COUNT) - 1));
    // a scenario whose jobs a reset dropped is tried again
    if (jobs_made >= 2 * int'(SC_COUNT) && chance(50)) begin
      for (int k = int'(SC_COUNT) - 1; k > 0; k--) begin
        if (scenario_count[k] == 0) t.scenario = scenario_e'(k);
      end
    end
    if (t.scenario == SC_QUEUED_ABORT) t.job.abort = 1'b1;

    total = ((int'(t.job.cfg.width) + 15) / 16) * ((int'(t.job.cfg.height) + 15) / 16);
    if (t.scenario == SC_RING_ERROR) t.event_mb = pick(0, total);
    else t.event_mb = pick(0, total - 1);

    waiting.push_back(t);
    next_job_id++;
    jobs_made++;
  endtask

  // the register file clears both states, the queue and the id counter
  task automatic tb_reset();
    held = 1'b0;
    waiting.delete();
    next_job_id = '0;
    foreach (store[s]) store[s] = '0;
    w_state = W_IDLE;
    w_abort = 1'b0;
    w_mb_busy = 1'b0;
    r_open = 1'b0;
    r_due = 1'b0;
    r_valid = 1'b0;
    pipe_active = 1'b0;
    restart_due = 1'b0;
    model_epoch = '0;
    p_state = P_IDLE;
    d_state = D_IDLE;
    pipe_tail = 0;
    rdma_tail = 0;
    wdma_tail = 0;
    mark_pending = 1'b0;
    reset_armed = 1'b0;
    last_pre_wake = 1'b0;
  endtask

  task automatic sample ();
    s_job_ready = job_if.ready;
    s_cpl_valid = cpl_if.valid;
    s_cpl = cpl_if.cpl;
    s_state_wr = state_if.wr_valid;
    s_state_wr_stream = state_if.wr_stream;
    s_state_wr_data = state_if.wr_state;
    s_pic_pre_valid = pic_pre_if.valid;
    s_pic_bsw_valid = pic_bsw_if.valid;
    s_pic_dbf_valid = pic_dbf_if.valid;
    s_pic_pre = pic_pre_if.pic;
    s_pic_bsw = pic_bsw_if.pic;
    s_pic_dbf = pic_dbf_if.pic;
    s_pre_state_in = pre_state_in;
    s_rc_state_in = rc_state_in;
    s_run_start = run_start;
    s_run_pic = run_pic;
    s_run_mb_addr = run_mb_addr;
    s_run_mb_x = run_mb_x;
    s_run_mb_y = run_mb_y;
    s_run_first = run_first_in_slice;
    s_run_pcm = run_force_pcm;
    s_run_window = run_window;
    s_run_stop = run_stop;
    s_flush = flush_if.flush;
    s_epoch = flush_if.epoch;
    s_done_ready = done_if.ready;
    s_close_req = close_req;
    s_close_fill = recq_close_fill;
    s_pre_pic_end = pre_pic_end;
    s_pre_state_ready = pre_state_ready;
    s_rc_state_ready = rc_state_ready;
    s_running = ctl_if.running;
    s_busy = ctl_if.busy;
    s_running_job_id = ctl_if.running_job_id;
    s_running_stream = ctl_if.running_stream;
    s_wake = ctl_if.wake;
    s_wake_stream = ctl_if.wake_stream;

    if (!rst_n && (s_job_ready || s_cpl_valid || s_state_wr || s_pic_pre_valid ||
                   s_pic_bsw_valid || s_pic_dbf_valid || s_run_start || s_run_stop || s_flush ||
                   s_done_ready || s_close_req || s_close_fill || s_pre_pic_end ||
                   s_pre_state_ready || s_rc_state_ready || s_running || s_wake)) begin
      report("an output is active while rst_n is low");
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // effects of the clock edge just past
  task automatic edge_effects();
    int unsigned edge_no;
    logic job_fire;
    logic cpl_fire;
    logic done_fire;
    logic pre_fire;
    logic rc_fire;
    logic held_before;
    edge_no = cycle - 1;
    if (!rst_n) return;
    held_before = held;

    job_fire = job_if.valid && s_job_ready;
    cpl_fire = s_cpl_valid && cpl_if.ready;
    done_fire = done_if.valid && s_done_ready;
    pre_fire = pre_state_valid && s_pre_state_ready;
    rc_fire = rc_state_valid && s_rc_state_ready;

    // the rate report is accepted from the cycle after the writer took the picture
    if (s_rc_state_ready !== (held && h_bsw_taken_pic && !h_rc_reported)) begin
      report($sformatf("rc_state_ready %b outside or inside its window", s_rc_state_ready));
    end

    if (first_after_reset) begin
      first_after_reset = 1'b0;
      if (!job_fire) report("the job offered in the first cycle after reset was not taken");
    end

    // the unit has left the picture once every idle is seen after the report
    if (held && h_done && h_dbf_done && h_pre_result && pipe_idle && rdma_idle && wdma_idle) begin
      h_drained = 1'b1;
    end

    // abort of the running job must reach the writer
    if (held && h_abort_sent && h_started && !h_done && !h_close_seen && !s_close_req &&
        edge_no >= (h_abort_edge > h_start_edge ? h_abort_edge : h_start_edge) + AbortReaction) begin
      report(
          $sformatf(
          "abort of job %0d sent at cycle %0d not passed to the writer", hj.job.job_id, h_abort_edge
          ));
      h_abort_sent = 1'b0;
    end
    if (s_close_req && held && !h_close_seen) begin
      if (!h_abort_sent || h_abort_edge >= edge_no) report("close_req without an abort");
      h_close_seen = 1'b1;
    end

    if (job_fire) begin
      if (held) report("job taken while another is held");
      held = 1'b1;
      hj = waiting.pop_front();
      hj.job = job_if.job;
      h_state = store[hj.job.stream];
      model_setup(hj.job, h_state, h_pic, h_idr, h_window, h_buffer, h_total, h_analysed);
      if (!hj.job.abort) count_history();
      h_fire_edge = edge_no;
      h_pre_taken_pic = 1'b0;
      h_bsw_taken_pic = 1'b0;
      h_dbf_taken_pic = 1'b0;
      h_started = 1'b0;
      h_done = 1'b0;
      h_rc_reported = 1'b0;
      h_rc_none = 1'b0;
      h_pre_result = 1'b0;
      h_rd_err = 1'b0;
      h_ref_err = 1'b0;
      h_map_wr_err = 1'b0;
      h_err_fillers = 0;
      h_wr_err = 1'b0;
      h_dbf_done = 1'b0;
      h_stopped = 1'b0;
      h_flush_after_stop = 1'b0;
      h_closed_commit = 1'b0;
      h_close_seen = 1'b0;
      h_close_fill = 1'b0;
      h_pic_ends = 0;
      h_state_written = 1'b0;
      h_drained = 1'b0;
      h_abort_sent = 1'b0;
      h_error_sent = 1'b0;
      h_cpl_seen = 1'b0;
      h_done_status = STATUS_OK;
      taken_count++;
      last_progress = cycle;
      mark_pending  = 1'b0;
      w_mb_latency  = (h_total > 2000) ? 1 : pick(0, 6);
      if (!hj.job.abort) begin
        if (h_pic.pic_type == PIC_IDR) idr_pictures++;
        if (h_pic.pic_type == PIC_P_SKIP) skip_pictures++;
      end
      foreach (reset_job[i]) begin
        if (reset_job[i] == taken_count && !reset_armed) begin
          reset_armed = 1'b1;
          reset_phase = i % 4;
          reset_after = (reset_phase == 0) ? pick(0, 2) : pick(0, 12);
        end
      end
    end

    if (s_running !== held_before || s_busy !== held_before) begin
      report("running or busy differs from the job held");
    end
    if (held_before &&
        (s_running_job_id !== hj.job.job_id || s_running_stream !== hj.job.stream)) begin
      report("running job id or stream differs from the job held");
    end

    // wake events pass through one cycle later
    if (s_wake !== last_pre_wake || (s_wake && s_wake_stream !== last_pre_wake_stream)) begin
      report("wake event not passed on");
    end
    if (s_wake) wakes++;
    last_pre_wake = pre_wake;
    last_pre_wake_stream = pre_wake_stream;

    // picture setup ports
    if (s_pic_pre_valid || s_pic_bsw_valid || s_pic_dbf_valid) begin
      if (!held_before || hj.job.abort || h_started) begin
        report("picture offered outside the setup of a job");
      end
    end
    if (s_pic_pre_valid && pic_pre_if.ready) begin
      if (s_pic_pre !== h_pic) begin
        report("picture at pre-analysis differs from the model");
        $display("  got      %p", s_pic_pre);
        $display("  expected %p", h_pic);
      end
      if (s_pre_state_in !== h_state) report("pre_state_in differs from the stream state");
      if (p_state != P_IDLE || h_pre_taken_pic) report("pre-analysis picture taken twice");
      h_pre_taken_pic = 1'b1;
      p_state = P_BUSY;
      p_state_in = s_pre_state_in;
    end
    if (s_pic_bsw_valid && pic_bsw_if.ready) begin
      if (s_pic_bsw !== h_pic) report("picture at the writer differs from the model");
      if (s_rc_state_in !== h_state) report("rc_state_in differs from the stream state");
      if (w_state != W_IDLE || h_bsw_taken_pic) report("writer picture taken twice");
      h_bsw_taken_pic = 1'b1;
      w_pic = s_pic_bsw;
      w_rc_base = s_rc_state_in;
      w_state = W_ROOM;
      w_wait = pick(0, 12);
      w_abort = 1'b0;
      w_mb_busy = 1'b0;
      w_slice_open = 1'b0;
      w_committed = 0;
      w_slices = 0;
      next_mb = 0;
      r_open = 1'b1;
      r_ended = 1'b0;
      r_due = 1'b0;
      restart_due = 1'b0;
    end
    if (s_pic_dbf_valid && pic_dbf_if.ready) begin
      if (s_pic_dbf !== h_pic) report("picture at deblocking differs from the model");
      if (d_state != D_IDLE || h_dbf_taken_pic) report("deblocking picture taken twice");
      h_dbf_taken_pic = 1'b1;
      d_state = D_OPEN;
      d_count = 0;
      d_total = h_total;
      d_err = 1'b0;
    end

    // run control
    if (s_flush) begin
      model_epoch = model_epoch + 1'b1;
      if (restart_due) restart_flushed = 1'b1;
      if (held && h_done && h_flush_after_stop) report("second flush after run_stop");
      if (h_stopped) h_flush_after_stop = 1'b1;
      if (held && h_close_seen && !h_done && !h_closed_commit) begin
        report("flush before the close took effect");
      end
      if (held && h_done && !(h_done_committed != h_total && !h_close_fill)) begin
        report("flush after the report of a complete picture");
      end
    end
    if (s_epoch !== model_epoch) report($sformatf("epoch %0d, expected %0d", s_epoch, model_epoch));

    if (s_run_start) begin
      if (s_run_stop) report("run_start and run_stop together");
      if (s_run_pic !== h_pic) report("run_pic differs from the model");
      if (s_run_window !== h_window)
        report($sformatf("run_window %b, expected %b", s_run_window, h_window));
      if (int'(s_run_mb_addr) != int'(s_run_mb_y) * int'(h_pic.mb_cols) + int'(s_run_mb_x)) begin
        report("run start address and position disagree");
      end
      if (!h_started) begin
        if (!(h_pre_taken_pic && h_bsw_taken_pic && h_dbf_taken_pic)) begin
          report("run started before every unit took the picture");
        end
        if (s_run_mb_addr != '0 || !s_run_first || s_run_pcm) report("bad picture start");
        h_started = 1'b1;
        h_start_edge = edge_no;
      end else if (restart_due) begin
        if (!restart_flushed || s_epoch == restart_old_epoch) report("replay without a flush");
        if (int'(s_run_mb_addr) != restart_mb || s_run_first !== restart_first ||
            s_run_pcm !== restart_pcm) begin
          report($sformatf(
                 "replay at MB %0d first %b pcm %b, expected %0d %b %b",
                 s_run_mb_addr,
                 s_run_first,
                 s_run_pcm,
                 restart_mb,
                 restart_first,
                 restart_pcm
                 ));
        end
        restart_due = 1'b0;
      end else begin
        report("run_start with no replay pending");
      end
      if (h_stopped) report("run_start after run_stop");
      pipe_active = 1'b1;
      next_mb = int'(s_run_mb_addr);
      mb_first = s_run_first;
      mb_pcm = s_run_pcm;
      run_epoch = s_epoch;
    end
    if (s_run_stop) begin
      if (!h_started || h_stopped) report("run_stop outside a run or repeated");
      h_stopped   = 1'b1;
      pipe_active = 1'b0;
    end
    if (held && h_close_seen && !h_stopped) begin
      report("close_req without run_stop");
      h_stopped = 1'b1;
    end

    // writer report
    if (done_fire) begin
      h_done = 1'b1;
      h_done_edge = edge_no;
      h_done_status = done_if.status;
      h_done_bytes = done_if.bytes;
      h_done_ring_start = done_if.ring_start;
      h_done_slices = done_if.slices;
      h_done_fillers = done_if.fillers;
      h_done_committed = done_if.committed_mbs;
      h_done_idr_next = done_if.idr_next;
      w_state = W_IDLE;
      pipe_tail = pick(0, MaxTail);
      rdma_tail = pick(0, MaxTail);
      wdma_tail = pick(0, MaxTail);
      last_progress = cycle;
    end
    if (s_close_req && h_done && !done_fire) report("close_req after the report");
    if (!s_close_req && h_close_seen && !h_done && held) report("close_req dropped early");

    // the writer acts on the close at its next MB boundary
    if (s_close_req && (w_state == W_ROOM || w_state == W_RUN)) w_abort = 1'b1;

    if (s_close_fill) begin
      if (!held || !h_done || h_done_committed == h_total || h_close_fill) begin
        report("close fill for a complete picture, or twice");
      end
      if (!h_stopped || !h_flush_after_stop)
        report("close fill before the run was stopped and flushed");
      if (d_state != D_OPEN) report("close fill with deblocking not waiting");
      h_close_fill = 1'b1;
      d_count = d_total;
    end

    if (s_pre_pic_end) begin
      if (!held || !h_done) report("pre_pic_end before the report");
      if (pre_pic_empty != (h_done_status == STATUS_RING_NO_ROOM)) begin
        report("pre_pic_empty does not follow a picture without room");
      end
      if (h_done && h_done_committed != h_total && !h_close_fill)
        report("pre_pic_end before the fill");
      h_pic_ends++;
      if (r_open && !r_ended) begin
        r_due  = 1'b1;
        r_none = 1'b1;
        r_wait = chance(LatePercent) ? pick(60, 250) : pick(1, 3);
      end
      if (p_state == P_BUSY) begin
        p_state = P_END;
        p_wait  = pick(6, 80);
      end else begin
        report("pre_pic_end with no picture at pre-analysis");
      end
    end

    if (pre_fire) begin
      h_pre_result = 1'b1;
      h_pre_floor = pre_state_out.noise_floor;
      h_pre_sad = pre_state_out.prev_sad_sum;
      h_pre_wake = pre_pic_wake;
      p_state = P_IDLE;
    end

    if (dbf_pic_done) begin
      h_dbf_done = 1'b1;
      if (dbf_pic_err) h_wr_err = 1'b1;
    end
    if (rc_fire) begin
      h_rc_reported = 1'b1;
      h_rc_none = rc_state_none;
      h_rc_report = rc_state_out;
      r_valid = 1'b0;
      r_open = 1'b0;
      if (h_pre_result && h_dbf_done) late_reports++;
      if (rc_state_none) none_reports++;
    end

    // commits seen by deblocking
    if (commit_if.valid && commit_if.commit.kind == COMMIT_OK && d_state == D_OPEN) d_count++;
    if (commit_if.valid) last_progress = cycle;

    // stream state write
    if (s_state_wr) begin
      gv_stream_state_t expected;
      if (!held || hj.job.abort || !h_done || h_done_status == STATUS_RING_NO_ROOM ||
          h_state_written) begin
        report("stream state written for a job that keeps its state");
      end else begin
        if (!h_drained) report("stream state written before every unit was idle");
        if (!h_rc_reported) report("stream state written before the rate report was taken");
        expected = model_state();
        if (s_state_wr_stream !== hj.job.stream) report("state written to the wrong stream");
        if (s_state_wr_data !== expected) begin
          report("stream state differs from the model");
          $display("  got      %p", s_state_wr_data);
          $display("  expected %p", expected);
        end
        store[hj.job.stream] = s_state_wr_data;
        if (h_pic.pic_type == PIC_P_SKIP && h_state.mmap_hist_valid) skip_history_kept++;
      end
      h_state_written = 1'b1;
    end

    // completion
    if (s_cpl_valid && !h_cpl_seen) begin
      h_cpl_seen = 1'b1;
      if (held && !hj.job.abort) begin
        if (!h_drained) report("completion before every unit was idle");
        if (h_pic_ends != 1) report($sformatf("%0d pre_pic_end pulses", h_pic_ends));
        if ((h_done_committed != h_total) != h_close_fill) report("close fill missing");
        if ((h_done_status != STATUS_RING_NO_ROOM) != h_state_written) begin
          report("stream state not written");
        end
      end
    end
    if (cpl_fire) begin
      gv_cpl_t expected;
      if (!held) begin
        report("completion with no job held");
      end else begin
        expected = model_cpl();
        if (s_cpl !== expected) begin
          report($sformatf(
                 "completion of job %0d (scenario %0d) differs from the model",
                 hj.job.job_id,
                 hj.scenario
                 ));
          $display("  got      %p", s_cpl);
          $display("  expected %p", expected);
        end
        status_count[s_cpl.status]++;
        if (!hj.job.abort && h_total > largest) largest = h_total;
        scenario_count[hj.scenario]++;
      end
      held = 1'b0;
      cpl_count++;
      last_progress = cycle;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // register file side
  task automatic drive_regs();
    ctl_if.abort = 1'b0;
    ctl_if.abort_job_id = JobIdW'($urandom);

    while (waiting.size() < 2 && jobs_made < NumJobs) make_job();

    // a window read error wants a P picture, so the stream gets a sound
    // reference of the job's geometry before the job is first offered
    if (!job_if.valid && !held && waiting.size() != 0 && waiting[0].scenario == SC_REF_ERROR &&
        !waiting[0].primed) begin
      stream_e s;
      s = waiting[0].job.stream;
      waiting[0].primed = 1'b1;
      waiting[0].job.force_idr = 1'b0;
      waiting[0].job.cfg.idr_period = '0;
      store[s].ref_valid = 1'b1;
      store[s].ref_damaged = 1'b0;
      store[s].ref_width = waiting[0].job.cfg.width;
      store[s].ref_height = waiting[0].job.cfg.height;
      store[s].ref_recon_stride = waiting[0].job.cfg.recon_stride;
      store[s].ref_recon_base0 = waiting[0].job.cfg.recon_base0;
      store[s].ref_recon_base1 = waiting[0].job.cfg.recon_base1;
    end

    // a stream history that puts the previous map next to the job's own, at the
    // edges of overlap, so that every map base rule meets its boundary
    if (!job_if.valid && !held && waiting.size() != 0 && !waiting[0].map_tried) begin
      stream_e s;
      gv_stream_cfg_t cfg;
      logic [AddrW-1:0] size;
      s = waiting[0].job.stream;
      cfg = waiting[0].job.cfg;
      size = AddrW'(map_size(cfg));
      waiting[0].map_tried = 1'b1;
      if (waiting[0].scenario != SC_REF_ERROR && !waiting[0].primed && !waiting[0].job.abort &&
          chance(
              70
          )) begin
        waiting[0].primed = 1'b1;
        if (chance(90)) waiting[0].job.cfg.mmap_enable = 1'b1;
        store[s].mmap_hist_valid = chance(90);
        case ($urandom % 8)
          0, 1: store[s].mmap_prev_base = cfg.mmap_base;
          2: store[s].mmap_prev_base = cfg.mmap_base + size;
          3: store[s].mmap_prev_base = cfg.mmap_base - size;
          4: store[s].mmap_prev_base = cfg.mmap_base + size - 32'd16;
          5: store[s].mmap_prev_base = cfg.mmap_base - size + 32'd16;
          6: store[s].mmap_prev_base = cfg.mmap_base + 32'(16 * pick(1, 64));
          default: store[s].mmap_prev_base = aligned_address();
        endcase
        if (chance(80)) begin
          store[s].ref_valid  = 1'b1;
          store[s].ref_width  = cfg.width;
          store[s].ref_height = cfg.height;
          if (chance(75)) begin
            store[s].ref_recon_stride = cfg.recon_stride;
            store[s].ref_recon_base0  = cfg.recon_base0;
            store[s].ref_recon_base1  = cfg.recon_base1;
          end
        end
        // an IDR picture of another geometry after a valid map history, until
        // one is seen, so that no seed depends on the draws above for it
        if (idr_history_dropped == 0 && jobs_made >= 2 * int'(SC_COUNT)) begin
          waiting[0].job.cfg.mmap_enable = 1'b1;
          store[s].mmap_hist_valid = 1'b1;
          store[s].ref_valid = 1'b1;
          store[s].ref_recon_base1 = cfg.recon_base1 + 32'h1000;
        end
      end
    end

    if (first_after_reset) begin
      ctl_if.enable = 1'b1;
      job_if.valid  = waiting.size() != 0;
    end else begin
      if (enable_gap > 0) begin
        enable_gap--;
      end else if (chance(2)) begin
        enable_gap = pick(1, 20);
      end
      ctl_if.enable = enable_gap == 0;
      if (offer_gap > 0) offer_gap--;
      else if (chance(10)) offer_gap = pick(1, 10);
      job_if.valid = ctl_if.enable && offer_gap == 0 && waiting.size() != 0 &&
          (held || waiting[0].map_tried);
    end
    if (waiting.size() != 0) begin
      // a queued job marked for abort while it waits at the head
      if (waiting[0].scenario == SC_LATE_MARK && !waiting[0].job.abort) begin
        if (!mark_pending) begin
          mark_pending = 1'b1;
          mark_delay   = pick(0, 3);
        end else if (mark_delay > 0) begin
          mark_delay--;
        end else begin
          waiting[0].job.abort = 1'b1;
        end
      end
      job_if.job = waiting[0].job;
    end else begin
      job_if.job = '0;
    end

    // completion FIFO room
    cpl_if.ready = chance(70);
    if (chance(3)) cpl_if.ready = 1'b0;
    state_if.state[STREAM_MAIN] = store[STREAM_MAIN];
    state_if.state[STREAM_PREVIEW] = store[STREAM_PREVIEW];

    // history that a long run would leave, while no job of the stream is held
    if (!held && !job_if.valid && !(waiting.size() != 0 && waiting[0].primed) && chance(2)) begin
      stream_e s;
      s = stream_e'($urandom % NumStreams);
      case ($urandom % 8)
        0: store[s].frame_num = chance(50) ? 16'hffff : 16'($urandom);
        1: store[s].pics_since_idr = 16'(pick(0, 8));
        2: store[s].idr_pic_id = chance(50) ? 16'hffff : 16'($urandom);
        3: store[s].skip_next = chance(50);
        4: store[s].ref_damaged = chance(30);
        5: store[s].mmap_hist_valid = chance(50);
        6: store[s].mmap_prev_base = stream_cfg[s].mmap_base + 32'(16 * pick(0, 4));
        default: store[s] = random_bits#(gv_stream_state_t)::draw();
      endcase
      state_if.state[s] = store[s];
    end

    // aborts of the running job, late ones and stray ones
    if (held && !hj.job.abort && !h_abort_sent) begin
      logic send;
      send = 1'b0;
      case (hj.scenario)
        SC_ABORT_SETUP: send = cycle >= h_fire_edge + 2 && !h_started && chance(50);
        SC_ABORT_RUN: send = h_started && w_committed >= hj.event_mb;
        SC_ABORT_LATE:
        send = (w_state == W_CLOSING || w_state == W_DONE || h_done) && chance(30) ||
            (h_started && w_committed + 1 >= h_total && chance(50));
        default: send = 1'b0;
      endcase
      if (send) begin
        ctl_if.abort = 1'b1;
        ctl_if.abort_job_id = hj.job.job_id;
        h_abort_sent = 1'b1;
        h_abort_edge = cycle;
      end
    end
    if (held && hj.scenario == SC_STRAY_ABORT && h_started && chance(5)) begin
      ctl_if.abort = 1'b1;
      ctl_if.abort_job_id = hj.job.job_id + JobIdW'(pick(1, 200));
    end
    if (!held && chance(2)) begin
      ctl_if.abort = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // writer and pipeline
  task automatic close_picture(input status_e status, input logic pic_end);
    w_status = status;
    w_wait   = pick(1, 25);
    if (pic_end) begin
      r_ended = 1'b1;
      r_due   = 1'b1;
      r_none  = 1'b0;
      r_wait  = chance(LatePercent) ? pick(60, 250) : pick(0, 12);
    end
    w_mb_busy = 1'b0;
    w_state = W_CLOSING;
    w_ring_start = $urandom;
    w_bytes = (status == STATUS_RING_NO_ROOM || status == STATUS_RING_ERROR) ? '0 : $urandom;
  endtask

  // the rest of the picture is coded as fillers without pixel work
  task automatic close_early(input status_e status);
    w_fillers = h_total - w_committed;
    if (!w_slice_open) w_slices++;
    w_idr_next = 1'b1;
    close_picture(status, 1'b1);
  endtask

  task automatic decide_mb();
    gv_commit_t c;
    c = '0;
    c.rec.mb_addr = MbAddrW'(next_mb);
    c.rec.mb_x = MbXW'(next_mb % int'(w_pic.mb_cols));
    c.rec.mb_y = MbYW'(next_mb / int'(w_pic.mb_cols));
    c.rec.first_in_slice = mb_first;
    c.rec.force_pcm = mb_pcm;
    c.rec.epoch = run_epoch;
    c.rec.pic_type = w_pic.pic_type;
    c.rec.stream = w_pic.stream;
    c.rec.qp = w_pic.qp;
    c.mb_kind = mb_kind_e'(pick(0, 4));
    c.mb_bits = MbBitsW'($urandom);
    // fillers of a read error, and now and then elsewhere, counted only when they commit
    c.rec.filler = (hj.scenario inside {SC_READ_ERROR, SC_REF_ERROR} && h_error_sent) ? chance(60) :
        chance(3);
    w_mb_busy = 1'b0;

    if (hj.scenario == SC_RING_FULL && next_mb == hj.event_mb) begin
      c.kind = COMMIT_CLOSED;
      pipe_active = 1'b0;
      h_closed_commit = 1'b1;
      close_early(STATUS_RING_FULL);
    end else if (!mb_pcm && chance(PcmPercent)) begin
      c.kind = COMMIT_REPLAY_PCM;
      pipe_active = 1'b0;
      restart_due = 1'b1;
      restart_mb = next_mb;
      restart_first = mb_first;
      restart_pcm = 1'b1;
      restart_old_epoch = run_epoch;
      restart_flushed = 1'b0;
      pcm_replays++;
    end else if (w_slice_open && chance(CapPercent)) begin
      c.kind = COMMIT_REPLAY_CAP;
      w_slice_open = 1'b0;
      pipe_active = 1'b0;
      restart_due = 1'b1;
      restart_mb = next_mb;
      restart_first = 1'b1;
      restart_pcm = 1'b0;
      restart_old_epoch = run_epoch;
      restart_flushed = 1'b0;
      cap_replays++;
    end else begin
      c.kind = COMMIT_OK;
      if (!w_slice_open) w_slices++;
      w_slice_open = 1'b1;
      w_committed++;
      next_mb++;
      mb_first = 1'b0;
      mb_pcm   = 1'b0;
      if (next_mb == h_total) begin
        pipe_active = 1'b0;
        w_fillers   = 0;
        w_idr_next  = 1'b0;
        if (hj.scenario == SC_RING_ERROR && hj.event_mb == h_total) begin
          w_idr_next = 1'b1;
          close_picture(STATUS_RING_ERROR, 1'b1);
        end else begin
          close_picture(STATUS_OK, 1'b1);
        end
      end
    end
    if (c.kind == COMMIT_OK && c.rec.filler) begin
      h_err_fillers++;
      read_fillers++;
    end
    commit_if.valid  = 1'b1;
    commit_if.commit = c;
  endtask

  task automatic drive_writer();
    commit_if.valid  = 1'b0;
    commit_if.commit = random_bits#(gv_commit_t)::draw();
    pic_bsw_if.ready = 1'b0;

    case (w_state)
      W_IDLE: pic_bsw_if.ready = first_after_reset || chance(40);

      W_ROOM: begin
        if (w_wait > 0) begin
          w_wait--;
        end else if (hj.scenario == SC_NO_ROOM) begin
          w_committed = 0;
          w_slices = 0;
          w_fillers = 0;
          w_idr_next = 1'b0;
          close_picture(STATUS_RING_NO_ROOM, 1'b0);
        end else begin
          w_state = W_RUN;
        end
      end

      W_RUN: begin
        if (w_mb_busy) begin
          if (w_wait > 0) w_wait--;
          else decide_mb();
        end else if (w_abort) begin
          close_early(STATUS_ABORTED);
        end else if (hj.scenario == SC_RING_ERROR && w_committed == hj.event_mb) begin
          w_fillers  = 0;
          w_idr_next = 1'b1;
          close_picture(STATUS_RING_ERROR, 1'b0);
        end else if (pipe_active) begin
          w_mb_busy = 1'b1;
          w_wait = pick(0, w_mb_latency);
        end
      end

      W_CLOSING: begin
        if (w_wait > 0) w_wait--;
        else w_state = W_DONE;
      end

      default: ;
    endcase

    drive_rate();

    done_if.valid = w_state == W_DONE;
    if (w_state == W_DONE) begin
      done_if.job_id = w_pic.job_id;
      done_if.stream = w_pic.stream;
      done_if.status = w_status;
      done_if.pic_type = w_pic.pic_type;
      done_if.bytes = w_bytes;
      done_if.ring_start = w_ring_start;
      done_if.slices = 16'(w_slices);
      done_if.fillers = MbAddrW'(w_fillers);
      done_if.committed_mbs = MbAddrW'(w_committed);
      done_if.idr_next = w_idr_next;
    end else begin
      done_if.job_id = JobIdW'($urandom);
      done_if.stream = stream_e'($urandom % NumStreams);
      done_if.status = status_e'($urandom);
      done_if.pic_type = pic_type_e'($urandom);
      done_if.bytes = $urandom;
      done_if.ring_start = $urandom;
      done_if.slices = 16'($urandom);
      done_if.fillers = MbAddrW'($urandom);
      done_if.committed_mbs = MbAddrW'($urandom);
      done_if.idr_next = chance(50);
    end
  endtask

  // rate control returns its own fields, and anything in the others, and
  // holds the report until it is taken
  task automatic drive_rate();
    if (r_due) begin
      if (r_wait > 0) begin
        r_wait--;
      end else begin
        r_due   = 1'b0;
        r_valid = 1'b1;
        r_out   = random_bits#(gv_stream_state_t)::draw();
        if (!r_none) begin
          r_out.qp6 = Qp6W'(6 * int'(w_pic.qp) + int'($urandom % 6));
          if (chance(50)) begin
            r_out.bucket_level = w_rc_base.bucket_level;
            r_out.scene_change = w_rc_base.scene_change;
            r_out.skip_next = chance(25);
          end
        end
      end
    end
    rc_state_valid = r_valid;
    if (r_valid) begin
      rc_state_stream = w_pic.stream;
      rc_state_none = r_none;
      rc_state_out = r_out;
    end else begin
      rc_state_stream = stream_e'($urandom % NumStreams);
      rc_state_none = chance(50);
      rc_state_out = random_bits#(gv_stream_state_t)::draw();
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // pre-analysis, deblocking, errors and idles
  task automatic drive_units();
    pic_pre_if.ready = (p_state == P_IDLE) && (first_after_reset || chance(40));
    pic_dbf_if.ready = (d_state == D_IDLE) && (first_after_reset || chance(40));

    pre_state_valid = 1'b0;
    pre_state_out = random_bits#(gv_stream_state_t)::draw();
    pre_pic_wake = chance(50);
    pre_moving_count = MbAddrW'($urandom);
    case (p_state)
      P_END: begin
        if (p_wait > 0) begin
          p_wait--;
        end else begin
          // pre-analysis returns its own two fields, and anything in the others
          p_state = P_OUT;
          p_out = random_bits#(gv_stream_state_t)::draw();
          p_out.noise_floor = SadW'($urandom);
          p_out.prev_sad_sum = $urandom;
          p_out_wake = chance(30);
        end
      end
      default: ;
    endcase
    if (p_state == P_OUT) begin
      pre_state_valid = 1'b1;
      pre_state_out = p_out;
      pre_pic_wake = p_out_wake;
    end
    pre_wake = (p_state != P_IDLE) && chance(2);
    pre_wake_stream = stream_e'($urandom % NumStreams);

    dbf_pic_done = 1'b0;
    dbf_pic_err = chance(50);
    if (d_state == D_OPEN && d_count >= d_total) begin
      d_state = D_FINISH;
      d_wait  = pick(0, 40);
    end
    if (d_state == D_FINISH) begin
      if (d_wait > 0) begin
        d_wait--;
      end else begin
        dbf_pic_done = 1'b1;
        dbf_pic_err = held && hj.scenario == SC_DBF_ERROR;
        d_state = D_IDLE;
      end
    end

    // bus errors of the running picture, and stray ones between jobs
    rd_err_valid = 1'b0;
    wr_err_valid = 1'b0;
    rd_err = random_bus_err();
    wr_err = random_bus_err();
    if (held && h_started && !h_done && !h_error_sent && w_committed >= hj.event_mb) begin
      case (hj.scenario)
        SC_READ_ERROR: begin
          rd_err_valid = 1'b1;
          rd_err.is_write = 1'b0;
          rd_err.client = chance(50) ? 2'(RD_CLIENT_SRC) : 2'(pick(2, 3));
          h_rd_err = 1'b1;
        end
        // a failed window read damages the reference of a P picture only
        SC_REF_ERROR: begin
          rd_err_valid = 1'b1;
          rd_err.is_write = 1'b0;
          rd_err.client = 2'(RD_CLIENT_REF);
          h_rd_err = 1'b1;
          h_ref_err = 1'b1;
          if (h_idr) ref_errors_idr++;
          else ref_errors_p++;
        end
        SC_RECON_ERROR: begin
          wr_err_valid = 1'b1;
          wr_err.client = 2'(WR_CLIENT_RECON);
          h_wr_err = 1'b1;
        end
        SC_MMAP_ERROR: begin
          wr_err_valid = 1'b1;
          wr_err.client = 2'(WR_CLIENT_MMAP);
          h_wr_err = 1'b1;
          h_map_wr_err = 1'b1;
        end
        // a failed map read costs history only, and damages no reference
        SC_MAP_READ_ERROR: begin
          rd_err_valid = 1'b1;
          rd_err.is_write = 1'b0;
          rd_err.client = 2'(RD_CLIENT_MMAP);
          h_rd_err = 1'b1;
          map_read_errors++;
        end
        SC_RING_WRITE_ERROR: begin
          wr_err_valid  = 1'b1;
          wr_err.client = 2'(WR_CLIENT_RING);
        end
        default: ;
      endcase
      h_error_sent = 1'b1;
    end
    if (!held && !job_if.valid && chance(3)) begin
      rd_err_valid = chance(50);
      wr_err_valid = !rd_err_valid;
    end

    if (pipe_tail > 0) pipe_tail--;
    if (rdma_tail > 0) rdma_tail--;
    if (wdma_tail > 0) wdma_tail--;
    pipe_idle = !(pipe_active || w_mb_busy || w_state != W_IDLE || p_state != P_IDLE ||
                  d_state != D_IDLE) && pipe_tail == 0 && !chance(5);
    rdma_idle = !pipe_active && rdma_tail == 0 && !chance(5);
    wdma_idle = d_state == D_IDLE && w_state == W_IDLE && wdma_tail == 0 && !chance(5);
  endtask

  // ---------------------------------------------------------------------------------------------
  task automatic drive_reset();
    logic trigger;
    trigger = 1'b0;
    if (reset_armed && held) begin
      case (reset_phase)
        0: trigger = !h_started && cycle >= h_fire_edge + 1 + reset_after;
        1: trigger = h_started && w_committed >= reset_after;
        2: trigger = h_done && cycle >= h_done_edge + reset_after;
        default: trigger = s_cpl_valid && !cpl_if.ready;
      endcase
      if (reset_phase == 3 && h_done) cpl_if.ready = 1'b0;
    end
    if (trigger) begin
      $display("tb_seq: reset at cycle %0d, job %0d, phase %0d", cycle, hj.job.job_id, reset_phase);
      rst_n = 1'b0;
      reset_hold = pick(1, MaxResetCycles);
      resets_done++;
      tb_reset();
    end
  endtask

  // inputs of every kind, valid or not, during reset
  task automatic drive_in_reset();
    job_if.valid = chance(50);
    job_if.job = random_bits#(gv_job_t)::draw();
    ctl_if.enable = chance(50);
    ctl_if.abort = chance(50);
    cpl_if.ready = chance(50);
    pic_pre_if.ready = chance(50);
    pic_bsw_if.ready = chance(50);
    pic_dbf_if.ready = chance(50);
    commit_if.valid = chance(50);
    done_if.valid = chance(50);
    pre_state_valid = chance(50);
    rc_state_valid = chance(50);
    dbf_pic_done = chance(50);
    rd_err_valid = chance(50);
    wr_err_valid = chance(50);
    pre_wake = 1'b0;
    pipe_idle = chance(50);
    rdma_idle = chance(50);
    wdma_idle = chance(50);
    last_pre_wake = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (stream_cfg[s]) stream_cfg[s] = random_cfg();
    foreach (store[s]) store[s] = '0;
    foreach (reset_job[i]) reset_job[i] = 6 + i * 15 + pick(0, 8);
    big_job = pick(4, NumJobs - 10);
    state_if.state[STREAM_MAIN] = '0;
    state_if.state[STREAM_PREVIEW] = '0;
    ctl_if.abort_job_id = '0;
    commit_if.commit = '0;
    rc_state_stream = STREAM_MAIN;
    rc_state_none = 1'b0;
    rc_state_out = '0;
    pre_state_out = '0;
    pre_pic_wake = 1'b0;
    pre_moving_count = '0;
    pre_wake_stream = STREAM_MAIN;
    dbf_pic_err = 1'b0;
    rd_err = '0;
    wr_err = '0;
    done_if.job_id = '0;
    done_if.stream = STREAM_MAIN;
    done_if.status = STATUS_OK;
    done_if.pic_type = PIC_IDR;
    done_if.bytes = '0;
    done_if.ring_start = '0;
    done_if.slices = '0;
    done_if.fillers = '0;
    done_if.committed_mbs = '0;
    done_if.idr_next = 1'b0;
    drive_in_reset();
    #1;
    sample ();

    forever begin
      @(negedge clk);
      cycle++;
      edge_effects();

      if (rst_n && reset_hold == 0 && jobs_made >= NumJobs && waiting.size() == 0 && !held) begin
        if (cpl_count != taken_count - resets_done) begin
          report($sformatf("%0d completions for %0d jobs", cpl_count, taken_count));
        end
        finish_test();
      end

      if (reset_hold > 0) begin
        reset_hold--;
        rst_n = 1'b0;
        drive_in_reset();
        if (reset_hold == 0) begin
          // an offer in the first cycle after reset
          rst_n = 1'b1;
          while (waiting.size() < 2 && jobs_made < NumJobs) make_job();
          first_after_reset = waiting.size() != 0;
          drive_regs();
          drive_writer();
          drive_units();
        end
      end else begin
        drive_regs();
        drive_writer();
        drive_units();
        drive_reset();
        if (!rst_n) drive_in_reset();
      end
      #1;
      sample ();

      if (cycle > WatchdogCycles || cycle > last_progress + StallCycles) begin
        report($sformatf("no progress, %0d jobs taken, %0d completed", taken_count, cpl_count));
        finish_test();
      end
    end
  end

endmodule
