module gv_bsw_stage #(
    parameter  int unsigned Depth = 1024,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       in_valid,
    output logic       in_ready,
    input  logic [7:0] in_byte,
    input  logic       discard,
    input  logic       commit,
    input  logic       rollback,
    output logic       out_valid,
    input  logic       out_ready,
    output logic [7:0] out_byte,
    output logic       empty
);

  localparam int unsigned WordBytes = 8;
  localparam int unsigned LaneW = $clog2(WordBytes);
  localparam int unsigned WordAddrW = AddrW - LaneW;
  localparam int unsigned PtrW = AddrW + 1;
  localparam int unsigned SkidDepth = 2;
  localparam int unsigned SkidCountW = $clog2(SkidDepth + 1);

  typedef logic [WordBytes-1:0][7:0] word_t;

  // byte pointers with a wrap bit
  logic [PtrW-1:0] tail;
  logic [PtrW-1:0] mark;
  logic [PtrW-1:0] head;
  logic [PtrW-1:0] tail_next;
  logic [PtrW-1:0] head_next;
  logic full;
  logic write;
  logic read;
  logic read_pending;
  logic [7:0] read_byte;
  logic [SkidCountW-1:0] skid_count;
  logic skid_in_ready;

  // tail word and a copy of the mark word, each valid below its lane
  word_t gather;
  logic [(WordBytes-1)*8-1:0] mark_word;
  logic word_write;
  logic [WordAddrW-1:0] word_write_addr;

  // read side
  logic head_in_mark_word;
  logic word_loaded;
  logic ram_read;
  word_t ram_word;
  logic from_ram;
  logic [LaneW-1:0] read_lane;
  logic [7:0] mark_byte;

  // full is kept as a register because in_ready feeds the packer's pop decision
  assign in_ready = discard || !full;
  assign write = in_valid && !discard && !full;

  // reads stop at the committed mark, and the skid buffer gives them credit
  assign read = (head != mark) && ((32'(skid_count) + 32'(read_pending)) < SkidDepth);

  always_comb begin
    tail_next = tail;
    if (rollback) begin
      tail_next = mark;
    end else if (write) begin
      tail_next = tail + 1'b1;
    end
  end

  assign head_next = read ? head + 1'b1 : head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail <= '0;
      mark <= '0;
      head <= '0;
      full <= 1'b0;
      read_pending <= 1'b0;
    end else begin
      tail <= tail_next;
      if (commit) begin
        mark <= tail;
      end
      head <= head_next;
      full <= ((tail_next - head_next) == PtrW'(Depth));
      read_pending <= read;
    end
  end

  // gather bytes into the tail word
  always_ff @(posedge clk) begin
    if (rollback) begin
      gather[WordBytes-2:0] <= mark_word;
    end else if (write) begin
      gather[tail[LaneW-1:0]] <= in_byte;
    end
    if (commit) begin
      mark_word <= gather[WordBytes-2:0];
    end
  end

  // A filled word is written one cycle later, from the gather register. Its
  // first read follows a commit that moves the mark past it, and that commit
  // samples the tail no earlier than the write cycle, so the read finds it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_write <= 1'b0;
    end else begin
      word_write <= write && (tail[LaneW-1:0] == LaneW'(WordBytes - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      word_write_addr <= tail[AddrW-1:LaneW];
    end
  end

  // Bytes of the mark word may not be in the array yet, so they come from the
  // mark copy. A word below it is read once and held at the array output,
  // which keeps its value while no read is issued.
  assign head_in_mark_word = (head[PtrW-1:LaneW] == mark[PtrW-1:LaneW]);
  assign ram_read = read && !head_in_mark_word && !word_loaded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_loaded <= 1'b0;
    end else if (read && (head[LaneW-1:0] == LaneW'(WordBytes - 1))) begin
      word_loaded <= 1'b0;
    end else if (ram_read) begin
      word_loaded <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      from_ram  <= !head_in_mark_word;
      read_lane <= head[LaneW-1:0];
      mark_byte <= 8'(mark_word >> {head[LaneW-1:0], 3'b000});
    end
  end

  gv_ram_1r1w #(
      .Width(WordBytes * 8),
      .Depth(Depth / WordBytes)
  ) u_ram (
      .clk  (clk),
      .we   (word_write),
      .waddr(word_write_addr),
      .wdata(gather),
      .re   (ram_read),
      .raddr(head[AddrW-1:LaneW]),
      .rdata(ram_word)
  );

  assign read_byte = from_ram ? ram_word[read_lane] : mark_byte;

  gv_fifo #(
      .Width(8),
      .Depth(SkidDepth)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (read_pending),
      .in_ready (skid_in_ready),
      .in_data  (read_byte),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_byte),
      .count    (skid_count)
  );

  // the skid buffer always has room, reads are issued on credit
  logic unused_skid;
  assign unused_skid = skid_in_ready;

  assign empty = (head == tail) && !read_pending && !out_valid;

endmodule
