module gv_bsw_drop_fv
  import gv_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              flush_pulse,
    input logic [EpochW-1:0] flush_epoch
);

  gv_pic_if pic_in ();
  gv_bits_if bits_in ();
  gv_commit_if commit_out ();
  gv_wr_if ring_wr ();
  gv_ring_if ring ();
  gv_acct_if acct ();
  gv_picdone_if done ();
  gv_flush_if flush ();
  logic close_req;

  // the epoch is free to change in any cycle, and every other input of the
  // writer is left undriven and made free by the script
  assign flush.flush = flush_pulse;
  assign flush.epoch = flush_epoch;

  gv_bsw u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .pic_in    (pic_in),
      .bits_in   (bits_in),
      .commit_out(commit_out),
      .ring_wr   (ring_wr),
      .ring      (ring),
      .acct      (acct),
      .done      (done),
      .flush     (flush),
      .close_req (close_req)
  );

endmodule
