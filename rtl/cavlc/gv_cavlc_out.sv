module gv_cavlc_out
  import gv_pkg::*;
  import gv_cavlc_pkg::*;
#(
    parameter int unsigned ChunkDepth = 512,
    parameter int unsigned DescDepth  = 4
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          code_valid,
    output logic          code_ready,
    input  code_t         code,
           gv_bits_if.src bits_out
);

  localparam int unsigned ChunkAddrW = $clog2(ChunkDepth);
  localparam int unsigned ChunkCountW = ChunkAddrW + 1;
  localparam int unsigned SlotDepth = 4;
  localparam int unsigned SlotCountW = $clog2(SlotDepth + 1);
  localparam int unsigned WindowW = 2 * CodeW;

  typedef struct packed {
    logic             align;
    logic [LenW-1:0]  len;
    logic [CodeW-1:0] bits;
  } chunk_t;

  typedef struct packed {
    mb_desc_t               desc;
    logic [MbBitsW-1:0]     mb_bits;
    logic [ChunkCountW-1:0] chunks;
  } mb_entry_t;

  typedef struct packed {
    chunk_t chunk;
    logic   last;
  } slot_t;

  // packing
  logic [CodeW-1:0] acc;
  logic [LenW-1:0] fill;
  logic align_pending;
  logic [LenW-1:0] room;
  logic fill_empty;
  logic [MbBitsW-1:0] bit_count;
  logic [ChunkAddrW-1:0] mb_first;
  logic [ChunkAddrW-1:0] mb_chunks;
  logic [ChunkAddrW-1:0] wr_ptr;
  logic [ChunkAddrW-1:0] wr_ptr_inc;
  logic [ChunkCountW-1:0] occupancy;
  logic [ChunkCountW-1:0] occupancy_next;
  logic chunk_we_q;
  logic issue_read_q;
  logic space;
  logic [LenW:0] total;
  logic [WindowW-1:0] window;
  logic [CodeW-1:0] code_left;
  logic flush_partial;
  logic write_full;
  logic consume;
  logic chunk_we;
  chunk_t chunk_wdata;
  chunk_t partial_chunk;
  logic desc_push;
  logic chunk_write;
  logic [ChunkAddrW-1:0] chunk_write_addr;
  chunk_t chunk_write_data;
  logic desc_write;
  mb_entry_t desc_write_data;
  logic [$clog2(DescDepth+1)-1:0] desc_count;
  mb_entry_t desc_in;

  // draining
  logic desc_valid;
  mb_entry_t desc_head;
  logic desc_pop;
  logic [ChunkAddrW-1:0] rd_ptr;
  logic rd_started;
  logic [ChunkCountW-1:0] rd_left;
  logic [ChunkCountW-1:0] left_now;
  logic slot_credit;
  logic issue_read;
  logic issue_empty;
  logic tag_valid;
  logic tag_last;
  logic tag_empty;
  chunk_t chunk_rdata;
  slot_t slot_in;
  logic slot_valid;
  slot_t slot_head;
  logic [SlotCountW-1:0] slot_count;
  logic accept;

  assign total = {1'b0, fill} + {1'b0, code.len};

  // The code is left-aligned first, so that both shifts into the window are
  // selected from registers and the sum above only steers the write.
  always_comb begin
    code_left = code.bits;
    for (int stage = 0; stage < LenW - 1; stage++) begin
      if (code.pad[stage]) begin
        code_left = code_left << (1 << stage);
      end
    end
    if (code.pad[LenW-1]) begin
      code_left = '0;
    end
  end

  always_comb begin
    window = {code_left, {CodeW{1'b0}}};
    for (int stage = 0; stage < LenW; stage++) begin
      if (fill[stage]) begin
        window = window >> (1 << stage);
      end
    end
    window = window | {acc, {CodeW{1'b0}}};
  end

  assign partial_chunk.align = align_pending;
  assign partial_chunk.len = fill;
  assign partial_chunk.bits = acc >> (LenW'(CodeW) - fill);

  // an aligned code and the MB end both close the partial chunk first; room
  // and fill_empty are kept as registers so that the write and the ready are
  // decided by one comparison
  assign flush_partial = code_valid && (code.align || code.mb_end) && !fill_empty && space;
  assign write_full = code_valid && !code.mb_end && !(code.align && !fill_empty)
      && (code.len >= room) && space;

  always_comb begin
    consume = 1'b0;
    if (code_valid) begin
      if (code.mb_end) begin
        consume = (int'(desc_count) + int'(desc_write) < DescDepth) && (fill_empty || space);
      end else if (code.align && !fill_empty) begin
        consume = 1'b0;
      end else begin
        consume = space;
      end
    end
  end

  assign code_ready = consume;
  assign chunk_we   = flush_partial || write_full;

  always_comb begin
    if (flush_partial) begin
      chunk_wdata = partial_chunk;
    end else begin
      chunk_wdata.align = align_pending || code.align;
      chunk_wdata.len   = LenW'(CodeW);
      chunk_wdata.bits  = window[WindowW-1:CodeW];
    end
  end

  assign desc_push = code_valid && code.mb_end && consume;
  assign desc_in.desc = code.desc;
  assign desc_in.mb_bits = bit_count;
  assign mb_chunks = wr_ptr - mb_first;
  assign desc_in.chunks = {1'b0, mb_chunks} + ChunkCountW'(!fill_empty);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc <= '0;
      fill <= '0;
      room <= LenW'(CodeW);
      align_pending <= 1'b0;
      bit_count <= '0;
      mb_first <= '0;
      wr_ptr <= '0;
      wr_ptr_inc <= ChunkAddrW'(1);
    end else begin
      // the next pointer is kept in a register of its own, so that the late
      // write decision only selects it and no increment follows it
      if (chunk_we) begin
        wr_ptr <= wr_ptr_inc;
        wr_ptr_inc <= wr_ptr_inc + 1'b1;
      end
      if (desc_push) begin
        mb_first <= chunk_we ? wr_ptr_inc : wr_ptr;
      end
      if (desc_push) begin
        acc <= '0;
        fill <= '0;
        room <= LenW'(CodeW);
        align_pending <= 1'b0;
        bit_count <= '0;
      end else if (flush_partial) begin
        acc <= '0;
        fill <= '0;
        room <= LenW'(CodeW);
        align_pending <= 1'b0;
      end else if (consume) begin
        bit_count <= bit_count + MbBitsW'(code.len);
        if (write_full) begin
          acc <= window[CodeW-1:0];
          fill <= LenW'(total - (LenW + 1)'(CodeW));
          room <= LenW'((LenW + 1)'(WindowW) - total);
          align_pending <= 1'b0;
        end else begin
          acc <= window[WindowW-1:CodeW];
          fill <= LenW'(total);
          room <= LenW'((LenW + 1)'(CodeW) - total);
          align_pending <= align_pending || code.align;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_empty <= 1'b1;
    end else if (desc_push || flush_partial) begin
      fill_empty <= 1'b1;
    end else if (consume) begin
      fill_empty <= write_full ? (total == (LenW + 1)'(CodeW)) : (total == '0);
    end
  end

  // The chunk and the MB's descriptor are written a cycle late, to keep the
  // window shift off the RAM pins. The descriptor follows its last chunk, so
  // no chunk is read before it has been written.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_write <= 1'b0;
      desc_write  <= 1'b0;
    end else begin
      chunk_write <= chunk_we;
      desc_write  <= desc_push;
    end
  end

  always_ff @(posedge clk) begin
    if (chunk_we) begin
      chunk_write_addr <= wr_ptr;
      chunk_write_data <= chunk_wdata;
    end
    if (desc_push) begin
      desc_write_data <= desc_in;
    end
  end

  gv_ram_1r1w #(
      .Width($bits(chunk_t)),
      .Depth(ChunkDepth)
  ) u_chunks (
      .clk  (clk),
      .we   (chunk_write),
      .waddr(chunk_write_addr),
      .wdata(chunk_write_data),
      .re   (issue_read),
      .raddr(rd_ptr),
      .rdata(chunk_rdata)
  );

  // The count takes the writes and reads of the previous cycle, to keep the
  // packer's write decision off its adder, and the room flag keeps one chunk
  // spare for the write still on its way in. The flag is registered beside
  // the count, because the ready of every stage above follows it.
  always_comb begin
    case ({
      chunk_we_q, issue_read_q
    })
      2'b10:   occupancy_next = occupancy + 1'b1;
      2'b01:   occupancy_next = occupancy - 1'b1;
      default: occupancy_next = occupancy;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_we_q   <= 1'b0;
      issue_read_q <= 1'b0;
      occupancy    <= '0;
      space        <= 1'b1;
    end else begin
      chunk_we_q   <= chunk_we;
      issue_read_q <= issue_read;
      occupancy    <= occupancy_next;
      space        <= (occupancy_next < ChunkCountW'(ChunkDepth - 1));
    end
  end

  // The packer checks the count, which keeps the reset term of the queue's ready
  // off the emitter. The chunk slots are covered by the read credit.
  /* verilator lint_off PINCONNECTEMPTY */
  gv_fifo #(
      .Width($bits(mb_entry_t)),
      .Depth(DescDepth)
  ) u_descs (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (desc_write),
      .in_ready (),
      .in_data  (desc_write_data),
      .out_valid(desc_valid),
      .out_ready(desc_pop),
      .out_data (desc_head),
      .count    (desc_count)
  );

  // chunk reads, one MB at a time
  assign left_now = rd_started ? rd_left : desc_head.chunks;
  assign slot_credit = (32'(slot_count) + 32'(tag_valid)) < SlotDepth;
  assign issue_read = desc_valid && (left_now != '0) && slot_credit;
  assign issue_empty = desc_valid && !rd_started && (desc_head.chunks == '0) && slot_credit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      rd_started <= 1'b0;
      rd_left <= '0;
      tag_valid <= 1'b0;
      tag_last <= 1'b0;
      tag_empty <= 1'b0;
    end else begin
      tag_valid <= issue_read || issue_empty;
      tag_last  <= issue_empty || (left_now == ChunkCountW'(1));
      tag_empty <= issue_empty;
      if (issue_read) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      if (desc_pop) begin
        rd_started <= 1'b0;
      end else if (issue_read || issue_empty) begin
        rd_started <= 1'b1;
        rd_left <= left_now - ChunkCountW'(issue_read);
      end
    end
  end

  always_comb begin
    slot_in.last = tag_last;
    if (tag_empty) begin
      slot_in.chunk = '0;
    end else begin
      slot_in.chunk = chunk_rdata;
    end
  end

  gv_fifo #(
      .Width($bits(slot_t)),
      .Depth(SlotDepth)
  ) u_slots (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (tag_valid),
      .in_ready (),
      .in_data  (slot_in),
      .out_valid(slot_valid),
      .out_ready(bits_out.ready),
      .out_data (slot_head),
      .count    (slot_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign accept = slot_valid && bits_out.ready;
  assign desc_pop = accept && slot_head.last;

  assign bits_out.valid = rst_n && slot_valid;
  assign bits_out.bits = slot_head.chunk.bits;
  assign bits_out.len = slot_head.chunk.len;
  assign bits_out.align = slot_head.chunk.align;
  assign bits_out.mb_last = slot_head.last;
  assign bits_out.rec = desc_head.desc.rec;
  assign bits_out.mb_kind = desc_head.desc.kind;
  assign bits_out.mb_bits = desc_head.mb_bits;
  assign bits_out.tc = desc_head.desc.tc;
  assign bits_out.i4_bottom = desc_head.desc.i4_bottom;

endmodule
