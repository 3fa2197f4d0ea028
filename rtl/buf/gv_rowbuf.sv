module gv_rowbuf
  import gv_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  wr_valid,
    input logic                  [MbXW-1:0]      wr_mb_x,
    input logic                  [MbYW-1:0]      wr_mb_y,
    input logic                  [    15:0][7:0] wr_luma,
    input logic                  [    15:0][7:0] wr_chroma,
          gv_rowbuf_rd_if.buffer                 rd_intra,
          gv_rowbuf_rd_if.buffer                 rd_s3
);

  localparam int unsigned Words = 2 * MaxMbCols;
  localparam int unsigned WordW = 2 * AxiDataW;
  localparam int unsigned WordAddrW = $clog2(Words);

  // word 2x + parity holds MB column x of the rows of that parity; each read
  // port has its own copy, because neither can wait
  logic [WordAddrW-1:0] waddr;
  logic [WordAddrW-1:0] intra_raddr;
  logic [WordAddrW-1:0] s3_raddr;
  logic [WordW-1:0] intra_word;
  logic [WordW-1:0] s3_word;
  logic intra_chroma;
  logic s3_chroma;

  assign waddr = WordAddrW'({wr_mb_x, wr_mb_y[0]});
  assign intra_raddr = WordAddrW'({rd_intra.req_mb_x, !rd_intra.req_mb_y[0]});
  assign s3_raddr = WordAddrW'({rd_s3.req_mb_x, !rd_s3.req_mb_y[0]});

  gv_ram_1r1w #(
      .Width(WordW),
      .Depth(Words)
  ) u_intra (
      .clk  (clk),
      .we   (rst_n && wr_valid),
      .waddr(waddr),
      .wdata({wr_chroma, wr_luma}),
      .re   (rd_intra.req_valid),
      .raddr(intra_raddr),
      .rdata(intra_word)
  );

  gv_ram_1r1w #(
      .Width(WordW),
      .Depth(Words)
  ) u_s3 (
      .clk  (clk),
      .we   (rst_n && wr_valid),
      .waddr(waddr),
      .wdata({wr_chroma, wr_luma}),
      .re   (rd_s3.req_valid),
      .raddr(s3_raddr),
      .rdata(s3_word)
  );

  always_ff @(posedge clk) begin
    if (rd_intra.req_valid) begin
      intra_chroma <= rd_intra.req_word;
    end
    if (rd_s3.req_valid) begin
      s3_chroma <= rd_s3.req_word;
    end
  end

  assign rd_intra.rsp_row = intra_chroma ? intra_word[WordW-1:AxiDataW] : intra_word[AxiDataW-1:0];
  assign rd_s3.rsp_row = s3_chroma ? s3_word[WordW-1:AxiDataW] : s3_word[AxiDataW-1:0];

  // only the parity of the MB row selects a word
  // verilator lint_off UNUSEDSIGNAL
  logic unused_rows;
  assign unused_rows = ^{wr_mb_y[MbYW-1:1], rd_intra.req_mb_y[MbYW-1:1], rd_s3.req_mb_y[MbYW-1:1]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
