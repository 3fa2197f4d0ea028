module gv_venc_chk (
    input logic clk,
    input logic rst_n,
    input logic state_wr,
    input logic rc_armed,
    input logic rc_seen
);

  // rate control's report of a picture that reached the writer is taken
  // before the stream state is written
  a_rc_state_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) state_wr && rc_armed |-> rc_seen)
  else gv_chk_pkg::fail($sformatf("%m"));

endmodule
