module gv_refwin_fill
  import gv_pkg::*;
  import gv_refwin_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     start,
    // the shared picture record, of which only the geometry and reference are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gv_pic_t                                  start_pic,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [               MbXW-1:0] start_mb_x,
    input  logic           [               MbYW-1:0] start_mb_y,
    input  logic           [               SeqW-1:0] low_seq,
           gv_rd_if.client                           rd,
    output logic                                     running,
    output logic           [               MbXW-1:0] mb_cols,
    output logic           [            MbRowsW-1:0] mb_rows,
    output logic           [               SeqW-1:0] filled_seq,
    output logic           [               SeqW-1:0] fill_seq,
    output gv_refwin_tag_t [           NumSlots-1:0] tags,
    output logic                                     luma_wr_en,
    output logic                                     chroma_wr_en,
    output logic           [              SlotW-1:0] wr_slot,
    output logic           [               RowW-1:0] wr_row,
    output logic           [           AxiDataW-1:0] wr_data,
    output logic           [$clog2(DescDepth+1)-1:0] desc_count,
    output logic                                     group_issue,
    output logic           [                    2:0] group_cols
);

  typedef enum logic [1:0] {
    FILL_IDLE,
    FILL_FLUSH,
    FILL_RUN
  } fill_state_e;

  typedef enum logic [2:0] {
    BUILD_IDLE,
    BUILD_OPERANDS,
    BUILD_PARTIAL,
    BUILD_PAIRS,
    BUILD_PRODUCT,
    BUILD_SUM,
    BUILD_REQUEST
  } build_state_e;

  localparam int unsigned ProductW = RowIndexW + StrideW;
  localparam int unsigned PartW = 2;
  localparam int unsigned Parts = RowIndexW / PartW;
  localparam int unsigned PartialW = PartW + StrideW;
  localparam int unsigned PairW = 2 * PartW + StrideW;
  localparam int unsigned CountW = $clog2(DescDepth + 1);

  fill_state_e state;
  logic hold_request;
  build_state_e build;

  logic [AddrW-1:0] ref_base;
  logic [StrideW-1:0] stride;
  logic [MbXW-1:0] fill_x;
  logic [MbXW-1:0] cols_left;
  logic [MbXW-1:0] cols_after;
  logic row_wraps;
  logic [MbRowsW-1:0] fill_y;
  logic build_chroma;
  logic [RowW-1:0] build_first_row;
  logic [7:0] build_rows;
  logic [RowIndexW-1:0] build_row_index;
  logic [RowIndexW-1:0] mul_row;
  logic [StrideW-1:0] mul_stride;
  logic [PartialW-1:0] partial[Parts];
  logic [PairW-1:0] pair[Parts/2];
  logic [ProductW-1:0] product;
  gv_rd_req_t request;

  // picture and restart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FILL_IDLE;
      mb_cols <= '0;
      mb_rows <= '0;
      ref_base <= '0;
      stride <= '0;
    end else if (start) begin
      state <= FILL_FLUSH;
      mb_cols <= start_pic.mb_cols;
      mb_rows <= start_pic.mb_rows;
      ref_base <= start_pic.ref_base;
      stride <= start_pic.recon_stride;
    end else if (state == FILL_FLUSH && rd.flush_done && !hold_request) begin
      state <= FILL_RUN;
    end
  end

  // a request that waits when a run starts stays presented until it is
  // accepted, and the flush then drops it, because the read DMA takes no
  // withdrawn request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_request <= 1'b0;
    end else if (start) begin
      hold_request <= rd.req_valid && !rd.req_ready;
    end else if (rd.req_ready) begin
      hold_request <= 1'b0;
    end
  end

  assign running  = (state == FILL_RUN);
  assign rd.flush = rst_n && (state == FILL_FLUSH);

  // group of columns
  logic [2:0] next_cols;
  logic [SeqW-1:0] room_end;
  logic group_go;
  logic desc_room;
  logic request_done;
  logic [RowIndexW-1:0] luma_first;
  logic [RowIndexW-1:0] luma_last;
  logic [RowIndexW-1:0] chroma_first;
  logic [RowIndexW-1:0] chroma_last;
  logic [RowIndexW-1:0] mb_top;

  assign next_cols = (cols_left >= MbXW'(GroupCols)) ? 3'(GroupCols) : 3'(cols_left);
  assign room_end = low_seq + SeqW'(NumSlots);
  assign desc_room = (desc_count <= CountW'(DescDepth - 2));
  assign group_go = running && !start && (build == BUILD_IDLE) && (fill_y < mb_rows) &&
      desc_room && (fill_seq + SeqW'(next_cols) <= room_end);
  assign request_done = running && !start && rd.req_valid && rd.req_ready;
  assign group_issue = request_done && !build_chroma;

  // rows of the window that lie inside the picture
  assign mb_top = RowIndexW'(fill_y) << 4;
  assign luma_first = (mb_top >= RowIndexW'(LumaTop)) ? mb_top - RowIndexW'(LumaTop) : '0;
  assign luma_last = (fill_y + 1'b1 < mb_rows) ? mb_top + RowIndexW'(LumaRows - LumaTop - 1) :
      mb_top + RowIndexW'(15);
  assign chroma_first = ((mb_top >> 1) >= RowIndexW'(ChromaTop)) ?
      (mb_top >> 1) - RowIndexW'(ChromaTop) : '0;
  assign chroma_last = (fill_y + 1'b1 < mb_rows) ?
      (mb_top >> 1) + RowIndexW'(ChromaRows - ChromaTop - 1) : (mb_top >> 1) + RowIndexW'(7);

  logic [RowIndexW-1:0] luma_clip;
  logic [RowIndexW-1:0] chroma_clip;
  logic [RowIndexW-1:0] luma_rows_left;
  logic [RowIndexW-1:0] chroma_rows_left;

  // rows below the picture are cut where the window reaches past the last row
  assign luma_rows_left = (RowIndexW'(mb_rows) << 4) - 1'b1;
  assign chroma_rows_left = (RowIndexW'(mb_rows) << 3) - 1'b1;
  assign luma_clip = (luma_last > luma_rows_left) ? luma_rows_left : luma_last;
  assign chroma_clip = (chroma_last > chroma_rows_left) ? chroma_rows_left : chroma_last;

  // request builder
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      build <= BUILD_IDLE;
      build_chroma <= 1'b0;
      group_cols <= '0;
      build_first_row <= '0;
      build_rows <= '0;
      build_row_index <= '0;
      fill_x <= (start && start_mb_x > MbXW'(WinCols)) ? start_mb_x - MbXW'(WinCols) : '0;
      fill_y <= start ? MbRowsW'(start_mb_y) : '0;
      fill_seq <= '0;
    end else begin
      case (build)
        BUILD_IDLE: begin
          if (group_go) begin
            build <= BUILD_OPERANDS;
            build_chroma <= 1'b0;
            group_cols <= next_cols;
            build_row_index <= luma_first;
            build_rows <= 8'(luma_clip - luma_first + 1'b1);
            build_first_row <= RowW'(luma_first + RowIndexW'(LumaTop) - mb_top);
          end
        end
        BUILD_OPERANDS: build <= BUILD_PARTIAL;
        BUILD_PARTIAL: build <= BUILD_PAIRS;
        BUILD_PAIRS: build <= BUILD_PRODUCT;
        BUILD_PRODUCT: build <= BUILD_SUM;
        BUILD_SUM: build <= BUILD_REQUEST;
        BUILD_REQUEST: begin
          if (request_done) begin
            if (!build_chroma) begin
              build <= BUILD_OPERANDS;
              build_chroma <= 1'b1;
              build_row_index <= (RowIndexW'(mb_rows) << 4) + chroma_first;
              build_rows <= 8'(chroma_clip - chroma_first + 1'b1);
              build_first_row <= RowW'(chroma_first + RowIndexW'(ChromaTop) - (mb_top >> 1));
            end else begin
              build <= BUILD_IDLE;
              fill_seq <= fill_seq + SeqW'(group_cols);
              if (row_wraps) begin
                fill_x <= '0;
                fill_y <= fill_y + 1'b1;
              end else begin
                fill_x <= fill_x + MbXW'(group_cols);
              end
            end
          end
        end
        default: build <= BUILD_IDLE;
      endcase
    end
  end

  // Columns left in the MB row are kept beside fill_x, to take the subtract off
  // the group start. They are loaded while the run flushes, which lasts at
  // least one cycle after every start. Their value after the group, and
  // whether the group ends the MB row, are registered while the group is
  // built, so the read handshake that ends it only selects them.
  always_ff @(posedge clk) begin
    row_wraps  <= (cols_left <= MbXW'(group_cols));
    cols_after <= (cols_left <= MbXW'(group_cols)) ? mb_cols : cols_left - MbXW'(group_cols);
  end

  always_ff @(posedge clk) begin
    if (!running) begin
      cols_left <= mb_cols - fill_x;
    end else if ((build == BUILD_REQUEST) && request_done && build_chroma) begin
      cols_left <= cols_after;
    end
  end

  // address multiply, six 2-bit parts of the row index summed in pairs and
  // then whole, to fit the cycle
  always_ff @(posedge clk) begin
    if (build == BUILD_OPERANDS) begin
      mul_row <= build_row_index;
      mul_stride <= stride;
    end
    if (build == BUILD_PARTIAL) begin
      for (int part = 0; part < Parts; part++) begin
        partial[part] <= PartialW'(mul_row[part*PartW+:PartW]) * PartialW'(mul_stride);
      end
    end
    if (build == BUILD_PAIRS) begin
      for (int index = 0; index < Parts / 2; index++) begin
        pair[index] <= PairW'(partial[2*index]) + (PairW'(partial[2*index+1]) << PartW);
      end
    end
    if (build == BUILD_PRODUCT) begin
      product <= ProductW'(pair[0]) + (ProductW'(pair[1]) << (2 * PartW)) +
          (ProductW'(pair[2]) << (4 * PartW));
    end
    if (build == BUILD_SUM) begin
      request.addr <= ref_base + AddrW'(product) + (AddrW'(fill_x) << 4);
      request.stride <= stride;
      request.row_beats <= 5'(group_cols);
      request.rows <= build_rows;
      request.tag <= {build_chroma, 3'b000, fill_seq[SlotW-1:0]};
    end
  end

  assign rd.req_valid = rst_n && ((running && (build == BUILD_REQUEST)) || hold_request);
  assign rd.req = request;

  // outstanding requests in order
  gv_refwin_desc_t desc_in;
  gv_refwin_desc_t desc_head;
  logic desc_valid;
  logic beat;
  logic beat_last;

  assign desc_in.chroma = build_chroma;
  assign desc_in.slot = fill_seq[SlotW-1:0];
  assign desc_in.cols = group_cols;
  assign desc_in.first_row = build_first_row;
  assign beat = running && !start && rd.data_valid && desc_valid;
  assign beat_last = beat && rd.data_last;

  gv_fifo #(
      .Width($bits(gv_refwin_desc_t)),
      .Depth(DescDepth)
  ) u_desc (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (start),
      .in_valid (request_done),
      // room is checked on the count before a group starts
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (desc_in),
      .out_valid(desc_valid),
      .out_ready(beat_last),
      .out_data (desc_head),
      .count    (desc_count)
  );

  // beat placement
  logic [2:0] beat_col;
  logic [RowW-1:0] beat_row;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      beat_col <= '0;
      beat_row <= '0;
    end else if (beat) begin
      if (rd.data_last) begin
        beat_col <= '0;
        beat_row <= '0;
      end else if (beat_col + 1'b1 == desc_head.cols) begin
        beat_col <= '0;
        beat_row <= beat_row + 1'b1;
      end else begin
        beat_col <= beat_col + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      luma_wr_en   <= 1'b0;
      chroma_wr_en <= 1'b0;
    end else begin
      luma_wr_en   <= beat && !desc_head.chroma;
      chroma_wr_en <= beat && desc_head.chroma;
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      wr_slot <= desc_head.slot + SlotW'(beat_col);
      wr_row  <= desc_head.first_row + beat_row;
      wr_data <= rd.data;
    end
  end

  // slot tags, resident once the column's chroma request has ended
  logic [NumSlots-1:0] slot_issue;
  logic [NumSlots-1:0] slot_done;
  logic [SlotW-1:0] beat_slot;

  assign beat_slot = desc_head.slot + SlotW'(beat_col);

  always_comb begin
    slot_issue = '0;
    slot_done  = '0;
    for (int col = 0; col < GroupCols; col++) begin
      if (request_done && !build_chroma && (3'(col) < group_cols)) begin
        slot_issue[fill_seq[SlotW-1:0]+SlotW'(col)] = 1'b1;
      end
      if (beat_last && desc_head.chroma && (3'(col) < desc_head.cols)) begin
        slot_done[desc_head.slot+SlotW'(col)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      tags <= '0;
      filled_seq <= '0;
    end else begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (slot_issue[slot]) begin
          tags[slot].valid <= 1'b0;
          tags[slot].bad   <= 1'b0;
          tags[slot].mb_y  <= MbYW'(fill_y);
          tags[slot].mb_x  <= fill_x + MbXW'(SlotW'(SlotW'(slot) - fill_seq[SlotW-1:0]));
        end else begin
          if (slot_done[slot]) begin
            tags[slot].valid <= 1'b1;
          end
          if (beat && rd.data_bad && beat_slot == SlotW'(slot)) begin
            tags[slot].bad <= 1'b1;
          end
        end
      end
      if (beat_last && desc_head.chroma) begin
        filled_seq <= filled_seq + SeqW'(desc_head.cols);
      end
    end
  end

endmodule
