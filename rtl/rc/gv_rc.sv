module gv_rc
  import gv_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
           gv_pic_if.mon     pic_in,
           gv_acct_if.dst    acct,
           gv_rowqp_if.ctl   row_qp,
    input  gv_stream_state_t state_in,
    output logic             state_valid,
    output stream_e          state_stream,
    output gv_stream_state_t state_out
);

  localparam int unsigned RowLead = 2;
  localparam int unsigned PicBitsW = 32;

  logic active;
  stream_e stream;
  logic [QpW-1:0] pic_qp;
  logic [MbYW:0] rows_ended;
  logic [PicBitsW-1:0] row_bits;
  logic [PicBitsW-1:0] pic_bits;
  logic [PicBitsW-1:0] last_row_bits;
  gv_stream_state_t carried;

  // the full controller replaces the flat picture QP here
  assign row_qp.qp = pic_qp;
  logic state_valid_q;

  // gated with the reset itself, so nothing is offered in the first reset cycle
  assign state_valid = rst_n && state_valid_q;
  assign row_qp.req_ready = rst_n && active && ({1'b0, row_qp.row} < rows_ended + (MbYW + 1)'(RowLead));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      stream <= STREAM_MAIN;
      pic_qp <= '0;
      rows_ended <= '0;
      row_bits <= '0;
      pic_bits <= '0;
      last_row_bits <= '0;
      carried <= '0;
      state_valid_q <= 1'b0;
      state_stream <= STREAM_MAIN;
      state_out <= '0;
    end else begin
      state_valid_q <= 1'b0;

      if (pic_in.valid && pic_in.ready) begin
        active <= 1'b1;
        stream <= pic_in.pic.stream;
        pic_qp <= pic_in.pic.qp;
        rows_ended <= '0;
        row_bits <= '0;
        pic_bits <= '0;
        carried <= state_in;
      end else if (active && acct.valid && acct.stream == stream) begin
        pic_bits <= pic_bits + PicBitsW'(acct.bits);
        if (acct.row_end) begin
          rows_ended <= rows_ended + 1'b1;
          last_row_bits <= row_bits + PicBitsW'(acct.bits);
          row_bits <= '0;
        end else begin
          row_bits <= row_bits + PicBitsW'(acct.bits);
        end

        // picture end: the new state goes back to the stream context
        if (acct.pic_end) begin
          active <= 1'b0;
          state_valid_q <= 1'b1;
          state_stream <= stream;
          state_out <= carried;
          state_out.prev_qp <= pic_qp;
          state_out.prev_bytes <= (pic_bits + PicBitsW'(acct.bits)) >> 3;
        end
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // kept for the full controller's row step
  logic [PicBitsW-1:0] unused_row_bits;
  assign unused_row_bits = last_row_bits;
  // verilator lint_on UNUSEDSIGNAL

endmodule
