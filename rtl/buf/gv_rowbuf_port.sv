module gv_rowbuf_port
  import gv_pkg::*;
(
    input  logic                       clk,
    input  logic                       req_valid,
    input  logic [      MbXW-1:0]      req_mb_x,
    input  logic [      MbYW-1:0]      req_mb_y,
    input  logic                       req_word,
    input  logic                       pending_valid,
    input  logic [      MbXW-1:0]      pending_mb_x,
    input  logic [      MbYW-1:0]      pending_mb_y,
    input  logic [2*AxiDataW-1:0]      pending_word,
    input  logic [2*AxiDataW-1:0]      ram_word,
    output logic [          15:0][7:0] rsp_row
);

  logic pending_hit;
  logic hit_q;
  logic chroma_q;
  logic [AxiDataW-1:0] held_row;

  // the MB above may still wait in the register instead of the RAM
  assign pending_hit = pending_valid && (pending_mb_x == req_mb_x) &&
      (pending_mb_y == req_mb_y - 1'b1);

  always_ff @(posedge clk) begin
    if (req_valid) begin
      hit_q <= pending_hit;
      chroma_q <= req_word;
      held_row <= req_word ? pending_word[2*AxiDataW-1:AxiDataW] : pending_word[AxiDataW-1:0];
    end
  end

  always_comb begin
    if (hit_q) begin
      rsp_row = held_row;
    end else if (chroma_q) begin
      rsp_row = ram_word[2*AxiDataW-1:AxiDataW];
    end else begin
      rsp_row = ram_word[AxiDataW-1:0];
    end
  end

endmodule
