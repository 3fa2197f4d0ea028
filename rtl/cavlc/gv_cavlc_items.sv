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
    output item_t                  item
);

  item_t             slot         [Slots];
  logic  [Slots-1:0] full;
  logic  [Slots-1:0] write_select;
  logic  [Slots-1:0] read_select;
  logic              pop;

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

  // storage needs no reset, a slot is read only after its push
  for (genvar index = 0; index < Slots; index++) begin : g_slot
    always_ff @(posedge clk) begin
      if (push && write_select[index]) begin
        slot[index] <= push_item;
      end
    end
  end

  always_comb begin
    item = '0;
    for (int index = 0; index < Slots; index++) begin
      if (read_select[index]) begin
        item = item | slot[index];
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
