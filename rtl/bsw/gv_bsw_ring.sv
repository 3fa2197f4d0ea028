module gv_bsw_ring
  import gv_pkg::*;
#(
    parameter int unsigned Bursts = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start,
    input  logic           [     31:0] start_ptr,
    input  logic           [AddrW-1:0] ring_base,
    input  logic           [AddrW-1:0] ring_size,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic           [      7:0] in_byte,
    input  logic                       flush,
    output logic                       flushed,
    output logic           [     31:0] write_ptr,
    output logic                       fatal,
    output logic                       idle,
           gv_wr_if.client             wr
);

  localparam int unsigned IdxW = $clog2(Bursts);
  localparam int unsigned SlotW = IdxW + 1;
  localparam int unsigned BeatIdxW = 4;
  localparam int unsigned BeatsW = 5;
  localparam int unsigned BeatW = AxiDataW + AxiStrbW;
  localparam int unsigned RamDepth = Bursts * MaxWriteBurstBeats;
  localparam int unsigned OffsetW = 31;
  localparam int unsigned PageW = 12;
  localparam int unsigned HalfW = AddrW / 2;

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_REQ,
    ISSUE_DATA
  } issue_state_e;

  typedef enum logic [1:0] {
    FLUSH_NONE,
    FLUSH_BEAT,
    FLUSH_WAIT,
    FLUSH_DONE
  } flush_state_e;

  // byte position in the ring
  logic [OffsetW-1:0] offset;
  logic wrap;
  logic [OffsetW-1:0] last_offset;
  logic [AddrW-1:0] beat_addr;
  logic [AddrW-1:0] start_offset;
  logic [HalfW:0] start_low;
  logic [AddrW-HalfW-1:0] start_high;
  logic [AddrW-1:0] start_addr;

  // beat being assembled
  logic [AxiStrbW-1:0][7:0] beat_data;
  logic [AxiStrbW-1:0] beat_strb;

  // burst descriptors, each owning 16 beats of the beat memory
  logic [Bursts-1:0][AddrW-1:0] desc_addr;
  logic [Bursts-1:0][BeatsW-1:0] desc_beats;
  logic [Bursts-1:0] desc_done;
  logic [Bursts-1:0] desc_failed;
  logic [SlotW-1:0] head;
  logic [SlotW-1:0] fill;
  logic [SlotW-1:0] issue;
  logic open;

  issue_state_e issue_state;
  flush_state_e flush_state;
  logic rewind;
  logic [BeatsW-1:0] read_count;
  logic read_pending;
  logic read_last;
  logic [BeatW-1:0] read_word;

  logic byte_fire;
  logic beat_end;
  logic push_ok;
  logic push_beat;
  logic [AxiStrbW-1:0][7:0] push_data;
  logic [AxiStrbW-1:0] push_strb;
  logic [BeatsW-1:0] push_index;
  logic [AddrW-1:0] next_beat_addr;
  logic push_close;
  logic [IdxW-1:0] fill_slot;
  logic [IdxW-1:0] issue_slot;
  logic [IdxW-1:0] head_slot;

  logic ram_read;
  logic [1:0] wfifo_count;
  logic wfifo_in_ready;
  logic [BeatW:0] wfifo_out;
  logic outstanding_push;
  logic outstanding_valid;
  logic [IdxW-1:0] outstanding_slot;
  logic [IdxW:0] outstanding_count;
  logic outstanding_ready;

  assign fill_slot = fill[IdxW-1:0];
  assign issue_slot = issue[IdxW-1:0];
  assign head_slot = head[IdxW-1:0];

  // beat assembly
  assign beat_end = (offset[3:0] == 4'hf);
  assign push_ok = open || ((fill - head) != SlotW'(Bursts));
  assign in_ready = fatal || (flush_state == FLUSH_NONE && (!beat_end || push_ok));
  assign byte_fire = in_valid && in_ready && !fatal;
  assign push_beat = (byte_fire && beat_end) ||
      (flush_state == FLUSH_BEAT && beat_strb != '0 && push_ok);

  always_comb begin
    push_data = beat_data;
    push_strb = beat_strb;
    if (byte_fire) begin
      push_data[offset[3:0]] = in_byte;
      push_strb[offset[3:0]] = 1'b1;
    end
  end

  // The start address is summed over two cycles, low half first, because the
  // ring base has a high fan-out. Both inputs hold still for two cycles before
  // the start pulse, which comes in the third cycle of the picture setup.
  assign start_offset = AddrW'({start_ptr[OffsetW-1:4], 4'h0});

  always_ff @(posedge clk) begin
    start_low  <= {1'b0, ring_base[HalfW-1:0]} + {1'b0, start_offset[HalfW-1:0]};
    start_high <= ring_base[AddrW-1:HalfW] + start_offset[AddrW-1:HalfW];
    start_addr <= {start_high + (AddrW - HalfW)'(start_low[HalfW]), start_low[HalfW-1:0]};
  end

  assign next_beat_addr = (offset == last_offset) ? ring_base : beat_addr + AddrW'(AxiStrbW);
  assign push_index = open ? desc_beats[fill_slot] : '0;
  assign push_close = (flush_state == FLUSH_BEAT) || (push_index == BeatsW'(MaxWriteBurstBeats - 1)) ||
      (next_beat_addr[PageW-1:0] == '0) || (offset == last_offset);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset <= '0;
      wrap <= 1'b0;
      last_offset <= '0;
      beat_addr <= '0;
      beat_data <= '0;
      beat_strb <= '0;
    end else if (start) begin
      offset <= start_ptr[OffsetW-1:0];
      wrap <= start_ptr[31];
      last_offset <= OffsetW'(ring_size - 1'b1);
      beat_addr <= start_addr;
      beat_strb <= '0;
    end else begin
      if (byte_fire) begin
        beat_data <= push_data;
        beat_strb <= push_strb;
        if (offset == last_offset) begin
          offset <= '0;
          wrap   <= !wrap;
        end else begin
          offset <= offset + 1'b1;
        end
      end
      if (push_beat) begin
        beat_strb <= '0;
        if (flush_state != FLUSH_BEAT) begin
          beat_addr <= next_beat_addr;
        end
      end
    end
  end

  // descriptors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_addr <= '0;
      desc_beats <= '0;
      desc_done <= '0;
      desc_failed <= '0;
      head <= '0;
      fill <= '0;
      open <= 1'b0;
    end else if (start) begin
      head <= '0;
      fill <= '0;
      open <= 1'b0;
      desc_done <= '0;
      desc_failed <= '0;
    end else begin
      if (push_beat) begin
        if (!open) begin
          desc_addr[fill_slot]   <= beat_addr;
          desc_done[fill_slot]   <= 1'b0;
          desc_failed[fill_slot] <= 1'b0;
        end
        desc_beats[fill_slot] <= push_index + 1'b1;
        open <= !push_close;
        if (push_close) begin
          fill <= fill + 1'b1;
        end
      end else if (flush_state == FLUSH_BEAT && beat_strb == '0 && open) begin
        open <= 1'b0;
        fill <= fill + 1'b1;
      end

      if (wr.bvalid && outstanding_valid) begin
        if (!wr.berr) begin
          desc_done[outstanding_slot] <= 1'b1;
        end else begin
          desc_failed[outstanding_slot] <= 1'b1;
        end
      end

      if (head != fill && desc_done[head_slot]) begin
        head <= head + 1'b1;
      end
    end
  end

  gv_ram_1r1w #(
      .Width(BeatW),
      .Depth(RamDepth)
  ) u_beats (
      .clk  (clk),
      .we   (push_beat),
      .waddr({fill_slot, push_index[BeatIdxW-1:0]}),
      .wdata({push_strb, push_data}),
      .re   (ram_read),
      .raddr({issue_slot, read_count[BeatIdxW-1:0]}),
      .rdata(read_word)
  );

  // issue, retry and response tracking
  assign ram_read = (issue_state == ISSUE_DATA) && (read_count != desc_beats[issue_slot]) &&
      ((32'(wfifo_count) + 32'(read_pending)) < 2);
  assign outstanding_push = wr.req_valid && wr.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_state <= ISSUE_IDLE;
      issue <= '0;
      rewind <= 1'b0;
      fatal <= 1'b0;
      read_count <= '0;
      read_pending <= 1'b0;
      read_last <= 1'b0;
    end else begin
      read_pending <= ram_read;
      read_last <= ram_read && (read_count + 1'b1 == desc_beats[issue_slot]);
      if (ram_read) begin
        read_count <= read_count + 1'b1;
      end

      if (start) begin
        issue  <= '0;
        rewind <= 1'b0;
        fatal  <= 1'b0;
      end else begin
        if (wr.bvalid && outstanding_valid && wr.berr) begin
          if (desc_failed[outstanding_slot]) begin
            fatal <= 1'b1;
          end else begin
            rewind <= 1'b1;
          end
        end

        case (issue_state)
          ISSUE_IDLE: begin
            if (rewind) begin
              if (outstanding_count == '0 && !(wr.bvalid && outstanding_valid && wr.berr)) begin
                issue  <= head;
                rewind <= 1'b0;
              end
            end else if (!fatal && issue != fill) begin
              if (desc_done[issue_slot]) begin
                issue <= issue + 1'b1;
              end else begin
                issue_state <= ISSUE_REQ;
              end
            end
          end
          ISSUE_REQ: begin
            if (wr.req_ready) begin
              issue_state <= ISSUE_DATA;
              read_count  <= '0;
            end
          end
          default: begin
            if (wr.wvalid && wr.wready && wr.wlast) begin
              issue_state <= ISSUE_IDLE;
              issue <= issue + 1'b1;
            end
          end
        endcase
      end
    end
  end

  assign wr.req_valid = (issue_state == ISSUE_REQ);
  assign wr.req.addr  = desc_addr[issue_slot];
  assign wr.req.beats = desc_beats[issue_slot];

  gv_fifo #(
      .Width(BeatW + 1),
      .Depth(2)
  ) u_wfifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (read_pending),
      .in_ready (wfifo_in_ready),
      .in_data  ({read_last, read_word}),
      .out_valid(wr.wvalid),
      .out_ready(wr.wready),
      .out_data (wfifo_out),
      .count    (wfifo_count)
  );

  assign wr.wlast = wfifo_out[BeatW];
  assign wr.wstrb = wfifo_out[BeatW-1-:AxiStrbW];
  assign wr.wdata = wfifo_out[AxiDataW-1:0];

  gv_fifo #(
      .Width(IdxW),
      .Depth(Bursts)
  ) u_outstanding (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (outstanding_push),
      .in_ready (outstanding_ready),
      .in_data  (issue_slot),
      .out_valid(outstanding_valid),
      .out_ready(wr.bvalid),
      .out_data (outstanding_slot),
      .count    (outstanding_count)
  );

  // picture flush: the partial beat goes out, then every burst must retire
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      flush_state <= FLUSH_NONE;
    end else begin
      case (flush_state)
        FLUSH_NONE: begin
          if (flush) begin
            flush_state <= FLUSH_BEAT;
          end
        end
        FLUSH_BEAT: begin
          if (beat_strb == '0 || push_ok) begin
            flush_state <= FLUSH_WAIT;
          end
        end
        FLUSH_WAIT: begin
          if (fatal ? (outstanding_count == '0 && issue_state == ISSUE_IDLE) :
              (head == fill && !open)) begin
            flush_state <= FLUSH_DONE;
          end
        end
        default: flush_state <= FLUSH_DONE;
      endcase
    end
  end

  // both FIFOs are sized so that they never refuse an entry
  logic unused_ready;
  assign unused_ready = wfifo_in_ready & outstanding_ready;

  assign idle = (outstanding_count == '0);
  assign flushed = (flush_state == FLUSH_DONE);
  assign write_ptr = {wrap, offset};

endmodule
