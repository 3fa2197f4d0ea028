module gv_cavlc
  import gv_pkg::*;
  import gv_cavlc_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          gv_mbsyn_if.dst syn_in,
          gv_bits_if.src  bits_out
);

  logic  queue_valid;
  logic  queue_ready;
  item_t queue_item;
  logic  item_valid;
  logic  item_ready;
  item_t item;
  logic  sym_valid;
  logic  sym_ready;
  sym_t  sym;
  logic  code_valid;
  logic  code_ready;
  code_t code;

  gv_cavlc_scan u_scan (
      .clk       (clk),
      .rst_n     (rst_n),
      .syn_in    (syn_in),
      .item_valid(queue_valid),
      .item_ready(queue_ready),
      .item      (queue_item)
  );

  // The emitter takes its item from a register, to keep the read multiplexer
  // of the item queue out of its cycle.
  assign queue_ready = !item_valid || item_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_valid <= 1'b0;
    end else if (queue_ready) begin
      item_valid <= queue_valid;
    end
  end

  // the item loads whenever there is room, so the queue's valid, which
  // carries the reset, stays off its enables
  always_ff @(posedge clk) begin
    if (queue_ready) begin
      item <= queue_item;
    end
  end

  gv_cavlc_emit u_emit (
      .clk       (clk),
      .rst_n     (rst_n),
      .item_valid(item_valid),
      .item_ready(item_ready),
      .item      (item),
      .sym_valid (sym_valid),
      .sym_ready (sym_ready),
      .sym       (sym)
  );

  gv_cavlc_code u_code (
      .clk       (clk),
      .rst_n     (rst_n),
      .sym_valid (sym_valid),
      .sym_ready (sym_ready),
      .sym       (sym),
      .code_valid(code_valid),
      .code_ready(code_ready),
      .code      (code)
  );

  gv_cavlc_out u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .code_valid(code_valid),
      .code_ready(code_ready),
      .code      (code),
      .bits_out  (bits_out)
  );

endmodule
