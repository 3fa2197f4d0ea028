module gv_dbf_chk
  import gv_pkg::*;
  import gv_dbf_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      pic_valid,
    input logic                      pic_ready,
    input gv_pic_t                   pic,
    input logic                      mb_valid,
    input logic                      mb_ready,
    input gv_dbf_mb_t                mb_rec,
    input logic                      pix_re,
    input logic                      req_valid,
    input logic                      req_ready,
    input gv_wr_req_t                req,
    input logic                      wvalid,
    input logic                      wready,
    input logic       [AxiDataW-1:0] wdata,
    input logic       [AxiStrbW-1:0] wstrb,
    input logic                      wlast,
    input logic                      bvalid,
    input logic                      pic_done,
    input logic                      idle,
    input logic                      mb_start,
    input logic                      mb_busy,
    input logic                      write_stall,
    input logic                      row_advance,
    input logic       [ StrideW-1:0] stride,
    input logic       [   AddrW-1:0] luma_row_addr,
    input logic       [   AddrW-1:0] chroma_row_addr,
    input logic       [   AddrW-1:0] luma_top_next,
    input logic       [   AddrW-1:0] luma_row_next,
    input logic       [   AddrW-1:0] chroma_top_next,
    input logic       [   AddrW-1:0] chroma_row_next
);

  localparam int unsigned PageBytes = 4096;
  localparam int unsigned BytesPerMb = 384;

  // open picture
  logic open;
  longint unsigned base;
  longint unsigned limit;
  int unsigned cols;
  int unsigned rows;
  int unsigned next_x;
  int unsigned next_y;
  longint unsigned bytes_written;
  int unsigned outstanding;
  int unsigned mb_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      next_x <= 0;
      next_y <= 0;
      bytes_written <= 0;
      outstanding <= 0;
      mb_cycles <= 0;
    end else begin
      automatic int unsigned x = next_x;
      automatic int unsigned y = next_y;
      automatic longint unsigned written = bytes_written;

      if (pic_valid && pic_ready) begin
        if (open) begin
          gv_chk_pkg::fail($sformatf("%m: picture accepted while one is open"));
        end
        open <= 1'b1;
        base <= longint'(pic.recon_base);
        cols <= int'(pic.mb_cols);
        // height from the low bits, as the unit takes it
        rows <= int'(MbYW'(pic.mb_rows - 1'b1)) + 1;
        limit <= longint'(pic.recon_base)
            + longint'(pic.recon_stride) * 24 * (longint'(MbYW'(pic.mb_rows - 1'b1)) + 1);
        x = 0;
        y = 0;
        written = 0;
      end

      // raster order and record rules
      if (mb_valid && mb_ready) begin
        if (!open || int'(mb_rec.mb_x) != x || int'(mb_rec.mb_y) != y) begin
          gv_chk_pkg::fail(
              $sformatf(
              "%m: MB (%0d, %0d) out of order, expected (%0d, %0d)", mb_rec.mb_x, mb_rec.mb_y, x, y
              ));
        end
        if (mb_rec.left_avail != (mb_rec.mb_x != '0)
            || mb_rec.top_avail != (mb_rec.mb_y != '0)) begin
          gv_chk_pkg::fail($sformatf("%m: MB (%0d, %0d) availability flags", x, y));
        end
        if (mb_rec.pcm && (mb_rec.qp != '0 || !mb_rec.intra)) begin
          gv_chk_pkg::fail($sformatf("%m: I_PCM MB (%0d, %0d) with QP %0d", x, y, mb_rec.qp));
        end
        if (x + 1 == cols) begin
          x = 0;
          y++;
        end else begin
          x++;
        end
      end

      // write range and burst shape
      if (req_valid && req_ready) begin
        if (!open || longint'(req.addr) < base || longint'(req.addr) + longint'(BeatBytes) > limit) begin
          gv_chk_pkg::fail($sformatf("%m: write at %h outside the picture", req.addr));
        end
        outstanding <= outstanding + 1 - (bvalid ? 1 : 0);
      end else if (bvalid) begin
        if (outstanding == 0) begin
          gv_chk_pkg::fail($sformatf("%m: write response with none outstanding"));
        end
        outstanding <= outstanding - 1;
      end

      if (wvalid && wready) begin
        written += $countones(wstrb);
      end

      // whole picture written once
      if (pic_done) begin
        if (written != longint'(BytesPerMb) * cols * rows) begin
          gv_chk_pkg::fail(
              $sformatf(
              "%m: picture wrote %0d bytes, expected %0d", written, BytesPerMb * cols * rows));
        end
        if (x != 0 || y != rows) begin
          gv_chk_pkg::fail($sformatf("%m: picture done after %0d rows and %0d MBs", y, x));
        end
        open <= 1'b0;
      end

      // cycle budget per MB, write backpressure excluded
      if (mb_start) begin
        mb_cycles <= 1;
      end else if (mb_busy && !write_stall) begin
        mb_cycles <= mb_cycles + 1;
        if (mb_cycles + 1 > MbBudget) begin
          gv_chk_pkg::fail($sformatf("%m: MB (%0d, %0d) over %0d cycles", x, y, MbBudget));
        end
      end

      next_x <= x;
      next_y <= y;
      bytes_written <= written;
    end
  end

  // handshakes held low in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !pic_ready && !mb_ready && !pix_re && !req_valid
      && !wvalid)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_pic_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pic_valid && !pic_ready |=> pic_valid && $stable(
      pic
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_mb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mb_valid && !mb_ready |=> mb_valid && $stable(
      mb_rec
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_pix_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) pix_re |-> mb_valid)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req.beats == 5'd1 && req.addr[3:0] == '0
      && int'(req.addr[11:0]) + int'(req.beats) * BeatBytes <= PageBytes)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_beat_shape :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wlast && (&wstrb))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n) pic_done |-> outstanding == 0 && open)
  else gv_chk_pkg::fail($sformatf("%m"));

  // the next MB row's addresses are summed over two cycles, so they must have
  // settled from the current row's addresses by the time a new row starts
  logic [AddrW-1:0] stride_wide;
  assign stride_wide = AddrW'(stride);

  a_next_row_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_advance |-> luma_top_next == luma_row_addr + 13 * stride_wide
      && luma_row_next == luma_row_addr + 16 * stride_wide
      && chroma_top_next == chroma_row_addr + 7 * stride_wide
      && chroma_row_next == chroma_row_addr + 8 * stride_wide)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_idle_closed :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !req_valid && !wvalid)
  else gv_chk_pkg::fail($sformatf("%m"));

endmodule
