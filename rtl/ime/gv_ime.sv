module gv_ime
  import gv_pkg::*;
  import gv_ime_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
           gv_mb_if.dst                       mb_in,
    input  gv_ime_ctx_t                       ctx_in,
           gv_mb_if.src                       mb_out,
    output gv_ime_res_t                       res_out,
           gv_win_rd_if.client                win,
           gv_src_rd_if.client                src,
    output logic                              pa_sad_valid,
    output logic               [    SadW-1:0] pa_sad,
    output logic               [QuadSadW-1:0] pa_quad_sad,
    output gv_mb_rec_t                        pa_rec,
    input  logic                              pa_ans_valid,
    output logic                              pa_ans_ready,
    input  gv_ime_pa_t                        pa_ans,
           gv_flush_if.dst                    flush,
    output logic                              idle
);

  localparam int RangeX = SearchRangeX;
  localparam int RangeY = SearchRangeY;
  localparam int unsigned OutW = $bits(gv_mb_rec_t) + $bits(gv_ime_res_t);

  typedef enum logic [2:0] {
    S_IDLE,
    S_ZERO,
    S_PRED,
    S_WAIT_START,
    S_PLAN,
    S_DIAMOND,
    S_WAIT_DIAMOND,
    S_DONE
  } state_e;

  // diamond directions in evaluation order
  localparam int unsigned DirUp = 0;
  localparam int unsigned DirLeft = 1;
  localparam int unsigned DirRight = 2;
  localparam int unsigned DirDown = 3;
  localparam int unsigned NumDirs = 4;

  state_e                    state;
  gv_mb_rec_t                rec_q;
  ime_mode_e                 mode_q;
  gv_ime_nbr_t               above_q;
  gv_ime_nbr_t               above_right_q;
  gv_ime_nbr_t               above_left_q;
  logic        [LambdaW-1:0] lambda_q;
  logic                      left_avail_q;
  logic signed [    MvW-1:0] left_mv_x_q;
  logic signed [    MvW-1:0] left_mv_y_q;

  logic signed [    MvW-1:0] mvp_x;
  logic signed [    MvW-1:0] mvp_y;
  logic signed [  PosXW-1:0] start_x;
  logic signed [  PosYW-1:0] start_y;
  logic                      start_nonzero;

  logic        [        1:0] group_q;
  logic        [NumDirs-1:0] dir_mask_q;
  logic        [NumDirs-1:0] dir_first;
  logic        [NumDirs-1:0] plan_mask;
  logic signed [  PosXW-1:0] centre_x_q;
  logic signed [  PosYW-1:0] centre_y_q;
  logic                      previous_valid_q;
  logic signed [  PosXW-1:0] previous_x_q;
  logic signed [  PosYW-1:0] previous_y_q;
  logic        [  IterW-1:0] iter_q;
  logic                      diamond_stop;

  logic                      issuing;
  logic                      issue_fire;
  logic                      cand_issued;
  gv_ime_tag_t               issue_tag;
  logic signed [  PosXW-1:0] cand_x;
  logic signed [  PosYW-1:0] cand_y;

  logic                      sad_valid;
  // the group of a finished candidate is always the last one
  /* verilator lint_off UNUSEDSIGNAL */
  gv_ime_tag_t               sad_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [   SadW-1:0] sad_value;
  logic        [MvCostW-1:0] sad_mv_cost;
  logic                      src_req_valid;

  logic                      cost_valid_q;
  cand_kind_e                cost_kind_q;
  logic                      cost_last_q;
  logic signed [  PosXW-1:0] cost_x_q;
  logic signed [  PosYW-1:0] cost_y_q;
  logic        [  CostW-1:0] cost_q;
  logic        [   SadW-1:0] cost_sad_q;
  logic                      batch_done_q;
  logic                      start_done_q;

  logic signed [  PosXW-1:0] best_x_q;
  logic signed [  PosYW-1:0] best_y_q;
  logic        [  CostW-1:0] best_cost_q;
  logic        [   SadW-1:0] best_sad_q;
  logic        [  CostW-1:0] zero_cost_q;
  logic        [   SadW-1:0] zero_sad_q;
  logic        [  CandW-1:0] count_q;

  logic                      pa_pulse_q;
  logic                      ans_pending_q;
  logic                      ans_got_q;
  gv_ime_pa_t                ans_q;

  logic                      in_fire;
  logic                      in_stale;
  logic                      flushing;
  logic                      out_push;
  logic                      out_room;
  logic                      out_valid;
  logic        [   OutW-1:0] out_data_in;
  logic        [   OutW-1:0] out_data;
  logic        [        1:0] out_count;
  gv_mb_rec_t                done_rec;
  gv_ime_res_t               done_res;
  logic                      result_zero;

  assign flushing = flush.flush;

  // input
  assign mb_in.ready = rst_n && (state == S_IDLE) && !flushing;
  assign in_fire = mb_in.valid && mb_in.ready;
  assign in_stale = (mb_in.rec.epoch != flush.epoch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q <= IME_BYPASS;
    end else if (in_fire) begin
      case (ctx_in.mode)
        IME_SEARCH: mode_q <= IME_SEARCH;
        IME_ZERO_ONLY: mode_q <= IME_ZERO_ONLY;
        default: mode_q <= IME_BYPASS;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire) begin
      rec_q         <= mb_in.rec;
      above_q       <= ctx_in.above;
      above_right_q <= ctx_in.above_right;
      above_left_q  <= ctx_in.above_left;
      lambda_q      <= lambda_of(mb_in.rec.qp);
      left_avail_q  <= (mb_in.rec.mb_x != '0) && (mb_in.rec.mb_addr != mb_in.rec.slice_first_mb);
    end
  end

  // predictor
  gv_ime_pred u_pred (
      .clk        (clk),
      .left_avail (left_avail_q),
      .left_mv_x  (left_mv_x_q),
      .left_mv_y  (left_mv_y_q),
      .above      (above_q),
      .above_right(above_right_q),
      .above_left (above_left_q),
      .mvp_x      (mvp_x),
      .mvp_y      (mvp_y),
      .start_x    (start_x),
      .start_y    (start_y)
  );

  assign start_nonzero = (start_x != '0) || (start_y != '0);

  // diamond neighbours still to read in this iteration
  always_comb begin
    dir_first = '0;
    for (int dir = NumDirs - 1; dir >= 0; dir--) begin
      if (dir_mask_q[dir]) begin
        dir_first = '0;
        dir_first[dir] = 1'b1;
      end
    end
  end

  function automatic logic signed [PosXW-1:0] step_x(input logic signed [PosXW-1:0] x,
                                                     input logic [NumDirs-1:0] dir);
    if (dir[DirLeft]) begin
      return x - PosXW'(1);
    end else if (dir[DirRight]) begin
      return x + PosXW'(1);
    end
    return x;
  endfunction

  function automatic logic signed [PosYW-1:0] step_y(input logic signed [PosYW-1:0] y,
                                                     input logic [NumDirs-1:0] dir);
    if (dir[DirUp]) begin
      return y - PosYW'(1);
    end else if (dir[DirDown]) begin
      return y + PosYW'(1);
    end
    return y;
  endfunction

  function automatic logic inside_range(input logic signed [PosXW-1:0] x,
                                        input logic signed [PosYW-1:0] y);
    return (x >= -PosXW'(RangeX)) && (x <= PosXW'(RangeX)) && (y >= -PosYW'(RangeY))
        && (y <= PosYW'(RangeY));
  endfunction

  always_comb begin
    for (int dir = 0; dir < NumDirs; dir++) begin
      logic [NumDirs-1:0] one_dir;
      logic signed [PosXW-1:0] next_x;
      logic signed [PosYW-1:0] next_y;
      one_dir = '0;
      one_dir[dir] = 1'b1;
      next_x = step_x(centre_x_q, one_dir);
      next_y = step_y(centre_y_q, one_dir);
      plan_mask[dir] = inside_range(next_x, next_y) &&
          !(previous_valid_q && (next_x == previous_x_q) && (next_y == previous_y_q));
    end
  end

  // candidate issue, four groups of four rows each
  always_comb begin
    issuing = (state == S_ZERO) || (state == S_PRED) || (state == S_DIAMOND);
    issue_tag = '0;
    cand_x = '0;
    cand_y = '0;
    case (state)
      S_PRED: begin
        cand_x = start_x;
        cand_y = start_y;
        issue_tag.kind = CAND_PRED;
        issue_tag.last = 1'b1;
      end
      S_DIAMOND: begin
        cand_x = step_x(centre_x_q, dir_first);
        cand_y = step_y(centre_y_q, dir_first);
        issue_tag.kind = CAND_DIAMOND;
        issue_tag.last = ((dir_mask_q & ~dir_first) == '0);
      end
      default: begin
        issue_tag.kind = CAND_ZERO;
        issue_tag.last = !((mode_q == IME_SEARCH) && start_nonzero);
      end
    endcase
    issue_tag.group = group_q;
    issue_tag.x = cand_x;
    issue_tag.y = cand_y;
  end

  assign win.req_valid = rst_n && issuing && !flushing;
  assign win.req_x = WinOffXW'(cand_x);
  assign win.req_y = WinOffYW'(cand_y) + WinOffYW'({group_q, 2'b00});
  assign issue_fire = win.req_valid && win.req_ready;
  assign cand_issued = issue_fire && (group_q == 2'(GroupsPerCand - 1));

  always_ff @(posedge clk) begin
    if (!rst_n || flushing || in_fire) begin
      group_q <= '0;
    end else if (issue_fire) begin
      group_q <= group_q + 2'd1;
    end
  end

  // SAD array
  gv_ime_sad u_sad (
      .clk          (clk),
      .rst_n        (rst_n),
      .kill         (flushing),
      .issue_valid  (issue_fire),
      .issue_tag    (issue_tag),
      .win_pixels   (win.rsp_pixels),
      .src_req_valid(src_req_valid),
      .src_req_group(src.req_group),
      .src_pixels   (src.rsp_pixels),
      .mvp_x        (mvp_x),
      .mvp_y        (mvp_y),
      .lambda       (lambda_q),
      .out_valid    (sad_valid),
      .out_tag      (sad_tag),
      .out_sad      (sad_value),
      .out_quad_sad (pa_quad_sad),
      .out_mv_cost  (sad_mv_cost)
  );

  assign src.req_valid = rst_n && src_req_valid;

  // cost, then comparison with the running best
  always_ff @(posedge clk) begin
    if (!rst_n || flushing) begin
      cost_valid_q <= 1'b0;
      pa_pulse_q   <= 1'b0;
    end else begin
      cost_valid_q <= sad_valid;
      pa_pulse_q   <= sad_valid && (sad_tag.kind == CAND_ZERO);
    end
  end

  always_ff @(posedge clk) begin
    if (sad_valid) begin
      cost_q      <= CostW'(sad_value) + CostW'(sad_mv_cost);
      cost_sad_q  <= sad_value;
      cost_kind_q <= sad_tag.kind;
      cost_last_q <= sad_tag.last;
      cost_x_q    <= sad_tag.x;
      cost_y_q    <= sad_tag.y;
    end
    if (sad_valid && (sad_tag.kind == CAND_ZERO)) begin
      zero_sad_q <= sad_value;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flushing) begin
      batch_done_q <= 1'b0;
      count_q      <= '0;
    end else begin
      batch_done_q <= cost_valid_q && cost_last_q;
      if (cost_valid_q) begin
        count_q <= (cost_kind_q == CAND_ZERO) ? CandW'(1) : count_q + CandW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cost_valid_q && ((cost_kind_q == CAND_ZERO) || (cost_q < best_cost_q))) begin
      best_x_q    <= cost_x_q;
      best_y_q    <= cost_y_q;
      best_cost_q <= cost_q;
      best_sad_q  <= cost_sad_q;
    end
    if (cost_valid_q && (cost_kind_q == CAND_ZERO)) begin
      zero_cost_q <= cost_q;
    end
  end

  // pre-analysis request and answer
  assign pa_sad_valid = rst_n && pa_pulse_q;
  assign pa_sad = zero_sad_q;
  assign pa_rec = rec_q;
  assign pa_ans_ready = rst_n && ans_pending_q && !flushing;

  always_ff @(posedge clk) begin
    if (!rst_n || flushing || in_fire) begin
      ans_pending_q <= 1'b0;
      ans_got_q     <= 1'b0;
    end else if (pa_pulse_q) begin
      ans_pending_q <= 1'b1;
    end else if (pa_ans_valid && pa_ans_ready) begin
      ans_pending_q <= 1'b0;
      ans_got_q     <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ans_q <= '0;
    end else if (pa_ans_valid && pa_ans_ready) begin
      ans_q <= pa_ans;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flushing || in_fire) begin
      start_done_q <= 1'b0;
    end else if (batch_done_q && (state != S_WAIT_DIAMOND)) begin
      start_done_q <= 1'b1;
    end
  end

  // search sequence
  assign diamond_stop = ((best_x_q == centre_x_q) && (best_y_q == centre_y_q))
      || (iter_q == IterW'(IterMax - 1));

  always_ff @(posedge clk) begin
    if (!rst_n || flushing) begin
      state <= S_IDLE;
    end else begin
      case (state)
        S_IDLE: begin
          if (in_fire && !in_stale) begin
            if ((ctx_in.mode == IME_SEARCH) || (ctx_in.mode == IME_ZERO_ONLY)) begin
              state <= S_ZERO;
            end else begin
              state <= S_DONE;
            end
          end
        end
        S_ZERO: begin
          if (cand_issued) begin
            state <= ((mode_q == IME_SEARCH) && start_nonzero) ? S_PRED : S_WAIT_START;
          end
        end
        S_PRED: begin
          if (cand_issued) begin
            state <= S_WAIT_START;
          end
        end
        S_WAIT_START: begin
          if (start_done_q && ans_got_q) begin
            state <= ((mode_q == IME_SEARCH) && !ans_q.still) ? S_PLAN : S_DONE;
          end
        end
        S_PLAN: begin
          state <= (plan_mask == '0) ? S_DONE : S_DIAMOND;
        end
        S_DIAMOND: begin
          if (cand_issued && ((dir_mask_q & ~dir_first) == '0)) begin
            state <= S_WAIT_DIAMOND;
          end
        end
        S_WAIT_DIAMOND: begin
          if (batch_done_q) begin
            if (diamond_stop) begin
              state <= S_DONE;
            end else begin
              state <= S_PLAN;
            end
          end
        end
        S_DONE: begin
          if (out_push) begin
            state <= S_IDLE;
          end
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      centre_x_q       <= '0;
      centre_y_q       <= '0;
      previous_valid_q <= 1'b0;
      previous_x_q     <= '0;
      previous_y_q     <= '0;
      iter_q           <= '0;
      dir_mask_q       <= '0;
    end else begin
      if ((state == S_WAIT_START) && start_done_q && ans_got_q) begin
        centre_x_q       <= best_x_q;
        centre_y_q       <= best_y_q;
        previous_valid_q <= 1'b0;
        iter_q           <= '0;
      end
      if ((state == S_WAIT_DIAMOND) && batch_done_q && !diamond_stop) begin
        centre_x_q       <= best_x_q;
        centre_y_q       <= best_y_q;
        previous_valid_q <= 1'b1;
        previous_x_q     <= centre_x_q;
        previous_y_q     <= centre_y_q;
        iter_q           <= iter_q + IterW'(1);
      end
      if (state == S_PLAN) begin
        dir_mask_q <= plan_mask;
      end else if ((state == S_DIAMOND) && cand_issued) begin
        dir_mask_q <= dir_mask_q & ~dir_first;
      end
    end
  end

  // result
  assign result_zero = (mode_q != IME_SEARCH) || ans_q.still;

  always_comb begin
    done_rec = rec_q;
    done_rec.best_sad = rec_q.zero_sad;
    done_res = '0;
    if (mode_q != IME_BYPASS) begin
      done_rec.zero_sad = zero_sad_q;
      done_rec.best_sad = result_zero ? zero_sad_q : best_sad_q;
      done_rec.still    = ans_q.still;
      done_rec.moving   = ans_q.moving;
      done_rec.roi      = ans_q.roi;
      done_res.mvp_x    = mvp_x;
      done_res.mvp_y    = mvp_y;
      if (result_zero) begin
        done_res.cost       = zero_cost_q;
        done_res.sad        = zero_sad_q;
        done_res.candidates = CandW'(1);
      end else begin
        done_res.mv_x       = MvW'(best_x_q) <<< 2;
        done_res.mv_y       = MvW'(best_y_q) <<< 2;
        done_res.cost       = best_cost_q;
        done_res.sad        = best_sad_q;
        done_res.candidates = count_q;
      end
    end
  end

  assign out_push = (state == S_DONE) && out_room && !flushing;
  assign out_data_in = {done_rec, done_res};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_mv_x_q <= '0;
      left_mv_y_q <= '0;
    end else if (out_push) begin
      left_mv_x_q <= done_res.mv_x;
      left_mv_y_q <= done_res.mv_y;
    end
  end

  // two-entry output buffer
  gv_fifo #(
      .Width(OutW),
      .Depth(2)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flushing),
      .in_valid (out_push),
      .in_ready (out_room),
      .in_data  (out_data_in),
      .out_valid(out_valid),
      .out_ready(mb_out.ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign mb_out.valid = rst_n && out_valid && !flushing;
  assign {mb_out.rec, res_out} = out_data;
  assign idle = (state == S_IDLE) && (out_count == '0);

endmodule
