module gv_issue_s2
  import gv_pkg::*;
  import gv_ime_pkg::*;
  import gv_fme_pkg::*;
#(
    parameter int unsigned CtxDepth = 4
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        flush,
    input  logic        run_start,
    input  logic        run_window,
    input  logic        pic_start,
    // contexts of the MBs issued to S1
    input  logic        ctx_push,
    input  gv_fme_ctx_t ctx_in,
    output logic        ctx_room,
           gv_mb_if.dst ime_out,
    input  gv_ime_res_t ime_res,
    output logic        s2_adv_valid,
    input  logic        s2_adv_ready,
    input  logic        s2_bad,
    output logic        s2_release,
           gv_mb_if.src s2_mb,
    output gv_ime_res_t s2_ime_res,
    output gv_fme_ctx_t s2_ctx,
    output logic        busy
);

  localparam int unsigned CtxW = $bits(gv_fme_ctx_t);
  localparam int unsigned CountW = $clog2(CtxDepth + 1);

  logic                    window_q;
  logic                    adv_q;
  logic                    adv_for_head_q;
  logic                    advanced_q;
  logic                    banked_q;
  logic                    bank_ok_q;

  logic                    ctx_valid;
  logic                    ctx_pop;
  logic                    ctx_in_ready;
  logic       [  CtxW-1:0] ctx_out;
  logic       [CountW-1:0] ctx_count;

  logic                    head;
  logic                    open;
  logic                    need_adv;
  logic                    adv_fire;
  logic                    mb_fire;
  logic                    needs;
  logic                    idr;
  logic                    row_filler;
  gv_mb_rec_t              rec;

  // contexts wait here from the S1 handshake to the S2 handshake
  gv_fifo #(
      .Width(CtxW),
      .Depth(CtxDepth)
  ) u_ctx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .in_valid (ctx_push),
      .in_ready (ctx_in_ready),
      .in_data  (ctx_in),
      .out_valid(ctx_valid),
      .out_ready(ctx_pop),
      .out_data (ctx_out),
      .count    (ctx_count)
  );

  assign ctx_room = ctx_in_ready;
  assign s2_ctx = ctx_out;

  // gate
  assign head = ime_out.valid && ctx_valid;
  assign open = window_q ? advanced_q : !adv_q;
  assign need_adv = window_q && head && !advanced_q && !adv_for_head_q;
  assign adv_fire = adv_q && s2_adv_ready;

  assign s2_mb.valid = rst_n && head && open && !flush;
  assign s2_mb.rec = rec;
  assign s2_ime_res = ime_res;
  assign ime_out.ready = rst_n && s2_mb.ready && ctx_valid && open && !flush;
  assign mb_fire = s2_mb.valid && s2_mb.ready;
  assign ctx_pop = mb_fire;

  assign s2_adv_valid = rst_n && adv_q;
  // every MB of S2 is released by the advance of the next one, and the window
  // never needs the last MB of a run released (its start clears the slots)
  assign s2_release = 1'b0;

  // read errors of the S2 window, and the rest of the row after a filler; an
  // IDR picture takes the MB out of pre-analysis instead
  assign idr = (ime_out.rec.pic_type == PIC_IDR);
  assign needs = window_q && s2_bad && !idr;

  always_comb begin
    rec = ime_out.rec;
    rec.filler = ime_out.rec.filler || (!ime_out.rec.force_pcm && (needs || row_filler));
    rec.unanalysed = ime_out.rec.unanalysed || (window_q && s2_bad && idr);
  end

  gv_issue_fill u_fill (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (pic_start),
      .look_x (ime_out.rec.mb_x),
      .look_y (ime_out.rec.mb_y),
      .covered(row_filler),
      .mark   (mb_fire && (needs || ime_out.rec.filler)),
      .mark_x (ime_out.rec.mb_x),
      .mark_y (ime_out.rec.mb_y)
  );

  assign busy = adv_q || advanced_q || (ctx_count != '0);

  // a pending advance cannot be withdrawn, so a flush leaves it in place and
  // an advance that completes after the next start is kept for that run's
  // first MB
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_q <= 1'b0;
      adv_q <= 1'b0;
      adv_for_head_q <= 1'b0;
      advanced_q <= 1'b0;
      banked_q <= 1'b0;
      bank_ok_q <= 1'b0;
    end else begin
      if (adv_fire) begin
        adv_q <= 1'b0;
        if (adv_for_head_q) begin
          adv_for_head_q <= 1'b0;
          advanced_q <= 1'b1;
        end else if (bank_ok_q && !flush && !run_start) begin
          banked_q <= 1'b1;
        end
      end else if (need_adv && !flush && (adv_q || s2_mb.ready)) begin
        if (banked_q) begin
          banked_q   <= 1'b0;
          advanced_q <= 1'b1;
        end else begin
          adv_q <= 1'b1;
          adv_for_head_q <= 1'b1;
        end
      end

      if (mb_fire) begin
        advanced_q <= 1'b0;
      end

      if (flush) begin
        adv_for_head_q <= 1'b0;
        advanced_q <= 1'b0;
        bank_ok_q <= 1'b0;
      end

      if (run_start) begin
        window_q <= run_window;
        bank_ok_q <= run_window;
        banked_q <= 1'b0;
        adv_for_head_q <= 1'b0;
        advanced_q <= 1'b0;
      end
    end
  end

endmodule
