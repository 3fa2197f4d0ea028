module tb_pre;
  import gv_pkg::*;

  localparam longint unsigned WatchdogCycles = 5_000_000;
  localparam int unsigned WaitLimit = 20_000;
  localparam logic [AddrW-1:0] RoiRegion = 32'h0001_0000;
  localparam logic [AddrW-1:0] MapRegion = 32'h0004_0000;
  localparam logic [AddrW-1:0] OtherMapRegion = 32'h0008_0000;
  localparam int unsigned NumPictures = 44;
  localparam int unsigned ResetPicture = 17;
  localparam int unsigned MaxMbs = 160 * 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed = 1;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  gv_pic_if pic ();
  gv_commit_if commit ();
  gv_flush_if flush ();
  gv_rd_if roi_rd ();
  gv_rd_if hist_rd ();
  gv_wr_if mmap_wr ();

  gv_stream_state_t state_in;
  logic pic_end;
  logic pic_empty;
  logic state_out_valid;
  logic state_out_ready;
  gv_stream_state_t state_out;
  logic [MbAddrW-1:0] moving_count;
  logic pic_wake;
  logic pa_sad_valid;
  logic [SadW-1:0] pa_sad;
  logic [QuadSadW-1:0] pa_quad_sad;
  gv_mb_rec_t pa_rec;
  logic pa_ans_valid;
  logic pa_ans_ready;
  logic pa_still;
  logic pa_moving;
  logic pa_roi;
  logic wake;
  stream_e wake_stream;
  logic idle;

  gv_pre u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pic            (pic),
      .state_in       (state_in),
      .pic_end        (pic_end),
      .pic_empty      (pic_empty),
      .state_out_valid(state_out_valid),
      .state_out_ready(state_out_ready),
      .state_out      (state_out),
      .moving_count   (moving_count),
      .pic_wake       (pic_wake),
      .pa_sad_valid   (pa_sad_valid),
      .pa_sad         (pa_sad),
      .pa_quad_sad    (pa_quad_sad),
      .pa_rec         (pa_rec),
      .pa_ans_valid   (pa_ans_valid),
      .pa_ans_ready   (pa_ans_ready),
      .pa_still       (pa_still),
      .pa_moving      (pa_moving),
      .pa_roi         (pa_roi),
      .commit         (commit),
      .flush          (flush),
      .roi_rd         (roi_rd),
      .hist_rd        (hist_rd),
      .mmap_wr        (mmap_wr),
      .wake           (wake),
      .wake_stream    (wake_stream),
      .idle           (idle)
  );

  // memory model shared by the responders
  logic [7:0] mem[logic [AddrW-1:0]];
  logic [7:0] expect_mem[logic [AddrW-1:0]];

  function automatic logic [7:0] mem_read(input logic [AddrW-1:0] addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic int unsigned rand_range(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  task automatic report(input string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  // current picture
  gv_pic_t cur;
  gv_stream_state_t cur_state;
  logic analysed;
  logic resized;
  logic pic_hist;
  int unsigned cols;
  int unsigned rows;
  int unsigned total;
  // the unit walks the rest of a closed picture after pic_end
  logic walking = 1'b0;
  int unsigned highest_row = 0;
  int unsigned rd_latency_max = 30;

  function automatic int unsigned pitch_of(input int unsigned columns);
    return (columns + 15) & ~32'd15;
  endfunction

  function automatic int unsigned roi_row_bytes(input int unsigned columns);
    return (columns > 128) ? 32 : 16;
  endfunction

  // read responders, one per client, in order and with a random latency
  typedef struct {
    logic [AddrW-1:0] addr;
    int unsigned beats;
    logic [RdTagW-1:0] tag;
    int bad_from;
    int bad_to;
    longint unsigned due;
  } rd_job_t;

  rd_job_t roi_queue[$];
  int unsigned roi_beat = 0;
  logic roi_bad_row[MaxMbRows];

  rd_job_t hist_queue[$];
  int unsigned hist_beat = 0;
  logic hist_bad_row[MaxMbRows];
  // a failed burst marks its own beats, which may end before the row does
  int hist_bad_beat[MaxMbRows];
  int unsigned hist_reads = 0;

  task automatic serve_beat(ref rd_job_t queue[$], ref int unsigned beat, output logic valid,
                            output logic [AxiDataW-1:0] data, output logic bad, output logic last,
                            output logic [RdTagW-1:0] tag);
    valid = 1'b0;
    last  = 1'b0;
    bad   = 1'b0;
    data  = '0;
    tag   = '0;
    if (queue.size() != 0 && queue[0].due <= cycle) begin
      logic [AddrW-1:0] beat_addr;
      beat_addr = queue[0].addr + AddrW'(beat * 16);
      for (int b = 0; b < 16; b++) begin
        data[b*8+:8] = mem_read(beat_addr + AddrW'(b));
      end
      valid = 1'b1;
      tag   = queue[0].tag;
      bad   = (int'(beat) >= queue[0].bad_from) && (int'(beat) <= queue[0].bad_to);
      beat++;
      if (beat == queue[0].beats) begin
        last = 1'b1;
        beat = 0;
        void'(queue.pop_front());
      end
    end
  endtask

  function automatic void queue_read(ref rd_job_t queue[$], input logic [AddrW-1:0] addr,
                                     input int unsigned beats, input logic [RdTagW-1:0] tag,
                                     input int bad_from, input int bad_to);
    rd_job_t job;
    job.addr = addr;
    job.beats = beats;
    job.tag = tag;
    job.bad_from = bad_from;
    job.bad_to = bad_to;
    job.due = cycle + rand_range(2, rd_latency_max);
    if (queue.size() != 0 && queue[$].due > job.due) job.due = queue[$].due;
    queue.push_back(job);
  endfunction

  initial begin
    roi_rd.req_ready  = 1'b0;
    roi_rd.data_valid = 1'b0;
    roi_rd.data       = '0;
    roi_rd.data_bad   = 1'b0;
    roi_rd.data_last  = 1'b0;
    roi_rd.data_tag   = '0;
    roi_rd.flush_done = 1'b0;
    forever begin
      @(negedge clk);
      roi_rd.data_valid = 1'b0;
      roi_rd.data_last  = 1'b0;
      roi_rd.data_bad   = 1'b0;
      if (!rst_n) begin
        roi_queue.delete();
        roi_beat = 0;
        roi_rd.req_ready = 1'b0;
        roi_rd.flush_done = 1'b0;
        continue;
      end
      if (roi_rd.flush) begin
        roi_queue.delete();
        roi_beat = 0;
        roi_rd.flush_done = 1'b1;
        roi_rd.req_ready = 1'b0;
        continue;
      end
      roi_rd.flush_done = 1'b0;
      serve_beat(roi_queue, roi_beat, roi_rd.data_valid, roi_rd.data, roi_rd.data_bad,
                 roi_rd.data_last, roi_rd.data_tag);
      // ready and valid seen here meet at the next rising edge
      roi_rd.req_ready = ($urandom % 4) != 0;
      if (roi_rd.req_valid && roi_rd.req_ready) begin
        int unsigned row;
        if (roi_rd.req.addr[3:0] != 0) report("roi read not aligned");
        if (roi_rd.req.rows != 8'd1) report("roi read not one row");
        if (roi_rd.req.row_beats == 0 || roi_rd.req.row_beats > 2) report("roi read beats");
        row = (roi_rd.req.addr - cur.cfg.roi_base) / roi_row_bytes(cols);
        if (!walking && row > highest_row + 1) report("roi row requested more than one row ahead");
        queue_read(roi_queue, roi_rd.req.addr, roi_rd.req.row_beats, roi_rd.req.tag,
                   roi_bad_row[row] ? 0 : -1, roi_bad_row[row] ? 1 : -1);
      end
    end
  end

  initial begin
    hist_rd.req_ready  = 1'b0;
    hist_rd.data_valid = 1'b0;
    hist_rd.data       = '0;
    hist_rd.data_bad   = 1'b0;
    hist_rd.data_last  = 1'b0;
    hist_rd.data_tag   = '0;
    hist_rd.flush_done = 1'b0;
    forever begin
      @(negedge clk);
      hist_rd.data_valid = 1'b0;
      hist_rd.data_last  = 1'b0;
      hist_rd.data_bad   = 1'b0;
      if (!rst_n) begin
        hist_queue.delete();
        hist_beat = 0;
        hist_rd.req_ready = 1'b0;
        hist_rd.flush_done = 1'b0;
        continue;
      end
      if (hist_rd.flush) begin
        hist_queue.delete();
        hist_beat = 0;
        hist_rd.flush_done = ($urandom % 3) != 0;
        hist_rd.req_ready = 1'b0;
        continue;
      end
      hist_rd.flush_done = 1'b0;
      serve_beat(hist_queue, hist_beat, hist_rd.data_valid, hist_rd.data, hist_rd.data_bad,
                 hist_rd.data_last, hist_rd.data_tag);
      hist_rd.req_ready = ($urandom % 3) != 0;
      if (hist_rd.req_valid && hist_rd.req_ready) begin
        int unsigned pitch;
        int unsigned row;
        pitch = pitch_of(cols);
        row   = (hist_rd.req.addr - cur.mmap_prev_base) / pitch;
        if (!pic_hist) report("map history read in a picture without history");
        if (hist_rd.req.addr[3:0] != 0) report("map read not aligned");
        if (hist_rd.req.rows != 8'd1) report("map read not one row");
        if (hist_rd.req.row_beats != pitch / 16) report("map read beats");
        if (hist_rd.req.tag >= 3) report("map read tag");
        if (hist_rd.req.addr < cur.mmap_prev_base || row >= rows ||
            hist_rd.req.addr != cur.mmap_prev_base + AddrW'(row * pitch))
          report($sformatf("map read at %h outside the rows", hist_rd.req.addr));
        if (!walking && row > highest_row + 1) report("map row requested more than one row ahead");
        hist_reads++;
        queue_read(hist_queue, hist_rd.req.addr, hist_rd.req.row_beats, hist_rd.req.tag,
                   hist_bad_row[row] ? hist_bad_beat[row] : -1,
                   hist_bad_row[row] ? hist_bad_beat[row] + int'($urandom % 4) : -1);
      end
    end
  end

  // motion map write responder, slow now and then while the unit walks an
  // early close, as when the reconstruction fill holds the write DMA
  logic [AddrW-1:0] wr_queue[$];
  int unsigned map_beats = 0;
  logic slow_writes = 1'b0;

  initial begin
    mmap_wr.req_ready = 1'b0;
    mmap_wr.wready    = 1'b0;
    mmap_wr.bvalid    = 1'b0;
    mmap_wr.berr      = 1'b0;
    mmap_wr.idle      = 1'b1;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        wr_queue.delete();
        mmap_wr.req_ready = 1'b0;
        mmap_wr.wready    = 1'b0;
        mmap_wr.idle      = 1'b1;
        continue;
      end
      if (walking && slow_writes) begin
        mmap_wr.req_ready = ($urandom % 40) == 0;
        mmap_wr.wready = (wr_queue.size() != 0) && (($urandom % 40) == 0);
      end else begin
        mmap_wr.req_ready = ($urandom % 3) != 0;
        mmap_wr.wready = (wr_queue.size() != 0) && (($urandom % 3) != 0);
      end
      if (mmap_wr.wvalid && mmap_wr.wready) begin
        if (!mmap_wr.wlast) report("motion map beat without wlast");
        for (int b = 0; b < 16; b++) begin
          if (mmap_wr.wstrb[b]) mem[wr_queue[0]+AddrW'(b)] = mmap_wr.wdata[b*8+:8];
        end
        map_beats++;
        void'(wr_queue.pop_front());
      end
      if (mmap_wr.req_valid && mmap_wr.req_ready) begin
        if (mmap_wr.req.beats != 5'd1) report("motion map burst not one beat");
        if (mmap_wr.req.addr[3:0] != 0) report("motion map burst not aligned");
        wr_queue.push_back(mmap_wr.req.addr);
      end
      mmap_wr.idle = (wr_queue.size() == 0);
    end
  end

  // wake monitor
  int unsigned wake_seen = 0;
  longint unsigned wake_cycle = 0;

  always @(negedge clk) begin
    if (rst_n && wake) begin
      wake_seen++;
      wake_cycle = cycle;
    end
  end

  // picture model
  logic [SadW-1:0] sad[MaxMbs];
  logic [SadW-1:0] best[MaxMbs];
  logic [QuadSadW-1:0] quad[MaxMbs];
  int unsigned old_level[MaxMbs];
  // last answer taken in the picture, for the quadrant scale of the MB to its right
  int last_x;
  int last_y;
  bit last_moving;
  logic filler[MbAddrW'(MaxMbs)];
  logic unanalysed[MbAddrW'(MaxMbs)];
  logic dec_still[MaxMbs];
  logic dec_moving[MaxMbs];
  logic dec_roi[MaxMbs];
  longint unsigned still_thr;
  longint unsigned motion_thr;
  longint unsigned cold_thr;
  int unsigned hist[64];
  longint unsigned sad_sum;
  int unsigned counted;
  int unsigned still_counted;
  int unsigned moving_roi;
  logic wake_expected;
  longint unsigned wake_commit_cycle;
  gv_stream_state_t stream_state[NumStreams];

  // chained maps: the next picture may take the last map written as its history
  logic last_map_valid = 1'b0;
  logic [AddrW-1:0] last_map_base;
  int unsigned last_cols;
  int unsigned last_rows;

  // figures
  int unsigned decisions = 0;
  int unsigned boundary_hits = 0;
  int unsigned quad_moving = 0;
  int unsigned quad_full_scale = 0;
  int unsigned clamps = 0;
  int unsigned frozen_floors = 0;
  int unsigned first_floors = 0;
  int unsigned resized_floors = 0;
  int unsigned all_still_floors = 0;
  int unsigned wakes_expected = 0;
  longint unsigned end_cycle = 0;
  // latency of the results: pictures not analysed, analysed and complete, and closed early
  longint unsigned end_latency_min[3] = '{1_000_000, 1_000_000, 1_000_000};
  longint unsigned end_latency_max[3] = '{0, 0, 0};
  logic closed_early;
  // a picture closed before its first MB because the ring had no room
  logic empty_pic = 1'b0;
  int unsigned empty_pics = 0;
  int unsigned pics_in_place = 0;
  int unsigned pics_separate = 0;
  int unsigned pics_chained = 0;
  int unsigned pics_cold = 0;
  int unsigned level_held = 0;
  int unsigned level_cold_moving = 0;
  int unsigned level_threshold_hits = 0;
  int unsigned level_fall = 0;
  int unsigned level_explained = 0;
  int unsigned level_step_rise = 0;
  int unsigned level_full_rise = 0;
  int unsigned level_no_history = 0;
  int unsigned level_cold_zero = 0;
  int unsigned bad_map_rows = 0;
  int unsigned filler_bytes = 0;
  int unsigned unanalysed_bytes = 0;
  int unsigned walks = 0;
  int unsigned walk_bytes = 0;

  function automatic logic expected_roi(input int unsigned x, input int unsigned y);
    logic [7:0] mask_byte;
    if (!cur.cfg.roi_enable) return 1'b1;
    if (roi_bad_row[y]) return 1'b1;
    mask_byte = mem_read(cur.cfg.roi_base + AddrW'(y * roi_row_bytes(cols) + x / 8));
    return mask_byte[x%8];
  endfunction

  function automatic logic mb_hist(input int unsigned m);
    return pic_hist && !hist_bad_row[m/cols];
  endfunction

  function automatic longint unsigned level_thr(input int unsigned level);
    return (((256 * longint'(level) + 128) * cur.cfg.level_gain) >> 4) + cur.cfg.level_offset;
  endfunction

  function automatic int unsigned cur_level(input logic [SadW-1:0] value);
    return ((value >> 8) > 31) ? 31 : (value >> 8);
  endfunction

  task automatic idle_inputs();
    pic.valid = 1'b0;
    pic.pic = '0;
    state_in = '0;
    pic_end = 1'b0;
    pic_empty = 1'b0;
    state_out_ready = 1'b0;
    pa_sad_valid = 1'b0;
    pa_sad = '0;
    pa_quad_sad = '0;
    pa_rec = '0;
    pa_ans_ready = 1'b0;
    commit.valid = 1'b0;
    commit.commit = '0;
    flush.flush = 1'b0;
    flush.epoch = '0;
  endtask

  // sad choice around the thresholds of the picture and of the MB's level
  function automatic logic [SadW-1:0] pick_sad(input int unsigned level, input int unsigned lo);
    longint unsigned value;
    case ($urandom % 16)
      0: value = still_thr;
      1: value = (still_thr == 0) ? 0 : still_thr - 1;
      2: value = motion_thr;
      3: value = motion_thr + 1;
      4: value = $urandom % 65536;
      5: value = cold_thr + ($urandom % 2);
      6: value = level_thr(lo) + ($urandom % 2);
      7, 8: value = 256 * longint'(lo + rand_range(0, 20)) - 512 + ($urandom % 256);
      9: value = 256 * longint'(lo) + ($urandom % 256);
      default: value = level + ($urandom % (level / 2 + 64));
    endcase
    if (value > 65535) value = 65535;
    return SadW'(value);
  endfunction

  // the best integer SAD: the zero SAD, or below it on either side of the
  // explained boundary
  function automatic logic [SadW-1:0] pick_best(input logic [SadW-1:0] value);
    longint unsigned limit;
    limit = (longint'(value) * cur.cfg.explain) / 16;
    case ($urandom % 6)
      0, 1: return value;
      2: return SadW'(limit);
      3: return SadW'((limit == 0) ? 0 : limit - 1);
      4: return SadW'($urandom % (longint'(value) + 1));
      default: return SadW'(limit + $urandom % 3);
    endcase
  endfunction

  // largest quadrant SAD: a quarter of the MB SAD (even content), the whole of
  // it, values next to the threshold at either scale, or any 14-bit value
  function automatic logic [QuadSadW-1:0] pick_quad(input logic [SadW-1:0] value,
                                                    input int unsigned lo);
    longint unsigned pick;
    longint unsigned target;
    target = pic_hist ? motion_thr : cold_thr;
    if (pic_hist && ($urandom % 2) && level_thr(lo) > target) target = level_thr(lo);
    case ($urandom % 5)
      0: pick = value / 4;
      1: pick = value / 4 + $urandom % (value - value / 4 + 1);
      2: pick = (target * 4) / 13 + $urandom % 3;
      3: pick = (target * 4) / 16 + $urandom % 3;
      default: pick = $urandom;
    endcase
    return QuadSadW'((pick > 16383) ? 16383 : pick);
  endfunction

  // the map bytes that the picture reads as its history
  task automatic fill_history(input logic crafted);
    int unsigned pitch;
    pitch = pitch_of(cols);
    if (crafted && cur.mmap_prev_base != cur.cfg.mmap_base) begin
      for (int a = -16; a < int'(rows * pitch) + 16; a++) begin
        mem[cur.mmap_prev_base+AddrW'(a)] = 8'($urandom);
        expect_mem[cur.mmap_prev_base+AddrW'(a)] = mem[cur.mmap_prev_base+AddrW'(a)];
      end
    end
    for (int r = 0; r < int'(rows); r++) begin
      for (int x = 0; x < int'(cols); x++) begin
        logic [AddrW-1:0] addr;
        addr = cur.mmap_prev_base + AddrW'(r * pitch + x);
        if (crafted) begin
          int unsigned level;
          case ($urandom % 5)
            0: level = 0;
            1: level = 31;
            2: level = rand_range(0, 31);
            default: level = rand_range(0, 8);
          endcase
          mem[addr] = {5'(level), 3'($urandom)};
          expect_mem[addr] = mem[addr];
        end
        old_level[r*cols+x] = mem_read(addr) >> 3;
      end
    end
  endtask

  task automatic setup_picture(input int unsigned index, input int unsigned level,
                               input logic step);
    stream_e stream;
    int unsigned roi_bytes;
    int unsigned pitch;
    logic chained;
    int unsigned hist_mode;

    stream = stream_e'((index / 3) % 2);
    cur = '0;
    cur.stream = stream;
    cur.job_id = JobIdW'(index);
    chained = last_map_valid && ($urandom % 3 == 0) && !step && (index % 9 != 2);
    if (chained) begin
      cols = last_cols;
      rows = last_rows;
    end else begin
      case (index % 5)
        0: cols = 4;
        1: cols = 160;
        2: cols = (index % 2) ? 128 : 129;
        default: cols = rand_range(4, 40);
      endcase
      rows = (cols > 100) ? rand_range(2, 3) : rand_range(2, 6);
    end
    total = cols * rows;
    pitch = pitch_of(cols);
    cur.mb_cols = MbXW'(cols);
    cur.mb_rows = MbYW'(rows);
    case ($urandom % 10)
      0: cur.pic_type = PIC_IDR;
      1: cur.pic_type = PIC_P_SKIP;
      default: cur.pic_type = PIC_P;
    endcase
    if (index % 9 == 7 || index % 9 == 2) cur.pic_type = PIC_IDR;
    if (step || chained) cur.pic_type = PIC_P;
    cur_state = stream_state[stream];
    cur_state.ref_valid = ($urandom % 5) != 0 || cur.pic_type == PIC_P;
    if (index % 9 == 7) cur_state.ref_valid = 1'b0;

    // an IDR picture after a change of geometry keeps a valid reference that
    // its window does not read, so the sequencer marks it not analysed
    resized = (cur.pic_type == PIC_IDR) && cur_state.ref_valid &&
        ((index % 9 == 2) || ($urandom % 3 == 0));
    cur_state.frame_num = FrameNumW'($urandom);
    cur_state.bucket_level = $urandom;
    if (index < 2) cur_state.noise_floor = SadW'(rand_range(0, 800));

    cur.cfg.still_gain = (index % 4 == 0) ? 8'd0 : (index % 4 == 1) ? 8'd255 : 8'($urandom);
    cur.cfg.motion_gain = (index % 3 == 0) ? 8'd255 : (index % 3 == 1) ? 8'd0 : 8'($urandom);
    cur.cfg.still_offset = SadW'(rand_range(0, 1500));
    cur.cfg.motion_offset = SadW'(rand_range(0, 3000));
    case (index % 6)
      0: cur.cfg.floor_percentile = 6'd0;
      1: cur.cfg.floor_percentile = 6'd63;
      2: cur.cfg.floor_percentile = 6'd32;
      3: cur.cfg.floor_percentile = 6'd58;
      default: cur.cfg.floor_percentile = 6'($urandom);
    endcase
    cur.cfg.floor_max = step ? SadW'(600) : SadW'(rand_range(64, 3000));
    cur.cfg.wake_threshold = (($urandom % 4) == 0) ? '0 : MbAddrW'(rand_range(1, total / 2 + 1));
    cur.cfg.roi_enable = ($urandom % 4) != 0;
    cur.cfg.mmap_enable = chained || (($urandom % 8) != 0);
    cur.cfg.roi_base = RoiRegion + AddrW'(rand_range(0, 64) * 16);
    cur.cfg.mmap_base = MapRegion + AddrW'(rand_range(0, 1024) * 16);

    // history settings, at the edges now and then
    cur.cfg.level_gain = (index % 7 == 0) ?
        8'd0 : (index % 7 == 1) ? 8'd255 : 8'(rand_range(8, 40));
    cur.cfg.level_step = (index % 5 == 0) ? 4'd0 : (index % 5 == 1) ? 4'd15 : 4'(rand_range(1, 4));
    cur.cfg.explain = (index % 6 == 0) ? 4'd0 : (index % 6 == 1) ? 4'd15 : 4'(rand_range(8, 14));
    cur.cfg.level_offset = (index % 11 == 0) ? 16'hffff : SadW'(rand_range(0, 2000));
    cur.cfg.cold_gain = (index % 4 == 2) ? 8'd0 : 8'($urandom);
    cur.cfg.cold_offset = SadW'(rand_range(0, 4000));

    analysed = (cur.pic_type == PIC_P) || (cur.pic_type == PIC_IDR && cur_state.ref_valid && !resized);
    cur.analysed = analysed;

    // history: none, the last map (in place or alternating), or a crafted map
    // in place or in a buffer of its own
    hist_mode = chained ? 3 : $urandom % 3;
    if (hist_mode != 0 && ($urandom % 6 == 0) && !chained) hist_mode = 0;
    case (hist_mode)
      0: begin
        cur.mmap_hist = 1'b0;
        cur.mmap_prev_base = OtherMapRegion;
      end
      1: begin
        cur.mmap_hist = 1'b1;
        cur.mmap_prev_base = cur.cfg.mmap_base;
      end
      2: begin
        cur.mmap_hist = 1'b1;
        cur.mmap_prev_base = OtherMapRegion + AddrW'(rand_range(0, 256) * 16);
      end
      default: begin
        cur.mmap_hist = 1'b1;
        cur.mmap_prev_base = last_map_base;
        if ($urandom % 2) cur.cfg.mmap_base = last_map_base;
        else if (last_map_base < OtherMapRegion) cur.cfg.mmap_base = OtherMapRegion + 32'h0000_2000;
        else cur.cfg.mmap_base = MapRegion;
      end
    endcase
    pic_hist = cur.mmap_hist && cur.cfg.mmap_enable && analysed;

    still_thr = ((longint'(cur_state.noise_floor) * cur.cfg.still_gain) >> 4) + cur.cfg.still_offset;
    motion_thr = ((longint'(cur_state.noise_floor) * cur.cfg.motion_gain) >> 4) +
        cur.cfg.motion_offset;
    cold_thr = ((longint'(cur_state.noise_floor) * cur.cfg.cold_gain) >> 4) + cur.cfg.cold_offset;

    // roi mask and bad rows
    roi_bytes = roi_row_bytes(cols);
    for (int r = 0; r < rows; r++) begin
      roi_bad_row[r]   = ($urandom % 6) == 0;
      hist_bad_row[r]  = ($urandom % 7) == 0;
      hist_bad_beat[r] = rand_range(0, pitch / 16 - 1);
      for (int b = 0; b < roi_bytes; b++) begin
        mem[cur.cfg.roi_base+AddrW'(r*roi_bytes+b)] = 8'($urandom);
      end
    end

    // the map region with old content, unless it holds the last map
    if (hist_mode != 3 || cur.cfg.mmap_base != cur.mmap_prev_base) begin
      for (int a = -16; a < int'(rows * pitch) + 16; a++) begin
        logic [7:0] old;
        old = 8'($urandom);
        mem[cur.cfg.mmap_base+AddrW'(a)] = old;
        expect_mem[cur.cfg.mmap_base+AddrW'(a)] = old;
      end
    end
    if (cur.mmap_hist) fill_history(hist_mode != 3);
    if (pic_hist) begin
      if (hist_mode == 3) pics_chained++;
      else if (cur.mmap_prev_base == cur.cfg.mmap_base) pics_in_place++;
      else pics_separate++;
      for (int r = 0; r < rows; r++) if (hist_bad_row[r]) bad_map_rows++;
    end else if (analysed) begin
      pics_cold++;
    end

    // pictures of still MBs only, none of them above any motion threshold
    if (index % 8 == 7) begin
      cur.cfg.still_offset = SadW'(rand_range(1000, 1500));
      cur.cfg.motion_offset = 16'hffff;
      cur.cfg.cold_offset = 16'hffff;
      still_thr = ((longint'(cur_state.noise_floor) * cur.cfg.still_gain) >> 4) +
          cur.cfg.still_offset;
      motion_thr = ((longint'(cur_state.noise_floor) * cur.cfg.motion_gain) >> 4) +
          cur.cfg.motion_offset;
      cold_thr = ((longint'(cur_state.noise_floor) * cur.cfg.cold_gain) >> 4) + cur.cfg.cold_offset;
    end
    for (int m = 0; m < total; m++) begin
      if (!cur.mmap_hist) old_level[m] = 0;
      sad[m] = (index % 8 == 7) ? SadW'($urandom % still_thr) : pick_sad(level, old_level[m]);
      best[m] = pick_best(sad[m]);
      quad[m] = pick_quad(sad[m], old_level[m]);
      filler[m] = ($urandom % 20) == 0;
      unanalysed[m] = ($urandom % 20) == 0;
      dec_still[m] = 1'b0;
      dec_moving[m] = 1'b0;
      dec_roi[m] = 1'b0;
    end

    highest_row = 0;
    last_x = -1;
    last_y = -1;
    last_moving = 1'b0;
    foreach (hist[b]) hist[b] = 0;
    sad_sum = 0;
    counted = 0;
    still_counted = 0;
    moving_roi = 0;
    wake_expected = 1'b0;
    wake_commit_cycle = 0;
    wake_seen = 0;
  endtask

  task automatic send_picture();
    int unsigned waited = 0;
    @(negedge clk);
    pic.valid = 1'b1;
    pic.pic   = cur;
    state_in  = cur_state;
    while (!pic.ready) begin
      @(negedge clk);
      if (++waited > WaitLimit) begin
        report("picture setup not accepted");
        break;
      end
    end
    @(negedge clk);
    pic.valid = 1'b0;
  endtask

  // the SAD of MB m offered from the next falling edge
  task automatic offer_sad(input int unsigned m);
    @(negedge clk);
    pa_sad_valid = 1'b1;
    pa_sad = sad[m];
    pa_quad_sad = quad[m];
    pa_rec = gv_mb_rec_t'({$urandom, $urandom, $urandom, $urandom});
    pa_rec.mb_x = MbXW'(m % cols);
    pa_rec.mb_y = MbYW'(m / cols);
    if (m / cols > highest_row) highest_row = m / cols;
  endtask

  // Every MB of an analysed picture is decided before it commits, a filler
  // too, as the search does in the encoder.
  task automatic decide(input int unsigned m);
    int unsigned waited;
    longint unsigned pulse_cycle;
    logic exp_still;
    logic exp_moving;
    logic exp_roi;
    if (!analysed) return;

    // a flush while the answer is pending drops it
    if (($urandom % 20) == 0) begin
      offer_sad(m);
      @(negedge clk);
      pa_sad_valid = 1'b0;
      repeat (rand_range(0, 5)) @(negedge clk);
      flush.flush = 1'b1;
      @(negedge clk);
      flush.flush = 1'b0;
      if (pa_ans_valid) report("answer valid in the cycle after a flush");
    end

    offer_sad(m);
    pulse_cycle = cycle;
    @(negedge clk);
    pa_sad_valid = 1'b0;
    waited = 0;
    forever begin
      pa_ans_ready = ($urandom % 4) != 0;
      if (pa_ans_valid && cycle - pulse_cycle < 3) report("answer earlier than 3 cycles");
      if (pa_ans_valid && pa_ans_ready) break;
      @(negedge clk);
      if (++waited > WaitLimit) begin
        report($sformatf("no answer for MB %0d", m));
        return;
      end
    end
    begin
      bit left_moving;
      longint unsigned quad_term;
      longint unsigned lt;
      left_moving = last_moving && (m % cols != 0) && (last_x == int'(m % cols) - 1) &&
          (last_y == int'(m / cols));
      quad_term = (longint'(quad[m]) * (left_moving ? 16 : 13)) >> 2;
      if (mb_hist(m)) begin
        lt = level_thr(old_level[m]);
        exp_moving = (longint'(sad[m]) > motion_thr && longint'(sad[m]) > lt) ||
            (quad_term > motion_thr && quad_term > lt);
        if ((longint'(sad[m]) > motion_thr && longint'(sad[m]) <= lt) ||
            (quad_term > motion_thr && quad_term <= lt))
          level_held++;
        if (longint'(sad[m]) == lt || quad_term == lt) level_threshold_hits++;
      end else begin
        exp_moving = longint'(sad[m]) > cold_thr || quad_term > cold_thr;
        if (exp_moving) level_cold_moving++;
      end
      exp_still = longint'(sad[m]) < still_thr && !exp_moving;
      if (quad_term > motion_thr && longint'(sad[m]) <= motion_thr) quad_moving++;
      if (left_moving) quad_full_scale++;
      last_x = int'(m % cols);
      last_y = int'(m / cols);
      last_moving = exp_moving;
    end
    exp_roi = expected_roi(m % cols, m / cols);
    if (longint'(sad[m]) == still_thr || longint'(sad[m]) == motion_thr ||
        longint'(sad[m]) == cold_thr)
      boundary_hits++;
    if ({pa_still, pa_moving, pa_roi} != {exp_still, exp_moving, exp_roi}) begin
      report($sformatf(
             "MB %0d sad %0d quad %0d level %0d history %0b thresholds %0d %0d %0d %0d: got %b%b%b expected %b%b%b",
             m,
             sad[m],
             quad[m],
             old_level[m],
             mb_hist(
                 m
             ),
             still_thr,
             motion_thr,
             cold_thr,
             level_thr(
                 old_level[m]
             ),
             pa_still,
             pa_moving,
             pa_roi,
             exp_still,
             exp_moving,
             exp_roi
             ));
    end
    dec_still[m] = pa_still;
    dec_moving[m] = pa_moving;
    dec_roi[m] = pa_roi;
    decisions++;
    @(negedge clk);
    pa_ans_ready = 1'b0;
  endtask

  // new level of a counted MB
  function automatic int unsigned new_level(input int unsigned m);
    int unsigned now;
    int unsigned lo;
    now = cur_level(sad[m]);
    lo  = old_level[m];
    if (!mb_hist(m)) begin
      if (dec_moving[m]) begin
        level_cold_zero++;
        return 0;
      end
      level_no_history++;
      return now;
    end
    if (now <= lo) begin
      level_fall++;
      return now;
    end
    if (16 * longint'(best[m]) < longint'(cur.cfg.explain) * sad[m]) begin
      level_explained++;
      return lo;
    end
    if (now <= lo + cur.cfg.level_step) begin
      level_full_rise++;
      return now;
    end
    level_step_rise++;
    return lo + cur.cfg.level_step;
  endfunction

  function automatic void expect_byte(input int unsigned m, input logic [7:0] value);
    expect_mem[cur.cfg.mmap_base+AddrW'((m/cols)*pitch_of(cols)+(m%cols))] = value;
  endfunction

  task automatic send_commit(input int unsigned m, input commit_kind_e kind);
    gv_commit_t c;
    repeat (rand_range(0, 2)) @(negedge clk);
    @(negedge clk);
    c = '0;
    c.rec = gv_mb_rec_t'({$urandom, $urandom, $urandom, $urandom});
    c.rec.mb_x = MbXW'(m % cols);
    c.rec.mb_y = MbYW'(m / cols);
    c.rec.mb_addr = MbAddrW'(m);
    c.rec.filler = filler[m];
    c.rec.unanalysed = unanalysed[m];
    c.kind = kind;
    c.mb_kind = ($urandom % 2) ? MB_P_SKIP : mb_kind_e'(rand_range(1, 4));
    if (kind == COMMIT_OK) begin
      c.rec.zero_sad = analysed ? sad[m] : SadW'($urandom);
      c.rec.best_sad = analysed ? best[m] : SadW'($urandom);
      c.rec.still = dec_still[m];
      c.rec.moving = dec_moving[m];
      c.rec.roi = dec_roi[m];
      if (analysed && !filler[m] && !unanalysed[m]) begin
        hist[(sad[m]>>6)>63?63 : (sad[m]>>6)]++;
        sad_sum += sad[m];
        counted++;
        if (dec_still[m]) still_counted++;
        if (dec_moving[m] && dec_roi[m]) begin
          moving_roi++;
          if (cur.cfg.wake_threshold != 0 && moving_roi == cur.cfg.wake_threshold) begin
            wake_expected = 1'b1;
            wake_commit_cycle = cycle;
          end
        end
        if (cur.cfg.mmap_enable) begin
          expect_byte(m, {5'(new_level(m)), c.mb_kind == MB_P_SKIP, dec_roi[m], dec_moving[m]});
        end
      end else if (analysed && cur.cfg.mmap_enable) begin
        filler_bytes++;
        if (!filler[m]) unanalysed_bytes++;
        expect_byte(m, {
                    5'(mb_hist(m) ? old_level[m] : 0),
                    c.mb_kind == MB_P_SKIP,
                    expected_roi(m % cols, m / cols),
                    1'b0
                    });
      end
    end
    commit.valid  = 1'b1;
    commit.commit = c;
    @(negedge clk);
    commit.valid = 1'b0;
  endtask

  // decisions lead commits by a few MBs, replays restart from the first uncommitted MB
  task automatic run_picture(input int unsigned close_at, input int unsigned reset_at);
    int unsigned next_dec = 0;
    int unsigned next_com = 0;
    int unsigned lag_max;
    lag_max = rand_range(1, 4);
    while (next_com < close_at) begin
      if (next_com == reset_at) return;
      if (next_dec < total && next_dec - next_com < lag_max && ($urandom % 2)) begin
        decide(next_dec);
        next_dec++;
      end else if (next_com < next_dec) begin
        if (($urandom % 25) == 0) begin
          for (int m = next_com; m < next_dec; m++) begin
            send_commit(m, ($urandom % 2) ? COMMIT_REPLAY_CAP : COMMIT_REPLAY_PCM);
          end
          @(negedge clk);
          flush.flush = 1'b1;
          @(negedge clk);
          flush.flush = 1'b0;
          next_dec = next_com;
        end else begin
          send_commit(next_com, COMMIT_OK);
          next_com++;
        end
      end
    end
    for (int m = next_com; m < next_dec; m++) begin
      send_commit(m, COMMIT_CLOSED);
    end

    // the rest of a closed picture carries its old level
    if (close_at < total && analysed && cur.cfg.mmap_enable && !empty_pic) begin
      walks++;
      for (int m = close_at; m < total; m++) begin
        walk_bytes++;
        expect_byte(m, {
                    5'(mb_hist(m) ? old_level[m] : 0),
                    cur.pic_type == PIC_P,
                    expected_roi(m % cols, m / cols),
                    1'b0
                    });
      end
    end
  endtask

  function automatic logic [SadW-1:0] model_floor();
    longint unsigned cum = 0;
    int unsigned edge_value = 64 * 64;
    if (counted == 0) begin
      frozen_floors++;
      return cur_state.noise_floor;
    end
    if (still_counted == counted) all_still_floors++;
    for (int b = 0; b < 64; b++) begin
      cum += hist[b];
      if (cum * 64 >= longint'(counted) * cur.cfg.floor_percentile) begin
        edge_value = (b + 1) * 64;
        break;
      end
    end
    if (edge_value > cur.cfg.floor_max) clamps++;
    return (edge_value < cur.cfg.floor_max) ? SadW'(edge_value) : cur.cfg.floor_max;
  endfunction

  task automatic check_region(input logic [AddrW-1:0] base, input string name);
    int unsigned pitch;
    pitch = pitch_of(cols);
    for (int a = -16; a < int'(rows * pitch) + 16; a++) begin
      logic [AddrW-1:0] addr;
      addr = base + AddrW'(a);
      if (mem[addr] !== expect_mem[addr]) begin
        report($sformatf(
               "%s byte %0d (row %0d col %0d): %h expected %h",
               name,
               a,
               a / int'(pitch),
               a % int'(pitch),
               mem[addr],
               expect_mem[addr]
               ));
      end
    end
  endtask

  task automatic finish_picture();
    int unsigned waited = 0;
    gv_stream_state_t expected;
    repeat (rand_range(0, 3)) @(negedge clk);
    walking   = 1'b1;
    pic_end   = 1'b1;
    pic_empty = empty_pic;
    end_cycle = cycle;
    @(negedge clk);
    pic_end   = 1'b0;
    pic_empty = 1'b0;
    while (!state_out_valid) begin
      @(negedge clk);
      if (++waited > WaitLimit) begin
        report("no end of picture results");
        return;
      end
    end
    walking = 1'b0;
    begin
      int kind;
      kind = !analysed ? 0 : (closed_early && cur.cfg.mmap_enable && !empty_pic) ? 2 : 1;
      if (cycle - end_cycle < end_latency_min[kind]) end_latency_min[kind] = cycle - end_cycle;
      if (cycle - end_cycle > end_latency_max[kind]) end_latency_max[kind] = cycle - end_cycle;
    end
    repeat (rand_range(
        0, 3
    )) begin
      @(negedge clk);
      if (!state_out_valid) report("state_out_valid fell before the handshake");
    end
    expected = cur_state;
    if (analysed) begin
      expected.noise_floor  = model_floor();
      expected.prev_sad_sum = 32'(sad_sum);
    end else if (cur.pic_type == PIC_IDR) begin
      expected.noise_floor = cur.cfg.floor_max;
      if (resized) resized_floors++;
      else first_floors++;
    end
    if (state_out != expected) begin
      report($sformatf(
             "picture state: floor %0d sum %0d, expected floor %0d sum %0d",
             state_out.noise_floor,
             state_out.prev_sad_sum,
             expected.noise_floor,
             expected.prev_sad_sum
             ));
    end
    if (moving_count != MbAddrW'(moving_roi)) begin
      report($sformatf("moving count %0d expected %0d", moving_count, moving_roi));
    end
    if (pic_wake != wake_expected) report("pic_wake differs");
    if (wake_expected) wakes_expected++;
    if (wake_seen != (wake_expected ? 1 : 0)) report($sformatf("%0d wake pulses", wake_seen));
    if (wake_expected && wake_seen == 1 && wake_cycle != wake_commit_cycle + 3) begin
      report($sformatf("wake %0d cycles after the commit", wake_cycle - wake_commit_cycle));
    end
    if (wake_expected && wake_stream != cur.stream) report("wake stream");
    state_out_ready = 1'b1;
    @(negedge clk);
    state_out_ready = 1'b0;
    stream_state[cur.stream] = state_out;

    // motion map once every beat is written, and the history buffer untouched
    waited = 0;
    while (!idle || wr_queue.size() != 0) begin
      @(negedge clk);
      if (++waited > WaitLimit) begin
        report("motion map not drained");
        break;
      end
    end
    check_region(cur.cfg.mmap_base, "map");
    if (cur.mmap_hist && cur.mmap_prev_base != cur.cfg.mmap_base) begin
      check_region(cur.mmap_prev_base, "history map");
    end
    last_map_valid = analysed && cur.cfg.mmap_enable && !empty_pic;
    last_map_base = cur.cfg.mmap_base;
    last_cols = cols;
    last_rows = rows;
  endtask

  task automatic reset_dut(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned level;
    int unsigned close_at;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_pre: seed %0d", seed);
    idle_inputs();
    foreach (stream_state[s]) stream_state[s] = '0;
    rd_latency_max = rand_range(2, 60);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int p = 0; p < NumPictures; p++) begin
      // two illumination steps in a row, then dark again
      case (p % 8)
        4: level = 2500;
        5: level = 6000;
        default: level = rand_range(20, 400);
      endcase
      setup_picture(p, level, (p % 8 == 4) || (p % 8 == 5));
      // early closes, one of them before the first commit
      case ($urandom % 6)
        0: close_at = (level < 1000) ? rand_range(1, total - 1) : total;
        1: close_at = (level < 1000 && p % 3 == 0) ? 0 : total;
        default: close_at = total;
      endcase
      if (p % 10 == 3) close_at = rand_range(0, total - 1);
      if (p % 10 == 6 && level < 1000 && empty_pics == 0) close_at = 0;
      closed_early = (close_at < total);
      empty_pic    = (close_at == 0) && ($urandom % 2 == 0 || empty_pics == 0);
      if (empty_pic) empty_pics++;
      slow_writes = ($urandom % 2);
      send_picture();

      if (p == ResetPicture) begin
        run_picture(close_at, rand_range(1, total - 1));
        reset_dut(rand_range(1, 4));
        #1;
        if (!pic.ready) report("picture setup refused in the first cycle after reset");
        if (state_out_valid || pa_ans_valid || wake) report("outputs active after reset");
        foreach (expect_mem[a]) expect_mem[a] = mem_read(a);
        last_map_valid = 1'b0;
        continue;
      end

      run_picture(close_at, total + 1);
      finish_picture();
    end

    repeat (20) @(negedge clk);
    $display("tb_pre: %0d decisions, %0d on a picture threshold, %0d on a level threshold",
             decisions, boundary_hits, level_threshold_hits);
    $display("tb_pre: %0d map beats, %0d map rows read, %0d of them bad", map_beats, hist_reads,
             bad_map_rows);
    $display("tb_pre: results %0d to %0d cycles after pic_end when not analysed, %0d to %0d %s",
             end_latency_min[0], end_latency_max[0], end_latency_min[1], end_latency_max[1],
             "when analysed");
    $display("tb_pre: results up to %0d cycles after pic_end after an early close",
             end_latency_max[2]);
    $display("tb_pre: %0d floors clamped, %0d kept, %0d wake events", clamps, frozen_floors,
             wakes_expected);
    $display("tb_pre: %0d floors after pictures of still MBs only, %0d from floor_max",
             all_still_floors, first_floors);
    $display("tb_pre: %0d IDR pictures with a reference of another geometry", resized_floors);
    $display("tb_pre: %0d MBs moving by their quadrant only, %0d decided at the full scale",
             quad_moving, quad_full_scale);
    $display("tb_pre: history in place %0d, separate %0d, chained %0d, cold pictures %0d",
             pics_in_place, pics_separate, pics_chained, pics_cold);
    $display("tb_pre: %0d MBs held below their level threshold, %0d moving without history",
             level_held, level_cold_moving);
    $display("tb_pre: levels fell %0d, explained %0d, rose in full %0d, by the step %0d, cold %0d",
             level_fall, level_explained, level_full_rise, level_step_rise, level_no_history);
    $display("tb_pre: %0d levels of moving MBs without history set to 0", level_cold_zero);
    $display("tb_pre: %0d filler bytes (%0d of unanalysed MBs), %0d walks of %0d bytes",
             filler_bytes, unanalysed_bytes, walks, walk_bytes);
    if (first_floors == 0) report("no IDR picture without a reference");
    if (resized_floors == 0) report("no IDR picture after a change of geometry");
    if (quad_moving == 0 || quad_full_scale == 0) report("quadrant rule not exercised");
    if (pics_in_place == 0 || pics_separate == 0 || pics_chained == 0 || pics_cold == 0)
      report("history cases not exercised");
    if (level_held == 0 || level_fall == 0 || level_explained == 0 || level_step_rise == 0 ||
        level_full_rise == 0 || level_no_history == 0 || level_cold_zero == 0)
      report("level rule not exercised");
    if (bad_map_rows == 0 || filler_bytes == 0 || unanalysed_bytes == 0 || walks == 0 ||
        empty_pics == 0) begin
      report("map cases not exercised");
    end
    errors += gv_chk_pkg::failures;
    gv_tb_pkg::end_run(errors);
  end

  initial begin
    wait (cycle > WatchdogCycles);
    $display("ERROR: watchdog after %0d cycles", cycle);
    gv_tb_pkg::end_run(errors + gv_chk_pkg::failures + 1);
  end

endmodule
