module gv_pre_rows
  import gv_pkg::*;
  import gv_pre_pkg::*;
#(
    parameter int unsigned BeatsMax = 2
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              start,
    input  logic                                              enable,
    input  logic       [                 AddrW-1:0]           base,
    input  logic       [                 AddrW-1:0]           base_next,
    input  logic       [               StrideW-1:0]           row_bytes,
    input  logic       [                       4:0]           row_beats,
    input  logic       [               MbRowsW-1:0]           mb_rows,
    input  logic                                              seen_valid,
    input  logic       [                  MbYW-1:0]           seen_row,
    input  logic                                              stop,
    output logic                                              stopped,
    output logic                                              req_allowed,
    input  logic                                              req_ready,
    output gv_rd_req_t                                        req,
    output logic                                              flushing,
    input  logic                                              flush_done,
    input  logic                                              data_valid,
    input  logic                                              data_bad,
    input  logic                                              data_last,
    input  logic       [                RdTagW-1:0]           data_tag,
    output logic       [              RowSlots-1:0]           beat_write,
    output logic       [$clog2(BeatsMax + 1) - 1:0]           beat_index,
    output logic       [              RowSlots-1:0]           slot_ready,
    output logic       [              RowSlots-1:0]           slot_bad,
    output logic       [              RowSlots-1:0][MbYW-1:0] slot_row
);

  localparam int unsigned RowW = MbYW + 1;
  localparam int unsigned BeatIdxW = $clog2(BeatsMax + 1);

  logic                               active_q;
  logic                               flushing_q;
  logic      [    RowW-1:0]           req_row_q;
  logic      [   AddrW-1:0]           req_addr_q;
  logic      [   AddrW-1:0]           req_addr_next_q;
  logic      [RowSlotW-1:0]           req_slot_q;
  logic      [    RowW-1:0]           row_limit_q;
  logic      [ StrideW-1:0]           row_bytes_q;
  logic      [         4:0]           row_beats_q;
  logic      [ MbRowsW-1:0]           rows_q;
  logic      [BeatIdxW-1:0]           rx_beat_q;
  row_slot_e [RowSlots-1:0]           slot_state_q;
  logic      [RowSlots-1:0]           slot_bad_q;
  logic      [RowSlots-1:0][MbYW-1:0] slot_row_q;

  logic                               req_fire;
  logic                               req_slot_free;
  logic                               data_take;
  logic      [RowSlots-1:0]           req_sel;
  logic      [RowSlots-1:0]           rx_sel;
  logic      [   AddrW-1:0]           req_addr_after;

  // The address of the following row is kept in a register of its own, and the
  // one after it is added from the current address, so the request handshake
  // only selects between registers and stays out of the carry chain. The
  // address of row 1 comes in with the start.
  assign req_addr_after = req_addr_q + (AddrW'(row_bytes_q) << 1);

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

  assign req.addr = req_addr_q;
  assign req.stride = row_bytes_q;
  assign req.row_beats = row_beats_q;
  assign req.rows = 8'd1;
  assign req.tag = RdTagW'(req_slot_q);
  assign req_fire = rst_n && req_allowed && req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q        <= 1'b0;
      req_row_q       <= '0;
      req_addr_q      <= '0;
      req_addr_next_q <= '0;
      req_slot_q      <= '0;
      row_limit_q     <= RowW'(1);
      row_bytes_q     <= '0;
      row_beats_q     <= '0;
      rows_q          <= '0;
    end else if (start) begin
      active_q        <= enable;
      req_row_q       <= '0;
      req_addr_q      <= base;
      req_addr_next_q <= base_next;
      req_slot_q      <= '0;
      row_limit_q     <= RowW'(1);
      row_bytes_q     <= row_bytes;
      row_beats_q     <= row_beats;
      rows_q          <= mb_rows;
    end else begin
      if (stopped) begin
        active_q <= 1'b0;
      end
      if (req_fire) begin
        req_row_q <= req_row_q + RowW'(1);
        req_addr_q <= req_addr_next_q;
        req_addr_next_q <= req_addr_after;
        req_slot_q <= (req_slot_q == RowSlotW'(RowSlots - 1)) ? '0 : req_slot_q + RowSlotW'(1);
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
    end else if (flushing_q && flush_done) begin
      flushing_q <= 1'b0;
    end
  end

  assign flushing  = flushing_q;
  assign stopped   = stop && (!active_q || (flushing_q && flush_done));

  // slots are selected by comparison, so a slot number past the last slot
  // selects none
  assign data_take = data_valid && !flushing_q;

  always_comb begin
    req_slot_free = 1'b0;
    for (int s = 0; s < RowSlots; s++) begin
      req_sel[s] = (req_slot_q == RowSlotW'(s));
      rx_sel[s] = (data_tag == RdTagW'(s));
      beat_write[s] = data_take && rx_sel[s];
      req_slot_free = req_slot_free || (req_sel[s] && (slot_state_q[s] != SLOT_FILLING));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      slot_state_q <= {RowSlots{SLOT_EMPTY}};
      slot_bad_q   <= '0;
      slot_row_q   <= '0;
      rx_beat_q    <= '0;
    end else begin
      for (int s = 0; s < RowSlots; s++) begin
        if (req_fire && req_sel[s]) begin
          slot_state_q[s] <= SLOT_FILLING;
          slot_bad_q[s]   <= 1'b0;
          slot_row_q[s]   <= req_row_q[MbYW-1:0];
        end
        if (beat_write[s]) begin
          if (data_bad) begin
            slot_bad_q[s] <= 1'b1;
          end
          if (data_last) begin
            slot_state_q[s] <= SLOT_READY;
          end
        end
      end
      if (data_take) begin
        rx_beat_q <= data_last ? '0 : rx_beat_q + BeatIdxW'(1);
      end
    end
  end

  assign beat_index = rx_beat_q;

  always_comb begin
    for (int s = 0; s < RowSlots; s++) begin
      slot_ready[s] = (slot_state_q[s] == SLOT_READY);
    end
  end

  assign slot_bad = slot_bad_q;
  assign slot_row = slot_row_q;

endmodule
