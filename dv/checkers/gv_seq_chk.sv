module gv_seq_chk
  import gv_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           job_valid,
    input logic                           job_ready,
    input gv_job_t                        job,
    input logic                           cpl_valid,
    input logic                           cpl_ready,
    input gv_cpl_t                        cpl,
    input logic                           state_wr_valid,
    input stream_e                        state_wr_stream,
    input gv_stream_state_t               state_wr_state,
    input logic                           pic_pre_valid,
    input logic                           pic_pre_ready,
    input gv_pic_t                        pic_pre,
    input logic                           pic_bsw_valid,
    input logic                           pic_bsw_ready,
    input gv_pic_t                        pic_bsw,
    input logic                           pic_dbf_valid,
    input logic                           pic_dbf_ready,
    input gv_pic_t                        pic_dbf,
    input gv_stream_state_t               pre_state_in,
    input gv_stream_state_t               rc_state_in,
    input logic                           run_start,
    input gv_pic_t                        run_pic,
    input logic             [MbAddrW-1:0] run_mb_addr,
    input logic                           run_first_in_slice,
    input logic                           run_force_pcm,
    input logic                           run_window,
    input logic                           run_stop,
    input logic                           flush,
    input logic             [ EpochW-1:0] epoch,
    input logic                           commit_valid,
    input commit_kind_e                   commit_kind,
    input logic                           done_valid,
    input logic                           done_ready,
    input logic             [ JobIdW-1:0] done_job_id,
    input status_e                        done_status,
    input logic             [       31:0] done_bytes,
    input logic             [MbAddrW-1:0] done_committed_mbs,
    input logic                           close_req,
    input logic                           close_fill,
    input logic                           pre_pic_end,
    input logic                           pre_state_valid,
    input logic                           pre_state_ready,
    input gv_stream_state_t               pre_state_out,
    input logic                           rc_state_valid,
    input logic                           rc_state_ready,
    input stream_e                        rc_state_stream,
    input logic                           rc_state_none,
    input gv_stream_state_t               rc_state_out,
    input logic                           ctl_wake,
    input logic                           ctl_running,
    input logic                           run_phase
);

  logic        job_fire;
  logic        cpl_fire;
  logic        done_fire;
  logic        rc_fire;
  logic        pic_offered;

  // job held, its picture and its run, as seen at the ports
  logic        held;
  gv_job_t     held_job;
  logic        pre_taken;
  logic        bsw_taken;
  logic        dbf_taken;
  logic        started;
  logic        reported;
  logic        pre_result;
  logic        rc_taken;
  int unsigned state_writes;
  int unsigned pic_ends;
  int unsigned close_fills;

  assign job_fire = job_valid && job_ready;
  assign cpl_fire = cpl_valid && cpl_ready;
  assign done_fire = done_valid && done_ready;
  assign rc_fire = rc_state_valid && rc_state_ready;
  assign pic_offered = pic_pre_valid || pic_bsw_valid || pic_dbf_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_job <= '0;
      pre_taken <= 1'b0;
      bsw_taken <= 1'b0;
      dbf_taken <= 1'b0;
      started <= 1'b0;
      reported <= 1'b0;
      pre_result <= 1'b0;
      rc_taken <= 1'b0;
      state_writes <= 0;
      pic_ends <= 0;
      close_fills <= 0;
    end else begin
      if (job_fire) begin
        held <= 1'b1;
        held_job <= job;
        pre_taken <= 1'b0;
        bsw_taken <= 1'b0;
        dbf_taken <= 1'b0;
        started <= 1'b0;
        reported <= 1'b0;
        pre_result <= 1'b0;
        rc_taken <= 1'b0;
        state_writes <= 0;
        pic_ends <= 0;
        close_fills <= 0;
      end
      if (cpl_fire) begin
        held <= 1'b0;
      end
      if (pic_pre_valid && pic_pre_ready) begin
        pre_taken <= 1'b1;
      end
      if (pic_bsw_valid && pic_bsw_ready) begin
        bsw_taken <= 1'b1;
      end
      if (pic_dbf_valid && pic_dbf_ready) begin
        dbf_taken <= 1'b1;
      end
      if (run_start) begin
        started <= 1'b1;
      end
      if (done_fire) begin
        reported <= 1'b1;
      end
      if (pre_state_valid && pre_state_ready) begin
        pre_result <= 1'b1;
      end
      if (rc_fire) begin
        rc_taken <= 1'b1;
      end
      if (state_wr_valid) begin
        state_writes <= state_writes + 1;
      end
      if (pre_pic_end) begin
        pic_ends <= pic_ends + 1;
      end
      if (close_fill) begin
        close_fills <= close_fills + 1;
      end
    end
  end

  // quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !job_ready && !cpl_valid && !state_wr_valid &&
      !pic_pre_valid && !pic_bsw_valid && !pic_dbf_valid && !run_start && !run_stop && !flush &&
      !done_ready && !close_req && !close_fill && !pre_pic_end && !pre_state_ready &&
      !rc_state_ready && !ctl_wake)
  else gv_chk_pkg::fail($sformatf("%m"));

  // an offer stays, unchanged, until it is taken
  property hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // handshakes driven by the sequencer
  a_pic_pre_hold :
  assert property (hold(pic_pre_valid, pic_pre_ready, {pic_pre, pre_state_in}))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_pic_bsw_hold :
  assert property (hold(pic_bsw_valid, pic_bsw_ready, {pic_bsw, rc_state_in}))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_pic_dbf_hold :
  assert property (hold(pic_dbf_valid, pic_dbf_ready, pic_dbf))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_cpl_hold :
  assert property (hold(cpl_valid, cpl_ready, cpl))
  else gv_chk_pkg::fail($sformatf("%m"));

  // handshakes driven towards the sequencer
  // the register file drops the offer when ENABLE is cleared, and may mark
  // the waiting head for abort
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && !job_ready |=> !job_valid || $stable(
      {job.job_id, job.stream, job.src_luma, job.src_chroma, job.qp, job.force_idr, job.cfg}
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_done_hold :
  assert property (hold(
      done_valid, done_ready, {done_job_id, done_status, done_bytes, done_committed_mbs}
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_rc_state_hold :
  assert property (hold(
      rc_state_valid, rc_state_ready, {rc_state_stream, rc_state_none, rc_state_out}
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_pre_state_hold :
  assert property (hold(pre_state_valid, pre_state_ready, pre_state_out))
  else gv_chk_pkg::fail($sformatf("%m"));

  // one job at a time, one completion per job taken, in order
  a_job_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) job_fire |-> !held)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_cpl_of_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid |-> held && cpl.job_id == held_job.job_id && cpl.stream == held_job.stream)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_cpl_queued_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && held_job.abort |-> cpl.status == STATUS_ABORTED_QUEUED &&
      cpl.pic_type == PIC_NONE && !pic_offered && !started && state_writes == 0)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_cpl_after_picture :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && !held_job.abort |-> reported && rc_taken && pic_ends == 1 && close_fills <= 1 &&
      state_writes <= 1 && cpl.status != STATUS_ABORTED_QUEUED)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_running_flag :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_running == held)
  else gv_chk_pkg::fail($sformatf("%m"));

  // picture setup only before the run, once per job
  a_pic_before_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    pic_offered |-> held && !held_job.abort && !started)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_offer_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!pic_pre_valid || !pre_taken) && (!pic_bsw_valid || !bsw_taken) &&
      (!pic_dbf_valid || !dbf_taken))
  else gv_chk_pkg::fail($sformatf("%m"));

  // history only from a map of the same geometry that the stream marked usable
  a_pic_history :
  assert property (@(posedge clk) disable iff (!rst_n)
    pic_pre_valid && pic_pre.mmap_hist |-> pic_pre.cfg.mmap_enable &&
      pre_state_in.mmap_hist_valid && pic_pre.pic_type != PIC_P_SKIP &&
      pic_pre.cfg.width == pre_state_in.ref_width && pic_pre.cfg.height == pre_state_in.ref_height &&
      pic_pre.mmap_prev_base == pre_state_in.mmap_prev_base)
  else gv_chk_pkg::fail($sformatf("%m"));

  // an IDR picture is analysed exactly when its window runs
  a_pic_analysed :
  assert property (@(posedge clk) disable iff (!rst_n)
    pic_pre_valid |-> pic_pre.analysed ==
      ((pic_pre.pic_type == PIC_P) || (pic_pre.pic_type == PIC_IDR && run_window)))
  else gv_chk_pkg::fail($sformatf("%m"));

  // the history written back, kept as it was by a skip-only picture
  a_state_history :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_wr_valid |-> (run_pic.pic_type == PIC_P_SKIP) ?
      (state_wr_state.mmap_hist_valid == pre_state_in.mmap_hist_valid &&
        state_wr_state.mmap_prev_base == pre_state_in.mmap_prev_base) :
      (state_wr_state.mmap_prev_base == run_pic.cfg.mmap_base && (!state_wr_state.mmap_hist_valid ||
        (run_pic.cfg.mmap_enable && run_pic.analysed))))
  else gv_chk_pkg::fail($sformatf("%m"));

  // run starts: MB 0 after every port took the picture, then only after a flush
  a_first_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_start && !started |-> pre_taken && bsw_taken && dbf_taken && run_mb_addr == '0 &&
      run_first_in_slice && !run_force_pcm && run_pic == pic_bsw)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_replay_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) run_start && started |-> $past(
      flush
  ) && !reported)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_run_pic_held :
  assert property (@(posedge clk) disable iff (!rst_n) started && !run_start |-> $stable(run_pic))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_stop_while_started :
  assert property (@(posedge clk) disable iff (!rst_n) run_stop |-> started && !run_start && held)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_done_while_started :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_ready |-> (started || run_start) && !reported)
  else gv_chk_pkg::fail($sformatf("%m"));

  // a report that cannot be acted on in this cycle must not arrive
  a_commit_acted_on :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_valid && commit_kind != COMMIT_OK |-> run_phase)
  else gv_chk_pkg::fail($sformatf("%m"));

  // close request held until the writer's report
  a_close_held :
  assert property (@(posedge clk) disable iff (!rst_n) close_req && !done_fire |=> close_req)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_close_ends_at_report :
  assert property (@(posedge clk) disable iff (!rst_n) close_req && done_fire |=> !close_req)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_close_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) close_req |-> started && !reported)
  else gv_chk_pkg::fail($sformatf("%m"));

  // picture end signals only after the report
  a_end_after_report :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pre_pic_end || close_fill || pre_state_ready || state_wr_valid) |-> held && reported)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_fill_before_pre_end :
  assert property (@(posedge clk) disable iff (!rst_n) close_fill |-> pic_ends == 0)
  else gv_chk_pkg::fail($sformatf("%m"));

  // rate control's report of the picture, taken once and before the state write
  a_rc_ready_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    rc_state_ready |-> held && bsw_taken && !rc_taken)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_rc_state_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
    rc_fire |-> rc_state_stream == held_job.stream)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_state_after_rc :
  assert property (@(posedge clk) disable iff (!rst_n) state_wr_valid |-> rc_taken)
  else gv_chk_pkg::fail($sformatf("%m"));

  c_rc_after_pre :
  cover property (@(posedge clk) disable iff (!rst_n) rc_fire && pre_result);

  a_state_write_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_wr_valid |-> state_wr_stream == held_job.stream && !cpl_valid)
  else gv_chk_pkg::fail($sformatf("%m"));

  // the epoch moves exactly with a flush
  a_epoch_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> epoch == (flush ? $past(
      epoch
  ) + 1'b1 : $past(
      epoch
  )))
  else gv_chk_pkg::fail($sformatf("%m"));

endmodule
