module gv_pre_roi
  import gv_pkg::*;
  import gv_pre_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  logic                         enable,
    input  logic           [  AddrW-1:0] base,
    input  logic           [  AddrW-1:0] base_next,
    input  logic           [   MbXW-1:0] mb_cols,
    input  logic           [MbRowsW-1:0] mb_rows,
    input  logic                         seen_valid,
    input  logic           [   MbYW-1:0] seen_row,
    input  logic                         stop,
    output logic                         stopped,
    input  logic           [   MbXW-1:0] look_x,
    input  logic           [   MbYW-1:0] look_y,
    output logic                         look_hit,
    output logic                         look_bit,
    input  logic           [   MbXW-1:0] map_x,
    input  logic           [   MbYW-1:0] map_y,
    output logic                         map_ready,
    output logic                         map_hit,
    output logic                         map_bit,
           gv_rd_if.client               roi_rd
);

  localparam int unsigned BeatIdxW = $clog2(RoiBeatsMax + 1);

  logic                            req_allowed;
  logic                            flushing;
  logic [  RowSlots-1:0]           beat_write;
  logic [  BeatIdxW-1:0]           beat_index;
  logic [  RowSlots-1:0]           slot_ready;
  logic [  RowSlots-1:0]           slot_bad;
  logic [  RowSlots-1:0][MbYW-1:0] slot_row;
  logic [RoiRowBits-1:0]           slot_bits_q [RowSlots];
  logic [  RowSlots-1:0]           match;
  logic [RoiRowBits-1:0]           match_bits;
  logic                            match_bad;
  logic [  RowSlots-1:0]           map_match;
  logic [RoiRowBits-1:0]           map_bits;
  logic                            map_bad;

  logic                            wide;

  assign wide = (mb_cols > MbXW'(RoiColsPerBeat));

  gv_pre_rows #(
      .BeatsMax(RoiBeatsMax)
  ) u_rows (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .enable     (enable),
      .base       (base),
      .base_next  (base_next),
      .row_bytes  (wide ? StrideW'(RoiRowBits / 8) : StrideW'(AxiDataW / 8)),
      .row_beats  (wide ? 5'(RoiBeatsMax) : 5'd1),
      .mb_rows    (mb_rows),
      .seen_valid (seen_valid),
      .seen_row   (seen_row),
      .stop       (stop),
      .stopped    (stopped),
      .req_allowed(req_allowed),
      .req_ready  (roi_rd.req_ready),
      .req        (roi_rd.req),
      .flushing   (flushing),
      .flush_done (roi_rd.flush_done),
      .data_valid (roi_rd.data_valid),
      .data_bad   (roi_rd.data_bad),
      .data_last  (roi_rd.data_last),
      .data_tag   (roi_rd.data_tag),
      .beat_write (beat_write),
      .beat_index (beat_index),
      .slot_ready (slot_ready),
      .slot_bad   (slot_bad),
      .slot_row   (slot_row)
  );

  assign roi_rd.req_valid = rst_n && req_allowed;
  assign roi_rd.flush = rst_n && flushing;

  // mask bits need no reset, a slot is read only when ready
  always_ff @(posedge clk) begin
    for (int s = 0; s < RowSlots; s++) begin
      for (int b = 0; b < RoiBeatsMax; b++) begin
        if (beat_write[s] && (beat_index == BeatIdxW'(b))) begin
          slot_bits_q[s][b*AxiDataW+:AxiDataW] <= roi_rd.data;
        end
      end
    end
  end

  // decision lookup
  always_comb begin
    match_bits = '0;
    match_bad  = 1'b0;
    for (int s = 0; s < RowSlots; s++) begin
      match[s] = slot_ready[s] && (slot_row[s] == look_y);
      if (match[s]) begin
        match_bits = match_bits | slot_bits_q[s];
        match_bad  = match_bad | slot_bad[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_hit <= 1'b0;
      look_bit <= 1'b0;
    end else begin
      look_hit <= (match != '0);
      look_bit <= match_bad || match_bits[look_x];
    end
  end

  // lookup for the map bytes of fillers and of an early close
  always_comb begin
    map_bits = '0;
    map_bad  = 1'b0;
    for (int s = 0; s < RowSlots; s++) begin
      map_match[s] = slot_ready[s] && (slot_row[s] == map_y);
      if (map_match[s]) begin
        map_bits = map_bits | slot_bits_q[s];
        map_bad  = map_bad | slot_bad[s];
      end
    end
  end

  assign map_ready = (map_match != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_hit <= 1'b0;
      map_bit <= 1'b0;
    end else begin
      map_hit <= map_ready;
      map_bit <= map_bad || map_bits[map_x];
    end
  end

endmodule
