module gv_ram_1r1w #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             we,
    input  logic [AddrW-1:0] waddr,
    input  logic [Width-1:0] wdata,
    input  logic             re,
    input  logic [AddrW-1:0] raddr,
    output logic [Width-1:0] rdata
);

  // arrays up to this size stay in flip-flops
  localparam int unsigned FlopBits = 4096;

  // register file macro shape, the shallowest that holds the depth
  localparam int unsigned MacroDepth = (Depth <= 32) ? 32 : (Depth <= 64) ? 64 : 128;
  localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PaddedW = Columns * MacroWidth;
  localparam int unsigned FullAddrW = MacroAddrW + RowW;

  if (Width * Depth <= FlopBits) begin : g_flops

    // a read of the address written in the same cycle returns the old word
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end

  end else begin : g_macro

    logic [FullAddrW-1:0] full_waddr;
    logic [FullAddrW-1:0] full_raddr;
    logic [MacroAddrW-1:0] macro_waddr;
    logic [MacroAddrW-1:0] macro_raddr;
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row;
    logic [RowW-1:0] read_row_q;
    logic [PaddedW-1:0] padded_wdata;
    logic [PaddedW-1:0] row_rdata[Rows];

    // address split into macro row and word
    always_comb begin
      full_waddr = FullAddrW'(waddr);
      full_raddr = FullAddrW'(raddr);
      macro_waddr = full_waddr[MacroAddrW-1:0];
      macro_raddr = full_raddr[MacroAddrW-1:0];
      write_row = full_waddr[FullAddrW-1:MacroAddrW];
      read_row = full_raddr[FullAddrW-1:MacroAddrW];
      padded_wdata = PaddedW'(wdata);
    end

    // Every row reads, so that the read enable of the macros waits for no
    // address decode. The row of the last read picks the output, so rdata
    // holds while re is low.
    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= read_row;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_we;

      always_comb begin
        row_we = we && (write_row == RowW'(row));
      end

      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (MacroDepth == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (re),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[row][column*MacroWidth+:MacroWidth]),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (padded_wdata[column*MacroWidth+:MacroWidth]),
              .wmask_in ('1)
          );
        end else if (MacroDepth == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (re),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[row][column*MacroWidth+:MacroWidth]),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (padded_wdata[column*MacroWidth+:MacroWidth]),
              .wmask_in ('1)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (re),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[row][column*MacroWidth+:MacroWidth]),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (padded_wdata[column*MacroWidth+:MacroWidth]),
              .wmask_in ('1)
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
