module gv_bsw_pack_fv
  import gv_pkg::*;
  import gv_bsw_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        in_valid,
    input logic [31:0] in_bits,
    input logic [ 5:0] in_len,
    input logic        in_align,
    input logic        in_raw,
    input logic        out_ready,
    input logic        mark_req,
    input logic        restore_req
);

  gv_chunk_t chunk;
  logic in_ready;
  logic mb_bits_valid;
  logic [5:0] mb_bits;
  logic out_valid;
  logic [7:0] out_byte;
  logic out_raw;
  logic quiet;
  logic [2:0] carry_bits;
  logic [ByteCountW-1:0] mark_bytes;
  logic [AcctBitsW-1:0] mark_bits;
  logic mark;
  logic restore;

  // raw chunks are whole bytes, as the header generator sends them
  always_comb begin
    chunk.bits = in_bits;
    chunk.len  = in_raw ? {in_len[5:3], 3'b000} : ((in_len > 6'd32) ? 6'd32 : in_len);
    if (in_raw && in_len[5]) chunk.len = 6'd32;
    chunk.align = in_align && !in_raw;
    chunk.raw = in_raw;
    chunk.mb = 1'b0;
  end

  // commit points only when the packer is quiet, as in the writer
  assign mark = mark_req && quiet && !in_valid;
  assign restore = restore_req && quiet && !mark_req && !in_valid;

  gv_bsw_pack u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (1'b0),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_chunk     (chunk),
      .mb_bits_valid(mb_bits_valid),
      .mb_bits      (mb_bits),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_byte     (out_byte),
      .out_raw      (out_raw),
      .mark         (mark),
      .restore      (restore),
      .quiet        (quiet),
      .carry_bits   (carry_bits),
      .mark_bytes   (mark_bytes),
      .mark_bits    (mark_bits)
  );

  // the proof starts in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // forbidden three-byte patterns in the output; a restore takes the bytes
  // since the last mark back, so the observer state goes back with them
  logic [1:0] zero_run;
  logic escaped;
  logic [1:0] saved_zero_run;
  logic saved_escaped;
  logic byte_out;
  assign byte_out = out_valid && out_ready && !out_raw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zero_run <= '0;
      escaped <= 1'b0;
      saved_zero_run <= '0;
      saved_escaped <= 1'b0;
    end else if (mark) begin
      saved_zero_run <= zero_run;
      saved_escaped  <= escaped;
    end else if (restore) begin
      zero_run <= saved_zero_run;
      escaped  <= saved_escaped;
    end else if (out_valid && out_ready) begin
      escaped <= byte_out && (zero_run == 2'd2) && (out_byte == 8'h03);
      if (out_raw || out_byte != 8'h00) begin
        zero_run <= '0;
      end else if (zero_run != 2'd2) begin
        zero_run <= zero_run + 1'b1;
      end
    end
  end

`ifdef PROVE_EP
  always_ff @(posedge clk) begin
    if (rst_n && byte_out && zero_run == 2'd2) begin
      assert (out_byte >= 8'h03);
    end
    if (rst_n && byte_out && escaped) begin
      assert (out_byte <= 8'h03);
    end
  end
`endif

  // accounted bits against emitted bits
  logic [15:0] emitted_since_mark;
  logic [15:0] committed_bytes;
  logic [18:0] accounted_bits;
  logic [18:0] accounted_next;
  assign accounted_next = accounted_bits + 19'(mark_bits);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emitted_since_mark <= '0;
      committed_bytes <= '0;
      accounted_bits <= '0;
    end else begin
      if (mark) begin
        committed_bytes <= committed_bytes + emitted_since_mark;
        emitted_since_mark <= '0;
        accounted_bits <= accounted_next;
      end else if (restore) begin
        emitted_since_mark <= '0;
      end else if (out_valid && out_ready) begin
        emitted_since_mark <= emitted_since_mark + 1'b1;
      end
    end
  end

`ifdef PROVE_ACCT
  always_ff @(posedge clk) begin
    if (rst_n && mark) begin
      assert (accounted_next == {committed_bytes + emitted_since_mark, 3'b000} + 19'(carry_bits));
    end
    if (rst_n) begin
      assert (emitted_since_mark == mark_bytes);
    end
  end
`endif

endmodule
