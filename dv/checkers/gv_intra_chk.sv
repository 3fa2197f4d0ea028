module gv_intra_chk
  import gv_pkg::*;
  import gv_fme_pkg::*;
  import gv_intra_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        run_start,
    input logic          [   MbXW-1:0] run_mb_cols,
    input logic                        flush,
    input logic                        fme_take,
    input logic                        fme_out_valid,
    input logic                        fme_out_ready,
    input gv_mb_rec_t                  fme_out_rec,
    input logic                        dec_valid,
    input gv_fme_dec_t                 dec,
    input logic                        src_req_valid,
    input logic                        src_req_ready,
    input logic          [MbAddrW-1:0] src_req_mb_addr,
    input logic          [        4:0] src_req_row,
    input logic                        row_req_valid,
    input logic                        s2_valid,
    input logic                        s2_ready,
    input gv_mb_rec_t                  s2_rec,
    input gv_s2_dec_t                  s2_dec,
    input logic                        idle,
    input logic                        take_keep,
    input logic                        job_in_ready,
    input logic                        cost_valid,
    input logic                        cost_in_ready,
    input logic          [MbAddrW-1:0] head_mb_addr,
    input logic                        pred_valid,
    input gv_intra_tag_t               pred_tag
);

  logic out_fire;
  logic s2_fire;

  assign out_fire = fme_out_valid && fme_out_ready;
  assign s2_fire  = s2_valid && s2_ready;

  // records and decisions between fme_out and s2_out
  gv_mb_rec_t taken_rec[$];
  gv_fme_dec_t sent_dec[$];
  logic rec_match;
  logic dec_match;

  // a decision can meet its MB on s2_out in the cycle it is sent
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      taken_rec.delete();
      sent_dec.delete();
    end else begin
      logic none_sent;
      none_sent = (sent_dec.size() == 0);
      if (s2_fire && (taken_rec.size() != 0)) begin
        void'(taken_rec.pop_front());
      end
      if (s2_fire && !none_sent) begin
        void'(sent_dec.pop_front());
      end
      if (out_fire) begin
        taken_rec.push_back(fme_out_rec);
      end
      if (dec_valid && !(s2_fire && none_sent)) begin
        sent_dec.push_back(dec);
      end
    end
  end

  function automatic logic is_inter(input mb_kind_e kind);
    return (kind == MB_P_SKIP) || (kind == MB_P_L0);
  endfunction

  gv_fme_dec_t oldest_dec;
  logic oldest_valid;

  always_comb begin
    oldest_valid = (sent_dec.size() != 0) || dec_valid;
    oldest_dec = (sent_dec.size() != 0) ? sent_dec[0] : dec;
    rec_match = (taken_rec.size() != 0) && (taken_rec[0] == s2_rec);
    dec_match = oldest_valid && (oldest_dec.inter == is_inter(s2_dec.kind)) &&
        (!oldest_dec.inter ||
         ((oldest_dec.mv_x == s2_dec.mv_x) && (oldest_dec.mv_y == s2_dec.mv_y)));
  end

  // neighbours that can be available, from the record alone
  logic [MbAddrW-1:0] slice_dist;
  logic can_a;
  logic can_b;
  logic can_plane;

  assign slice_dist = s2_rec.mb_addr - s2_rec.slice_first_mb;
  assign can_a = (s2_rec.mb_x != '0) && (slice_dist != '0);
  assign can_b = (s2_rec.mb_y != '0) && (slice_dist > MbAddrW'(s2_rec.mb_x));
  assign can_plane = can_a && can_b && (slice_dist > MbAddrW'(s2_rec.mb_x) + 1'b1);

  // C from the width in MBs of the run's setup
  logic [MbAddrW-1:0] width;
  logic width_known;
  logic expect_c;

  assign expect_c = (s2_rec.mb_y != '0) && ((MbAddrW + 1)'(s2_rec.mb_x) + 1'b1 < (MbAddrW + 1)'(width))
      && ((MbAddrW + 1)'(slice_dist) + 1'b1 >= (MbAddrW + 1)'(width));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      width <= '0;
      width_known <= 1'b0;
    end else if (run_start) begin
      width <= MbAddrW'(run_mb_cols);
      width_known <= 1'b1;
    end
  end

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !fme_out_ready && !s2_valid && !src_req_valid && !row_req_valid && !dec_valid)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fme_out_ready, s2_valid, src_req_valid, row_req_valid, dec_valid, idle}
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  // handshakes
  a_s2_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && !s2_ready && !flush |=> flush || (s2_valid && $stable(
      s2_rec
  ) && $stable(
      s2_dec
  )))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_src_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      src_req_valid && !src_req_ready && !flush |=> flush || (src_req_valid && $stable(
      src_req_mb_addr
  ) && $stable(
      src_req_row
  )))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_quiet_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !fme_out_ready && !s2_valid && !dec_valid)
  else gv_chk_pkg::fail($sformatf("%m"));

  // the sub-pel unit takes no MB in a flush cycle and holds at most two
  a_take_outside_flush :
  assert property (@(posedge clk) disable iff (!rst_n) fme_take |-> !flush)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) take_keep |-> job_in_ready)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_cost_room :
  assert property (@(posedge clk) disable iff (!rst_n) cost_valid |-> cost_in_ready)
  else gv_chk_pkg::fail($sformatf("%m"));

  // costs belong to the result they are decided with
  a_cost_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> head_mb_addr == fme_out_rec.mb_addr)
  else gv_chk_pkg::fail($sformatf("%m"));

  // one decision a result taken, in order
  a_dec_follows :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |=> dec_valid || flush)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_dec_caused :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> $past(out_fire))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_dec_matches_s2 :
  assert property (@(posedge clk) disable iff (!rst_n) s2_fire && !flush |-> dec_match)
  else gv_chk_pkg::fail($sformatf("%m"));

  // the record passes unchanged
  a_rec_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) s2_fire && !flush |-> rec_match)
  else gv_chk_pkg::fail($sformatf("%m"));

  // decision rules that need no costs
  a_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |->
      (s2_dec.kind == MB_P_SKIP) || (s2_dec.kind == MB_P_L0) || (s2_dec.kind == MB_I16)
      || (s2_dec.kind == MB_I4) || (s2_dec.kind == MB_I_PCM))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_pcm_forced :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |->
      (s2_rec.force_pcm == (s2_dec.kind == MB_I_PCM))
      && (s2_rec.force_pcm || (s2_rec.pic_type != PIC_IDR) || (s2_dec.kind == MB_I16)
      || (s2_dec.kind == MB_I4)))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_inter_has_pred :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && is_inter(
      s2_dec.kind
  ) |-> s2_dec.pred_valid)
  else gv_chk_pkg::fail($sformatf("%m"));

  // an MB that pre-analysis does not flag as moving keeps its inter result
  a_not_moving_inter :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && (s2_rec.pic_type != PIC_IDR)
      && !s2_rec.moving && !s2_rec.force_pcm && s2_dec.pred_valid |-> is_inter(
      s2_dec.kind
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  // fillers: DC modes in an IDR picture, P_Skip in a P picture
  a_filler_kind :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && s2_rec.filler &&
      !s2_rec.force_pcm |-> ((s2_rec.pic_type == PIC_IDR) ? ((s2_dec.kind == MB_I16)
      && (s2_dec.i16_mode == 2'd2) && (s2_dec.chroma_mode == 2'd0)) : (s2_dec.kind == MB_P_SKIP)))
  else gv_chk_pkg::fail($sformatf("%m"));

  // chosen modes use available neighbours only
  a_i16_mode_available :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && (s2_dec.kind == MB_I16) |->
      ((s2_dec.i16_mode != 2'd0) || can_b) && ((s2_dec.i16_mode != 2'd1) || can_a)
      && ((s2_dec.i16_mode != 2'd3) || can_plane))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_chroma_mode_available :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid
      && ((s2_dec.kind == MB_I16) || (s2_dec.kind == MB_I4)) |->
      ((s2_dec.chroma_mode != 2'd1) || can_a) && ((s2_dec.chroma_mode != 2'd2) || can_b)
      && ((s2_dec.chroma_mode != 2'd3) || can_plane))
  else gv_chk_pkg::fail($sformatf("%m"));

  // S3 chooses the Intra4x4 modes, so no Intra16x16 mode goes with them
  a_i4_no_i16_mode :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && (s2_dec.kind == MB_I4) |->
      (s2_dec.i16_mode == 2'd0))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_c_avail :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && width_known |->
      (s2_dec.c_avail == expect_c))
  else gv_chk_pkg::fail($sformatf("%m"));

  // the predictor reads the chroma source rows by the low three bits of the
  // block number, so a chroma block above 7 would alias another block
  a_pred_block_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pred_valid && pred_tag.phase[2] |->
      !pred_tag.blk[3])
  else gv_chk_pkg::fail($sformatf("%m"));

  // idle
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !s2_valid && !src_req_valid)
  else gv_chk_pkg::fail($sformatf("%m"));

endmodule
