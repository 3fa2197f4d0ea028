module gv_rc_chk
  import gv_pkg::*;
#(
    localparam int unsigned BitsW = 32,
    localparam int unsigned AcctBitsW = 19
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             pic_valid,
    input logic                             pic_ready,
    input gv_pic_t                          pic,
    input logic                             acct_valid,
    input stream_e                          acct_stream,
    input logic                             acct_row_end,
    input logic                             acct_pic_end,
    input logic             [AcctBitsW-1:0] acct_bits,
    input logic                             req_valid,
    input logic                             req_ready,
    input logic             [     MbYW-1:0] row,
    input logic             [      QpW-1:0] qp,
    input gv_stream_state_t                 state_in,
    input logic                             state_valid,
    input stream_e                          state_stream,
    input gv_stream_state_t                 state_out,
    input logic             [    BitsW-1:0] row_bits,
    input logic             [    BitsW-1:0] pic_bits
);

  localparam int RowLead = 2;

  // picture in flight, from the setup handshake and the accounting events
  logic                         active;
  stream_e                      stream;
  logic             [  QpW-1:0] pic_qp;
  logic             [  QpW-1:0] qp_min;
  logic             [  QpW-1:0] qp_max;
  int unsigned                  rows_ended;
  logic             [BitsW-1:0] row_sum;
  logic             [BitsW-1:0] pic_sum;
  logic             [BitsW-1:0] ended_row_sum;
  logic                         row_done;
  gv_stream_state_t             start_state;
  logic                         state_due;
  stream_e                      state_due_stream;
  gv_stream_state_t             state_due_value;

  logic                         pic_fire;
  logic                         acct_own;
  logic             [BitsW-1:0] event_bits;

  assign pic_fire   = pic_valid && pic_ready;
  assign acct_own   = active && acct_valid && acct_stream == stream && !pic_fire;
  assign event_bits = BitsW'(acct_bits);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      stream <= STREAM_MAIN;
      pic_qp <= '0;
      qp_min <= '0;
      qp_max <= '0;
      rows_ended <= 0;
      row_sum <= '0;
      pic_sum <= '0;
      ended_row_sum <= '0;
      row_done <= 1'b0;
      start_state <= '0;
      state_due <= 1'b0;
      state_due_stream <= STREAM_MAIN;
      state_due_value <= '0;
    end else begin
      row_done  <= 1'b0;
      state_due <= 1'b0;

      if (pic_fire) begin
        active <= 1'b1;
        stream <= pic.stream;
        pic_qp <= pic.qp;
        qp_min <= pic.cfg.qp_min;
        qp_max <= pic.cfg.qp_max;
        rows_ended <= 0;
        row_sum <= '0;
        pic_sum <= '0;
        start_state <= state_in;
      end else if (acct_own) begin
        pic_sum <= pic_sum + event_bits;
        if (acct_row_end) begin
          rows_ended <= rows_ended + 1;
          ended_row_sum <= row_sum + event_bits;
          row_sum <= '0;
          row_done <= 1'b1;
        end else begin
          row_sum <= row_sum + event_bits;
        end

        if (acct_pic_end) begin
          active <= 1'b0;
          state_due <= 1'b1;
          state_due_stream <= stream;
          state_due_value <= start_state;
          state_due_value.prev_qp <= pic_qp;
          state_due_value.prev_bytes <= (pic_sum + event_bits) >> 3;
        end
      end
    end
  end

  // quiet in reset
  assert property (@(posedge clk) !rst_n |-> !req_ready && !state_valid)
  else gv_chk_pkg::fail($sformatf("%m: output valid while rst_n is low"));

  // handshakes held until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pic_valid && !pic_ready |=> pic_valid && $stable(
      pic
  ))
  else gv_chk_pkg::fail($sformatf("%m: picture setup changed before it was taken"));

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && req_valid && !req_ready |=> req_valid && $stable(
      row
  ))
  else gv_chk_pkg::fail($sformatf("%m: row QP request changed before it was answered"));

  // two-row lag
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && req_valid && req_ready |-> active && int'(row) < int'(rows_ended) + RowLead)
  else gv_chk_pkg::fail($sformatf("%m: row %0d answered with %0d rows ended", row, rows_ended));

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && req_valid && active && int'(row) < int'(rows_ended) + RowLead |-> req_ready)
  else gv_chk_pkg::fail($sformatf("%m: row %0d held with %0d rows ended", row, rows_ended));

  // flat row QP inside the stream limits
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && req_valid && req_ready |-> qp == pic_qp && qp >= qp_min && qp <= qp_max)
  else
    gv_chk_pkg::fail(
        $sformatf("%m: row QP %0d, picture QP %0d, limits %0d to %0d", qp, pic_qp, qp_min, qp_max));

  // rate state at picture end
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> state_valid == state_due)
  else
    gv_chk_pkg::fail($sformatf("%m: state_valid %0b, picture end seen %0b", state_valid, state_due
                     ));

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && state_valid |-> state_stream == state_due_stream && state_out == state_due_value)
  else gv_chk_pkg::fail($sformatf("%m: returned rate state differs from the accounted one"));

  // bit totals
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && row_done |-> row_bits == ended_row_sum)
  else gv_chk_pkg::fail($sformatf("%m: row total %0d, accounted %0d", row_bits, ended_row_sum));

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && active |-> pic_bits == pic_sum)
  else gv_chk_pkg::fail($sformatf("%m: picture total %0d, accounted %0d", pic_bits, pic_sum));

endmodule
