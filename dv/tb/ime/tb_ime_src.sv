module tb_ime_src #(
    parameter int MaxWidth  = 256,
    parameter int MaxHeight = 128
) (
    input logic               clk,
    input logic               rst_n,
          gv_src_rd_if.buffer src,
    input int                 mb_x,
    input int                 mb_y
);
  import gv_pkg::*;

  int pixels[MaxHeight][MaxWidth];
  int unsigned filler_count = 0;

  function automatic void set_row(input int row, input int values[MaxWidth]);
    for (int column = 0; column < MaxWidth; column++) begin
      pixels[row][column] = values[column];
    end
  endfunction

  always @(posedge clk) begin
    filler_count <= filler_count * 32'd1664525 + 32'd1013904223;

    if (!rst_n) begin
      src.rsp_valid <= 1'b0;
    end else begin
      src.rsp_valid <= src.req_valid;
    end

    for (int row = 0; row < 4; row++) begin
      for (int column = 0; column < 16; column++) begin
        if (rst_n && src.req_valid) begin
          src.rsp_pixels[row][column] <=
              8'(pixels[16*mb_y+4*int'(src.req_group)+row][16*mb_x+column]);
        end else begin
          src.rsp_pixels[row][column] <= 8'(filler_count >> (column + row));
        end
      end
    end
  end

endmodule
