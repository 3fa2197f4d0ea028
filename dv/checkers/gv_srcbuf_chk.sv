module gv_srcbuf_chk
  import gv_pkg::*;
#(
    parameter  int unsigned Slots = 16,
    localparam int unsigned SlotW = $clog2(Slots),
    localparam int unsigned PtrW  = SlotW + 1
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  flush,
    input logic                                  run_start,
    input logic                                  req_valid,
    input logic                                  req_ready,
    input gv_rd_req_t                            req,
    input logic                                  data_valid,
    input logic                                  rd_flush,
    input logic                                  rd_flush_done,
    input logic                                  src_next_ready,
    input logic                                  ime_take,
    input logic                                  ime_req_valid,
    input logic                                  ime_rsp_valid,
    input logic                                  fme_take,
    input logic                                  fme_req_valid,
    input logic                                  fme_rsp_valid,
    input logic                                  intra_req_valid,
    input logic                                  intra_req_ready,
    input logic       [MbAddrW-1:0]              intra_req_mb_addr,
    input logic       [        4:0]              intra_req_row,
    input logic                                  intra_rsp_valid,
    input logic                                  s3_req_valid,
    input logic                                  s3_req_ready,
    input logic       [MbAddrW-1:0]              s3_req_mb_addr,
    input logic       [        4:0]              s3_req_row,
    input logic                                  s3_rsp_valid,
    input logic                                  s3_release,
    input logic       [MbAddrW-1:0]              s3_release_mb_addr,
    input logic                                  idle,
    input logic       [   PtrW-1:0]              alloc_ptr,
    input logic       [   PtrW-1:0]              done_ptr,
    input logic       [   PtrW-1:0]              ready_ptr,
    input logic       [   PtrW-1:0]              s1_ptr,
    input logic       [   PtrW-1:0]              s2_ptr,
    input logic       [   PtrW-1:0]              release_ptr,
    input logic       [  SlotW-1:0]              s1_slot,
    input logic       [  SlotW-1:0]              s2_slot,
    input logic       [  Slots-1:0][MbAddrW-1:0] slot_mb_addr,
    input logic                                  fetch_alloc,
    input logic       [        2:0]              fetch_count,
    input logic                                  wr_valid,
    input logic       [  SlotW-1:0]              wr_slot,
    input logic       [  SlotW-1:0]              intra_slot,
    input logic       [  SlotW-1:0]              s3_slot
);

  localparam int unsigned RowsPerMb = 24;

  logic [PtrW-1:0] held;
  logic [PtrW-1:0] taken;

  assign held  = alloc_ptr - release_ptr;
  assign taken = s1_ptr - release_ptr;

  function automatic bit in_range(input logic [SlotW-1:0] slot, input logic [PtrW-1:0] first,
                                  input logic [PtrW-1:0] count);
    return PtrW'(SlotW'(slot - first[SlotW-1:0])) < count;
  endfunction

  // rows written to each slot since its allocation, and whether S1 and S2 hold an MB
  int unsigned rows_written[Slots];
  bit s1_valid;
  bit s2_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      if (ime_take && src_next_ready) s1_valid <= 1'b1;
      if (fme_take && (s2_ptr != s1_ptr)) s2_valid <= 1'b1;
    end
    if (wr_valid) rows_written[wr_slot] <= rows_written[wr_slot] + 1;
    if (rst_n && fetch_alloc && !flush && !run_start) begin
      for (int k = 0; k < 4; k++) begin
        if (k < int'(fetch_count)) rows_written[SlotW'(alloc_ptr[SlotW-1:0]+SlotW'(k))] <= 0;
      end
    end
  end

  // read DMA client
  a_req_stable :
  assert property (@(posedge clk) rst_n && req_valid && !req_ready |=> !rst_n || (req_valid && $stable(
      req
  )))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_flush_held :
  assert property (@(posedge clk) rst_n && rd_flush && !rd_flush_done |=> !rst_n || rd_flush)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (data_valid && !rd_flush) |-> done_ptr != alloc_ptr)
  else gv_chk_pkg::fail($sformatf("%m"));

  // slots: allocated in order, never more than the ring holds, and a write
  // lands only in a slot allocated and not yet complete
  a_ptr_order :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> PtrW'(s2_ptr - release_ptr) <= taken &&
    taken <= PtrW'(ready_ptr - release_ptr) && PtrW'(ready_ptr - release_ptr) <= PtrW'(
      done_ptr - release_ptr) && PtrW'(done_ptr - release_ptr) <= held && held <= PtrW'(Slots))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (fetch_alloc && !flush && !run_start) |->
      int'(held) + int'(fetch_count) <= Slots)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_write_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (wr_valid) |-> in_range(
      wr_slot, ready_ptr, PtrW'(alloc_ptr - ready_ptr)
  ) && rows_written[wr_slot] < RowsPerMb)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_next_complete :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (src_next_ready) |-> rows_written[s1_ptr[SlotW-1:0]] == RowsPerMb)
  else gv_chk_pkg::fail($sformatf("%m"));

  // takes and releases in order, only of MBs that are there
  a_ime_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (ime_take && !flush) |-> src_next_ready)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_fme_take_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (fme_take && !flush) |-> s2_ptr != s1_ptr)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (s3_release && !flush) |-> release_ptr != s2_ptr &&
      slot_mb_addr[release_ptr[SlotW-1:0]] == s3_release_mb_addr)
  else gv_chk_pkg::fail($sformatf("%m"));

  // no two MBs taken by S1 and not released share an address, so a row read
  // by address names exactly one MB
  logic address_clash;

  always_comb begin
    address_clash = 1'b0;
    for (int i = 0; i < Slots; i++) begin
      for (int j = i + 1; j < Slots; j++) begin
        if (in_range(
                SlotW'(i), release_ptr, taken
            ) && in_range(
                SlotW'(j), release_ptr, taken
            ) && slot_mb_addr[i] == slot_mb_addr[j]) begin
          address_clash = 1'b1;
        end
      end
    end
  end

  a_addr_unique :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !address_clash)
  else gv_chk_pkg::fail($sformatf("%m"));

  // reads name held, complete MBs
  a_ime_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (ime_req_valid && !flush) |-> s1_valid &&
      in_range(
      s1_slot, release_ptr, taken
  ) && rows_written[s1_slot] == RowsPerMb)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_fme_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (fme_req_valid && !flush) |-> s2_valid &&
      in_range(
      s2_slot, release_ptr, taken
  ) && rows_written[s2_slot] == RowsPerMb)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_intra_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (intra_req_valid && intra_req_ready) |->
      in_range(
      intra_slot, release_ptr, taken
  ) && slot_mb_addr[intra_slot] == intra_req_mb_addr && rows_written[intra_slot] == RowsPerMb &&
      intra_req_row < 5'(RowsPerMb))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_s3_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (s3_req_valid && s3_req_ready) |-> in_range(
      s3_slot, release_ptr, taken
  ) && slot_mb_addr[s3_slot] == s3_req_mb_addr && rows_written[s3_slot] == RowsPerMb &&
      s3_req_row < 5'(RowsPerMb))
  else gv_chk_pkg::fail($sformatf("%m"));

  // row read handshakes
  a_intra_stable :
  assert property (@(posedge clk) rst_n && intra_req_valid && !intra_req_ready && !flush |=> !rst_n ||
      flush || (intra_req_valid && $stable(
      intra_req_mb_addr
  ) && $stable(
      intra_req_row
  )))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_s3_stable :
  assert property (@(posedge clk) rst_n && s3_req_valid && !s3_req_ready && !flush |=> !rst_n ||
      flush || (s3_req_valid && $stable(
      s3_req_mb_addr
  ) && $stable(
      s3_req_row
  )))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_rsp_timing :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && ($past(
      rst_n
  )) |-> intra_rsp_valid == $past(
      intra_req_valid && intra_req_ready
  ) && s3_rsp_valid == $past(
      s3_req_valid && s3_req_ready
  ) && fme_rsp_valid == $past(
      fme_req_valid
  ) && ime_rsp_valid == $past(
      ime_req_valid
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_one_main_read :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !(intra_req_ready && s3_req_ready) &&
      !(fme_req_valid && (intra_req_ready || s3_req_ready)))
  else gv_chk_pkg::fail($sformatf("%m"));

  // reset and idle
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !req_valid && !intra_req_ready && !s3_req_ready && !src_next_ready)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (idle) |-> !req_valid && !rd_flush && done_ptr == alloc_ptr)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !$isunknown(
      {req_valid, rd_flush, src_next_ready, intra_req_ready, s3_req_ready, idle}
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

endmodule
