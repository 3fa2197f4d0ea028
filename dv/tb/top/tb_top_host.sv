module tb_top_host
  import tb_top_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    output logic         psel,
    output logic         penable,
    output logic         pwrite,
    output logic [ 11:0] paddr,
    output logic [ 31:0] pwdata,
    output logic [  3:0] pstrb,
    output logic [  2:0] pprot,
    input  logic [ 31:0] prdata,
    input  logic         pready,
    input  logic         pslverr,
    input  logic [  3:0] m_axi_awid,
    input  logic [ 31:0] m_axi_awaddr,
    input  logic [  7:0] m_axi_awlen,
    input  logic [  2:0] m_axi_awsize,
    input  logic [  1:0] m_axi_awburst,
    input  logic         m_axi_awlock,
    input  logic [  3:0] m_axi_awcache,
    input  logic [  2:0] m_axi_awprot,
    input  logic [  3:0] m_axi_awqos,
    input  logic         m_axi_awvalid,
    output logic         m_axi_awready,
    input  logic [127:0] m_axi_wdata,
    input  logic [ 15:0] m_axi_wstrb,
    input  logic         m_axi_wlast,
    input  logic         m_axi_wvalid,
    output logic         m_axi_wready,
    output logic [  3:0] m_axi_bid,
    output logic [  1:0] m_axi_bresp,
    output logic         m_axi_bvalid,
    input  logic         m_axi_bready,
    input  logic [  3:0] m_axi_arid,
    input  logic [ 31:0] m_axi_araddr,
    input  logic [  7:0] m_axi_arlen,
    input  logic [  2:0] m_axi_arsize,
    input  logic [  1:0] m_axi_arburst,
    input  logic         m_axi_arlock,
    input  logic [  3:0] m_axi_arcache,
    input  logic [  2:0] m_axi_arprot,
    input  logic [  3:0] m_axi_arqos,
    input  logic         m_axi_arvalid,
    output logic         m_axi_arready,
    output logic [  3:0] m_axi_rid,
    output logic [127:0] m_axi_rdata,
    output logic [  1:0] m_axi_rresp,
    output logic         m_axi_rlast,
    output logic         m_axi_rvalid,
    input  logic         m_axi_rready,
    input  logic         irq
);

  localparam int JobCyclesBase = 20_000;
  localparam int JobCyclesPerMb = 5_000;
  localparam int MaxMessages = 40;
  localparam int GeneratedFrames = 8;
  localparam int unsigned SourceBase = 32'h4000_0000;
  localparam int unsigned SourceSlot = 32'h0004_0000;
  localparam int unsigned SourceChroma = 32'h0002_0000;
  localparam int unsigned WideSourceBase = 32'h4400_0000;
  localparam int unsigned WideSourceSlot = 32'h0010_0000;
  localparam int unsigned WideSourceChroma = 32'h0008_0000;

  import "DPI-C" function int tb_top_mkdir(input string path);
  import "DPI-C" function int tb_top_open(
    input string path,
    input string mode
  );
  import "DPI-C" function void tb_top_put(
    input int slot,
    input int value
  );
  import "DPI-C" function int tb_top_get(input int slot);
  import "DPI-C" function int tb_top_exists(input string path);
  import "DPI-C" function void tb_top_close(input int slot);
  import "DPI-C" function int tb_top_decode(
    input string stream,
    input string yuv
  );
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit is_write;
    string name;
  } range_t;

  tb_top_out u_out ();

  gv_apb_bfm u_apb (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  gv_axi_mem u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  tb_top_drain u_drain (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .prdata       (prdata),
      .pready       (pready),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .irq          (irq)
  );

  string case_name = "top";
  string out_dir;
  int errors = 0;
  longint unsigned cycle = 0;
  longint unsigned deadline = 0;
  longint unsigned irq_cycle = 0;
  int next_id = 0;
  int serial = 0;
  bit enabled = 1'b0;
  bit error_irq_seen = 1'b0;
  bit bus_error_irq_seen = 1'b0;
  int non_ok_completions = 0;
  int rd_bursts_at_start = 0;
  int wr_bursts_at_start = 0;
  tb_job pending[$];
  tb_job done[$];
  range_t ranges[$];
  tb_stream_cfg cfg[2];

  // what the testbench expects of each stream's state
  bit ref_valid[2];
  int ref_buf[2];
  bit ref_damaged[2];
  bit damage_unknown[2];

  // a skip-only request of rate control, known only when STATE was read after the picture
  bit skip_next[2];
  bit skip_unknown[2];
  int frame_num[2];
  int pics_since_idr[2];
  int qp6[2];
  tb_stream_cfg ref_cfg[2];
  logic [31:0] ring_ptr[2];

  // a host that stops reading a stream's ring leaves RING_RDPTR where it was
  bit hold_ring[2];
  logic [31:0] ring_rdptr[2];

  always @(posedge clk) cycle <= cycle + 1;

  // what the completions of a run covered
  covergroup completion_cg with function sample (
      int pic_type, int status, int mbs, int qp, int stream
  );
    coverpoint pic_type {bins idr = {PicIdr}; bins p = {PicP}; bins none = {PicNone};}
    coverpoint status {
      bins ok = {StOk};
      bins aborted_queued = {StAbortedQueued};
      bins aborted = {StAborted};
      bins read_error = {StReadError};
      bins ring_error = {StRingError};
      bins ring_full = {StRingFull};
      bins ring_no_room = {StRingNoRoom};
    }
    coverpoint mbs {
      bins mbs_8 = {8};
      bins mbs_16 = {16};
      bins cropped = {35};
      bins qcif = {99};
      bins tall = {272};
      bins wide = {320};
    }
    coverpoint qp {bins zero = {0}; bins middle = {[1 : 50]}; bins top = {51};}
    coverpoint stream {bins main = {0}; bins preview = {1};}
    type_by_qp: cross pic_type, qp;
  endgroup

  completion_cg completions = new();

  // messages
  function automatic void fail(input string message);
    errors++;
    if (errors <= MaxMessages) $display("ERROR: %s: %s", case_name, message);
  endfunction

  function automatic void expect_pic_type(input tb_job job, input int pic_type);
    if (job.pic_type != pic_type)
      fail($sformatf(
           "%s: PIC_TYPE %s, expected %s",
           job.describe(),
           pic_type_name(
               job.pic_type
           ),
           pic_type_name(
               pic_type
           )
           ));
  endfunction

  task automatic finish_run();
    errors += int'(gv_chk_pkg::failures) + int'(u_apb.timeouts);
    errors += u_out.summary();
    u_drain.summary();
    $display("tb_top: %s done at cycle %0d, %0d jobs completed, output in %s", case_name, cycle,
             done.size(), out_dir);
`ifndef VERILATOR
    $display("tb_top: completion coverage of this run %0.1f%%", completions.get_coverage());
`endif
    gv_tb_pkg::end_run(errors);
  endtask

  task automatic fatal(input string message);
    fail(message);
    finish_run();
  endtask

  task automatic setup(input string name);
    case_name = name;
    for (int s = 0; s < 2; s++) begin
      cfg[s] = new();
      ref_cfg[s] = new();
      ring_ptr[s] = '0;
      ring_rdptr[s] = '0;
      hold_ring[s] = 1'b0;
    end
    if (!$value$plusargs("out_dir=%s", out_dir))
      fatal("no +out_dir=FOLDER given for the run's files");
    if (tb_top_mkdir(out_dir) != 0) fatal($sformatf("cannot create %s", out_dir));
  endtask

  // Every APB transfer goes through u_apb from this one process, because Verilator otherwise
  // expands the bus-functional model at every call site and the build takes minutes.
  semaphore apb_lock = new(1);
  localparam int ResetWaits = 1;
  bit after_reset = 1'b0;
  bit apb_pending = 1'b0;
  bit apb_is_write;
  logic [11:0] apb_addr;
  logic [31:0] apb_data;
  logic [3:0] apb_strb;
  logic [31:0] apb_rdata;
  logic apb_slverr;

  initial begin
    forever begin
      wait (apb_pending);
      if (apb_is_write) u_apb.write(apb_addr, apb_data, apb_strb, apb_slverr);
      else u_apb.read(apb_addr, apb_rdata, apb_slverr);
      apb_pending = 1'b0;
    end
  end

  task automatic reg_access(input bit is_write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    int allowed = (is_write && addr == RegJobSubmit && strb[0] && data[0]) ? SubmitWaits : 0;
    int waits;
    apb_lock.get(1);
    apb_is_write = is_write;
    apb_addr = addr;
    apb_data = data;
    apb_strb = strb;
    apb_pending = 1'b1;
    wait (!apb_pending);
    rdata  = apb_rdata;
    slverr = apb_slverr;
    waits  = int'(u_apb.last_wait);
    apb_lock.put(1);
    // the wait states the interface allows, and one more for an access whose
    // setup phase falls in the first cycle after reset
    if (after_reset) begin
      allowed += ResetWaits;
      after_reset = 1'b0;
    end
    if (waits != allowed)
      fail($sformatf(
           "%s of %03h took %0d wait states, expected %0d",
           pick(
               is_write, "write", "read"
           ),
           addr,
           waits,
           allowed
           ));
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    logic slverr;
    reg_access(1'b1, addr, data, 4'hF, unused, slverr);
    if (slverr) fail($sformatf("write of %08h to %03h answered with PSLVERR", data, addr));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    reg_access(1'b0, addr, '0, 4'h0, data, slverr);
    if (slverr) fail($sformatf("read of %03h answered with PSLVERR", addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] mask,
                            input logic [31:0] expected, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf(
           "%s: %03h reads %08h, expected %08h under mask %08h", what, addr, data, expected, mask));
  endtask

  // AXI address ranges the encoder may touch
  function automatic void allow(input bit is_write, input longint unsigned lo,
                                input longint unsigned bytes, input string name);
    range_t range;
    range.lo = lo;
    range.hi = lo + bytes;
    range.is_write = is_write;
    range.name = name;
    ranges.push_back(range);
  endfunction

  function automatic void check_access(input bit is_write, input logic [31:0] addr,
                                       input logic [7:0] len);
    longint unsigned last = longint'(addr) + 16 * (longint'(len) + 1);
    if (pending.size() == 0) begin
      fail($sformatf(
           "AXI %s at %08h with no job queued or running", pick(is_write, "write", "read"), addr));
      return;
    end
    foreach (ranges[i]) begin
      if (ranges[i].is_write == is_write && addr >= ranges[i].lo && last <= ranges[i].hi) return;
    end
    fail($sformatf(
         "AXI %s burst at %08h of %0d beats is outside every buffer of the queued jobs",
         pick(
             is_write, "write", "read"
         ),
         addr,
         len + 1
         ));
  endfunction

  always @(posedge clk) begin
    if (rst_n && m_axi_awvalid && m_axi_awready) check_access(1'b1, m_axi_awaddr, m_axi_awlen);
    if (rst_n && m_axi_arvalid && m_axi_arready) check_access(1'b0, m_axi_araddr, m_axi_arlen);
  end

  // write bursts in flight; a failed one is kept with the running job, the oldest pending
  int unsigned aw_addr [$];
  int unsigned aw_bytes[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_addr.delete();
      aw_bytes.delete();
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_addr.push_back(m_axi_awaddr);
        aw_bytes.push_back(16 * (int'(m_axi_awlen) + 1));
      end
      if (m_axi_bvalid && m_axi_bready && aw_addr.size() != 0) begin
        // assigned, not initialized, because the block is static and an initializer would run
        // only once
        int unsigned addr;
        int unsigned bytes;
        addr  = aw_addr.pop_front();
        bytes = aw_bytes.pop_front();
        if (m_axi_bresp != 0 && pending.size() != 0) note_failed_write(pending[0], addr, bytes);
      end
    end
  end

  function automatic void note_failed_write(input tb_job job, input int unsigned addr,
                                            input int unsigned bytes);
    tb_stream_cfg c = job.cfg;
    job.failed_write_lo.push_back(addr);
    job.failed_write_hi.push_back(addr + bytes - 1);
    for (int b = 0; b < 2; b++)
    if (addr >= c.recon_base[b] && addr < c.recon_base[b] + c.recon_bytes())
      job.recon_write_failed = 1'b1;
    if (c.mode[ModeMmapEn] && addr >= c.mmap_base && addr < c.mmap_base + c.mmap_stride() * c.mb_rows())
      job.mmap_write_failed = 1'b1;
  endfunction

  // reads of whole rows of a plane (0 luma, 1 chroma) of the source (client 0) or of the
  // reference (client 1) fail until the errors are cleared
  task automatic fail_rows(input tb_job job, input int client, input int plane, input int first,
                           input int count, input logic [1:0] resp = RespSlverr);
    tb_stream_cfg c = cfg[job.stream];
    int unsigned  base;
    int unsigned  stride;
    if (client == 0) begin
      base   = plane ? job.src_chroma : job.src_luma;
      stride = c.src_stride;
    end else begin
      base   = c.recon_base[ref_buf[job.stream]] + (plane ? c.recon_stride * c.coded_height() : 0);
      stride = c.recon_stride;
    end
    u_mem.add_error(1'b0, base + 32'(first) * stride, base + 32'(first + count) * stride - 1, resp,
                    1'b1);
    case ({
      client[0], plane[0]
    })
      2'b00:   job.src_luma_failed = '{first, count};
      2'b01:   job.src_chroma_failed = '{first, count};
      2'b10:   job.ref_luma_failed = '{first, count};
      default: job.ref_chroma_failed = '{first, count};
    endcase
  endtask

  // reads of MB rows of the motion map at MMAP_PREV fail until the errors are cleared; the
  // stream's previous picture must have been collected, so that MMAP_PREV is known
  task automatic fail_map_rows(input tb_job job, input int first, input int count,
                               input logic [1:0] resp = RespSlverr);
    tb_stream_cfg c = cfg[job.stream];
    int unsigned  base = u_out.map_prev_base[job.stream];
    u_mem.add_error(1'b0, base + 32'(first) * c.mmap_stride(),
                    base + 32'(first + count) * c.mmap_stride() - 1, resp, 1'b1);
    job.mmap_read_failed = '{first, count};
  endtask

  // contexts
  task automatic program_stream(input int stream, input tb_stream_cfg c);
    logic [31:0] qp_limits = 32'(c.qp_min) | 32'(c.qp_max) << 8 | 32'(c.row_step) << 16;
    reg_write(ctx_addr(stream, CtxSize), 32'(c.height) << 16 | 32'(c.width));
    reg_write(ctx_addr(stream, CtxSrcStride), c.src_stride);
    reg_write(ctx_addr(stream, CtxReconStride), c.recon_stride);
    reg_write(ctx_addr(stream, CtxReconBase0), c.recon_base[0]);
    reg_write(ctx_addr(stream, CtxReconBase1), c.recon_base[1]);
    reg_write(ctx_addr(stream, CtxMmapBase), c.mmap_base);
    reg_write(ctx_addr(stream, CtxRoiBase), c.roi_base);
    reg_write(ctx_addr(stream, CtxRingBase), c.ring_base);
    reg_write(ctx_addr(stream, CtxRingSize), c.ring_size);
    reg_write(ctx_addr(stream, CtxSliceCap), 32'(c.slice_cap));
    reg_write(ctx_addr(stream, CtxIdrPeriod), 32'(c.idr_period));
    reg_write(ctx_addr(stream, CtxMode), 32'(c.mode));
    reg_write(ctx_addr(stream, CtxQpLimits), qp_limits);
    reg_write(ctx_addr(stream, CtxRcTarget), c.rc_target);
    reg_write(ctx_addr(stream, CtxRcBucket), c.rc_bucket);
    reg_write(ctx_addr(stream, CtxRcCtrl), c.rc_ctrl);
    reg_write(ctx_addr(stream, CtxRcIdr), c.rc_idr);
    reg_write(ctx_addr(stream, CtxPreGain), c.pre_gain);
    reg_write(ctx_addr(stream, CtxPreStillOffset), c.pre_still_offset);
    reg_write(ctx_addr(stream, CtxPreMotionOffset), c.pre_motion_offset);
    reg_write(ctx_addr(stream, CtxPreFloor), c.pre_floor);
    reg_write(ctx_addr(stream, CtxWakeThreshold), c.wake_threshold);
    // left at their reset values unless a case changes them, so that the reset values are used
    if (c.pre_hist != PreHistReset) reg_write(ctx_addr(stream, CtxPreHist), c.pre_hist);
    if (c.pre_cold != PreColdReset) reg_write(ctx_addr(stream, CtxPreCold), c.pre_cold);
    expect_reg(ctx_addr(stream, CtxSize), '1, 32'(c.height) << 16 | 32'(c.width),
               "context read back");
    cfg[stream] = c;
    for (int b = 0; b < 2; b++) begin
      allow(1'b1, c.recon_base[b], c.recon_bytes(), "recon");
      allow(1'b0, c.recon_base[b], c.recon_bytes(), "reference");
    end
    allow(1'b1, c.ring_base, c.ring_size, "ring");
    if (c.mode[ModeMmapEn]) begin
      allow(1'b1, c.mmap_base, c.mmap_stride() * c.mb_rows(), "mmap");
      allow(1'b0, c.mmap_base, c.mmap_stride() * c.mb_rows(), "mmap");
      for (int unsigned i = 0; i < c.mmap_stride() * c.mb_rows(); i++) begin
        u_mem.write_byte(c.mmap_base + i, u_out.MmapPoison);
        u_out.map_shadow[c.mmap_base+i] = u_out.MmapPoison;
      end
    end
    if (c.mode[ModeRoiEn])
      allow(1'b0, c.roi_base, 16 * ((c.mb_cols() + 127) / 128) * c.mb_rows(), "roi");
  endtask

  // sources, each job in its own slot, with junk between the width and the stride
  task automatic store_plane(input int unsigned base, input int stride, input int width,
                             input int rows, input byte unsigned data[]);
    for (int row = 0; row < rows; row++) begin
      for (int col = 0; col < stride; col += 16) begin
        logic [127:0] beat;
        for (int lane = 0; lane < 16; lane++)
        beat[8*lane+:8] = (col + lane < width) ? data[row*width+col+lane] : 8'($urandom);
        u_mem.write_beat_data(base + 32'(row * stride + col), beat, '1);
      end
    end
  endtask

  function automatic tb_job new_job(input int stream, input tb_picture pic, input int qp,
                                    input string label);
    tb_job job = new();
    job.serial = serial++;
    job.stream = stream;
    job.pic = pic;
    job.qp = qp;
    job.label = label;
    job.src_luma = SourceBase + 32'(job.serial % 64) * SourceSlot;
    job.src_chroma = job.src_luma + SourceChroma;

    // a source whose luma plane is larger than the chroma offset would be
    // partly overwritten by its own chroma, so it goes to a wider slot
    if (cfg[stream].src_stride * cfg[stream].height > SourceChroma) begin
      job.src_luma   = WideSourceBase + 32'(job.serial % 8) * WideSourceSlot;
      job.src_chroma = job.src_luma + WideSourceChroma;
    end
    return job;
  endfunction

  task automatic load_source(input tb_job job);
    tb_stream_cfg c = cfg[job.stream];
    int slot;
    store_plane(job.src_luma, c.src_stride, c.width, c.height, job.pic.luma);
    store_plane(job.src_chroma, c.src_stride, c.width, c.height / 2, job.pic.chroma);
    slot = tb_top_open($sformatf("%s/src_%0d.yuv", out_dir, job.serial), "wb");
    foreach (job.pic.luma[i]) tb_top_put(slot, job.pic.luma[i]);
    foreach (job.pic.chroma[i]) tb_top_put(slot, job.pic.chroma[i]);
    tb_top_close(slot);
  endtask

  // frame index of a sequence written by the content generator into the run folder
  function automatic tb_picture generated(input string name, input int width, input int height,
                                          input int index, input int seed);
    string folder = {out_dir, "/content"};
    string path = $sformatf("%s/%s_%0dx%0d.nv12", folder, name, width, height);
    tb_picture pic = new(width, height);
    int slot;
    int value = 0;
    if (!tb_top_exists(path)) begin
      void'($system(
          $sformatf(
              "python3 dv/tests/cases/gen_cases.py %s --size %0dx%0d --frames %0d --seed %0d --case %s > /dev/null",
              folder,
              width,
              height,
              GeneratedFrames,
              seed,
              name
          )
      ));
    end
    slot = tb_top_open(path, "rb");
    for (int i = 0; i < index * width * height * 3 / 2 && value >= 0; i++) value = tb_top_get(slot);
    foreach (pic.luma[i]) begin
      value = tb_top_get(slot);
      pic.luma[i] = byte'(value);
    end
    foreach (pic.chroma[i]) begin
      value = tb_top_get(slot);
      pic.chroma[i] = byte'(value);
    end
    tb_top_close(slot);
    if (slot < 0 || value < 0)
      fail($sformatf(
           "content %s has no frame %0d at %0dx%0d in %s", name, index, width, height, path));
    return pic;
  endfunction

  function automatic logic [31:0] job_ctrl(input tb_job job);
    return 32'(job.stream) << JobCtrlStream | 32'(job.force_idr) << JobCtrlForceIdr |
        32'(job.qp) << JobCtrlQpLsb;
  endfunction

  task automatic write_job_window(input tb_job job);
    reg_write(RegJobSrcLuma, job.src_luma);
    reg_write(RegJobSrcChroma, job.src_chroma);
    reg_write(RegJobCtrl, job_ctrl(job));
    reg_write(RegJobSubmit, 32'h1);
  endtask

  function automatic longint unsigned job_bound(input tb_job job);
    if (job.cycle_bound != 0) return job.cycle_bound;
    return longint'(JobCyclesBase + JobCyclesPerMb * job.cfg.mb_cols() * job.cfg.mb_rows());
  endfunction

  function automatic void start_clock();
    if (pending.size() == 0 || !enabled) return;
    deadline = cycle + job_bound(pending[0]);
    rd_bursts_at_start = int'(u_mem.rd_bursts);
    wr_bursts_at_start = int'(u_mem.wr_bursts);
  endfunction

  // A job that must be accepted. It counts as pending from the JOB_SUBMIT write on, because
  // the encoder may start on it before SUBMIT_STATUS is read.
  task automatic submit(input tb_job job);
    logic [31:0] status;
    tb_stream_cfg c = cfg[job.stream];
    string what;
    job.cfg = c;
    job.id = next_id;
    job.submit_cycle = cycle;
    job.ring_held = hold_ring[job.stream];
    job.ring_rdptr = ring_rdptr[job.stream];
    load_source(job);
    allow(1'b0, job.src_luma, c.src_stride * c.height, $sformatf("source %0d", job.serial));
    allow(1'b0, job.src_chroma, c.src_stride * c.height / 2, $sformatf("source %0d", job.serial));
    pending.push_back(job);
    if (pending.size() == 1) start_clock();
    write_job_window(job);
    reg_read(RegSubmitStatus, status);
    what = status_name(int'(status[3:0]));
    if (!status[SubmitAccepted] || status[3:0] != 0)
      fatal($sformatf("%s: SUBMIT_STATUS %08h (%s), expected accepted", job.describe(), status, what
            ));
    if (int'(status[15:8]) != job.id)
      fail($sformatf("%s: SUBMIT_STATUS.JOB_ID %0d, expected %0d", job.label, status[15:8], job.id
           ));
    next_id = (job.id + 1) % 256;
  endtask

  // a submission that must be rejected with code
  task automatic submit_reject(input tb_job job, input int code, input string what);
    logic [31:0] status;
    job.cfg = cfg[job.stream];
    write_job_window(job);
    reg_read(RegSubmitStatus, status);
    if (status[SubmitAccepted] || int'(status[3:0]) != code)
      fail($sformatf(
           "submission with %s: SUBMIT_STATUS %08h, expected rejection %s",
           what,
           status,
           status_name(
               code
           )
           ));
    if (status[SubmitAccepted]) begin
      job.id  = int'(status[15:8]);
      next_id = (job.id + 1) % 256;
      pending.push_back(job);
    end else if (int'(status[15:8]) != (next_id + 255) % 256 && next_id != 0) begin
      fail($sformatf(
           "submission with %s: JOB_ID %0d after a rejection, expected %0d kept",
           what,
           status[15:8],
           (next_id + 255) % 256
           ));
    end
  endtask

  task automatic request_abort(input tb_job job);
    logic [31:0] result;
    reg_write(RegJobAbort, 32'(job.id));
    reg_read(RegAbortStatus, result);
    job.abort_result = int'(result[1:0]);
  endtask

  // a job aborted in the queue never reads its source
  function automatic void forbid_source(input tb_job job);
    for (int i = ranges.size() - 1; i >= 0; i--)
    if (ranges[i].name == $sformatf("source %0d", job.serial)) ranges.delete(i);
  endfunction

  task automatic abort(input tb_job job, input int expected);
    request_abort(job);
    job.abort_kind = expected;
    if (job.abort_result != expected)
      fail($sformatf(
           "%s: ABORT_STATUS %0d, expected %0d", job.describe(), job.abort_result, expected));
    if (expected == AbortQueued) forbid_source(job);
  endtask

  // An abort whose outcome the case cannot foresee. The result read back decides what the job
  // must complete with, and 0 is left to the case, which alone knows whether the job was done.
  task automatic abort_either(input tb_job job);
    request_abort(job);
    job.abort_kind = (job.abort_result == AbortQueued) ? AbortQueued : AbortRunning;
    if (job.abort_result == 3)
      fail($sformatf("%s: ABORT_STATUS 3, not a defined result", job.describe()));
    if (job.abort_kind == AbortQueued) forbid_source(job);
  endtask

  task automatic enable(input bit on);
    reg_write(RegCtrl, 32'(on));
    enabled   = on;
    servicing = on;
    start_clock();
  endtask

  // polls STATUS.BUSY, which is set from the hand-over of a job to its completion
  task automatic wait_busy(input tb_job job, input int limit);
    logic [31:0] status;
    for (int waited = 0; waited < limit; waited += 16) begin
      reg_read(RegStatus, status);
      if (status[StatusBusy]) return;
      repeat (16) @(posedge clk);
    end
    fatal($sformatf(
          "%s: STATUS.BUSY still 0 %0d cycles after submission, expected the job to run",
          job.describe(),
          limit
          ));
  endtask

  // the completion FIFO, emptied by its own process after each interrupt once the encoder is
  // enabled
  bit servicing = 1'b0;
  bit checking = 1'b0;
  bit paused = 1'b0;
  bit in_service = 1'b0;

  // completions pile up in the FIFO while the service is paused, so the watchdog waits too
  task automatic pause_service();
    paused = 1'b1;
    servicing = 1'b0;
    while (in_service) @(posedge clk);
  endtask

  task automatic resume_service();
    paused = 1'b0;
    servicing = enabled;
    start_clock();
  endtask

  always begin
    wait (servicing && irq === 1'b1);
    in_service = 1'b1;
    service();
    in_service = 1'b0;
    @(posedge clk);
  end

  task automatic service();
    logic [31:0] irq_status;
    irq_cycle = cycle;
    reg_read(RegIrqStatus, irq_status);
    reg_write(RegIrqStatus, irq_status & (32'(1) << IrqDone | 32'(1) << IrqError));
    if (irq_status[IrqError]) error_irq_seen = 1'b1;
    if (irq_status[IrqBusError]) bus_error_irq_seen = 1'b1;
    forever begin
      bit got;
      pop_completion(got);
      if (!got) break;
    end
  endtask

  task automatic wait_job(input tb_job job);
    while (!job.checked) @(posedge clk);
  endtask

  // every completion popped, and the interrupt of the last ones serviced
  task automatic drain();
    while (pending.size() != 0 || checking || in_service || (servicing && irq === 1'b1))
      @(posedge clk);
  endtask

  task automatic pop_completion(output bit got);
    logic [31:0] info;
    logic [31:0] value[5];
    tb_job job;
    reg_read(RegCplInfo, info);
    got = info[CplValidBit];
    if (!got) return;
    reg_read(RegCplBytes, value[0]);
    reg_read(RegCplRingStart, value[1]);
    reg_read(RegCplSlices, value[2]);
    reg_read(RegCplFillers, value[3]);
    reg_read(RegCplMbs, value[4]);
    reg_write(RegCplPop, 32'h1);
    if (pending.size() == 0) begin
      fail($sformatf("completion %08h with no job pending", info));
      return;
    end
    job = pending.pop_front();
    start_clock();
    job.done_cycle = irq_cycle;
    job.status = int'(info[15:12]);
    job.pic_type = int'(info[17:16]);
    job.ref_buf = int'(info[CplRefBufBit]);
    job.wake = info[CplWakeBit];
    job.bytes = int'(value[0]);
    job.ring_start_word = value[1];
    job.ring_start = int'(value[1] & RingOffsetMask);
    job.slices = int'(value[2][15:0]);
    job.fillers = int'(value[3][14:0]);
    job.mbs = int'(value[4][14:0]);
    if (int'(info[7:0]) != job.id || int'(info[CplStreamBit]) != job.stream)
      fail($sformatf(
           "%s: completion names job %0d of stream %0d, expected job %0d in order",
           job.describe(),
           info[7:0],
           info[CplStreamBit],
           job.id
           ));
    $display("tb_top: %s: %s %s, %0d bytes at %0d, %0d slices, %0d MBs, %0d fillers, cycle %0d",
             job.describe(), status_name(job.status), pic_type_name(job.pic_type), job.bytes,
             job.ring_start, job.slices, job.mbs, job.fillers, cycle);
    checking = 1'b1;
    check_completion(job);
    checking = 1'b0;
    job.checked = 1'b1;
    done.push_back(job);
  endtask

  function automatic bit later_job_of(input int stream);
    foreach (pending[i]) if (pending[i].stream == stream) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int expected_type(input tb_job job);
    tb_stream_cfg r = ref_cfg[job.stream];
    tb_stream_cfg c = job.cfg;
    int s = job.stream;
    if (!ref_valid[s] || job.force_idr || ref_damaged[s]) return PicIdr;
    if (c.idr_period != 0 && pics_since_idr[s] + 1 >= c.idr_period) return PicIdr;
    if (c.width != r.width || c.height != r.height || c.recon_stride != r.recon_stride ||
        c.recon_base[0] != r.recon_base[0] || c.recon_base[1] != r.recon_base[1])
      return PicIdr;
    if (skip_next[s]) return PicSkipOnly;
    return PicP;
  endfunction

  function automatic bit status_allowed(input tb_job job);
    case (job.abort_kind)
      AbortQueued: return job.status == StAbortedQueued;
      AbortRunning:
      return (job.abort_result == 2) ? (job.status inside {StAborted, StOk}) : job.status == StOk;
      default: return job.status == job.expect_status;
    endcase
  endfunction

  function automatic string expected_status(input tb_job job);
    if (job.abort_kind == AbortQueued) return "ABORTED_QUEUED";
    if (job.abort_kind == AbortRunning && job.abort_result == 2) return "ABORTED or OK";
    return status_name(job.expect_status);
  endfunction

  task automatic check_completion(input tb_job job);
    int s = job.stream;
    tb_stream_cfg c = job.cfg;
    int total = c.mb_cols() * c.mb_rows();
    bit coded = !(job.status inside {StAbortedQueued, StRingNoRoom});
    bit published = coded && job.status != StRingError;
    int type_expected = coded ? expected_type(job) : PicNone;
    int buf_expected = (coded && ref_valid[s]) ? 1 - ref_buf[s] : ref_buf[s];
    string what = job.describe();
    logic [31:0] state;
    logic [31:0] wrptr;
    bit rate_qp6 = c.mode[ModeRcEn] && coded;
    logic [31:0] left_to_model = rate_qp6 ? 32'h0000_7FF0 : 32'h0000_0030;

    completions.sample(job.pic_type, job.status, total, job.qp, s);
    if (job.status != StOk) non_ok_completions++;
    if (!status_allowed(job))
      fail({what, ": status ", status_name(job.status), ", expected ", expected_status(job)});
    if (damage_unknown[s] && coded && job.pic_type inside {PicIdr, PicP})
      type_expected = job.pic_type;
    if (skip_unknown[s] && type_expected inside {PicP, PicSkipOnly} &&
        job.pic_type inside {PicP, PicSkipOnly})
      type_expected = job.pic_type;
    if (job.pic_type != type_expected)
      fail($sformatf(
           "%s: PIC_TYPE %s, expected %s",
           what,
           pic_type_name(
               job.pic_type
           ),
           pic_type_name(
               type_expected
           )
           ));
    if (job.ref_buf != buf_expected)
      fail($sformatf("%s: REF_BUF %0d, expected %0d", what, job.ref_buf, buf_expected));
    if (job.wake && (c.wake_threshold == 0 || c.wake_threshold > total))
      fail($sformatf("%s: WAKE set with WAKE_THRESHOLD %0d", what, c.wake_threshold));
    if (!published && job.status != StRingError && job.bytes != 0)
      fail($sformatf("%s: %0d bytes with status %s", what, job.bytes, status_name(job.status)));
    if (job.status == StOk && (job.mbs != total || job.fillers != 0))
      fail($sformatf(
           "%s: CPL_MBS %0d and CPL_FILLERS %0d, expected %0d and 0",
           what,
           job.mbs,
           job.fillers,
           total
           ));
    // committed fillers of failed reads count on top of those of the close
    if (job.status inside {StAborted, StRingFull} && (job.mbs + job.fillers < total ||
        job.mbs + job.fillers > total + (job.read_faults() ? job.mbs : 0)))
      fail($sformatf(
           "%s: %s with CPL_MBS %0d and CPL_FILLERS %0d, expected %0d MBs in all",
           what,
           status_name(
               job.status
           ),
           job.mbs,
           job.fillers,
           total
           ));

    // CPL_RING_START has no wrap bit
    if (job.ring_start_word[31])
      fail($sformatf("%s: CPL_RING_START %08h, expected bit 31 clear", what, job.ring_start_word));
    job.ring_before = ring_ptr[s];
    if (published) begin
      if (job.ring_start != int'(ring_ptr[s] & RingOffsetMask))
        fail($sformatf(
             "%s: CPL_RING_START %0d, expected %0d",
             what,
             job.ring_start,
             ring_ptr[s] & RingOffsetMask
             ));
      ring_ptr[s] = advance(ring_ptr[s], job.bytes, c.ring_size);
      u_out.collect(job);
    end else if (coded) begin
      u_out.read_mmap(job);
    end

    // stream state as the interface defines it
    if (coded) begin
      ref_valid[s] = 1'b1;
      ref_buf[s] = buf_expected;
      skip_next[s] = 1'b0;
      skip_unknown[s] = c.mode[ModeRcEn];
      frame_num[s] = (job.pic_type == PicIdr) ? 0 : (frame_num[s] + 1) % 65536;
      pics_since_idr[s] = (job.pic_type == PicIdr) ? 0 : pics_since_idr[s] + 1;
      qp6[s] = 6 * job.qp;
      ref_cfg[s] = c;
      ref_damaged[s] = job.status inside {StAborted, StWriteError, StRingError, StRingFull};
    end
    damage_unknown[s] = coded && job.status == StReadError;
    if (!later_job_of(s)) begin
      reg_read(ctx_addr(s, CtxState), state);
      job.state_read = 1'b1;
      job.state_seen = state;
      if (skip_unknown[s]) begin
        skip_next[s] = state[StateSkipNext];
        skip_unknown[s] = 1'b0;
      end
      if (damage_unknown[s]) begin
        ref_damaged[s] = state[StateRefDamaged];
        damage_unknown[s] = 1'b0;
      end
      // MMAP_HIST, PREV_STILL and a QP6 set by rate control are compared with the model
      if ((state & ~left_to_model) !== ({16'(frame_num[s]), 1'b0, 9'(qp6[s]), 2'b00, skip_next[s],
                     ref_damaged[s], 1'(ref_buf[s]), ref_valid[s]} & ~left_to_model))
        fail($sformatf(
             "%s: STATE %08h, expected FRAME_NUM %0d QP6 %0d DAMAGED %0d REF_BUF %0d VALID %0d",
             what,
             state,
             frame_num[s],
             qp6[s],
             ref_damaged[s],
             ref_buf[s],
             ref_valid[s]
             ));
      reg_read(ctx_addr(s, CtxNoiseFloor), job.floor_seen);
      job.floor_read = 1'b1;
      reg_read(ctx_addr(s, CtxRingWrptr), wrptr);
      if (wrptr !== ring_ptr[s])
        fail($sformatf(
             "%s: RING_WRPTR %08h, expected %08h after %0d bytes",
             what,
             wrptr,
             ring_ptr[s],
             job.bytes
             ));
    end
    if (!hold_ring[s]) release_ring(s);
    if (job.status != StAbortedQueued) u_out.run_model(job);

    // QP6 of a picture under rate control, from the model
    if (rate_qp6 && job.modelled) begin
      if (job.state_read && state_qp6(state) != u_out.model_qp6())
        fail($sformatf("%s: STATE.QP6 %0d, model %0d", what, state_qp6(state), u_out.model_qp6()));
      qp6[s] = u_out.model_qp6();
    end else if (rate_qp6 && job.state_read) begin
      qp6[s] = state_qp6(state);
    end
  endtask

  // the host has read the stream's ring up to the end of its last picture
  task automatic release_ring(input int stream);
    reg_write(ctx_addr(stream, CtxRingRdptr), ring_ptr[stream]);
    ring_rdptr[stream] = ring_ptr[stream];
  endtask

  function automatic logic [31:0] advance(input logic [31:0] pointer, input int bytes,
                                          input int unsigned size);
    longint unsigned offset = longint'(pointer & RingOffsetMask) + longint'(bytes);
    logic [31:0] wrap = pointer & RingWrapBit;
    while (offset >= size) begin
      offset -= size;
      wrap ^= RingWrapBit;
    end
    return wrap | 32'(offset);
  endfunction

  task automatic close_streams();
    u_out.close_streams();
  endtask

  // after a reset of the block, or RESET_STATE of a stream
  function automatic void forget_stream(input int stream);
    ref_valid[stream] = 1'b0;
    ref_buf[stream] = 0;
    ref_damaged[stream] = 1'b0;
    damage_unknown[stream] = 1'b0;
    skip_next[stream] = 1'b0;
    skip_unknown[stream] = 1'b0;
    frame_num[stream] = 0;
    pics_since_idr[stream] = 0;
    qp6[stream] = 0;
    ring_ptr[stream] = '0;
    ring_rdptr[stream] = '0;
    hold_ring[stream] = 1'b0;
    u_out.new_epoch(stream);
  endfunction

  function automatic void forget_all();
    pending.delete();
    ranges.delete();
    next_id   = 0;
    enabled   = 1'b0;
    servicing = 1'b0;
    for (int s = 0; s < 2; s++) begin
      forget_stream(s);
      cfg[s] = new();
    end
  endfunction

  task automatic watchdog_expired();
    tb_job job = pending[0];
    logic [31:0] status;
    int reads = int'(u_mem.rd_bursts) - rd_bursts_at_start;
    int writes = int'(u_mem.wr_bursts) - wr_bursts_at_start;
    reg_read(RegStatus, status);
    fatal($sformatf(
          "%s: expected a completion within %0d cycles, seen none (STATUS %03h: BUSY %0b, %0d queued; %0d AXI reads and %0d writes meanwhile)",
          job.describe(),
          job_bound(
              job
          ),
          status[9:0],
          status[StatusBusy],
          status[3:1],
          reads,
          writes
          ));
  endtask

  // checks that hold at the end of every case
  function automatic void final_checks();
    if (pending.size() != 0) fail($sformatf("%0d jobs still pending at the end", pending.size()));
    if ((non_ok_completions != 0) != error_irq_seen)
      fail($sformatf(
           "IRQ_STATUS.ERROR %0s with %0d completions other than OK",
           pick(
               error_irq_seen, "seen", "never seen"
           ),
           non_ok_completions
           ));
  endfunction

endmodule
