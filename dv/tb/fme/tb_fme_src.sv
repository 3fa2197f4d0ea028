module tb_fme_src (
    input logic               clk,
    input logic               rst_n,
          gv_src_rd_if.buffer src,
    input int                 mb_x,
    input int                 mb_y
);
  import gv_pkg::*;
  import tb_fme_dpi::*;

  int unsigned filler_count = 0;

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
              8'(gv_fme_model_sample(PlaneSrc, 16 * mb_x + column,
                                     16 * mb_y + 4 * int'(src.req_group) + row));
        end else begin
          src.rsp_pixels[row][column] <= 8'(filler_count >> (column + row));
        end
      end
    end
  end

endmodule
