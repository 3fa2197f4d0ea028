module gv_refwin_port
  import gv_pkg::*;
  import gv_refwin_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
    input  logic           [    MbXW-1:0] start_mb_x,
    input  logic           [    MbYW-1:0] start_mb_y,
    input  logic                          running,
    input  logic           [    MbXW-1:0] mb_cols,
    input  logic           [ MbRowsW-1:0] mb_rows,
    input  logic           [    SeqW-1:0] filled_seq,
    input  logic           [    SeqW-1:0] limit_seq,
    input  logic                          limit_on,
    input  gv_refwin_tag_t [NumSlots-1:0] tags,
    input  logic                          adv_valid,
    output logic                          adv_ready,
    input  logic                          release_mb,
    output logic                          active,
    output logic           [    MbXW-1:0] mb_x,
    output logic           [    MbYW-1:0] mb_y,
    output logic           [    SeqW-1:0] next_seq,
    output logic           [    SeqW-1:0] low_seq,
    output gv_refwin_ctx_t                ctx,
    output logic                          bad
);

  logic [MbXW-1:0] next_x;
  logic [MbRowsW-1:0] next_y;
  logic next_known;
  gv_refwin_ctx_t next_ctx;
  logic [SeqW-1:0] next_lo;
  logic [SeqW-1:0] next_hi;
  logic [SeqW-1:0] cur_lo;
  logic next_bad;
  logic resident;
  logic adv_can;
  logic advance;

  // window of the next MB, one cycle after it changes
  logic [MbXW-1:0] cols_after;
  logic [MbRowsW-1:0] rows_after;
  logic [2:0] cols_left;
  logic [2:0] cols_right;
  logic [NumSlots-1:0] window_mask;
  logic [SeqW-1:0] window_lo;

  assign cols_after = mb_cols - next_x - 1'b1;
  assign rows_after = mb_rows - next_y - 1'b1;
  assign cols_left  = (next_x >= MbXW'(WinCols)) ? 3'(WinCols) : 3'(next_x);
  assign cols_right = (cols_after >= MbXW'(WinCols)) ? 3'(WinCols) : 3'(cols_after);
  assign window_lo  = next_seq - SeqW'(cols_left);

  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      window_mask[slot] = (SlotW'(SlotW'(slot) - window_lo[SlotW-1:0]) <=
                           SlotW'(cols_left + cols_right));
    end
  end

  function automatic logic [RowW-1:0] top_row(input logic [MbRowsW-1:0] y, input int unsigned top,
                                              input int unsigned mb_height);
    if (y >= MbRowsW'((top + mb_height - 1) / mb_height)) return '0;
    return RowW'(top - mb_height * 32'(y));
  endfunction

  function automatic logic [RowW-1:0] bottom_row(input logic [MbRowsW-1:0] below,
                                                 input int unsigned top, input int unsigned rows,
                                                 input int unsigned mb_height);
    if (below >= MbRowsW'((rows - top) / mb_height)) return RowW'(rows - 1);
    return RowW'(top + mb_height * (32'(below) + 1) - 1);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      next_known <= 1'b0;
      next_hi <= '0;
      resident <= 1'b0;
    end else if (advance) begin
      next_known <= 1'b0;
      resident   <= 1'b0;
    end else begin
      resident <= next_known && (next_hi < filled_seq);
      next_known <= 1'b1;
      next_hi <= next_seq + SeqW'(cols_right);
    end
  end

  // The window of the next MB is formed in every cycle, also in an advance,
  // which keeps the advance off these enables. The MB does not change until
  // after the advance, so the values formed then equal those held.
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      next_ctx <= '0;
      next_lo  <= '0;
      next_bad <= 1'b0;
    end else begin
      next_ctx.base_slot <= next_seq[SlotW-1:0];
      next_ctx.cols_left <= cols_left;
      next_ctx.cols_right <= cols_right;
      next_ctx.luma_top <= top_row(next_y, LumaTop, 16);
      next_ctx.luma_bottom <= bottom_row(rows_after, LumaTop, LumaRows, 16);
      next_ctx.chroma_top <= top_row(next_y, ChromaTop, 8);
      next_ctx.chroma_bottom <= bottom_row(rows_after, ChromaTop, ChromaRows, 8);
      next_lo <= window_lo;
      next_bad <= |(window_mask & {tags[15].bad, tags[14].bad, tags[13].bad, tags[12].bad,
                                   tags[11].bad, tags[10].bad, tags[9].bad, tags[8].bad,
                                   tags[7].bad, tags[6].bad, tags[5].bad, tags[4].bad,
                                   tags[3].bad, tags[2].bad, tags[1].bad, tags[0].bad});
    end
  end

  // The bad flags are sampled in the same cycle as the residency, so a bad
  // last beat is never missed. The advance leaves out the reset, which every
  // register it enables takes first, to keep the reset input off its fan-out.
  assign adv_can = running && !start && resident && (next_y < mb_rows) &&
      (!limit_on || next_seq < limit_seq);
  assign adv_ready = rst_n && adv_can;
  assign advance = adv_valid && adv_can;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      next_x <= '0;
      next_y <= '0;
      next_seq <= '0;
      mb_x <= '0;
      mb_y <= '0;
      cur_lo <= '0;
      ctx <= '0;
      bad <= 1'b0;
    end else if (start) begin
      active <= 1'b0;
      next_x <= start_mb_x;
      next_y <= MbRowsW'(start_mb_y);
      next_seq <= (start_mb_x > MbXW'(WinCols)) ? SeqW'(WinCols) : SeqW'(start_mb_x);
      cur_lo <= '0;
      bad <= 1'b0;
    end else if (advance) begin
      active <= 1'b1;
      mb_x <= next_x;
      mb_y <= MbYW'(next_y);
      cur_lo <= next_lo;
      ctx <= next_ctx;
      bad <= next_bad;
      next_seq <= next_seq + 1'b1;
      if (next_x + 1'b1 == mb_cols) begin
        next_x <= '0;
        next_y <= next_y + 1'b1;
      end else begin
        next_x <= next_x + 1'b1;
      end
    end else if (release_mb) begin
      active <= 1'b0;
    end
  end

  // oldest column this port may still read
  assign low_seq = active ? cur_lo : next_lo;

endmodule
