module tb_bsw;
  import gv_pkg::*;

  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned PictureCycles = 20_000;
  localparam int unsigned PictureCyclesPerMb = 400;
  localparam int unsigned PcmBits = 3200;
  // ring reserve after an MB: the slice of an early close, and each IDR filler
  localparam int unsigned CloseSliceBytes = 96;
  localparam int unsigned FillerRingBytes = 4;
  // I16x16 with DC prediction and no residual: mb_type, chroma mode, mb_qp_delta, coeff_token
  localparam int unsigned FillerMb = 8'b0010_0111;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic close_req = 1'b0;
  int unsigned seed = 1;
  int errors = 0;
  longint unsigned cycle = 0;

  always #1 clk = !clk;

  gv_pic_if pic_if ();
  gv_bits_if bits_if ();
  gv_commit_if commit_if ();
  gv_wr_if wr_if ();
  gv_ring_if ring_if ();
  gv_acct_if acct_if ();
  gv_picdone_if done_if ();
  gv_flush_if flush_if ();

  gv_bsw dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .pic_in    (pic_if.dst),
      .bits_in   (bits_if.dst),
      .commit_out(commit_if.src),
      .ring_wr   (wr_if.client),
      .ring      (ring_if.writer),
      .acct      (acct_if.src),
      .done      (done_if.src),
      .flush     (flush_if.dst),
      .close_req (close_req)
  );

  task automatic fail(input string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endtask

  // macroblock content, one coded chunk list or a skip
  class mb_desc;
    bit skip;
    bit pcm;
    int unsigned bits[$];
    int unsigned len[$];
    bit align[$];
    function int unsigned layer_bits();
      int unsigned total = 0;
      foreach (len[i]) total += len[i];
      return total;
    endfunction
  endclass

  // picture under test
  gv_pic_t pic;
  int unsigned n_mbs;
  mb_desc mbs[$];
  mb_desc pcm_mbs[int];
  int unsigned mb_qp[$];
  int abort_after;
  bit close_after_cap;
  // free ring bytes at picture start when the model predicts ring exhaustion
  int ring_free;
  int exp_ring_close;
  bit use_pcm[int];
  bit first_flag[int];

  // ring memory and registers
  logic [7:0] mem[longint];
  logic [31:0] rd_ptr[NumStreams];
  logic [31:0] wr_ptr[NumStreams];
  int err_mode = 0;
  int err_burst = 0;
  int burst_number = 0;
  int wready_pct = 80;
  int resp_delay_max = 6;
  bit consume = 1'b1;
  bit ring_reconfig = 1'b0;

  // expected model output
  byte unsigned exp_bytes[$];
  int unsigned exp_kind[$];
  int unsigned exp_addr[$];
  int exp_slices;
  int exp_need[$];

  // ---------------------------------------------------------------- model
  typedef bit bitq_t[$];

  function automatic void put_u(ref bitq_t q, input longint unsigned v, input int n);
    for (int i = n - 1; i >= 0; i--) q.push_back(v[i]);
  endfunction

  function automatic int ue_bits(input longint unsigned v);
    int n = 0;
    longint unsigned c = v + 1;
    while ((c >> (n + 1)) != 0) n++;
    return 2 * n + 1;
  endfunction

  function automatic void put_ue(ref bitq_t q, input longint unsigned v);
    int n = (ue_bits(v) - 1) / 2;
    put_u(q, 0, n);
    put_u(q, v + 1, n + 1);
  endfunction

  function automatic void put_se(ref bitq_t q, input int v);
    put_ue(q, v > 0 ? 2 * v - 1 : -2 * v);
  endfunction

  function automatic void pad(ref bitq_t q);
    while (q.size() % 8 != 0) q.push_back(1'b0);
  endfunction

  function automatic void ep(input bitq_t q, input int nbytes, ref byte unsigned out[$]);
    int zeros = 0;
    for (int i = 0; i < nbytes; i++) begin
      byte unsigned b = 0;
      for (int k = 0; k < 8; k++) b = (b << 1) | q[8*i+k];
      if (zeros >= 2 && b <= 3) begin
        out.push_back(8'h03);
        zeros = 0;
      end
      out.push_back(b);
      zeros = (b == 0) ? zeros + 1 : 0;
    end
  endfunction

  function automatic int ep_len(input bitq_t q);
    byte unsigned tmp[$];
    ep(q, q.size() / 8, tmp);
    return tmp.size();
  endfunction

  function automatic void emit_nal(input byte unsigned nal, input bitq_t rbsp);
    exp_bytes.push_back(0);
    exp_bytes.push_back(0);
    exp_bytes.push_back(0);
    exp_bytes.push_back(1);
    exp_bytes.push_back(nal);
    ep(rbsp, rbsp.size() / 8, exp_bytes);
  endfunction

  function automatic int level_of(input int c, input int r);
    int fs = c * r;
    int side = c > r ? c : r;
    int fsl[13] = '{49, 100, 200, 396, 660, 675, 1350, 3600, 5120, 8192, 8704, 19660, 1 << 30};
    int sl[13] = '{28, 56, 56, 56, 79, 113, 113, 169, 202, 256, 263, 420, 1 << 30};
    int lv[13] = '{10, 11, 12, 13, 21, 22, 30, 31, 32, 40, 42, 50, 51};
    for (int i = 0; i < 13; i++) if (fs <= fsl[i] && side <= sl[i]) return lv[i];
    return 51;
  endfunction

  function automatic bitq_t sps_rbsp();
    bitq_t q;
    bit crop = (pic.crop_right != 0) || (pic.crop_bottom != 0);
    put_u(q, 66, 8);
    put_u(q, 8'hc0, 8);
    put_u(q, level_of(pic.mb_cols, pic.mb_rows), 8);
    put_ue(q, 0);
    put_ue(q, 12);
    put_ue(q, 2);
    put_ue(q, 1);
    put_u(q, 0, 1);
    put_ue(q, pic.mb_cols - 1);
    put_ue(q, pic.mb_rows - 1);
    put_u(q, 1, 1);
    put_u(q, 1, 1);
    put_u(q, crop, 1);
    if (crop) begin
      put_ue(q, 0);
      put_ue(q, pic.crop_right / 2);
      put_ue(q, 0);
      put_ue(q, pic.crop_bottom / 2);
    end
    put_u(q, 0, 1);
    put_u(q, 1, 1);
    pad(q);
    return q;
  endfunction

  function automatic bitq_t pps_rbsp();
    bitq_t q;
    put_ue(q, 0);
    put_ue(q, 0);
    put_u(q, 0, 2);
    put_ue(q, 0);
    put_ue(q, 0);
    put_ue(q, 0);
    put_u(q, 0, 3);
    put_se(q, 0);
    put_se(q, 0);
    put_se(q, 0);
    put_u(q, 0, 3);
    put_u(q, 1, 1);
    pad(q);
    return q;
  endfunction

  function automatic void slice_header(ref bitq_t q, input int first_mb, input int qp);
    bit idr = (pic.pic_type == PIC_IDR);
    put_ue(q, first_mb);
    put_ue(q, idr ? 2 : 0);
    put_ue(q, 0);
    put_u(q, pic.frame_num, 16);
    if (idr) put_ue(q, pic.idr_pic_id);
    if (!idr) begin
      put_u(q, 0, 1);
      put_u(q, 0, 1);
    end
    if (idr) put_u(q, 0, 2);
    else put_u(q, 0, 1);
    put_se(q, qp - 26);
  endfunction

  function automatic void close_slice(ref bitq_t q, ref int pending, ref bit in_slice);
    bit p = (pic.pic_type != PIC_IDR);
    if (p && pending > 0) put_ue(q, pending);
    q.push_back(1'b1);
    pad(q);
    emit_nal(p ? 8'h61 : 8'h65, q);
    q.delete();
    pending  = 0;
    in_slice = 0;
  endfunction

  // the commit rule, applied to the whole picture
  task automatic build_expected();
    bitq_t rbsp;
    bit in_slice = 0;
    int pending = 0;
    bit p = (pic.pic_type != PIC_IDR);
    int m = 0;
    bit pcm_now[int];
    int cap = pic.cfg.slice_cap;
    exp_bytes.delete();
    exp_kind.delete();
    exp_addr.delete();
    exp_need.delete();
    exp_slices = 0;
    exp_ring_close = -1;
    if (pic.pic_type == PIC_IDR || pic.new_sps) begin
      emit_nal(8'h67, sps_rbsp());
      emit_nal(8'h68, pps_rbsp());
    end
    while (m < n_mbs) begin
      bitq_t t;
      mb_desc d;
      int layer = 0;
      int count;
      int carry;
      int pend_after;
      int run_end;
      int nb;
      int close_cost;
      bit closing;
      // at the close the writer may already have decided the next MB, and when
      // that was a cap replay its slice is closed before the picture
      closing = abort_after >= 0 && m >= abort_after;
      if (closing && !close_after_cap) break;
      d = pcm_now.exists(m) ? pcm_of(m) : mbs[m];
      t = rbsp;
      if (!in_slice) slice_header(t, m, mb_qp[m]);
      if (p && !d.skip) put_ue(t, pending);
      if (!d.skip) begin
        foreach (d.len[i]) begin
          if (d.align[i]) begin
            while (t.size() % 8 != 0) begin
              t.push_back(1'b0);
              layer++;
            end
          end
          put_u(t, d.bits[i], d.len[i]);
          layer += d.len[i];
        end
      end
      if (layer > PcmBits) begin
        exp_kind.push_back(COMMIT_REPLAY_PCM);
        exp_addr.push_back(m);
        pcm_now[m] = 1;
        continue;
      end
      count = 5 + ep_len(t);
      carry = t.size() % 8;
      pend_after = d.skip ? pending + 1 : 0;
      run_end = p ? pend_after + (n_mbs - 1 - m) : 0;
      nb = (carry + (run_end > 0 ? ue_bits(run_end) : 0) + 1 + 7) / 8;
      close_cost = nb + 1 + (nb - 1) / 3;
      if (ring_free >= 0 && !closing) begin
        int reserve;
        reserve = p ? close_cost + CloseSliceBytes :
            CloseSliceBytes + FillerRingBytes * (n_mbs - 1 - m);
        if (exp_bytes.size() + count + reserve > ring_free) begin
          exp_ring_close = m;
          break;
        end
      end
      if (in_slice && cap != 0 && count + close_cost > cap) begin
        exp_kind.push_back(COMMIT_REPLAY_CAP);
        exp_addr.push_back(m);
        close_slice(rbsp, pending, in_slice);
        if (closing) break;
        continue;
      end
      if (closing) break;
      exp_kind.push_back(COMMIT_OK);
      exp_addr.push_back(m);
      exp_need.push_back(count + close_cost);
      if (!in_slice) exp_slices++;
      rbsp = t;
      pending = pend_after;
      in_slice = 1;
      m++;
    end
    if (m < n_mbs) begin
      if (p) begin
        // the open slice ends with its own run, and one slice of its own skips the rest
        if (in_slice) close_slice(rbsp, pending, in_slice);
        slice_header(rbsp, m, pic.qp);
        in_slice = 1;
        exp_slices++;
        pending = n_mbs - m;
      end else begin
        // I16x16 fillers in slices of their own, each slice within the cap
        if (in_slice) close_slice(rbsp, pending, in_slice);
        while (m < n_mbs) begin
          bitq_t t;
          int count;
          int nb;
          int close_cost;
          t = rbsp;
          if (!in_slice) slice_header(t, m, pic.qp);
          put_u(t, FillerMb, 8);
          count = 5 + ep_len(t);
          nb = (t.size() % 8 + 1 + 7) / 8;
          close_cost = nb + 1 + (nb - 1) / 3;
          if (in_slice && cap != 0 && count + close_cost > cap) begin
            close_slice(rbsp, pending, in_slice);
            continue;
          end
          if (!in_slice) exp_slices++;
          rbsp = t;
          in_slice = 1;
          m++;
        end
      end
    end
    if (in_slice) close_slice(rbsp, pending, in_slice);
  endtask

  // ---------------------------------------------------------------- content
  function automatic mb_desc coded_mb(input int style);
    mb_desc d = new();
    int chunks = 1 + $urandom_range(0, 12);
    d.skip = 0;
    for (int i = 0; i < chunks; i++) begin
      int unsigned l = 1 + $urandom_range(0, 31);
      int unsigned v = $urandom();
      case (style)
        // long zero runs
        1: v = ($urandom_range(0, 3) == 0) ? 1 : 0;
        // 00 00 03 style bytes, byte sized chunks
        2: begin
          l = 8;
          v = ($urandom_range(0, 2) == 0) ? $urandom_range(0, 3) : 0;
        end
        // zero byte at the end before the trailer
        3: if (i == chunks - 1) v = 0;
        default: ;
      endcase
      d.bits.push_back(v & ((l == 32) ? 32'hffff_ffff : ((32'd1 << l) - 1)));
      d.len.push_back(l);
      d.align.push_back(0);
    end
    if (style == 3) begin
      d.bits.push_back(0);
      d.len.push_back(16);
      d.align.push_back(0);
    end
    return d;
  endfunction

  function automatic mb_desc skip_mb();
    mb_desc d = new();
    d.skip = 1;
    return d;
  endfunction

  function automatic mb_desc big_mb(input int total);
    mb_desc d = new();
    while (total > 0) begin
      int l = total > 32 ? 32 : total;
      d.bits.push_back($urandom());
      d.len.push_back(l);
      d.align.push_back(0);
      total -= l;
    end
    return d;
  endfunction

  // I_PCM: mb_type, alignment, 384 samples
  function automatic mb_desc pcm_mb();
    mb_desc d = new();
    d.pcm = 1;
    d.bits.push_back(30 + 1);
    d.len.push_back(11);
    d.align.push_back(0);
    for (int i = 0; i < 96; i++) begin
      d.bits.push_back($urandom() | 32'h0101_0101);
      d.len.push_back(32);
      d.align.push_back(i == 0);
    end
    return d;
  endfunction

  // the I_PCM form of an MB, made when it is first needed
  function automatic mb_desc pcm_of(input int m);
    if (!pcm_mbs.exists(m)) pcm_mbs[m] = pcm_mb();
    return pcm_mbs[m];
  endfunction

  // ---------------------------------------------------------------- drivers
  int unsigned next_to_send;
  int unsigned committed;
  int unsigned epoch;

  // the writer drops chunks of another epoch, as after a sequencer flush
  assign flush_if.flush = 1'b0;
  assign flush_if.epoch = EpochW'(epoch);
  bit sending;
  bit stop_sending;
  int unsigned storm_flushes = 0;
  int unsigned storm_left = 0;
  int window = 2;
  int gap_pct = 20;

  // driven at the falling edge so that ready is settled when it is sampled
  task automatic send_mb(input int m, input int unsigned ep);
    mb_desc d = use_pcm.exists(m) ? pcm_of(m) : mbs[m];
    int nchunks = d.skip ? 1 : d.len.size();
    for (int i = 0; i < nchunks; i++) begin
      @(negedge clk);
      if ($urandom_range(0, 99) < gap_pct) begin
        bits_if.valid = 1'b0;
        repeat ($urandom_range(1, 3)) @(negedge clk);
      end
      bits_if.valid = 1'b1;
      bits_if.bits = d.skip ? 32'hdead_beef : d.bits[i];
      bits_if.len = d.skip ? 6'd0 : 6'(d.len[i]);
      bits_if.align = d.skip ? 1'b0 : d.align[i];
      bits_if.mb_last = (i == nchunks - 1);
      bits_if.mb_kind = d.skip ? MB_P_SKIP : (d.pcm ? MB_I_PCM : MB_P_L0);
      bits_if.mb_bits = '0;
      bits_if.tc = '0;
      bits_if.i4_bottom = '0;
      bits_if.rec = '0;
      bits_if.rec.mb_addr = MbAddrW'(m);
      bits_if.rec.mb_x = MbXW'(m % pic.mb_cols);
      bits_if.rec.mb_y = MbYW'(m / pic.mb_cols);
      bits_if.rec.qp = QpW'(mb_qp[m]);
      bits_if.rec.pic_type = pic.pic_type;
      bits_if.rec.first_in_slice = (m == 0) || first_flag.exists(m);
      bits_if.rec.epoch = EpochW'(ep);
      #0;
      while (!bits_if.ready) @(negedge clk);
      @(posedge clk);
    end
    @(negedge clk);
    bits_if.valid = 1'b0;
  endtask

  task automatic sender();
    forever begin
      int unsigned m;
      int unsigned ep;
      while (stop_sending || storm_left != 0 || next_to_send >= n_mbs ||
             next_to_send > committed + window) begin
        @(posedge clk);
      end
      m  = next_to_send;
      ep = epoch;
      send_mb(m, ep);
      if (epoch == ep) next_to_send = m + 1;
    end
  endtask

  int unsigned event_index;
  int unsigned kind_count[4];
  int unsigned dropped_mbs;
  int unsigned retried_bursts;
  int abort_on_kind = -1;
  int unsigned close_headers[2];
  int unsigned filler_mbs;
  int unsigned filler_cycles;
  int unsigned filler_decisions;
  int unsigned setups_checked;
  int unsigned ring_closes_checked;
  // early closes of P pictures with and without an open slice
  int unsigned p_closes[2];

  always @(posedge clk) begin
    if (rst_n && commit_if.valid) begin
      gv_commit_t c;
      int m;
      c = commit_if.commit;
      m = int'(c.rec.mb_addr);
      if (c.kind == COMMIT_CLOSED) begin
        stop_sending = 1;
      end else if (event_index >= exp_kind.size()) begin
        fail($sformatf("unexpected commit report for MB %0d", m));
      end else if (exp_addr[event_index] != m || exp_kind[event_index] != c.kind) begin
        fail($sformatf(
             "commit report %0d: MB %0d kind %0d, expected MB %0d kind %0d",
             event_index,
             m,
             c.kind,
             exp_addr[event_index],
             exp_kind[event_index]
             ));
        event_index++;
      end else begin
        event_index++;
      end
      kind_count[c.kind]++;
      if (abort_on_kind >= 0 && int'(c.kind) == abort_on_kind) close_req <= 1'b1;
      case (c.kind)
        COMMIT_OK: committed = m + 1;
        COMMIT_REPLAY_CAP: begin
          epoch++;
          first_flag[m] = 1;
          next_to_send  = m;
        end
        COMMIT_REPLAY_PCM: begin
          if (storm_flushes != 0) storm_left = storm_flushes;
          else epoch++;
          use_pcm[m]   = 1;
          next_to_send = m;
        end
        default:   ;
      endcase
    end
  end

  // a storm of flushes after a replay, one epoch step a cycle and no MB between
  always @(posedge clk) begin
    if (storm_left != 0) begin
      epoch++;
      storm_left--;
    end
  end

  // ---------------------------------------------------------------- ring memory
  typedef struct {
    bit err;
    int delay;
  } resp_t;
  resp_t resp_q[$];
  logic [31:0] burst_addr;
  int burst_beats;
  int beat_index;
  bit in_burst;
  bit burst_err;

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_q.delete();
      in_burst = 0;
      wr_if.req_ready <= 1'b0;
      wr_if.wready <= 1'b0;
      wr_if.bvalid <= 1'b0;
      wr_if.berr <= 1'b0;
    end else begin
      wr_if.bvalid <= 1'b0;
      wr_if.berr   <= 1'b0;
      if (wr_if.req_valid && wr_if.req_ready) begin
        burst_addr = wr_if.req.addr;
        burst_beats = wr_if.req.beats;
        beat_index = 0;
        in_burst = 1;
        burst_number++;
        burst_err = (err_mode == 1 && burst_number == err_burst) ||
            (err_mode == 2 && burst_number >= err_burst);
        if (burst_addr < pic.cfg.ring_base ||
            burst_addr + 16 * burst_beats > pic.cfg.ring_base + pic.cfg.ring_size) begin
          fail($sformatf(
               "burst at %h beats %0d outside the ring %h size %0d",
               burst_addr,
               burst_beats,
               pic.cfg.ring_base,
               pic.cfg.ring_size
               ));
        end
      end
      if (wr_if.wvalid && wr_if.wready) begin
        if (!burst_err) begin
          for (int k = 0; k < 16; k++) begin
            if (wr_if.wstrb[k]) mem[burst_addr+16*beat_index+k] = wr_if.wdata[8*k+:8];
          end
        end
        beat_index++;
        if (wr_if.wlast) begin
          resp_t r;
          r.err   = burst_err;
          r.delay = $urandom_range(0, resp_delay_max);
          resp_q.push_back(r);
          in_burst = 0;
        end
      end
      if (resp_q.size() != 0) begin
        if (resp_q[0].delay == 0) begin
          wr_if.bvalid <= 1'b1;
          wr_if.berr   <= resp_q[0].err;
          void'(resp_q.pop_front());
        end else begin
          resp_q[0].delay--;
        end
      end
      wr_if.req_ready <= ($urandom_range(0, 99) < 70);
      wr_if.wready <= ($urandom_range(0, 99) < wready_pct);
    end
  end

  assign wr_if.idle = (resp_q.size() == 0) && !in_burst;

  // ring registers
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NumStreams; s++) begin
        wr_ptr[s] <= '0;
      end
    end else if (ring_if.publish) begin
      wr_ptr[ring_if.publish_stream] <= ring_if.publish_ptr;
    end else if (ring_reconfig) begin
      wr_ptr[pic.stream] <= '0;
    end
  end

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      ring_if.wr_ptr[s] = wr_ptr[s];
      ring_if.rd_ptr[s] = rd_ptr[s];
    end
  end

  // accounting totals
  longint unsigned acct_bits_total;
  longint unsigned acct_bytes_total;
  always @(posedge clk) begin
    if (rst_n && acct_if.valid) begin
      acct_bits_total += acct_if.bits;
      acct_bytes_total += acct_if.bytes;
    end
  end

  // no transfer is accepted and nothing is written while in reset
  logic rst_seen;
  always @(posedge clk) rst_seen <= !rst_n;
  always @(posedge clk) begin
    if (!rst_n && rst_seen && cycle > 2) begin
      if (wr_if.req_valid || wr_if.wvalid || ring_if.publish || pic_if.ready || bits_if.ready ||
          commit_if.valid || done_if.valid) begin
        fail("output active in reset");
      end
    end
  end

  // scenario counts
  always @(posedge clk) begin
    if (rst_n && dut.state == dut.ST_DROP && bits_if.valid && bits_if.ready && bits_if.mb_last)
      dropped_mbs++;
    if (rst_n && wr_if.bvalid && wr_if.berr) retried_bursts++;
    if (rst_n && dut.state == dut.ST_ABORT_HDR && !dut.hdr_busy)
      close_headers[pic.pic_type==PIC_IDR]++;
    if (rst_n && dut.state inside {dut.ST_FILL_MB, dut.ST_FILL_DRAIN, dut.ST_FILL_CHECK,
        dut.ST_FILL_DECIDE})
      filler_cycles++;
    if (rst_n && dut.state == dut.ST_FILL_DECIDE) filler_decisions++;
    if (rst_n && dut.state == dut.ST_ABORT && pic.pic_type != PIC_IDR) p_closes[dut.in_slice]++;
  end

  // the picture setup against the geometry: MB count and level
  always @(posedge clk) begin
    if (rst_n && dut.state == dut.ST_SETUP && dut.wait_count == 4'(dut.SetupCycles - 1)) begin
      if (int'(dut.total_mbs) != n_mbs)
        fail($sformatf("setup of %0d MBs, expected %0d", dut.total_mbs, n_mbs));
      if (int'(dut.level_idc) != level_of(pic.mb_cols, pic.mb_rows))
        fail($sformatf(
             "setup level_idc %0d, expected %0d", dut.level_idc, level_of(pic.mb_cols, pic.mb_rows)
             ));
      setups_checked++;
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("ERROR watchdog expired");
      gv_tb_pkg::end_run(errors + 1);
    end
  end

  // ---------------------------------------------------------------- checking
  function automatic logic [31:0] ptr_add(input logic [31:0] p, input int n);
    logic [31:0] r = p;
    for (int i = 0; i < n; i++) begin
      if (r[30:0] == pic.cfg.ring_size - 1) r = {!r[31], 31'd0};
      else r = r + 1;
    end
    return r;
  endfunction

  function automatic logic [31:0] ptr_sub(input logic [31:0] p, input int n);
    logic [31:0] r = ptr_add(p, pic.cfg.ring_size - n);
    r[31] = !r[31];
    return r;
  endfunction

  function automatic void read_ring(input logic [31:0] start, input int n,
                                    ref byte unsigned out[$]);
    logic [31:0] p = start;
    out.delete();
    for (int i = 0; i < n; i++) begin
      longint a = longint'(pic.cfg.ring_base) + p[30:0];
      out.push_back(mem.exists(a) ? mem[a] : 8'hxx);
      p = ptr_add(p, 1);
    end
  endfunction

  // header parse-back
  int unsigned rd_pos;
  bitq_t rd_q;
  function automatic longint unsigned get_u(input int n);
    longint unsigned v = 0;
    for (int i = 0; i < n; i++) v = (v << 1) | rd_q[rd_pos++];
    return v;
  endfunction
  function automatic longint unsigned get_ue();
    int n = 0;
    while (rd_q[rd_pos] == 0) begin
      n++;
      rd_pos++;
    end
    return get_u(n + 1) - 1;
  endfunction
  function automatic int get_se();
    longint unsigned k = get_ue();
    return (k % 2) ? int'((k + 1) / 2) : -int'(k / 2);
  endfunction

  // the RBSP bits of a NAL unit, emulation prevention removed
  function automatic void load_rbsp(input byte unsigned b[$]);
    int zeros = 0;
    rd_q.delete();
    rd_pos = 0;
    for (int i = 5; i < b.size(); i++) begin
      if (zeros >= 2 && b[i] == 3) begin
        zeros = 0;
        continue;
      end
      for (int k = 7; k >= 0; k--) rd_q.push_back(b[i][k]);
      zeros = (b[i] == 0) ? zeros + 1 : 0;
    end
  endfunction

  task automatic check_nal(input byte unsigned b[$], input int slice_qp);
    int hdr = b[4];
    load_rbsp(b);
    case (hdr)
      8'h67: begin
        if (get_u(8) != 66) fail("profile_idc");
        if (get_u(8) != 8'hc0) fail("constraint flags");
        if (get_u(8) != level_of(pic.mb_cols, pic.mb_rows)) fail("level_idc");
        if (get_ue() != 0) fail("sps id");
        if (get_ue() != 12) fail("log2_max_frame_num_minus4");
        if (get_ue() != 2) fail("pic_order_cnt_type");
        if (get_ue() != 1) fail("max_num_ref_frames");
        if (get_u(1) != 0) fail("gaps flag");
        if (get_ue() != pic.mb_cols - 1) fail("width");
        if (get_ue() != pic.mb_rows - 1) fail("height");
        if (get_u(2) != 3) fail("frame_mbs_only or direct_8x8");
        if (get_u(1) != ((pic.crop_right != 0) || (pic.crop_bottom != 0))) fail("crop flag");
        if ((pic.crop_right != 0) || (pic.crop_bottom != 0)) begin
          if (get_ue() != 0 || get_ue() != pic.crop_right / 2) fail("crop left/right");
          if (get_ue() != 0 || get_ue() != pic.crop_bottom / 2) fail("crop top/bottom");
        end
        if (get_u(1) != 0) fail("vui flag");
        if (get_u(1) != 1) fail("sps stop bit");
      end
      8'h68: begin
        if (get_ue() != 0 || get_ue() != 0) fail("pps ids");
        if (get_u(2) != 0) fail("entropy flags");
        if (get_ue() != 0 || get_ue() != 0 || get_ue() != 0) fail("pps counts");
        if (get_u(3) != 0) fail("weighted prediction");
        if (get_se() != 0 || get_se() != 0 || get_se() != 0) fail("pps qp fields");
        if (get_u(3) != 0) fail("pps flags");
        if (get_u(1) != 1) fail("pps stop bit");
      end
      8'h65, 8'h61: begin
        bit idr = (hdr == 8'h65);
        void'(get_ue());
        if (get_ue() != (idr ? 2 : 0)) fail("slice_type");
        if (get_ue() != 0) fail("slice pps id");
        if (get_u(16) != pic.frame_num) fail("frame_num");
        if (idr && get_ue() != pic.idr_pic_id) fail("idr_pic_id");
        if (!idr && get_u(2) != 0) fail("override and list modification");
        if (get_u(idr ? 2 : 1) != 0) fail("ref pic marking");
        if (get_se() + 26 != slice_qp) fail("slice_qp_delta");
      end
      default: fail($sformatf("nal header %h", hdr));
    endcase
  endtask

  task automatic parse_headers(input byte unsigned b[$]);
    int starts[$];
    for (int i = 0; i + 3 < b.size(); i++) begin
      if (b[i] == 0 && b[i+1] == 0 && b[i+2] == 0 && b[i+3] == 1) starts.push_back(i);
    end
    starts.push_back(b.size());
    for (int k = 0; k + 1 < starts.size(); k++) begin
      byte unsigned nal[$] = b[starts[k]:starts[k+1]-1];
      int first_mb = 0;
      if (nal.size() > 5 && (nal[4] == 8'h65 || nal[4] == 8'h61) && pic.cfg.slice_cap != 0 &&
          nal.size() > pic.cfg.slice_cap) begin
        fail($sformatf(
             "slice NAL unit of %0d bytes over the cap of %0d", nal.size(), pic.cfg.slice_cap));
      end
      if (nal.size() > 5 && (nal[4] == 8'h65 || nal[4] == 8'h61)) begin
        rd_q.delete();
        for (int i = 5; i < 10 && i < nal.size(); i++)
        for (int j = 7; j >= 0; j--) rd_q.push_back(nal[i][j]);
        rd_pos   = 0;
        first_mb = get_ue();
      end
      check_nal(nal,
                (first_mb < n_mbs && (abort_after < 0 || first_mb < abort_after)) ? mb_qp[first_mb] : pic.qp);
    end
  endtask

  // An early close of a P picture: one slice per slice opened by the committed
  // MBs, then one slice at the first uncommitted MB with the picture QP and a
  // single mb_skip_run over the rest of the picture.
  int unsigned p_closes_checked;
  task automatic check_p_close(input byte unsigned b[$], input int committed_mbs, input int slices);
    int starts[$];
    int opened;
    int run;
    bit tail_clear;
    byte unsigned nal[$];
    opened = 0;
    if (committed_mbs > 0) begin
      opened = 1;
      foreach (first_flag[m]) if (m > 0 && m < committed_mbs) opened++;
    end
    if (slices != opened + 1)
      fail($sformatf(
           "P close after %0d MBs: %0d slices, expected %0d", committed_mbs, slices, opened + 1));
    for (int i = 0; i + 3 < b.size(); i++) begin
      if (b[i] == 0 && b[i+1] == 0 && b[i+2] == 0 && b[i+3] == 1) starts.push_back(i);
    end
    if (starts.size() == 0) begin
      fail("P close without a NAL unit");
      return;
    end
    nal = b[starts[starts.size()-1]:b.size()-1];
    if (nal.size() < 6 || nal[4] != 8'h61) begin
      fail("P close does not end with a P slice");
      return;
    end
    load_rbsp(nal);
    if (get_ue() != committed_mbs) fail("closing slice does not start at the first MB left");
    if (get_ue() != 0 || get_ue() != 0) fail("closing slice type or pps id");
    if (get_u(16) != pic.frame_num) fail("closing slice frame_num");
    if (get_u(3) != 0) fail("closing slice flags");
    if (get_se() + 26 != pic.qp) fail("closing slice QP is not the picture QP");
    run = get_ue();
    if (run != n_mbs - committed_mbs)
      fail($sformatf("closing mb_skip_run %0d, expected %0d", run, n_mbs - committed_mbs));
    if (get_u(1) != 1) fail("closing slice stop bit");
    tail_clear = 1;
    while (rd_pos < rd_q.size()) if (get_u(1) != 0) tail_clear = 0;
    if (!tail_clear) fail("closing slice holds more after its run");
    p_closes_checked++;
  endtask

  // ---------------------------------------------------------------- scenarios
  int unsigned frame_num[NumStreams];
  int unsigned idr_id[NumStreams];

  function automatic void new_picture(input stream_e s, input pic_type_e t, input int cols,
                                      input int rows, input int cap, input int ring_size);
    pic = '0;
    pic.job_id = JobIdW'($urandom());
    pic.stream = s;
    pic.pic_type = t;
    pic.new_sps = (t == PIC_IDR);
    pic.qp = QpW'($urandom_range(10, 45));
    pic.mb_cols = MbXW'(cols);
    pic.mb_rows = MbRowsW'(rows);
    pic.crop_right = ($urandom_range(0, 1) != 0) ? 4'd8 : 4'd0;
    pic.crop_bottom = ($urandom_range(0, 1) != 0) ? 4'd14 : 4'd0;
    if (t == PIC_IDR) begin
      frame_num[s] = 0;
      idr_id[s]++;
    end
    pic.frame_num  = FrameNumW'(frame_num[s]);
    pic.idr_pic_id = 16'(idr_id[s]);
    frame_num[s]++;
    pic.cfg.ring_base = (s == STREAM_MAIN) ? 32'h1000_0000 : 32'h2000_0f00;
    pic.cfg.ring_size = ring_size;
    pic.cfg.slice_cap = 16'(cap);
    n_mbs = cols * rows;
    mbs.delete();
    pcm_mbs.delete();
    mb_qp.delete();
    use_pcm.delete();
    first_flag.delete();
    abort_after = -1;
    close_after_cap = 0;
    ring_free = -1;
    for (int m = 0; m < n_mbs; m++) begin
      mb_qp.push_back(pic.qp + ((m / cols) % 3) - 1);
    end
  endfunction

  function automatic void fill_content(input int skip_pct, input int style);
    for (int m = 0; m < n_mbs; m++) begin
      if (pic.pic_type != PIC_IDR && $urandom_range(0, 99) < skip_pct) mbs.push_back(skip_mb());
      else mbs.push_back(coded_mb(style < 0 ? $urandom_range(0, 3) : style));
    end
  endfunction

  // run one picture; expect_status < 0 means OK with the model's bytes
  task automatic run_picture(input status_e expect_status, input int abort_at_commit = -1);
    byte unsigned got[$];
    logic [31:0] start_ptr;
    longint unsigned bits_before;
    status_e st;
    int bytes;
    int committed_mbs;
    int slices;
    int fillers;
    bit idr_next;
    int ring_close;
    next_to_send = 0;
    committed = 0;
    event_index = 0;
    stop_sending = 0;
    bits_before = acct_bits_total;
    start_ptr = wr_ptr[pic.stream];
    build_expected();
    ring_close = exp_ring_close;
    pic_if.valid <= 1'b1;
    pic_if.pic   <= pic;
    @(posedge clk);
    while (!pic_if.ready) @(posedge clk);
    pic_if.valid <= 1'b0;
    fork
      sender();
      begin
        if (abort_at_commit >= 0) begin
          while (committed < abort_at_commit) @(posedge clk);
          close_req <= 1'b1;
        end
        while (!done_if.valid) @(posedge clk);
      end
      begin
        // a picture that never ends stops the run here, ahead of the watchdog
        repeat (PictureCycles + PictureCyclesPerMb * n_mbs) @(posedge clk);
        fail($sformatf("picture of %0d MBs not done, %0d MBs committed", n_mbs, committed));
        gv_tb_pkg::end_run(errors);
      end
    join_any
    disable fork;
    bits_if.valid = 1'b0;
    st = done_if.status;
    bytes = done_if.bytes;
    committed_mbs = done_if.committed_mbs;
    slices = done_if.slices;
    fillers = done_if.fillers;
    idr_next = done_if.idr_next;
    if (done_if.ring_start != start_ptr) fail("done ring_start");
    if (done_if.stream != pic.stream || done_if.job_id != pic.job_id) fail("done identity");
    repeat ($urandom_range(0, 3)) @(posedge clk);
    done_if.ready <= 1'b1;
    @(posedge clk);
    done_if.ready <= 1'b0;
    close_req <= 1'b0;
    abort_on_kind = -1;
    @(posedge clk);

    if (ring_free >= 0) begin
      if (ring_close >= 0 && (st != STATUS_RING_FULL || committed_mbs != ring_close))
        fail($sformatf(
             "status %0d after %0d MBs, the ring reserve closes the picture after %0d",
             st,
             committed_mbs,
             ring_close
             ));
      if (ring_close < 0 && st == STATUS_RING_FULL)
        fail($sformatf("ring full after %0d MBs, the ring reserve holds", committed_mbs));
      if (st == STATUS_RING_FULL) ring_closes_checked++;
    end
    if (st == STATUS_ABORTED || st == STATUS_RING_FULL) begin
      // the model reproduces the picture from the committed count, and from the
      // slice count whether a cap replay came just before the close
      abort_after = committed_mbs;
      close_after_cap = 0;
      build_expected();
      if (exp_slices != slices) begin
        close_after_cap = 1;
        build_expected();
      end
      if (fillers != n_mbs - committed_mbs) fail($sformatf("%0d fillers reported", fillers));
      filler_mbs += fillers;
    end
    if (st != expect_status) fail($sformatf("status %0d, expected %0d", st, expect_status));
    if (st == STATUS_RING_NO_ROOM || st == STATUS_RING_ERROR) begin
      if (bytes != 0) fail("bytes reported for a picture with no output");
      if (wr_ptr[pic.stream] != start_ptr) fail("write pointer moved");
      if (st == STATUS_RING_ERROR && !idr_next) fail("no IDR request after a ring error");
    end else begin
      if (bytes != exp_bytes.size())
        fail($sformatf("picture bytes %0d, expected %0d", bytes, exp_bytes.size()));
      if (wr_ptr[pic.stream] != ptr_add(start_ptr, bytes)) fail("published pointer");
      read_ring(start_ptr, exp_bytes.size(), got);
      foreach (exp_bytes[i]) begin
        if (got[i] !== exp_bytes[i]) begin
          fail($sformatf("ring byte %0d is %h, expected %h", i, got[i], exp_bytes[i]));
          break;
        end
      end
      if (acct_bits_total - bits_before != 8 * bytes) fail("accounted bits differ from the bytes");
      if (slices != exp_slices) fail($sformatf("%0d slices, expected %0d", slices, exp_slices));
      parse_headers(got);
      if (st == STATUS_OK && committed_mbs != n_mbs) fail("committed MB count");
      if ((st == STATUS_ABORTED || st == STATUS_RING_FULL) && pic.pic_type != PIC_IDR)
        check_p_close(got, committed_mbs, slices);
    end
    if (consume) rd_ptr[pic.stream] = wr_ptr[pic.stream];
  endtask

  // ---------------------------------------------------------------- main
  initial begin : main
    int fit;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_bsw seed %0d", seed);
    pic_if.valid = 1'b0;
    bits_if.valid = 1'b0;
    done_if.ready = 1'b0;
    rd_ptr[0] = '0;
    rd_ptr[1] = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // adversarial emulation prevention, IDR then P pictures on both streams
    for (int k = 0; k < 4; k++) begin
      new_picture(stream_e'(k % 2), k < 2 ? PIC_IDR : PIC_P, 4 + k, 2 + k % 2, 0, 8192);
      fill_content(30, k);
      run_picture(STATUS_OK);
    end
    for (int k = 0; k < 3; k++) begin
      new_picture(STREAM_MAIN, PIC_P, 5, 3, 0, 8192);
      fill_content(50, -1);
      run_picture(STATUS_OK);
    end

    // cap sweep around the fitting point: coded MBs then 40 skipped MBs
    new_picture(STREAM_MAIN, PIC_P, 8, 6, 0, 16384);
    for (int m = 0; m < 48; m++) mbs.push_back(m < 8 ? coded_mb(0) : skip_mb());
    build_expected();
    fit = exp_bytes.size();
    begin
      mb_desc saved[$];
      saved = mbs;
      for (int cap = fit - 3; cap <= fit + 2; cap++) begin
        new_picture(STREAM_MAIN, PIC_P, 8, 6, cap, 16384);
        mbs = saved;
        run_picture(STATUS_OK);
      end
    end

    // random caps on busy pictures, with replays
    for (int k = 0; k < 3; k++) begin
      new_picture(STREAM_PREVIEW, k == 0 ? PIC_IDR : PIC_P, 6, 4, 0, 16384);
      pic.cfg.slice_cap = 16'($urandom_range(120, 260));
      fill_content(40, -1);
      run_picture(STATUS_OK);
    end

    // 128 MB rows, the most the size check allows: the MB count, the last MB and the
    // level of the SPS (3.1 and 3.2) on an IDR and a mostly skipped P picture, capped
    // to keep the slices of the model short
    new_picture(STREAM_MAIN, PIC_IDR, 4, 128, 400, 16384);
    fill_content(0, 0);
    run_picture(STATUS_OK);
    new_picture(STREAM_MAIN, PIC_P, 30, 128, 300, 16384);
    pic.new_sps = 1'b1;
    fill_content(95, 0);
    run_picture(STATUS_OK);

    // an MB over the MB layer limit is replayed as I_PCM, also as first of a slice
    new_picture(STREAM_MAIN, PIC_IDR, 4, 2, 0, 16384);
    fill_content(0, 0);
    mbs[0] = big_mb(3300);
    mbs[5] = big_mb(3500);
    run_picture(STATUS_OK);
    new_picture(STREAM_MAIN, PIC_P, 4, 2, 900, 16384);
    fill_content(30, 0);
    mbs[3] = big_mb(3201);
    run_picture(STATUS_OK);

    // a PCM replay followed by as many flushes as there are epochs, so that the
    // replayed MB comes back with the epoch of the MB that was dropped
    window = 0;
    storm_flushes = 1 << EpochW;
    for (int k = 0; k < 2; k++) begin
      new_picture(STREAM_MAIN, k ? PIC_P : PIC_IDR, 4, 2, 0, 16384);
      fill_content(k ? 30 : 0, 0);
      mbs[2+k] = big_mb(3400);
      run_picture(STATUS_OK);
    end
    storm_flushes = 0;
    window = 2;

    // ring wrap on a small ring, consumed after each picture
    for (int k = 0; k < 8; k++) begin
      new_picture(STREAM_PREVIEW, k == 0 ? PIC_IDR : PIC_P, 5, 3, 0, 1024);
      if (k == 0) begin
        ring_reconfig = 1'b1;
        @(posedge clk);
        #0 ring_reconfig = 1'b0;
        rd_ptr[1] = '0;
        @(posedge clk);
      end
      fill_content(20, -1);
      run_picture(STATUS_OK);
    end

    // a single failed burst is retried
    err_mode = 1;
    burst_number = 0;
    err_burst = 2;
    new_picture(STREAM_MAIN, PIC_P, 6, 4, 0, 16384);
    fill_content(10, 0);
    run_picture(STATUS_OK);

    // a repeated failure ends the picture, the next one is IDR
    err_mode = 2;
    burst_number = 0;
    err_burst = 1;
    new_picture(STREAM_MAIN, PIC_P, 6, 4, 0, 16384);
    fill_content(10, 0);
    run_picture(STATUS_RING_ERROR);
    err_mode = 0;
    new_picture(STREAM_MAIN, PIC_IDR, 6, 4, 0, 16384);
    fill_content(0, 0);
    run_picture(STATUS_OK);

    // abort in mid-picture
    new_picture(STREAM_MAIN, PIC_P, 6, 4, 0, 16384);
    fill_content(30, -1);
    run_picture(STATUS_ABORTED, 7);
    new_picture(STREAM_MAIN, PIC_P, 6, 4, 300, 16384);
    fill_content(20, -1);
    run_picture(STATUS_ABORTED, 13);

    // a P picture closed inside a slice with skipped MBs pending: the open slice
    // ends with its own run, and a second slice skips the rest
    new_picture(STREAM_MAIN, PIC_P, 6, 4, 0, 16384);
    for (int m = 0; m < n_mbs; m++) mbs.push_back(m < 4 ? coded_mb(0) : skip_mb());
    run_picture(STATUS_ABORTED, 7);

    // no room at picture start, then the reader catches up
    consume = 0;
    new_picture(STREAM_PREVIEW, PIC_P, 4, 2, 0, 1024);
    fill_content(0, 0);
    run_picture(STATUS_OK);
    new_picture(STREAM_PREVIEW, PIC_P, 4, 2, 0, 1024);
    fill_content(0, 0);
    begin
      int used;
      used = wr_ptr[1][30:0] - rd_ptr[1][30:0];
      if (wr_ptr[1][31] != rd_ptr[1][31]) used += 1024;
      if (1024 - used >= 64 + 640) rd_ptr[1] = ptr_sub(wr_ptr[1], 424);
    end
    run_picture(STATUS_RING_NO_ROOM);
    consume   = 1;
    rd_ptr[1] = wr_ptr[1];

    // ring exhaustion in mid-picture
    consume   = 0;
    new_picture(STREAM_PREVIEW, PIC_P, 8, 4, 0, 1024);
    for (int m = 0; m < n_mbs; m++) mbs.push_back(big_mb(400));
    rd_ptr[1] = ptr_sub(wr_ptr[1], 1024 - 750);
    ring_free = 750;
    run_picture(STATUS_RING_FULL);
    consume   = 1;
    rd_ptr[1] = wr_ptr[1];

    // aborts in mid-slice with a cap, and right after a cap replay, where the
    // close opens a slice of its own
    for (int k = 0; k < 4; k++) begin
      new_picture(STREAM_MAIN, k % 2 ? PIC_IDR : PIC_P, 6, 4, 0, 16384);
      pic.cfg.slice_cap = 16'($urandom_range(150, 260));
      fill_content(20, -1);
      run_picture(STATUS_ABORTED, 3 + 5 * k);
    end
    for (int k = 0; k < 4; k++) begin
      new_picture(STREAM_MAIN, k % 2 ? PIC_IDR : PIC_P, 6, 4, 0, 16384);
      pic.cfg.slice_cap = 16'($urandom_range(90, 140));
      fill_content(10, 0);
      abort_on_kind = COMMIT_REPLAY_CAP;
      run_picture(STATUS_ABORTED);
    end

    // an abort right after a PCM replay decision
    for (int k = 0; k < 2; k++) begin
      new_picture(STREAM_MAIN, k ? PIC_IDR : PIC_P, 5, 3, 0, 16384);
      fill_content(20, 0);
      mbs[4] = big_mb(3400);
      abort_on_kind = COMMIT_REPLAY_PCM;
      run_picture(STATUS_ABORTED);
    end

    // the open slice is within a few bytes of its cap when the picture closes:
    // the cap is 0 to 3 bytes above what the slice needs to close after MB 4
    for (int k = 0; k < 16; k++) begin
      mb_desc saved[$];
      int cap;
      new_picture(STREAM_MAIN, k < 8 ? PIC_P : PIC_IDR, 6, 4, 0, 16384);
      for (int m = 0; m < n_mbs; m++) mbs.push_back(big_mb(160));
      build_expected();
      cap   = exp_need[4] + k % 4;
      saved = mbs;
      new_picture(STREAM_MAIN, k < 8 ? PIC_P : PIC_IDR, 6, 4, cap, 16384);
      mbs = saved;
      if (k % 8 < 4) begin
        run_picture(STATUS_ABORTED, 5);
      end else begin
        abort_on_kind = COMMIT_REPLAY_CAP;
        run_picture(STATUS_ABORTED);
      end
    end

    // fillers of an IDR picture over many capped slices
    new_picture(STREAM_MAIN, PIC_IDR, 20, 8, 48, 16384);
    fill_content(0, 0);
    for (int m = 0; m < 3; m++) mbs[m] = big_mb(120);
    run_picture(STATUS_ABORTED, 3);

    // ring exhaustion with a cap, the free space swept so that it runs out on the
    // first MB of a slice as well as inside one
    consume = 0;
    for (int k = 0; k < 24; k++) begin
      int free_bytes;
      new_picture(STREAM_PREVIEW, k < 12 ? PIC_P : PIC_IDR, 8, 4, 230, 1024);
      for (int m = 0; m < n_mbs; m++) mbs.push_back(big_mb(400));
      free_bytes = (k < 12 ? 420 : 560) + 5 * (k % 12);
      rd_ptr[1]  = ptr_sub(wr_ptr[1], 1024 - free_bytes);
      ring_free  = free_bytes;
      run_picture(STATUS_RING_FULL);
      rd_ptr[1] = wr_ptr[1];
    end
    consume = 1;
    if (close_headers[0] == 0 || close_headers[1] == 0) begin
      fail($sformatf(
           "closing slice headers: %0d in P and %0d in IDR pictures",
           close_headers[0],
           close_headers[1]
           ));
    end

    if (p_closes[0] == 0 || p_closes[1] == 0 || p_closes_checked == 0 || ring_closes_checked == 0)
      fail($sformatf(
           "P closes: %0d without and %0d with an open slice, %0d checked, %0d ring closes checked",
           p_closes[0],
           p_closes[1],
           p_closes_checked,
           ring_closes_checked
           ));

    // reset in mid-picture, then a picture offered in the first cycle after reset
    new_picture(STREAM_MAIN, PIC_IDR, 6, 4, 0, 16384);
    fill_content(0, 0);
    build_expected();
    next_to_send = 0;
    committed = 0;
    event_index = 0;
    stop_sending = 0;
    pic_if.valid <= 1'b1;
    pic_if.pic   <= pic;
    @(posedge clk);
    while (!pic_if.ready) @(posedge clk);
    pic_if.valid <= 1'b0;
    fork
      sender();
      while (committed < 9) @(posedge clk);
    join_any
    disable fork;
    repeat (3) @(posedge clk);
    rst_n <= 1'b0;
    bits_if.valid = 1'b0;
    repeat (6) @(posedge clk);
    rd_ptr[0] = '0;
    rd_ptr[1] = '0;
    new_picture(STREAM_MAIN, PIC_IDR, 4, 2, 0, 16384);
    fill_content(0, 0);
    rst_n <= 1'b1;
    run_picture(STATUS_OK);
    new_picture(STREAM_MAIN, PIC_P, 4, 2, 200, 16384);
    fill_content(40, -1);
    run_picture(STATUS_OK);

    repeat (10) @(posedge clk);
    $display(
        "commits %0d, cap replays %0d, PCM replays %0d, closed %0d, stale MBs dropped %0d, failed bursts %0d",
        kind_count[COMMIT_OK], kind_count[COMMIT_REPLAY_CAP], kind_count[COMMIT_REPLAY_PCM],
        kind_count[COMMIT_CLOSED], dropped_mbs, retried_bursts);
    $display(
        "closing slice headers %0d in P and %0d in IDR pictures, %0d MBs closed, %0d I16x16 filler decisions in %0d cycles",
        close_headers[0], close_headers[1], filler_mbs, filler_decisions, filler_cycles);
    $display(
        "P closes %0d without and %0d with an open slice, %0d closing slices parsed, %0d ring closes at the predicted MB",
        p_closes[0], p_closes[1], p_closes_checked, ring_closes_checked);
    $display("%0d picture setups checked, %0d cycles", setups_checked, cycle);
    gv_tb_pkg::end_run(errors);
  end

endmodule
