module gv_pre_chk
  import gv_pkg::*;
  import gv_pre_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         pic_fire,
    input logic                                         empty,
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
    input logic                                         analysed,
    input logic                                         history,
    input logic                                         hist_req_valid,
    input logic                                         hist_req_ready,
    input gv_rd_req_t                                   hist_req,
    input logic                                         hist_flush,
    input logic                                         hist_data_valid,
    input logic             [  RdTagW-1:0]              hist_data_tag,
    input logic                                         hist_data_last,
    input logic             [      MbYW:0]              hist_req_row,
    input logic                                         commit_valid,
    input logic                                         commit_filler,
    input logic                                         commit_left_out,
    input logic                                         commit_counted,
    input logic                                         hist_map_ready,
    input logic                                         roi_map_ready,
    input logic                                         walking,
    input logic                                         walk_flag,
    input logic             [ MbRowsW-1:0]              walk_row,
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
    input logic             [AxiStrbW-1:0]              mmap_push_strb,
    input logic                                         mmap_addr_ready,
    input logic                                         mmap_data_ready,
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

  logic                           pending;
  int unsigned                    wakes;
  longint unsigned                bytes_pushed;
  longint unsigned                bytes_written;
  int unsigned                    pic_bytes;
  logic                           pic_byte_twice;
  logic                           pic_byte_outside;
  logic                           out_seen;
  logic            [   AddrW-1:0] pitch;
  logic            [   AddrW-1:0] map_end;
  logic            [   AddrW-1:0] prev_end;
  logic                           map_on;
  logic                           in_place;
  logic                           hist_read_done   [MaxMbRows];
  int unsigned                    hist_tag_row     [ RowSlots];
  logic                           push_row_read;
  logic            [RowSlots-1:0] hist_tag_busy;
  bit                             pic_written      [logic       [AddrW-1:0]];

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
      bytes_pushed  <= 0;
      bytes_written <= 0;
    end else begin
      if (mmap_push) begin
        bytes_pushed <= bytes_pushed + longint'($countones(mmap_push_strb));
      end
      if (mmap_wvalid && mmap_wready) begin
        bytes_written <= bytes_written + longint'($countones(mmap_wstrb));
      end
    end
  end

  assign pitch = (AddrW'(pic_q.mb_cols) + AddrW'(15)) & ~AddrW'(15);
  assign map_on = analysed && pic_q.cfg.mmap_enable;
  assign in_place = history && (pic_q.mmap_prev_base == pic_q.cfg.mmap_base);

  // bytes of the picture: each MB once, no padding byte
  always @(posedge clk) begin
    if (!rst_n || pic_fire) begin
      pic_bytes        <= 0;
      pic_byte_twice   <= 1'b0;
      pic_byte_outside <= 1'b0;
      pic_written.delete();
    end else if (mmap_push) begin
      for (int lane = 0; lane < AxiStrbW; lane++) begin
        if (mmap_push_strb[lane]) begin
          logic [AddrW-1:0] offset;
          offset = mmap_push_addr + AddrW'(lane) - pic_q.cfg.mmap_base;
          if (pic_written.exists(offset)) pic_byte_twice <= 1'b1;
          if ((offset % pitch) >= AddrW'(pic_q.mb_cols) ||
              (offset / pitch) >= AddrW'(pic_q.mb_rows)) begin
            pic_byte_outside <= 1'b1;
          end
          pic_written[offset] = 1'b1;
        end
      end
      pic_bytes <= pic_bytes + $countones(mmap_push_strb);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || pic_fire) begin
      out_seen <= 1'b0;
    end else if (state_out_valid) begin
      out_seen <= 1'b1;
    end
  end

  // rows of the history read in full, by the row each tag was asked for, and
  // tags with a read outstanding
  always @(posedge clk) begin
    if (!rst_n || pic_fire) begin
      foreach (hist_read_done[r]) hist_read_done[r] <= 1'b0;
      hist_tag_busy <= '0;
    end else if (hist_flush) begin
      hist_tag_busy <= '0;
    end else begin
      if (hist_data_valid && hist_data_last && hist_data_tag < RdTagW'(RowSlots)) begin
        hist_tag_busy[hist_data_tag] <= 1'b0;
        if (hist_tag_row[hist_data_tag] < MaxMbRows) begin
          hist_read_done[hist_tag_row[hist_data_tag]] <= 1'b1;
        end
      end
      if (hist_req_valid && hist_req_ready && hist_req.tag < RdTagW'(RowSlots)) begin
        hist_tag_busy[hist_req.tag] <= 1'b1;
        hist_tag_row[hist_req.tag]  <= int'((hist_req.addr - pic_q.mmap_prev_base) / pitch);
      end
    end
  end

  always_comb begin
    int unsigned row;
    row = int'((mmap_push_addr - pic_q.cfg.mmap_base) / pitch);
    push_row_read = (row < MaxMbRows) && hist_read_done[row];
  end

  int unsigned hist_total;

  always_comb begin
    hist_total = 0;
    for (int b = 0; b < HistBins; b++) begin
      hist_total += int'(hist[b]);
    end
  end

  assign map_end  = pic_q.cfg.mmap_base + AddrW'(pic_q.mb_rows) * pitch;
  assign prev_end = pic_q.mmap_prev_base + AddrW'(pic_q.mb_rows) * pitch;

  // the walk flag mirrors the phase
  a_walk_flag :
  assert property (@(posedge clk) disable iff (!rst_n) walk_flag == walking)
  else gv_chk_pkg::fail($sformatf("%m"));

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !pa_ans_valid && !roi_req_valid && !hist_req_valid &&
                   !mmap_req_valid && !mmap_wvalid && !state_out_valid && !wake)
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

  // an IDR picture that was not analysed leaves floor_max for the P picture after it
  a_first_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_out_valid && (pic_q.pic_type == PIC_IDR) && !pic_q.analysed |->
      state_out.noise_floor == pic_q.cfg.floor_max)
  else gv_chk_pkg::fail($sformatf("%m"));

  // ROI row slots: requests and data name one of the slots
  a_roi_req_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      roi_req_valid |-> roi_req.tag < RdTagW'(RowSlots))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_roi_data_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      roi_data_valid |-> roi_data_tag < RdTagW'(RowSlots))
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

  // fillers and unanalysed MBs are never counted
  a_left_out :
  assert property (@(posedge clk) disable iff (!rst_n) commit_left_out |=> !commit_counted)
  else gv_chk_pkg::fail($sformatf("%m"));

  // histogram
  a_hist_total :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> hist_total == int'(committed))
  else gv_chk_pkg::fail($sformatf("%m"));

  // history reads
  a_hist_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && hist_req_valid && !hist_req_ready && !hist_flush |=> hist_flush ||
      (hist_req_valid && $stable(
      hist_req
  )))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_hist_req_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      hist_req_valid |-> hist_req.tag < RdTagW'(RowSlots) && !hist_tag_busy[hist_req.tag[1:0]])
  else gv_chk_pkg::fail($sformatf("%m"));

  a_hist_data_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      hist_data_valid |-> hist_data_tag < RdTagW'(RowSlots))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_hist_req_needs_history :
  assert property (@(posedge clk) disable iff (!rst_n) hist_req_valid |-> history && !hist_flush)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_hist_req_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      hist_req_valid |-> hist_req.addr[3:0] == '0 && hist_req.rows == 8'd1 &&
      AddrW'(hist_req.row_beats) * 16 == pitch && hist_req.addr >= pic_q.mmap_prev_base &&
      hist_req.addr < prev_end)
  else gv_chk_pkg::fail($sformatf("%m"));

  // An MB's history byte is read before its new byte is written. The beat is
  // checked as it enters the write queue, which is before its write request.
  a_hist_before_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && mmap_push && in_place |-> push_row_read)
  else gv_chk_pkg::fail($sformatf("%m"));

  // the rows of a committed MB and of the row walked are still held
  a_commit_hist_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && history && pic_q.cfg.mmap_enable |-> hist_map_ready)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_commit_roi_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_filler && pic_q.cfg.roi_enable && pic_q.cfg.mmap_enable |->
      roi_map_ready)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_walk_row_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      walking && history && walk_row < MbRowsW'(pic_q.mb_rows) |->
      (MbYW + 1)'(walk_row) + (MbYW + 1)'(RowSlots) >= hist_req_row)
  else gv_chk_pkg::fail($sformatf("%m"));

  // motion map
  a_map_queue_lossless :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && idle |-> bytes_pushed == bytes_written)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_map_byte_per_mb :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_out_valid && !out_seen |-> !pic_byte_twice && !pic_byte_outside &&
      pic_bytes == ((map_on && !empty) ? int'(pic_q.mb_cols) * int'(pic_q.mb_rows) : 0))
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
