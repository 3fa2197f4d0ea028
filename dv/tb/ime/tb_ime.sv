module tb_ime;
  import gv_pkg::*;
  import gv_ime_pkg::*;

  localparam int MaxWidth = 256;
  localparam int MaxHeight = 128;
  localparam int MaxPicMbs = (MaxWidth / 16) * (MaxHeight / 16);
  localparam int ModelArgs = 21;
  localparam int ModelResults = 17;
  localparam int TraceLen = 160;
  localparam longint WatchdogCycles = 4000000;
  localparam int StallCycles = 20000;

  // model argument and result slots
  localparam int ArgMbX = 0;
  localparam int ArgMbY = 1;
  localparam int ArgMbAddr = 2;
  localparam int ArgSliceFirst = 3;
  localparam int ArgQp = 4;
  localparam int ArgMode = 5;
  localparam int ArgStill = 6;
  localparam int ArgLeftX = 7;
  localparam int ArgLeftY = 8;
  localparam int ArgB = 9;
  localparam int ArgC = 13;
  localparam int ArgD = 17;

  localparam int ResZeroSad = 0;
  localparam int ResQuadSad = 16;
  localparam int ResMvX = 1;
  localparam int ResMvY = 2;
  localparam int ResCost = 3;
  localparam int ResSad = 4;
  localparam int ResMvpX = 5;
  localparam int ResMvpY = 6;
  localparam int ResCandidates = 7;
  localparam int ResIterations = 8;
  localparam int ResReads = 9;
  localparam int ResStartX = 10;
  localparam int ResStartY = 11;
  localparam int ResTies = 12;
  localparam int ResHitBound = 13;
  localparam int ResSkippedRange = 14;

  import "DPI-C" function void gv_ime_model_size(
    input int width,
    input int height
  );
  import "DPI-C" function void gv_ime_model_row(
    input int plane,
    input int row,
    input int pixels[MaxWidth]
  );
  import "DPI-C" function void gv_ime_model_mb(
    input  int args   [ModelArgs],
    output int results[ModelResults],
    output int trace  [TraceLen]
  );

  typedef enum int {
    CONTENT_NOISE,
    CONTENT_SMOOTH_NOISE,
    CONTENT_GRADIENT,
    CONTENT_BOWL,
    CONTENT_FLAT
  } content_e;

  typedef enum int {
    NBR_REAL,
    NBR_GUIDED,
    NBR_RANDOM,
    NBR_NONE
  } nbr_e;

  typedef enum int {
    QP_MIXED,
    QP_LOW,
    QP_FIXED
  } qp_policy_e;

  typedef struct {
    string      name;
    content_e   content;
    int         mb_cols;
    int         mb_rows;
    int         motion_x;
    int         motion_y;
    int         noise;
    int         flat_ref;
    int         flat_src;
    nbr_e       nbr;
    qp_policy_e qp_policy;
    int         qp_fixed;
    int         still_percent;
    int         other_mode_percent;
    int         slice_percent;
    int         win_ready_percent;
    int         out_ready_percent;
    int         pa_delay_max;
    int         gap_max;
    int         flush_percent;
    int         reset_percent;
  } scenario_t;

  class ime_item;
    gv_mb_rec_t  rec_in;
    gv_ime_ctx_t ctx;
    gv_ime_pa_t  answer;
    gv_mb_rec_t  rec_exp;
    gv_ime_res_t res_exp;
    int          results      [ModelResults];
    int          trace        [    TraceLen];
    int          mode;
    bit          searched;
    bit          pa_seen;
    longint      accept_cycle;
  endclass

  logic                       clk;
  logic                       rst_n;
  gv_ime_ctx_t                ctx_in;
  gv_ime_res_t                res_out;
  logic                       pa_sad_valid;
  logic        [    SadW-1:0] pa_sad;
  logic        [QuadSadW-1:0] pa_quad_sad;
  gv_mb_rec_t                 pa_rec;
  logic                       pa_ans_valid;
  logic                       pa_ans_ready;
  gv_ime_pa_t                 pa_ans;
  logic                       idle;

  gv_mb_if mb_in_if ();
  gv_mb_if mb_out_if ();
  gv_win_rd_if win_if ();
  gv_src_rd_if src_if ();
  gv_flush_if flush_if ();

  int unsigned seed;
  int unsigned rng;
  int          errors;
  longint      cycle;
  longint      last_progress;

  int          ref_pic             [       MaxHeight] [MaxWidth];
  int          src_pic             [       MaxHeight] [MaxWidth];
  int          pic_width;
  int          pic_height;
  int          pic_mv_x            [       MaxPicMbs];
  int          pic_mv_y            [       MaxPicMbs];
  bit          pic_inter           [       MaxPicMbs];

  int          cur_mb_x;
  int          cur_mb_y;
  int          win_ready_percent;
  int          out_ready_percent;
  int          pa_delay_max;
  int          left_x;
  int          left_y;

  // monitor state
  ime_item     presented_q         [               $];
  ime_item     exp_q               [               $];
  ime_item     pa_q                [               $];
  ime_item     owner;
  int          reads_x             [               $];
  int          reads_y             [               $];
  int          group;
  int          group_x;
  int          group_y;
  // window handshakes of the last WinReadLatency - 1 cycles, newest first
  bit          last_win_fire       [WinReadLatency-1];
  int          last_win_group      [WinReadLatency-1];
  int          skip_src_check;
  bit          pa_pending;
  bit          pa_offering;
  bit          pa_ready_owed;
  int          pa_delay;
  ime_item     pa_item;
  bit          measuring;
  int          bound_cycles;
  int          raw_cycles;
  longint      last_accept;

  // coverage
  int          worst_cycles;
  int          worst_raw_cycles;
  int          worst_candidates;
  int          mbs_checked;
  int          mode_count          [               4];
  int          still_count;
  int          qp_count            [               3];
  int          bound_hits;
  int          early_stops;
  int          range_x_hits;
  int          range_y_hits;
  int          range_skips;
  int          tie_mbs;
  int          past_edge           [               4];
  int          past_corner;
  int          pred_clamped;
  int          flushes;
  int          flush_mid_search;
  int          flush_buffered;
  int          resets;
  int          reset_mid_search;
  int          stale_drops;
  int          win_stalls;
  int          out_stalls;
  int          pa_quick;
  int          pa_slow;
  int          first_cycle_accepts;
  int          scenario_count;
  bit          debug;
  int          rounds;
  longint      release_cycle;
  scenario_t   plan                [               $];

  gv_ime dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .mb_in       (mb_in_if),
      .ctx_in      (ctx_in),
      .mb_out      (mb_out_if),
      .res_out     (res_out),
      .win         (win_if),
      .src         (src_if),
      .pa_sad_valid(pa_sad_valid),
      .pa_sad      (pa_sad),
      .pa_quad_sad (pa_quad_sad),
      .pa_rec      (pa_rec),
      .pa_ans_valid(pa_ans_valid),
      .pa_ans_ready(pa_ans_ready),
      .pa_ans      (pa_ans),
      .flush       (flush_if),
      .idle        (idle)
  );

  tb_ime_win #(
      .MaxWidth (MaxWidth),
      .MaxHeight(MaxHeight)
  ) u_win (
      .clk          (clk),
      .rst_n        (rst_n),
      .win          (win_if),
      .mb_x         (cur_mb_x),
      .mb_y         (cur_mb_y),
      .ready_percent(win_ready_percent),
      .seed         (seed * 32'd2654435761 + 32'd7)
  );

  tb_ime_src #(
      .MaxWidth (MaxWidth),
      .MaxHeight(MaxHeight)
  ) u_src (
      .clk  (clk),
      .rst_n(rst_n),
      .src  (src_if),
      .mb_x (cur_mb_x),
      .mb_y (cur_mb_y)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // random numbers
  function automatic int unsigned next_rand();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int rand_range(input int low, input int high);
    return low + int'(next_rand() % 32'(high - low + 1));
  endfunction

  function automatic bit chance(input int percent);
    return rand_range(0, 99) < percent;
  endfunction

  function automatic int clamp(input int value, input int low, input int high);
    return (value < low) ? low : ((value > high) ? high : value);
  endfunction

  function automatic void report(input string text);
    $display("ERROR: %s (cycle %0d)", text, cycle);
    errors++;
  endfunction

  function automatic void finish_test();
    errors += gv_chk_pkg::failures;
    gv_tb_pkg::end_run(errors);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      report("watchdog expired");
      finish_test();
    end
    if (cycle - last_progress > StallCycles) begin
      report("no progress for too long");
      finish_test();
    end
  end

  // output backpressure
  always @(posedge clk) begin
    mb_out_if.ready <= chance(out_ready_percent);
  end

  // picture content
  function automatic void make_noise(input bit smooth);
    for (int y = 0; y < pic_height; y++) begin
      for (int x = 0; x < pic_width; x++) begin
        ref_pic[y][x] = rand_range(0, 255);
      end
    end
    if (smooth) begin
      int blurred[MaxHeight][MaxWidth];
      for (int pass = 0; pass < 2; pass++) begin
        for (int y = 0; y < pic_height; y++) begin
          for (int x = 0; x < pic_width; x++) begin
            int sum;
            sum = 0;
            for (int dy = -2; dy <= 2; dy++) begin
              for (int dx = -2; dx <= 2; dx++) begin
                sum += ref_pic[clamp(y+dy, 0, pic_height-1)][clamp(x+dx, 0, pic_width-1)];
              end
            end
            blurred[y][x] = sum / 25;
          end
        end
        for (int y = 0; y < pic_height; y++) begin
          for (int x = 0; x < pic_width; x++) begin
            ref_pic[y][x] = clamp(128 + (blurred[y][x] - 128) * 5, 0, 255);
          end
        end
      end
    end
  endfunction

  function automatic void make_gradient();
    int slope_x;
    int slope_y;
    int base;
    slope_x = rand_range(-6, 6);
    slope_y = rand_range(-6, 6);
    base = rand_range(0, 255);
    for (int y = 0; y < pic_height; y++) begin
      for (int x = 0; x < pic_width; x++) begin
        ref_pic[y][x] = clamp(base + (slope_x * x + slope_y * y) / 4, 0, 255);
      end
    end
  endfunction

  // a paraboloid whose minimum lies far outside the picture
  function automatic void make_bowl(input int centre_x, input int centre_y);
    for (int y = 0; y < pic_height; y++) begin
      for (int x = 0; x < pic_width; x++) begin
        int dx;
        int dy;
        dx = x - centre_x;
        dy = y - centre_y;
        ref_pic[y][x] = clamp((dx * dx + dy * dy) / 64, 0, 255);
      end
    end
  endfunction

  function automatic void make_flat(input int value);
    for (int y = 0; y < pic_height; y++) begin
      for (int x = 0; x < pic_width; x++) begin
        ref_pic[y][x] = value;
      end
    end
  endfunction

  // the source is the padded reference moved by the true motion
  function automatic void make_source(input int motion_x, input int motion_y, input int noise);
    for (int y = 0; y < pic_height; y++) begin
      for (int x = 0; x < pic_width; x++) begin
        int value;
        value = ref_pic[clamp(y+motion_y, 0, pic_height-1)][clamp(x+motion_x, 0, pic_width-1)];
        if (noise > 0) begin
          value += rand_range(-noise, noise);
        end
        src_pic[y][x] = clamp(value, 0, 255);
      end
    end
  endfunction

  function automatic void load_pictures();
    int row_values[MaxWidth];
    gv_ime_model_size(pic_width, pic_height);
    u_win.set_size(pic_width, pic_height);
    for (int y = 0; y < MaxHeight; y++) begin
      for (int x = 0; x < MaxWidth; x++) begin
        row_values[x] = ref_pic[y][x];
      end
      gv_ime_model_row(0, y, row_values);
      u_win.set_row(y, row_values);
      for (int x = 0; x < MaxWidth; x++) begin
        row_values[x] = src_pic[y][x];
      end
      gv_ime_model_row(1, y, row_values);
      u_src.set_row(y, row_values);
    end
  endfunction

  // read log of the MB in the search
  function automatic void close_trace();
    if (owner != null) begin
      int expected;
      bit still;
      bit match;
      expected = owner.results[ResReads];
      still = owner.searched && owner.answer.still;
      match = 1'b1;
      if (reads_x.size() > expected) begin
        match = 1'b0;
      end else if (reads_x.size() < expected && !(still && reads_x.size() == 1)) begin
        match = 1'b0;
      end
      for (int index = 0; index < reads_x.size() && index < expected; index++) begin
        if (reads_x[index] != owner.trace[2*index] || reads_y[index] != owner.trace[2*index+1])
        begin
          match = 1'b0;
        end
      end
      if (group != 0) begin
        report($sformatf(
               "MB %0d: reads end inside a candidate, group %0d", owner.rec_in.mb_addr, group));
      end
      if (!match) begin
        string seen;
        string wanted;
        seen   = "";
        wanted = "";
        foreach (reads_x[index]) begin
          seen = {seen, $sformatf(" (%0d,%0d)", reads_x[index], reads_y[index])};
        end
        for (int index = 0; index < expected && index < TraceLen / 2; index++) begin
          wanted = {wanted, $sformatf(" (%0d,%0d)", owner.trace[2*index], owner.trace[2*index+1])};
        end
        report($sformatf(
               "MB %0d: window reads differ\n  expected%s\n  seen    %s",
               owner.rec_in.mb_addr,
               wanted,
               seen
               ));
      end
    end
    owner = null;
    reads_x.delete();
    reads_y.delete();
    group = 0;
  endfunction

  function automatic void drop_state();
    owner = null;
    reads_x.delete();
    reads_y.delete();
    group = 0;
    exp_q.delete();
    pa_q.delete();
    pa_pending = 1'b0;
    pa_offering = 1'b0;
    pa_ready_owed = 1'b0;
    pa_item = null;
    measuring = 1'b0;
    last_win_fire = '{default: 1'b0};
    skip_src_check = WinReadLatency - 1;
  endfunction

  function automatic void check_result(input ime_item item);
    gv_mb_rec_t  rec;
    gv_ime_res_t res;
    rec = mb_out_if.rec;
    res = res_out;
    mbs_checked++;
    if (rec != item.rec_exp) begin
      report($sformatf(
             "MB %0d: record differs, zero_sad %0d best_sad %0d still %0b moving %0b roi %0b addr %0d, expected zero_sad %0d best_sad %0d still %0b moving %0b roi %0b addr %0d",
             item.rec_in.mb_addr,
             rec.zero_sad,
             rec.best_sad,
             rec.still,
             rec.moving,
             rec.roi,
             rec.mb_addr,
             item.rec_exp.zero_sad,
             item.rec_exp.best_sad,
             item.rec_exp.still,
             item.rec_exp.moving,
             item.rec_exp.roi,
             item.rec_exp.mb_addr
             ));
    end
    if (res != item.res_exp) begin
      report($sformatf(
             "MB %0d (%0d,%0d) mode %0d qp %0d: result mv (%0d,%0d) cost %0d sad %0d mvp (%0d,%0d) candidates %0d, expected mv (%0d,%0d) cost %0d sad %0d mvp (%0d,%0d) candidates %0d",
             item.rec_in.mb_addr,
             item.rec_in.mb_x,
             item.rec_in.mb_y,
             item.mode,
             item.rec_in.qp,
             res.mv_x,
             res.mv_y,
             res.cost,
             res.sad,
             res.mvp_x,
             res.mvp_y,
             res.candidates,
             item.res_exp.mv_x,
             item.res_exp.mv_y,
             item.res_exp.cost,
             item.res_exp.sad,
             item.res_exp.mvp_x,
             item.res_exp.mvp_y,
             item.res_exp.candidates
             ));
    end
    if (item.searched && !item.pa_seen) begin
      report($sformatf("MB %0d: result without a pre-analysis pulse", item.rec_in.mb_addr));
    end
  endfunction

  function automatic void cover_result(input ime_item item);
    int mv_x;
    int mv_y;
    int left_col;
    int top_row;
    bit past_x;
    bit past_y;
    mode_count[item.mode]++;
    if (item.rec_in.qp == 0) qp_count[0]++;
    if (item.rec_in.qp == 26) qp_count[1]++;
    if (item.rec_in.qp == 51) qp_count[2]++;
    if (!item.searched) return;
    if (item.answer.still) begin
      still_count++;
      return;
    end
    if (item.mode != 0) return;
    mv_x = item.results[ResMvX] / 4;
    mv_y = item.results[ResMvY] / 4;
    if (item.results[ResHitBound] != 0) bound_hits++;
    else early_stops++;
    if (mv_x == SearchRangeX || mv_x == -SearchRangeX) range_x_hits++;
    if (mv_y == SearchRangeY || mv_y == -SearchRangeY) range_y_hits++;
    if (item.results[ResSkippedRange] != 0) range_skips++;
    if (item.results[ResTies] != 0) tie_mbs++;
    if (item.results[ResStartX] != ((item.results[ResMvpX] + 2) >>> 2) ||
        item.results[ResStartY] != ((item.results[ResMvpY] + 2) >>> 2)) begin
      pred_clamped++;
    end
    left_col = 16 * int'(item.rec_in.mb_x) + mv_x;
    top_row  = 16 * int'(item.rec_in.mb_y) + mv_y;
    past_x   = (left_col < 0) || (left_col + 16 > pic_width);
    past_y   = (top_row < 0) || (top_row + 16 > pic_height);
    if (left_col < 0) past_edge[0]++;
    if (left_col + 16 > pic_width) past_edge[1]++;
    if (top_row < 0) past_edge[2]++;
    if (top_row + 16 > pic_height) past_edge[3]++;
    if (past_x && past_y) past_corner++;
  endfunction

  // one monitor, so that reads, answers, results and acceptances are seen in a fixed order
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_state();
      pa_ans_valid <= 1'b0;
      pa_ans <= '0;
      cur_mb_x <= 0;
      cur_mb_y <= 0;
    end else if (flush_if.flush) begin
      if (mb_in_if.ready || pa_ans_ready) begin
        report("mb_in.ready or pa_ans_ready high in a flush cycle");
      end
      if (measuring) flush_mid_search++;
      if (exp_q.size() > int'(measuring)) flush_buffered++;
      drop_state();
      pa_ans_valid <= 1'b0;
    end else begin
      bit win_fire;

      // window reads
      win_fire = win_if.req_valid && win_if.req_ready;
      if (win_if.req_valid && !win_if.req_ready) win_stalls++;
      if (win_fire) begin
        int x;
        int y;
        x = int'(win_if.req_x);
        y = int'(win_if.req_y);
        if (owner == null) begin
          report($sformatf("window read (%0d,%0d) with no MB in the search", x, y));
        end
        if (group == 0) begin
          group_x = x;
          group_y = y;
          reads_x.push_back(x);
          reads_y.push_back(y);
        end else if (x != group_x || y != group_y + 4 * group) begin
          report(
              $sformatf(
              "window read (%0d,%0d) is not group %0d of (%0d,%0d)", x, y, group, group_x, group_y
              ));
        end
        if (x < -SearchRangeX || x > SearchRangeX ||
            y - 4 * group < -SearchRangeY || y - 4 * group > SearchRangeY) begin
          report($sformatf("window read (%0d,%0d) group %0d outside the range", x, y, group));
        end
        if (reads_x.size() > CandMax + 2) begin
          report("more than 65 candidates read for one MB");
        end
      end

      // source reads follow each window handshake by WinReadLatency - 1 cycles
      if (skip_src_check == 0) begin
        if (src_if.req_valid != last_win_fire[WinReadLatency-2]) begin
          report($sformatf(
                 "source request %0b %0d cycles after window handshake %0b",
                 src_if.req_valid,
                 WinReadLatency - 1,
                 last_win_fire[WinReadLatency-2]
                 ));
        end else if (src_if.req_valid &&
                     int'(src_if.req_group) != last_win_group[WinReadLatency-2]) begin
          report($sformatf(
                 "source group %0d, window group %0d",
                 src_if.req_group,
                 last_win_group[WinReadLatency-2]
                 ));
        end
      end else begin
        skip_src_check--;
      end
      for (int index = WinReadLatency - 2; index > 0; index--) begin
        last_win_fire[index]  = last_win_fire[index-1];
        last_win_group[index] = last_win_group[index-1];
      end
      last_win_fire[0]  = win_fire;
      last_win_group[0] = group;
      if (win_fire) group = (group + 1) % GroupsPerCand;

      // pre-analysis
      if (pa_offering && pa_ans_ready) begin
        pa_offering = 1'b0;
        pa_pending = 1'b0;
        pa_ready_owed = 1'b0;
      end else if (pa_ready_owed && !pa_ans_ready) begin
        report("pa_ans_ready low while an answer is owed");
        pa_ready_owed = 1'b0;
      end
      if (pa_sad_valid) begin
        if (debug) $display("pulse cycle %0d addr %0d sad %0d", cycle, pa_rec.mb_addr, pa_sad);
        if (pa_pending) begin
          report("zero SAD pulse before the previous answer");
        end
        if (pa_q.size() == 0) begin
          report("unexpected zero SAD pulse");
        end else begin
          ime_item item;
          item = pa_q.pop_front();
          item.pa_seen = 1'b1;
          if (int'(pa_sad) != item.results[ResZeroSad]) begin
            report($sformatf(
                   "MB %0d: zero SAD %0d, expected %0d",
                   item.rec_in.mb_addr,
                   pa_sad,
                   item.results[ResZeroSad]
                   ));
          end
          if (int'(pa_quad_sad) != item.results[ResQuadSad]) begin
            report($sformatf(
                   "MB %0d: largest quadrant SAD %0d, expected %0d",
                   item.rec_in.mb_addr,
                   pa_quad_sad,
                   item.results[ResQuadSad]
                   ));
          end
          if (pa_rec.mb_addr != item.rec_in.mb_addr || pa_rec.epoch != item.rec_in.epoch ||
              pa_rec.qp != item.rec_in.qp) begin
            report($sformatf(
                   "MB %0d: pre-analysis record for MB %0d", item.rec_in.mb_addr, pa_rec.mb_addr));
          end
          pa_item = item;
          pa_pending = 1'b1;
          pa_ready_owed = 1'b1;
          pa_delay = chance(40) ? 0 : rand_range(1, pa_delay_max);
          if (pa_delay == 0) pa_quick++;
          if (pa_delay > 20) pa_slow++;
        end
      end
      if (pa_pending && !pa_offering) begin
        if (pa_delay == 0) begin
          pa_offering = 1'b1;
          pa_ans <= pa_item.answer;
        end else begin
          pa_delay--;
        end
      end
      pa_ans_valid <= pa_offering;

      // results
      if (mb_out_if.valid && !mb_out_if.ready) out_stalls++;
      if (mb_out_if.valid && mb_out_if.ready) begin
        if (exp_q.size() == 0) begin
          report($sformatf("unexpected result for MB %0d", mb_out_if.rec.mb_addr));
        end else begin
          ime_item item;
          item = exp_q.pop_front();
          check_result(item);
          cover_result(item);
          last_progress = cycle;
        end
      end

      // search cycles, without the stalls that the bound excludes
      if (measuring && cycle > last_accept) begin
        if (mb_in_if.ready) begin
          measuring = 1'b0;
          if (bound_cycles > worst_cycles) worst_cycles = bound_cycles;
          if (raw_cycles > worst_raw_cycles) worst_raw_cycles = raw_cycles;
          if (bound_cycles > int'(CycleBound)) begin
            report($sformatf("MB %0d took %0d cycles", owner.rec_in.mb_addr, bound_cycles));
          end
        end else begin
          raw_cycles++;
          if (!(win_if.req_valid && !win_if.req_ready) && !pa_ans_ready && exp_q.size() < 3) begin
            bound_cycles++;
          end
        end
      end

      if (exp_q.size() != 0 && cycle > last_accept && idle) begin
        report("idle with an MB in the unit");
      end

      // acceptance
      if (mb_in_if.valid && mb_in_if.ready) begin
        ime_item item;
        close_trace();
        if (presented_q.size() == 0) begin
          report("accepted an MB that was not presented");
        end else begin
          item = presented_q.pop_front();
          last_progress = cycle;
          if (debug) begin
            $display("accept cycle %0d addr %0d (presented %0d) qp %0d mode %0d epoch %0d", cycle,
                     mb_in_if.rec.mb_addr, item.rec_in.mb_addr, mb_in_if.rec.qp, ctx_in.mode,
                     mb_in_if.rec.epoch);
          end
          if (item.rec_in.epoch == flush_if.epoch) begin
            item.accept_cycle = cycle;
            exp_q.push_back(item);
            if (item.searched) pa_q.push_back(item);
            owner = item;
            cur_mb_x <= int'(item.rec_in.mb_x);
            cur_mb_y <= int'(item.rec_in.mb_y);
            measuring = 1'b1;
            bound_cycles = 0;
            raw_cycles = 0;
            last_accept = cycle;
            if (item.results[ResCandidates] > worst_candidates) begin
              worst_candidates = item.results[ResCandidates];
            end
          end else begin
            stale_drops++;
          end
        end
      end
    end
  end

  // neighbours B, C and D
  function automatic gv_ime_nbr_t make_nbr(input scenario_t scen, input bit in_picture,
                                           input int addr, input int slice_first);
    gv_ime_nbr_t nbr;
    nbr.avail = in_picture && (addr >= slice_first);
    nbr.inter = 1'b0;
    nbr.mv_x  = MvW'(rand_range(-2048, 2047));
    nbr.mv_y  = MvW'(rand_range(-2048, 2047));
    case (scen.nbr)
      NBR_REAL: begin
        if (nbr.avail) begin
          nbr.inter = pic_inter[addr];
          if (nbr.inter) begin
            nbr.mv_x = MvW'(pic_mv_x[addr] + rand_range(-3, 3));
            nbr.mv_y = MvW'(pic_mv_y[addr] + rand_range(-3, 3));
          end
        end
      end
      NBR_GUIDED: begin
        nbr.inter = 1'b1;
        nbr.mv_x  = MvW'(4 * scen.motion_x + rand_range(-6, 6));
        nbr.mv_y  = MvW'(4 * scen.motion_y + rand_range(-6, 6));
      end
      NBR_RANDOM: begin
        nbr.avail = chance(60);
        nbr.inter = chance(75);
        if (chance(85)) begin
          nbr.mv_x = MvW'(rand_range(-300, 300));
          nbr.mv_y = MvW'(rand_range(-200, 200));
        end
      end
      default: begin
        nbr.avail = 1'b0;
      end
    endcase
    return nbr;
  endfunction

  function automatic ime_item build_mb(input scenario_t scen, input int addr, input int slice_first,
                                       input logic [EpochW-1:0] epoch);
    ime_item item;
    int mb_x;
    int mb_y;
    int cols;
    int args[ModelArgs];
    int results[ModelResults];
    int trace[TraceLen];
    int pick;
    gv_ime_nbr_t nbr_b;
    gv_ime_nbr_t nbr_c;
    gv_ime_nbr_t nbr_d;

    item = new();
    cols = scen.mb_cols;
    mb_x = addr % cols;
    mb_y = addr / cols;

    item.rec_in.mb_addr = MbAddrW'(addr);
    item.rec_in.mb_x = MbXW'(mb_x);
    item.rec_in.mb_y = MbYW'(mb_y);
    item.rec_in.slice_first_mb = MbAddrW'(slice_first);
    case (scen.qp_policy)
      QP_LOW:   item.rec_in.qp = QpW'(rand_range(0, 20));
      QP_FIXED: item.rec_in.qp = QpW'(scen.qp_fixed);
      default: begin
        pick = rand_range(0, 3);
        item.rec_in.qp = (pick == 0) ? 6'd0 : (pick == 1) ? 6'd26 : (pick == 2) ? 6'd51 :
            QpW'(rand_range(0, 51));
      end
    endcase
    item.rec_in.pic_type = PIC_P;
    item.rec_in.stream = stream_e'(rand_range(0, 1));
    item.rec_in.first_in_slice = (addr == slice_first);
    item.rec_in.filler = 1'b0;
    item.rec_in.force_pcm = 1'b0;
    item.rec_in.still = 1'(rand_range(0, 1));
    item.rec_in.moving = 1'(rand_range(0, 1));
    item.rec_in.roi = 1'(rand_range(0, 1));
    item.rec_in.zero_sad = SadW'(rand_range(0, 65535));
    item.rec_in.best_sad = SadW'(rand_range(0, 65535));
    item.rec_in.epoch = epoch;

    item.mode = 0;
    if (chance(scen.other_mode_percent)) begin
      item.mode = rand_range(1, 3);
    end
    if (item.mode == 1) item.rec_in.pic_type = PIC_IDR;
    if (item.mode >= 2) item.rec_in.filler = 1'(rand_range(0, 1));
    item.searched = (item.mode == 0) || (item.mode == 1);
    item.ctx.mode = ime_mode_e'(item.mode);

    nbr_b = make_nbr(scen, mb_y > 0, addr - cols, slice_first);
    nbr_c = make_nbr(scen, mb_y > 0 && mb_x < cols - 1, addr - cols + 1, slice_first);
    nbr_d = make_nbr(scen, mb_y > 0 && mb_x > 0, addr - cols - 1, slice_first);
    item.ctx.above = nbr_b;
    item.ctx.above_right = nbr_c;
    item.ctx.above_left = nbr_d;

    item.answer.still = chance(scen.still_percent);
    item.answer.moving = 1'(rand_range(0, 1));
    item.answer.roi = 1'(rand_range(0, 1));

    args[ArgMbX] = mb_x;
    args[ArgMbY] = mb_y;
    args[ArgMbAddr] = addr;
    args[ArgSliceFirst] = slice_first;
    args[ArgQp] = int'(item.rec_in.qp);
    args[ArgMode] = item.mode;
    args[ArgStill] = int'(item.answer.still);
    args[ArgLeftX] = left_x;
    args[ArgLeftY] = left_y;
    args[ArgB] = int'(nbr_b.avail);
    args[ArgB+1] = int'(nbr_b.inter);
    args[ArgB+2] = int'(nbr_b.mv_x);
    args[ArgB+3] = int'(nbr_b.mv_y);
    args[ArgC] = int'(nbr_c.avail);
    args[ArgC+1] = int'(nbr_c.inter);
    args[ArgC+2] = int'(nbr_c.mv_x);
    args[ArgC+3] = int'(nbr_c.mv_y);
    args[ArgD] = int'(nbr_d.avail);
    args[ArgD+1] = int'(nbr_d.inter);
    args[ArgD+2] = int'(nbr_d.mv_x);
    args[ArgD+3] = int'(nbr_d.mv_y);
    gv_ime_model_mb(args, results, trace);
    item.results = results;
    item.trace = trace;

    item.rec_exp = item.rec_in;
    item.rec_exp.best_sad = item.rec_in.zero_sad;
    item.res_exp = '0;
    if (item.searched) begin
      item.rec_exp.zero_sad = SadW'(results[ResZeroSad]);
      item.rec_exp.best_sad = SadW'(results[ResSad]);
      item.rec_exp.still = item.answer.still;
      item.rec_exp.moving = item.answer.moving;
      item.rec_exp.roi = item.answer.roi;
      item.res_exp.mv_x = MvW'(results[ResMvX]);
      item.res_exp.mv_y = MvW'(results[ResMvY]);
      item.res_exp.cost = CostW'(results[ResCost]);
      item.res_exp.sad = SadW'(results[ResSad]);
      item.res_exp.mvp_x = MvW'(results[ResMvpX]);
      item.res_exp.mvp_y = MvW'(results[ResMvpY]);
      item.res_exp.candidates = CandW'(results[ResCandidates]);
    end
    return item;
  endfunction

  // release the input, with junk on the record and context
  task automatic release_input();
    mb_in_if.valid <= 1'b0;
    mb_in_if.rec <= gv_mb_rec_t'({$bits(gv_mb_rec_t) / 32 + 1{next_rand()}});
    ctx_in <= gv_ime_ctx_t'({$bits(gv_ime_ctx_t) / 32 + 1{next_rand()}});
    release_cycle = cycle;
  endtask

  // drive one MB until it is taken; the input stays driven for a back-to-back MB
  task automatic present(input ime_item item, input int gap);
    if (gap > 0) begin
      release_input();
      repeat (gap) @(posedge clk);
    end else if (release_cycle == cycle) begin
      // two nonblocking writes in one step of a timed task can land in either order
      @(posedge clk);
    end
    presented_q.push_back(item);
    mb_in_if.valid <= 1'b1;
    mb_in_if.rec <= item.rec_in;
    ctx_in <= item.ctx;
    do begin
      @(posedge clk);
    end while (!(rst_n && mb_in_if.ready && !flush_if.flush));
  endtask

  task automatic wait_drained();
    int waited;
    release_input();
    waited = 0;
    while ((exp_q.size() != 0 || presented_q.size() != 0) && waited < StallCycles) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    if (exp_q.size() != 0) begin
      report($sformatf("%0d results never came out", exp_q.size()));
    end
    if (!idle) begin
      report("not idle after the last result");
    end
    close_trace();
  endtask

  task automatic do_flush(input ime_item next_item);
    @(posedge clk);
    flush_if.flush <= 1'b1;
    flush_if.epoch <= flush_if.epoch + 1'b1;
    if (next_item != null) begin
      // presented in the flush cycle with the old epoch, so it must be taken and dropped
      presented_q.push_back(next_item);
      mb_in_if.valid <= 1'b1;
      mb_in_if.rec <= next_item.rec_in;
      ctx_in <= next_item.ctx;
    end
    @(posedge clk);
    flush_if.flush <= 1'b0;
    flushes++;
    if (next_item != null) begin
      do begin
        @(posedge clk);
      end while (!(mb_in_if.ready && !flush_if.flush));
      release_input();
    end
  endtask

  task automatic do_reset_then(input ime_item item);
    @(posedge clk);
    if (measuring) reset_mid_search++;
    rst_n <= 1'b0;
    repeat (rand_range(1, 4)) @(posedge clk);
    resets++;
    presented_q.push_back(item);
    rst_n <= 1'b1;
    mb_in_if.valid <= 1'b1;
    mb_in_if.rec <= item.rec_in;
    ctx_in <= item.ctx;
    @(posedge clk);
    if (!mb_in_if.ready) begin
      report("MB in the first cycle after reset not accepted");
      do begin
        @(posedge clk);
      end while (!mb_in_if.ready);
    end else begin
      first_cycle_accepts++;
    end
    release_input();
  endtask

  function automatic void note_finished(input ime_item item);
    int addr;
    addr = int'(item.rec_in.mb_addr);
    left_x = int'($signed(item.res_exp.mv_x));
    left_y = int'($signed(item.res_exp.mv_y));
    pic_mv_x[addr] = left_x;
    pic_mv_y[addr] = left_y;
    pic_inter[addr] = (item.mode < 2) && chance(85);
  endfunction

  // a new slice from first to the end of the slice that held it
  function automatic void start_slice(input int first, input int mbs, ref int slice_of[MaxPicMbs]);
    int old_first;
    old_first = slice_of[first];
    for (int index = first; index < mbs && slice_of[index] == old_first; index++) begin
      slice_of[index] = first;
    end
  endfunction

  task automatic run_scenario(input scenario_t scen);
    int mbs;
    int addr;
    int slice_first;
    int injections;
    int slice_of[MaxPicMbs];
    ime_item item;

    scenario_count++;
    pic_width  = 16 * scen.mb_cols;
    pic_height = 16 * scen.mb_rows;
    case (scen.content)
      CONTENT_NOISE: make_noise(1'b0);
      CONTENT_SMOOTH_NOISE: make_noise(1'b1);
      CONTENT_GRADIENT: make_gradient();
      CONTENT_BOWL: make_bowl(-40, -20);
      default: make_flat(scen.flat_ref);
    endcase
    if (scen.content == CONTENT_FLAT) begin
      for (int y = 0; y < pic_height; y++) begin
        for (int x = 0; x < pic_width; x++) begin
          src_pic[y][x] = scen.flat_src;
        end
      end
    end else begin
      make_source(scen.motion_x, scen.motion_y, scen.noise);
    end
    load_pictures();
    win_ready_percent = scen.win_ready_percent;
    out_ready_percent = scen.out_ready_percent;
    pa_delay_max = scen.pa_delay_max;

    mbs = scen.mb_cols * scen.mb_rows;
    slice_first = 0;
    for (int index = 0; index < mbs; index++) begin
      if (index > 0 && chance(scen.slice_percent)) slice_first = index;
      slice_of[index]  = slice_first;
      pic_mv_x[index]  = 0;
      pic_mv_y[index]  = 0;
      pic_inter[index] = 1'b0;
    end

    addr = 0;
    injections = 0;
    while (addr < mbs) begin
      item = build_mb(scen, addr, slice_of[addr], flush_if.epoch);
      present(item, chance(50) ? 0 : rand_range(1, scen.gap_max));
      note_finished(item);
      addr++;

      if (injections < 3 && chance(scen.flush_percent)) begin
        int restart;
        ime_item stale;
        injections++;
        release_input();
        restart = addr - 1 - ((addr - 1) % scen.mb_cols);
        repeat (chance(70) ? rand_range(0, 100) : rand_range(100, 400)) @(posedge clk);
        stale = null;
        if (chance(50) && addr < mbs) begin
          stale = build_mb(scen, addr, slice_of[addr], flush_if.epoch);
        end
        do_flush(stale);
        if (chance(50)) begin
          restart = addr - 1;
          start_slice(restart, mbs, slice_of);
        end
        if (chance(50)) begin
          // an old-epoch MB still arriving from upstream
          item = build_mb(scen, restart, slice_of[restart], flush_if.epoch - 1'b1);
          present(item, rand_range(0, 3));
        end
        addr = restart;
      end else if (injections < 3 && chance(scen.reset_percent)) begin
        int restart;
        injections++;
        release_input();
        restart = addr - 1 - ((addr - 1) % scen.mb_cols);
        if (chance(50)) begin
          restart = addr - 1;
          start_slice(restart, mbs, slice_of);
        end
        repeat (chance(70) ? rand_range(0, 100) : rand_range(100, 400)) @(posedge clk);
        left_x = 0;
        left_y = 0;
        item   = build_mb(scen, restart, slice_of[restart], flush_if.epoch);
        do_reset_then(item);
        note_finished(item);
        addr = restart + 1;
      end
    end
    wait_drained();
  endtask

  function automatic scenario_t base_scenario(input string name, input content_e content,
                                              input int motion_x, input int motion_y);
    scenario_t scen;
    scen.name = name;
    scen.content = content;
    scen.mb_cols = 6;
    scen.mb_rows = 4;
    scen.motion_x = motion_x;
    scen.motion_y = motion_y;
    scen.noise = 0;
    scen.flat_ref = 0;
    scen.flat_src = 0;
    scen.nbr = NBR_REAL;
    scen.qp_policy = QP_MIXED;
    scen.qp_fixed = 26;
    scen.still_percent = 8;
    scen.other_mode_percent = 0;
    scen.slice_percent = 6;
    scen.win_ready_percent = 100;
    scen.out_ready_percent = 100;
    scen.pa_delay_max = 12;
    scen.gap_max = 8;
    scen.flush_percent = 0;
    scen.reset_percent = 0;
    return scen;
  endfunction

  // bus conditions drawn per scenario
  function automatic void vary_traffic(ref scenario_t scen);
    int pick;
    pick = rand_range(0, 2);
    scen.win_ready_percent = (pick == 0) ? 100 : (pick == 1) ? 80 : 35;
    pick = rand_range(0, 2);
    scen.out_ready_percent = (pick == 0) ? 100 : (pick == 1) ? 60 : 10;
    scen.pa_delay_max = chance(30) ? 60 : 12;
  endfunction

  function automatic void plan_random();
    scenario_t scen;
    content_e  content;
    content = content_e'(rand_range(0, 4));
    scen = base_scenario("random", content, rand_range(-20, 20), rand_range(-12, 12));
    if (chance(25)) begin
      scen.motion_x = rand_range(-66, 66);
      scen.motion_y = rand_range(-42, 42);
    end
    scen.mb_cols = rand_range(4, MaxWidth / 16);
    scen.mb_rows = rand_range(2, 6);
    scen.noise = rand_range(0, 8);
    scen.flat_ref = rand_range(0, 255);
    scen.flat_src = chance(50) ? scen.flat_ref : rand_range(0, 255);
    scen.nbr = nbr_e'(rand_range(0, 3));
    scen.qp_policy = chance(80) ? QP_MIXED : QP_LOW;
    scen.still_percent = rand_range(0, 30);
    scen.other_mode_percent = rand_range(0, 25);
    scen.slice_percent = rand_range(0, 20);
    scen.gap_max = chance(50) ? 2 : 30;
    scen.flush_percent = rand_range(0, 6);
    scen.reset_percent = rand_range(0, 4);
    vary_traffic(scen);
    plan.push_back(scen);
  endfunction

  function automatic void plan_round();
    scenario_t scen;
    int signs_x[4];
    int signs_y[4];

    // noise with small motion
    scen = base_scenario("noise", CONTENT_NOISE, rand_range(-3, 3), rand_range(-3, 3));
    scen.noise = 6;
    vary_traffic(scen);
    plan.push_back(scen);

    scen =
        base_scenario("smooth noise", CONTENT_SMOOTH_NOISE, rand_range(-8, 8), rand_range(-6, 6));
    scen.noise = 3;
    vary_traffic(scen);
    plan.push_back(scen);

    // smooth gradients
    scen = base_scenario("gradient", CONTENT_GRADIENT, rand_range(-5, 5), rand_range(-5, 5));
    scen.nbr = NBR_RANDOM;
    vary_traffic(scen);
    plan.push_back(scen);

    // true motion at and past the range limits
    scen = base_scenario("range +x+y", CONTENT_SMOOTH_NOISE, 61, 37);
    scen.nbr = NBR_GUIDED;
    scen.mb_cols = 4;
    scen.mb_rows = 3;
    scen.still_percent = 0;
    vary_traffic(scen);
    plan.push_back(scen);
    scen.name = "range -x-y";
    scen.motion_x = -61;
    scen.motion_y = -37;
    plan.push_back(scen);
    scen.name = "range past";
    scen.motion_x = rand_range(0, 1) ? 64 : -64;
    scen.motion_y = rand_range(0, 1) ? 40 : -40;
    plan.push_back(scen);
    scen.name = "range near";
    scen.motion_x = rand_range(0, 1) ? 59 : -60;
    scen.motion_y = rand_range(0, 1) ? 36 : -35;
    plan.push_back(scen);
    scen.name = "range 37";
    scen.motion_x = rand_range(0, 1) ? 37 : -37;
    scen.motion_y = rand_range(-2, 2);
    plan.push_back(scen);

    // outward motion at every corner
    signs_x = '{-1, 1, -1, 1};
    signs_y = '{-1, -1, 1, 1};
    for (int corner = 0; corner < 4; corner++) begin
      scen = base_scenario(
          "corner",
          CONTENT_SMOOTH_NOISE,
          signs_x[corner] * rand_range(
              10, 40
          ),
          signs_y[corner] * rand_range(
              6, 30)
      );
      scen.name = $sformatf("corner %0d", corner);
      scen.nbr = chance(50) ? NBR_GUIDED : NBR_REAL;
      scen.mb_cols = 4;
      scen.mb_rows = 2 + rand_range(0, 1);
      scen.still_percent = 0;
      vary_traffic(scen);
      plan.push_back(scen);
    end

    // flat pictures tie everywhere
    scen = base_scenario("flat", CONTENT_FLAT, 0, 0);
    scen.flat_ref = rand_range(0, 255);
    scen.flat_src = chance(50) ? scen.flat_ref : rand_range(0, 255);
    scen.nbr = NBR_RANDOM;
    vary_traffic(scen);
    plan.push_back(scen);

    // a cost surface that keeps descending
    scen =
        base_scenario("descending", CONTENT_BOWL, rand_range(0, 1) ? 30 : -30, rand_range(-4, 4));
    scen.nbr = NBR_NONE;
    scen.qp_policy = QP_LOW;
    scen.still_percent = 0;
    scen.mb_cols = 4;
    scen.mb_rows = 2;
    plan.push_back(scen);

    // QP extremes
    for (int pick = 0; pick < 3; pick++) begin
      scen = base_scenario("qp", CONTENT_SMOOTH_NOISE, rand_range(-6, 6), rand_range(-6, 6));
      scen.qp_policy = QP_FIXED;
      scen.qp_fixed = (pick == 0) ? 0 : (pick == 1) ? 26 : 51;
      scen.name = $sformatf("qp %0d", scen.qp_fixed);
      scen.mb_cols = 4;
      scen.mb_rows = 2;
      scen.noise = 4;
      vary_traffic(scen);
      plan.push_back(scen);
    end

    // modes, flushes and resets under traffic
    scen = base_scenario("modes, flush and reset", CONTENT_SMOOTH_NOISE, rand_range(-10, 10),
                         rand_range(-8, 8));
    scen.noise = 4;
    scen.still_percent = 20;
    scen.other_mode_percent = 30;
    scen.mb_cols = 8;
    scen.mb_rows = 5;
    scen.flush_percent = 8;
    scen.reset_percent = 6;
    vary_traffic(scen);
    plan.push_back(scen);
    scen.name = "flush and reset, slow bus";
    scen.win_ready_percent = 40;
    scen.out_ready_percent = 15;
    scen.pa_delay_max = 60;
    plan.push_back(scen);
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    debug = $test$plusargs("ime_debug");
    release_cycle = -1;
    rng = seed * 32'd2246822519 + 32'd374761393;
    if (rng == 0) rng = 1;
    errors = 0;
    cycle = 0;
    last_progress = 0;
    pic_width = 64;
    pic_height = 32;
    left_x = 0;
    left_y = 0;
    win_ready_percent = 100;
    out_ready_percent = 100;
    pa_delay_max = 12;
    worst_cycles = 0;
    worst_raw_cycles = 0;
    worst_candidates = 0;
    last_accept = 0;
    drop_state();

    rst_n <= 1'b0;
    flush_if.flush <= 1'b0;
    flush_if.epoch <= '0;
    mb_in_if.valid <= 1'b0;
    mb_in_if.rec <= '0;
    ctx_in <= '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (!$value$plusargs("rounds=%d", rounds)) begin
      rounds = 6;
    end
    for (int round = 0; round < rounds; round++) begin
      plan_round();
      for (int index = 0; index < 4; index++) begin
        plan_random();
      end
    end

    // one call site, so that the timed task is not copied for every scenario
    foreach (plan[index]) begin
      if (debug) $display("scenario %0d: %s", index, plan[index].name);
      run_scenario(plan[index]);
    end

    $display("tb_ime seed %0d: %0d scenarios, %0d results checked", seed, scenario_count,
             mbs_checked);
    $display("  modes search %0d zero-only %0d bypass %0d unused %0d, still %0d", mode_count[0],
             mode_count[1], mode_count[2], mode_count[3], still_count);
    $display("  qp 0 %0d, qp 26 %0d, qp 51 %0d", qp_count[0], qp_count[1], qp_count[2]);
    $display("  iteration bound reached %0d, early stops %0d, worst candidates %0d", bound_hits,
             early_stops, worst_candidates);
    $display("  range limit x %0d y %0d, candidates skipped outside the range %0d", range_x_hits,
             range_y_hits, range_skips);
    $display("  best block past left %0d right %0d top %0d bottom %0d, past a corner %0d",
             past_edge[0], past_edge[1], past_edge[2], past_edge[3], past_corner);
    $display("  MBs with cost ties %0d, predictor clamped %0d", tie_mbs, pred_clamped);
    $display("  flushes %0d (mid-search %0d, buffered result %0d), stale MBs dropped %0d", flushes,
             flush_mid_search, flush_buffered, stale_drops);
    $display("  resets %0d (mid-search %0d), taken in the first cycle %0d", resets,
             reset_mid_search, first_cycle_accepts);
    $display("  window stalls %0d, output stalls %0d, answers next cycle %0d, late %0d",
             win_stalls, out_stalls, pa_quick, pa_slow);
    $display("  worst cycles per MB %0d within the bound rule, %0d with stalls", worst_cycles,
             worst_raw_cycles);
    finish_test();
  end

endmodule
