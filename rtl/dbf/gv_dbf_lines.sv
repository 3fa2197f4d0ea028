module gv_dbf_lines
  import gv_pkg::*;
  import gv_dbf_pkg::*;
(
    input  logic                               clk,
    input  logic                               load_phase,
    input  logic         [     LoadCountW-1:0] load_count,
    input  logic                               has_top,
    input  logic         [           MbXW-1:0] mb_x,
    input  logic                               edge_write,
    input  gv_dbf_edge_t                       cur_info,
    input  logic                               line_we,
    input  logic                               line_chroma,
    input  logic         [  LumaLineAddrW-1:0] luma_addr,
    input  logic         [ChromaLineAddrW-1:0] chroma_addr,
    input  logic         [       AxiDataW-1:0] line_data,
    output logic                               top_valid,
    output logic                               top_chroma,
    output logic         [                1:0] top_row,
    output logic         [       AxiDataW-1:0] top_data,
    output gv_dbf_edge_t                       top_info
);

  localparam int unsigned EdgeAddrW = $clog2(MaxMbCols);

  logic                       luma_line_en;
  logic                       luma_line_we;
  logic [  LumaLineAddrW-1:0] luma_line_addr;
  logic [       AxiDataW-1:0] luma_line_rdata;
  logic                       chroma_line_en;
  logic                       chroma_line_we;
  logic [ChromaLineAddrW-1:0] chroma_line_addr;
  logic [       AxiDataW-1:0] chroma_line_rdata;
  logic                       edge_en;
  logic                       edge_we;
  logic [      EdgeAddrW-1:0] edge_addr;
  logic [          EdgeW-1:0] edge_rdata;

  // reads in the load phase, writes from the output stage and the edge segment
  always_comb begin
    luma_line_en = 1'b0;
    luma_line_we = 1'b0;
    luma_line_addr = {mb_x, load_count[1:0]};
    chroma_line_en = 1'b0;
    chroma_line_we = 1'b0;
    chroma_line_addr = {mb_x, load_count[0]};
    edge_en = 1'b0;
    edge_we = 1'b0;
    edge_addr = mb_x;
    if (load_phase) begin
      luma_line_en = has_top && (load_count < LoadCountW'(4));
      chroma_line_en = has_top && (load_count >= LoadCountW'(4)) && (load_count < LoadCountW'(6));
      edge_en = (load_count == '0);
    end else if (line_we) begin
      luma_line_addr = luma_addr;
      chroma_line_addr = chroma_addr;
      luma_line_en = !line_chroma;
      luma_line_we = !line_chroma;
      chroma_line_en = line_chroma;
      chroma_line_we = line_chroma;
    end else if (edge_write) begin
      edge_en = 1'b1;
      edge_we = 1'b1;
    end
  end

  gv_ram_sp #(
      .Width(AxiDataW),
      .Depth(LumaLineDepth)
  ) u_luma_line (
      .clk  (clk),
      .en   (luma_line_en),
      .we   (luma_line_we),
      .addr (luma_line_addr),
      .wdata(line_data),
      .rdata(luma_line_rdata)
  );

  gv_ram_sp #(
      .Width(AxiDataW),
      .Depth(ChromaLineDepth)
  ) u_chroma_line (
      .clk  (clk),
      .en   (chroma_line_en),
      .we   (chroma_line_we),
      .addr (chroma_line_addr),
      .wdata(line_data),
      .rdata(chroma_line_rdata)
  );

  gv_ram_sp #(
      .Width(EdgeW),
      .Depth(MaxMbCols)
  ) u_edge_row (
      .clk  (clk),
      .en   (edge_en),
      .we   (edge_we),
      .addr (edge_addr),
      .wdata(cur_info),
      .rdata(edge_rdata)
  );

  always_ff @(posedge clk) begin
    if (load_phase && (load_count == LoadCountW'(1))) begin
      top_info <= gv_dbf_edge_t'(edge_rdata);
    end
  end

  // line buffer words reach the tile one cycle after their read
  always_comb begin
    top_valid = load_phase && has_top && (load_count >= LoadCountW'(1)) &&
        (load_count < LoadCountW'(7));
    top_chroma = (load_count >= LoadCountW'(5));
    top_row = top_chroma ? 2'(load_count - LoadCountW'(5)) : 2'(load_count - LoadCountW'(1));
    top_data = top_chroma ? chroma_line_rdata : luma_line_rdata;
  end

endmodule
