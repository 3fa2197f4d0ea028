module gv_bsw_pack
  import gv_pkg::*;
  import gv_bsw_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  gv_chunk_t                  in_chunk,
    output logic                       mb_bits_valid,
    output logic      [           5:0] mb_bits,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic      [           7:0] out_byte,
    output logic                       out_raw,
    input  logic                       mark,
    input  logic                       restore,
    output logic                       quiet,
    output logic      [           2:0] carry_bits,
    output logic      [ByteCountW-1:0] mark_bytes,
    output logic      [ AcctBitsW-1:0] mark_bits
);

  localparam int unsigned AccW = 64;
  localparam int unsigned FillW = 7;

  typedef logic [1:0] zero_run_t;

  // bit accumulator, valid bits from the top
  logic [AccW-1:0] acc;
  logic [FillW-1:0] fill;
  logic [2:0] raw_bytes;
  zero_run_t zero_run;

  // emulation prevention holding byte
  logic hold_valid;
  logic [7:0] hold_byte;
  logic hold_insert;
  logic hold_raw;

  // state at the last mark
  logic [7:0] saved_carry;
  logic [2:0] saved_fill;
  zero_run_t saved_zero_run;
  logic [ByteCountW-1:0] byte_count;

  // input register, bits above len cleared
  logic q_valid;
  gv_chunk_t q_chunk;
  logic [5:0] q_lead;

  logic out_fire;
  logic hold_free;
  logic pop;
  logic pop_raw;
  logic [7:0] pop_byte;
  logic accept;
  logic [FillW-1:0] base;
  logic [FillW-1:0] fill_aligned;
  logic [FillW-1:0] base_aligned;
  logic [31:0] chunk_top;
  logic [AccW+7:0] placed_wide;
  logic [AccW-1:0] placed;
  logic [AccW-1:0] acc_shifted;
  logic insert;
  zero_run_t zero_run_next;

  assign out_valid = hold_valid;
  assign out_byte = hold_insert ? 8'h03 : hold_byte;
  assign out_raw = hold_raw && !hold_insert;
  assign out_fire = out_valid && out_ready;
  assign hold_free = !hold_valid || (out_ready && !hold_insert);

  assign pop = (fill >= FillW'(8)) && hold_free;
  assign pop_raw = (raw_bytes != '0);
  assign pop_byte = acc[AccW-1-:8];

  // raw bytes bypass emulation prevention, so they only enter behind other raw bytes
  assign accept = q_valid && (fill <= FillW'(32)) &&
      (!q_chunk.raw || (fill == {1'b0, raw_bytes, 3'b000}));
  assign in_ready = !q_valid || accept;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || restore) begin
      q_valid <= 1'b0;
      q_chunk <= '0;
      q_lead  <= '0;
    end else if (in_ready) begin
      q_valid <= in_valid;
      q_chunk <= in_chunk;
      q_chunk.bits <= in_chunk.bits & 32'((33'd1 << in_chunk.len) - 1'b1);
      q_lead <= 6'd32 - in_chunk.len;
    end
  end

  assign base = pop ? fill - FillW'(8) : fill;
  assign fill_aligned = q_chunk.align ? ((fill + FillW'(7)) & ~FillW'(7)) : fill;
  assign base_aligned = pop ? fill_aligned - FillW'(8) : fill_aligned;
  assign mb_bits_valid = accept && q_chunk.mb;
  assign mb_bits = q_chunk.len + 6'(q_chunk.align ? 3'(-fill[2:0]) : 3'd0);

  // the chunk lands with its top bit at base_aligned
  // the shifter works from fill and a pop only picks the window 8 bits lower,
  // because pop arrives late from the staging buffer
  assign chunk_top = q_chunk.bits << q_lead;
  assign placed_wide = {chunk_top, (AccW - 24)'(0)} >> fill_aligned;
  assign placed = pop ? placed_wide[AccW-1:0] : placed_wide[AccW+7-:AccW];
  assign acc_shifted = pop ? {acc[AccW-9:0], 8'h00} : acc;

  // 00 00 followed by 00..03 gets an 03 inserted ahead of the third byte
  always_comb begin
    insert = 1'b0;
    zero_run_next = zero_run;
    if (pop_raw) begin
      zero_run_next = '0;
    end else begin
      insert = (zero_run == 2'd2) && (pop_byte <= 8'h03);
      if (pop_byte != 8'h00) begin
        zero_run_next = '0;
      end else if (insert) begin
        zero_run_next = 2'd1;
      end else begin
        zero_run_next = (zero_run == 2'd2) ? 2'd2 : zero_run + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      acc <= '0;
      fill <= '0;
      raw_bytes <= '0;
      zero_run <= '0;
      hold_valid <= 1'b0;
      hold_byte <= '0;
      hold_insert <= 1'b0;
      hold_raw <= 1'b0;
      saved_carry <= '0;
      saved_fill <= '0;
      saved_zero_run <= '0;
      byte_count <= '0;
    end else if (restore) begin
      acc <= {saved_carry, {(AccW - 8) {1'b0}}};
      fill <= FillW'(saved_fill);
      raw_bytes <= '0;
      zero_run <= saved_zero_run;
      hold_valid <= 1'b0;
      hold_insert <= 1'b0;
      byte_count <= '0;
    end else begin
      if (out_fire) begin
        if (hold_insert) begin
          hold_insert <= 1'b0;
        end else begin
          hold_valid <= 1'b0;
        end
      end

      if (pop) begin
        hold_valid <= 1'b1;
        hold_byte <= pop_byte;
        hold_raw <= pop_raw;
        hold_insert <= insert;
        zero_run <= zero_run_next;
        if (pop_raw) begin
          raw_bytes <= raw_bytes - 1'b1;
        end
      end

      if (accept) begin
        acc  <= acc_shifted | placed;
        fill <= base_aligned + FillW'(q_chunk.len);
        if (q_chunk.raw) begin
          raw_bytes <= (pop && pop_raw ? raw_bytes - 1'b1 : raw_bytes) + 3'(q_chunk.len[5:3]);
        end
      end else begin
        acc  <= acc_shifted;
        fill <= base;
      end

      if (mark) begin
        saved_carry <= acc[AccW-1-:8];
        saved_fill <= fill[2:0];
        saved_zero_run <= zero_run;
        byte_count <= '0;
      end else if (out_fire) begin
        byte_count <= byte_count + 1'b1;
      end
    end
  end

  assign quiet = !q_valid && (fill < FillW'(8)) && !hold_valid && (raw_bytes == '0);
  assign carry_bits = fill[2:0];
  assign mark_bytes = byte_count;
  assign mark_bits = {byte_count, 3'b000} + AcctBitsW'(fill[2:0]) - AcctBitsW'(saved_fill);

endmodule
