module gv_refwin_store
  import gv_pkg::*;
  import gv_refwin_pkg::*;
#(
    parameter int unsigned ElemBytes = 1,
    parameter int unsigned SlotRows  = LumaRows,
    parameter int unsigned TopRows   = LumaTop
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           wr_en,
    input  logic        [   SlotW-1:0]                     wr_slot,
    input  logic        [    RowW-1:0]                     wr_row,
    input  logic        [AxiDataW-1:0]                     wr_data,
    input  logic                                           rd_en,
    input  logic signed [ElemOffW-1:0]                     rd_x,
    input  logic signed [ElemOffW-1:0]                     rd_y,
    input  logic        [   SlotW-1:0]                     rd_base_slot,
    input  logic        [         2:0]                     rd_cols_left,
    input  logic        [         2:0]                     rd_cols_right,
    input  logic        [    RowW-1:0]                     rd_top,
    input  logic        [    RowW-1:0]                     rd_bottom,
    // element indexes of the read, formed and registered by the caller and
    // valid in the cycle after the request
    input  logic        [MaxElems-1:0][MaxIndexW-1:0]      sel_index,
    output logic        [   SlotW-1:0]                     rd_slot,
    output logic signed [         3:0]                     rd_col,
    output logic                                           rsp_valid,
    output logic        [         3:0][         15:0][7:0] rsp_bytes
);

  localparam int unsigned SlotElems = 16 / ElemBytes;
  localparam int unsigned ElemShift = $clog2(SlotElems);
  localparam int unsigned ElemW = 8 * ElemBytes;
  localparam int unsigned RowBanks = 4;
  localparam int unsigned BankDepth = (NumSlots / 2) * (SlotRows / RowBanks);
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned WordsPerSlot = SlotRows / RowBanks;
  localparam int unsigned IndexW = ElemShift + 1;

  typedef logic [SlotElems-1:0][ElemW-1:0] word_t;

  function automatic logic [BankAddrW-1:0] bank_addr(input logic [SlotW-2:0] slot_pair,
                                                     input logic [RowW-1:0] row);
    return BankAddrW'(slot_pair) * BankAddrW'(WordsPerSlot) + BankAddrW'(row >> 2);
  endfunction

  function automatic logic signed [ElemOffW-1:0] clamp(input logic signed [ElemOffW-1:0] value,
                                                       input logic signed [ElemOffW-1:0] low,
                                                       input logic signed [ElemOffW-1:0] high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // write port
  logic [RowBanks-1:0][1:0] bank_we;
  logic [BankAddrW-1:0] bank_waddr;

  always_comb begin
    bank_we = '0;
    bank_we[wr_row[1:0]][wr_slot[0]] = wr_en;
  end

  assign bank_waddr = bank_addr(wr_slot[SlotW-1:1], wr_row);

  // read address stage
  logic signed [ElemOffW-1:0] left_limit;
  logic signed [ElemOffW-1:0] right_limit;
  logic [ElemOffW-1:0] right_count;
  logic signed [ElemOffW-1:0] first_elem;
  logic signed [3:0] first_col;
  logic [SlotW-1:0] slot_first;
  logic [SlotW-2:0] pair_next;
  logic [3:0][RowW-1:0] rows;
  logic [RowBanks-1:0][BankAddrW-1:0] row_addr;
  logic [RowBanks-1:0][1:0][BankAddrW-1:0] bank_raddr;

  assign left_limit  = -ElemOffW'(signed'({1'b0, rd_cols_left}) <<< ElemShift);
  assign right_count = (ElemOffW'(rd_cols_right) + ElemOffW'(1)) << ElemShift;
  assign right_limit = signed'(right_count - ElemOffW'(1));
  assign first_elem  = clamp(rd_x, left_limit, right_limit);
  assign first_col   = 4'(first_elem >>> ElemShift);
  assign slot_first  = rd_base_slot + SlotW'(first_col);
  assign pair_next   = (SlotW - 1)'((slot_first + 1'b1) >> 1);

  always_comb begin
    for (int row = 0; row < 4; row++) begin
      rows[row] =
          RowW'(clamp(rd_y + ElemOffW'(TopRows + row), ElemOffW'(rd_top), ElemOffW'(rd_bottom)));
    end
  end

  // clamped rows are consecutive or repeated, so no two of them share a bank
  always_comb begin
    row_addr = '0;
    for (int row = 3; row >= 0; row--) begin
      row_addr[rows[row][1:0]] = BankAddrW'(rows[row] >> 2);
    end
    for (int bank = 0; bank < RowBanks; bank++) begin
      for (int parity = 0; parity < 2; parity++) begin
        bank_raddr[bank][parity] = bank_addr((slot_first[0] == parity[0]) ? slot_first[SlotW-1:1] :
                                             pair_next, '0) + row_addr[bank];
      end
    end
  end

  assign rd_slot = slot_first;
  assign rd_col  = first_col;

  // The bank addresses are registered before the RAMs, because the clamps,
  // the slot sums and the row sums of the address stage leave no time for
  // the macro's setup. This adds the third cycle of the read latency.
  logic read_a;
  logic first_odd_a;
  logic [3:0][1:0] row_bank_a;
  logic [RowBanks-1:0][1:0][BankAddrW-1:0] bank_raddr_a;
  logic [MaxElems-1:0][MaxIndexW-1:0] sel_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_a <= 1'b0;
    end else begin
      read_a <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      bank_raddr_a <= bank_raddr;
      first_odd_a  <= slot_first[0];
      for (int row = 0; row < 4; row++) begin
        row_bank_a[row] <= rows[row][1:0];
      end
    end
  end

  // banks
  logic [RowBanks-1:0][1:0][AxiDataW-1:0] bank_rdata;

  for (genvar bank = 0; bank < RowBanks; bank++) begin : g_bank
    for (genvar parity = 0; parity < 2; parity++) begin : g_parity
      gv_ram_1r1w #(
          .Width(AxiDataW),
          .Depth(BankDepth)
      ) u_ram (
          .clk  (clk),
          .we   (bank_we[bank][parity]),
          .waddr(bank_waddr),
          .wdata(wr_data),
          .re   (read_a),
          .raddr(bank_raddr_a[bank][parity]),
          .rdata(bank_rdata[bank][parity])
      );
    end
  end

  // select stage
  logic read_q;
  logic rsp_valid_q;
  logic first_odd_q;
  logic [3:0][1:0] row_bank_q;
  logic [SlotElems-1:0][IndexW-1:0] elem_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read_a;
    end
  end

  always_ff @(posedge clk) begin
    if (read_a) begin
      first_odd_q <= first_odd_a;
      row_bank_q  <= row_bank_a;
      sel_index_q <= sel_index;
    end
  end

  always_comb begin
    for (int elem = 0; elem < SlotElems; elem++) begin
      elem_index[elem] = IndexW'(sel_index_q[elem]);
    end
  end

  logic [3:0][1:0][SlotElems-1:0][ElemW-1:0] pair_words;
  logic [3:0][15:0][7:0] block;

  always_comb begin
    for (int row = 0; row < 4; row++) begin
      pair_words[row][0] = word_t'(bank_rdata[row_bank_q[row]][first_odd_q]);
      pair_words[row][1] = word_t'(bank_rdata[row_bank_q[row]][!first_odd_q]);
      for (int elem = 0; elem < SlotElems; elem++) begin
        block[row][elem*ElemBytes+:ElemBytes] =
            pair_words[row][elem_index[elem][ElemShift]][elem_index[elem][ElemShift-1:0]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= read_q;
    end
  end

  assign rsp_valid = rst_n && rsp_valid_q;

  always_ff @(posedge clk) begin
    if (read_q) begin
      rsp_bytes <= block;
    end
  end

endmodule
