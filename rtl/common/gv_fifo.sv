module gv_fifo #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              in_valid,
    output logic              in_ready,
    input  logic [ Width-1:0] in_data,
    output logic              out_valid,
    input  logic              out_ready,
    output logic [ Width-1:0] out_data,
    output logic [CountW-1:0] count
);

  logic [Width-1:0] entries[Depth];
  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] rd_ptr;
  logic push;
  logic pop;

  // gated with the reset itself, because count clears only at the first edge
  assign in_ready = rst_n && (count != CountW'(Depth));
  assign out_valid = rst_n && (count != '0);
  assign out_data = entries[rd_ptr];
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) begin
        wr_ptr <= next_ptr(wr_ptr);
      end
      if (pop) begin
        rd_ptr <= next_ptr(rd_ptr);
      end
      case ({
        push, pop
      })
        2'b10:   count <= count + 1'b1;
        2'b01:   count <= count - 1'b1;
        default: count <= count;
      endcase
    end
  end

  // storage needs no reset, its words are read only after a push
  always_ff @(posedge clk) begin
    if (push) begin
      entries[wr_ptr] <= in_data;
    end
  end

endmodule
