module gv_recq_chk
  import gv_pkg::*;
  import gv_dbf_pkg::*;
  import gv_buf_pkg::*;
#(
    parameter  int unsigned Slots = 8,
    localparam int unsigned SlotW = $clog2(Slots),
    localparam int unsigned PtrW  = SlotW + 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic       [      EpochW-1:0] flush_epoch,
    input logic                          commit_valid,
    input logic       [      EpochW-1:0] commit_epoch,
    input logic       [     MbAddrW-1:0] commit_mb_addr,
    input logic                          mb_ready,
    input logic                          mb_begin,
    input logic                          blk_valid,
    input logic       [             1:0] blk_plane,
    input logic       [             3:0] blk_pos,
    input logic                          mb_end,
    input logic                          row_wr_valid,
    input logic       [        MbXW-1:0] row_wr_mb_x,
    input logic       [        MbYW-1:0] row_wr_mb_y,
    input logic                          dbf_valid,
    input logic                          dbf_ready,
    input gv_dbf_mb_t                    dbf_rec,
    input logic                          pix_re,
    input logic       [     PixRowW-1:0] pix_row,
    input logic                          idle,
    input logic       [        PtrW-1:0] wr_ptr,
    input logic       [        PtrW-1:0] commit_ptr,
    input logic       [        PtrW-1:0] row_ptr,
    input logic       [        PtrW-1:0] dbf_ptr,
    input logic                          assembling,
    input logic                          fill_active,
    input logic                          begin_accept,
    input logic                          end_accept,
    input logic                          blk_accept,
    input logic                          blk_we,
    input logic                          copy_wr_en,
    input logic                          copy_owned,
    input logic                          copy_waiting,
    input logic       [WindowReadsW-1:0] window_reads,
    input logic       [     StrideW-1:0] copy_stride,
    input logic                          win_req_valid,
    input logic                          win_req_ready,
    input gv_rd_req_t                    win_req,
    input logic                          win_flush,
    input logic                          win_flush_done,
    input logic                          win_data_valid,
    input logic                          win_data_last,
    input logic                          ref_req_valid,
    input logic                          ref_req_ready,
    input gv_rd_req_t                    ref_req,
    input logic                          ref_flush,
    input logic                          ref_flush_done,
    input logic                          ref_data_valid,
    input logic                          ref_data_last,
    input logic       [      RdTagW-1:0] ref_data_tag
);

  localparam int unsigned Blocks = 24;

  logic [PtrW-1:0] held;
  assign held = wr_ptr + PtrW'(assembling) - dbf_ptr;

  // S3 writes blocks between its begin and its end, whether the queue took
  // the MB or dropped it for its epoch
  logic s3_open;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || mb_end) begin
      s3_open <= 1'b0;
    end else if (mb_begin) begin
      s3_open <= 1'b1;
    end
  end

  // blocks of the MB being assembled
  logic [Blocks-1:0] blocks_seen;
  int unsigned block_index;
  assign block_index = (blk_plane == 2'd0) ? int'(blk_pos) :
      16 + 4 * (int'(blk_plane) - 1) + int'(blk_pos[1:0]);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      blocks_seen <= '0;
    end else begin
      if (begin_accept) blocks_seen <= '0;
      if (blk_accept) begin
        blocks_seen[block_index] <= 1'b1;
        if (!begin_accept && blocks_seen[block_index]) begin
          gv_chk_pkg::fail($sformatf("%m: block %0d written twice", block_index));
        end
      end
      if (end_accept) blocks_seen <= '0;
    end
  end

  // successor rule of raster order: the next position, or the first of a row
  // or of a picture
  function automatic bit follows(input logic [MbXW-1:0] x, input logic [MbYW-1:0] y,
                                 input logic [MbXW-1:0] prev_x, input logic [MbYW-1:0] prev_y,
                                 input bit first);
    if (x == '0 && y == '0) return 1'b1;
    if (first) return 1'b0;
    if (y == prev_y && x == prev_x + 1'b1) return 1'b1;
    return x == '0 && y == prev_y + 1'b1 && prev_x != '0;
  endfunction

  logic dbf_first;
  logic [MbXW-1:0] dbf_x;
  logic [MbYW-1:0] dbf_y;
  logic row_first;
  logic [MbXW-1:0] row_x;
  logic [MbYW-1:0] row_y;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbf_first <= 1'b1;
      row_first <= 1'b1;
    end else begin
      if (dbf_valid && dbf_ready) begin
        dbf_first <= 1'b0;
        dbf_x <= dbf_rec.mb_x;
        dbf_y <= dbf_rec.mb_y;
      end
      if (row_wr_valid) begin
        row_first <= 1'b0;
        row_x <= row_wr_mb_x;
        row_y <= row_wr_mb_y;
      end
    end
  end

  // records to the filter
  a_dbf_stable :
  assert property (@(posedge clk) rst_n && dbf_valid && !dbf_ready |=> !rst_n || (dbf_valid && $stable(
      dbf_rec
  )))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_dbf_order :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (dbf_valid && dbf_ready) |-> follows(
      dbf_rec.mb_x, dbf_rec.mb_y, dbf_x, dbf_y, dbf_first
  ) && dbf_rec.left_avail == (dbf_rec.mb_x != '0) && dbf_rec.top_avail == (dbf_rec.mb_y != '0) &&
      (!dbf_rec.pcm || dbf_rec.qp == '0))
  else gv_chk_pkg::fail($sformatf("%m: MB (%0d, %0d)", dbf_rec.mb_x, dbf_rec.mb_y));

  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (row_wr_valid) |-> follows(
      row_wr_mb_x, row_wr_mb_y, row_x, row_y, row_first
  ))
  else gv_chk_pkg::fail($sformatf("%m: MB (%0d, %0d)", row_wr_mb_x, row_wr_mb_y));

  // the filter reads only a committed MB whose row is written, or a filler
  a_pix_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (pix_re) |-> dbf_valid && (fill_active || (dbf_ptr != row_ptr))
      && pix_row < PixRowW'(PixRows))
  else gv_chk_pkg::fail($sformatf("%m"));

  // slots are reused only after the filter has taken them
  a_ptr_order :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> PtrW'(row_ptr - dbf_ptr) <= PtrW'(
      commit_ptr - dbf_ptr
  ) && PtrW'(commit_ptr - dbf_ptr) <= held && held <= PtrW'(Slots))
  else gv_chk_pkg::fail($sformatf("%m"));

  // the writer reports only MBs of the current epoch. The queue ignores an
  // older report, so the writer's MB count and its own would part
  a_commit_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (commit_valid) |-> commit_epoch ==
      flush_epoch)
  else
    gv_chk_pkg::fail($sformatf(
                     "%m: report for MB %0d of epoch %0d, current epoch %0d",
                     $sampled(
                         commit_mb_addr
                     ),
                     $sampled(
                         commit_epoch
                     ),
                     $sampled(
                         flush_epoch
                     )
                     ));

  a_begin_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (mb_begin && !flush) |-> mb_ready)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_blocks_in_mb :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && ((blk_valid || mb_end) && !flush) |->
      s3_open || mb_begin)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_mb_complete :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (end_accept) |-> (blocks_seen | (blk_accept ? (
      Blocks'(1) << block_index) : '0)) == '1)
  else gv_chk_pkg::fail($sformatf("%m"));

  // reset and idle
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !dbf_valid && !mb_ready && !row_wr_valid)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (idle) |-> !dbf_valid && !assembling && held == '0
      && !copy_owned)
  else gv_chk_pkg::fail($sformatf("%m"));

  // reference port: the window's traffic passes unchanged unless the copy
  // waits for the port or owns it
  typedef struct {
    int unsigned beats;
    logic [RdTagW-1:0] tag;
  } copy_read_t;

  copy_read_t copy_reads[$];
  int unsigned window_open[$];
  logic owned_q;
  logic waiting_q;
  logic copy_beat_ok;
  logic window_beat_ok;
  logic window_pass;
  gv_copy_tag_t ref_tag;

  assign ref_tag = gv_copy_tag_t'(ref_req.tag);

  // beats left of every window read that the read DMA took, until its last
  // beat or the end of a window flush, which drops them in the DMA
  always @(posedge clk) begin
    if (!rst_n || win_flush_done) begin
      window_open.delete();
    end else begin
      if (win_data_valid && window_open.size() != 0) begin
        if (window_open[0] <= 1) void'(window_open.pop_front());
        else window_open[0]--;
      end
      if (win_req_valid && win_req_ready) begin
        window_open.push_back(int'(win_req.rows) * int'(win_req.row_beats));
      end
    end
  end

  always_comb begin
    window_beat_ok = window_open.size() != 0;
    if (window_beat_ok) window_beat_ok = win_data_last == (window_open[0] == 1);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_reads.delete();
      owned_q   <= 1'b0;
      waiting_q <= 1'b0;
    end else begin
      owned_q   <= copy_owned;
      waiting_q <= ref_req_valid && !ref_req_ready;
      if (!copy_owned) begin
        copy_reads.delete();
      end else begin
        if (ref_data_valid && copy_reads.size() != 0) begin
          if (copy_reads[0].beats <= 1) void'(copy_reads.pop_front());
          else copy_reads[0].beats--;
        end
        if (ref_req_valid && ref_req_ready) begin
          automatic copy_read_t entry;
          entry.beats = int'(ref_req.rows) * int'(ref_req.row_beats);
          entry.tag   = ref_req.tag;
          copy_reads.push_back(entry);
        end
      end
    end
  end

  // a beat of the copy belongs to its oldest read, in number and tag, so no
  // beat of the window's reads reaches it
  always_comb begin
    copy_beat_ok = copy_reads.size() != 0;
    if (copy_beat_ok) begin
      copy_beat_ok = (ref_data_tag == copy_reads[0].tag) &&
          (ref_data_last == (copy_reads[0].beats == 1));
    end
  end

  // while the copy waits only a window request that the DMA has already seen
  // reaches it
  assign window_pass = !copy_waiting || waiting_q;

  a_port_pass :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !copy_owned |-> ref_req_valid == (
      win_req_valid && window_pass) && ref_req === win_req && ref_flush == win_flush &&
      win_req_ready == (ref_req_ready && window_pass) && win_data_valid == ref_data_valid &&
      win_flush_done == ref_flush_done)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_port_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && copy_owned |-> !win_req_ready &&
      !win_data_valid && !win_flush_done)
  else gv_chk_pkg::fail($sformatf("%m"));

  // the read DMA takes no withdrawn request, so the copy takes the port only
  // when no window request waits there, and only with every window read back
  a_port_take :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && copy_owned && !owned_q |-> !waiting_q)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_port_window_done :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && copy_owned |-> window_open.size() == 0)
  else gv_chk_pkg::fail($sformatf("%m: %0d window reads outstanding", window_open.size()));

  // the DMA drops beats only for a flush, which is only ever the window's own
  a_copy_flush :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && copy_owned |-> !ref_flush)
  else gv_chk_pkg::fail($sformatf("%m"));

  // every window beat belongs to an outstanding window read, with data_last
  // on its last beat
  a_window_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && win_data_valid |-> window_beat_ok)
  else gv_chk_pkg::fail($sformatf("%m: %0d window reads outstanding", window_open.size()));

  // the queue's count of window reads follows them, within its range
  a_window_reads :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> int'(window_reads) == window_open.size()
      && window_reads <= WindowReadsW'(WindowReadsMax))
  else
    gv_chk_pkg::fail(
        $sformatf("%m: count %0d, window reads outstanding %0d", window_reads, window_open.size()));

  a_window_reads_step :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !win_flush_done |->
      !(win_data_valid && win_data_last && !(win_req_valid && win_req_ready) && window_reads == '0) &&
      !(win_req_valid && win_req_ready && !(win_data_valid && win_data_last) &&
        window_reads == WindowReadsW'(WindowReadsMax)))
  else gv_chk_pkg::fail($sformatf("%m: count %0d", window_reads));

  a_copy_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && copy_owned && ref_data_valid |->
      copy_beat_ok)
  else gv_chk_pkg::fail($sformatf("%m: beat with tag %0d", ref_data_tag));

  a_copy_release :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !copy_owned && owned_q |->
      copy_reads.size() == 0)
  else gv_chk_pkg::fail($sformatf("%m: %0d reads outstanding", copy_reads.size()));

  a_copy_request :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && copy_owned && ref_req_valid |->
      ref_req.row_beats == 5'd1 && ref_req.addr[3:0] == '0 && ref_req.stride == copy_stride &&
      ref_req.rows == (ref_tag.chroma ? 8'(ChromaRows) : 8'(LumaRows)))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_copy_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && copy_wr_en |-> !blk_we)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !$isunknown(
      {mb_ready, dbf_valid, row_wr_valid, idle}
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

endmodule
