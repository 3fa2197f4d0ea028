module gv_dbf_wrq
  import gv_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          push_valid,
    output logic                          push_ready,
    input  logic           [   AddrW-1:0] push_addr,
    input  logic           [AxiDataW-1:0] push_data,
           gv_wr_if.client                wr,
    output logic                          empty
);

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned ReqW = $bits(gv_wr_req_t);
  localparam int unsigned OutstandingW = 6;

  logic req_out_valid;
  logic data_out_valid;
  logic [ReqW-1:0] req_out;
  logic [FifoCountW-1:0] req_count;
  logic [FifoCountW-1:0] data_count;
  gv_wr_req_t push_req;
  logic [OutstandingW-1:0] outstanding;
  logic push_accept;

  // One-beat bursts, request and data queued together. Room is taken from the
  // counts, because the ready outputs of the queues carry the reset input into
  // the output stage. The queues themselves refuse a push in reset.
  assign push_ready = (req_count != FifoCountW'(FifoDepth)) &&
      (data_count != FifoCountW'(FifoDepth));
  assign push_accept = push_valid && push_ready;
  assign empty = (req_count == '0) && (data_count == '0) && (outstanding == '0);

  assign push_req.addr = push_addr;
  assign push_req.beats = 5'd1;

  gv_fifo #(
      .Width(ReqW),
      .Depth(FifoDepth)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (push_accept),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (push_req),
      .out_valid(req_out_valid),
      .out_ready(wr.req_ready),
      .out_data (req_out),
      .count    (req_count)
  );

  gv_fifo #(
      .Width(AxiDataW),
      .Depth(FifoDepth)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (push_accept),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (push_data),
      .out_valid(data_out_valid),
      .out_ready(wr.wready),
      .out_data (wr.wdata),
      .count    (data_count)
  );

  // the queues come out of reset one cycle late, so the valids are gated
  assign wr.req_valid = rst_n && req_out_valid;
  assign wr.req = gv_wr_req_t'(req_out);
  assign wr.wvalid = rst_n && data_out_valid;
  assign wr.wstrb = '1;
  assign wr.wlast = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      case ({
        wr.req_valid && wr.req_ready, wr.bvalid
      })
        2'b10:   outstanding <= outstanding + 1'b1;
        2'b01:   outstanding <= outstanding - 1'b1;
        default: outstanding <= outstanding;
      endcase
    end
  end

endmodule
