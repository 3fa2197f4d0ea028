module gv_recq_copy
  import gv_pkg::*;
  import gv_buf_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            start,
    input  logic           [        MbXW-1:0]               first_x,
    input  logic           [        MbYW-1:0]               first_y,
    input  logic           [        MbXW-1:0]               mb_cols,
    input  logic           [     MbRowsW-1:0]               mb_rows,
    input  logic           [       AddrW-1:0]               ref_base,
    input  logic           [     StrideW-1:0]               stride,
    input  logic                                            take,
    output logic                                            filled,
    output logic                                            read_slot,
    output logic                                            wr_en,
    output logic                                            wr_slot,
    output logic           [RecBlockRowW-1:0]               wr_block_row,
    output logic           [    RecBanks-1:0][AxiDataW-1:0] wr_data,
    output logic                                            busy,
    output logic                                            owned,
           gv_rd_if.dma                                     win_rd,
           gv_rd_if.client                                  ref_rd
);

  typedef enum logic [1:0] {
    PORT_PASS,
    PORT_WAIT,
    PORT_COPY
  } port_state_e;

  localparam int unsigned CopyPtrW = $clog2(CopySlots) + 1;
  localparam int unsigned MultW = MbRowsW + 1;
  localparam int unsigned SetupW = $clog2(MultW + 2);
  localparam int unsigned OutstandingW = $clog2(2 * CopySlots + 1);
  localparam int unsigned LineW = 32;
  localparam int unsigned Lines = 4;
  localparam logic [7:0] LumaRows = 8'd16;
  localparam logic [7:0] ChromaRows = 8'd8;

  port_state_e state;
  logic waiting;

  // window reads taken by the read DMA whose last beat has not come back
  logic [WindowReadsW-1:0] window_reads;
  logic window_accept;
  logic window_last;
  logic window_offered;
  logic window_pass;

  // copy slots, oldest first: taken by the filter < written < requested
  logic [CopyPtrW-1:0] issue_ptr;
  logic [CopyPtrW-1:0] done_ptr;
  logic [CopyPtrW-1:0] take_ptr;
  logic slot_free;

  // position and addresses of the next MB to request
  logic [MbXW-1:0] copy_x;
  logic [MbYW-1:0] copy_y;
  logic [AddrW-1:0] luma_row;
  logic [AddrW-1:0] chroma_row;
  logic [AddrW-1:0] luma_addr;
  logic [AddrW-1:0] chroma_addr;
  logic [AddrW-1:0] luma_row_next;
  logic [AddrW-1:0] chroma_row_next;
  logic at_row_end;
  logic at_last;

  // first row address, by shift and add
  logic [AddrW-1:0] luma_step;
  logic [AddrW-1:0] chroma_step;
  logic [MultW-1:0] luma_mult;
  logic [MultW-1:0] chroma_mult;
  logic [SetupW-1:0] setup_count;
  logic addr_ready;

  logic req_valid;
  logic req_chroma;
  gv_rd_req_t req;
  gv_copy_tag_t req_tag;
  logic req_accept;
  logic issue_done;
  logic [OutstandingW-1:0] outstanding;

  logic beat;
  logic beat_end;
  gv_copy_tag_t beat_tag;
  logic [3:0] beat_row;
  logic [RecBanks-1:0][LineW-1:0] beat_lines;
  logic [RecBanks-1:0][Lines-1:0][LineW-1:0] block_lines;
  logic slot_done;

  // port ownership
  assign owned   = rst_n && (state == PORT_COPY);
  assign waiting = (state == PORT_WAIT);

  // The copy takes the port once no window request waits at the read DMA and
  // every window read has returned its last beat, so the DMA holds nothing of
  // the window's and no flush is needed.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PORT_PASS;
    end else begin
      case (state)
        PORT_PASS: begin
          if (start) begin
            state <= PORT_WAIT;
          end
        end

        PORT_WAIT: begin
          if (!window_offered && (window_reads == '0)) begin
            state <= PORT_COPY;
          end
        end

        PORT_COPY: begin
          if (issue_done && (outstanding == '0)) begin
            state <= PORT_PASS;
          end
        end

        default: state <= PORT_PASS;
      endcase
    end
  end

  assign busy = (state != PORT_PASS) || wr_en;

  // A window request that the DMA has seen stays offered until it is taken,
  // because the DMA takes no withdrawn request. While the copy waits, a new
  // one is held back, so the window reads drain.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_offered <= 1'b0;
    end else begin
      window_offered <= window_pass && win_rd.req_valid && !ref_rd.req_ready;
    end
  end

  assign window_pass   = (state == PORT_PASS) || (waiting && window_offered);
  assign window_accept = window_pass && win_rd.req_valid && ref_rd.req_ready;
  assign window_last   = win_rd.data_valid && ref_rd.data_last;

  // a finished window flush leaves nothing of the window's in the DMA
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_reads <= '0;
    end else if (win_rd.flush_done) begin
      window_reads <= '0;
    end else begin
      case ({
        window_accept, window_last
      })
        2'b10:   window_reads <= window_reads + 1'b1;
        2'b01:   window_reads <= window_reads - 1'b1;
        default: window_reads <= window_reads;
      endcase
    end
  end

  // the window sees nothing of the port while the copy owns it
  assign ref_rd.req_valid = owned ? req_valid : (window_pass && win_rd.req_valid);
  assign ref_rd.req = owned ? req : win_rd.req;
  assign ref_rd.flush = !owned && win_rd.flush;
  assign win_rd.req_ready = window_pass && ref_rd.req_ready;
  assign win_rd.data_valid = !owned && ref_rd.data_valid;
  assign win_rd.flush_done = !owned && ref_rd.flush_done;
  assign win_rd.data = ref_rd.data;
  assign win_rd.data_bad = ref_rd.data_bad;
  assign win_rd.data_last = ref_rd.data_last;
  assign win_rd.data_tag = ref_rd.data_tag;

  // row addresses of the first MB: the luma row is 16 y rows down, and the
  // chroma row 8 (2 mb_rows + y) rows down, past the luma plane
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_count <= SetupW'(MultW + 1);
      addr_ready  <= 1'b0;
    end else if (start) begin
      setup_count <= '0;
      addr_ready  <= 1'b0;
    end else if (setup_count != SetupW'(MultW + 1)) begin
      setup_count <= setup_count + 1'b1;
      addr_ready  <= (setup_count == SetupW'(MultW));
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      luma_row <= ref_base;
      chroma_row <= ref_base;
      luma_step <= AddrW'(stride) << 4;
      chroma_step <= AddrW'(stride) << 3;
      luma_mult <= MultW'(first_y);
      chroma_mult <= {mb_rows, 1'b0} + MultW'(first_y);
      copy_x <= first_x;
      copy_y <= first_y;
    end else if (setup_count < SetupW'(MultW)) begin
      luma_row <= luma_row + (luma_mult[0] ? luma_step : '0);
      chroma_row <= chroma_row + (chroma_mult[0] ? chroma_step : '0);
      luma_step <= luma_step << 1;
      chroma_step <= chroma_step << 1;
      luma_mult <= luma_mult >> 1;
      chroma_mult <= chroma_mult >> 1;
    end else if (setup_count == SetupW'(MultW)) begin
      luma_addr   <= luma_row + (AddrW'(copy_x) << 4);
      chroma_addr <= chroma_row + (AddrW'(copy_x) << 4);
    end else if (req_accept && req_chroma) begin
      if (at_row_end) begin
        copy_x <= '0;
        copy_y <= copy_y + 1'b1;
        luma_row <= luma_row_next;
        chroma_row <= chroma_row_next;
        luma_addr <= luma_row_next;
        chroma_addr <= chroma_row_next;
      end else begin
        copy_x <= copy_x + 1'b1;
        luma_addr <= luma_addr + AddrW'(BeatBytes);
        chroma_addr <= chroma_addr + AddrW'(BeatBytes);
      end
    end
  end

  // The next row and the end tests trail the position by a cycle. An MB
  // advances at most every other cycle, because its luma request comes first.
  always_ff @(posedge clk) begin
    luma_row_next <= luma_row + (AddrW'(stride) << 4);
    chroma_row_next <= chroma_row + (AddrW'(stride) << 3);
    at_row_end <= (copy_x == mb_cols - 1'b1);
    at_last <= (copy_x == mb_cols - 1'b1) && (MbRowsW'(copy_y) == mb_rows - 1'b1);
  end

  // requests, luma then chroma of each MB, while a copy slot is free
  assign slot_free = (CopyPtrW'(issue_ptr - take_ptr) < CopyPtrW'(CopySlots));
  assign req_valid = (state == PORT_COPY) && addr_ready && !issue_done && (req_chroma || slot_free);
  assign req_accept = owned && req_valid && ref_rd.req_ready;

  always_comb begin
    req_tag = '0;
    req_tag.chroma = req_chroma;
    req_tag.slot = issue_ptr[0];
    req = '0;
    req.addr = req_chroma ? chroma_addr : luma_addr;
    req.stride = stride;
    req.row_beats = 5'd1;
    req.rows = req_chroma ? ChromaRows : LumaRows;
    req.tag = req_tag;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_chroma  <= 1'b0;
      issue_done  <= 1'b0;
      issue_ptr   <= '0;
      outstanding <= '0;
    end else begin
      if (start) begin
        req_chroma <= 1'b0;
        issue_done <= 1'b0;
        issue_ptr  <= '0;
      end else if (req_accept) begin
        req_chroma <= !req_chroma;
        if (req_chroma) begin
          issue_ptr  <= issue_ptr + 1'b1;
          issue_done <= at_last;
        end
      end
      case ({
        req_accept, beat_end
      })
        2'b10:   outstanding <= outstanding + 1'b1;
        2'b01:   outstanding <= outstanding - 1'b1;
        default: outstanding <= outstanding;
      endcase
    end
  end

  // beats in request order, four rows gathered per bank word
  assign beat = (state == PORT_COPY) && ref_rd.data_valid;
  assign beat_end = beat && ref_rd.data_last;
  assign beat_tag = gv_copy_tag_t'(ref_rd.data_tag);

  always_comb begin
    for (int bank = 0; bank < RecBanks; bank++) begin
      if (beat_tag.chroma) begin
        // Cb of pairs 0 to 3, Cb of 4 to 7, then Cr likewise
        for (int k = 0; k < 4; k++) begin
          beat_lines[bank][8*k+:8] = ref_rd.data[8*(2*(4*(bank%2)+k)+bank/2)+:8];
        end
      end else begin
        beat_lines[bank] = ref_rd.data[LineW*bank+:LineW];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_row <= '0;
    end else if (beat) begin
      beat_row <= ref_rd.data_last ? '0 : beat_row + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      for (int bank = 0; bank < RecBanks; bank++) begin
        block_lines[bank][beat_row[1:0]] <= beat_lines[bank];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_en <= 1'b0;
      slot_done <= 1'b0;
    end else begin
      wr_en <= beat && (beat_row[1:0] == 2'd3);
      slot_done <= beat_end && beat_tag.chroma;
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      wr_slot <= beat_tag.slot;
      wr_block_row <= beat_tag.chroma ? {2'b10, beat_row[2]} : {1'b0, beat_row[3:2]};
    end
  end

  assign wr_data = block_lines;

  // slots handed to the filter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_ptr <= '0;
      take_ptr <= '0;
    end else if (start) begin
      done_ptr <= '0;
      take_ptr <= '0;
    end else begin
      if (wr_en && slot_done) begin
        done_ptr <= done_ptr + 1'b1;
      end
      if (take) begin
        take_ptr <= take_ptr + 1'b1;
      end
    end
  end

  assign filled = (done_ptr != take_ptr);
  assign read_slot = take_ptr[0];

  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{ref_rd.data_bad, beat_tag.spare};
  // verilator lint_on UNUSEDSIGNAL

endmodule
