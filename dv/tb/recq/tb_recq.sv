module tb_recq;
  import gv_pkg::*;
  import gv_dbf_pkg::*;

  localparam longint unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned StallLimit = 20_000;
  localparam int unsigned RowWriteLimit = 3;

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
    int x;
    int y;
  } dbf_entry_t;

  typedef struct {
    int cols;
    int rows;
  } picture_t;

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
  logic recq_idle;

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
      .dbf           (dbf_if),
      .idle          (recq_idle)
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

  // commands from the test steps
  bit cmd_close = 1'b0;
  bit cmd_release = 1'b0;
  bit s3_run = 1'b1;
  bit closing = 1'b0;
  bit flush_now = 1'b0;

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
    value.job_id  = JobIdW'(job);
    return value;
  endfunction

  function automatic void add_picture(input int cols, input int rows);
    picture_t pic;
    pic.cols = cols;
    pic.rows = rows;
    pics.push_back(pic);
  endfunction

  // fillers from the MB after the last committed one to the end of its picture
  function automatic void expect_fill(input int p);
    int first = (last_pic == p) ? last_addr + 1 : 0;
    for (int a = first; a < pics[p].cols * pics[p].rows; a++) begin
      dbf_entry_t entry;
      entry.fill = 1'b1;
      entry.index = -1;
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
        end else if (s3_run) begin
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
        expect_fill(p);
        @(posedge clk);
        close_fill <= 1'b0;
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
      expected = entry.fill ? {AxiStrbW{8'd128}} : mbs[entry.index].rows[pix_pending_row];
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
        expected.mb_x = MbXW'(entry.x);
        expected.mb_y = MbYW'(entry.y);
        expected.left_avail = entry.x != 0;
        expected.top_avail = entry.y != 0;
        expected.intra = 1'b1;
        fill_taken++;
      end else begin
        expected = mbs[entry.index].rec;
      end
      if (dbf_if.rec !== expected) begin
        fail($sformatf(
             "record (%0d, %0d) to the filter, expected (%0d, %0d)%s",
             dbf_if.rec.mb_x,
             dbf_if.rec.mb_y,
             expected.mb_x,
             expected.mb_y,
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
          dbf_wait  = dbf_slow ? $urandom_range(20, 300) : $urandom_range(0, 6);
          dbf_row   = 0;
        end
      end
      1: begin
        if (dbf_wait > 0) begin
          dbf_wait--;
        end else if (dbf_row < 24) begin
          if ($urandom_range(0, 9) != 0) begin
            dbf_if.pix_re  <= 1'b1;
            dbf_if.pix_row <= 5'(dbf_row);
            dbf_row++;
            if (dbf_row == 24) dbf_state = 2;
          end
        end
      end
      default: begin
        dbf_if.ready <= 1'b1;
        dbf_state = 0;
      end
    endcase
  endtask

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

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    commit_if.valid = 1'b0;
    commit_if.commit = '0;
    flush_if.flush = 1'b0;
    flush_if.epoch = '0;
    run_start = 1'b0;
    run_pic = '0;
    close_fill = 1'b0;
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
    if (fill_taken == 0) fail("no filler record");
    if (early_commits == 0 || replays == 0) fail("a case was not reached");
    failures += gv_chk_pkg::failures;
    gv_tb_pkg::end_run(failures);
  end

endmodule
