module gv_cavlc_items
  import gv_pkg::*;
  import gv_cavlc_pkg::*;
#(
    parameter  int unsigned Slots      = 3,
    localparam int unsigned SlotCountW = $clog2(Slots + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   push,
    input  item_t                  push_item,
    output logic  [SlotCountW-1:0] count,
    output logic                   item_valid,
    input  logic                   item_ready,
    output item_t                  item,
    output logic  [           4:0] token_len,
    output logic  [          15:0] token_bits,
    output logic  [           3:0] tz_len,
    output logic  [           8:0] tz_bits
);

  item_t                   slot            [Slots];
  logic  [Slots-1:0]       full;
  logic  [Slots-1:0]       write_select;
  logic  [Slots-1:0]       read_select;
  logic                    pop;
  logic  [Slots-1:0][ 4:0] slot_token_len;
  logic  [Slots-1:0][15:0] slot_token_bits;
  logic  [Slots-1:0][ 3:0] slot_tz_len;
  logic  [Slots-1:0][ 8:0] slot_tz_bits;

  // Both pointers are one-hot registers, so the emitter's item_ready only
  // reaches these few flags, and the read multiplexer is selected from a
  // register. The scanner's credit guarantees a free slot for every push.
  assign item_valid = |(full & read_select);
  assign pop = item_valid && item_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full <= '0;
      write_select <= Slots'(1);
      read_select <= Slots'(1);
    end else begin
      if (push) begin
        write_select <= {write_select[Slots-2:0], write_select[Slots-1]};
      end
      if (pop) begin
        read_select <= {read_select[Slots-2:0], read_select[Slots-1]};
      end
      full <= (full | (push ? write_select : '0)) & ~(pop ? read_select : '0);
    end
  end

  // Storage needs no reset, a slot is read only after its push. Every slot
  // looks up its own coeff_token and total_zeros codes, so that the tables
  // stay ahead of the read multiplexer.
  for (genvar index = 0; index < Slots; index++) begin : g_slot
    always_ff @(posedge clk) begin
      if (push && write_select[index]) begin
        slot[index] <= push_item;
      end
    end

    gv_cavlc_coeff_token u_coeff_token (
        .token_sel    (slot[index].block.token_sel),
        .total_coeff  (slot[index].block.total_coeff),
        .trailing_ones(slot[index].block.trailing_ones),
        .len          (slot_token_len[index]),
        .bits         (slot_token_bits[index])
    );

    gv_cavlc_total_zeros u_total_zeros (
        .chroma_dc  (slot[index].block.block_class == BLOCK_CHROMA_DC),
        .total_coeff(slot[index].block.total_coeff[3:0]),
        .total_zeros(slot[index].block.total_zeros[3:0]),
        .len        (slot_tz_len[index]),
        .bits       (slot_tz_bits[index])
    );
  end

  always_comb begin
    item = '0;
    token_len = '0;
    token_bits = '0;
    tz_len = '0;
    tz_bits = '0;
    for (int index = 0; index < Slots; index++) begin
      if (read_select[index]) begin
        item = item | slot[index];
        token_len = token_len | slot_token_len[index];
        token_bits = token_bits | slot_token_bits[index];
        tz_len = tz_len | slot_tz_len[index];
        tz_bits = tz_bits | slot_tz_bits[index];
      end
    end
  end

  always_comb begin
    count = '0;
    for (int index = 0; index < Slots; index++) begin
      count = count + SlotCountW'(full[index]);
    end
  end

endmodule
