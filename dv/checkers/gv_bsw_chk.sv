module gv_bsw_chk
  import gv_pkg::*;
  import gv_bsw_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 pack_out_valid,
    input logic                 pack_out_ready,
    input logic [          7:0] pack_out_byte,
    input logic                 pack_out_raw,
    input logic                 pic_start,
    input logic [         31:0] start_ptr,
    input logic [    AddrW-1:0] ring_base,
    input logic                 mark,
    input logic [         15:0] mark_bytes,
    input logic                 restore,
    input logic [          2:0] carry_bits,
    input logic                 acct_valid,
    input logic [AcctBitsW-1:0] acct_bits,
    input logic                 stage_out_valid,
    input logic                 stage_out_ready,
    input logic [          7:0] stage_out_byte,
    input logic                 ring_flush,
    input logic [         15:0] slice_cap,
    input logic                 bits_valid,
    input logic                 bits_ready,
    input logic [         31:0] bits_bits,
    input logic [          5:0] bits_len,
    input logic                 bits_mb_last,
    input logic                 req_valid,
    input logic                 req_ready,
    input logic [    AddrW-1:0] req_addr,
    input logic [          4:0] req_beats,
    input logic                 wvalid,
    input logic                 wready,
    input logic                 wlast,
    input logic [ AxiDataW-1:0] wdata,
    input logic                 bvalid,
    input logic                 publish,
    input logic                 ring_idle,
    input logic                 pic_valid,
    input logic                 pic_ready,
    input logic                 done_valid,
    input logic                 done_ready,
    input logic                 drop_valid,
    input logic [   EpochW-1:0] drop_epoch,
    input logic [   EpochW-1:0] flush_epoch
);

  // emulation prevention output: zero run of non-raw bytes and an escape just
  // seen, taken back with the bytes on a restore
  logic [1:0] zero_run;
  logic escaped;
  logic [1:0] saved_zero_run;
  logic saved_escaped;
  logic byte_out;
  assign byte_out = pack_out_valid && pack_out_ready && !pack_out_raw;

  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) begin
      zero_run <= '0;
      escaped <= 1'b0;
      saved_zero_run <= '0;
      saved_escaped <= 1'b0;
    end else if (mark) begin
      saved_zero_run <= zero_run;
      saved_escaped  <= escaped;
    end else if (restore) begin
      zero_run <= saved_zero_run;
      escaped  <= saved_escaped;
    end else if (pack_out_valid && pack_out_ready) begin
      escaped <= byte_out && (zero_run == 2'd2) && (pack_out_byte == 8'h03);
      if (pack_out_raw || pack_out_byte != 8'h00) begin
        zero_run <= '0;
      end else if (zero_run != 2'd2) begin
        zero_run <= zero_run + 1'b1;
      end
    end
  end

  a_no_start_pattern :
  assert property (@(posedge clk) disable iff (!rst_n)
      (byte_out && zero_run == 2'd2) |-> (pack_out_byte >= 8'h03));

  a_escape_needed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (byte_out && escaped) |-> (pack_out_byte <= 8'h03));

  // accounted bits against emitted bits, per picture
  logic [31:0] emitted_since_mark;
  logic [31:0] committed_bytes;
  logic [31:0] accounted_bits;
  logic [31:0] accounted_next;
  logic [ 2:0] carry_at_mark;
  assign accounted_next = accounted_bits + 32'(acct_bits);

  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) begin
      emitted_since_mark <= '0;
      committed_bytes <= '0;
      accounted_bits <= '0;
      carry_at_mark <= '0;
    end else begin
      if (mark) begin
        committed_bytes <= committed_bytes + emitted_since_mark;
        emitted_since_mark <= '0;
        carry_at_mark <= carry_bits;
      end else if (restore) begin
        emitted_since_mark <= '0;
      end else if (pack_out_valid && pack_out_ready) begin
        emitted_since_mark <= emitted_since_mark + 1'b1;
      end
      if (acct_valid) begin
        accounted_bits <= accounted_next;
      end
    end
  end

  a_acct_on_mark :
  assert property (@(posedge clk) disable iff (!rst_n) mark == acct_valid);

  // the staging buffer takes a commit and a rollback in one cycle as a swap
  // of its tail and mark, so the two never meet
  a_mark_restore_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(mark && restore));

  // the ring sums its start address from the inputs of two cycles before
  logic [1:0][31:0] start_ptr_q;
  logic [1:0][AddrW-1:0] ring_base_q;

  always_ff @(posedge clk) begin
    start_ptr_q <= {start_ptr_q[0], start_ptr};
    ring_base_q <= {ring_base_q[0], ring_base};
  end

  a_ring_start_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      pic_start |-> (start_ptr_q[1] == start_ptr) && (ring_base_q[1] == ring_base));

  // the byte counts rely on this bound for their registered high half
  a_mark_bytes_bound :
  assert property (@(posedge clk) disable iff (!rst_n) mark |-> (mark_bytes < 16'd32768));

  a_acct_equals_emitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      acct_valid |-> (accounted_next == {committed_bytes + emitted_since_mark, 3'b000} +
      32'(carry_bits)));

  a_carry_kept :
  assert property (@(posedge clk) disable iff (!rst_n) restore |=> (carry_bits == carry_at_mark));

  // slice NAL units against the cap, found by their start codes in the ring stream
  logic [23:0] last_bytes;
  logic [31:0] nal_length;
  logic [7:0] nal_type;
  logic header_next;
  logic start_found;
  logic capped_nal;
  assign start_found = stage_out_valid && stage_out_ready && (last_bytes == 24'h000000) &&
      (stage_out_byte == 8'h01);
  assign capped_nal = (nal_type == NalIdr || nal_type == NalNonIdr) && (slice_cap != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_bytes <= '1;
      nal_length <= '0;
      nal_type <= '0;
      header_next <= 1'b0;
    end else if (stage_out_valid && stage_out_ready) begin
      last_bytes  <= {last_bytes[15:0], stage_out_byte};
      header_next <= start_found;
      nal_length  <= start_found ? 32'd4 : nal_length + 1'b1;
      if (header_next) begin
        nal_type <= stage_out_byte;
      end
    end else if (ring_flush) begin
      nal_type   <= '0;
      nal_length <= '0;
    end
  end

  a_slice_within_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (start_found && capped_nal) |-> (nal_length - 32'd3 <= 32'(slice_cap)));

  a_last_slice_within_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ring_flush && capped_nal) |-> (nal_length <= 32'(slice_cap)));

  // chunks from the coder
  // a flush may withdraw the first chunk of an MB, never a later one
  logic inside_mb;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inside_mb <= 1'b0;
    end else if (bits_valid && bits_ready) begin
      inside_mb <= !bits_mb_last;
    end
  end

  a_bits_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (inside_mb && bits_valid && !bits_ready) |=> (bits_valid && $stable(
      bits_bits
  ) && $stable(
      bits_len
  ) && $stable(
      bits_mb_last
  )));

  a_bits_len :
  assert property (@(posedge clk) disable iff (!rst_n) bits_valid |-> (bits_len <= 6'd32));

  // ring writes
  logic [4:0] beats_left;
  logic data_phase;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_left <= '0;
      data_phase <= 1'b0;
    end else if (req_valid && req_ready) begin
      beats_left <= req_beats;
      data_phase <= 1'b1;
    end else if (wvalid && wready) begin
      beats_left <= beats_left - 1'b1;
      if (wlast) begin
        data_phase <= 1'b0;
      end
    end
  end

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req_valid && !req_ready) |=> (req_valid && $stable(
      req_addr
  ) && $stable(
      req_beats
  )));

  a_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> (req_addr[3:0] == 4'h0 && req_beats != '0 && req_beats <= 5'd16 &&
      ({1'b0, req_addr[11:4]} + 9'(req_beats) <= 9'd256)));

  a_w_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> data_phase);

  a_wlast_position :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> (wlast == (beats_left == 5'd1)));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (wvalid && !wready) |=> (wvalid && $stable(
      wdata
  ) && $stable(
      wlast
  )));

  a_publish_after_responses :
  assert property (@(posedge clk) disable iff (!rst_n) publish |-> ring_idle);

  a_no_response_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> !ring_idle);

  // the drop after a replay holds only while the epoch of the replayed MB is
  // current, so a later wrap of the epoch can never drop a record
  a_drop_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      rst_n
  ) && drop_valid) |-> (drop_epoch == $past(
      flush_epoch
  )));

  // picture handshakes
  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) (done_valid && !done_ready) |=> done_valid);

  a_one_picture :
  assert property (@(posedge clk) disable iff (!rst_n) (pic_valid && pic_ready) |=> !pic_ready);

endmodule
