module gv_cavlc_nc
  import gv_pkg::*;
  import gv_cavlc_pkg::*;
(
    input  logic                             clk,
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
  logic chroma_dc;
  logic have_left_q;
  logic have_above_q;
  logic [TcW-1:0] count_left_q;
  logic [TcW-1:0] count_above_q;
  logic chroma_dc_q;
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

  assign chroma_dc = (blk == BlockW'(BlkCbDc)) || (blk == BlockW'(BlkCrDc));

  // The neighbors are registered and the table is chosen a cycle later, so
  // token_sel belongs to the block of the previous cycle. The scanner takes it
  // with a block's last level, whose previous cycle read the same block.
  always_ff @(posedge clk) begin
    have_left_q   <= have_left;
    have_above_q  <= have_above;
    count_left_q  <= count_left;
    count_above_q <= count_above;
    chroma_dc_q   <= chroma_dc;
  end

  assign count_sum  = {1'b0, count_left_q} + {1'b0, count_above_q} + 1'b1;
  assign count_mean = TcW'(count_sum >> 1);

  always_comb begin
    case ({
      have_left_q, have_above_q
    })
      2'b11:   nc = count_mean;
      2'b10:   nc = count_left_q;
      2'b01:   nc = count_above_q;
      default: nc = '0;
    endcase
  end

  always_comb begin
    if (chroma_dc_q) begin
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
