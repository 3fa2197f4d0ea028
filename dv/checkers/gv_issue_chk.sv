module gv_issue_chk
  import gv_pkg::*;
  import gv_ime_pkg::*;
  import gv_fme_pkg::*;
#(
    parameter int unsigned CtxDepth = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       run_start,
    input logic         [   MbXW-1:0] run_mb_cols,
    input logic         [MbRowsW-1:0] run_mb_rows,
    input logic         [MbAddrW-1:0] run_mb_addr,
    input logic         [   MbXW-1:0] run_mb_x,
    input logic         [   MbYW-1:0] run_mb_y,
    input logic                       run_first_in_slice,
    input logic                       run_force_pcm,
    input logic                       run_window,
    input logic                       run_stop,
    input logic                       flush,
    input logic         [ EpochW-1:0] epoch,
    input logic                       commit_valid,
    input commit_kind_e               commit_kind,
    input logic         [MbAddrW-1:0] commit_mb_addr,
    input logic                       qp_req_valid,
    input logic                       qp_req_ready,
    input logic         [   MbYW-1:0] qp_row,
    input logic                       nbr_req_valid,
    input logic                       s1_adv_valid,
    input logic                       s1_adv_ready,
    input logic                       src_bad,
    input logic                       s1_bad,
    input logic                       s2_bad,
    input logic                       s1_valid,
    input logic                       s1_ready,
    input gv_mb_rec_t                 s1_rec,
    input gv_ime_ctx_t                s1_ctx,
    input logic                       ime_out_valid,
    input gv_mb_rec_t                 ime_rec,
    input logic                       ime_out_ready,
    input logic                       s2_adv_valid,
    input logic                       s2_adv_ready,
    input logic                       s2_valid,
    input logic                       s2_ready,
    input gv_mb_rec_t                 s2_rec,
    input gv_ime_res_t                s2_res,
    input gv_fme_ctx_t                s2_ctx,
    input logic                       idle
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int DecideLead = 7;

  logic s1_fire;
  logic s2_fire;
  logic s1_adv_fire;
  logic s2_adv_fire;

  assign s1_fire = s1_valid && s1_ready;
  assign s2_fire = s2_valid && s2_ready;
  assign s1_adv_fire = s1_adv_valid && s1_adv_ready;
  assign s2_adv_fire = s2_adv_valid && s2_adv_ready;

  // run and commit pointer, followed from the ports
  logic running;
  logic window;
  int unsigned cols;
  int unsigned rows;
  int next_addr;
  int next_x;
  int next_y;
  logic first_mb;
  logic first_in_slice;
  logic force_pcm;
  int slice_first;
  int committed;
  int unsigned s1_advances;
  int unsigned s1_issued;
  int unsigned s2_advances;
  int unsigned s2_passed;
  gv_fme_ctx_t pending_ctx[$];
  int pending_addr[$];

  // first MB of each row that needed failed data at S1 and at S2, since the
  // picture started
  localparam int NoFiller = MaxMbCols;
  int first_s1[MaxMbRows];
  int first_s2[MaxMbRows];
  logic pic_start;
  logic s1_needs;
  logic s2_needs;
  logic s1_rest;
  logic s2_rest;
  gv_mb_rec_t s2_in;
  gv_mb_rec_t s2_out;

  assign pic_start = run_start && (run_mb_addr == '0) && !run_force_pcm;
  assign s1_needs  = src_bad || (window && s1_bad);
  assign s2_needs  = (window && s2_bad) || ime_rec.filler;
  assign s1_rest   = int'(s1_rec.mb_x) >= first_s1[s1_rec.mb_y];
  assign s2_rest   = int'(ime_rec.mb_x) >= first_s2[ime_rec.mb_y];

  always_comb begin
    s2_in = ime_rec;
    s2_out = s2_rec;
    s2_in.filler = 1'b0;
    s2_out.filler = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) begin
      for (int row = 0; row < MaxMbRows; row++) begin
        first_s1[row] <= NoFiller;
        first_s2[row] <= NoFiller;
      end
    end else begin
      if (s1_fire && s1_needs && int'(s1_rec.mb_x) < first_s1[s1_rec.mb_y]) begin
        first_s1[s1_rec.mb_y] <= int'(s1_rec.mb_x);
      end
      if (s2_fire && s2_needs && int'(ime_rec.mb_x) < first_s2[ime_rec.mb_y]) begin
        first_s2[ime_rec.mb_y] <= int'(ime_rec.mb_x);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      window <= 1'b0;
      cols <= 0;
      rows <= 0;
      next_addr <= 0;
      next_x <= 0;
      next_y <= 0;
      first_mb <= 1'b0;
      first_in_slice <= 1'b0;
      force_pcm <= 1'b0;
      slice_first <= 0;
      committed <= 0;
      s1_advances <= 0;
      s1_issued <= 0;
      s2_advances <= 0;
      s2_passed <= 0;
      pending_ctx.delete();
      pending_addr.delete();
    end else begin
      if (commit_valid && (commit_kind == COMMIT_OK) && (int'(commit_mb_addr) == committed)) begin
        committed <= committed + 1;
      end else if (commit_valid && ((commit_kind == COMMIT_REPLAY_CAP) ||
                                    (commit_kind == COMMIT_REPLAY_PCM))) begin
        committed <= int'(commit_mb_addr);
      end

      if (s1_adv_fire) s1_advances <= s1_advances + 1;
      if (s2_adv_fire) s2_advances <= s2_advances + 1;

      if (s1_fire) begin
        first_mb  <= 1'b0;
        s1_issued <= s1_issued + 1;
        next_addr <= next_addr + 1;
        if (next_x == int'(cols) - 1) begin
          next_x <= 0;
          next_y <= next_y + 1;
          if (next_y == int'(rows) - 1) running <= 1'b0;
        end else begin
          next_x <= next_x + 1;
        end
        pending_ctx.push_back('{s1_ctx.above, s1_ctx.above_right, s1_ctx.above_left});
        pending_addr.push_back(int'(s1_rec.mb_addr));
      end
      if (s2_fire) begin
        s2_passed <= s2_passed + 1;
        if (pending_ctx.size() != 0) begin
          void'(pending_ctx.pop_front());
          void'(pending_addr.pop_front());
        end
      end

      if (flush || run_stop) running <= 1'b0;
      if (flush) begin
        pending_ctx.delete();
        pending_addr.delete();
      end

      if (run_start) begin
        running <= 1'b1;
        window <= run_window;
        cols <= run_mb_cols;
        rows <= run_mb_rows;
        next_addr <= int'(run_mb_addr);
        next_x <= int'(run_mb_x);
        next_y <= int'(run_mb_y);
        first_mb <= 1'b1;
        first_in_slice <= run_first_in_slice;
        force_pcm <= run_force_pcm;
        if (run_first_in_slice) slice_first <= int'(run_mb_addr);
        committed   <= int'(run_mb_addr);
        s1_advances <= 0;
        s1_issued   <= 0;
        s2_advances <= 0;
        s2_passed   <= 0;
      end
    end
  end

  function automatic logic nbr_ok(input gv_ime_nbr_t nbr, input logic avail);
    return (nbr.avail == avail) && (avail || (!nbr.inter && nbr.mv_x == '0 && nbr.mv_y == '0));
  endfunction

  // availability of the above neighbours of the MB offered to S1
  int   above_addr;
  logic avail_b;
  logic avail_c;
  logic avail_d;
  assign above_addr = int'(s1_rec.mb_addr) - int'(cols);
  assign avail_b = (s1_rec.mb_y != '0) && (above_addr >= slice_first);
  assign avail_c = (s1_rec.mb_y != '0) && (int'(s1_rec.mb_x) + 1 < int'(cols)) &&
      (above_addr + 1 >= slice_first);
  assign avail_d = (s1_rec.mb_y != '0) && (s1_rec.mb_x != '0) && (above_addr - 1 >= slice_first);

  // nothing is offered in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s1_adv_valid && !s1_valid && !ime_out_ready &&
                   !s2_adv_valid && !s2_valid && !qp_req_valid && !nbr_req_valid)
  else gv_chk_pkg::fail($sformatf("%m: a_reset_quiet"));

  // handshakes
  a_s1_adv_hold :
  assert property (s1_adv_valid && !s1_adv_ready |=> s1_adv_valid)
  else gv_chk_pkg::fail($sformatf("%m: a_s1_adv_hold"));
  a_s2_adv_hold :
  assert property (s2_adv_valid && !s2_adv_ready |=> s2_adv_valid)
  else gv_chk_pkg::fail($sformatf("%m: a_s2_adv_hold"));
  a_qp_hold :
  assert property (qp_req_valid && !qp_req_ready |=> qp_req_valid && $stable(qp_row))
  else gv_chk_pkg::fail($sformatf("%m: a_qp_hold"));
  a_s1_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush || run_stop || run_start)
                   s1_valid && !s1_ready |=> s1_valid && $stable(
      s1_rec
  ) && $stable(
      s1_ctx
  ))
  else gv_chk_pkg::fail($sformatf("%m: a_s1_hold"));
  a_s2_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   s2_valid && !s2_ready |=> s2_valid && $stable(
      s2_rec
  ) && $stable(
      s2_res
  ) && $stable(
      s2_ctx
  ))
  else gv_chk_pkg::fail($sformatf("%m: a_s2_hold"));
  a_s2_pass :
  assert property (s2_fire |-> ime_out_valid && ime_out_ready)
  else gv_chk_pkg::fail($sformatf("%m: a_s2_pass"));
  a_ime_take :
  assert property (ime_out_valid && ime_out_ready |-> s2_fire)
  else gv_chk_pkg::fail($sformatf("%m: a_ime_take"));

  // raster order inside a run
  a_s1_running :
  assert property (s1_fire |-> running)
  else gv_chk_pkg::fail($sformatf("%m: a_s1_running"));
  a_s1_order :
  assert property (s1_fire |-> int'(s1_rec.mb_addr) == next_addr && int'(s1_rec.mb_x) == next_x &&
                   int'(s1_rec.mb_y) == next_y)
  else
    gv_chk_pkg::fail($sformatf(
                     "%m: a_s1_order, MB %0d issued, %0d expected", s1_rec.mb_addr, next_addr));
  a_s1_record :
  assert property (s1_fire |-> s1_rec.epoch == epoch && int'(s1_rec.slice_first_mb) == slice_first &&
                   s1_rec.first_in_slice == (first_mb && first_in_slice) &&
                   s1_rec.force_pcm == (first_mb && force_pcm) && !s1_rec.still &&
                   !s1_rec.moving && !s1_rec.roi && s1_rec.zero_sad == '0 && s1_rec.mv_x == '0 &&
                   s1_rec.mv_y == '0)
  else gv_chk_pkg::fail($sformatf("%m: a_s1_record"));
  a_s1_avail :
  assert property (s1_fire |-> nbr_ok(
      s1_ctx.above, avail_b
  ) && nbr_ok(
      s1_ctx.above_right, avail_c
  ) && nbr_ok(
      s1_ctx.above_left, avail_d
  ))
  else gv_chk_pkg::fail($sformatf("%m: a_s1_avail, MB %0d", s1_rec.mb_addr));

  // fillers: an MB that needs failed data and the rest of its row, never a
  // forced I_PCM MB; S2 adds its own window to what S1 found
  a_s1_filler :
  assert property (s1_fire |-> s1_rec.filler == (!s1_rec.force_pcm && (s1_needs || s1_rest)))
  else gv_chk_pkg::fail($sformatf("%m: a_s1_filler, MB %0d", s1_rec.mb_addr));
  a_s2_filler :
  assert property (s2_fire |-> s2_rec.filler == (!ime_rec.force_pcm && (s2_needs || s2_rest)))
  else gv_chk_pkg::fail($sformatf("%m: a_s2_filler, MB %0d", s2_rec.mb_addr));
  a_s2_record :
  assert property (s2_fire |-> s2_out == s2_in)
  else gv_chk_pkg::fail($sformatf("%m: a_s2_record, MB %0d", s2_rec.mb_addr));

  // commit interlock
  a_interlock :
  assert property (s1_fire |-> int'(s1_rec.mb_addr) - int'(cols) + 1 < committed)
  else
    gv_chk_pkg::fail(
        $sformatf("%m: a_interlock, MB %0d issued with %0d committed", s1_rec.mb_addr, committed));

  // A row QP is asked for only once the MB that decides it (DecideLead MBs
  // before the row's first MB) has committed, so a replay never needs an
  // answer that waits for the replayed MBs.
  a_qp_lag :
  assert property (qp_req_valid && !$past(
      qp_req_valid
  ) |-> int'(qp_row) * int'(cols) - DecideLead < committed)
  else
    gv_chk_pkg::fail($sformatf(
                     "%m: a_qp_lag, row %0d asked for with %0d committed", qp_row, committed));

  // window advances: one per MB, and only while the stage is idle
  a_s1_adv_idle :
  assert property (s1_adv_fire && !flush |-> s1_ready)
  else gv_chk_pkg::fail($sformatf("%m: a_s1_adv_idle"));
  a_s1_adv_apart :
  assert property (s1_adv_valid |-> !s1_valid)
  else gv_chk_pkg::fail($sformatf("%m: a_s1_adv_apart"));
  a_s2_adv_idle :
  assert property (s2_adv_fire && !flush |-> s2_ready)
  else gv_chk_pkg::fail($sformatf("%m: a_s2_adv_idle"));
  a_s2_adv_apart :
  assert property (s2_adv_valid |-> !s2_valid)
  else gv_chk_pkg::fail($sformatf("%m: a_s2_adv_apart"));
  a_s1_adv_count :
  assert property (window && s1_fire |-> s1_advances == s1_issued + 1)
  else gv_chk_pkg::fail($sformatf("%m: a_s1_adv_count"));
  a_s2_adv_count :
  assert property (window && s2_fire |-> s2_advances == s2_passed + 1)
  else gv_chk_pkg::fail($sformatf("%m: a_s2_adv_count"));

  // context queue between the two handshakes
  a_ctx_overflow :
  assert property (s1_fire |-> pending_ctx.size() < CtxDepth)
  else gv_chk_pkg::fail($sformatf("%m: a_ctx_overflow"));
  a_ctx_underflow :
  assert property (ime_out_valid || s2_fire |-> pending_ctx.size() != 0)
  else gv_chk_pkg::fail($sformatf("%m: a_ctx_underflow"));
  a_ctx_match :
  assert property (s2_fire && pending_ctx.size() != 0 |-> s2_ctx == pending_ctx[0] &&
                   int'(s2_rec.mb_addr) == pending_addr[0])
  else gv_chk_pkg::fail($sformatf("%m: a_ctx_match, MB %0d", s2_rec.mb_addr));
  a_start_drained :
  assert property (run_start |-> pending_ctx.size() == 0)
  else gv_chk_pkg::fail($sformatf("%m: a_start_drained"));

  // idle
  a_idle :
  assert property (idle |-> !s1_adv_valid && !s2_adv_valid && !s1_valid && !qp_req_valid &&
                   pending_ctx.size() == 0)
  else gv_chk_pkg::fail($sformatf("%m: a_idle"));

  c_s1_adv_wait :
  cover property (s1_adv_valid && !s1_adv_ready);
  c_s2_adv_wait :
  cover property (s2_adv_valid && !s2_adv_ready);
  c_interlock_wait :
  cover property (running && s1_valid && int'(s1_rec.mb_addr) - int'(cols) + 2 == committed);
  c_ctx_three :
  cover property (pending_ctx.size() == 3);
  c_flush_adv :
  cover property (flush && s1_adv_valid);
  c_s1_filler_rest :
  cover property (s1_fire && s1_rec.filler && !s1_needs);
  c_s2_filler_new :
  cover property (s2_fire && s2_rec.filler && !ime_rec.filler);

endmodule
