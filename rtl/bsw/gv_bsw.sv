module gv_bsw
  import gv_pkg::*;
  import gv_bsw_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          gv_pic_if.dst     pic_in,
          gv_bits_if.dst    bits_in,
          gv_commit_if.src  commit_out,
          gv_wr_if.client   ring_wr,
          gv_ring_if.writer ring,
          gv_acct_if.src    acct,
          gv_picdone_if.src done,
          gv_flush_if.dst   flush,
    input logic             close_req
);

  localparam int unsigned SetupCycles = 12;
  localparam int unsigned CheckCycles = 8;
  localparam int unsigned RingStartCycle = 2;
  localparam int unsigned WaitW = 4;
  localparam int unsigned MbLayerW = 16;

  // I16x16 filler MB of an IDR close: mb_type ue(3), DC chroma ue(0), mb_qp_delta se(0)
  // and the DC coeff_token of nC 0 with no coefficients
  localparam logic [31:0] FillerBits = 32'b0010_0111;
  localparam logic [5:0] FillerLen = 6'd8;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_SETUP,
    ST_SPS,
    ST_PPS,
    ST_PS_END,
    ST_MB_WAIT,
    ST_SLICE_HDR,
    ST_SLICE_WAIT,
    ST_RUN,
    ST_RUN_WAIT,
    ST_MB_BITS,
    ST_DRAIN,
    ST_CHECK,
    ST_DECIDE,
    ST_ABORT,
    ST_ABORT_HDR,
    ST_ABORT_WAIT,
    ST_CLOSE_RUN,
    ST_CLOSE_TRAIL,
    ST_CLOSE_WAIT,
    ST_FLUSH,
    ST_FLUSH_WAIT,
    ST_DONE,
    ST_DROP,
    ST_FILL_MB,
    ST_FILL_DRAIN,
    ST_FILL_CHECK,
    ST_FILL_DECIDE
  } state_e;

  state_e state;
  logic running;
  logic [WaitW-1:0] wait_count;

  // picture
  gv_pic_t pic;
  logic p_pic;
  logic [MbAddrW-1:0] total_mbs;
  logic [MbAddrW-1:0] product_low;
  logic [MbAddrW-1:0] product_high;
  logic [7:0] level_idc;
  logic [31:0] ring_start;
  status_e status;
  logic abort_pending;
  logic closing_picture;
  logic filling;
  logic skip_slice;
  logic [31:0] pic_bytes;
  logic [15:0] slices;
  logic [MbAddrW-1:0] committed_mbs;
  logic [MbAddrW-1:0] fillers;
  logic [MbAddrW-1:0] next_mb;

  // slice
  logic in_slice;
  logic [31:0] slice_bytes;
  logic [31:0] slice_sum;
  logic [MbAddrW:0] pending_run;

  // current macroblock
  gv_mb_rec_t cur_rec;
  mb_kind_e cur_kind;
  gv_tc_edge_t cur_tc;
  logic [3:0][3:0] cur_i4_bottom;
  logic cur_skip;
  logic [MbLayerW-1:0] mb_layer_bits;
  logic over_limit;
  logic drop_valid;
  logic [EpochW-1:0] drop_epoch;

  // header generator
  logic hdr_start;
  hdr_cmd_e hdr_cmd;
  logic [MbAddrW-1:0] hdr_first_mb;
  logic [QpW-1:0] hdr_qp;
  logic hdr_busy;
  logic hdr_valid;
  logic hdr_ready;
  gv_chunk_t hdr_chunk;

  // packer, staging and ring
  logic pack_in_valid;
  logic pack_in_ready;
  gv_chunk_t pack_in_chunk;
  logic pack_mb_bits_valid;
  logic [5:0] pack_mb_bits;
  logic pack_quiet;
  logic [2:0] carry_bits;
  logic [ByteCountW-1:0] mark_bytes;
  logic [AcctBitsW-1:0] mark_bits;
  logic mark;
  logic restore;
  logic stage_empty;
  logic ring_start_pulse;
  logic ring_flush;
  logic ring_flushed;
  logic [31:0] ring_write_ptr;
  logic ring_fatal;
  logic cap_fail;
  logic ring_fail;
  logic room_fail;

  logic mb_fire;
  logic bits_taken;
  logic stale_mb;
  logic commit_now;
  logic filler_commit;
  logic fill_more;
  logic close_slice_hdr;
  logic last_mb;
  logic row_end;

  assign p_pic = (pic.pic_type != PIC_IDR);
  assign last_mb = (cur_rec.mb_addr == total_mbs - 1'b1);
  assign row_end = (cur_rec.mb_x == pic.mb_cols - 1'b1);
  assign stale_mb = (drop_valid && (bits_in.rec.epoch == drop_epoch)) ||
      (bits_in.rec.epoch != flush.epoch);

  // macroblock chunks reach the packer only in ST_MB_BITS
  always_comb begin
    pack_in_valid = hdr_valid;
    pack_in_chunk = hdr_chunk;
    hdr_ready = pack_in_ready;
    bits_in.ready = 1'b0;
    if (state == ST_MB_BITS) begin
      if (cur_skip) begin
        bits_in.ready = 1'b1;
      end else if (!hdr_busy) begin
        pack_in_valid = bits_in.valid;
        pack_in_chunk.bits = bits_in.bits;
        pack_in_chunk.len = bits_in.len;
        pack_in_chunk.align = bits_in.align;
        pack_in_chunk.raw = 1'b0;
        pack_in_chunk.mb = 1'b1;
        bits_in.ready = pack_in_ready;
        hdr_ready = 1'b0;
      end
    end else if (state == ST_DROP) begin
      bits_in.ready = 1'b1;
    end else if (state == ST_IDLE) begin
      bits_in.ready = running && bits_in.valid && (bits_in.rec.epoch != flush.epoch);
    end else if (state == ST_FILL_MB) begin
      pack_in_valid = 1'b1;
      pack_in_chunk = '{bits: FillerBits, len: FillerLen, align: 1'b0, raw: 1'b0, mb: 1'b0};
      hdr_ready = 1'b0;
    end
  end

  assign bits_taken = bits_in.valid && bits_in.ready;
  assign mb_fire = bits_taken && bits_in.mb_last && (state == ST_MB_BITS);
  assign commit_now = (state == ST_DECIDE) && !over_limit && !ring_fail && !(cap_fail && in_slice);

  // the closing reserve already holds the fillers, so only the cap is checked
  assign filler_commit = (state == ST_FILL_DECIDE) && !(cap_fail && in_slice);
  assign fill_more = (filling && (next_mb != total_mbs)) || skip_slice;
  assign close_slice_hdr = (state == ST_ABORT_HDR) || (state == ST_ABORT_WAIT);

  // no picture is taken in the first cycle out of reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  assign pic_in.ready = running && (state == ST_IDLE);

  // byte counts, advanced at every commit point
  logic [16:0] pic_low_sum;
  logic [16:0] slice_low_sum;
  logic [15:0] pic_high_next;
  logic [15:0] slice_high_next;
  logic [31:0] pic_sum;
  logic mark_q;
  logic [ByteCountW-1:0] mark_bytes_q;

  // The high half plus one comes from a register, to keep a 32-bit carry
  // chain out of the cycle. It lags a change of the count by one cycle, which
  // is harmless: a count that has just carried or restarted holds less than
  // one mark in its low half, and a mark is below 32,768 bytes, so the count
  // cannot carry again at once.
  always_ff @(posedge clk) begin
    pic_high_next   <= pic_bytes[31:16] + 16'd1;
    slice_high_next <= slice_bytes[31:16] + 16'd1;
  end

  // The picture count takes each mark a cycle late, from registers, to keep the
  // commit decision off its adder. The ring check needs it steady only in its
  // check cycles, and the completion comes at least two cycles after a mark.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_q <= 1'b0;
    end else begin
      mark_q <= mark;
    end
  end

  always_ff @(posedge clk) begin
    mark_bytes_q <= mark_bytes;
  end

  assign pic_low_sum = {1'b0, pic_bytes[15:0]} + 17'(mark_bytes_q);
  assign slice_low_sum = {1'b0, slice_bytes[15:0]} + 17'(mark_bytes);
  assign pic_sum = {pic_low_sum[16] ? pic_high_next : pic_bytes[31:16], pic_low_sum[15:0]};
  assign slice_sum = !in_slice ? 32'(mark_bytes) :
      {slice_low_sum[16] ? slice_high_next : slice_bytes[31:16], slice_low_sum[15:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pic_bytes   <= '0;
      slice_bytes <= '0;
    end else begin
      if (pic_in.valid && pic_in.ready) begin
        pic_bytes <= '0;
      end else if (mark_q) begin
        pic_bytes <= pic_sum;
      end
      if (commit_now || filler_commit) begin
        slice_bytes <= slice_sum;
      end
    end
  end

  // picture sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      wait_count <= '0;
      pic <= '0;
      total_mbs <= '0;
      product_low <= '0;
      product_high <= '0;
      level_idc <= '0;
      ring_start <= '0;
      status <= STATUS_OK;
      abort_pending <= 1'b0;
      closing_picture <= 1'b0;
      filling <= 1'b0;
      skip_slice <= 1'b0;
      slices <= '0;
      committed_mbs <= '0;
      fillers <= '0;
      next_mb <= '0;
      in_slice <= 1'b0;
      pending_run <= '0;
      cur_rec <= '0;
      cur_kind <= MB_P_SKIP;
      cur_tc <= '0;
      cur_i4_bottom <= '0;
      cur_skip <= 1'b0;
      mb_layer_bits <= '0;
      over_limit <= 1'b0;
      drop_valid <= 1'b0;
      drop_epoch <= '0;
    end else begin
      if (state != ST_IDLE && state != ST_DONE && close_req) begin
        abort_pending <= 1'b1;
      end
      if (pack_mb_bits_valid) begin
        mb_layer_bits <= mb_layer_bits + MbLayerW'(pack_mb_bits);
      end
      if (mb_layer_bits > MbLayerW'(MbLayerMaxBits)) begin
        over_limit <= 1'b1;
      end
      // a drop ends once the epoch moves on, so no wrap of the epoch can revive it
      if (drop_valid && (flush.epoch != drop_epoch)) begin
        drop_valid <= 1'b0;
      end
      if (bits_taken && state == ST_MB_BITS) begin
        cur_tc <= bits_in.tc;
        cur_i4_bottom <= bits_in.i4_bottom;
      end

      case (state)
        ST_IDLE: begin
          if (pic_in.valid && pic_in.ready) begin
            pic <= pic_in.pic;
            state <= ST_SETUP;
            wait_count <= '0;
            status <= STATUS_OK;
            abort_pending <= 1'b0;
            closing_picture <= 1'b0;
            filling <= 1'b0;
            skip_slice <= 1'b0;
            slices <= '0;
            committed_mbs <= '0;
            fillers <= '0;
            next_mb <= '0;
            in_slice <= 1'b0;
            pending_run <= '0;
            drop_valid <= 1'b0;
          end
        end

        ST_SETUP: begin
          product_low <= MbAddrW'(pic.mb_cols * pic.mb_rows[3:0]);
          product_high <= MbAddrW'(pic.mb_cols * pic.mb_rows[MbRowsW-1:4]);
          total_mbs <= product_low + (product_high << 4);
          level_idc <= level_for(total_mbs, pic.mb_cols, pic.mb_rows);
          ring_start <= ring.wr_ptr[pic.stream];
          wait_count <= wait_count + 1'b1;
          if (wait_count == WaitW'(SetupCycles - 1)) begin
            if (room_fail) begin
              status <= STATUS_RING_NO_ROOM;
              state  <= ST_DONE;
            end else if (pic.pic_type == PIC_IDR || pic.new_sps) begin
              state <= ST_SPS;
            end else begin
              state <= ST_MB_WAIT;
            end
          end
        end

        ST_SPS: begin
          if (!hdr_busy) begin
            state <= ST_PPS;
          end
        end

        ST_PPS: begin
          if (!hdr_busy) begin
            state <= ST_PS_END;
          end
        end

        ST_PS_END: begin
          if (!hdr_busy && pack_quiet) begin
            state <= ST_MB_WAIT;
          end
        end

        ST_MB_WAIT: begin
          if (abort_pending) begin
            status <= STATUS_ABORTED;
            state  <= ST_ABORT;
          end else if (ring_fatal) begin
            status <= STATUS_RING_ERROR;
            state  <= ST_FLUSH;
          end else if (bits_in.valid) begin
            if (stale_mb) begin
              state <= ST_DROP;
            end else begin
              cur_rec <= bits_in.rec;
              cur_kind <= bits_in.mb_kind;
              cur_skip <= (bits_in.mb_kind == MB_P_SKIP);
              mb_layer_bits <= '0;
              over_limit <= 1'b0;
              if (!in_slice) begin
                state <= ST_SLICE_HDR;
              end else if (p_pic && bits_in.mb_kind != MB_P_SKIP) begin
                state <= ST_RUN;
              end else begin
                state <= ST_MB_BITS;
              end
            end
          end
        end

        ST_SLICE_HDR: begin
          if (!hdr_busy) begin
            state <= ST_SLICE_WAIT;
          end
        end

        // every coded MB of a P slice carries a run, ue(0) when none is pending
        ST_SLICE_WAIT: begin
          if (!hdr_busy) begin
            state <= (p_pic && !cur_skip) ? ST_RUN : ST_MB_BITS;
          end
        end

        ST_RUN: begin
          if (!hdr_busy) begin
            state <= ST_RUN_WAIT;
          end
        end

        ST_RUN_WAIT: begin
          if (!hdr_busy) begin
            state <= ST_MB_BITS;
          end
        end

        ST_MB_BITS: begin
          if (mb_fire) begin
            state <= ST_DRAIN;
          end
        end

        ST_DRAIN: begin
          if (!hdr_busy && pack_quiet) begin
            state <= ST_CHECK;
            wait_count <= '0;
          end
        end

        ST_CHECK: begin
          wait_count <= wait_count + 1'b1;
          if (wait_count == WaitW'(CheckCycles - 1)) begin
            state <= ST_DECIDE;
          end
        end

        ST_DECIDE: begin
          if (over_limit) begin
            // the MB is gone, so nothing after it may be discarded as its excess
            mb_layer_bits <= '0;
            over_limit <= 1'b0;
            drop_valid <= (cur_rec.epoch == flush.epoch);
            drop_epoch <= cur_rec.epoch;
            state <= ST_MB_WAIT;
          end else if (ring_fail) begin
            status <= STATUS_RING_FULL;
            state  <= ST_ABORT;
          end else if (cap_fail && in_slice) begin
            drop_valid <= (cur_rec.epoch == flush.epoch);
            drop_epoch <= cur_rec.epoch;
            state <= ST_CLOSE_RUN;
          end else begin
            in_slice <= 1'b1;
            if (!in_slice) begin
              slices <= slices + 1'b1;
            end
            pending_run <= cur_skip ? pending_run + 1'b1 : '0;
            committed_mbs <= committed_mbs + 1'b1;
            next_mb <= cur_rec.mb_addr + 1'b1;
            if (last_mb) begin
              closing_picture <= 1'b1;
              state <= ST_CLOSE_RUN;
            end else begin
              state <= ST_MB_WAIT;
            end
          end
        end

        // early close: the open slice ends after its last committed MB, and the
        // rest of a P picture becomes one skip run in a slice of its own, the
        // rest of an IDR picture I16x16 fillers in slices of their own
        ST_ABORT: begin
          closing_picture <= 1'b1;
          fillers <= total_mbs - next_mb;
          if (p_pic) begin
            skip_slice <= 1'b1;
            state <= in_slice ? ST_CLOSE_RUN : ST_ABORT_HDR;
          end else begin
            filling <= 1'b1;
            state   <= in_slice ? ST_CLOSE_TRAIL : ST_ABORT_HDR;
          end
        end

        ST_ABORT_HDR: begin
          if (!hdr_busy) begin
            state <= ST_ABORT_WAIT;
          end
        end

        ST_ABORT_WAIT: begin
          if (!hdr_busy) begin
            slices <= slices + 1'b1;
            if (p_pic) begin
              skip_slice <= 1'b0;
              pending_run <= (MbAddrW + 1)'(total_mbs - next_mb);
              state <= ST_CLOSE_RUN;
            end else begin
              state <= ST_FILL_MB;
            end
          end
        end

        ST_FILL_MB: begin
          if (pack_in_ready) begin
            state <= ST_FILL_DRAIN;
          end
        end

        ST_FILL_DRAIN: begin
          if (pack_quiet) begin
            state <= ST_FILL_CHECK;
            wait_count <= '0;
          end
        end

        ST_FILL_CHECK: begin
          wait_count <= wait_count + 1'b1;
          if (wait_count == WaitW'(CheckCycles - 1)) begin
            state <= ST_FILL_DECIDE;
          end
        end

        // a filler over the cap closes the slice and opens the next one with itself
        ST_FILL_DECIDE: begin
          if (filler_commit) begin
            in_slice <= 1'b1;
            next_mb <= next_mb + 1'b1;
            state <= (next_mb == total_mbs - 1'b1) ? ST_CLOSE_TRAIL : ST_FILL_MB;
          end else begin
            state <= ST_CLOSE_TRAIL;
          end
        end

        ST_CLOSE_RUN: begin
          if (!hdr_busy) begin
            state <= ST_CLOSE_TRAIL;
          end
        end

        ST_CLOSE_TRAIL: begin
          if (!hdr_busy) begin
            state <= ST_CLOSE_WAIT;
          end
        end

        ST_CLOSE_WAIT: begin
          if (!hdr_busy && pack_quiet) begin
            in_slice <= 1'b0;
            pending_run <= '0;
            if (fill_more) begin
              state <= ST_ABORT_HDR;
            end else begin
              state <= closing_picture ? ST_FLUSH : ST_MB_WAIT;
            end
          end
        end

        ST_FLUSH: begin
          if (stage_empty) begin
            state <= ST_FLUSH_WAIT;
          end
        end

        ST_FLUSH_WAIT: begin
          if (ring_flushed) begin
            if (ring_fatal) begin
              status <= STATUS_RING_ERROR;
            end
            state <= ST_DONE;
          end
        end

        ST_DONE: begin
          if (done.ready) begin
            state <= ST_IDLE;
          end
        end

        default: begin
          if (bits_taken && bits_in.mb_last) begin
            state <= ST_MB_WAIT;
          end
        end
      endcase
    end
  end

  // header requests
  assign hdr_start = (state inside {ST_SPS, ST_PPS, ST_SLICE_HDR, ST_ABORT_HDR, ST_RUN,
      ST_CLOSE_TRAIL}) || (state == ST_CLOSE_RUN && p_pic && pending_run != '0);

  always_comb begin
    case (state)
      ST_SPS: hdr_cmd = HDR_SPS;
      ST_PPS: hdr_cmd = HDR_PPS;
      ST_SLICE_HDR, ST_ABORT_HDR: hdr_cmd = HDR_SLICE;
      ST_RUN, ST_CLOSE_RUN: hdr_cmd = HDR_RUN;
      default: hdr_cmd = HDR_TRAIL;
    endcase
  end

  // the header registers both fields while it runs, so they hold through the wait
  assign hdr_first_mb = close_slice_hdr ? next_mb : cur_rec.mb_addr;
  assign hdr_qp = close_slice_hdr ? pic.qp : cur_rec.qp;

  // commit points
  assign mark = (state == ST_PS_END && !hdr_busy && pack_quiet) || commit_now || filler_commit ||
      (state == ST_CLOSE_WAIT && !hdr_busy && pack_quiet);
  assign restore = ((state == ST_DECIDE) && !commit_now) ||
      ((state == ST_FILL_DECIDE) && !filler_commit);

  gv_bsw_hdr u_hdr (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (hdr_start),
      .cmd      (hdr_cmd),
      .pic      (pic),
      .level_idc(level_idc),
      .first_mb (hdr_first_mb),
      .slice_qp (hdr_qp),
      .run      (pending_run),
      .busy     (hdr_busy),
      .out_valid(hdr_valid),
      .out_ready(hdr_ready),
      .out_chunk(hdr_chunk)
  );

  // the ring sums its start address in the first two setup cycles
  assign ring_start_pulse = (state == ST_SETUP) && (wait_count == WaitW'(RingStartCycle));
  assign ring_flush = (state == ST_FLUSH) && stage_empty;

  gv_bsw_bytes u_bytes (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (ring_start_pulse),
      .start_ptr    (ring.wr_ptr[pic.stream]),
      .ring_base    (pic.cfg.ring_base),
      .ring_size    (pic.cfg.ring_size),
      .in_valid     (pack_in_valid),
      .in_ready     (pack_in_ready),
      .in_chunk     (pack_in_chunk),
      .mb_bits_valid(pack_mb_bits_valid),
      .mb_bits      (pack_mb_bits),
      .discard      (over_limit),
      .mark         (mark),
      .restore      (restore),
      .quiet        (pack_quiet),
      .carry_bits   (carry_bits),
      .mark_bytes   (mark_bytes),
      .mark_bits    (mark_bits),
      .stage_empty  (stage_empty),
      .flush        (ring_flush),
      .flushed      (ring_flushed),
      .write_ptr    (ring_write_ptr),
      .fatal        (ring_fatal),
      .wr           (ring_wr)
  );

  gv_bsw_check u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .p_slice    (p_pic),
      .total_mbs  (total_mbs),
      .mb_addr    (cur_rec.mb_addr),
      .skip       (cur_skip),
      .pending_run(pending_run),
      .slice_sum  (slice_sum),
      .mb_bytes   (mark_bytes),
      .carry_bits (carry_bits),
      .slice_cap  (pic.cfg.slice_cap),
      .rd_ptr     (ring.rd_ptr[pic.stream]),
      .wr_ptr     (ring.wr_ptr[pic.stream]),
      .ring_size  (pic.cfg.ring_size),
      .pic_bytes  (pic_bytes),
      .cap_fail   (cap_fail),
      .ring_fail  (ring_fail),
      .room_fail  (room_fail)
  );

  // publish once every write of the picture has its response
  assign ring.publish = (state == ST_FLUSH_WAIT) && ring_flushed && !ring_fatal;
  assign ring.publish_stream = pic.stream;
  assign ring.publish_ptr = ring_write_ptr;

  // commit report
  always_comb begin
    commit_out.valid = (state == ST_DECIDE);
    commit_out.commit.rec = cur_rec;
    commit_out.commit.mb_kind = cur_kind;
    commit_out.commit.mb_bits = (mb_layer_bits > MbLayerW'({MbBitsW{1'b1}})) ? '1 :
        MbBitsW'(mb_layer_bits);
    commit_out.commit.tc = cur_tc;
    commit_out.commit.i4_bottom = cur_i4_bottom;
    if (over_limit) begin
      commit_out.commit.kind = COMMIT_REPLAY_PCM;
    end else if (ring_fail) begin
      commit_out.commit.kind = COMMIT_CLOSED;
    end else if (cap_fail && in_slice) begin
      commit_out.commit.kind = COMMIT_REPLAY_CAP;
    end else begin
      commit_out.commit.kind = COMMIT_OK;
    end
  end

  // accounting, one event per commit point
  assign acct.valid = mark;
  assign acct.stream = pic.stream;
  assign acct.mb_valid = commit_now;
  assign acct.mb_addr = cur_rec.mb_addr;
  assign acct.mb_y = cur_rec.mb_y;
  assign acct.row_end = commit_now && row_end;
  assign acct.pic_end = (state == ST_CLOSE_WAIT) && closing_picture && !fill_more;
  assign acct.bytes = mark_bytes;
  assign acct.bits = mark_bits;

  // picture end report
  assign done.valid = (state == ST_DONE);
  assign done.job_id = pic.job_id;
  assign done.stream = pic.stream;
  assign done.status = status;
  assign done.pic_type = pic.pic_type;
  assign done.bytes = (status == STATUS_RING_NO_ROOM || status == STATUS_RING_ERROR) ? '0 : pic_bytes;
  assign done.ring_start = ring_start;
  assign done.slices = slices;
  assign done.fillers = fillers;
  assign done.committed_mbs = committed_mbs;
  assign done.idr_next = (status != STATUS_OK) && (status != STATUS_RING_NO_ROOM);

endmodule
