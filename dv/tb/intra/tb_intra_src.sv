module tb_intra_src (
    input  logic                  clk,
    input  logic                  rst_n,
           gv_srcbuf_rd_if.buffer src,
    input  int                    mb_cols,
    input  bit                    held_valid,
    input  int                    held_addr,
    input  int                    ready_percent,
    output int                    errors
);
  import gv_pkg::*;
  import tb_intra_dpi::*;

  int unsigned filler_count = 0;

  initial errors = 0;

  always @(posedge clk) begin
    filler_count  <= filler_count * 32'd1664525 + 32'd1013904223;
    src.rsp_valid <= 1'b0;
    for (int k = 0; k < 16; k++) begin
      src.rsp_row[k] <= 8'(filler_count >> k);
    end

    if (!rst_n) begin
      src.req_ready <= 1'b0;
    end else begin
      if (src.req_valid && src.req_ready) begin
        int addr;
        int row;
        int mb_x;
        int mb_y;
        addr = int'(src.req_mb_addr);
        row  = int'(src.req_row);
        mb_x = addr % mb_cols;
        mb_y = addr / mb_cols;
        if (!held_valid || addr != held_addr || row > 23) begin
          errors++;
          $display("ERROR %0t: source read of MB %0d row %0d, the unit works on MB %0d (%0d)",
                   $time, addr, row, held_addr, held_valid);
        end
        src.rsp_valid <= 1'b1;
        for (int k = 0; k < 16; k++) begin
          if (row < 16) begin
            src.rsp_row[k] <= 8'(gv_intra_ref_sample(SrcY, 16 * mb_x + k, 16 * mb_y + row));
          end else begin
            src.rsp_row[k] <= 8'(gv_intra_ref_sample((k % 2 == 0) ? SrcCb : SrcCr, 8 * mb_x + k / 2,
                                                     8 * mb_y + row - 16));
          end
        end
      end
      src.req_ready <= ($urandom % 100) < ready_percent;
    end
  end

endmodule
