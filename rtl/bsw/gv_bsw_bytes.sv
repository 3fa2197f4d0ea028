module gv_bsw_bytes
  import gv_pkg::*;
  import gv_bsw_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            start,
    input  logic           [          31:0] start_ptr,
    input  logic           [     AddrW-1:0] ring_base,
    input  logic           [     AddrW-1:0] ring_size,
    input  logic                            in_valid,
    output logic                            in_ready,
    input  gv_chunk_t                       in_chunk,
    output logic                            mb_bits_valid,
    output logic           [           5:0] mb_bits,
    input  logic                            discard,
    input  logic                            mark,
    input  logic                            restore,
    output logic                            quiet,
    output logic           [           2:0] carry_bits,
    output logic           [ByteCountW-1:0] mark_bytes,
    output logic           [ AcctBitsW-1:0] mark_bits,
    output logic                            stage_empty,
    input  logic                            flush,
    output logic                            flushed,
    output logic           [          31:0] write_ptr,
    output logic                            fatal,
           gv_wr_if.client                  wr
);

  logic       pack_out_valid;
  logic       pack_out_ready;
  logic [7:0] pack_out_byte;
  logic       stage_out_valid;
  logic       stage_out_ready;
  logic [7:0] stage_out_byte;

  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker only
  logic       pack_out_raw;
  logic       ring_idle;
  // verilator lint_on UNUSEDSIGNAL

  gv_bsw_pack u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (start),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_chunk     (in_chunk),
      .mb_bits_valid(mb_bits_valid),
      .mb_bits      (mb_bits),
      .out_valid    (pack_out_valid),
      .out_ready    (pack_out_ready),
      .out_byte     (pack_out_byte),
      .out_raw      (pack_out_raw),
      .mark         (mark),
      .restore      (restore),
      .quiet        (quiet),
      .carry_bits   (carry_bits),
      .mark_bytes   (mark_bytes),
      .mark_bits    (mark_bits)
  );

  gv_bsw_stage #(
      .Depth(StageBytes)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pack_out_valid),
      .in_ready (pack_out_ready),
      .in_byte  (pack_out_byte),
      .discard  (discard),
      .commit   (mark),
      .rollback (restore),
      .out_valid(stage_out_valid),
      .out_ready(stage_out_ready),
      .out_byte (stage_out_byte),
      .empty    (stage_empty)
  );

  gv_bsw_ring u_ring (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .start_ptr(start_ptr),
      .ring_base(ring_base),
      .ring_size(ring_size),
      .in_valid (stage_out_valid),
      .in_ready (stage_out_ready),
      .in_byte  (stage_out_byte),
      .flush    (flush),
      .flushed  (flushed),
      .write_ptr(write_ptr),
      .fatal    (fatal),
      .idle     (ring_idle),
      .wr       (wr)
  );

endmodule
