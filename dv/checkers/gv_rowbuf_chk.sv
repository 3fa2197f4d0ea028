module gv_rowbuf_chk
  import gv_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            wr_valid,
    input logic [MbXW-1:0] wr_mb_x,
    input logic [MbYW-1:0] wr_mb_y,
    input logic            intra_req_valid,
    input logic [MbXW-1:0] intra_req_mb_x,
    input logic [MbYW-1:0] intra_req_mb_y,
    input logic            s3_req_valid,
    input logic [MbXW-1:0] s3_req_mb_x,
    input logic [MbYW-1:0] s3_req_mb_y
);

  // the MB row held per column, and the newest MB, which reaches its column
  // with the next write
  logic newest_valid;
  logic [MbXW-1:0] newest_x;
  logic [MbYW-1:0] newest_y;
  logic [MaxMbCols-1:0] column_valid;
  logic [MbYW-1:0] column_y[MaxMbCols];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      newest_valid <= 1'b0;
      column_valid <= '0;
    end else if (wr_valid) begin
      newest_valid <= 1'b1;
      newest_x <= wr_mb_x;
      newest_y <= wr_mb_y;
      if (newest_valid) begin
        column_valid[newest_x] <= 1'b1;
        column_y[newest_x] <= newest_y;
      end
    end
  end

  function automatic bit readable(input logic [MbXW-1:0] x, input logic [MbYW-1:0] y);
    if (y == '0 || int'(x) >= MaxMbCols) return 1'b0;
    if (newest_valid && newest_x == x && newest_y == y - 1'b1) return 1'b1;
    return column_valid[x] && (column_y[x] == y - 1'b1);
  endfunction

  // every read finds the MB above still held, in the register or the RAM
  logic intra_held;
  logic s3_held;

  always_comb begin
    intra_held = readable(intra_req_mb_x, intra_req_mb_y);
    s3_held = readable(s3_req_mb_x, s3_req_mb_y);
  end

  a_intra_row_held :
  assert property (@(posedge clk) disable iff (!rst_n) intra_req_valid |-> intra_held)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_s3_row_held :
  assert property (@(posedge clk) disable iff (!rst_n) s3_req_valid |-> s3_held)
  else gv_chk_pkg::fail($sformatf("%m"));

endmodule
