module gv_regs_chk
  import gv_pkg::*;
  import gv_regs_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     job_valid,
    input logic                     job_ready,
    input gv_job_t                  job_data,
    input logic                     cpl_valid,
    input logic                     cpl_ready,
    input gv_cpl_t                  cpl_data,
    input logic                     ctl_enable,
    input logic                     ctl_abort,
    input logic                     ctl_running,
    input stream_e                  ctl_running_stream,
    input logic                     state_wr_valid,
    input stream_e                  state_wr_stream,
    input logic                     ring_publish,
    input stream_e                  ring_publish_stream,
    input logic    [NumStreams-1:0] reset_state,
    input logic    [           3:0] pending_main,
    input logic    [           3:0] pending_preview,
    input logic    [           2:0] queue_count,
    input logic                     queue_full,
    input logic    [           3:0] cpl_count,
    input logic    [           3:0] in_flight,
    input logic                     accept,
    input logic    [           5:0] irq_status,
    input logic    [           5:0] irq_enable,
    input logic                     irq
);

  logic job_fire;
  logic cpl_fire;
  logic [JobIdW-1:0] handover_id;
  logic [JobIdW-1:0] retire_id;
  logic [NumStreams-1:0] stream_pending;

  assign job_fire = job_valid && job_ready;
  assign cpl_fire = cpl_valid && cpl_ready;
  assign stream_pending[STREAM_MAIN] = (pending_main != '0);
  assign stream_pending[STREAM_PREVIEW] = (pending_preview != '0);

  // ids handed over and retired, in acceptance order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handover_id <= '0;
      retire_id   <= '0;
    end else begin
      if (job_fire) begin
        handover_id <= handover_id + 1'b1;
      end
      if (cpl_fire) begin
        retire_id <= retire_id + 1'b1;
      end
    end
  end

  // queue and FIFO bounds
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 3'd4)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_queue_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) queue_full == (queue_count == 3'd4))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_cpl_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_count <= 4'd8)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_cpl_ready_full :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_ready == (rst_n && cpl_count != 4'd8))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_accept_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !queue_full || job_fire)
  else gv_chk_pkg::fail($sformatf("%m"));

  // job hand-over: only while enabled, in order, none lost or repeated
  a_job_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> ctl_enable && queue_count != '0)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_job_order :
  assert property (@(posedge clk) disable iff (!rst_n) job_fire |-> job_data.job_id == handover_id)
  else gv_chk_pkg::fail($sformatf("%m"));

  // a job with rate settings out of range never reaches the sequencer
  a_job_rate_params :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_fire |-> job_data.cfg.rc_bucket_high <= 7'(MaxBucketHigh) &&
      job_data.cfg.rc_idr_ratio >= 6'(MinIdrRatio))
  else gv_chk_pkg::fail($sformatf("%m"));

  // completions: in order, each of a held job
  a_cpl_order :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_fire |-> cpl_data.job_id == retire_id)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_cpl_of_held_job :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_fire |-> in_flight != '0)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_cpl_stream_pending :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_fire |-> stream_pending[cpl_data.stream])
  else gv_chk_pkg::fail($sformatf("%m"));

  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight != 4'hF)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_data
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  // stream state and ring pointers are written only for a stream with a job
  a_state_write_no_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_wr_valid |-> !reset_state[state_wr_stream])
  else gv_chk_pkg::fail($sformatf("%m"));

  a_state_write_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_wr_valid |-> stream_pending[state_wr_stream])
  else gv_chk_pkg::fail($sformatf("%m"));

  a_publish_no_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_publish |-> !reset_state[ring_publish_stream])
  else gv_chk_pkg::fail($sformatf("%m"));

  a_publish_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_publish |-> stream_pending[ring_publish_stream])
  else gv_chk_pkg::fail($sformatf("%m"));

  a_reset_state_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    reset_state[STREAM_MAIN] |-> !stream_pending[STREAM_MAIN] &&
      !(ctl_running && ctl_running_stream == STREAM_MAIN))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_reset_state_idle_preview :
  assert property (@(posedge clk) disable iff (!rst_n)
    reset_state[STREAM_PREVIEW] |-> !stream_pending[STREAM_PREVIEW] &&
      !(ctl_running && ctl_running_stream == STREAM_PREVIEW))
  else gv_chk_pkg::fail($sformatf("%m"));

  // interrupt and abort outputs
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_abort |=> !ctl_abort)
  else gv_chk_pkg::fail($sformatf("%m"));

  // scenarios worth seeing
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full);

  c_cpl_full_push_wait :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_valid && !cpl_ready);

  c_aborted_handover :
  cover property (@(posedge clk) disable iff (!rst_n) job_fire && job_data.abort);

  c_running_abort :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_abort);

endmodule
