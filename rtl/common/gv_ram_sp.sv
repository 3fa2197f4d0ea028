module gv_ram_sp #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  // arrays above 4096 bits are mapped to a one-port macro by the layout flow
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
