module tb_s4;
  import gv_pkg::*;
  import gv_tb_pkg::*;
  import gv_cavlc_syn_pkg::*;

  // I16x16 filler MB: mb_type 3, DC chroma, mb_qp_delta 0, coeff_token of nC 0
  localparam int FillerCode = 8'h27;
  localparam int AbortCols = 40;
  localparam int AbortRows = 24;
  localparam int TcLumaBottom = 0;
  localparam int TcLumaRight = 4;
  localparam int TcCbBottom = 8;
  localparam int TcCbRight = 10;
  localparam int TcCrBottom = 12;
  localparam int TcCrRight = 14;
  localparam int ClockHalf = 5;
  localparam int StallLimit = 200_000;
  localparam int CycleLimit = 20_000_000;
  localparam int DcPred = 2;
  localparam int NoCap = 0;
  localparam int StartCodeBytes = 4;
  localparam logic [AddrW-1:0] RingBase = 32'h0800_0040;

  import "DPI-C" function int tb_s4_open(input string path);
  import "DPI-C" function void tb_s4_put(input int value);
  import "DPI-C" function void tb_s4_close();
  import "DPI-C" function int tb_s4_decode(input string path);

  // one MB as sent, with the bits the C writer gives for it
  class mb_item;
    int addr;
    int syn[SynSize];
    int lvl[LevelCount];
    int tc[TcSize];
    bit bits[];
    int align_pos;
    gv_mb_rec_t rec;
    string history;
  endclass

  class pic_item;
    gv_pic_t pic;
    mb_item committed[$];
    logic [31:0] start_ptr;
    logic [31:0] end_ptr;
    bit published;
    int done_bytes;
    int done_slices;
    int done_mbs;
    int replays_cap;
    int replays_pcm;
    longint acct_bytes;
    int abort_at = -1;
    int fillers;
  endclass

  logic clk;
  logic rst_n;

  gv_mbsyn_if syn_if ();
  gv_bits_if bits_if ();
  gv_pic_if pic_if ();
  gv_commit_if commit_if ();
  gv_wr_if ring_wr ();
  gv_wr_if recon_wr ();
  gv_wr_if mmap_wr ();
  gv_ring_if ring_if ();
  gv_acct_if acct_if ();
  gv_picdone_if done_if ();
  gv_axi_wr_if axi ();
  gv_err_if err ();
  gv_flush_if flush_if ();
  logic close_req;
  logic wdma_idle;

  gv_cavlc u_cavlc (
      .clk     (clk),
      .rst_n   (rst_n),
      .syn_in  (syn_if.dst),
      .bits_out(bits_if.src)
  );

  gv_bsw u_bsw (
      .clk       (clk),
      .rst_n     (rst_n),
      .pic_in    (pic_if.dst),
      .bits_in   (bits_if.dst),
      .commit_out(commit_if.src),
      .ring_wr   (ring_wr.client),
      .ring      (ring_if.writer),
      .acct      (acct_if.src),
      .done      (done_if.src),
      .flush     (flush_if.dst),
      .close_req (close_req)
  );

  gv_wdma u_wdma (
      .clk     (clk),
      .rst_n   (rst_n),
      .recon_wr(recon_wr),
      .ring_wr (ring_wr),
      .mmap_wr (mmap_wr),
      .axi     (axi),
      .err     (err),
      .idle    (wdma_idle)
  );

  // idle write clients
  assign recon_wr.req_valid = 1'b0;
  assign recon_wr.req = '0;
  assign recon_wr.wvalid = 1'b0;
  assign recon_wr.wdata = '0;
  assign recon_wr.wstrb = '0;
  assign recon_wr.wlast = 1'b0;
  assign mmap_wr.req_valid = 1'b0;
  assign mmap_wr.req = '0;
  assign mmap_wr.wvalid = 1'b0;
  assign mmap_wr.wdata = '0;
  assign mmap_wr.wstrb = '0;
  assign mmap_wr.wlast = 1'b0;

  gv_axi_wr_mem u_wr_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (axi)
  );

  int seed;
  int errors;
  int cycle;
  int last_progress;
  string out_dir;
  string stream_path;
  int ring_size;
  int mbs_sent;
  int mbs_committed;
  int cap_replays;
  int pcm_replays;
  int slices_seen;
  int fillers_seen;
  int bytes_seen;
  int kind_count[5];
  int max_nal_bytes;
  int wraps;
  bit verbose;
  bit intra_only;
  int missing_runs;

  pic_item finished[$];
  gv_commit_t commits[$];

  initial begin
    clk = 1'b0;
    forever #ClockHalf clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress > StallLimit || cycle > CycleLimit) begin
      $display("ERROR: watchdog at cycle %0d (%0d MBs sent, %0d committed)", cycle, mbs_sent,
               mbs_committed);
      gv_tb_pkg::end_run(errors + 1);
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // level buffer, answered one cycle after the address
  logic signed [LevelW-1:0] level_buffer[LevelCount];

  always_ff @(posedge clk) begin
    if (int'(syn_if.lvl_addr) < LevelCount) syn_if.lvl_data <= level_buffer[syn_if.lvl_addr];
    else syn_if.lvl_data <= '0;
  end

  // commit reports
  always @(posedge clk) begin
    if (rst_n && commit_if.valid) begin
      commits.push_back(commit_if.commit);
      last_progress = cycle;
    end
  end

  // accounting totals
  longint acct_bytes_total;
  always @(posedge clk) begin
    if (rst_n && acct_if.valid) acct_bytes_total += longint'(acct_if.bytes);
  end

  // ring registers as the host sees them
  logic [31:0] wr_ptr;
  logic [31:0] rd_ptr;
  logic [31:0] last_publish;
  int publishes;

  always @(posedge clk) begin
    if (rst_n && ring_if.publish) begin
      if (ring_if.publish_stream != STREAM_MAIN) fail("publish on the preview stream");
      wr_ptr <= ring_if.publish_ptr;
      last_publish = ring_if.publish_ptr;
      publishes++;
    end
  end

  always_comb begin
    ring_if.wr_ptr[STREAM_MAIN] = wr_ptr;
    ring_if.rd_ptr[STREAM_MAIN] = rd_ptr;
    ring_if.wr_ptr[STREAM_PREVIEW] = '0;
    ring_if.rd_ptr[STREAM_PREVIEW] = '0;
  end

  // level generation
  function automatic int gen_level(int style);
    int magnitude;
    if (style == 0) magnitude = chance(75) ? 1 : urange(2, 3);
    else if (style == 1) magnitude = chance(50) ? urange(1, 15) : urange(16, 200);
    else magnitude = chance(60) ? LevelClamp : urange(1, LevelClamp);
    return chance(50) ? -magnitude : magnitude;
  endfunction

  function automatic void gen_levels(input int kind, output int lvl[LevelCount]);
    int style;
    int density;
    int pick;
    pick = urange(0, 99);
    style = pick < 55 ? 0 : pick < 92 ? 1 : 2;
    density = urange(0, 3);
    for (int i = 0; i < LevelCount; i++) lvl[i] = urange(0, 3) < density ? gen_level(style) : 0;
    if (kind == MB_I_PCM) for (int i = 0; i < PcmSamples; i++) lvl[i] = urange(0, 255);
  endfunction

  // MB kinds per slice type; prediction modes are DC, so any neighbourhood decodes
  function automatic int gen_kind(bit idr);
    int pick;
    pick = urange(0, 99);
    if (idr) return pick < 40 ? MB_I16 : pick < 94 ? MB_I4 : MB_I_PCM;
    if (pick < 30) return MB_P_SKIP;
    if (pick < 70) return MB_P_L0;
    if (pick < 82) return MB_I16;
    if (pick < 97) return MB_I4;
    return MB_I_PCM;
  endfunction

  function automatic void gen_syntax(input int kind, input bit idr, output int syn[SynSize]);
    for (int i = 0; i < SynSize; i++) syn[i] = 0;
    syn[SynKind] = kind;
    syn[SynSliceI] = int'(idr);
    syn[SynI16Mode] = DcPred;
    syn[SynChromaMode] = 0;
    syn[SynMvdX] = chance(90) ? urange(-16, 16) : urange(-512, 511);
    syn[SynMvdY] = chance(90) ? urange(-16, 16) : urange(-256, 255);
    syn[SynCbpLuma] = kind == MB_I16 ? (chance(50) ? 15 : 0) : urange(0, 15);
    syn[SynCbpChroma] = urange(0, 2);
    for (int b = 0; b < 16; b++) begin
      syn[SynI4Prev+b] = 1;
      syn[SynI4Rem+b]  = 0;
    end
  endfunction

  function automatic bit codes_qp_delta(input int syn[SynSize]);
    if (syn[SynKind] == MB_I16) return 1'b1;
    if (syn[SynKind] == MB_P_SKIP || syn[SynKind] == MB_I_PCM) return 1'b0;
    return syn[SynCbpLuma] != 0 || syn[SynCbpChroma] != 0;
  endfunction

  // picture state of the sending side
  gv_pic_t pic;
  int cols;
  int rows;
  int mb_total;
  int slice_first;
  int qp_now;
  int epoch;

  // the writer drops chunks of another epoch, as after a sequencer flush
  assign flush_if.flush = 1'b0;
  assign flush_if.epoch = EpochW'(epoch);
  int pic_tc[][TcSize];

  // neighbour totals and availability as the decoder derives them, inside the slice
  function automatic void set_context(inout int syn[SynSize], input int addr);
    int x;
    int y;
    bit left;
    bit above;
    x = addr % cols;
    y = addr / cols;
    left = x > 0 && addr - 1 >= slice_first;
    above = y > 0 && addr - cols >= slice_first;
    syn[SynLeftAvail] = int'(left);
    syn[SynAboveAvail] = int'(above);
    for (int i = 0; i < 4; i++) begin
      syn[SynAboveTc+i] = above ? pic_tc[addr-cols][TcLumaBottom+i] : 0;
      syn[SynLeftTc+i]  = left ? pic_tc[addr-1][TcLumaRight+i] : 0;
    end
    for (int i = 0; i < 2; i++) begin
      syn[SynAboveTc+NbrCb+i] = above ? pic_tc[addr-cols][TcCbBottom+i] : 0;
      syn[SynAboveTc+NbrCr+i] = above ? pic_tc[addr-cols][TcCrBottom+i] : 0;
      syn[SynLeftTc+NbrCb+i]  = left ? pic_tc[addr-1][TcCbRight+i] : 0;
      syn[SynLeftTc+NbrCr+i]  = left ? pic_tc[addr-1][TcCrRight+i] : 0;
    end
  endfunction

  // context, QP and bits of an MB; a slice starts at the QP of its first MB, which codes a zero delta
  function automatic void prepare(mb_item item, bit first);
    int words [ MaxBits];
    int info  [InfoSize];
    int count;
    int low;
    int high;
    set_context(item.syn, item.addr);
    item.syn[SynQpDelta] = 0;
    if (!first && codes_qp_delta(item.syn)) begin
      if (chance(70)) begin
        low  = qp_now - 26 < 0 ? 0 : qp_now - 26;
        high = qp_now + 25 > int'(QpMax) ? int'(QpMax) : qp_now + 25;
      end else begin
        low  = qp_now - 3 < 0 ? 0 : qp_now - 3;
        high = qp_now + 3 > int'(QpMax) ? int'(QpMax) : qp_now + 3;
      end
      item.rec.qp = QpW'(chance(40) ? qp_now : urange(low, high));
      item.syn[SynQpDelta] = int'(item.rec.qp) - qp_now;
    end else if (!first) begin
      item.rec.qp = QpW'(qp_now);
    end
    item.rec.first_in_slice = first;
    item.rec.slice_first_mb = MbAddrW'(slice_first);
    item.rec.epoch = EpochW'(epoch);
    item.rec.force_pcm = item.syn[SynKind] == MB_I_PCM;
    count = gv_cavlc_write(item.syn, item.lvl, words, item.tc, info);
    if (count < 0) begin
      fail($sformatf("model rejected MB %0d", item.addr));
      count = 0;
    end
    item.bits = new[count];
    for (int i = 0; i < count; i++) item.bits[i] = words[i][0];
    item.align_pos = info[InfoAlignPos];
  endfunction

  function automatic mb_item new_mb(int addr);
    mb_item item;
    int kind;
    item = new();
    item.addr = addr;
    kind = gen_kind(pic.pic_type == PIC_IDR);
    gen_syntax(kind, pic.pic_type == PIC_IDR, item.syn);
    gen_levels(kind, item.lvl);
    item.rec = '0;
    item.rec.mb_addr = MbAddrW'(addr);
    item.rec.mb_x = MbXW'(addr % cols);
    item.rec.mb_y = MbYW'(addr / cols);
    item.rec.pic_type = pic.pic_type;
    item.rec.stream = STREAM_MAIN;
    return item;
  endfunction

  // hands one MB to the coder and holds its levels until ready
  task automatic present(mb_item item);
    for (int i = 0; i < LevelCount; i++) level_buffer[i] <= LevelW'(item.lvl[i]);
    syn_if.syn   <= syntax_fields('0, item.syn, item.rec);
    syn_if.valid <= 1'b1;
    mbs_sent++;
    do @(posedge clk); while (!syn_if.ready);
    syn_if.valid <= 1'b0;
  endtask

  task automatic wait_commit(output gv_commit_t commit);
    while (commits.size() == 0) @(posedge clk);
    commit = commits.pop_front();
  endtask

  task automatic run_picture(pic_item record);
    mb_item item;
    gv_commit_t commit;
    int addr;
    bit first;
    longint acct_before;
    int publishes_before;
    int pending_skips;
    pic = record.pic;
    pending_skips = 0;
    cols = int'(pic.mb_cols);
    rows = int'(pic.mb_rows);
    mb_total = cols * rows;
    pic_tc = new[mb_total];
    slice_first = 0;
    qp_now = int'(pic.qp);
    record.start_ptr = wr_ptr;
    acct_before = acct_bytes_total;
    publishes_before = publishes;
    commits.delete();

    pic_if.pic   <= pic;
    pic_if.valid <= 1'b1;
    do @(posedge clk); while (!pic_if.ready);
    pic_if.valid <= 1'b0;

    addr = 0;
    first = 1'b1;
    item = new_mb(0);
    item.rec.qp = QpW'(qp_now);
    while (addr < mb_total) begin
      // an abort between MBs: the writer closes the picture at this MB boundary
      if (addr == record.abort_at) begin
        close_req <= 1'b1;
        break;
      end
      prepare(item, first);
      present(item);
      wait_commit(commit);
      if (commit.rec.mb_addr != MbAddrW'(addr) || commit.rec.epoch != EpochW'(epoch))
        fail($sformatf(
             "commit report for MB %0d epoch %0d, expected MB %0d epoch %0d",
             commit.rec.mb_addr,
             commit.rec.epoch,
             addr,
             epoch
             ));
      if (commit.mb_kind != mb_kind_e'(item.syn[SynKind]))
        fail($sformatf(
             "commit report for MB %0d kind %0d, expected %0d",
             addr,
             commit.mb_kind,
             item.syn[SynKind]
             ));
      if (verbose && commit.kind != COMMIT_OK)
        $display(
            "tb_s4:     MB %0d kind %0d first %0d pending skips %0d: report %s",
            addr,
            item.syn[SynKind],
            first,
            pending_skips,
            commit.kind.name()
        );
      case (commit.kind)
        COMMIT_OK: begin
          pending_skips = item.syn[SynKind] == MB_P_SKIP ? pending_skips + 1 : 0;
          record.committed.push_back(item);
          pic_tc[addr] = item.tc;
          qp_now = int'(item.rec.qp);
          kind_count[item.syn[SynKind]]++;
          mbs_committed++;
          addr++;
          first = 1'b0;
          if (addr < mb_total) item = new_mb(addr);
        end
        COMMIT_REPLAY_CAP: begin
          if (pic.cfg.slice_cap == NoCap)
            fail($sformatf("cap replay of MB %0d without a cap", addr));
          if (first) fail($sformatf("cap replay of MB %0d, the first of its slice", addr));
          epoch = (epoch + 1) % (1 << EpochW);
          slice_first = addr;
          first = 1'b1;
          pending_skips = 0;
          item.history = {item.history, " cap"};
          record.replays_cap++;
          cap_replays++;
        end
        COMMIT_REPLAY_PCM: begin
          if (item.syn[SynKind] == MB_I_PCM) fail($sformatf("PCM replay of I_PCM MB %0d", addr));
          epoch = (epoch + 1) % (1 << EpochW);
          item.syn[SynKind] = MB_I_PCM;
          for (int i = 0; i < PcmSamples; i++) item.lvl[i] = urange(0, 255);
          item.history = {item.history, " pcm"};
          record.replays_pcm++;
          pcm_replays++;
        end
        default: begin
          fail($sformatf("MB %0d closed the picture", addr));
          addr = mb_total;
        end
      endcase
    end

    while (!done_if.valid) @(posedge clk);
    close_req <= 1'b0;
    record.done_bytes  = int'(done_if.bytes);
    record.done_slices = int'(done_if.slices);
    record.done_mbs    = int'(done_if.committed_mbs);
    record.fillers     = int'(done_if.fillers);
    if (record.abort_at >= 0) begin
      if (done_if.status != STATUS_ABORTED) fail($sformatf("picture status %0d", done_if.status));
      if (record.fillers != mb_total - addr)
        fail($sformatf("%0d fillers, expected %0d", record.fillers, mb_total - addr));
      if (done_if.committed_mbs != MbAddrW'(addr))
        fail($sformatf("committed_mbs %0d, expected %0d", done_if.committed_mbs, addr));
      if (!done_if.idr_next) fail("no idr_next after an abort");
      mb_total = addr;
    end else if (done_if.status != STATUS_OK) begin
      fail($sformatf("picture status %0d", done_if.status));
    end
    if (done_if.job_id != pic.job_id || done_if.stream != pic.stream ||
        done_if.pic_type != pic.pic_type)
      fail("picture report identity");
    if (done_if.ring_start != record.start_ptr)
      fail($sformatf("ring_start %h, expected %h", done_if.ring_start, record.start_ptr));
    if (record.abort_at < 0) begin
      if (done_if.fillers != '0) fail($sformatf("%0d fillers", done_if.fillers));
      if (done_if.committed_mbs != MbAddrW'(mb_total))
        fail($sformatf("committed_mbs %0d, expected %0d", done_if.committed_mbs, mb_total));
      if (done_if.idr_next) fail("idr_next after a complete picture");
    end
    repeat (urange(0, 3)) @(posedge clk);
    done_if.ready <= 1'b1;
    @(posedge clk);
    done_if.ready <= 1'b0;
    @(posedge clk);
    if (publishes != publishes_before + 1)
      fail($sformatf("%0d publications for one picture", publishes - publishes_before));
    record.end_ptr = last_publish;
    record.published = 1'b1;
    record.acct_bytes = acct_bytes_total - acct_before;
    if (commits.size() != 0) fail("commit report after the last MB");
    finished.push_back(record);
  endtask

  // ring reading and stream parsing
  function automatic logic [31:0] ptr_next(logic [31:0] ptr);
    if (ptr[30:0] == 31'(ring_size - 1)) return {!ptr[31], 31'd0};
    return ptr + 1;
  endfunction

  function automatic int ptr_distance(logic [31:0] from, logic [31:0] to);
    int distance;
    distance = int'(to[30:0]) - int'(from[30:0]);
    if (to[31] != from[31]) distance += ring_size;
    return distance;
  endfunction

  bit rbsp[$];
  int rbsp_pos;

  function automatic int get_u(int n);
    int value;
    value = 0;
    for (int i = 0; i < n; i++) begin
      value = (value << 1) | (rbsp_pos < rbsp.size() ? int'(rbsp[rbsp_pos]) : 0);
      rbsp_pos++;
    end
    return value;
  endfunction

  function automatic int get_ue();
    int zeros;
    zeros = 0;
    while (rbsp_pos < rbsp.size() && rbsp[rbsp_pos] == 1'b0 && zeros < 32) begin
      zeros++;
      rbsp_pos++;
    end
    rbsp_pos++;
    return (1 << zeros) - 1 + get_u(zeros);
  endfunction

  function automatic int get_se();
    int code;
    code = get_ue();
    return code[0] ? (code + 1) / 2 : -(code / 2);
  endfunction

  // NAL payload without emulation prevention bytes, as bits
  function automatic void load_rbsp(input byte unsigned bytes[$], input int first, input int last);
    int zeros;
    rbsp.delete();
    rbsp_pos = 0;
    zeros = 0;
    for (int i = first; i < last; i++) begin
      if (zeros >= 2 && bytes[i] == 8'h03) begin
        zeros = 0;
        continue;
      end
      zeros = bytes[i] == 8'h00 ? zeros + 1 : 0;
      for (int b = 7; b >= 0; b--) rbsp.push_back(bytes[i][b]);
    end
  endfunction

  function automatic void check_trailing(string what);
    if (get_u(1) != 1) fail($sformatf("%s: no stop bit at rbsp bit %0d", what, rbsp_pos - 1));
    while (rbsp_pos % 8 != 0) if (get_u(1) != 0) fail($sformatf("%s: nonzero trailing bit", what));
    if (rbsp_pos != rbsp.size())
      fail($sformatf("%s: %0d bits after the trailing bits", what, rbsp.size() - rbsp_pos));
  endfunction

  function automatic void check_sps(pic_item record);
    gv_pic_t p;
    bit crop;
    int width;
    int height;
    p = record.pic;
    width = int'(p.mb_cols);
    height = int'(p.mb_rows);
    crop = p.crop_right != 0 || p.crop_bottom != 0;
    if (get_u(8) != 66) fail("SPS profile_idc");
    if (get_u(8) != 8'hc0) fail("SPS constraint flags");
    if (get_u(8) != int'(gv_bsw_pkg::level_for(MbAddrW'(width * height), p.mb_cols, p.mb_rows)))
      fail("SPS level_idc");
    if (get_ue() != 0) fail("SPS id");
    if (get_ue() != 12) fail("SPS log2_max_frame_num_minus4");
    if (get_ue() != 2) fail("SPS pic_order_cnt_type");
    if (get_ue() != 1) fail("SPS max_num_ref_frames");
    if (get_u(1) != 0) fail("SPS gaps flag");
    if (get_ue() != width - 1) fail("SPS width");
    if (get_ue() != height - 1) fail("SPS height");
    if (get_u(2) != 3) fail("SPS frame_mbs_only or direct_8x8 flag");
    if (get_u(1) != int'(crop)) fail("SPS cropping flag");
    if (crop) begin
      if (get_ue() != 0 || get_ue() != int'(p.crop_right) / 2) fail("SPS crop left or right");
      if (get_ue() != 0 || get_ue() != int'(p.crop_bottom) / 2) fail("SPS crop top or bottom");
    end
    if (get_u(1) != 0) fail("SPS vui flag");
    check_trailing("SPS");
  endfunction

  function automatic bit mb_matches(mb_item item, int position);
    for (int i = 0; i < item.bits.size(); i++) begin
      if (i == item.align_pos) position = (position + 7) / 8 * 8;
      if (position >= rbsp.size() || rbsp[position] != item.bits[i]) return 1'b0;
      position++;
    end
    return 1'b1;
  endfunction

  // compares one slice with the MBs committed to it
  function automatic void check_slice(pic_item record, int first_index, int last_index,
                                      int nal_type);
    bit idr;
    int pending;
    int value;
    int first_addr;
    int start;
    string what;
    idr = record.pic.pic_type == PIC_IDR;
    first_addr = record.committed[first_index].addr;
    what = $sformatf("picture %0d slice at MB %0d", int'(record.pic.frame_num), first_addr);
    if (nal_type != (idr ? 8'h65 : 8'h61)) fail($sformatf("%s: NAL header %h", what, nal_type));
    if (get_ue() != first_addr) fail($sformatf("%s: first_mb_in_slice", what));
    value = get_ue();
    if (value != (idr ? 2 : 0)) fail($sformatf("%s: slice_type %0d", what, value));
    if (get_ue() != 0) fail($sformatf("%s: pps id", what));
    if (get_u(16) != int'(record.pic.frame_num)) fail($sformatf("%s: frame_num", what));
    if (idr && get_ue() != int'(record.pic.idr_pic_id)) fail($sformatf("%s: idr_pic_id", what));
    if (!idr && get_u(2) != 0) fail($sformatf("%s: override or modification flag", what));
    if (get_u(idr ? 2 : 1) != 0) fail($sformatf("%s: dec_ref_pic_marking", what));
    value = get_se();
    if (value != int'(record.committed[first_index].rec.qp) - 26)
      fail($sformatf(
           "%s: slice_qp_delta %0d, expected %0d",
           what,
           value,
           int'(record.committed[first_index].rec.qp) - 26
           ));

    pending = 0;
    for (int n = first_index; n <= last_index; n++) begin
      mb_item item;
      item = record.committed[n];
      if (item.syn[SynKind] == MB_P_SKIP) begin
        pending++;
        continue;
      end
      if (!idr && pending == 0 && !mb_matches(
              item, rbsp_pos + 1
          ) && mb_matches(
              item, rbsp_pos
          )) begin
        fail($sformatf(
             "%s: no mb_skip_run before MB %0d (kind %0d%s)",
             what,
             item.addr,
             item.syn[SynKind],
             item.history
             ));
        missing_runs++;
      end else if (!idr) begin
        start = rbsp_pos;
        value = get_ue();
        if (value != pending) begin
          fail($sformatf(
               "%s: mb_skip_run %0d before MB %0d (kind %0d%s), expected %0d",
               what,
               value,
               item.addr,
               item.syn[SynKind],
               item.history,
               pending
               ));
          // a missing zero run is skipped over, so the MB bits are still compared
          if (pending == 0) begin
            rbsp_pos = start;
            missing_runs++;
          end
        end
        pending = 0;
      end
      for (int i = 0; i < item.bits.size(); i++) begin
        if (i == item.align_pos) begin
          while (rbsp_pos % 8 != 0)
          if (get_u(1) != 0) fail($sformatf("%s: nonzero pcm alignment bit", what));
        end
        if (rbsp_pos >= rbsp.size() || rbsp[rbsp_pos] != item.bits[i]) begin
          fail($sformatf(
               "%s: MB %0d (kind %0d) differs from the C writer at bit %0d of %0d",
               what,
               item.addr,
               item.syn[SynKind],
               i,
               item.bits.size()
               ));
          if (verbose) begin
            string text;
            text = "";
            for (int k = first_index; k <= n; k++)
            text = {
              text,
              $sformatf(
                  " %0d:%0d/%0d%s",
                  record.committed[k].addr,
                  record.committed[k].syn[SynKind],
                  record.committed[k].bits.size(),
                  record.committed[k].history
              )
            };
            $display("  slice MBs (addr:kind/bits)%s", text);
            text = "";
            for (int k = 0; k < 40 && k < item.bits.size(); k++)
            text = {text, $sformatf("%0d", item.bits[k])};
            $display("  expected %s", text);
            text = "";
            for (int k = rbsp_pos - i - 8; k < rbsp_pos - i + 40 && k < rbsp.size(); k++)
            if (k >= 0) text = {text, $sformatf("%0d", rbsp[k])};
            $display("  ring     %s (from 8 bits before the MB)", text);
          end
          rbsp_pos = rbsp.size();
          return;
        end
        rbsp_pos++;
      end
    end
    if (pending != 0) begin
      value = get_ue();
      if (value != pending)
        fail($sformatf("%s: closing mb_skip_run %0d, expected %0d", what, value, pending));
    end
    check_trailing(what);
  endfunction

  // a slice of I16x16 fillers of an early close in an IDR picture; returns the fillers
  function automatic int check_filler_slice(pic_item record, int first_addr, int nal_type);
    int stop;
    int count;
    int value;
    string what;
    what = $sformatf("picture %0d filler slice at MB %0d", int'(record.pic.frame_num), first_addr);
    if (nal_type != 8'h65) fail($sformatf("%s: NAL header %h", what, nal_type));
    if (get_ue() != first_addr) fail($sformatf("%s: first_mb_in_slice", what));
    if (get_ue() != 2) fail($sformatf("%s: slice_type", what));
    if (get_ue() != 0) fail($sformatf("%s: pps id", what));
    if (get_u(16) != int'(record.pic.frame_num)) fail($sformatf("%s: frame_num", what));
    if (get_ue() != int'(record.pic.idr_pic_id)) fail($sformatf("%s: idr_pic_id", what));
    if (get_u(2) != 0) fail($sformatf("%s: dec_ref_pic_marking", what));
    value = get_se();
    if (value != int'(record.pic.qp) - 26)
      fail($sformatf("%s: slice_qp_delta %0d, picture QP %0d", what, value, record.pic.qp));
    stop = rbsp.size() - 1;
    while (stop > rbsp_pos && rbsp[stop] == 1'b0) stop--;
    if ((stop - rbsp_pos) % 8 != 0) fail($sformatf("%s: %0d filler bits", what, stop - rbsp_pos));
    count = 0;
    while (rbsp_pos + 8 <= stop) begin
      value = get_u(8);
      if (value != FillerCode) fail($sformatf("%s: filler %0d is %02h", what, count, value));
      count++;
    end
    check_trailing(what);
    return count;
  endfunction

  // the slice of an early close in a P picture, one mb_skip_run over the rest;
  // returns the MBs it skips
  function automatic int check_skip_slice(pic_item record, int first_addr, int nal_type);
    int run;
    int value;
    string what;
    what = $sformatf("picture %0d closing slice at MB %0d", int'(record.pic.frame_num), first_addr);
    if (nal_type != 8'h61) fail($sformatf("%s: NAL header %h", what, nal_type));
    if (get_ue() != first_addr) fail($sformatf("%s: first_mb_in_slice", what));
    if (get_ue() != 0) fail($sformatf("%s: slice_type", what));
    if (get_ue() != 0) fail($sformatf("%s: pps id", what));
    if (get_u(16) != int'(record.pic.frame_num)) fail($sformatf("%s: frame_num", what));
    if (get_u(2) != 0) fail($sformatf("%s: override or modification flag", what));
    if (get_u(1) != 0) fail($sformatf("%s: dec_ref_pic_marking", what));
    value = get_se();
    if (value != int'(record.pic.qp) - 26)
      fail($sformatf("%s: slice_qp_delta %0d, picture QP %0d", what, value, record.pic.qp));
    run = get_ue();
    check_trailing(what);
    return run;
  endfunction

  function automatic void check_picture(pic_item record, input byte unsigned bytes[$]);
    int starts[$];
    int nal_end;
    int slice_index;
    int nal_type;
    int cap;
    int group_first[$];
    int group_last[$];
    int filler_slices;
    int filler_next;
    int fillers_before;
    cap = int'(record.pic.cfg.slice_cap);
    filler_slices = 0;
    fillers_before = fillers_seen;
    filler_next = record.committed.size();

    // slices by first_in_slice
    foreach (record.committed[n]) begin
      if (record.committed[n].rec.first_in_slice) begin
        if (group_first.size() != 0) group_last.push_back(n - 1);
        group_first.push_back(n);
      end
    end
    if (group_first.size() != 0) group_last.push_back(record.committed.size() - 1);

    for (int i = 0; i + 3 < bytes.size(); i++)
    if (bytes[i] == 0 && bytes[i+1] == 0 && bytes[i+2] == 0 && bytes[i+3] == 1) starts.push_back(i);
    if (starts.size() == 0 || starts[0] != 0) begin
      fail($sformatf("picture %0d does not begin with a start code", int'(record.pic.frame_num)));
      return;
    end

    slice_index = 0;
    foreach (starts[n]) begin
      nal_end  = n + 1 < starts.size() ? starts[n+1] : bytes.size();
      nal_type = int'(bytes[starts[n]+StartCodeBytes]);
      load_rbsp(bytes, starts[n] + StartCodeBytes + 1, nal_end);
      if (n == 0 && (record.pic.pic_type == PIC_IDR || record.pic.new_sps)) begin
        if (nal_type != 8'h67) fail("SPS missing");
        else check_sps(record);
        continue;
      end
      if (n == 1 && (record.pic.pic_type == PIC_IDR || record.pic.new_sps)) begin
        if (nal_type != 8'h68) fail("PPS missing");
        else if (get_ue() != 0 || get_ue() != 0 || get_u(
                2
            ) != 0 || get_ue() != 0 || get_ue() != 0 || get_ue() != 0 || get_u(
                3
            ) != 0 || get_se() != 0 || get_se() != 0 || get_se() != 0 || get_u(
                3
            ) != 0)
          fail("PPS fields");
        else check_trailing("PPS");
        continue;
      end
      if (nal_end - starts[n] > max_nal_bytes) max_nal_bytes = nal_end - starts[n];
      if (cap != NoCap && nal_end - starts[n] > cap)
        fail($sformatf(
             "picture %0d slice NAL of %0d bytes over the cap of %0d",
             int'(record.pic.frame_num),
             nal_end - starts[n],
             cap
             ));
      if (slice_index < group_first.size()) begin
        check_slice(record, group_first[slice_index], group_last[slice_index], nal_type);
      end else begin
        filler_slices++;
        if (record.pic.pic_type == PIC_IDR)
          fillers_seen += check_filler_slice(record, filler_next, nal_type);
        else fillers_seen += check_skip_slice(record, filler_next, nal_type);
        filler_next = record.committed.size() + fillers_seen - fillers_before;
      end
      slice_index++;
    end
    slices_seen += slice_index;
    if (fillers_seen - fillers_before != record.fillers)
      fail($sformatf(
           "picture %0d holds %0d fillers, expected %0d",
           int'(record.pic.frame_num),
           fillers_seen - fillers_before,
           record.fillers
           ));
    if (slice_index != group_first.size() + filler_slices)
      fail($sformatf(
           "picture %0d has %0d slice NAL units, expected %0d",
           int'(record.pic.frame_num),
           slice_index,
           group_first.size()
           ));
    if (record.done_slices != slice_index)
      fail($sformatf(
           "picture report gives %0d slices, ring holds %0d", record.done_slices, slice_index));
  endfunction

  // host side: consumes each published picture after a random delay
  task automatic consumer(int pictures);
    pic_item record;
    byte unsigned bytes[$];
    logic [31:0] ptr;
    logic [31:0] next;
    int length;
    for (int n = 0; n < pictures; n++) begin
      while (finished.size() == 0) @(posedge clk);
      record = finished.pop_front();
      repeat (urange(0, 3000)) @(posedge clk);
      length = ptr_distance(record.start_ptr, record.end_ptr);
      if (length != record.done_bytes)
        fail($sformatf("published %0d bytes, picture report gives %0d", length, record.done_bytes));
      if (longint'(length) != record.acct_bytes)
        fail($sformatf("published %0d bytes, accounting gives %0d", length, record.acct_bytes));
      bytes = {};
      ptr   = record.start_ptr;
      for (int i = 0; i < length; i++) begin
        bytes.push_back(u_wr_mem.u_mem.read_byte(RingBase + ptr[30:0]));
        next = ptr_next(ptr);
        if (next[31] != ptr[31]) wraps++;
        ptr = next;
      end
      foreach (bytes[i]) tb_s4_put(int'(bytes[i]));
      bytes_seen += length;
      check_picture(record, bytes);
      rd_ptr <= record.end_ptr;
    end
  endtask

  // picture sequence: an IDR with new parameter sets, then P pictures, per size
  int seq_cols[3] = '{11, 4, 4};
  int seq_rows[3] = '{9, 2, 68};
  int seq_crop_bottom[3] = '{0, 0, 8};
  int seq_pictures[3] = '{3, 3, 2};

  function automatic pic_item make_picture(int size, int index, int idr_id);
    pic_item record;
    gv_pic_t p;
    record = new();
    p = '0;
    p.job_id = JobIdW'($urandom);
    p.stream = STREAM_MAIN;
    p.pic_type = index == 0 || intra_only ? PIC_IDR : PIC_P;
    p.new_sps = index == 0;
    p.qp = QpW'(urange(12, 44));
    p.mb_cols = MbXW'(seq_cols[size]);
    p.mb_rows = MbRowsW'(seq_rows[size]);
    p.crop_right = '0;
    p.crop_bottom = 4'(seq_crop_bottom[size]);
    p.frame_num = intra_only ? '0 : FrameNumW'(index);
    p.idr_pic_id = 16'(intra_only ? idr_id * 8 + index : idr_id);
    p.cfg.width = DimW'(seq_cols[size] * 16);
    p.cfg.height = DimW'(seq_rows[size] * 16 - seq_crop_bottom[size]);
    p.cfg.ring_base = RingBase;
    p.cfg.ring_size = 32'(ring_size);
    if (chance(50)) p.cfg.slice_cap = 16'(urange(800, 1400));
    else p.cfg.slice_cap = 16'(NoCap);
    record.pic = p;
    return record;
  endfunction

  initial begin
    int total;
    int start;
    int status;
    pic_item record;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    intra_only = $test$plusargs("intra_only");
    if (!$value$plusargs("out_dir=%s", out_dir)) begin
      $display("TB_RESULT: FAIL no +out_dir given for the stream file");
      $fatal(1);
    end
    stream_path = $sformatf("%s/tb_s4.264", out_dir);
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    last_progress = 0;
    epoch = 0;
    acct_bytes_total = 0;
    publishes = 0;
    rst_n = 1'b0;
    close_req = 1'b0;
    syn_if.valid = 1'b0;
    syn_if.syn = '0;
    pic_if.valid = 1'b0;
    pic_if.pic = '0;
    done_if.ready = 1'b0;
    for (int i = 0; i < LevelCount; i++) level_buffer[i] = '0;

    // the ring starts near its end, so the first picture wraps
    ring_size = 160 * 1024 + 16 * urange(0, 1024);
    start = ring_size - urange(64, 4000);
    wr_ptr = 32'(start);
    rd_ptr = 32'(start);
    last_publish = wr_ptr;
    $display("tb_s4: seed %0d, ring of %0d bytes from offset %0d, stream %s", seed, ring_size,
             start, stream_path);
    u_wr_mem.u_mem.set_seed(seed);
    u_wr_mem.u_mem.set_write_backpressure(10);
    if (tb_s4_open(stream_path) != 0) fail($sformatf("cannot write %s", stream_path));

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    total = 2;
    foreach (seq_pictures[size]) total += seq_pictures[size];
    fork
      consumer(total);
      begin
        for (int size = 0; size < 3; size++) begin
          for (int index = 0; index < seq_pictures[size]; index++) begin
            record = make_picture(size, index, size);
            $display("tb_s4: %s picture %0dx%0d frame_num %0d, cap %0d",
                     record.pic.pic_type == PIC_IDR ? "IDR" : "P", seq_cols[size], seq_rows[size],
                     index, record.pic.cfg.slice_cap);
            run_picture(record);
            $display("tb_s4:   %0d bytes, %0d slices, %0d cap and %0d PCM replays",
                     record.done_bytes, record.done_slices, record.replays_cap, record.replays_pcm);
          end
        end

        // a P picture aborted early, whose rest is skipped in a slice of its own
        record = make_picture(2, seq_pictures[2], 2);
        record.abort_at = urange(3, 40);
        $display("tb_s4: P picture %0dx%0d aborted after %0d MBs, cap %0d", seq_cols[2],
                 seq_rows[2], record.abort_at, record.pic.cfg.slice_cap);
        run_picture(record);
        $display("tb_s4:   %0d bytes, %0d slices, %0d skipped by the close", record.done_bytes,
                 record.done_slices, record.fillers);

        // an IDR picture aborted early, whose rest becomes I16x16 fillers in slices
        // of at most one cap each
        record = make_picture(0, 0, 3);
        record.pic.mb_cols = MbXW'(AbortCols);
        record.pic.mb_rows = MbRowsW'(AbortRows);
        record.pic.crop_bottom = '0;
        record.pic.cfg.width = DimW'(AbortCols * 16);
        record.pic.cfg.height = DimW'(AbortRows * 16);
        record.pic.cfg.slice_cap = 16'(urange(800, 900));
        record.abort_at = urange(3, 40);
        $display("tb_s4: IDR picture %0dx%0d aborted after %0d MBs, cap %0d", AbortCols, AbortRows,
                 record.abort_at, record.pic.cfg.slice_cap);
        run_picture(record);
        $display("tb_s4:   %0d bytes, %0d slices, %0d fillers", record.done_bytes,
                 record.done_slices, record.fillers);
      end
    join
    tb_s4_close();

    if (publishes != total) fail($sformatf("%0d publications for %0d pictures", publishes, total));
    status = tb_s4_decode(stream_path);
    if (status != 0) fail($sformatf("ffmpeg rejects %s", stream_path));
    $display(
        "tb_s4: %0d MBs sent, %0d committed (P_Skip %0d, P_L0 %0d, I16 %0d, I4 %0d, I_PCM %0d)",
        mbs_sent, mbs_committed, kind_count[0], kind_count[1], kind_count[2], kind_count[3],
        kind_count[4]);
    if (missing_runs != 0)
      $display("tb_s4: %0d coded MBs in P slices without mb_skip_run", missing_runs);
    $display(
        "tb_s4: %0d cap replays, %0d PCM replays, %0d slices, %0d fillers, %0d bytes, largest slice %0d, %0d wraps, %0d cycles",
        cap_replays, pcm_replays, slices_seen, fillers_seen, bytes_seen, max_nal_bytes, wraps,
        cycle);
    errors += gv_chk_pkg::failures;
    gv_tb_pkg::end_run(errors);
  end

endmodule
