module gv_srcbuf_lookup
  import gv_pkg::*;
#(
    parameter  int unsigned Slots = 16,
    localparam int unsigned SlotW = $clog2(Slots)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            clear,
    input  logic                            req_valid,
    input  logic [MbAddrW-1:0]              req_mb_addr,
    input  logic [  Slots-1:0][MbAddrW-1:0] slot_mb_addr,
    input  logic [  Slots-1:0]              taken,
    input  logic [  SlotW-1:0]              oldest_slot,
    input  logic                            release_valid,
    input  logic [  SlotW-1:0]              release_slot,
    output logic                            hit,
    output logic [  SlotW-1:0]              slot
);

  logic cache_valid;
  logic [MbAddrW-1:0] cache_mb_addr;
  logic [SlotW-1:0] cache_slot;
  logic search;
  logic [MbAddrW-1:0] search_mb_addr;

  // oldest taken slot holding the address: the first match at or after the
  // oldest slot, else the first match below it
  logic [Slots-1:0] match;
  logic [Slots-1:0] upper;
  logic found;
  logic found_upper;
  logic [SlotW-1:0] first_upper;
  logic [SlotW-1:0] first_any;
  logic [SlotW-1:0] found_slot;

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      match[i] = taken[i] && (slot_mb_addr[i] == search_mb_addr);
      upper[i] = match[i] && (SlotW'(i) >= oldest_slot);
    end
    first_upper = '0;
    first_any   = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (upper[i]) first_upper = SlotW'(i);
      if (match[i]) first_any = SlotW'(i);
    end
  end

  assign found = |match;
  assign found_upper = |upper;
  assign found_slot = found_upper ? first_upper : first_any;
  assign hit = cache_valid && (cache_mb_addr == req_mb_addr);
  assign slot = cache_slot;

  // a new MB costs two cycles: the address is registered, then searched,
  // and every further row of it hits
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      search <= 1'b0;
      cache_valid <= 1'b0;
    end else begin
      search <= req_valid && !hit && !search;
      if (search) begin
        cache_valid <= found && !(release_valid && (release_slot == found_slot));
      end else if (release_valid && (release_slot == cache_slot)) begin
        cache_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && !hit && !search) begin
      search_mb_addr <= req_mb_addr;
    end
    if (search) begin
      cache_mb_addr <= search_mb_addr;
      cache_slot <= found_slot;
    end
  end

endmodule
