module gv_cavlc_nc
  import gv_pkg::*;
  import gv_cavlc_pkg::*;
(
    input  logic       [BlockW-1:0]          blk,
    input  logic       [      15:0][TcW-1:0] tc_luma,
    input  logic       [       3:0][TcW-1:0] tc_cb,
    input  logic       [       3:0][TcW-1:0] tc_cr,
    input  logic                             above_avail,
    input  logic                             left_avail,
    input  logic       [       3:0][TcW-1:0] above_luma,
    input  logic       [       1:0][TcW-1:0] above_cb,
    input  logic       [       1:0][TcW-1:0] above_cr,
    input  logic       [       3:0][TcW-1:0] left_luma,
    input  logic       [       1:0][TcW-1:0] left_cb,
    input  logic       [       1:0][TcW-1:0] left_cr,
    output token_sel_e                       token_sel
);

  logic [3:0] luma_index;
  logic [1:0] luma_x;
  logic [1:0] luma_y;
  logic [1:0] chroma_index;
  logic is_cr;
  logic is_luma;
  logic chroma_x;
  logic chroma_y;
  logic [3:0][TcW-1:0] tc_chroma;
  logic have_left;
  logic have_above;
  logic [TcW-1:0] count_left;
  logic [TcW-1:0] count_above;
  logic [TcW:0] count_sum;
  logic [TcW-1:0] count_mean;
  logic [TcW-1:0] nc;

  // block position inside the MB
  assign luma_index = (blk == BlockW'(BlkLumaDc)) ? '0 : 4'(blk - BlockW'(BlkLuma0));
  assign luma_x = {luma_index[2], luma_index[0]};
  assign luma_y = {luma_index[3], luma_index[1]};
  assign is_luma = (blk < BlockW'(BlkCbDc));
  assign is_cr = (blk >= BlockW'(BlkCr0));
  assign chroma_index = is_cr ? 2'(blk - BlockW'(BlkCr0)) : 2'(blk - BlockW'(BlkCb0));
  assign chroma_x = chroma_index[0];
  assign chroma_y = chroma_index[1];
  assign tc_chroma = is_cr ? tc_cr : tc_cb;

  // neighbors A (left) and B (above)
  always_comb begin
    if (is_luma) begin
      if (luma_x != '0) begin
        have_left  = 1'b1;
        count_left = tc_luma[{luma_y, luma_x-1'b1}];
      end else begin
        have_left  = left_avail;
        count_left = left_luma[luma_y];
      end
      if (luma_y != '0) begin
        have_above  = 1'b1;
        count_above = tc_luma[{luma_y-1'b1, luma_x}];
      end else begin
        have_above  = above_avail;
        count_above = above_luma[luma_x];
      end
    end else begin
      if (chroma_x) begin
        have_left  = 1'b1;
        count_left = tc_chroma[{chroma_y, 1'b0}];
      end else begin
        have_left  = left_avail;
        count_left = is_cr ? left_cr[chroma_y] : left_cb[chroma_y];
      end
      if (chroma_y) begin
        have_above  = 1'b1;
        count_above = tc_chroma[{1'b0, chroma_x}];
      end else begin
        have_above  = above_avail;
        count_above = is_cr ? above_cr[chroma_x] : above_cb[chroma_x];
      end
    end
  end

  assign count_sum  = {1'b0, count_left} + {1'b0, count_above} + 1'b1;
  assign count_mean = TcW'(count_sum >> 1);

  always_comb begin
    case ({
      have_left, have_above
    })
      2'b11:   nc = count_mean;
      2'b10:   nc = count_left;
      2'b01:   nc = count_above;
      default: nc = '0;
    endcase
  end

  always_comb begin
    if (blk == BlockW'(BlkCbDc) || blk == BlockW'(BlkCrDc)) begin
      token_sel = TOKEN_CHROMA_DC;
    end else if (nc < TcW'(2)) begin
      token_sel = TOKEN_NC0;
    end else if (nc < TcW'(4)) begin
      token_sel = TOKEN_NC2;
    end else if (nc < TcW'(8)) begin
      token_sel = TOKEN_NC4;
    end else begin
      token_sel = TOKEN_NC8;
    end
  end

endmodule
