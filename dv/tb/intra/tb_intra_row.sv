module tb_intra_row (
    input  logic                  clk,
    input  logic                  rst_n,
           gv_rowbuf_rd_if.buffer row,
    input  int                    mb_cols,
    output int                    reads,
    output int                    errors
);
  import gv_pkg::*;
  import tb_intra_dpi::*;

  int unsigned filler_count = 0;

  initial begin
    errors = 0;
    reads  = 0;
  end

  // the above MB's bottom row, or noise in every other cycle
  always @(posedge clk) begin
    filler_count <= filler_count * 32'd22695477 + 32'd1;
    for (int k = 0; k < 16; k++) begin
      row.rsp_row[k] <= 8'(filler_count >> (k + 3));
    end

    if (rst_n && row.req_valid) begin
      int mb_x;
      int mb_y;
      mb_x = int'(row.req_mb_x);
      mb_y = int'(row.req_mb_y);
      reads++;
      if (mb_y < 1 || mb_x >= mb_cols) begin
        errors++;
        $display("ERROR %0t: above-row read at MB (%0d, %0d)", $time, mb_x, mb_y);
      end
      for (int k = 0; k < 16; k++) begin
        if (!row.req_word) begin
          row.rsp_row[k] <= 8'(gv_intra_ref_sample(RecY, 16 * mb_x + k, 16 * mb_y - 1));
        end else begin
          row.rsp_row[k] <=
              8'(gv_intra_ref_sample((k % 2 == 0) ? RecCb : RecCr, 8 * mb_x + k / 2, 8 * mb_y - 1));
        end
      end
    end
  end

endmodule
