module gv_bsw_check
  import gv_pkg::*;
  import gv_bsw_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  p_slice,
    input  logic [   MbAddrW-1:0] total_mbs,
    input  logic [   MbAddrW-1:0] mb_addr,
    input  logic                  skip,
    input  logic [     MbAddrW:0] pending_run,
    input  logic [          31:0] slice_sum,
    input  logic [ByteCountW-1:0] mb_bytes,
    input  logic [           2:0] carry_bits,
    input  logic [          15:0] slice_cap,
    input  logic [          31:0] rd_ptr,
    input  logic [          31:0] wr_ptr,
    input  logic [     AddrW-1:0] ring_size,
    input  logic [          31:0] pic_bytes,
    output logic                  cap_fail,
    output logic                  ring_fail,
    output logic                  room_fail
);

  localparam int unsigned WideW = 34;
  localparam int unsigned RunW = MbAddrW + 1;
  localparam int unsigned HalfW = 16;
  localparam int unsigned PtrHighW = 31 - HalfW;
  localparam int unsigned UpperW = WideW - HalfW;

  // commit cost
  logic [MbAddrW-1:0] remaining;
  logic [RunW-1:0] pending_after;
  logic [31:0] base_bytes;
  logic [RunW-1:0] run_to_end;
  logic [WideW-1:0] filler_reserve;
  logic [5:0] close_bit_count;
  logic [3:0] close_total;
  logic [WideW-1:0] slice_total;
  logic [WideW-1:0] ring_need;

  // ring space, each wide difference split into halves with the borrow on top
  logic wrap_equal;
  logic wrap_late;
  logic [HalfW:0] diff_low;
  logic [PtrHighW-1:0] wr_high;
  logic [PtrHighW-1:0] rd_high;
  logic [UpperW-1:0] diff_high;
  logic [HalfW:0] available_low;
  logic [UpperW-1:0] available_high;
  logic [HalfW:0] free_low;
  logic [HalfW-1:0] pic_high;
  logic [UpperW:0] room_high;
  logic [WideW-1:0] free_bytes;
  logic [WideW-1:0] picture_reserve;
  logic [WideW-1:0] cap_or_default;

  assign room_high = {1'b0, available_high} - (UpperW + 1)'(pic_high) -
      (UpperW + 1)'(free_low[HalfW]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining <= '0;
      pending_after <= '0;
      base_bytes <= '0;
      run_to_end <= '0;
      filler_reserve <= '0;
      close_bit_count <= '0;
      close_total <= '0;
      slice_total <= '0;
      ring_need <= '0;
      cap_fail <= 1'b0;
      ring_fail <= 1'b0;
      wrap_equal <= 1'b0;
      wrap_late <= 1'b0;
      diff_low <= '0;
      wr_high <= '0;
      rd_high <= '0;
      diff_high <= '0;
      available_low <= '0;
      available_high <= '0;
      free_low <= '0;
      pic_high <= '0;
      free_bytes <= '0;
      picture_reserve <= '0;
      cap_or_default <= '0;
      room_fail <= 1'b0;
    end else begin
      // stage 1
      remaining <= total_mbs - mb_addr - 1'b1;
      pending_after <= skip ? pending_run + 1'b1 : '0;
      base_bytes <= slice_sum;

      // stage 2: the P reserve is a skip run to the end of the picture
      run_to_end <= p_slice ? pending_after + RunW'(remaining) : '0;
      filler_reserve <= WideW'(remaining) * WideW'(FillerReserve) + WideW'(HeaderReserve);

      // stage 3
      close_bit_count <= 6'(carry_bits) + (run_to_end != '0 ? ue_len(
          16'(run_to_end)
      ) : 6'd0) + 1'b1;

      // stage 4
      close_total <= close_bytes(3'((close_bit_count + 6'd7) >> 3));

      // stage 5: a P slice also keeps room for the slice of an early close
      slice_total <= WideW'(base_bytes) + WideW'(close_total);
      ring_need <= WideW'(mb_bytes) + (p_slice ? WideW'(close_total) + WideW'(HeaderReserve) :
          filler_reserve);

      // stage 6
      cap_fail <= (slice_cap != '0) && (slice_total > WideW'(slice_cap));
      ring_fail <= ring_need > free_bytes;

      // ring space from the live read pointer, with this picture's bytes taken off
      wrap_equal <= (rd_ptr[31] == wr_ptr[31]);
      diff_low <= {1'b0, wr_ptr[HalfW-1:0]} - {1'b0, rd_ptr[HalfW-1:0]};
      wr_high <= wr_ptr[30:HalfW];
      rd_high <= rd_ptr[30:HalfW];

      // available is ring_size less the difference, or the negated difference across a wrap
      wrap_late <= wrap_equal;
      diff_high <= UpperW'(wr_high) - UpperW'(rd_high) - UpperW'(diff_low[HalfW]);
      available_low <= {1'b0, wrap_equal ? ring_size[HalfW-1:0] : HalfW'(0)} -
          {1'b0, diff_low[HalfW-1:0]};

      available_high <= (wrap_late ? UpperW'(ring_size[AddrW-1:HalfW]) : UpperW'(0)) - diff_high -
          UpperW'(available_low[HalfW]);
      free_low <= {1'b0, available_low[HalfW-1:0]} - {1'b0, pic_bytes[HalfW-1:0]};
      pic_high <= pic_bytes[31:HalfW];

      // a borrow out of the top clamps the free space at zero
      free_bytes <= room_high[UpperW] ? '0 : {room_high[UpperW-1:0], free_low[HalfW-1:0]};

      // picture start: closing cost of the picture type plus one cap
      cap_or_default <= (slice_cap != '0) ? WideW'(slice_cap) : WideW'(UncappedSlice);
      picture_reserve <= (p_slice ? WideW'(PCloseReserve) :
          (WideW'(total_mbs) * WideW'(FillerReserve) + WideW'(HeaderReserve))) + cap_or_default;
      room_fail <= picture_reserve > free_bytes;
    end
  end

endmodule
