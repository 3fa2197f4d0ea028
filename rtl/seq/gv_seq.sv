module gv_seq
  import gv_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
           gv_job_if.dst                   job,
           gv_cpl_if.src                   cpl,
           gv_ctl_if.seq                   ctl,
           gv_state_if.seq                 state,
           gv_pic_if.src                   pic_pre,
           gv_pic_if.src                   pic_bsw,
           gv_pic_if.src                   pic_dbf,
    output gv_stream_state_t               pre_state_in,
    output logic                           run_start,
    output gv_pic_t                        run_pic,
    output logic             [MbAddrW-1:0] run_mb_addr,
    output logic             [   MbXW-1:0] run_mb_x,
    output logic             [   MbYW-1:0] run_mb_y,
    output logic                           run_first_in_slice,
    output logic                           run_force_pcm,
    output logic                           run_window,
    output logic                           run_stop,
           gv_flush_if.src                 flush,
           gv_commit_if.dst                commit,
           gv_picdone_if.dst               done,
    output logic                           close_req,
    output logic                           recq_close_fill,
    output logic                           pre_pic_end,
    output logic                           pre_pic_empty,
    input  logic                           pre_state_valid,
    output logic                           pre_state_ready,
    // pre-analysis and rate control return a whole state, of which only
    // their own fields are taken, and the moving count reaches the host
    // through the wake event alone
    // verilator lint_off UNUSEDSIGNAL
    input  gv_stream_state_t               pre_state_out,
    input  logic             [MbAddrW-1:0] pre_moving_count,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           pre_pic_wake,
    input  logic                           pre_wake,
    input  stream_e                        pre_wake_stream,
    input  logic                           rc_state_valid,
    output logic                           rc_state_ready,
    // rate control reports only the picture that the writer took, so its
    // stream is checked by the bound checker and not used here
    // verilator lint_off UNUSEDSIGNAL
    input  stream_e                        rc_state_stream,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           rc_state_none,
    // verilator lint_off UNUSEDSIGNAL
    input  gv_stream_state_t               rc_state_out,
    // verilator lint_on UNUSEDSIGNAL
    output gv_stream_state_t               rc_state_in,
    input  logic                           dbf_pic_done,
    input  logic                           dbf_pic_err,
    input  logic                           rd_err_valid,
    // the register file captures the error details, only the client matters here
    // verilator lint_off UNUSEDSIGNAL
    input  gv_bus_err_t                    rd_err,
    input  logic                           wr_err_valid,
    input  gv_bus_err_t                    wr_err,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           pipe_idle,
    input  logic                           rdma_idle,
    input  logic                           wdma_idle
);

  typedef enum logic [3:0] {
    SEQ_IDLE,
    SEQ_CHECK,
    SEQ_BUILD,
    SEQ_OFFER,
    SEQ_RUN,
    SEQ_REPLAY,
    SEQ_HALT,
    SEQ_STOP,
    SEQ_FLUSH,
    SEQ_FILL,
    SEQ_PRE_END,
    SEQ_DRAIN,
    SEQ_WRITE,
    SEQ_CPL
  } seq_state_e;

  localparam int unsigned CountW = 2 * MbXW;
  // the motion map pitch is mb_cols rounded up to 16 bytes, so it counts
  // 256-pixel groups of the width
  localparam int unsigned MapGroupW = DimW - 8 + 1;
  localparam int unsigned MapRowsW = DimW - 4 + 1;
  localparam int unsigned MapUnitsW = MapGroupW + MapRowsW;

  seq_state_e                       state_q;
  logic                             held_q;
  gv_job_t                          job_q;
  gv_stream_state_t                 stream_q;

  // picture setup
  logic             [     MbXW-1:0] mb_cols_q;
  logic             [  MbRowsW-1:0] mb_rows_q;
  logic                             same_geometry_q;
  logic                             period_due_q;
  logic             [FrameNumW-1:0] next_frame_num_q;
  logic                             map_same_base_q;
  logic             [MapUnitsW-1:0] map_units_q;
  logic             [      AddrW:0] map_bytes;
  logic             [MapGroupW-1:0] map_groups;
  logic             [ MapRowsW-1:0] map_rows;
  logic                             window;
  logic                             analysed;
  logic                             analysed_q;
  logic                             map_apart;
  logic                             mmap_hist_q;
  logic             [  MbAddrW-1:0] total_mbs_q;
  logic                             idr;
  logic                             idr_q;
  logic                             recon_buf;
  logic                             recon_buf_q;
  logic                             window_q;
  pic_type_e                        pic_type_q;
  logic             [FrameNumW-1:0] frame_num_q;
  gv_pic_t                          pic;
  logic                             offer_pre_q;
  logic                             offer_bsw_q;
  logic                             offer_dbf_q;
  logic                             offer_done;
  logic                             rc_armed_q;

  // run control
  logic                             run_start_q;
  logic             [  MbAddrW-1:0] run_mb_addr_q;
  logic             [     MbXW-1:0] run_mb_x_q;
  logic             [     MbYW-1:0] run_mb_y_q;
  logic                             run_first_q;
  logic                             run_pcm_q;
  logic                             run_stop_q;
  logic                             stopped_q;
  logic                             flushed_q;
  logic                             flush_q;
  logic             [   EpochW-1:0] epoch_q;
  logic                             abort_q;
  logic                             close_q;
  logic                             replay;
  logic                             abort_hit;

  // picture end
  logic                             done_fire;
  status_e                          done_status_q;
  logic             [         31:0] done_bytes_q;
  logic             [         31:0] done_ring_start_q;
  logic             [         15:0] done_slices_q;
  logic             [  MbAddrW-1:0] done_fillers_q;
  logic             [  MbAddrW-1:0] done_committed_q;
  logic                             done_idr_next_q;
  logic                             early_q;
  logic                             close_fill_q;
  logic                             pre_end_q;
  logic                             pre_taken_q;
  logic                             pre_fire;
  logic                             dbf_done_q;
  logic                             rd_err_q;
  logic                             wr_err_q;
  logic                             rc_seen_q;
  logic                             rc_none_q;
  logic             [     SadW-1:0] pre_floor_q;
  logic             [         31:0] pre_sad_sum_q;
  logic                             pic_wake_q;
  logic             [     Qp6W-1:0] rc_qp6_q;
  logic             [         31:0] rc_bucket_q;
  logic                             rc_scene_q;
  logic                             rc_skip_q;
  logic                             rc_still_q;
  logic                             drained;
  logic                             collect;
  logic                             rc_take;

  // write-back and completion
  logic                             write_back;
  gv_stream_state_t                 next_state;
  status_e                          final_status;
  logic                             state_wr_q;
  logic                             cpl_valid_q;
  gv_cpl_t                          cpl_q;
  logic                             job_fire;
  logic                             job_take;
  logic                             cpl_fire;
  logic                             wake_q;
  stream_e                          wake_stream_q;

  assign job_fire = job.valid && job.ready;

  // the data registers take the job without the reset term, which is late and has no use there
  assign job_take = job.valid && (state_q == SEQ_IDLE) && ctl.enable;
  assign cpl_fire = cpl.valid && cpl.ready;
  assign done_fire = done.valid && done.ready;
  assign pre_fire = pre_state_valid && pre_state_ready;

  // job intake
  assign job.ready = rst_n && (state_q == SEQ_IDLE) && ctl.enable;

  // picture ports
  assign pic_pre.valid = rst_n && offer_pre_q;
  assign pic_bsw.valid = rst_n && offer_bsw_q;
  assign pic_dbf.valid = rst_n && offer_dbf_q;
  assign pic_pre.pic = pic;
  assign pic_bsw.pic = pic;
  assign pic_dbf.pic = pic;
  assign pre_state_in = stream_q;
  assign rc_state_in = stream_q;

  // the last open offer is taken in this cycle
  assign offer_done = (!offer_pre_q || pic_pre.ready) && (!offer_bsw_q || pic_bsw.ready) &&
      (!offer_dbf_q || pic_dbf.ready);

  // run outputs
  assign run_start = rst_n && run_start_q;
  assign run_pic = pic;
  assign run_mb_addr = run_mb_addr_q;
  assign run_mb_x = run_mb_x_q;
  assign run_mb_y = run_mb_y_q;
  assign run_first_in_slice = run_first_q;
  assign run_force_pcm = run_pcm_q;
  assign run_window = window_q;
  assign run_stop = rst_n && run_stop_q;
  assign flush.flush = rst_n && flush_q;
  assign flush.epoch = epoch_q;
  assign close_req = rst_n && close_q;
  assign recq_close_fill = rst_n && close_fill_q;
  assign pre_pic_end = rst_n && pre_end_q;
  assign pre_pic_empty = (done_status_q == STATUS_RING_NO_ROOM);
  assign pre_state_ready = rst_n && (state_q == SEQ_DRAIN) && !pre_taken_q;
  assign done.ready = rst_n && (state_q == SEQ_RUN);

  assign replay = commit.valid && !stopped_q &&
      ((commit.commit.kind == COMMIT_REPLAY_CAP) || (commit.commit.kind == COMMIT_REPLAY_PCM));
  assign abort_hit = ctl.abort && (ctl.abort_job_id == job_q.job_id);

  // results stop counting once the completion is decided, so the state and the entry agree
  assign collect = held_q && (state_q != SEQ_WRITE) && (state_q != SEQ_CPL) &&
      !(state_q == SEQ_DRAIN && drained);
  // rate control reports once for every picture that the writer took
  assign rc_state_ready = rst_n && rc_armed_q && !rc_seen_q;
  assign rc_take = rc_state_valid && rc_state_ready;

  // every unit has left the picture
  assign drained = pre_taken_q && rc_seen_q && dbf_done_q && pipe_idle && rdma_idle && wdma_idle;

  // sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
      held_q <= 1'b0;
      offer_pre_q <= 1'b0;
      offer_bsw_q <= 1'b0;
      offer_dbf_q <= 1'b0;
      rc_armed_q <= 1'b0;
      run_start_q <= 1'b0;
      run_stop_q <= 1'b0;
      stopped_q <= 1'b0;
      flushed_q <= 1'b0;
      flush_q <= 1'b0;
      epoch_q <= '0;
      abort_q <= 1'b0;
      close_q <= 1'b0;
      early_q <= 1'b0;
      close_fill_q <= 1'b0;
      pre_end_q <= 1'b0;
      pre_taken_q <= 1'b0;
      state_wr_q <= 1'b0;
      cpl_valid_q <= 1'b0;
    end else begin
      run_start_q <= 1'b0;
      run_stop_q <= 1'b0;
      flush_q <= 1'b0;
      close_fill_q <= 1'b0;
      pre_end_q <= 1'b0;
      state_wr_q <= 1'b0;

      if (pic_pre.valid && pic_pre.ready) begin
        offer_pre_q <= 1'b0;
      end
      if (pic_bsw.valid && pic_bsw.ready) begin
        offer_bsw_q <= 1'b0;
        rc_armed_q  <= 1'b1;
      end
      if (pic_dbf.valid && pic_dbf.ready) begin
        offer_dbf_q <= 1'b0;
      end

      // an abort is acted on only while the picture runs
      if (held_q && abort_hit) begin
        abort_q <= 1'b1;
      end

      if (cpl_fire) begin
        cpl_valid_q <= 1'b0;
        held_q <= 1'b0;
        rc_armed_q <= 1'b0;
        state_q <= SEQ_IDLE;
      end

      case (state_q)
        SEQ_IDLE: begin
          if (job_fire) begin
            held_q <= 1'b1;
            abort_q <= 1'b0;
            close_q <= 1'b0;
            stopped_q <= 1'b0;
            flushed_q <= 1'b0;
            pre_taken_q <= 1'b0;
            state_q <= SEQ_CHECK;
          end
        end

        // a job marked in the queue completes without a picture
        SEQ_CHECK: begin
          if (job_q.abort) begin
            cpl_valid_q <= 1'b1;
            state_q <= SEQ_CPL;
          end else begin
            state_q <= SEQ_BUILD;
          end
        end

        SEQ_BUILD: begin
          offer_pre_q <= 1'b1;
          offer_bsw_q <= 1'b1;
          offer_dbf_q <= 1'b1;
          state_q <= SEQ_OFFER;
        end

        SEQ_OFFER: begin
          if (offer_done) begin
            run_start_q <= 1'b1;
            state_q <= SEQ_RUN;
          end
        end

        SEQ_RUN: begin
          if (done_fire) begin
            close_q <= 1'b0;
            early_q <= (done.committed_mbs != total_mbs_q);
            state_q <= SEQ_STOP;
          end else if (replay) begin
            flush_q <= 1'b1;
            epoch_q <= epoch_q + 1'b1;
            state_q <= SEQ_REPLAY;
          end else if (commit.valid && commit.commit.kind == COMMIT_CLOSED && !stopped_q) begin
            run_stop_q <= 1'b1;
            stopped_q <= 1'b1;
            state_q <= SEQ_HALT;
          end else if (abort_q && !close_q) begin
            close_q <= 1'b1;
            if (!stopped_q) begin
              run_stop_q <= 1'b1;
              stopped_q  <= 1'b1;
            end
          end
        end

        // flush in this cycle, run start in the next
        SEQ_REPLAY: begin
          run_start_q <= 1'b1;
          state_q <= SEQ_RUN;
        end

        // the writer takes no further MB after a closed commit, so the flush is safe at once
        SEQ_HALT: begin
          flush_q   <= 1'b1;
          epoch_q   <= epoch_q + 1'b1;
          flushed_q <= 1'b1;
          state_q   <= SEQ_RUN;
        end

        SEQ_STOP: begin
          if (early_q && !stopped_q) begin
            run_stop_q <= 1'b1;
            stopped_q  <= 1'b1;
          end
          state_q <= SEQ_FLUSH;
        end

        SEQ_FLUSH: begin
          if (early_q && !flushed_q) begin
            flush_q   <= 1'b1;
            epoch_q   <= epoch_q + 1'b1;
            flushed_q <= 1'b1;
          end
          state_q <= SEQ_FILL;
        end

        SEQ_FILL: begin
          close_fill_q <= early_q;
          state_q <= SEQ_PRE_END;
        end

        SEQ_PRE_END: begin
          pre_end_q <= 1'b1;
          state_q   <= SEQ_DRAIN;
        end

        SEQ_DRAIN: begin
          if (pre_fire) begin
            pre_taken_q <= 1'b1;
          end
          if (drained) begin
            state_wr_q <= write_back;
            state_q <= SEQ_WRITE;
          end
        end

        SEQ_WRITE: begin
          cpl_valid_q <= 1'b1;
          state_q <= SEQ_CPL;
        end

        default: ;
      endcase
    end
  end

  // job and stream state, captured at hand-over
  always_ff @(posedge clk) begin
    if (job_take) begin
      job_q <= job.job;
      stream_q <= state.state[job.job.stream];
    end
  end

  // motion map size in 16-byte units, registered before its ends are compared
  assign map_groups = MapGroupW'(job_q.cfg.width[DimW-1:8]) + MapGroupW'(|job_q.cfg.width[7:0]);
  assign map_rows   = MapRowsW'(job_q.cfg.height[DimW-1:4]) + MapRowsW'(|job_q.cfg.height[3:0]);

  // setup, first cycle
  always_ff @(posedge clk) begin
    if (state_q == SEQ_CHECK) begin
      mb_cols_q <= MbXW'(job_q.cfg.width[DimW-1:4]) + MbXW'(|job_q.cfg.width[3:0]);
      mb_rows_q <= MbRowsW'(job_q.cfg.height[DimW-1:4]) + MbRowsW'(|job_q.cfg.height[3:0]);
      same_geometry_q <= (job_q.cfg.width == stream_q.ref_width) &&
          (job_q.cfg.height == stream_q.ref_height) &&
          (job_q.cfg.recon_stride == stream_q.ref_recon_stride) &&
          (job_q.cfg.recon_base0 == stream_q.ref_recon_base0) &&
          (job_q.cfg.recon_base1 == stream_q.ref_recon_base1);
      period_due_q <= (job_q.cfg.idr_period != '0) &&
          ({1'b0, stream_q.pics_since_idr} + 17'd1 >= {1'b0, job_q.cfg.idr_period});
      next_frame_num_q <= stream_q.frame_num + 1'b1;
      map_same_base_q <= (job_q.cfg.mmap_base == stream_q.mmap_prev_base);
      map_units_q <= MapUnitsW'(map_groups) * MapUnitsW'(map_rows);
    end
  end

  // setup, second cycle
  assign idr = !stream_q.ref_valid || job_q.force_idr || stream_q.ref_damaged || period_due_q ||
      !same_geometry_q;
  assign recon_buf = stream_q.ref_valid && !stream_q.ref_buf;

  // An IDR picture is analysed only when its window runs, because the search
  // reads no reference otherwise and every SAD would be 0.
  assign window = !idr || (stream_q.ref_valid && same_geometry_q);
  assign analysed = window && (idr || !stream_q.skip_next);

  // an analysed picture has the reference's geometry, so both maps have the job's size
  assign map_bytes = (AddrW + 1)'({map_units_q, 4'b0000});
  assign map_apart = ({1'b0, job_q.cfg.mmap_base} + map_bytes <= {1'b0, stream_q.mmap_prev_base}) ||
      ({1'b0, stream_q.mmap_prev_base} + map_bytes <= {1'b0, job_q.cfg.mmap_base});

  always_ff @(posedge clk) begin
    if (state_q == SEQ_BUILD) begin
      idr_q <= idr;
      recon_buf_q <= recon_buf;
      window_q <= window;
      total_mbs_q <= MbAddrW'(CountW'(mb_cols_q) * CountW'(mb_rows_q));
      frame_num_q <= idr ? '0 : next_frame_num_q;
      analysed_q <= analysed;
      mmap_hist_q <= analysed && job_q.cfg.mmap_enable && stream_q.mmap_hist_valid &&
          (map_same_base_q || map_apart);
      if (idr) begin
        pic_type_q <= PIC_IDR;
      end else if (stream_q.skip_next) begin
        pic_type_q <= PIC_P_SKIP;
      end else begin
        pic_type_q <= PIC_P;
      end
    end
  end

  // the rest of the record comes from the job and the state, which hold still for the whole job
  always_comb begin
    pic = '0;
    pic.job_id = job_q.job_id;
    pic.stream = job_q.stream;
    pic.pic_type = pic_type_q;
    pic.new_sps = idr_q;
    pic.qp = job_q.qp;
    pic.mb_cols = mb_cols_q;
    pic.mb_rows = mb_rows_q;
    pic.crop_right = 4'(-job_q.cfg.width[3:0]);
    pic.crop_bottom = 4'(-job_q.cfg.height[3:0]);
    pic.frame_num = frame_num_q;
    pic.idr_pic_id = stream_q.idr_pic_id;
    pic.src_luma = job_q.src_luma;
    pic.src_chroma = job_q.src_chroma;
    pic.src_stride = job_q.cfg.src_stride;
    pic.ref_base = stream_q.ref_buf ? job_q.cfg.recon_base1 : job_q.cfg.recon_base0;
    pic.recon_base = recon_buf_q ? job_q.cfg.recon_base1 : job_q.cfg.recon_base0;
    pic.recon_stride = job_q.cfg.recon_stride;
    pic.analysed = analysed_q;
    pic.mmap_hist = mmap_hist_q;
    pic.mmap_prev_base = stream_q.mmap_prev_base;
    pic.cfg = job_q.cfg;
  end

  // run start position
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_mb_addr_q <= '0;
      run_mb_x_q <= '0;
      run_mb_y_q <= '0;
      run_first_q <= 1'b0;
      run_pcm_q <= 1'b0;
    end else if (state_q == SEQ_OFFER && offer_done) begin
      run_mb_addr_q <= '0;
      run_mb_x_q <= '0;
      run_mb_y_q <= '0;
      run_first_q <= 1'b1;
      run_pcm_q <= 1'b0;
    end else if (state_q == SEQ_RUN && !done_fire && replay) begin
      run_mb_addr_q <= commit.commit.rec.mb_addr;
      run_mb_x_q <= commit.commit.rec.mb_x;
      run_mb_y_q <= commit.commit.rec.mb_y;
      // a PCM replay keeps the slice start of the MB it repeats
      run_first_q <= (commit.commit.kind == COMMIT_REPLAY_CAP) || commit.commit.rec.first_in_slice;
      run_pcm_q <= (commit.commit.kind == COMMIT_REPLAY_PCM);
    end
  end

  // writer report
  always_ff @(posedge clk) begin
    if (state_q == SEQ_RUN && done_fire) begin
      done_status_q <= done.status;
      done_bytes_q <= done.bytes;
      done_ring_start_q <= done.ring_start;
      done_slices_q <= done.slices;
      done_fillers_q <= done.fillers;
      done_committed_q <= done.committed_mbs;
      done_idr_next_q <= done.idr_next;
    end
  end

  // window read errors, and fillers that commit
  logic               ref_err_q;
  logic               mmap_err_q;
  logic [MbAddrW-1:0] err_fillers_q;
  logic [MbAddrW-1:0] fillers_q;

  // results of the other units, and errors while the job is held
  always_ff @(posedge clk) begin
    if (!rst_n || job_fire) begin
      dbf_done_q    <= 1'b0;
      rd_err_q      <= 1'b0;
      ref_err_q     <= 1'b0;
      err_fillers_q <= '0;
      wr_err_q      <= 1'b0;
      mmap_err_q    <= 1'b0;
      rc_seen_q     <= 1'b0;
    end else begin
      if (dbf_pic_done && collect) begin
        dbf_done_q <= 1'b1;
      end
      if (rd_err_valid && collect) begin
        rd_err_q <= 1'b1;
      end
      if (rd_err_valid && collect && (rd_err.client == 2'(RD_CLIENT_REF))) begin
        ref_err_q <= 1'b1;
      end
      // fillers of a read error pass through the pipeline and commit
      if (collect && commit.valid && (commit.commit.kind == COMMIT_OK) &&
          commit.commit.rec.filler) begin
        err_fillers_q <= err_fillers_q + 1'b1;
      end
      if (collect && ((wr_err_valid && wr_err.client != 2'(WR_CLIENT_RING)) ||
                     (dbf_pic_done && dbf_pic_err))) begin
        wr_err_q <= 1'b1;
      end
      if (collect && wr_err_valid && (wr_err.client == 2'(WR_CLIENT_MMAP))) begin
        mmap_err_q <= 1'b1;
      end
      if (rc_take) begin
        rc_seen_q <= 1'b1;
      end
    end
  end

  // summed every cycle, so that synthesis does not share this adder with the
  // count, whose operands arrive late through the idle inputs
  always_ff @(posedge clk) begin
    fillers_q <= done_fillers_q + err_fillers_q;
  end

  always_ff @(posedge clk) begin
    if (pre_fire) begin
      pre_floor_q <= pre_state_out.noise_floor;
      pre_sad_sum_q <= pre_state_out.prev_sad_sum;
      pic_wake_q <= pre_pic_wake;
    end
    if (rc_take) begin
      rc_none_q <= rc_state_none;
      rc_qp6_q <= rc_state_out.qp6;
      rc_bucket_q <= rc_state_out.bucket_level;
      rc_scene_q <= rc_state_out.scene_change;
      rc_skip_q <= rc_state_out.skip_next;
      rc_still_q <= rc_state_out.prev_still;
    end
  end

  // status and stream state after the picture
  always_comb begin
    if (done_status_q != STATUS_OK) begin
      final_status = done_status_q;
    end else if (rd_err_q) begin
      final_status = STATUS_READ_ERROR;
    end else if (wr_err_q) begin
      final_status = STATUS_WRITE_ERROR;
    end else begin
      final_status = STATUS_OK;
    end
  end

  assign write_back = (done_status_q != STATUS_RING_NO_ROOM);

  always_comb begin
    next_state = stream_q;
    next_state.ref_valid = 1'b1;
    next_state.ref_buf = recon_buf_q;
    // a P_Skip filler predicted from a failed window read differs from what
    // the decoder predicts, so a failed reference read in a P picture damages it
    next_state.ref_damaged = done_idr_next_q || wr_err_q || (ref_err_q && !idr_q);
    next_state.ref_width = job_q.cfg.width;
    next_state.ref_height = job_q.cfg.height;
    next_state.ref_recon_stride = job_q.cfg.recon_stride;
    next_state.ref_recon_base0 = job_q.cfg.recon_base0;
    next_state.ref_recon_base1 = job_q.cfg.recon_base1;
    next_state.frame_num = frame_num_q;
    if (idr_q) begin
      next_state.idr_pic_id = stream_q.idr_pic_id + 1'b1;
      next_state.pics_since_idr = '0;
    end else begin
      next_state.pics_since_idr = stream_q.pics_since_idr + 1'b1;
    end
    next_state.noise_floor  = pre_floor_q;
    next_state.prev_sad_sum = pre_sad_sum_q;
    // a skip-only picture, the only one neither IDR nor analysed, keeps the history
    if (idr_q || analysed_q) begin
      next_state.mmap_hist_valid = analysed_q && job_q.cfg.mmap_enable && !mmap_err_q;
      next_state.mmap_prev_base  = job_q.cfg.mmap_base;
    end
    if (!rc_none_q) begin
      next_state.qp6 = rc_qp6_q;
      next_state.bucket_level = rc_bucket_q;
      next_state.scene_change = rc_scene_q;
      next_state.skip_next = rc_skip_q;
      next_state.prev_still = rc_still_q;
    end else begin
      next_state.qp6 = Qp6W'(job_q.qp) * Qp6W'(6);
    end
  end

  assign state.wr_valid  = rst_n && state_wr_q;
  assign state.wr_stream = job_q.stream;
  assign state.wr_state  = next_state;

  // completion entry
  always_ff @(posedge clk) begin
    if (state_q == SEQ_CHECK) begin
      cpl_q.job_id <= job_q.job_id;
      cpl_q.stream <= job_q.stream;
      cpl_q.status <= STATUS_ABORTED_QUEUED;
      cpl_q.pic_type <= PIC_NONE;
      cpl_q.ref_buf <= stream_q.ref_buf;
      cpl_q.bytes <= '0;
      cpl_q.ring_start <= '0;
      cpl_q.slices <= '0;
      cpl_q.fillers <= '0;
      cpl_q.committed_mbs <= '0;
      cpl_q.wake <= 1'b0;
    end else if (state_q == SEQ_DRAIN && drained) begin
      cpl_q.status <= final_status;
      cpl_q.pic_type <= write_back ? pic_type_q : PIC_NONE;
      cpl_q.ref_buf <= write_back ? recon_buf_q : stream_q.ref_buf;
      cpl_q.bytes <= done_bytes_q;
      cpl_q.ring_start <= done_ring_start_q;
      cpl_q.slices <= done_slices_q;
      cpl_q.fillers <= fillers_q;
      cpl_q.committed_mbs <= done_committed_q;
      cpl_q.wake <= pic_wake_q;
    end
  end

  assign cpl.valid = rst_n && cpl_valid_q;
  assign cpl.cpl   = cpl_q;

  // control interface
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wake_q <= 1'b0;
      wake_stream_q <= STREAM_MAIN;
    end else begin
      wake_q <= pre_wake;
      wake_stream_q <= pre_wake_stream;
    end
  end

  assign ctl.busy = rst_n && held_q;
  assign ctl.running = rst_n && held_q;
  assign ctl.running_job_id = job_q.job_id;
  assign ctl.running_stream = job_q.stream;
  assign ctl.wake = rst_n && wake_q;
  assign ctl.wake_stream = wake_stream_q;

endmodule
