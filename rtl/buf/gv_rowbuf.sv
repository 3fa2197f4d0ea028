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

  localparam int unsigned Words = MaxMbCols;
  localparam int unsigned WordW = 2 * AxiDataW;
  localparam int unsigned WordAddrW = $clog2(Words);

  // the newest MB waits in a register and reaches its column of the RAM with
  // the next write, because the MB after it still reads the old word of that
  // column as its neighbour D
  logic pending_valid;
  logic [MbXW-1:0] pending_mb_x;
  logic [MbYW-1:0] pending_mb_y;
  logic [WordW-1:0] pending_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
    end else if (wr_valid) begin
      pending_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      pending_mb_x <= wr_mb_x;
      pending_mb_y <= wr_mb_y;
      pending_word <= {wr_chroma, wr_luma};
    end
  end

  // each read port has its own copy, because neither can wait
  logic ram_we;
  logic [WordAddrW-1:0] waddr;
  logic [WordW-1:0] intra_word;
  logic [WordW-1:0] s3_word;

  assign ram_we = rst_n && wr_valid && pending_valid;
  assign waddr  = WordAddrW'(pending_mb_x);

  gv_ram_1r1w #(
      .Width(WordW),
      .Depth(Words)
  ) u_intra (
      .clk  (clk),
      .we   (ram_we),
      .waddr(waddr),
      .wdata(pending_word),
      .re   (rd_intra.req_valid),
      .raddr(WordAddrW'(rd_intra.req_mb_x)),
      .rdata(intra_word)
  );

  gv_ram_1r1w #(
      .Width(WordW),
      .Depth(Words)
  ) u_s3 (
      .clk  (clk),
      .we   (ram_we),
      .waddr(waddr),
      .wdata(pending_word),
      .re   (rd_s3.req_valid),
      .raddr(WordAddrW'(rd_s3.req_mb_x)),
      .rdata(s3_word)
  );

  gv_rowbuf_port u_intra_port (
      .clk          (clk),
      .req_valid    (rd_intra.req_valid),
      .req_mb_x     (rd_intra.req_mb_x),
      .req_mb_y     (rd_intra.req_mb_y),
      .req_word     (rd_intra.req_word),
      .pending_valid(pending_valid),
      .pending_mb_x (pending_mb_x),
      .pending_mb_y (pending_mb_y),
      .pending_word (pending_word),
      .ram_word     (intra_word),
      .rsp_row      (rd_intra.rsp_row)
  );

  gv_rowbuf_port u_s3_port (
      .clk          (clk),
      .req_valid    (rd_s3.req_valid),
      .req_mb_x     (rd_s3.req_mb_x),
      .req_mb_y     (rd_s3.req_mb_y),
      .req_word     (rd_s3.req_word),
      .pending_valid(pending_valid),
      .pending_mb_x (pending_mb_x),
      .pending_mb_y (pending_mb_y),
      .pending_word (pending_word),
      .ram_word     (s3_word),
      .rsp_row      (rd_s3.rsp_row)
  );

endmodule
