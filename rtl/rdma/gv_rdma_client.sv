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
  localparam int unsigned PageBeatW = 12 - BeatShift;

  logic queue_ready;
  logic queue_valid;
  logic queue_pop;
  gv_rd_req_t queue_head;
  logic [QueueCountW-1:0] queue_count;

  logic active;
  logic [AddrW-1:0] addr_q;
  logic [AddrW-1:0] next_row_q;
  logic [StrideW-1:0] stride_q;
  logic [RowBeatsW-1:0] row_beats_q;
  logic [RowBeatsW-1:0] beats_left_q;
  logic [RowsW-1:0] rows_left_q;
  logic [RdTagW-1:0] tag_q;

  logic [PageBeatW-1:0] page_beat;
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
  assign page_beat = addr_q[BeatShift+:PageBeatW];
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

  assign row_done = (RowBeatsW'(beats) == beats_left_q);
  assign request_done = row_done && (rows_left_q == RowsW'(1));

  assign burst_valid = active && !flush;
  assign burst_addr = addr_q;
  assign burst_beats = BeatIdxW'(beats - 3'd1);
  assign burst_req_last = request_done;
  assign burst_tag = tag_q;

  assign queue_pop = queue_valid && (!active || (grant && request_done));
  assign busy = active || (queue_count != '0);

  // splitter state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      addr_q <= '0;
      next_row_q <= '0;
      stride_q <= '0;
      row_beats_q <= '0;
      beats_left_q <= '0;
      rows_left_q <= '0;
      tag_q <= '0;
    end else if (flush) begin
      active <= 1'b0;
    end else if (queue_pop) begin
      active <= 1'b1;
      addr_q <= queue_head.addr;
      next_row_q <= queue_head.addr + AddrW'(queue_head.stride);
      stride_q <= queue_head.stride;
      row_beats_q <= queue_head.row_beats;
      beats_left_q <= queue_head.row_beats;
      rows_left_q <= queue_head.rows;
      tag_q <= queue_head.tag;
    end else if (grant) begin
      if (request_done) begin
        active <= 1'b0;
      end else if (row_done) begin
        addr_q <= next_row_q;
        next_row_q <= next_row_q + AddrW'(stride_q);
        beats_left_q <= row_beats_q;
        rows_left_q <= rows_left_q - 1'b1;
      end else begin
        addr_q <= addr_q + (AddrW'(beats) << BeatShift);
        beats_left_q <= beats_left_q - RowBeatsW'(beats);
      end
    end
  end

endmodule
