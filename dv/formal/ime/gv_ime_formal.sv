module gv_ime_formal
  import gv_pkg::*;
  import gv_ime_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                in_valid,
    input gv_mb_rec_t                          in_rec,
    input gv_ime_ctx_t                         ctx_in,
    input logic                                out_ready,
    input logic                                win_req_ready,
    input logic        [       3:0][15:0][7:0] win_pixels,
    input logic        [       3:0][15:0][7:0] src_pixels,
    input logic                                pa_ans_valid,
    input gv_ime_pa_t                          pa_ans,
    input logic                                flush,
    input logic        [EpochW-1:0]            epoch
);

  localparam int RangeX = SearchRangeX;
  localparam int RangeY = SearchRangeY;
  localparam int unsigned CycleW = 10;
  localparam int unsigned ReadW = 7;
  localparam int unsigned VisitW = 5;

  // cycles without stall of the start and of one iteration
  localparam int unsigned StartBound = 28 + WinReadLatency;
  localparam int unsigned IterBound = 25 + WinReadLatency;

  // search states by value, because enum members of an instance are out of reach here
  localparam logic [2:0] StatePlan = 3'd4;
  localparam logic [2:0] StateDone = 3'd7;

  gv_mb_if mb_in ();
  gv_mb_if mb_out ();
  gv_win_rd_if win ();
  gv_src_rd_if src ();
  gv_flush_if flush_if ();
  gv_ime_res_t res_out;
  logic pa_sad_valid;
  logic [SadW-1:0] pa_sad;
  gv_mb_rec_t pa_rec;
  logic pa_ans_ready;
  logic idle;

  assign mb_in.valid = in_valid;
  assign mb_in.rec = in_rec;
  assign mb_out.ready = out_ready;
  assign win.req_ready = win_req_ready;
  assign win.rsp_valid = 1'b1;
  assign win.rsp_pixels = win_pixels;
  assign src.rsp_valid = 1'b1;
  assign src.rsp_pixels = src_pixels;
  assign flush_if.flush = flush;
  assign flush_if.epoch = epoch;

  gv_ime u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .mb_in       (mb_in),
      .ctx_in      (ctx_in),
      .mb_out      (mb_out),
      .res_out     (res_out),
      .win         (win),
      .src         (src),
      .pa_sad_valid(pa_sad_valid),
      .pa_sad      (pa_sad),
      .pa_rec      (pa_rec),
      .pa_ans_valid(pa_ans_valid),
      .pa_ans_ready(pa_ans_ready),
      .pa_ans      (pa_ans),
      .flush       (flush_if),
      .idle        (idle)
  );

  // one MB from its acceptance to its result
  logic accept;
  logic finish;
  logic stalled;
  logic plan;
  logic read_fire;
  logic active;
  logic [1:0] req_group;
  logic [ReadW-1:0] reads;
  logic [VisitW-1:0] visits;
  logic [CycleW-1:0] elapsed;
  logic [CycleW-1:0] phase_cycles;
  logic [CycleW-1:0] phase_groups;
  logic [CycleW-1:0] idle_cycles;

  assign accept = mb_in.valid && mb_in.ready && (in_rec.epoch == epoch);
  assign finish = u_dut.out_push;
  assign plan = 3'(u_dut.state) == StatePlan;
  assign read_fire = win.req_valid && win.req_ready;
  assign stalled = (win.req_valid && !win.req_ready) || pa_ans_ready ||
      (3'(u_dut.state) == StateDone && !u_dut.out_room);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      active <= 1'b0;
      req_group <= '0;
      reads <= '0;
      visits <= '0;
      elapsed <= '0;
      phase_cycles <= '0;
      phase_groups <= '0;
      idle_cycles <= '0;
    end else if (accept) begin
      active <= 1'b1;
      req_group <= '0;
      reads <= '0;
      visits <= '0;
      elapsed <= '0;
      phase_cycles <= '0;
      phase_groups <= '0;
      idle_cycles <= '0;
    end else if (active) begin
      if (finish) begin
        active <= 1'b0;
      end
      if (read_fire) begin
        req_group <= req_group + 1'b1;
      end
      if (read_fire && req_group == 2'd3 && reads != '1) begin
        reads <= reads + 1'b1;
      end
      if (plan && visits != '1) begin
        visits <= visits + 1'b1;
      end
      if (!stalled && elapsed != '1) begin
        elapsed <= elapsed + 1'b1;
      end
      if (plan) begin
        phase_cycles <= '0;
      end else if (!stalled && phase_cycles != '1) begin
        phase_cycles <= phase_cycles + 1'b1;
      end
      if (plan) begin
        phase_groups <= '0;
      end else if (read_fire && !stalled && phase_groups != '1) begin
        phase_groups <= phase_groups + 1'b1;
      end
      if (plan) begin
        idle_cycles <= '0;
      end else if (!stalled && !read_fire && idle_cycles != '1) begin
        idle_cycles <= idle_cycles + 1'b1;
      end
    end
  end

  // the zero vector's cost has been compared for this MB
  logic zero_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || (mb_in.valid && mb_in.ready)) begin
      zero_seen <= 1'b0;
    end else if (u_dut.cost_valid_q && u_dut.cost_kind_q == CAND_ZERO) begin
      zero_seen <= 1'b1;
    end
  end

  // environment
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    assume (!first_cycle || !rst_n);
  end

  function automatic logic x_inside(input logic signed [WinOffXW-1:0] x);
    return (x >= -WinOffXW'(RangeX)) && (x <= WinOffXW'(RangeX));
  endfunction

  function automatic logic y_inside(input logic signed [WinOffYW-1:0] y);
    return (y >= -WinOffYW'(RangeY)) && (y <= WinOffYW'(RangeY));
  endfunction

  // properties, each also in the bound checker
  logic req_inside;
  logic result_inside;
  logic read_bound;
  logic iter_bound;
  logic phase_bound;
  logic cycle_bound;
  logic signed [MvW-1:0] result_x;
  logic signed [MvW-1:0] result_y;

  always_comb begin
    result_x = u_dut.done_res.mv_x;
    result_y = u_dut.done_res.mv_y;
    req_inside = !win.req_valid ||
        (x_inside(win.req_x) && y_inside(win.req_y - WinOffYW'({req_group, 2'b00})));
    result_inside = !finish || (result_x[1:0] == '0 && result_y[1:0] == '0 &&
        result_x >= -MvW'(4 * RangeX) && result_x <= MvW'(4 * RangeX) &&
        result_y >= -MvW'(4 * RangeY) && result_y <= MvW'(4 * RangeY));
    read_bound = reads <= ReadW'(CandMax);
    iter_bound = visits <= VisitW'(IterMax);
    phase_bound = phase_cycles <= CycleW'((visits == '0) ? StartBound : IterBound);
    cycle_bound = elapsed <= CycleW'(CycleBound);
  end

  // proof helper: the cycles so far are within the budgets of the finished phases
  logic [CycleW-1:0] budget;
  logic elapsed_budget;

  always_comb begin
    budget = phase_cycles;
    if (visits != '0) begin
      budget = budget + CycleW'(StartBound + 1) + CycleW'(visits - 1'b1) * CycleW'(IterBound + 1);
    end
    elapsed_budget = elapsed <= budget;
  end

  // proof helpers: the search state against the counters
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateZero = 3'd1;
  localparam logic [2:0] StatePred = 3'd2;
  localparam logic [2:0] StateWaitStart = 3'd3;
  localparam logic [2:0] StateDiamond = 3'd5;
  localparam logic [2:0] StateWaitDiamond = 3'd6;
  localparam int unsigned StartReads = 2;
  localparam int unsigned FirstReads = 4;
  localparam int unsigned LaterReads = 3;

  function automatic logic pos_inside(input logic signed [PosXW-1:0] x,
                                      input logic signed [PosYW-1:0] y);
    return (x >= -PosXW'(RangeX)) && (x <= PosXW'(RangeX)) && (y >= -PosYW'(RangeY)) &&
        (y <= PosYW'(RangeY));
  endfunction

  function automatic logic adjacent(
      input logic signed [PosXW-1:0] ax, input logic signed [PosYW-1:0] ay,
      input logic signed [PosXW-1:0] bx, input logic signed [PosYW-1:0] by);
    return ((ax == bx) && ((ay == by + PosYW'(1)) || (by == ay + PosYW'(1)))) ||
        ((ay == by) && ((ax == bx + PosXW'(1)) || (bx == ax + PosXW'(1))));
  endfunction

  logic [2:0] state;
  logic in_diamond;
  logic [ReadW-1:0] read_cap;
  logic [ReadW-1:0] reads_due;
  logic [VisitW-1:0] visits_seen;
  logic start_state;
  logic best_at_centre;
  logic search_agree;
  logic pipe_agree;
  logic zero_ahead;
  localparam int unsigned PipeStages = WinReadLatency + 5;
  logic [PipeStages-1:0] pipe_valid;
  gv_ime_tag_t pipe_tag[PipeStages];

  always_comb begin
    state = 3'(u_dut.state);
    in_diamond = plan || state == StateDiamond || state == StateWaitDiamond;
    visits_seen = visits + VisitW'(plan);
    read_cap = (visits_seen == '0) ? ReadW'(StartReads) :
        ReadW'(StartReads + FirstReads) + ReadW'(visits_seen - 1'b1) * ReadW'(LaterReads);
    reads_due = reads;
    if (state == StateDiamond) begin
      reads_due = reads_due + ReadW'($countones(u_dut.dir_mask_q));
    end
    start_state = state == StateZero || state == StatePred || state == StateWaitStart;
    best_at_centre = u_dut.best_x_q == u_dut.centre_x_q && u_dut.best_y_q == u_dut.centre_y_q;

    // state and counters
    search_agree = (active == (state != StateIdle)) && req_group == u_dut.group_q &&
        u_dut.iter_q < IterW'(IterMax);
    search_agree = search_agree && (visits_seen == '0 || visits_seen == VisitW'(u_dut.iter_q) + 1'b1);
    search_agree = search_agree && (!in_diamond || visits_seen != '0) && (!start_state || visits == '0);
    search_agree = search_agree && (state == StateZero || state == StatePred ||
        state == StateDiamond || u_dut.group_q == '0);
    search_agree = search_agree && !((state == StateZero || state == StatePred) && u_dut.start_done_q);

    // reads against the cap of the iterations so far
    search_agree = search_agree && (state != StateZero || reads == '0) &&
        (state != StatePred || reads == ReadW'(1)) && (visits_seen != '0 || reads <= ReadW'(StartReads));
    search_agree = search_agree && (!in_diamond || reads_due <= read_cap);
    search_agree = search_agree && (state != StateDiamond ||
        (u_dut.dir_mask_q != '0 && (u_dut.dir_mask_q & ~u_dut.plan_mask) == '0));

    // positions inside the range, and neighbours of the centre
    search_agree = search_agree && (!(state == StateWaitStart && u_dut.start_done_q) ||
                                    pos_inside(u_dut.best_x_q, u_dut.best_y_q));
    search_agree = search_agree && (!in_diamond || (pos_inside(u_dut.centre_x_q, u_dut.centre_y_q)
                                                    && pos_inside(u_dut.best_x_q, u_dut.best_y_q)));
    search_agree = search_agree && (!in_diamond || !u_dut.previous_valid_q ||
                                    pos_inside(u_dut.previous_x_q, u_dut.previous_y_q));
    search_agree = search_agree && (!in_diamond || visits_seen < VisitW'(2) ||
        (u_dut.previous_valid_q &&
         adjacent(u_dut.previous_x_q, u_dut.previous_y_q, u_dut.centre_x_q, u_dut.centre_y_q)));
    search_agree = search_agree && (!plan || best_at_centre);
    search_agree = search_agree &&
        (!in_diamond || best_at_centre ||
         adjacent(u_dut.best_x_q, u_dut.best_y_q, u_dut.centre_x_q, u_dut.centre_y_q));
    search_agree = search_agree &&
        (!(in_diamond && u_dut.cost_valid_q) ||
         adjacent(u_dut.cost_x_q, u_dut.cost_y_q, u_dut.centre_x_q, u_dut.centre_y_q));
  end

  // candidates in the SAD pipeline belong to the current iteration
  always_comb begin
    for (int stage = 0; stage < WinReadLatency; stage++) begin
      pipe_valid[PipeStages-1-stage] = u_dut.u_sad.line_valid[stage];
      pipe_tag[PipeStages-1-stage]   = u_dut.u_sad.line_tag[stage];
    end
    pipe_valid[4:0] = {
      u_dut.u_sad.diff_valid,
      u_dut.u_sad.quad_valid,
      u_dut.u_sad.row_valid,
      u_dut.u_sad.group_valid,
      u_dut.u_sad.out_valid
    };
    pipe_tag[4] = u_dut.u_sad.diff_tag;
    pipe_tag[3] = u_dut.u_sad.quad_tag;
    pipe_tag[2] = u_dut.u_sad.row_tag;
    pipe_tag[1] = u_dut.u_sad.group_tag;
    pipe_tag[0] = u_dut.u_sad.out_tag;
    pipe_agree = !(plan || state == StateIdle || state == StateDone) ||
        (pipe_valid == '0 && !u_dut.cost_valid_q && !u_dut.batch_done_q);
    if (state == StateZero || state == StatePred) begin
      pipe_agree = pipe_agree && !u_dut.batch_done_q && !(u_dut.cost_valid_q && u_dut.cost_last_q);
      for (int stage = 0; stage < PipeStages; stage++) begin
        pipe_agree = pipe_agree &&
            !(pipe_valid[stage] && pipe_tag[stage].last && pipe_tag[stage].group == 2'd3);
      end
    end
    for (int stage = 0; stage < PipeStages; stage++) begin
      if (in_diamond && pipe_valid[stage]) begin
        pipe_agree = pipe_agree && pipe_tag[stage].kind == CAND_DIAMOND &&
            adjacent(pipe_tag[stage].x, pipe_tag[stage].y, u_dut.centre_x_q, u_dut.centre_y_q);
      end
    end
    // every tag in flight is inside the range, and the zero vector's last group
    // leads the start candidates until its cost is compared
    zero_ahead = zero_seen || (u_dut.cost_valid_q && u_dut.cost_kind_q == CAND_ZERO);
    pipe_agree = pipe_agree && (!u_dut.cost_valid_q || pos_inside(u_dut.cost_x_q, u_dut.cost_y_q));
    pipe_agree = pipe_agree && (!zero_seen || pos_inside(u_dut.best_x_q, u_dut.best_y_q));
    for (int stage = 0; stage < PipeStages; stage++) begin
      if (pipe_valid[stage]) begin
        pipe_agree = pipe_agree && pos_inside(pipe_tag[stage].x, pipe_tag[stage].y) &&
            !(zero_seen && pipe_tag[stage].kind == CAND_ZERO);
      end
      if (pipe_valid[stage] && pipe_tag[stage].group == 2'd3) begin
        if (pipe_tag[stage].kind == CAND_ZERO) begin
          zero_ahead = 1'b1;
        end else if (!zero_ahead) begin
          pipe_agree = 1'b0;
        end
      end
    end
    if (state == StateZero) begin
      pipe_agree = pipe_agree && !zero_seen && !u_dut.cost_valid_q;
      for (int stage = 0; stage < PipeStages; stage++) begin
        pipe_agree = pipe_agree && !(pipe_valid[stage] && pipe_tag[stage].group == 2'd3);
      end
    end
    if (state == StatePred || state == StateWaitStart) begin
      pipe_agree = pipe_agree && zero_ahead;
    end
    if (in_diamond) begin
      pipe_agree = pipe_agree && zero_seen && u_dut.mode_q == 2'(IME_SEARCH);
    end
    if (state == StateDone) begin
      pipe_agree = pipe_agree && (zero_seen || u_dut.mode_q == 2'(IME_BYPASS));
    end
    if (state == StateZero || state == StateWaitStart) begin
      pipe_agree = pipe_agree && u_dut.mode_q != 2'(IME_BYPASS);
    end
    if (state == StatePred) begin
      pipe_agree = pipe_agree && u_dut.mode_q == 2'(IME_SEARCH);
    end
    if (in_diamond && u_dut.cost_valid_q) begin
      pipe_agree = pipe_agree && u_dut.cost_kind_q == CAND_DIAMOND;
    end
  end

  // proof helpers: a phase is its window reads plus the cycles spent waiting for
  // the youngest candidate to leave the SAD pipeline
  localparam int unsigned DrainDepth = PipeStages + 3;
  localparam int unsigned AnswerDepth = PipeStages + 4;
  localparam int unsigned GroupsPerIter = 16;
  logic [CycleW-1:0] youngest_depth;
  logic cycle_agree;

  always_comb begin
    youngest_depth = '0;
    if (u_dut.batch_done_q) begin
      youngest_depth = CycleW'(PipeStages + 2);
    end
    if (u_dut.cost_valid_q && u_dut.cost_last_q) begin
      youngest_depth = CycleW'(PipeStages + 1);
    end
    for (int stage = 0; stage < PipeStages; stage++) begin
      if (pipe_valid[stage] && pipe_tag[stage].last && pipe_tag[stage].group == 2'd3) begin
        youngest_depth = CycleW'(PipeStages - stage);
      end
    end
    if (state == StateWaitStart && u_dut.start_done_q) begin
      youngest_depth = CycleW'(DrainDepth);
    end
    cycle_agree = phase_cycles == phase_groups + idle_cycles &&
        ((u_dut.ans_got_q || u_dut.ans_pending_q) == zero_seen) &&
        (!u_dut.pa_pulse_q || (u_dut.cost_valid_q && u_dut.cost_kind_q == CAND_ZERO)) &&
        (!zero_seen || !(u_dut.cost_valid_q && u_dut.cost_kind_q == CAND_ZERO)) &&
        !(u_dut.ans_pending_q && u_dut.ans_got_q) && !(plan && u_dut.ans_pending_q);
    case (state)
      StateZero: begin
        cycle_agree = cycle_agree && idle_cycles == '0 && phase_groups <= CycleW'(u_dut.group_q);
      end
      StatePred: begin
        cycle_agree = cycle_agree && idle_cycles == '0 &&
            phase_groups <= CycleW'(GroupsPerCand) + CycleW'(u_dut.group_q);
      end
      StateWaitStart: begin
        cycle_agree = cycle_agree && idle_cycles <= youngest_depth && youngest_depth != '0 &&
            phase_groups <= CycleW'(2 * GroupsPerCand) &&
            (!u_dut.start_done_q || u_dut.ans_pending_q || u_dut.ans_got_q);
      end
      StateDiamond: begin
        cycle_agree = cycle_agree && idle_cycles == '0 && !u_dut.ans_pending_q &&
            phase_groups + CycleW'(GroupsPerCand) * CycleW'($countones(u_dut.dir_mask_q)) <=
            CycleW'(GroupsPerIter) + CycleW'(u_dut.group_q);
      end
      StateWaitDiamond: begin
        cycle_agree = cycle_agree && idle_cycles <= youngest_depth && youngest_depth != '0 &&
            phase_groups <= CycleW'(GroupsPerIter) && !u_dut.ans_pending_q;
      end
      StateDone: begin
        cycle_agree = cycle_agree && idle_cycles <= CycleW'(AnswerDepth) &&
            phase_groups <= CycleW'(GroupsPerIter) && phase_cycles < CycleW'(IterBound);
      end
      default: begin
      end
    endcase
  end

  // the proof tasks take one group of properties each
  logic safe;

  always_comb begin
`ifdef GV_PROVE_RANGE
    safe = req_inside && result_inside && read_bound && iter_bound && search_agree && pipe_agree;
`else
    safe = read_bound && iter_bound && phase_bound && cycle_bound && elapsed_budget &&
        search_agree && pipe_agree && cycle_agree;
`endif
  end

  always_comb begin
    if (!first_cycle && rst_n) begin
      ime_properties : assert (safe);
    end
  end

  // reachability
  always_comb begin
    if (!first_cycle && rst_n) begin
      second_iteration : cover (plan && visits == VisitW'(1));
      corner_read : cover (read_fire && win.req_x == WinOffXW'(RangeX));
      result_pushed : cover (finish && u_dut.mode_q == 2'(IME_SEARCH) && !u_dut.ans_q.still);
    end
  end

endmodule
