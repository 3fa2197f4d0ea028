module gv_tq_hold
  import gv_pkg::*;
  import gv_tq_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              wr_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the block record is shared by every stage, and the store keeps only part of it
    input  gv_tq_meta_t                       wr_meta,
    // verilator lint_on UNUSEDSIGNAL
    input  logic signed [ LvlW-1:0]           wr_level   [Lanes],
    input  logic        [Lanes-1:0][PixW-1:0] wr_pred,
    input  logic                              group_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  gv_tq_meta_t                       group_meta,
    // verilator lint_on UNUSEDSIGNAL
    input  logic signed [  DqW-1:0]           dc_luma    [Lanes],
    input  logic signed [  DqW-1:0]           dc_cb      [    4],
    input  logic signed [  DqW-1:0]           dc_cr      [    4],
    input  logic                              hold_off,
    output logic                              rp_valid,
    output gv_tq_meta_t                       rp_meta,
    output logic signed [ LvlW-1:0]           rp_level   [Lanes],
    output logic signed [  DqW-1:0]           rp_dc,
    output logic        [Lanes-1:0][PixW-1:0] rp_pred,
    output logic                              done_valid,
    output tq_kind_e                          done_kind,
    output logic                              idle
);

  localparam int unsigned GroupW = $bits(tq_kind_e) + 1;

  typedef struct packed {
    logic [Lanes-1:0][LvlW-1:0] level;
    logic [Lanes-1:0][PixW-1:0] pred;
    logic [QdivW-1:0]           qp_div;
    logic [QmodW-1:0]           qp_mod;
  } hold_word_t;

  localparam int unsigned WordW = $bits(hold_word_t);

  hold_word_t               write_word;
  hold_word_t               read_word;
  logic        [ SlotW-1:0] write_slot;
  logic        [ SlotW-1:0] read_slot;

  // verilator lint_off UNUSEDSIGNAL
  // never low by construction, the bound checker asserts it
  logic                     queue_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic                     queue_valid;
  logic                     queue_pop;
  logic        [GroupW-1:0] queue_data;
  logic        [       2:0] queue_count;

  logic                     active;
  tq_kind_e                 active_kind;
  logic                     active_last;
  logic        [       3:0] count;
  logic        [       3:0] final_count;
  logic                     issue;

  logic                     read_valid;
  tq_kind_e                 read_kind;
  logic        [       3:0] read_idx;
  logic                     read_last;
  logic signed [   DqW-1:0] read_dc;

  function automatic logic [SlotW-1:0] slot_of(input tq_kind_e kind, input logic [3:0] idx);
    unique case (kind)
      TQ_CB:   return SlotW'(16) + SlotW'(idx[1:0]);
      TQ_CR:   return SlotW'(20) + SlotW'(idx[1:0]);
      default: return SlotW'(idx);
    endcase
  endfunction

  // block store
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      write_word.level[lane] = wr_level[lane];
    end
    write_word.pred   = wr_pred;
    write_word.qp_div = wr_meta.qp_div;
    write_word.qp_mod = wr_meta.qp_mod;
  end

  assign write_slot = slot_of(wr_meta.kind, wr_meta.idx);
  assign read_slot  = slot_of(active_kind, count);

  gv_ram_1r1w #(
      .Width(WordW),
      .Depth(HoldSlots)
  ) u_store (
      .clk  (clk),
      .we   (wr_valid),
      .waddr(write_slot),
      .wdata(write_word),
      .re   (issue),
      .raddr(read_slot),
      .rdata(read_word)
  );

  // groups whose dc is ready, in closing order
  gv_fifo #(
      .Width(GroupW),
      .Depth(4)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (group_valid),
      .in_ready (queue_ready),
      .in_data  ({group_meta.kind, group_meta.last}),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_data),
      .count    (queue_count)
  );

  // replay one block per free cycle of the inverse path
  assign queue_pop   = !active && queue_valid;
  assign final_count = (active_kind == TQ_LUMA16) ? 4'd15 : 4'd3;
  assign issue       = active && !hold_off;
  assign done_valid  = issue && (count == final_count);
  assign done_kind   = active_kind;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active      <= 1'b0;
      active_kind <= TQ_LUMA4;
      active_last <= 1'b0;
      count       <= '0;
      read_valid  <= 1'b0;
    end else begin
      read_valid <= issue;
      if (queue_pop) begin
        active      <= 1'b1;
        active_kind <= tq_kind_e'(queue_data[GroupW-1:1]);
        active_last <= queue_data[0];
        count       <= '0;
      end else if (issue) begin
        count <= count + 1'b1;
        if (count == final_count) begin
          active <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    read_kind <= active_kind;
    read_idx  <= count;
    read_last <= active_last && (count == final_count);
    unique case (active_kind)
      TQ_CB:   read_dc <= dc_cb[count[1:0]];
      TQ_CR:   read_dc <= dc_cr[count[1:0]];
      default: read_dc <= dc_luma[luma_raster(count)];
    endcase
  end

  assign rp_valid = read_valid;
  assign rp_dc    = read_dc;
  assign rp_pred  = read_word.pred;

  always_comb begin
    rp_meta = '{
        kind: read_kind,
        idx: read_idx,
        intra: 1'b0,
        last: read_last,
        closes: 1'b0,
        dc: 1'b0,
        qp_div: read_word.qp_div,
        qp_mod: read_word.qp_mod
    };
    for (int lane = 0; lane < Lanes; lane++) begin
      rp_level[lane] = $signed(read_word.level[lane]);
    end
  end

  assign idle = !active && (queue_count == '0) && !read_valid;

endmodule
