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
    input  logic                  in_slice,
    input  logic [          31:0] slice_bytes,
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

  // ring space
  logic wrap_equal;
  logic [WideW-1:0] pointer_diff;
  logic [WideW-1:0] used;
  logic [WideW-1:0] available;
  logic [WideW-1:0] free_bytes;
  logic [WideW-1:0] picture_reserve;
  logic [WideW-1:0] cap_or_default;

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
      pointer_diff <= '0;
      used <= '0;
      available <= '0;
      free_bytes <= '0;
      picture_reserve <= '0;
      cap_or_default <= '0;
      room_fail <= 1'b0;
    end else begin
      // stage 1
      remaining <= total_mbs - mb_addr - 1'b1;
      pending_after <= skip ? pending_run + 1'b1 : '0;
      base_bytes <= (in_slice ? slice_bytes : 32'd0) + 32'(mb_bytes);

      // stage 2: the P reserve is a skip run to the end of the picture
      run_to_end <= p_slice ? pending_after + RunW'(remaining) : '0;
      filler_reserve <= WideW'(remaining) * WideW'(FillerReserve) + WideW'(HeaderReserve);

      // stage 3
      close_bit_count <= 6'(carry_bits) + (run_to_end != '0 ? ue_len(
          16'(run_to_end)
      ) : 6'd0) + 1'b1;

      // stage 4
      close_total <= close_bytes(3'((close_bit_count + 6'd7) >> 3));

      // stage 5
      slice_total <= WideW'(base_bytes) + WideW'(close_total);
      ring_need <= WideW'(mb_bytes) + (p_slice ? WideW'(close_total) : filler_reserve);

      // stage 6
      cap_fail <= (slice_cap != '0) && (slice_total > WideW'(slice_cap));
      ring_fail <= ring_need > free_bytes;

      // ring space from the live read pointer, with this picture's bytes taken off
      wrap_equal <= (rd_ptr[31] == wr_ptr[31]);
      pointer_diff <= WideW'(wr_ptr[30:0]) - WideW'(rd_ptr[30:0]);
      used <= wrap_equal ? pointer_diff : pointer_diff + WideW'(ring_size);
      available <= WideW'(ring_size) - used;
      free_bytes <= (available > WideW'(pic_bytes)) ? available - WideW'(pic_bytes) : '0;

      // picture start: closing cost of the picture type plus one cap
      cap_or_default <= (slice_cap != '0) ? WideW'(slice_cap) : WideW'(UncappedSlice);
      picture_reserve <= (p_slice ? WideW'(PCloseReserve) :
          (WideW'(total_mbs) * WideW'(FillerReserve) + WideW'(HeaderReserve))) + cap_or_default;
      room_fail <= picture_reserve > free_bytes;
    end
  end

endmodule
