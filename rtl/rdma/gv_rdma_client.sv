module gv_rdma_client
  import gv_pkg::*;
#(
    parameter  int unsigned RequestDepth = 2,
    localparam int unsigned BeatIdxW     = $clog2(MaxReadBurstBeats)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      running,
    input  logic                      req_valid,
    output logic                      req_ready,
    input  gv_rd_req_t                req,
    input  logic                      flush,
    output logic                      burst_valid,
    output logic       [   AddrW-1:0] burst_addr,
    output logic       [BeatIdxW-1:0] burst_beats,
    output logic                      burst_req_last,
    output logic       [  RdTagW-1:0] burst_tag,
    input  logic                      grant,
    output logic                      busy
);

  localparam int unsigned RowBeatsW = $bits(req.row_beats);
  localparam int unsigned RowsW = $bits(req.rows);
  localparam int unsigned QueueCountW = $clog2(RequestDepth + 1);
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned PageShift = 12;
  localparam int unsigned PageBeatW = PageShift - BeatShift;
  localparam int unsigned PageW = AddrW - PageShift;
  localparam int unsigned HalfW = AddrW / 2;

  // An address is kept as a low half, a high half and a carry that the high
  // half has not taken yet, so moving to the next row adds the stride to the
  // low half alone. The stride is no wider than the low half.
  typedef struct packed {
    logic [HalfW-1:0] high;
    logic             carry;
    logic [HalfW-1:0] low;
  } split_addr_t;

  function automatic logic [AddrW-1:0] joined(input split_addr_t value);
    return {value.high + HalfW'(value.carry), value.low};
  endfunction

  function automatic split_addr_t split(input logic [AddrW-1:0] value);
    return '{high: value[AddrW-1:HalfW], carry: 1'b0, low: value[HalfW-1:0]};
  endfunction

  function automatic split_addr_t add_stride(input split_addr_t value,
                                             input logic [StrideW-1:0] stride);
    split_addr_t result;
    result.high = value.high + HalfW'(value.carry);
    {result.carry, result.low} = {1'b0, value.low} + (HalfW + 1)'(stride);
    return result;
  endfunction

  logic queue_ready;
  logic queue_valid;
  logic queue_pop;
  logic load_idle;
  gv_rd_req_t queue_head;
  logic [QueueCountW-1:0] queue_count;

  logic active;
  split_addr_t addr_q;
  split_addr_t row_q;
  logic [AddrW-1:0] addr_full;
  logic [StrideW-1:0] stride_q;
  logic [RowBeatsW-1:0] row_beats_q;
  logic [RowBeatsW-1:0] beats_left_q;
  logic [RowsW-1:0] rows_left_q;
  logic [RdTagW-1:0] tag_q;

  split_addr_t idle_addr;
  split_addr_t idle_row;
  logic [StrideW-1:0] idle_stride;
  logic [RowBeatsW-1:0] idle_row_beats;
  logic [RowBeatsW-1:0] idle_beats_left;
  logic [RowsW-1:0] idle_rows_left;
  logic [RdTagW-1:0] idle_tag;
  split_addr_t granted_addr;
  split_addr_t granted_row;
  logic [StrideW-1:0] granted_stride;
  logic [RowBeatsW-1:0] granted_row_beats;
  logic [RowBeatsW-1:0] granted_beats_left;
  logic [RowsW-1:0] granted_rows_left;
  logic [RdTagW-1:0] granted_tag;

  logic [PageBeatW-1:0] page_beat;
  logic [PageBeatW:0] page_beat_sum;
  logic [PageW-1:0] next_page;
  logic [AddrW-1:0] burst_next_addr;
  logic near_page_end;
  logic [2:0] beats;
  logic row_done;
  logic request_done;

  // request queue, cleared by flush
  gv_fifo #(
      .Width($bits(gv_rd_req_t)),
      .Depth(RequestDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .in_valid (req_valid && running),
      .in_ready (queue_ready),
      .in_data  (req),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_head),
      .count    (queue_count)
  );

  assign req_ready = queue_ready && running;

  // next burst of the active request
  assign addr_full = joined(addr_q);
  assign page_beat = addr_q.low[BeatShift+:PageBeatW];
  assign near_page_end = (&page_beat[PageBeatW-1:2]) && (page_beat[1:0] != 2'd0);

  always_comb begin
    beats = 3'(MaxReadBurstBeats);
    if (beats_left_q < RowBeatsW'(MaxReadBurstBeats)) begin
      beats = beats_left_q[2:0];
    end
    if (near_page_end && (3'd4 - {1'b0, page_beat[1:0]}) < beats) begin
      beats = 3'd4 - {1'b0, page_beat[1:0]};
    end
  end

  // A burst ends at the latest on the 4 KB boundary, so the page number above it
  // grows by one at most. Its increment is formed apart from the beat count.
  assign page_beat_sum = {1'b0, page_beat} + (PageBeatW + 1)'(beats);
  assign next_page = addr_full[AddrW-1:PageShift] + PageW'(1);
  assign burst_next_addr = {
    page_beat_sum[PageBeatW] ? next_page : addr_full[AddrW-1:PageShift],
    page_beat_sum[PageBeatW-1:0],
    addr_q.low[BeatShift-1:0]
  };

  assign row_done = (RowBeatsW'(beats) == beats_left_q);
  assign request_done = row_done && (rows_left_q == RowsW'(1));

  assign burst_valid = active && !flush;
  assign burst_addr = addr_full;
  assign burst_beats = BeatIdxW'(beats - 3'd1);
  assign burst_req_last = request_done;
  assign burst_tag = tag_q;

  // the grant is the latest input, so it selects last
  assign load_idle = queue_valid && !active;
  assign queue_pop = grant ? (queue_valid && request_done) : load_idle;
  assign busy = active || (queue_count != '0);

  // splitter state
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      active <= 1'b0;
    end else if (grant) begin
      active <= !request_done || queue_valid;
    end else if (load_idle) begin
      active <= 1'b1;
    end
  end

  // Both successors of the fields are formed from registers, and the grant, which
  // arrives late, only selects between them. The fields ignore flush, because a
  // flushing client takes no grant and is reloaded before it is active again.
  always_comb begin
    idle_addr = addr_q;
    idle_row = row_q;
    idle_stride = stride_q;
    idle_row_beats = row_beats_q;
    idle_beats_left = beats_left_q;
    idle_rows_left = rows_left_q;
    idle_tag = tag_q;
    if (load_idle) begin
      idle_addr = split(queue_head.addr);
      idle_row = split(queue_head.addr);
      idle_stride = queue_head.stride;
      idle_row_beats = queue_head.row_beats;
      idle_beats_left = queue_head.row_beats;
      idle_rows_left = queue_head.rows;
      idle_tag = queue_head.tag;
    end

    granted_addr = split(burst_next_addr);
    granted_row = row_q;
    granted_stride = stride_q;
    granted_row_beats = row_beats_q;
    granted_beats_left = beats_left_q - RowBeatsW'(beats);
    granted_rows_left = rows_left_q;
    granted_tag = tag_q;
    if (request_done) begin
      granted_addr = split(queue_head.addr);
      granted_row = split(queue_head.addr);
      granted_stride = queue_head.stride;
      granted_row_beats = queue_head.row_beats;
      granted_beats_left = queue_head.row_beats;
      granted_rows_left = queue_head.rows;
      granted_tag = queue_head.tag;
    end else if (row_done) begin
      granted_addr = add_stride(row_q, stride_q);
      granted_row = add_stride(row_q, stride_q);
      granted_beats_left = row_beats_q;
      granted_rows_left = rows_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addr_q <= '0;
      row_q <= '0;
      stride_q <= '0;
      row_beats_q <= '0;
      beats_left_q <= '0;
      rows_left_q <= '0;
      tag_q <= '0;
    end else begin
      addr_q <= grant ? granted_addr : idle_addr;
      row_q <= grant ? granted_row : idle_row;
      stride_q <= grant ? granted_stride : idle_stride;
      row_beats_q <= grant ? granted_row_beats : idle_row_beats;
      beats_left_q <= grant ? granted_beats_left : idle_beats_left;
      rows_left_q <= grant ? granted_rows_left : idle_rows_left;
      tag_q <= grant ? granted_tag : idle_tag;
    end
  end

endmodule
