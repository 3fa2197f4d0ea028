module gv_cavlc
  import gv_pkg::*;
  import gv_cavlc_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          gv_mbsyn_if.dst syn_in,
          gv_bits_if.src  bits_out
);

  localparam int unsigned ItemSlots = 3;
  localparam int unsigned ItemCountW = $clog2(ItemSlots + 1);

  logic                   item_push;
  item_t                  item_data;
  logic  [ItemCountW-1:0] item_count;
  logic                   item_valid;
  logic                   item_ready;
  item_t                  item;
  logic  [           4:0] token_len;
  logic  [          15:0] token_bits;
  logic  [           3:0] tz_len;
  logic  [           8:0] tz_bits;
  logic                   sym_valid;
  logic                   sym_ready;
  sym_t                   sym;
  logic                   code_valid;
  logic                   code_ready;
  code_t                  code;

  gv_cavlc_scan #(
      .ItemSlots(ItemSlots)
  ) u_scan (
      .clk       (clk),
      .rst_n     (rst_n),
      .syn_in    (syn_in),
      .push      (item_push),
      .push_item (item_data),
      .item_count(item_count)
  );

  gv_cavlc_items #(
      .Slots(ItemSlots)
  ) u_items (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (item_push),
      .push_item (item_data),
      .count     (item_count),
      .item_valid(item_valid),
      .item_ready(item_ready),
      .item      (item),
      .token_len (token_len),
      .token_bits(token_bits),
      .tz_len    (tz_len),
      .tz_bits   (tz_bits)
  );

  gv_cavlc_emit u_emit (
      .clk       (clk),
      .rst_n     (rst_n),
      .item_valid(item_valid),
      .item_ready(item_ready),
      .item      (item),
      .token_len (token_len),
      .token_bits(token_bits),
      .tz_len    (tz_len),
      .tz_bits   (tz_bits),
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
