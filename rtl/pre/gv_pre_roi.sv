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
           gv_rd_if.client               roi_rd
);

  localparam int unsigned RowW = MbYW + 1;
  localparam int unsigned BeatIdxW = $clog2(RoiBeatsMax);

  logic                                 active_q;
  logic                                 flushing_q;
  logic      [      RowW-1:0]           req_row_q;
  logic      [     AddrW-1:0]           req_addr_q;
  logic      [     AddrW-1:0]           req_addr_next_q;
  logic      [  RoiSlotW-1:0]           req_slot_q;
  logic      [      RowW-1:0]           row_limit_q;
  logic                                 wide_q;
  logic      [   MbRowsW-1:0]           rows_q;
  logic      [  BeatIdxW-1:0]           rx_beat_q;
  roi_slot_e [  RoiSlots-1:0]           slot_state_q;
  logic      [  RoiSlots-1:0]           slot_bad_q;
  logic      [  RoiSlots-1:0][MbYW-1:0] slot_row_q;
  logic      [RoiRowBits-1:0]           slot_bits_q     [RoiSlots];

  logic                                 req_fire;
  logic                                 req_allowed;
  logic                                 req_slot_free;
  logic      [  RoiSlots-1:0]           req_sel;
  logic      [  RoiSlots-1:0]           rx_sel;
  logic      [  RoiSlotW-1:0]           rx_slot;
  logic      [     AddrW-1:0]           row_bytes;
  logic      [     AddrW-1:0]           req_addr_after;
  logic      [  RoiSlots-1:0]           match;
  logic      [RoiRowBits-1:0]           match_bits;
  logic                                 match_bad;

  assign row_bytes = wide_q ? AddrW'(RoiRowBits / 8) : AddrW'(AxiDataW / 8);

  // The address of the following row is kept in a register of its own, and the
  // one after it is added from the current address, so the request handshake
  // only selects between registers and stays out of the carry chain. The
  // address of row 1 comes in with the start.
  assign req_addr_after = req_addr_q + (row_bytes << 1);

  // request one row ahead of the highest row seen
  always_comb begin
    req_allowed = active_q && !flushing_q;
    if (req_row_q >= RowW'(rows_q)) begin
      req_allowed = 1'b0;
    end
    if (req_row_q > row_limit_q) begin
      req_allowed = 1'b0;
    end
    if (!req_slot_free) begin
      req_allowed = 1'b0;
    end
  end

  assign roi_rd.req_valid = rst_n && req_allowed;
  assign roi_rd.req.addr = req_addr_q;
  assign roi_rd.req.stride = StrideW'(row_bytes);
  assign roi_rd.req.row_beats = wide_q ? 5'(RoiBeatsMax) : 5'd1;
  assign roi_rd.req.rows = 8'd1;
  assign roi_rd.req.tag = RdTagW'(req_slot_q);
  assign req_fire = roi_rd.req_valid && roi_rd.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q        <= 1'b0;
      req_row_q       <= '0;
      req_addr_q      <= '0;
      req_addr_next_q <= '0;
      req_slot_q      <= '0;
      row_limit_q     <= RowW'(1);
      wide_q          <= 1'b0;
      rows_q          <= '0;
    end else if (start) begin
      active_q        <= enable;
      req_row_q       <= '0;
      req_addr_q      <= base;
      req_addr_next_q <= base_next;
      req_slot_q      <= '0;
      row_limit_q     <= RowW'(1);
      wide_q          <= (mb_cols > MbXW'(RoiColsPerBeat));
      rows_q          <= mb_rows;
    end else begin
      if (stopped) begin
        active_q <= 1'b0;
      end
      if (req_fire) begin
        req_row_q <= req_row_q + RowW'(1);
        req_addr_q <= req_addr_next_q;
        req_addr_next_q <= req_addr_after;
        req_slot_q <= (req_slot_q == RoiSlotW'(RoiSlots - 1)) ? '0 : req_slot_q + RoiSlotW'(1);
      end
      if (seen_valid && (RowW'(seen_row) >= row_limit_q)) begin
        row_limit_q <= RowW'(seen_row) + RowW'(1);
      end
    end
  end

  // withdraw reads at picture end
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      flushing_q <= 1'b0;
    end else if (stop && active_q && !flushing_q) begin
      flushing_q <= 1'b1;
    end else if (flushing_q && roi_rd.flush_done) begin
      flushing_q <= 1'b0;
    end
  end

  assign roi_rd.flush = rst_n && flushing_q;
  assign stopped = stop && (!active_q || (flushing_q && roi_rd.flush_done));

  // row buffers, selected by comparison so that a slot number past the last
  // slot selects none
  assign rx_slot = RoiSlotW'(roi_rd.data_tag);

  always_comb begin
    req_slot_free = 1'b0;
    for (int s = 0; s < RoiSlots; s++) begin
      req_sel[s] = (req_slot_q == RoiSlotW'(s));
      rx_sel[s] = (rx_slot == RoiSlotW'(s));
      req_slot_free = req_slot_free || (req_sel[s] && (slot_state_q[s] != SLOT_FILLING));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      slot_state_q <= {RoiSlots{SLOT_EMPTY}};
      slot_bad_q   <= '0;
      slot_row_q   <= '0;
      rx_beat_q    <= '0;
    end else begin
      for (int s = 0; s < RoiSlots; s++) begin
        if (req_fire && req_sel[s]) begin
          slot_state_q[s] <= SLOT_FILLING;
          slot_bad_q[s]   <= 1'b0;
          slot_row_q[s]   <= req_row_q[MbYW-1:0];
        end
        if (roi_rd.data_valid && !flushing_q && rx_sel[s]) begin
          if (roi_rd.data_bad) begin
            slot_bad_q[s] <= 1'b1;
          end
          if (roi_rd.data_last) begin
            slot_state_q[s] <= SLOT_READY;
          end
        end
      end
      if (roi_rd.data_valid && !flushing_q) begin
        rx_beat_q <= roi_rd.data_last ? '0 : rx_beat_q + BeatIdxW'(1);
      end
    end
  end

  // mask bits need no reset, a slot is read only when ready
  always_ff @(posedge clk) begin
    for (int s = 0; s < RoiSlots; s++) begin
      if (roi_rd.data_valid && !flushing_q && rx_sel[s]) begin
        slot_bits_q[s][rx_beat_q*AxiDataW+:AxiDataW] <= roi_rd.data;
      end
    end
  end

  // lookup
  always_comb begin
    match_bits = '0;
    match_bad  = 1'b0;
    for (int s = 0; s < RoiSlots; s++) begin
      match[s] = (slot_state_q[s] == SLOT_READY) && (slot_row_q[s] == look_y);
      if (match[s]) begin
        match_bits = match_bits | slot_bits_q[s];
        match_bad  = match_bad | slot_bad_q[s];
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

endmodule
