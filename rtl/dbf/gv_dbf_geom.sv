module gv_dbf_geom
  import gv_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         accept,
    input  logic [             MbXW-1:0] mb_cols,
    input  logic [          MbRowsW-1:0] mb_rows,
    input  logic [            AddrW-1:0] recon_base,
    input  logic [          StrideW-1:0] recon_stride,
    input  logic                         setup_active,
    input  logic [$clog2(MbRowsW+1)-1:0] setup_count,
    input  logic                         row_advance,
    output logic [             MbXW-1:0] last_col,
    output logic [             MbYW-1:0] last_row,
    output logic [          StrideW-1:0] stride,
    output logic [            AddrW-1:0] luma_row_addr,
    output logic [            AddrW-1:0] luma_top_addr,
    output logic [            AddrW-1:0] chroma_row_addr,
    output logic [            AddrW-1:0] chroma_top_addr
);

  localparam int unsigned SetupSteps = MbRowsW;
  localparam int unsigned HalfW = AddrW / 2;

  logic [MbRowsW-1:0] setup_rows;
  logic [AddrW-1:0] stride7;
  logic [AddrW-1:0] stride8;
  logic [AddrW-1:0] stride13;
  logic [AddrW-1:0] stride16;
  logic [AddrW-1:0] chroma_base;
  logic chroma_carry;
  logic [AddrW-1:0] setup_addend;
  logic [AddrW-1:0] luma_top_next;
  logic [AddrW-1:0] luma_row_next;
  logic [AddrW-1:0] chroma_top_next;
  logic [AddrW-1:0] chroma_row_next;

  // picture setup, chroma base by shift and add over the MB row count bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_col <= '0;
      last_row <= '0;
      setup_rows <= '0;
      stride <= '0;
      stride7 <= '0;
      stride8 <= '0;
      stride13 <= '0;
      stride16 <= '0;
      chroma_base <= '0;
      chroma_carry <= 1'b0;
      setup_addend <= '0;
      luma_row_addr <= '0;
      luma_top_addr <= '0;
      chroma_row_addr <= '0;
      chroma_top_addr <= '0;
    end else begin
      if (accept) begin
        last_col <= mb_cols - 1'b1;
        last_row <= MbYW'(mb_rows - 1'b1);
        // height from the same low bits as last_row
        setup_rows <= MbRowsW'(MbYW'(mb_rows - 1'b1)) + 1'b1;
        stride <= recon_stride;
        chroma_base <= recon_base;
        chroma_carry <= 1'b0;
        setup_addend <= AddrW'(recon_stride) << 4;
        luma_row_addr <= recon_base;
      end

      // stride multiples settle during setup
      stride8  <= AddrW'(stride) << 3;
      stride16 <= AddrW'(stride) << 4;
      stride7  <= (AddrW'(stride) << 3) - AddrW'(stride);
      stride13 <= (AddrW'(stride) << 3) + (AddrW'(stride) << 2) + AddrW'(stride);

      // the carry out of the low half is added to the high half one step later
      if (setup_active) begin
        if (setup_count < ($clog2(SetupSteps + 1))'(SetupSteps)) begin
          {chroma_carry, chroma_base[HalfW-1:0]} <= {1'b0, chroma_base[HalfW-1:0]}
              + (setup_rows[0] ? {1'b0, setup_addend[HalfW-1:0]} : '0);
          chroma_base[AddrW-1:HalfW] <= chroma_base[AddrW-1:HalfW]
              + (setup_rows[0] ? setup_addend[AddrW-1:HalfW] : '0) + HalfW'(chroma_carry);
          setup_rows <= setup_rows >> 1;
          setup_addend <= setup_addend << 1;
        end else begin
          chroma_row_addr <= {
            chroma_base[AddrW-1:HalfW] + HalfW'(chroma_carry), chroma_base[HalfW-1:0]
          };
        end
      end

      // next MB row, from sums formed in the MB row before
      if (row_advance) begin
        luma_top_addr   <= luma_top_next;
        luma_row_addr   <= luma_row_next;
        chroma_top_addr <= chroma_top_next;
        chroma_row_addr <= chroma_row_next;
      end
    end
  end

  gv_dbf_addr_add u_luma_top_add (
      .clk   (clk),
      .augend(luma_row_addr),
      .addend(stride13),
      .sum   (luma_top_next)
  );

  gv_dbf_addr_add u_luma_row_add (
      .clk   (clk),
      .augend(luma_row_addr),
      .addend(stride16),
      .sum   (luma_row_next)
  );

  gv_dbf_addr_add u_chroma_top_add (
      .clk   (clk),
      .augend(chroma_row_addr),
      .addend(stride7),
      .sum   (chroma_top_next)
  );

  gv_dbf_addr_add u_chroma_row_add (
      .clk   (clk),
      .augend(chroma_row_addr),
      .addend(stride8),
      .sum   (chroma_row_next)
  );

endmodule
