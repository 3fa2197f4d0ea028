module gv_bsw_drop_chk_fv
  import gv_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              drop_valid,
    input logic [EpochW-1:0] drop_epoch,
    input logic [EpochW-1:0] flush_epoch
);

  logic reset_seen = 1'b0;
  logic [EpochW-1:0] epoch_q;

  always_ff @(posedge clk) begin
    reset_seen <= reset_seen || !rst_n;
    epoch_q <= flush_epoch;
  end

  // the drop after a replay holds only while the replayed MB's epoch is current
  always_ff @(posedge clk) begin
    if (reset_seen && rst_n && drop_valid) begin
      assert (drop_epoch == epoch_q);
    end
  end

endmodule
