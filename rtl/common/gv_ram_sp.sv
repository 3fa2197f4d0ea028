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

  // arrays up to this size stay in flip-flops
  localparam int unsigned FlopBits = 4096;

  // one-port macro shape, the narrowest that holds the width
  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroWidth = (Width <= 64) ? 64 : 128;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PaddedW = Columns * MacroWidth;

  if (Width * Depth <= FlopBits) begin : g_flops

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

  end else begin : g_macro

    // rdata is valid in the cycle after a read and holds until the next
    // access, and a write leaves it undefined, as the macro does
    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row_select;
    logic [RowW-1:0] read_row_q;
    logic [PaddedW-1:0] padded_wdata;
    logic [PaddedW-1:0] row_rdata[Rows];

    always_comb begin
      macro_addr   = MacroAddrW'(addr);
      padded_wdata = PaddedW'(wdata);
    end

    if (Rows > 1) begin : g_rows
      always_comb begin
        row_select = addr[AddrW-1:MacroAddrW];
      end
    end else begin : g_one_row
      always_comb begin
        row_select = '0;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row_q <= row_select;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_en;

      always_comb begin
        row_en = en && (row_select == RowW'(row));
      end

      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (MacroWidth == 64) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (padded_wdata[column*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
          );
        end else begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (padded_wdata[column*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    always_comb begin
      rdata = row_rdata[0][Width-1:0];
      for (int row = 1; row < Rows; row++) begin
        if (read_row_q == RowW'(row)) begin
          rdata = row_rdata[row][Width-1:0];
        end
      end
    end

  end

endmodule
