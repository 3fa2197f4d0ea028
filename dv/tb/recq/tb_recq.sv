module tb_recq;
  import gv_pkg::*;
  import gv_dbf_pkg::*;

  localparam longint unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned StallLimit = 20_000;
  localparam int unsigned RowWriteLimit = 3;
  localparam logic [AddrW-1:0] MemBase = 32'h0020_0000;
  localparam int unsigned WindowOutstanding = 6;
  localparam int unsigned ThroughputLatency = 150;
  localparam int unsigned FilterCycles = 260;
  localparam int unsigned WindowLimit = 20_000;
  // picture kinds of add_typed_picture: P, skip-only and IDR
  localparam int FillKinds[3] = '{1, 0, 5};

  typedef logic [23:0][15:0][7:0] mb_pix_t;

  typedef struct {
    int pic;
    int addr;
    int x;
    int y;
    logic [EpochW-1:0] epoch;
    gv_dbf_mb_t rec;
    mb_pix_t rows;
    bit ended;
    longint unsigned ready_cycle;
  } mb_t;

  typedef struct {
    bit fill;
    int index;
    int pic;
    int x;
    int y;
  } dbf_entry_t;

  typedef struct {
    int cols;
    int rows;
    pic_type_e pic_type;
    logic [QpW-1:0] qp;
    logic [AddrW-1:0] ref_base;
    int stride;
    bit blank;
  } picture_t;

  // a read of the window stand-in, one entry per beat
  typedef struct {
    logic [AddrW-1:0] addr;
    logic [RdTagW-1:0] tag;
    bit last;
    bit maybe_bad;
  } win_beat_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed = 1;
  int unsigned failures = 0;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;

  always #1 clk = ~clk;

  // design: the queue and the row buffer it writes
  gv_flush_if flush_if ();
  gv_commit_if commit_if ();
  gv_dbf_in_if dbf_if ();
  gv_rowbuf_rd_if row_rd[2] ();
  gv_rd_if win_if ();
  gv_rd_if rd[NumRdClients] ();
  gv_axi_rd_if axi ();
  gv_err_if err ();

  logic run_start;
  gv_pic_t run_pic;
  logic mb_ready;
  logic mb_begin;
  logic [MbAddrW-1:0] mb_begin_addr;
  logic [EpochW-1:0] mb_begin_epoch;
  logic blk_valid;
  logic [1:0] blk_plane;
  logic [3:0] blk_pos;
  logic [15:0][7:0] blk_pix;
  logic mb_end;
  gv_dbf_mb_t mb_dbf;
  logic row_wr_valid;
  logic [MbXW-1:0] row_wr_mb_x;
  logic [MbYW-1:0] row_wr_mb_y;
  logic [15:0][7:0] row_wr_luma;
  logic [15:0][7:0] row_wr_chroma;
  logic close_fill;
  logic fill_blank;
  logic recq_idle;
  logic rdma_idle;

  gv_recq u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .run_start     (run_start),
      .run_pic       (run_pic),
      .flush         (flush_if),
      .commit        (commit_if),
      .mb_ready      (mb_ready),
      .mb_begin      (mb_begin),
      .mb_begin_addr (mb_begin_addr),
      .mb_begin_epoch(mb_begin_epoch),
      .blk_valid     (blk_valid),
      .blk_plane     (blk_plane),
      .blk_pos       (blk_pos),
      .blk_pix       (blk_pix),
      .mb_end        (mb_end),
      .mb_dbf        (mb_dbf),
      .row_wr_valid  (row_wr_valid),
      .row_wr_mb_x   (row_wr_mb_x),
      .row_wr_mb_y   (row_wr_mb_y),
      .row_wr_luma   (row_wr_luma),
      .row_wr_chroma (row_wr_chroma),
      .close_fill    (close_fill),
      .fill_blank    (fill_blank),
      .win_rd        (win_if),
      .ref_rd        (rd[RD_CLIENT_REF]),
      .dbf           (dbf_if),
      .idle          (recq_idle)
  );

  // the reference client of the read DMA and the behavioural memory behind it
  for (genvar c = 0; c < NumRdClients; c++) begin : g_quiet
    if (c != RD_CLIENT_REF) begin : g_client
      assign rd[c].req_valid = 1'b0;
      assign rd[c].req = '0;
      assign rd[c].flush = 1'b0;
    end
  end

  gv_rdma u_rdma (
      .clk    (clk),
      .rst_n  (rst_n),
      .src_rd (rd[RD_CLIENT_SRC]),
      .ref_rd (rd[RD_CLIENT_REF]),
      .roi_rd (rd[RD_CLIENT_ROI]),
      .hist_rd(rd[RD_CLIENT_MMAP]),
      .axi    (axi),
      .err    (err),
      .idle   (rdma_idle)
  );

  gv_axi_rd_mem u_rd_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (axi)
  );

  gv_rowbuf u_rowbuf (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_valid (row_wr_valid),
      .wr_mb_x  (row_wr_mb_x),
      .wr_mb_y  (row_wr_mb_y),
      .wr_luma  (row_wr_luma),
      .wr_chroma(row_wr_chroma),
      .rd_intra (row_rd[0]),
      .rd_s3    (row_rd[1])
  );

  // plain copies of the row buffer ports, indexable by a variable
  logic rd_req_valid[2];
  logic [MbXW-1:0] rd_req_mb_x[2];
  logic [MbYW-1:0] rd_req_mb_y[2];
  logic rd_req_word[2];
  logic [AxiDataW-1:0] rd_rsp_row[2];

  for (genvar port = 0; port < 2; port++) begin : g_row_port
    assign row_rd[port].req_valid = rd_req_valid[port];
    assign row_rd[port].req_mb_x = rd_req_mb_x[port];
    assign row_rd[port].req_mb_y = rd_req_mb_y[port];
    assign row_rd[port].req_word = rd_req_word[port];
    assign rd_rsp_row[port] = row_rd[port].rsp_row;
  end

  function automatic void fail(input string message);
    failures++;
    $display("ERROR %0t: %s", $time, message);
  endfunction

  // model state
  picture_t pics[$];
  mb_t mbs[$];
  int coded[$];
  dbf_entry_t expected_dbf[$];
  int expected_rows[$];
  logic [1:0][MaxMbCols-1:0][1:0][AxiDataW-1:0] row_model;
  logic [1:0][MaxMbCols-1:0] row_model_valid = '0;
  logic [EpochW-1:0] epoch = '0;
  int job = 0;

  // S3 side
  int s3_pic;
  int s3_next;
  bit s3_active;
  int s3_index;
  int s3_order[$];
  int s3_sent;
  bit s3_stale;
  int early_percent = 5;
  int gap_percent = 30;

  // picture of the commits, for the fill
  int last_pic = -1;
  int last_addr = -1;

  // reference memory and its failing beats
  logic [AddrW-1:0] next_free = MemBase;
  logic [AddrW-1:0] error_beats[$];

  // S3 starts no MB after this one, for a close at a chosen place
  localparam int NoLimit = 1 << 30;
  int s3_limit = NoLimit;

  // writer side
  int commit_wait;
  int replay_percent = 0;
  bit flush_pending;
  int flush_delay;
  int committed = 0;

  // filter side
  int dbf_state;
  int dbf_row;
  int dbf_wait;
  bit pix_pending;
  int pix_pending_row;
  int dbf_taken = 0;
  int fill_taken = 0;
  bit dbf_slow = 1'b0;

  // row buffer reads, and the newest row write of the current picture
  bit rd_pending[2];
  logic [AxiDataW-1:0] rd_expected[2];
  int unsigned row_reads = 0;
  int unsigned pending_reads = 0;
  int row_pic = -1;
  int row_addr;
  int row_cols = 1;

  // window stand-in on the port that the queue passes through
  bit win_active = 1'b1;
  bit win_flushing = 1'b0;
  bit win_checking = 1'b0;
  int win_requests = 0;
  int unsigned win_tag = 0;
  win_beat_t win_expected[$];
  int unsigned win_beats_checked = 0;

  // filler counts and timing
  int unsigned copy_fills = 0;
  int unsigned copy_fill_bad = 0;
  int unsigned starts_with_traffic = 0;
  int unsigned starts_in_flush = 0;
  int unsigned takes_waiting = 0;
  int unsigned requests_held = 0;
  longint unsigned fill_first_cycle = 0;
  longint unsigned fill_last_cycle = 0;
  int unsigned fill_run = 0;
  int filter_fixed = -1;

  // commands from the test steps
  bit cmd_close = 1'b0;
  bit cmd_release = 1'b0;
  bit s3_run = 1'b1;
  bit closing = 1'b0;
  bit flush_now = 1'b0;
  bit cmd_restart = 1'b0;

  function automatic mb_pix_t random_pixels();
    mb_pix_t value;
    for (int r = 0; r < 24; r++) value[r] = {$urandom, $urandom, $urandom, $urandom};
    return value;
  endfunction

  function automatic logic [15:0][7:0] block_pixels(input mb_pix_t rows, input int block);
    logic [15:0][7:0] value;
    for (int j = 0; j < 4; j++) begin
      for (int c = 0; c < 4; c++) begin
        if (block < 16) begin
          value[4*j+c] = rows[4*(block/4)+j][4*(block%4)+c];
        end else begin
          automatic int p = (block - 16) % 4;
          automatic int cr = (block - 16) / 4;
          automatic int cx = 4 * (p % 2) + c;
          automatic int cy = 4 * (p / 2) + j;
          value[4*j+c] = rows[16+cy][2*cx+cr];
        end
      end
    end
    return value;
  endfunction

  function automatic int new_mb(input int p, input int addr);
    mb_t mb;
    mb.pic = p;
    mb.addr = addr;
    mb.x = addr % pics[p].cols;
    mb.y = addr / pics[p].cols;
    mb.epoch = epoch;
    mb.rows = random_pixels();
    mb.rec = '0;
    mb.rec.mb_x = MbXW'(mb.x);
    mb.rec.mb_y = MbYW'(mb.y);
    mb.rec.left_avail = mb.x != 0;
    mb.rec.top_avail = mb.y != 0;
    mb.rec.intra = 1'($urandom);
    mb.rec.pcm = mb.rec.intra && ($urandom_range(0, 7) == 0);
    mb.rec.qp = mb.rec.pcm ? '0 : QpW'($urandom_range(0, 51));
    mb.rec.nz = 16'($urandom);
    mb.rec.mv_x = MvW'($urandom);
    mb.rec.mv_y = MvW'($urandom);
    mb.ended = 1'b0;
    mb.ready_cycle = 0;
    mbs.push_back(mb);
    return mbs.size() - 1;
  endfunction

  function automatic gv_pic_t make_run_pic(input int p);
    gv_pic_t value = '0;
    value.mb_cols = MbXW'(pics[p].cols);
    value.mb_rows = MbRowsW'(pics[p].rows);
    value.job_id = JobIdW'(job);
    value.pic_type = pics[p].pic_type;
    value.qp = pics[p].qp;
    value.ref_base = pics[p].ref_base;
    value.recon_stride = StrideW'(pics[p].stride);
    return value;
  endfunction

  // a picture of the given type, or of a random one, with a reference of
  // random beats that also fill the stride padding
  task automatic add_typed_picture(input int cols, input int rows, input int kind);
    picture_t pic;
    int unsigned bytes;
    pic.cols = cols;
    pic.rows = rows;
    if (kind < 0) kind = $urandom_range(0, 9);
    pic.pic_type = (kind == 0) ? PIC_P_SKIP : (kind < 5) ? PIC_P : PIC_IDR;
    pic.qp = QpW'($urandom_range(0, 51));
    pic.stride = 16 * (cols + $urandom_range(0, 3));
    pic.blank = 1'b0;
    pic.ref_base = next_free + 16 * $urandom_range(0, 255);
    bytes = pic.stride * 24 * rows;
    for (int unsigned offset = 0; offset < bytes; offset += BeatBytes) begin
      u_rd_mem.u_mem.write_beat_data(pic.ref_base + offset, {$urandom, $urandom, $urandom, $urandom
                                     }, '1);
    end
    next_free = (pic.ref_base + bytes + 32'h1fff) & ~32'hfff;
    pics.push_back(pic);
  endtask

  task automatic add_picture(input int cols, input int rows);
    add_typed_picture(cols, rows, -1);
  endtask

  // a failing beat in the luma and one in the chroma of MB (x, y) of picture p
  task automatic add_error_beats(input int p, input int x, input int y);
    logic [AddrW-1:0] luma;
    logic [AddrW-1:0] chroma;
    luma   = reference_addr(p, x, y, $urandom_range(0, 15));
    chroma = reference_addr(p, x, y, 16 + $urandom_range(0, 7));
    error_beats.push_back(luma);
    error_beats.push_back(chroma);
    u_rd_mem.u_mem.add_error(1'b0, luma, luma + BeatBytes - 1, AXI_RESP_SLVERR, 1'b1);
    u_rd_mem.u_mem.add_error(1'b0, chroma, chroma + BeatBytes - 1, AXI_RESP_DECERR, 1'b1);
  endtask

  // row r of the co-located reference MB: luma rows 0 to 15, then the
  // interleaved chroma rows below the luma plane
  function automatic logic [AddrW-1:0] reference_addr(input int p, input int x, input int y,
                                                      input int r);
    int stride = pics[p].stride;
    if (r < 16) return pics[p].ref_base + (16 * y + r) * stride + 16 * x;
    return pics[p].ref_base + 16 * pics[p].rows * stride + (8 * y + r - 16) * stride + 16 * x;
  endfunction

  function automatic bit error_beat(input logic [AddrW-1:0] addr);
    foreach (error_beats[i]) if (error_beats[i] == addr) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [AxiDataW-1:0] memory_beat(input logic [AddrW-1:0] addr);
    return error_beat(addr) ? u_rd_mem.u_mem.error_beat() : u_rd_mem.u_mem.read_beat_data(addr);
  endfunction

  function automatic bit copy_picture(input int p);
    return pics[p].pic_type != PIC_IDR && !pics[p].blank;
  endfunction

  // fillers from the MB after the last committed one to the end of its picture
  function automatic void expect_fill(input int p);
    int first = (last_pic == p) ? last_addr + 1 : 0;
    for (int a = first; a < pics[p].cols * pics[p].rows; a++) begin
      dbf_entry_t entry;
      entry.fill = 1'b1;
      entry.index = -1;
      entry.pic = p;
      entry.x = a % pics[p].cols;
      entry.y = a / pics[p].cols;
      expected_dbf.push_back(entry);
    end
  endfunction

  // a flush drops what is not committed, and an MB committed before its end
  task automatic flush_model();
    while (coded.size() != 0) void'(coded.pop_back());
    if (s3_active && !mbs[s3_index].ended && expected_dbf.size() != 0 &&
        !expected_dbf[$].fill && expected_dbf[$].index == s3_index) begin
      void'(expected_dbf.pop_back());
      void'(expected_rows.pop_back());
      last_addr = mbs[s3_index].addr - 1;
      committed--;
    end
    s3_active = 1'b0;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      mb_begin <= 1'b0;
      blk_valid <= 1'b0;
      mb_end <= 1'b0;
      commit_if.valid <= 1'b0;
      flush_if.flush <= 1'b0;
      run_start <= 1'b0;
      close_fill <= 1'b0;
      dbf_if.ready <= 1'b0;
      dbf_if.pix_re <= 1'b0;
      rd_req_valid[0] <= 1'b0;
      rd_req_valid[1] <= 1'b0;
      s3_active = 1'b0;
      coded.delete();
      expected_dbf.delete();
      expected_rows.delete();
      dbf_state = 0;
      pix_pending = 1'b0;
      rd_pending[0] = 1'b0;
      rd_pending[1] = 1'b0;
      flush_pending = 1'b0;
      last_pic = -1;
      row_pic = -1;
      if (cmd_release) begin
        // a new picture and its first MB in the first cycle out of reset
        cmd_release = 1'b0;
        rst_n <= 1'b1;
        job++;
        s3_pic  = pics.size() - 1;
        s3_next = 0;
        run_start <= 1'b1;
        run_pic   <= make_run_pic(s3_pic);
        begin_mb();
      end
    end else begin
      check_filter();
      check_row_reads();
      check_rows();
      run_start <= 1'b0;
      close_fill <= 1'b0;
      flush_if.flush <= 1'b0;
      commit_if.valid <= 1'b0;
      flush_now = 1'b0;
      drive_writer();
      drive_s3();
      drive_filter();
      drive_row_reads();
    end
  end

  // S3: one MB at a time, its blocks in random order with gaps
  task automatic begin_mb();
    s3_index = new_mb(s3_pic, s3_next);
    s3_next++;
    s3_active = 1'b1;
    s3_order.delete();
    for (int b = 0; b < 24; b++) s3_order.push_back(b);
    s3_order.shuffle();
    s3_sent = 0;
    coded.push_back(s3_index);
    mb_begin <= 1'b1;
    mb_begin_addr <= MbAddrW'(mbs[s3_index].addr);
    mb_begin_epoch <= epoch;
    send_block();
  endtask

  task automatic send_block();
    blk_valid <= 1'b0;
    mb_end <= 1'b0;
    if (s3_order.size() != 0 && $urandom_range(0, 99) >= gap_percent) begin
      automatic int block = s3_order.pop_front();
      blk_valid <= 1'b1;
      blk_plane <= (block < 16) ? 2'd0 : 2'(1 + (block - 16) / 4);
      blk_pos   <= (block < 16) ? 4'(block) : 4'((block - 16) % 4);
      blk_pix   <= block_pixels(mbs[s3_index].rows, block);
      s3_sent++;
    end
    if (s3_order.size() == 0 && $urandom_range(0, 1) == 0) begin
      mb_end <= 1'b1;
      mb_dbf <= mbs[s3_index].rec;
      mbs[s3_index].ended = 1'b1;
      if (mbs[s3_index].ready_cycle != 0) mbs[s3_index].ready_cycle = cycle;
      s3_active = 1'b0;
    end
  endtask

  task automatic drive_s3();
    mb_begin <= 1'b0;
    if (s3_stale && !flush_now && mb_ready) begin
      // a record of an old epoch, which the queue must drop
      s3_stale = 1'b0;
      mb_begin <= 1'b1;
      mb_begin_addr <= MbAddrW'(s3_next);
      mb_begin_epoch <= epoch - 1'b1;
      blk_valid <= 1'b1;
      mb_end <= 1'b1;
    end else if (s3_active) begin
      send_block();
    end else begin
      blk_valid <= 1'b0;
      mb_end <= 1'b0;
      // S3 sees the flush before it starts its next MB
      if (!flush_pending && !flush_now && mb_ready && $urandom_range(0, 99) < 60) begin
        if (s3_next == pics[s3_pic].cols * pics[s3_pic].rows) begin
          // the next picture starts only after the fill of a closed one
          if (s3_pic + 1 < pics.size() && !closing) begin
            s3_pic++;
            s3_next = 0;
            job++;
            run_start <= 1'b1;
            run_pic   <= make_run_pic(s3_pic);
          end
        end else if (s3_run && s3_next <= s3_limit) begin
          begin_mb();
        end
      end
    end
  endtask

  // writer: commits in order, sometimes before the end of the MB, sometimes
  // a replay followed by a flush
  task automatic drive_writer();
    if (flush_pending) begin
      if (flush_delay > 0) begin
        flush_delay--;
      end else begin
        flush_pending = 1'b0;
        epoch = epoch + 1'b1;
        flush_if.flush <= 1'b1;
        flush_if.epoch <= epoch;
        flush_now = 1'b1;
        flush_model();
        if (cmd_close) begin
          cmd_close = 1'b0;
          close_picture();
        end else begin
          // the replay restarts at the oldest MB not committed
          s3_next = (last_pic == s3_pic) ? last_addr + 1 : 0;
          run_start <= 1'b1;
          run_pic   <= make_run_pic(s3_pic);
          s3_stale = $urandom_range(0, 3) == 0;
        end
      end
      return;
    end
    // a run start from the oldest MB not committed, as after a replay
    if (cmd_restart) begin
      cmd_restart   = 1'b0;
      flush_pending = 1'b1;
      flush_delay   = 0;
      return;
    end
    if (cmd_close) begin
      flush_pending = 1'b1;
      flush_delay   = $urandom_range(0, 3);
      return;
    end
    if (commit_wait > 0) begin
      commit_wait--;
      return;
    end
    if (coded.size() == 0) return;
    if (!mbs[coded[0]].ended && !(s3_sent > 0 && $urandom_range(0, 99) < early_percent)) return;
    commit_if.valid <= 1'b1;
    commit_if.commit <= '0;
    commit_if.commit.rec.mb_addr <= MbAddrW'(mbs[coded[0]].addr);
    commit_if.commit.rec.mb_x <= MbXW'(mbs[coded[0]].x);
    commit_if.commit.rec.mb_y <= MbYW'(mbs[coded[0]].y);
    commit_if.commit.rec.epoch <= mbs[coded[0]].epoch;
    commit_wait = $urandom_range(0, 40);
    if ($urandom_range(0, 99) < replay_percent) begin
      commit_if.commit.kind <= COMMIT_REPLAY_CAP;
      flush_pending = 1'b1;
      flush_delay   = $urandom_range(1, 5);
    end else begin
      automatic int index = coded.pop_front();
      automatic dbf_entry_t entry;
      commit_if.commit.kind <= COMMIT_OK;
      entry.fill  = 1'b0;
      entry.index = index;
      expected_dbf.push_back(entry);
      expected_rows.push_back(index);
      mbs[index].ready_cycle = mbs[index].ended ? cycle : 1;
      last_pic = mbs[index].pic;
      last_addr = mbs[index].addr;
      committed++;
      last_progress = cycle;
    end
  endtask

  // an early close: commits of fillers the queue never held, then the fill
  task automatic close_picture();
    fork
      begin
        automatic int p = s3_pic;
        automatic int first = (last_pic == p) ? last_addr + 1 : 0;
        @(posedge clk);
        for (int a = first; a < pics[p].cols * pics[p].rows && a < first + 3; a++) begin
          commit_if.valid <= 1'b1;
          commit_if.commit <= '0;
          commit_if.commit.kind <= COMMIT_OK;
          commit_if.commit.rec.mb_addr <= MbAddrW'(a);
          commit_if.commit.rec.epoch <= epoch;
          @(posedge clk);
        end
        commit_if.valid <= 1'b0;
        close_fill <= 1'b1;
        fill_blank <= pics[p].blank;
        expect_fill(p);
        @(posedge clk);
        close_fill <= 1'b0;
        fill_blank <= 1'b0;
        closing = 1'b0;
      end
    join_none
    closing = 1'b1;
    s3_next = pics[s3_pic].cols * pics[s3_pic].rows;
  endtask

  // row buffer writes in commit order, soon after the commit
  task automatic check_rows();
    if (!row_wr_valid) return;
    if (expected_rows.size() == 0) begin
      fail("row write without a committed MB");
      return;
    end
    begin
      automatic mb_t mb = mbs[expected_rows.pop_front()];
      automatic logic [AxiDataW-1:0] luma = mb.rows[15];
      automatic logic [AxiDataW-1:0] chroma = mb.rows[23];
      if (row_wr_mb_x != MbXW'(mb.x) || row_wr_mb_y != MbYW'(mb.y)) begin
        fail($sformatf(
             "row write of MB (%0d, %0d), expected (%0d, %0d)", row_wr_mb_x, row_wr_mb_y, mb.x, mb.y
             ));
      end
      if (row_wr_luma !== luma || row_wr_chroma !== chroma) begin
        fail($sformatf("row write of MB (%0d, %0d): wrong samples", mb.x, mb.y));
      end
      if (cycle - mb.ready_cycle > RowWriteLimit + 1) begin
        fail($sformatf(
             "row write of MB (%0d, %0d) %0d cycles after its commit",
             mb.x,
             mb.y,
             cycle - mb.ready_cycle
             ));
      end
      row_model[mb.y%2][mb.x] = {chroma, luma};
      row_model_valid[mb.y%2][mb.x] = 1'b1;
      row_pic = mb.pic;
      row_addr = mb.addr;
      row_cols = pics[mb.pic].cols;
    end
  endtask

  // a read for MB (x, y) returns MB (x, y - 1) from its write until the write
  // of the MB after (x, y), the last one that reads it as a neighbour
  function automatic bit row_readable(input int x, input int y);
    int addr = y * row_cols + x;
    return row_pic >= 0 && y >= 1 && x < row_cols && addr - row_cols <= row_addr &&
        row_addr <= addr;
  endfunction

  // row buffer reads of the MB row above, on both ports
  task automatic check_row_reads();
    for (int port = 0; port < 2; port++) begin
      if (rd_pending[port] && rd_rsp_row[port] !== rd_expected[port]) begin
        fail($sformatf(
             "row buffer port %0d: %032h, expected %032h", port, rd_rsp_row[port], rd_expected[port]
             ));
      end
      rd_pending[port] = 1'b0;
      if (rd_req_valid[port]) begin
        automatic int parity = 1 - rd_req_mb_y[port] % 2;
        automatic int x = rd_req_mb_x[port];
        if (row_model_valid[parity][x] && row_readable(x, rd_req_mb_y[port])) begin
          rd_pending[port]  = 1'b1;
          rd_expected[port] = row_model[parity][x][rd_req_word[port]];
          row_reads++;
          if (rd_req_mb_y[port] * row_cols + x - row_cols == row_addr) pending_reads++;
        end
      end
    end
  endtask

  // reads of the MBs from the newest row write to one MB row after it, each
  // issued only when the rule above allows it
  task automatic drive_row_reads();
    for (int port = 0; port < 2; port++) begin
      automatic int addr = row_addr + $urandom_range(0, row_cols);
      automatic int x = addr % row_cols;
      automatic int y = addr / row_cols;
      rd_req_valid[port] <= (row_pic >= 0) && row_readable(x, y) && ($urandom_range(0, 1) == 1);
      rd_req_mb_x[port]  <= MbXW'(x);
      rd_req_mb_y[port]  <= MbYW'(y);
      rd_req_word[port]  <= 1'($urandom);
    end
  endtask

  // filter stub: waits, reads rows 0 to 23 in order, and takes the record
  // in the cycle in which row 23 is sampled
  task automatic check_filter();
    if (pix_pending) begin
      automatic dbf_entry_t entry = expected_dbf[0];
      automatic logic [AxiDataW-1:0] expected;
      if (!entry.fill) begin
        expected = mbs[entry.index].rows[pix_pending_row];
      end else if (copy_picture(entry.pic)) begin
        expected = memory_beat(reference_addr(entry.pic, entry.x, entry.y, pix_pending_row));
      end else begin
        expected = {AxiStrbW{8'd128}};
      end
      if (dbf_if.pix_data !== expected) begin
        fail($sformatf(
             "filter row %0d of MB (%0d, %0d) is %032h, expected %032h",
             pix_pending_row,
             dbf_if.rec.mb_x,
             dbf_if.rec.mb_y,
             dbf_if.pix_data,
             expected
             ));
      end
      pix_pending = 1'b0;
    end
    if (dbf_if.valid && dbf_if.ready) begin
      automatic dbf_entry_t entry;
      automatic gv_dbf_mb_t expected = '0;
      if (expected_dbf.size() == 0) begin
        fail("record to the filter that was never committed");
        return;
      end
      entry = expected_dbf.pop_front();
      if (entry.fill) begin
        // P_Skip with a zero vector in a P picture, I16x16 without residual in
        // an IDR picture, both at the picture's setup QP
        expected.mb_x = MbXW'(entry.x);
        expected.mb_y = MbYW'(entry.y);
        expected.left_avail = entry.x != 0;
        expected.top_avail = entry.y != 0;
        expected.intra = !copy_picture(entry.pic);
        expected.qp = pics[entry.pic].qp;
        fill_taken++;
        if (copy_picture(entry.pic)) begin
          copy_fills++;
          for (int r = 0; r < 24; r++) begin
            copy_fill_bad += error_beat(reference_addr(entry.pic, entry.x, entry.y, r));
          end
        end
        if (fill_run == 0) fill_first_cycle = cycle;
        fill_last_cycle = cycle;
        fill_run++;
      end else begin
        expected = mbs[entry.index].rec;
      end
      if (dbf_if.rec !== expected) begin
        fail($sformatf(
             "record (%0d, %0d) intra %0d qp %0d to the filter, expected (%0d, %0d) intra %0d qp %0d%s",
             dbf_if.rec.mb_x,
             dbf_if.rec.mb_y,
             dbf_if.rec.intra,
             dbf_if.rec.qp,
             expected.mb_x,
             expected.mb_y,
             expected.intra,
             expected.qp,
             entry.fill ? " filler" : ""
             ));
      end
      dbf_taken++;
      last_progress = cycle;
    end
  endtask

  task automatic drive_filter();
    dbf_if.ready  <= 1'b0;
    dbf_if.pix_re <= 1'b0;
    if (dbf_if.pix_re) begin
      pix_pending = 1'b1;
      pix_pending_row = dbf_if.pix_row;
    end
    case (dbf_state)
      0: begin
        if (dbf_if.valid && !dbf_if.ready) begin
          dbf_state = 1;
          dbf_wait = (filter_fixed >= 0) ? 0 :
              dbf_slow ? $urandom_range(20, 300) : $urandom_range(0, 6);
          dbf_row = 0;
        end
      end
      1: begin
        if (dbf_wait > 0) begin
          dbf_wait--;
        end else if (dbf_row < 24) begin
          if (filter_fixed >= 0 || $urandom_range(0, 9) != 0) begin
            dbf_if.pix_re  <= 1'b1;
            dbf_if.pix_row <= 5'(dbf_row);
            dbf_row++;
            if (dbf_row == 24) dbf_state = 2;
          end
        end
      end
      2: begin
        dbf_if.ready <= 1'b1;
        dbf_state = (filter_fixed > 0) ? 3 : 0;
        dbf_wait  = filter_fixed;
      end
      // the filter's own work on the MB it took, in the timing step
      default: begin
        if (dbf_wait > 1) dbf_wait--;
        else dbf_state = 0;
      end
    endcase
  endtask

  // window stand-in: reads of the running picture's reference, held until
  // taken, and a flush at every run start that ends once no request waits,
  // as the reference window does
  logic win_req_valid;
  gv_rd_req_t win_req;
  logic win_flush;
  int win_open = 0;

  assign win_if.req_valid = win_req_valid;
  assign win_if.req = win_req;
  assign win_if.flush = win_flush;

  function automatic gv_rd_req_t window_request(input int p);
    gv_rd_req_t value = '0;
    int x = $urandom_range(0, pics[p].cols - 1);
    int max_beats = (pics[p].cols - x < 4) ? pics[p].cols - x : 4;
    int row = $urandom_range(0, 24 * pics[p].rows - 1);
    int max_rows = (24 * pics[p].rows - row < 16) ? 24 * pics[p].rows - row : 16;
    value.addr = pics[p].ref_base + row * pics[p].stride + 16 * x;
    value.stride = StrideW'(pics[p].stride);
    value.row_beats = 5'($urandom_range(1, max_beats));
    value.rows = 8'($urandom_range(1, max_rows));
    value.tag = RdTagW'(win_tag);
    return value;
  endfunction

  task automatic window_accepted(input gv_rd_req_t req);
    for (int r = 0; r < int'(req.rows); r++) begin
      automatic bit row_bad = 1'b0;
      for (int b = 0; b < int'(req.row_beats); b++) begin
        row_bad |= error_beat(req.addr + r * req.stride + 16 * b);
      end
      for (int b = 0; b < int'(req.row_beats); b++) begin
        automatic win_beat_t beat;
        beat.addr = req.addr + r * req.stride + 16 * b;
        beat.tag = req.tag;
        beat.last = (r == int'(req.rows) - 1) && (b == int'(req.row_beats) - 1);
        // a failed burst returns error data in every beat, and a row may be
        // split in two bursts at a 4 KB boundary
        beat.maybe_bad = row_bad;
        win_expected.push_back(beat);
      end
    end
    win_open++;
  endtask

  task automatic window_beat();
    automatic win_beat_t beat;
    if (win_flushing) begin
      fail("window beat during its own flush");
      return;
    end
    if (win_expected.size() == 0) begin
      if (win_checking) fail("window beat without a request");
      return;
    end
    beat = win_expected.pop_front();
    if (beat.last && win_open > 0) win_open--;
    if (!win_checking) return;
    begin
      automatic logic [AddrW-1:0] addr = beat.addr;
      automatic logic [AxiDataW-1:0] good = u_rd_mem.u_mem.read_beat_data(addr);
      automatic
      bit
      data_ok = (win_if.data === good) ||
          (beat.maybe_bad && win_if.data === u_rd_mem.u_mem.error_beat());
      if (!data_ok || win_if.data_tag !== beat.tag || win_if.data_last !== beat.last) begin
        fail($sformatf(
             "window beat at %08h: data %0s, tag %0d, expected %0d, last %0d",
             addr,
             data_ok ? "right" : "wrong",
             win_if.data_tag,
             beat.tag,
             win_if.data_last
             ));
      end
      win_beats_checked++;
    end
  endtask

  // the copy owns the port only once every window read has returned its last
  // beat, and it leaves a request that the window raises meanwhile waiting
  bit win_owned_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      win_req_valid <= 1'b0;
      win_req <= '0;
      win_flush <= 1'b0;
      win_flushing = 1'b0;
      win_checking = 1'b0;
      win_expected.delete();
      win_open = 0;
      win_owned_q = 1'b0;
    end else begin
      automatic bit waiting = win_req_valid;
      if (u_dut.copy_owned && !win_owned_q && win_open > 0) begin
        fail($sformatf("the copy took the port with %0d window reads outstanding", win_open));
      end
      if (u_dut.copy_owned && win_req_valid) requests_held++;
      win_owned_q = u_dut.copy_owned;
      if (win_if.data_valid) window_beat();
      if (win_req_valid && win_if.req_ready) begin
        waiting = 1'b0;
        win_req_valid <= 1'b0;
        if (!win_flushing) window_accepted(win_req);
      end
      if (win_flushing && win_if.flush_done && !waiting) begin
        win_flushing = 1'b0;
        win_flush <= 1'b0;
        win_checking = 1'b1;
      end
      if (run_start) begin
        win_flushing = 1'b1;
        win_flush <= 1'b1;
        win_checking = 1'b0;
        win_expected.delete();
        win_open = 0;
      end else if (!waiting && !win_flushing && win_active && win_open < WindowOutstanding &&
                   s3_pic < pics.size() && $urandom_range(
              0, 99
          ) < 70) begin
        win_req_valid <= 1'b1;
        win_req <= window_request(s3_pic);
        win_tag++;
      end
    end
  end

  // the copy starts with window reads in flight, in the window's flush, or
  // with a window request waiting at the read DMA
  logic copy_owned_q = 1'b0;
  int unsigned copy_takes = 0;

  always @(posedge clk) begin
    copy_owned_q <= rst_n && u_dut.copy_owned;
    if (rst_n && u_dut.copy_owned && !copy_owned_q) copy_takes++;
    if (rst_n && u_dut.copy_start && win_open > 0) starts_with_traffic++;
    if (rst_n && u_dut.copy_start && win_flushing) starts_in_flush++;
    if (rst_n && int'(u_dut.u_copy.state) == 1 && rd[RD_CLIENT_REF].req_valid &&
        !rd[RD_CLIENT_REF].req_ready) begin
      takes_waiting++;
    end
  end

  // cases reached
  int unsigned early_commits = 0;
  int unsigned dropped_early = 0;
  int unsigned replays = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.commit_hit && !mbs[mbs.size()-1].ended && mbs.size() != 0) begin
      early_commits += (u_dut.commit_ptr == u_dut.wr_ptr) && u_dut.assembling;
    end
    if (rst_n && flush_if.flush && u_dut.early_commit) dropped_early++;
    if (rst_n && commit_if.valid && commit_if.commit.kind == COMMIT_REPLAY_CAP) replays++;
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $display("ERROR: watchdog expired after %0d cycles", cycle);
      gv_tb_pkg::end_run(failures + 1);
    end
    if (rst_n && cycle - last_progress > StallLimit) begin
      fail($sformatf("no progress for %0d cycles", StallLimit));
      last_progress = cycle;
    end
  end

  // test steps
  task automatic run_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_pictures();
    int unsigned waited = 0;
    while (waited < 400_000 && (s3_pic + 1 < pics.size() || s3_next < pics[s3_pic].cols *
                                pics[s3_pic].rows || s3_active)) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic drain(input string step);
    int unsigned waited = 0;
    wait_pictures();
    while (waited < 400_000 && (expected_dbf.size() != 0 || coded.size() != 0 || !recq_idle ||
                                flush_pending)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 400_000) begin
      fail($sformatf(
           "%s: not drained, %0d records and %0d commits outstanding",
           step,
           expected_dbf.size(),
           coded.size()
           ));
    end
    last_progress = cycle;
  endtask

  task automatic reset_for(input int unsigned count);
    rst_n <= 1'b0;
    run_cycles(count);
    cmd_release = 1'b1;
    do @(posedge clk); while (cmd_release);
  endtask

  task automatic close_after(input int unsigned count);
    run_cycles(count);
    cmd_close = 1'b1;
    do @(posedge clk); while (cmd_close || flush_pending || closing);
  endtask

  // a picture whose MBs up to limit commit before it closes, so that the
  // fill starts at MB limit + 1
  task automatic start_limited(input int cols, input int rows, input int kind, input int limit,
                               input bit with_error, output int p);
    int unsigned waited = 0;
    s3_limit = limit;
    add_typed_picture(cols, rows, kind);
    p = pics.size() - 1;
    // the failing beats are set before the window stand-in reads the picture
    if (with_error && limit + 1 < cols * rows) begin
      automatic int bad = $urandom_range(limit + 1, cols * rows - 1);
      add_error_beats(p, bad % cols, bad / cols);
    end
    while (waited < 200_000 && !(s3_pic == p && s3_next == limit + 1 && !s3_active &&
                                 coded.size() == 0 && commit_wait == 0)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200_000) fail($sformatf("picture %0d did not reach MB %0d", p, limit));
  endtask

  task automatic close_at(input int cols, input int rows, input int kind, input int limit,
                          input string step);
    int p;
    start_limited(cols, rows, kind, limit, 1'b1, p);
    close_after($urandom_range(0, 40));
    s3_limit = NoLimit;
    drain(step);
  endtask

  // cycles per filler MB of a P picture closed before its first commit
  task automatic fill_timing(input int filter_cycles);
    int p;
    filter_fixed = filter_cycles;
    start_limited(11, 9, 1, -1, 1'b0, p);
    fill_run = 0;
    close_after(0);
    s3_limit = NoLimit;
    drain("fill timing");
    filter_fixed = -1;
    if (fill_run < 2) begin
      fail("fill timing: no fillers");
    end else begin
      $display(
          "fill of %0d MBs at a read latency of %0d, filter busy %0d cycles: %0d cycles per filler MB",
          fill_run, ThroughputLatency, filter_cycles,
          (fill_last_cycle - fill_first_cycle) / (fill_run - 1));
    end
  endtask

  // every window read accepted before the close returns all of its beats
  task automatic window_complete(input string step);
    int unsigned waited = 0;
    win_active = 1'b0;
    while (waited < WindowLimit && win_open != 0) begin
      @(posedge clk);
      waited++;
    end
    if (win_open != 0) fail($sformatf("%s: %0d window reads never returned", step, win_open));
    win_active = 1'b1;
  endtask

  // a close of a P or skip-only picture with window reads in flight, and one
  // while the window flushes its client after a run start
  task automatic close_in_traffic(input bit in_flush, input string step);
    int p;
    int unsigned waited = 0;
    automatic int cols = $urandom_range(4, 8);
    automatic int rows = $urandom_range(2, 4);
    start_limited(cols, rows, $urandom_range(0, 1), int'($urandom_range(0, cols * rows - 2)) - 1,
                  1'b0, p);
    while (waited < WindowLimit && win_open < WindowOutstanding / 2) begin
      @(posedge clk);
      waited++;
    end
    if (in_flush) begin
      cmd_restart = 1'b1;
      do @(posedge clk); while (cmd_restart || flush_pending);
    end
    close_after(in_flush ? 0 : $urandom_range(0, 20));
    s3_limit = NoLimit;
    drain(step);
    window_complete(step);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    u_rd_mem.u_mem.set_seed(seed);
    u_rd_mem.u_mem.set_read_latency(1, 8);
    commit_if.valid = 1'b0;
    commit_if.commit = '0;
    flush_if.flush = 1'b0;
    flush_if.epoch = '0;
    run_start = 1'b0;
    run_pic = '0;
    close_fill = 1'b0;
    fill_blank = 1'b0;
    mb_begin = 1'b0;
    blk_valid = 1'b0;
    mb_end = 1'b0;
    dbf_if.ready = 1'b0;
    dbf_if.pix_re = 1'b0;
    dbf_if.pix_row = '0;
    s3_stale = 1'b0;
    commit_wait = 0;
    for (int port = 0; port < 2; port++) begin
      rd_req_valid[port] = 1'b0;
      rd_req_mb_x[port]  = '0;
      rd_req_mb_y[port]  = '0;
      rd_req_word[port]  = 1'b0;
    end

    // plain flow, first MB in the first cycle out of reset
    add_picture(4, 2);
    reset_for(3);
    add_picture(6, 3);
    add_picture(160, 2);
    drain("plain");

    // replays and flushes, with a slow filter
    replay_percent = 4;
    for (int i = 0; i < 4; i++) add_picture($urandom_range(4, 12), $urandom_range(2, 6));
    dbf_slow = 1'b1;
    run_cycles(20_000);
    dbf_slow = 1'b0;
    drain("replays");
    replay_percent = 0;

    // early closes, each followed by the next picture
    for (int i = 0; i < 4; i++) begin
      add_picture($urandom_range(4, 10), $urandom_range(2, 5));
      add_picture($urandom_range(4, 10), $urandom_range(2, 5));
      close_after($urandom_range(50, 3000));
      drain("close");
    end

    // a close before any commit of the picture
    add_picture(5, 3);
    s3_run = 1'b0;
    run_cycles(20);
    close_after(0);
    s3_run = 1'b1;
    drain("close at the start");

    // commits ahead of the end of their MB, then a close
    early_percent = 60;
    for (int i = 0; i < 3; i++) begin
      add_picture($urandom_range(4, 10), $urandom_range(2, 5));
      close_after($urandom_range(50, 1500));
      drain("early commit");
    end
    early_percent = 5;

    // fills of P, skip-only and IDR pictures closed before their first
    // commit, in mid-row and after the end of a row, with window reads on the
    // port, read latency and a failing luma and chroma beat in a filler
    u_rd_mem.u_mem.set_read_latency(20, 150);
    u_rd_mem.u_mem.set_read_gaps(20);
    u_rd_mem.u_mem.set_ar_backpressure(20);
    foreach (FillKinds[k]) begin
      for (int place = 0; place < 3; place++) begin
        automatic int cols = $urandom_range(4, 8);
        automatic int rows = $urandom_range(2, 4);
        automatic
        int
        limit = (place == 0) ? -1 : (place == 1) ? cols * $urandom_range(
            0, rows - 2
        ) + $urandom_range(
            0, cols - 2
        ) : cols * $urandom_range(
            1, rows - 1
        ) - 1;
        close_at(cols, rows, FillKinds[k], limit, "fill");
      end
    end

    // closes with window reads in flight at a read latency of up to 150
    // cycles, some with a window request waiting at the read DMA, and closes
    // in the window's flush after a run start
    u_rd_mem.u_mem.set_read_latency(100, 150);
    for (int i = 0; i < 8; i++) close_in_traffic(1'b0, "close in window traffic");
    for (int i = 0; i < 4; i++) close_in_traffic(1'b1, "close in the window's flush");
    u_rd_mem.u_mem.set_read_latency(20, 150);

    // a P picture that never started for want of ring room is filled with
    // 128 and reads nothing
    begin
      automatic int p;
      automatic int unsigned copies_before = copy_fills;
      automatic int unsigned takes_before = copy_takes;
      start_limited($urandom_range(4, 8), $urandom_range(2, 4), 1, -1, 1'b0, p);
      pics[p].blank = 1'b1;
      close_after(0);
      s3_limit = NoLimit;
      drain("fill without ring room");
      if (copy_fills != copies_before || copy_takes != takes_before) begin
        fail("a fill without ring room read the reference");
      end
    end

    // a reset while the copy owns the port
    begin
      automatic int p;
      automatic int unsigned waited = 0;
      start_limited(6, 3, 1, int'($urandom_range(0, 9)) - 1, 1'b0, p);
      cmd_close = 1'b1;
      while (waited < 100_000 && !u_dut.copy_owned) begin
        @(posedge clk);
        waited++;
      end
      if (!u_dut.copy_owned) fail("reset in a copy: the copy did not start");
      run_cycles($urandom_range(0, 200));
      s3_limit = NoLimit;
      add_picture($urandom_range(4, 10), $urandom_range(2, 5));
      reset_for($urandom_range(1, 4));
      drain("reset in a copy");
    end

    // fill timing at the read latency of the requirements, with the filter
    // busy for a typical MB and with a filter that waits for nothing
    u_rd_mem.u_mem.set_read_latency(ThroughputLatency, ThroughputLatency);
    u_rd_mem.u_mem.set_read_gaps(0);
    u_rd_mem.u_mem.set_ar_backpressure(0);
    fill_timing(FilterCycles);
    fill_timing(0);
    u_rd_mem.u_mem.set_read_latency(1, 8);

    // resets in mid-traffic
    for (int i = 0; i < 2; i++) begin
      add_picture($urandom_range(4, 10), $urandom_range(2, 5));
      run_cycles($urandom_range(100, 2000));
      add_picture($urandom_range(4, 10), $urandom_range(2, 5));
      reset_for($urandom_range(1, 4));
      drain("reset");
    end

    $display(
        "MBs committed %0d, records to the filter %0d (%0d fillers), row reads %0d (%0d of the newest MB), cycles %0d",
        committed, dbf_taken, fill_taken, row_reads, pending_reads, cycle);
    $display("commits ahead of the MB end %0d, of them dropped by a flush %0d, replays %0d",
             early_commits, dropped_early, replays);
    $display(
        "fillers copied from the reference %0d (failing beats %0d), copies started with window reads in flight %0d, in the window's flush %0d, cycles a window request waited at the read DMA while the copy waited %0d, and while the copy owned the port %0d, window beats checked %0d",
        copy_fills, copy_fill_bad, starts_with_traffic, starts_in_flush, takes_waiting,
        requests_held, win_beats_checked);
    if (fill_taken == 0) fail("no filler record");
    if (early_commits == 0 || replays == 0) fail("a case was not reached");
    if (copy_fills == 0 || copy_fill_bad == 0 || starts_with_traffic == 0 || starts_in_flush == 0 ||
        takes_waiting == 0 || requests_held == 0 || win_beats_checked == 0) begin
      fail("a case of the reference copy was not reached");
    end
    failures += gv_chk_pkg::failures;
    gv_tb_pkg::end_run(failures);
  end

endmodule
