module gv_pre_chk
  import gv_pkg::*;
  import gv_pre_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         pic_fire,
    input gv_pic_t                                      pic_q,
    input logic                                         pa_sad_valid,
    input logic                                         pa_ans_valid,
    input logic                                         pa_ans_ready,
    input logic             [         2:0]              pa_flags,
    input logic                                         flush,
    input logic                                         roi_req_valid,
    input logic                                         roi_req_ready,
    input gv_rd_req_t                                   roi_req,
    input logic                                         roi_flush,
    input logic                                         roi_data_valid,
    input logic             [  RdTagW-1:0]              roi_data_tag,
    input logic                                         mmap_req_valid,
    input logic                                         mmap_req_ready,
    input gv_wr_req_t                                   mmap_req,
    input logic                                         mmap_wvalid,
    input logic                                         mmap_wready,
    input logic             [AxiDataW-1:0]              mmap_wdata,
    input logic             [AxiStrbW-1:0]              mmap_wstrb,
    input logic                                         mmap_wlast,
    input logic                                         mmap_push,
    input logic             [   AddrW-1:0]              mmap_push_addr,
    input logic                                         mmap_addr_ready,
    input logic                                         mmap_data_ready,
    input logic                                         counted,
    input logic                                         state_out_valid,
    input logic                                         state_out_ready,
    input gv_stream_state_t                             state_out,
    input logic             [ MbAddrW-1:0]              moving_count,
    input logic                                         pic_wake,
    input logic                                         wake,
    input logic             [HistBins-1:0][MbAddrW-1:0] hist,
    input logic             [ MbAddrW-1:0]              committed,
    input logic                                         idle
);

  logic                        pending;
  int unsigned                 wakes;
  longint unsigned             bytes_counted;
  longint unsigned             bytes_written;
  logic            [AddrW-1:0] map_end;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pending <= 1'b0;
    end else if (pa_sad_valid) begin
      pending <= 1'b1;
    end else if (pa_ans_valid && pa_ans_ready) begin
      pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || pic_fire) begin
      wakes <= 0;
    end else if (wake) begin
      wakes <= wakes + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bytes_counted <= 0;
      bytes_written <= 0;
    end else begin
      if (counted && pic_q.cfg.mmap_enable) begin
        bytes_counted <= bytes_counted + 1;
      end
      if (mmap_wvalid && mmap_wready) begin
        bytes_written <= bytes_written + longint'($countones(mmap_wstrb));
      end
    end
  end

  int unsigned hist_total;

  always_comb begin
    hist_total = 0;
    for (int b = 0; b < HistBins; b++) begin
      hist_total += int'(hist[b]);
    end
  end

  assign map_end = pic_q.cfg.mmap_base + AddrW'(pic_q.mb_rows) *
      ((AddrW'(pic_q.mb_cols) + AddrW'(15)) & ~AddrW'(15));

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !pa_ans_valid && !roi_req_valid && !mmap_req_valid &&
                   !mmap_wvalid && !state_out_valid && !wake)
  else gv_chk_pkg::fail($sformatf("%m"));

  // handshakes
  a_ans_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pa_ans_valid && !pa_ans_ready && !flush |=> flush || (pa_ans_valid && $stable(
      pa_flags
  )))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_roi_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && roi_req_valid && !roi_req_ready && !roi_flush |=> roi_flush ||
      (roi_req_valid && $stable(
      roi_req
  )))
  else gv_chk_pkg::fail($sformatf("%m"));

  // a moving MB is never still
  a_moving_not_still :
  assert property (@(posedge clk) disable iff (!rst_n) pa_ans_valid |-> !(pa_flags[2] && pa_flags[1]))
  else gv_chk_pkg::fail($sformatf("%m"));

  // the first P picture of a stream starts from floor_max
  a_first_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_out_valid && (pic_q.pic_type == PIC_IDR) && !state_out.ref_valid |->
      state_out.noise_floor == pic_q.cfg.floor_max)
  else gv_chk_pkg::fail($sformatf("%m"));

  // ROI row slots: requests and data name one of the slots
  a_roi_req_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      roi_req_valid |-> roi_req.tag < RdTagW'(RoiSlots))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_roi_data_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      roi_data_valid |-> roi_data_tag < RdTagW'(RoiSlots))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_mmap_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && mmap_req_valid && !mmap_req_ready |=> mmap_req_valid && $stable(
      mmap_req
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_mmap_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && mmap_wvalid && !mmap_wready |=> mmap_wvalid && $stable(
      {mmap_wdata, mmap_wstrb, mmap_wlast}
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_state_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && state_out_valid && !state_out_ready |=> state_out_valid &&
      $stable(
      {state_out, moving_count, pic_wake}
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  // one decision per sad
  a_no_pulse_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pa_sad_valid |-> !pending)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_answer_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pa_ans_valid |-> pending)
  else gv_chk_pkg::fail($sformatf("%m"));

  // wake
  a_wake_once :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && wake |-> wakes == 0)
  else gv_chk_pkg::fail($sformatf("%m"));

  // histogram
  a_hist_total :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> hist_total == int'(committed))
  else gv_chk_pkg::fail($sformatf("%m"));

  // motion map
  a_map_byte_per_mb :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && idle |-> bytes_counted == bytes_written)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_map_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && mmap_push |-> mmap_push_addr[3:0] == '0 && mmap_push_addr >= pic_q.cfg.mmap_base &&
      mmap_push_addr < map_end)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_map_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && mmap_req_valid |-> mmap_req.beats == 5'd1)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_map_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && mmap_push |-> mmap_addr_ready && mmap_data_ready)
  else gv_chk_pkg::fail($sformatf("%m"));

endmodule
