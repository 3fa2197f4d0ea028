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

  // the buffer holds at most one taken slot of an address
  logic [Slots-1:0] match;
  logic found;
  logic [SlotW-1:0] found_slot;

  always_comb begin
    found_slot = '0;
    for (int i = 0; i < Slots; i++) begin
      match[i] = taken[i] && (slot_mb_addr[i] == search_mb_addr);
      if (match[i]) found_slot |= SlotW'(i);
    end
  end

  assign found = |match;
  assign hit   = cache_valid && (cache_mb_addr == req_mb_addr);
  assign slot  = cache_slot;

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
