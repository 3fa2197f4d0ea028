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

  localparam int unsigned PtrW = AddrW + 1;
  localparam int unsigned SkidDepth = 2;
  localparam int unsigned SkidCountW = $clog2(SkidDepth + 1);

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

  gv_ram_1r1w #(
      .Width(8),
      .Depth(Depth)
  ) u_ram (
      .clk  (clk),
      .we   (write),
      .waddr(tail[AddrW-1:0]),
      .wdata(in_byte),
      .re   (read),
      .raddr(head[AddrW-1:0]),
      .rdata(read_byte)
  );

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
