module gv_srcbuf_fetch
  import gv_pkg::*;
  import gv_buf_pkg::*;
#(
    parameter  int unsigned Slots  = 16,
    localparam int unsigned CountW = $clog2(Slots + 1)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic                     stop,
    input  logic       [MbAddrW-1:0] start_mb_addr,
    input  logic       [  AddrW-1:0] src_luma,
    input  logic       [  AddrW-1:0] src_chroma,
    input  logic       [StrideW-1:0] src_stride,
    input  logic       [   MbXW-1:0] mb_cols,
    input  logic       [MbRowsW-1:0] mb_rows,
    input  logic       [        2:0] crop_half,
    input  logic       [        3:0] crop_bottom,
    input  logic       [ CountW-1:0] free_slots,
    output logic                     alloc,
    output logic       [        2:0] alloc_count,
    output logic       [MbAddrW-1:0] alloc_mb_addr,
    input  logic                     push_ready,
    output logic                     push,
    output gv_rd_req_t               push_req,
    output logic                     busy
);

  localparam int unsigned OffsetW = StrideW + 4;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SEEK,
    ST_PLACE_ROW,
    ST_PLACE_COLUMN,
    ST_GROUP,
    ST_LUMA_REPEAT,
    ST_CHROMA,
    ST_CHROMA_REPEAT
  } state_e;

  state_e state;
  logic [MbAddrW-1:0] remaining;
  logic [MbRowsW-1:0] rows_left;
  logic [MbXW-1:0] cols_left;
  logic [MbAddrW-1:0] next_mb_addr;
  logic [AddrW-1:0] luma_row;
  logic [AddrW-1:0] chroma_row;
  logic [AddrW-1:0] luma_addr;
  logic [AddrW-1:0] chroma_addr;
  logic [OffsetW-1:0] luma_repeat_offset;
  logic [OffsetW-1:0] chroma_repeat_offset;
  logic [AddrW-1:0] luma_repeat_row;
  logic [AddrW-1:0] chroma_repeat_row;
  logic [AddrW-1:0] luma_repeat_addr;
  logic [AddrW-1:0] chroma_repeat_addr;
  logic [AddrW-1:0] column_offset;

  // group shape
  logic [2:0] count;
  logic row_end;
  logic last_row;
  logic repeat_rows;
  logic group_last;
  logic advance;
  logic [AddrW-1:0] luma_step;
  logic [AddrW-1:0] chroma_step;
  logic [MbAddrW:0] seek_diff;
  logic seek_done;
  gv_src_tag_t tag;
  logic [3:0] luma_last_row;
  logic [2:0] chroma_last_row;

  assign count = (cols_left >= MbXW'(FetchCols)) ? 3'(FetchCols) : cols_left[2:0];
  assign row_end = cols_left <= MbXW'(FetchCols);
  assign last_row = rows_left == MbRowsW'(1);
  assign repeat_rows = last_row && (crop_bottom != '0);
  assign luma_step = AddrW'({src_stride, 4'b0});
  assign chroma_step = AddrW'({src_stride, 3'b0});
  assign seek_diff = {1'b0, remaining} - (MbAddrW + 1)'(mb_cols);
  assign seek_done = seek_diff[MbAddrW];
  assign luma_last_row = 4'd15 - crop_bottom;
  assign chroma_last_row = 3'd7 - crop_bottom[3:1];
  assign column_offset = AddrW'({remaining[MbXW-1:0], 4'b0});

  always_comb begin
    tag = '0;
    tag.count_minus1 = 2'(count - 3'd1);
    tag.row_end = row_end;
    tag.crop_half = crop_half;
  end

  // requests of a group: luma, the repeated last luma row, chroma, the
  // repeated last chroma row; the repeats only in the last MB row of a
  // picture whose height is not a multiple of 16. A request pushed in the
  // cycle of a stop is dropped by the read DMA's flush that follows.
  assign alloc = (state == ST_GROUP) && push_ready && (free_slots >= CountW'(count));
  assign alloc_count = count;
  assign alloc_mb_addr = next_mb_addr;
  assign push = alloc || (push_ready && ((state == ST_LUMA_REPEAT) ||
      (state == ST_CHROMA) || (state == ST_CHROMA_REPEAT)));
  assign group_last = (state == ST_CHROMA_REPEAT) || ((state == ST_CHROMA) && !repeat_rows);
  assign advance = push && group_last;

  always_comb begin
    push_req.tag = RdTagW'(tag);
    push_req.row_beats = 5'(count);
    case (state)
      ST_GROUP: begin
        push_req.addr   = luma_addr;
        push_req.stride = src_stride;
        push_req.rows   = last_row ? 8'(SrcLumaRows - crop_bottom) : 8'(SrcLumaRows);
      end
      ST_LUMA_REPEAT: begin
        push_req.addr   = luma_repeat_addr;
        push_req.stride = '0;
        push_req.rows   = 8'(crop_bottom);
      end
      ST_CHROMA: begin
        push_req.addr   = chroma_addr;
        push_req.stride = src_stride;
        push_req.rows   = last_row ? 8'(SrcChromaRows - crop_bottom[3:1]) : 8'(SrcChromaRows);
      end
      default: begin
        push_req.addr   = chroma_repeat_addr;
        push_req.stride = '0;
        push_req.rows   = 8'(crop_bottom[3:1]);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_SEEK: begin
          if (seek_done) begin
            state <= ST_PLACE_ROW;
          end
        end
        ST_PLACE_ROW: begin
          state <= ST_PLACE_COLUMN;
        end
        ST_PLACE_COLUMN: begin
          state <= ST_GROUP;
        end
        ST_GROUP: begin
          if (alloc) begin
            state <= repeat_rows ? ST_LUMA_REPEAT : ST_CHROMA;
          end
        end
        ST_LUMA_REPEAT: begin
          if (push) begin
            state <= ST_CHROMA;
          end
        end
        ST_CHROMA, ST_CHROMA_REPEAT: begin
          if (push) begin
            if (!group_last) begin
              state <= ST_CHROMA_REPEAT;
            end else begin
              state <= (row_end && last_row) ? ST_IDLE : ST_GROUP;
            end
          end
        end
        default: begin
          if (start) begin
            state <= ST_SEEK;
          end
        end
      endcase
    end
  end

  // position of the next group
  always_ff @(posedge clk) begin
    if (state == ST_IDLE) begin
      remaining <= start_mb_addr;
      rows_left <= mb_rows;
      luma_row <= src_luma;
      chroma_row <= src_chroma;
      next_mb_addr <= start_mb_addr;
    end

    if (state == ST_SEEK) begin
      luma_repeat_offset   <= OffsetW'(luma_last_row) * OffsetW'(src_stride);
      chroma_repeat_offset <= OffsetW'(chroma_last_row) * OffsetW'(src_stride);
      if (!seek_done) begin
        remaining  <= seek_diff[MbAddrW-1:0];
        rows_left  <= rows_left - 1'b1;
        luma_row   <= luma_row + luma_step;
        chroma_row <= chroma_row + chroma_step;
      end
    end

    // the repeated rows follow the group addresses; the row bases lag their
    // rows by a cycle, and every use comes later than that
    luma_repeat_row   <= luma_row + AddrW'(luma_repeat_offset);
    chroma_repeat_row <= chroma_row + AddrW'(chroma_repeat_offset);

    if (state == ST_PLACE_ROW) begin
      cols_left   <= mb_cols - remaining[MbXW-1:0];
      luma_addr   <= luma_row + column_offset;
      chroma_addr <= chroma_row + column_offset;
    end
    if (state == ST_PLACE_COLUMN) begin
      luma_repeat_addr   <= luma_repeat_row + column_offset;
      chroma_repeat_addr <= chroma_repeat_row + column_offset;
    end

    if (advance) begin
      next_mb_addr <= next_mb_addr + MbAddrW'(count);
      if (row_end) begin
        cols_left <= mb_cols;
        rows_left <= rows_left - 1'b1;
        luma_row <= luma_row + luma_step;
        chroma_row <= chroma_row + chroma_step;
        luma_addr <= luma_row + luma_step;
        chroma_addr <= chroma_row + chroma_step;
        luma_repeat_addr <= luma_repeat_row + luma_step;
        chroma_repeat_addr <= chroma_repeat_row + chroma_step;
      end else begin
        cols_left <= cols_left - MbXW'(count);
        luma_addr <= luma_addr + AddrW'(FetchCols * BeatBytes);
        chroma_addr <= chroma_addr + AddrW'(FetchCols * BeatBytes);
        luma_repeat_addr <= luma_repeat_addr + AddrW'(FetchCols * BeatBytes);
        chroma_repeat_addr <= chroma_repeat_addr + AddrW'(FetchCols * BeatBytes);
      end
    end
  end

  assign busy = state != ST_IDLE;

endmodule
