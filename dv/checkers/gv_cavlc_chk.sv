module gv_cavlc_chk
  import gv_pkg::*;
#(
    parameter int unsigned ItemDepth  = 3,
    parameter int unsigned ChunkDepth = 512,
    parameter int unsigned MaxPending = 64
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             syn_valid,
    input logic                             syn_ready,
    input gv_mb_syntax_t                    syn,
    input logic                             bits_valid,
    input logic                             bits_ready,
    input logic          [       31:0]      bits,
    input logic          [        5:0]      len,
    input logic                             align,
    input logic                             mb_last,
    input gv_mb_rec_t                       rec,
    input mb_kind_e                         mb_kind,
    input logic          [MbBitsW-1:0]      mb_bits,
    input gv_tc_edge_t                      tc,
    input logic          [        3:0][3:0] i4_bottom,
    input logic                             item_push,
    input logic          [        1:0]      item_count,
    input logic                             chunk_we,
    input logic          [        9:0]      chunk_occupancy,
    input logic          [        8:0]      chunk_wr_ptr,
    input logic          [        8:0]      chunk_wr_ptr_inc
);

  localparam int unsigned PendingW = $clog2(MaxPending + 1);

  logic accept;
  logic in_mb;
  logic [MbBitsW-1:0] bit_sum;
  logic [MbBitsW-1:0] first_mb_bits;
  gv_mb_rec_t first_rec;
  mb_kind_e first_kind;
  gv_tc_edge_t first_tc;
  logic [3:0][3:0] first_i4_bottom;
  logic aligned_seen;
  logic [PendingW-1:0] pending;

  assign accept = bits_valid && bits_ready;

  // MBs taken from the level buffer and not yet finished at the output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      case ({
        syn_valid && syn_ready, accept && mb_last
      })
        2'b10:   pending <= pending + 1'b1;
        2'b01:   pending <= pending - 1'b1;
        default: pending <= pending;
      endcase
    end
  end

  // fields of the first chunk of the current MB
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_mb <= 1'b0;
      bit_sum <= '0;
      aligned_seen <= 1'b0;
      first_mb_bits <= '0;
      first_rec <= '0;
      first_kind <= MB_P_SKIP;
      first_tc <= '0;
      first_i4_bottom <= '0;
    end else if (accept) begin
      if (mb_last) begin
        in_mb <= 1'b0;
        bit_sum <= '0;
        aligned_seen <= 1'b0;
      end else begin
        in_mb <= 1'b1;
        bit_sum <= bit_sum + MbBitsW'(len);
        aligned_seen <= aligned_seen || align;
      end
      if (!in_mb) begin
        first_mb_bits <= mb_bits;
        first_rec <= rec;
        first_kind <= mb_kind;
        first_tc <= tc;
        first_i4_bottom <= i4_bottom;
      end
    end
  end

  // level buffer handshake
  a_syn_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && syn_valid && !syn_ready |=> syn_valid && $stable(
      syn
  ));

  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && syn_ready |-> syn_valid);

  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && syn_ready |=> !syn_ready);

  // bit chunk handshake
  a_bits_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && bits_valid && !bits_ready |=> bits_valid && $stable(
      bits
  ) && $stable(
      len
  ) && $stable(
      align
  ) && $stable(
      mb_last
  ) && $stable(
      rec
  ) && $stable(
      mb_kind
  ) && $stable(
      mb_bits
  ) && $stable(
      tc
  ) && $stable(
      i4_bottom
  ));

  a_len_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && bits_valid && (mb_kind != MB_P_SKIP) |-> (len >= 6'd1) && (len <= 6'd32));

  a_skip_chunk :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && bits_valid && (mb_kind == MB_P_SKIP) |-> (len == '0) && mb_last && (mb_bits == '0)
        && (tc == '0) && !in_mb);

  a_bits_right_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && bits_valid && (len < 6'd32) |-> (bits >> len) == '0);

  // one mb_last per MB taken from the level buffer
  a_mb_last_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && accept && mb_last |-> (pending != '0) || (syn_valid && syn_ready));

  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> pending < PendingW'(MaxPending));

  // MB fields hold over every chunk of the MB
  a_mb_fields_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && bits_valid && in_mb |-> (mb_bits == first_mb_bits) && (rec == first_rec)
        && (mb_kind == first_kind) && (tc == first_tc) && (i4_bottom == first_i4_bottom));

  a_mb_bits_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && accept && mb_last |-> (bit_sum + MbBitsW'(len)) == mb_bits);

  a_align_pcm_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && bits_valid && align |-> (mb_kind == MB_I_PCM) && !aligned_seen);

  // levels within the clamp of S3, beyond which CAVLC codes them wrongly; the
  // scan unit's own strobe and level are reached upwards from the bound instance
  logic level_strobe;
  logic signed [LevelW-1:0] level_read;

  assign level_strobe = u_scan.tag_valid;
  assign level_read   = u_scan.level_in;

  a_level_clamp :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && level_strobe |-> (level_read >= -LevelClamp) && (level_read <= LevelClamp));

  // internal buffers
  a_item_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && item_push |-> item_count < 2'(ItemDepth));

  a_chunk_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && chunk_we |-> chunk_occupancy < 10'(ChunkDepth));

  // the chunk pointer's successor register always holds the pointer plus one
  a_chunk_ptr_next :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_wr_ptr_inc == chunk_wr_ptr + 9'd1);

endmodule
