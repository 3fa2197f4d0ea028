module gv_pre_hist
  import gv_pkg::*;
  import gv_pre_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            start,
    input  logic                            enable,
    input  logic           [     AddrW-1:0] base,
    input  logic           [     AddrW-1:0] base_next,
    input  logic           [      MbXW-1:0] mb_cols,
    input  logic           [   MbRowsW-1:0] mb_rows,
    input  logic                            seen_valid,
    input  logic           [      MbYW-1:0] seen_row,
    input  logic                            stop,
    output logic                            stopped,
    input  logic           [      MbXW-1:0] look_x,
    input  logic           [      MbYW-1:0] look_y,
    output logic                            look_hit,
    output logic                            look_bad,
    output logic           [MmapLevelW-1:0] look_level,
    input  logic           [      MbXW-1:0] map_x,
    input  logic           [      MbYW-1:0] map_y,
    output logic                            map_ready,
    output logic                            map_hit,
    output logic                            map_bad,
    output logic           [MmapLevelW-1:0] map_level,
           gv_rd_if.client                  hist_rd
);

  localparam int unsigned BeatIdxW = $clog2(MapBeatsMax + 1);

  typedef logic [MapRowMbs-1:0][MmapLevelW-1:0] row_levels_t;

  logic        [           4:0]           row_beats;
  logic                                   req_allowed;
  logic                                   flushing;
  logic        [  RowSlots-1:0]           beat_write;
  logic        [  BeatIdxW-1:0]           beat_index;
  logic        [  RowSlots-1:0]           slot_ready;
  logic        [  RowSlots-1:0]           slot_bad;
  logic        [  RowSlots-1:0][MbYW-1:0] slot_row;
  row_levels_t                            slot_levels_q[RowSlots];
  logic        [  RowSlots-1:0]           match;
  row_levels_t                            match_levels;
  logic                                   match_bad;
  logic        [MmapLevelW-1:0]           match_level;
  logic        [  RowSlots-1:0]           map_match;
  row_levels_t                            map_levels;
  logic                                   map_any_bad;
  logic        [MmapLevelW-1:0]           map_pick;

  // one row of the map is the MB count rounded up to whole beats
  assign row_beats = 5'((MbXW + 1)'(mb_cols) + (MbXW + 1)'(AxiStrbW - 1) >> $clog2(AxiStrbW));

  gv_pre_rows #(
      .BeatsMax(MapBeatsMax)
  ) u_rows (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .enable     (enable),
      .base       (base),
      .base_next  (base_next),
      .row_bytes  (StrideW'(row_beats) << $clog2(AxiStrbW)),
      .row_beats  (row_beats),
      .mb_rows    (mb_rows),
      .seen_valid (seen_valid),
      .seen_row   (seen_row),
      .stop       (stop),
      .stopped    (stopped),
      .req_allowed(req_allowed),
      .req_ready  (hist_rd.req_ready),
      .req        (hist_rd.req),
      .flushing   (flushing),
      .flush_done (hist_rd.flush_done),
      .data_valid (hist_rd.data_valid),
      .data_bad   (hist_rd.data_bad),
      .data_last  (hist_rd.data_last),
      .data_tag   (hist_rd.data_tag),
      .beat_write (beat_write),
      .beat_index (beat_index),
      .slot_ready (slot_ready),
      .slot_bad   (slot_bad),
      .slot_row   (slot_row)
  );

  assign hist_rd.req_valid = rst_n && req_allowed;
  assign hist_rd.flush = rst_n && flushing;

  // only the level of each byte is kept, and a slot is read only when ready
  always_ff @(posedge clk) begin
    for (int s = 0; s < RowSlots; s++) begin
      for (int b = 0; b < MapBeatsMax; b++) begin
        if (beat_write[s] && (beat_index == BeatIdxW'(b))) begin
          for (int lane = 0; lane < AxiStrbW; lane++) begin
            slot_levels_q[s][b*AxiStrbW+lane] <= hist_rd.data[lane*8+LevelLsb+:MmapLevelW];
          end
        end
      end
    end
  end

  // decision lookup
  always_comb begin
    match_levels = '0;
    match_bad = 1'b0;
    for (int s = 0; s < RowSlots; s++) begin
      match[s] = slot_ready[s] && (slot_row[s] == look_y);
      if (match[s]) begin
        match_levels = match_levels | slot_levels_q[s];
        match_bad = match_bad | slot_bad[s];
      end
    end
    match_level = '0;
    for (int x = 0; x < MapRowMbs; x++) begin
      if (look_x == MbXW'(x)) begin
        match_level = match_levels[x];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_hit <= 1'b0;
      look_bad <= 1'b0;
    end else begin
      look_hit <= (match != '0);
      look_bad <= match_bad;
    end
  end

  always_ff @(posedge clk) begin
    look_level <= match_level;
  end

  // lookup for the map bytes at commit and of an early close
  always_comb begin
    map_levels  = '0;
    map_any_bad = 1'b0;
    for (int s = 0; s < RowSlots; s++) begin
      map_match[s] = slot_ready[s] && (slot_row[s] == map_y);
      if (map_match[s]) begin
        map_levels  = map_levels | slot_levels_q[s];
        map_any_bad = map_any_bad | slot_bad[s];
      end
    end
    map_pick = '0;
    for (int x = 0; x < MapRowMbs; x++) begin
      if (map_x == MbXW'(x)) begin
        map_pick = map_levels[x];
      end
    end
  end

  assign map_ready = (map_match != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_hit <= 1'b0;
      map_bad <= 1'b0;
    end else begin
      map_hit <= map_ready;
      map_bad <= map_any_bad;
    end
  end

  always_ff @(posedge clk) begin
    map_level <= map_pick;
  end

endmodule
