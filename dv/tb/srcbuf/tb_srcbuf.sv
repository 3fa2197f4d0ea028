module tb_srcbuf;
  import gv_pkg::*;

  localparam logic [AddrW-1:0] MemBase = 32'h0010_0000;
  localparam longint unsigned WatchdogCycles = 6_000_000;
  localparam int unsigned StallLimit = 30_000;
  localparam int unsigned Slots = 16;
  localparam int unsigned ThroughputLatency = 150;

  typedef struct {
    int unsigned width;
    int unsigned height;
    int unsigned stride;
    int unsigned cols;
    int unsigned rows;
    logic [AddrW-1:0] luma;
    logic [AddrW-1:0] chroma;
    bit has_error;
    logic [AddrW-1:0] error_lo;
    logic [AddrW-1:0] error_hi;
  } picture_t;

  typedef struct {
    int pic;
    int addr;
    int seq;
    bit bad;
  } mb_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed = 1;
  int unsigned failures = 0;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;

  always #1 clk = ~clk;

  // design
  gv_rd_if rd[NumRdClients] ();
  gv_axi_rd_if axi ();
  gv_err_if err ();
  gv_flush_if flush_if ();
  gv_src_rd_if ime_if ();
  gv_src_rd_if fme_if ();
  gv_srcbuf_rd_if intra_if ();
  gv_srcbuf_rd_if s3_if ();

  logic run_start;
  gv_pic_t run_pic;
  logic [MbAddrW-1:0] run_mb_addr;
  logic src_next_ready;
  logic ime_take;
  logic fme_take;
  logic s3_release;
  logic [MbAddrW-1:0] s3_release_mb_addr;
  logic bad;
  logic src_idle;
  logic rdma_idle;
  logic s1_want;
  logic s2_want;

  assign ime_take = s1_want && src_next_ready && !flush_if.flush;
  assign fme_take = s2_want && !flush_if.flush;

  gv_srcbuf #(
      .Slots(Slots)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .run_start         (run_start),
      .run_pic           (run_pic),
      .run_mb_addr       (run_mb_addr),
      .flush             (flush_if),
      .rd                (rd[RD_CLIENT_SRC]),
      .src_next_ready    (src_next_ready),
      .ime_take          (ime_take),
      .ime_src           (ime_if),
      .fme_take          (fme_take),
      .fme_src           (fme_if),
      .intra_rd          (intra_if),
      .s3_rd             (s3_if),
      .s3_release        (s3_release),
      .s3_release_mb_addr(s3_release_mb_addr),
      .bad               (bad),
      .idle              (src_idle)
  );

  for (genvar c = 1; c < NumRdClients; c++) begin : g_quiet
    assign rd[c].req_valid = 1'b0;
    assign rd[c].req = '0;
    assign rd[c].flush = 1'b0;
  end

  gv_rdma u_rdma (
      .clk   (clk),
      .rst_n (rst_n),
      .src_rd(rd[RD_CLIENT_SRC]),
      .ref_rd(rd[RD_CLIENT_REF]),
      .roi_rd(rd[RD_CLIENT_ROI]),
      .hist_rd(rd[RD_CLIENT_MMAP]),
      .axi   (axi),
      .err   (err),
      .idle  (rdma_idle)
  );

  gv_axi_rd_mem u_rd_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (axi)
  );

  function automatic void fail(input string message);
    failures++;
    $display("ERROR %0t: %s", $time, message);
  endfunction

  // pictures and the padded-picture model
  picture_t pics[$];
  logic [AddrW-1:0] next_free = MemBase;

  function automatic logic [7:0] luma_at(input int p, input int x, input int y);
    int cx = (x >= int'(pics[p].width)) ? int'(pics[p].width) - 1 : x;
    int cy = (y >= int'(pics[p].height)) ? int'(pics[p].height) - 1 : y;
    return u_rd_mem.u_mem.read_byte(pics[p].luma + cy * pics[p].stride + cx);
  endfunction

  // byte column xb of the interleaved chroma row yc
  function automatic logic [7:0] chroma_at(input int p, input int xb, input int yc);
    int w = int'(pics[p].width);
    int cx = (xb >= w) ? w - 2 + (xb % 2) : xb;
    int cy = (yc >= int'(pics[p].height) / 2) ? int'(pics[p].height) / 2 - 1 : yc;
    return u_rd_mem.u_mem.read_byte(pics[p].chroma + cy * pics[p].stride + cx);
  endfunction

  function automatic logic [15:0][7:0] model_row(input mb_t mb, input int row);
    logic [15:0][7:0] value;
    int mx = mb.addr % int'(pics[mb.pic].cols);
    int my = mb.addr / int'(pics[mb.pic].cols);
    for (int k = 0; k < 16; k++) begin
      value[k] = (row < 16) ? luma_at(mb.pic, 16 * mx + k, 16 * my + row) :
          chroma_at(mb.pic, 16 * mx + k, 8 * my + row - 16);
    end
    return value;
  endfunction

  // beats of an MB that fall in the injected error range
  function automatic bit mb_hits_error(input int p, input int addr);
    int mx = addr % int'(pics[p].cols);
    int my = addr / int'(pics[p].cols);
    if (!pics[p].has_error) return 1'b0;
    for (int r = 0; r < 24; r++) begin
      logic [AddrW-1:0] a;
      if (r < 16) begin
        int y = 16 * my + r;
        if (y >= int'(pics[p].height)) y = int'(pics[p].height) - 1;
        a = pics[p].luma + y * pics[p].stride + 16 * mx;
      end else begin
        int y = 8 * my + r - 16;
        if (y >= int'(pics[p].height) / 2) y = int'(pics[p].height) / 2 - 1;
        a = pics[p].chroma + y * pics[p].stride + 16 * mx;
      end
      if (a <= pics[p].error_hi && a + 15 >= pics[p].error_lo) return 1'b1;
    end
    return 1'b0;
  endfunction

  // a burst covers up to four MB columns, so neighbours of a hit may be bad too
  function automatic int expected_bad(input int p, input int addr);
    int cols = int'(pics[p].cols);
    int mx = addr % cols;
    if (mb_hits_error(p, addr)) return 1;
    for (int d = -3; d <= 3; d++) begin
      if (d != 0 && mx + d >= 0 && mx + d < cols && mb_hits_error(p, addr + d)) return 2;
    end
    return 0;
  endfunction

  task automatic fill_region(input logic [AddrW-1:0] base, input int unsigned bytes);
    for (int unsigned offset = 0; offset < bytes; offset += BeatBytes) begin
      u_rd_mem.u_mem.write_beat_data(base + offset, {$urandom, $urandom, $urandom, $urandom}, '1);
    end
  endtask

  // a picture with random content, including the stride padding and rows
  // below it, which must never reach the buffer
  task automatic add_picture(input int unsigned width, input int unsigned height,
                             input bit with_error, output int index);
    picture_t pic;
    int unsigned luma_bytes;
    int unsigned chroma_bytes;
    pic.width = width;
    pic.height = height;
    pic.cols = (width + 15) / 16;
    pic.rows = (height + 15) / 16;
    pic.stride = 16 * pic.cols + (($urandom_range(0, 2) == 0) ? 0 : 16 * $urandom_range(1, 4));
    luma_bytes = pic.stride * (height + 16);
    chroma_bytes = pic.stride * (height / 2 + 16);
    pic.luma = next_free + 16 * $urandom_range(0, 255);
    pic.chroma = pic.luma + luma_bytes + 16 * $urandom_range(0, 255);
    next_free = (pic.chroma + chroma_bytes + 32'h1fff) & ~32'hfff;
    fill_region(pic.luma, luma_bytes);
    fill_region(pic.chroma, chroma_bytes);
    pic.has_error = with_error;
    if (with_error) begin
      int row = $urandom_range(0, height - 1);
      int column = 16 * $urandom_range(0, pic.cols - 1);
      pic.error_lo = pic.luma + row * pic.stride + column + $urandom_range(0, 15);
      pic.error_hi = pic.error_lo;
    end
    pics.push_back(pic);
    $display("picture %0d: %0dx%0d, %0dx%0d MBs, stride %0d, luma %08h, chroma %08h%s",
             pics.size() - 1, width, height, pic.cols, pic.rows, pic.stride, pic.luma, pic.chroma,
             with_error ? " with a read error" : "");
    index = pics.size() - 1;
  endtask

  // every source burst stays in_picture the width and height of a picture
  int burst_pics[$];

  always @(posedge clk) begin
    if (rst_n && axi.arvalid && axi.arready) begin
      automatic bit in_picture = 1'b0;
      foreach (burst_pics[i]) begin
        automatic picture_t pic = pics[burst_pics[i]];
        automatic logic [AddrW-1:0] last = axi.araddr + 16 * axi.arlen;
        if (axi.araddr >= pic.luma && axi.araddr < pic.luma + pic.stride * pic.height) begin
          automatic int unsigned column = (axi.araddr - pic.luma) % pic.stride;
          if (column + 16 * axi.arlen < pic.width) in_picture = 1'b1;
        end
        if (axi.araddr >= pic.chroma && axi.araddr < pic.chroma + pic.stride * pic.height / 2) begin
          automatic int unsigned column = (axi.araddr - pic.chroma) % pic.stride;
          if (column + 16 * axi.arlen < pic.width) in_picture = 1'b1;
        end
        if (last < axi.araddr) in_picture = 1'b0;
      end
      if (!in_picture)
        fail($sformatf("burst at %08h of %0d beats outside the picture", axi.araddr, axi.arlen + 1
             ));
    end
  end

  // pipeline model: S1 (search), S2 (sub-pel and intra), S3
  int run_pic_index;
  int issue_next;
  int issue_end;
  int mb_seq = 0;
  mb_t s1_mb;
  bit s1_busy;
  int s1_reads_left;
  int s1_hold;
  mb_t s1_out[$];
  mb_t fme_mb;
  bit fme_busy;
  int fme_group;
  int fme_work;
  bit fme_out_valid;
  mb_t fme_out;
  mb_t intra_q[$];
  int intra_rows_left;
  int intra_done_seq = -1;
  mb_t s3_in[$];
  mb_t s3_mb;
  bit s3_busy;
  int s3_rows_left;
  int s3_hold;

  // pacing, set by the test steps
  int s1_work_max = 8;
  int s1_reads_max = 40;
  int s1_fixed_work = 0;
  int stage_work_max = 30;
  int s3_work_max = 30;
  int take_percent = 70;

  // read bookkeeping, one cycle behind the requests
  bit ime_pending;
  int ime_pending_group;
  mb_t ime_pending_mb;
  bit fme_pending;
  int fme_pending_group;
  mb_t fme_pending_mb;
  bit intra_pending;
  int intra_pending_row;
  mb_t intra_pending_mb;
  bit s3_pending;
  int s3_pending_row;
  mb_t s3_pending_mb;

  // commands from the test steps, carried out by the driver below
  bit cmd_flush = 1'b0;
  bit cmd_start = 1'b0;
  bit cmd_release = 1'b0;
  int cmd_pic;
  int cmd_addr;
  int start_pic;
  int start_addr;
  logic [EpochW-1:0] epoch = '0;

  // measurements
  int unsigned takes = 0;
  int unsigned bad_takes = 0;
  int unsigned reads_checked = 0;
  bit measure = 1'b0;
  int unsigned measured_takes = 0;
  int unsigned min_ahead = Slots;
  int unsigned min_ahead_mid = Slots;
  int unsigned s1_wait_cycles = 0;
  int unsigned clash_cycles = 0;

  function automatic void check_rows(input string port, input mb_t mb, input int first_row,
                                     input logic [3:0][15:0][7:0] data, input int count);
    if (mb.bad) return;
    for (int r = 0; r < count; r++) begin
      automatic logic [15:0][7:0] expected = model_row(mb, first_row + r);
      if (data[r] !== expected) begin
        fail($sformatf(
             "%s: picture %0d MB %0d row %0d is %032h, expected %032h",
             port,
             mb.pic,
             mb.addr,
             first_row + r,
             data[r],
             expected
             ));
      end
    end
    reads_checked++;
  endfunction

  task automatic drop_pipeline(input bit forget_reads);
    s1_busy = 1'b0;
    s1_out.delete();
    fme_busy = 1'b0;
    fme_out_valid = 1'b0;
    intra_q.delete();
    s3_in.delete();
    s3_busy = 1'b0;
    if (forget_reads) begin
      ime_pending = 1'b0;
      fme_pending = 1'b0;
      intra_pending = 1'b0;
      s3_pending = 1'b0;
    end
    s1_want <= 1'b0;
    s2_want <= 1'b0;
    ime_if.req_valid <= 1'b0;
    fme_if.req_valid <= 1'b0;
    intra_if.req_valid <= 1'b0;
    s3_if.req_valid <= 1'b0;
    s3_release <= 1'b0;
  endtask

  function automatic bit pipeline_empty();
    return !s1_busy && s1_out.size() == 0 && !fme_busy && !fme_out_valid && intra_q.size() == 0
        && s3_in.size() == 0 && !s3_busy;
  endfunction

  // the oldest MB of the current run still in flight, where a replay starts
  function automatic int replay_addr();
    if (s3_busy && s3_mb.pic == run_pic_index) return s3_mb.addr;
    foreach (s3_in[i]) if (s3_in[i].pic == run_pic_index) return s3_in[i].addr;
    if (fme_out_valid && fme_out.pic == run_pic_index) return fme_out.addr;
    if (fme_busy && fme_mb.pic == run_pic_index) return fme_mb.addr;
    foreach (s1_out[i]) if (s1_out[i].pic == run_pic_index) return s1_out[i].addr;
    if (s1_busy && s1_mb.pic == run_pic_index) return s1_mb.addr;
    return issue_next;
  endfunction

  always @(posedge clk) begin
    automatic bit flushed = flush_if.flush;
    automatic bit started = run_start;
    cycle <= cycle + 1;

    if (!rst_n) begin
      drop_pipeline(1'b1);
      issue_next = 0;
      issue_end  = 0;
      flush_if.flush <= 1'b0;
      run_start <= 1'b0;
      if (cmd_release) begin
        cmd_release = 1'b0;
        rst_n <= 1'b1;
        if (cmd_start) begin
          cmd_start  = 1'b0;
          start_pic  = cmd_pic;
          start_addr = cmd_addr;
          run_start <= 1'b1;
          run_pic <= make_run_pic(cmd_pic);
          run_mb_addr <= MbAddrW'(cmd_addr);
        end
      end
    end else begin
      // responses to the requests of the previous cycle
      if (ime_pending) begin
        if (!ime_if.rsp_valid) fail("ime: no response");
        check_rows("ime", ime_pending_mb, 4 * ime_pending_group, ime_if.rsp_pixels, 4);
      end
      if (fme_pending) begin
        if (!fme_if.rsp_valid) fail("fme: no response");
        check_rows("fme", fme_pending_mb, 4 * fme_pending_group, fme_if.rsp_pixels, 4);
      end
      if (intra_pending) begin
        if (!intra_if.rsp_valid) fail("intra: no response");
        check_rows("intra", intra_pending_mb, intra_pending_row, {384'b0, intra_if.rsp_row}, 1);
      end else if (intra_if.rsp_valid) begin
        fail("intra: response without a request");
      end
      if (s3_pending) begin
        if (!s3_if.rsp_valid) fail("s3: no response");
        check_rows("s3", s3_pending_mb, s3_pending_row, {384'b0, s3_if.rsp_row}, 1);
      end else if (s3_if.rsp_valid) begin
        fail("s3: response without a request");
      end
      ime_pending = ime_if.req_valid;
      ime_pending_group = ime_if.req_group;
      ime_pending_mb = s1_mb;
      fme_pending = fme_if.req_valid;
      fme_pending_group = fme_if.req_group;
      fme_pending_mb = fme_mb;
      intra_pending = intra_if.req_valid && intra_if.req_ready;
      intra_pending_row = intra_if.req_row;
      if (intra_q.size() != 0) intra_pending_mb = intra_q[0];
      s3_pending = s3_if.req_valid && s3_if.req_ready;
      s3_pending_row = s3_if.req_row;
      s3_pending_mb = s3_mb;

      // handshakes of the cycle that ended
      if (s1_want && !ime_take && !flushed && measured_takes != 0) s1_wait_cycles += measure;
      if (s1_want && u_dut.next_clash) clash_cycles++;
      if (ime_take) begin
        automatic int expect_bad;
        s1_mb.pic  = run_pic_index;
        s1_mb.addr = issue_next;
        s1_mb.seq  = mb_seq++;
        s1_mb.bad  = bad;
        expect_bad = expected_bad(run_pic_index, issue_next);
        if (expect_bad == 1 && !bad) fail($sformatf("MB %0d: bad not reported", issue_next));
        if (expect_bad == 0 && bad) fail($sformatf("MB %0d: bad reported", issue_next));
        bad_takes += bad;
        if (measure) begin
          automatic int unsigned ahead = int'(5'(u_dut.ready_ptr - u_dut.s1_ptr));
          measured_takes++;
          if (measured_takes > 1 && issue_end - issue_next >= 8 && ahead < min_ahead_mid) begin
            min_ahead_mid = ahead;
          end
          // the fetch runs out of MBs at the end of the picture
          if (issue_end - issue_next < 4) ahead += 4 - (issue_end - issue_next);
          if (measured_takes > 1 && ahead < min_ahead) min_ahead = ahead;
        end
        issue_next++;
        takes++;
        last_progress = cycle;
        s1_busy = 1'b1;
        s1_reads_left = (s1_fixed_work != 0) ? 16 : $urandom_range(0, s1_reads_max);
        s1_hold = (s1_fixed_work != 0) ? s1_fixed_work : $urandom_range(0, s1_work_max);
        s1_want <= 1'b0;
      end
      if (fme_take) begin
        fme_mb = s1_out.pop_front();
        fme_busy = 1'b1;
        fme_group = 0;
        fme_work = (s1_fixed_work != 0) ? s1_fixed_work : $urandom_range(0, stage_work_max);
        intra_q.push_back(fme_mb);
        if (intra_q.size() == 1) intra_rows_left = $urandom_range(1, 30);
        s2_want <= 1'b0;
      end
      if (intra_if.req_valid && intra_if.req_ready) begin
        intra_rows_left--;
        if (intra_rows_left == 0) begin
          intra_done_seq = intra_q[0].seq;
          void'(intra_q.pop_front());
          if (intra_q.size() != 0) intra_rows_left = $urandom_range(1, 30);
        end
      end
      if (s3_if.req_valid && s3_if.req_ready) s3_rows_left--;

      if (started) begin
        run_pic_index = start_pic;
        issue_next = start_addr;
        issue_end = int'(pics[start_pic].cols * pics[start_pic].rows);
        if (burst_pics.size() == 0 || burst_pics[$] != start_pic) burst_pics.push_back(start_pic);
        if (burst_pics.size() > 2) void'(burst_pics.pop_front());
      end
      if (flushed) begin
        drop_pipeline(1'b0);
        issue_next = issue_end;
      end

      // commands
      flush_if.flush <= 1'b0;
      run_start <= 1'b0;
      if (cmd_flush) begin
        cmd_flush = 1'b0;
        epoch = epoch + 1'b1;
        flush_if.flush <= 1'b1;
        flush_if.epoch <= epoch;
      end else if (cmd_start) begin
        cmd_start  = 1'b0;
        start_pic  = cmd_pic;
        start_addr = cmd_addr;
        run_start <= 1'b1;
        run_pic <= make_run_pic(cmd_pic);
        run_mb_addr <= MbAddrW'(cmd_addr);
      end

      if (!flushed) drive_pipeline();
    end
  end

  function automatic gv_pic_t make_run_pic(input int p);
    gv_pic_t value = '0;
    value.src_luma = pics[p].luma;
    value.src_chroma = pics[p].chroma;
    value.src_stride = StrideW'(pics[p].stride);
    value.mb_cols = MbXW'(pics[p].cols);
    value.mb_rows = MbRowsW'(pics[p].rows);
    value.crop_right = 4'(16 * pics[p].cols - pics[p].width);
    value.crop_bottom = 4'(16 * pics[p].rows - pics[p].height);
    value.job_id = JobIdW'(p);
    return value;
  endfunction

  task automatic drive_pipeline();
    // S3: row reads of its MB, then the release
    s3_release <= 1'b0;
    if (!s3_busy && s3_in.size() != 0 && !s3_if.req_valid) begin
      s3_mb = s3_in.pop_front();
      s3_busy = 1'b1;
      s3_rows_left = $urandom_range(0, 30);
      s3_hold = (s1_fixed_work != 0) ? s1_fixed_work : $urandom_range(0, s3_work_max);
    end
    if (s3_busy) begin
      if (s3_if.req_valid && !s3_if.req_ready) begin
        // held until ready
      end else if (s3_rows_left > 0) begin
        if ($urandom_range(0, 99) < 80) begin
          s3_if.req_valid <= 1'b1;
          s3_if.req_mb_addr <= MbAddrW'(s3_mb.addr);
          s3_if.req_row <= 5'($urandom_range(0, 23));
        end else begin
          s3_if.req_valid <= 1'b0;
        end
      end else begin
        s3_if.req_valid <= 1'b0;
        if (s3_hold > 0) begin
          s3_hold--;
        end else begin
          s3_release <= 1'b1;
          s3_release_mb_addr <= MbAddrW'(s3_mb.addr);
          s3_busy = 1'b0;
          last_progress = cycle;
        end
      end
    end

    // S2 output to S3 once the intra reads of the MB are done
    if (fme_out_valid && intra_done_seq >= fme_out.seq && s3_in.size() < 2) begin
      s3_in.push_back(fme_out);
      fme_out_valid = 1'b0;
    end

    // intra: row reads of the MBs taken by S2, in order
    if (intra_if.req_valid && !intra_if.req_ready) begin
      // held until ready
    end else if (intra_q.size() != 0 && $urandom_range(0, 99) < 70) begin
      intra_if.req_valid <= 1'b1;
      intra_if.req_mb_addr <= MbAddrW'(intra_q[0].addr);
      intra_if.req_row <= 5'($urandom_range(0, 23));
    end else begin
      intra_if.req_valid <= 1'b0;
    end

    // S2: four group reads in a row, then the work
    fme_if.req_valid <= 1'b0;
    if (fme_busy) begin
      if (fme_group < 4) begin
        fme_if.req_valid <= 1'b1;
        fme_if.req_group <= 2'(fme_group);
        fme_group++;
      end else if (fme_work > 0) begin
        fme_work--;
      end else if (!fme_out_valid) begin
        fme_out = fme_mb;
        fme_out_valid = 1'b1;
        fme_busy = 1'b0;
      end
    end
    s2_want <= !fme_busy && !fme_out_valid && s1_out.size() != 0 && !s2_want && ($urandom_range(
        0, 99
    ) < take_percent);

    // S1: reads in any group order, often every cycle
    ime_if.req_valid <= 1'b0;
    if (s1_busy) begin
      if (s1_reads_left > 0) begin
        if (s1_fixed_work != 0 || $urandom_range(0, 99) < 75) begin
          ime_if.req_valid <= 1'b1;
          ime_if.req_group <= 2'($urandom_range(0, 3));
          s1_reads_left--;
        end
      end else if (s1_hold > 0) begin
        s1_hold--;
      end else if (s1_out.size() < 2) begin
        s1_out.push_back(s1_mb);
        s1_busy = 1'b0;
      end
    end
    s1_want <= !s1_busy && issue_next < issue_end && (s1_fixed_work != 0 || $urandom_range(
        0, 99
    ) < take_percent);
  endtask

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

  task automatic start(input int p, input int addr);
    cmd_pic   = p;
    cmd_addr  = addr;
    cmd_start = 1'b1;
    do @(posedge clk); while (cmd_start);
    @(posedge clk);
  endtask

  task automatic flush_and_replay(input bit random_addr);
    int addr;
    cmd_flush = 1'b1;
    do @(posedge clk); while (cmd_flush);
    addr = random_addr ? $urandom_range(0, issue_end - 1) : replay_addr();
    run_cycles($urandom_range(1, 6));
    start(run_pic_index, addr);
  endtask

  task automatic wait_issued();
    while (issue_next < issue_end || s1_busy) @(posedge clk);
  endtask

  task automatic drain(input string step);
    int unsigned waited = 0;
    wait_issued();
    while (waited < 200_000 && (!pipeline_empty() || !src_idle || !rdma_idle ||
                                u_rd_mem.u_mem.rd_outstanding != 0)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200_000) fail($sformatf("%s: not drained", step));
    last_progress = cycle;
  endtask

  // a picture with flushes and replays while its MBs are issued
  task automatic run_picture(input int p, input int flushes, input bit overlap);
    if (pics[p].has_error) begin
      u_rd_mem.u_mem.add_error(1'b0, pics[p].error_lo, pics[p].error_hi, AXI_RESP_SLVERR, 1'b1);
    end
    start(p, 0);
    for (int f = 0; f < flushes; f++) begin
      run_cycles($urandom_range(50, 3000));
      if (issue_next >= issue_end) break;
      flush_and_replay($urandom_range(0, 3) == 0);
    end
    if (overlap) wait_issued();
    else drain($sformatf("picture %0d", p));
  endtask

  task automatic reset_for(input int unsigned count, input int p);
    rst_n <= 1'b0;
    run_cycles(count);
    cmd_pic = p;
    cmd_addr = 0;
    cmd_start = 1'b1;
    cmd_release = 1'b1;
    do @(posedge clk); while (cmd_release);
    @(posedge clk);
  endtask

  task automatic throughput();
    int p;
    add_picture(176, 144, 1'b0, p);
    u_rd_mem.u_mem.set_read_latency(ThroughputLatency, ThroughputLatency);
    u_rd_mem.u_mem.set_read_gaps(0);
    u_rd_mem.u_mem.set_ar_backpressure(0);
    s1_fixed_work = 400;
    take_percent = 100;
    measure = 1'b1;
    run_picture(p, 0, 1'b0);
    measure = 1'b0;
    s1_fixed_work = 0;
    take_percent = 70;
    $display(
        "throughput: read latency %0d, S1 at 400 cycles per MB: fewest complete MBs ahead at a take %0d (%0d before the last 8 MBs), S1 waited %0d cycles",
        ThroughputLatency, min_ahead, min_ahead_mid, s1_wait_cycles);
    if (min_ahead < 4) fail($sformatf("fetch only %0d MBs ahead of S1", min_ahead));
    if (s1_wait_cycles > 0) fail("S1 waited for its source after the first MB");
  endtask

  initial begin
    int p;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    u_rd_mem.u_mem.set_seed(seed);
    s1_want = 1'b0;
    s2_want = 1'b0;
    flush_if.flush = 1'b0;
    flush_if.epoch = '0;
    run_start = 1'b0;
    run_pic = '0;
    run_mb_addr = '0;
    s3_release = 1'b0;
    s3_release_mb_addr = '0;
    ime_if.req_valid = 1'b0;
    ime_if.req_group = '0;
    fme_if.req_valid = 1'b0;
    fme_if.req_group = '0;
    intra_if.req_valid = 1'b0;
    intra_if.req_mb_addr = '0;
    intra_if.req_row = '0;
    s3_if.req_valid = 1'b0;
    s3_if.req_mb_addr = '0;
    s3_if.req_row = '0;

    // picture in the first cycle after reset, at short latency
    add_picture(100, 70, 1'b0, p);
    u_rd_mem.u_mem.set_read_latency(1, 8);
    reset_for(5, p);
    run_picture(p, 0, 1'b0);

    // long latency, with gaps, flushes and replays
    u_rd_mem.u_mem.set_read_latency(20, 150);
    u_rd_mem.u_mem.set_read_gaps(20);
    u_rd_mem.u_mem.set_ar_backpressure(20);
    add_picture(64, 32, 1'b0, p);
    run_picture(p, 2, 1'b0);
    add_picture(100, 70, 1'b0, p);
    run_picture(p, 3, 1'b0);

    // pictures that follow each other without a drain
    add_picture(2560, 32, 1'b0, p);
    run_picture(p, 2, 1'b1);
    add_picture(64, 32, 1'b0, p);
    run_picture(p, 0, 1'b1);
    add_picture(64, 1080, 1'b0, p);
    run_picture(p, 2, 1'b1);
    for (int i = 0; i < 4; i++) begin
      add_picture(2 * $urandom_range(32, 200), 2 * $urandom_range(16, 100), 1'b0, p);
      run_picture(p, $urandom_range(0, 3), $urandom_range(0, 1));
    end
    drain("overlapped pictures");

    // pictures of fewer MBs than S1 to S3 hold, each started once S1 has taken
    // the last MB of the previous one, with a slow S3, so that the next MB for S1
    // often has the address of an MB of the previous picture still held
    u_rd_mem.u_mem.set_read_latency(1, 20);
    s3_work_max = 300;
    for (int i = 0; i < 12; i++) begin
      add_picture(16 * (1 + i % 3), (i % 4 == 3) ? 32 : 16, 1'b0, p);
      run_picture(p, 0, 1'b1);
    end
    drain("small pictures");
    s3_work_max = 30;
    u_rd_mem.u_mem.set_read_latency(20, 150);
    $display("small pictures: S1 waited %0d cycles for the release of an MB of the same address",
             clash_cycles);
    if (clash_cycles == 0) fail("no MB waited for an MB of the same address");

    // a restart in mid-picture without a flush
    add_picture(144, 96, 1'b0, p);
    start(p, 0);
    run_cycles($urandom_range(500, 2000));
    start(p, (issue_next + 3 < issue_end) ? issue_next + $urandom_range(0, 3) : issue_next);
    drain("restart");

    // read errors
    for (int i = 0; i < 3; i++) begin
      add_picture(128, 64, 1'b1, p);
      run_picture(p, 1, 1'b0);
    end
    u_rd_mem.u_mem.clear_errors();

    // resets in mid-traffic, each followed by a picture in its first cycle
    for (int i = 0; i < 2; i++) begin
      add_picture(2 * $urandom_range(32, 120), 2 * $urandom_range(16, 60), 1'b0, p);
      start(p, 0);
      run_cycles($urandom_range(300, 3000));
      reset_for($urandom_range(1, 4), p);
      run_picture(p, 0, 1'b0);
    end

    throughput();

    $display("MBs taken %0d (%0d bad), reads checked %0d, cycles %0d", takes, bad_takes,
             reads_checked, cycle);
    if (bad_takes == 0) fail("no MB was reported bad");
    failures += gv_chk_pkg::failures;
    gv_tb_pkg::end_run(failures);
  end

endmodule
