module gv_rc_chk
  import gv_pkg::*;
  import gv_rc_pkg::*;
#(
    localparam int unsigned MaxAnswerWait = 200
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           pic_valid,
    input logic                           pic_ready,
    input gv_pic_t                        pic,
    input logic                           acct_valid,
    input stream_e                        acct_stream,
    input logic                           acct_mb_valid,
    input logic             [MbAddrW-1:0] acct_mb_addr,
    input logic                           acct_pic_end,
    input logic                           req_valid,
    input logic                           req_ready,
    input logic             [   MbYW-1:0] row,
    input logic             [    QpW-1:0] qp,
    input gv_stream_state_t               state_in,
    input logic                           pic_over,
    input logic                           state_valid,
    input logic                           state_ready,
    input stream_e                        state_stream,
    input logic                           state_none,
    input gv_stream_state_t               state_out,
    input logic                           decide_push,
    input logic                           decide_room,
    input logic                           still_push,
    input logic                           still_room
);

  // picture in flight, from the setup handshake and the accounting events
  logic                             active;
  logic                             seen;
  logic                             ended;
  logic                             over;
  logic                             owed;
  gv_pic_t                          setup;
  gv_stream_state_t                 start_state;
  int unsigned                      wait_cycles;
  logic             [MaxMbRows-1:0] decided;
  logic             [MaxMbRows-1:0] answered;
  logic             [      QpW-1:0] answered_qp [MaxMbRows];

  logic                             pic_fire;
  logic                             acct_own;
  logic                             answer;
  logic                             state_fire;
  logic                             steered;
  gv_stream_state_t                 carried;
  gv_stream_state_t                 returned;

  assign pic_fire = pic_valid && pic_ready;
  assign acct_own = active && acct_valid && acct_stream == setup.stream && !pic_fire;
  assign answer = req_valid && req_ready;
  assign state_fire = state_valid && state_ready;
  assign steered = setup.cfg.rc_enable && setup.pic_type != PIC_P_SKIP;

  // plan of the picture: k, the decision column, the fractional QP and its
  // integer part
  int cols;
  int rows;
  int lead_rows;
  int column;
  int q6;
  int pic_qp;
  int fraction;
  int decided_row;

  function automatic int clip(input int value);
    if (value < int'(setup.cfg.qp_min)) return int'(setup.cfg.qp_min);
    if (value > int'(setup.cfg.qp_max)) return int'(setup.cfg.qp_max);
    return value;
  endfunction

  function automatic int plan_of(input int at_row);
    int phase = at_row % 6;
    return clip(pic_qp + ((phase + 1) * fraction) / 6 - (phase * fraction) / 6);
  endfunction

  always_comb begin
    cols = int'(setup.mb_cols);
    rows = int'(setup.mb_rows);
    lead_rows = (cols >= int'(DecideLead)) ? 1 : 2;
    column = lead_rows * cols - int'(DecideLead);
    q6 = start_state.ref_valid ? int'(start_state.qp6) : 6 * clip(int'(setup.qp));
    if (q6 < 6 * int'(setup.cfg.qp_min)) q6 = 6 * int'(setup.cfg.qp_min);
    if (q6 > 6 * int'(setup.cfg.qp_max)) q6 = 6 * int'(setup.cfg.qp_max);
    pic_qp = q6 / 6;
    fraction = q6 % 6;
    // row decided by the MB of this event, or -1
    decided_row = -1;
    if (acct_mb_valid && int'(acct_mb_addr) >= column && cols > 0 &&
        (int'(acct_mb_addr) - column) % cols == 0) begin
      decided_row = (int'(acct_mb_addr) - column) / cols + lead_rows;
      if (decided_row >= rows) decided_row = -1;
    end
  end

  // a row may be answered once its QP is final: rows below k at once, every
  // other row after the event of its decision MB, and every row after pic_end
  logic final_due;

  assign final_due = !steered || int'(row) < lead_rows || decided[row] || ended;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      seen <= 1'b0;
      ended <= 1'b0;
      over <= 1'b0;
      owed <= 1'b0;
      wait_cycles <= 0;
      decided <= '0;
      answered <= '0;
    end else begin
      if (pic_fire) begin
        active <= 1'b1;
        seen <= 1'b1;
        ended <= 1'b0;
        over <= 1'b0;
        setup <= pic;
        start_state <= state_in;
        decided <= '0;
        answered <= '0;
      end else if (acct_own) begin
        if (decided_row >= 0) begin
          decided[decided_row] <= 1'b1;
        end
        if (acct_pic_end) begin
          active <= 1'b0;
          ended  <= 1'b1;
        end
      end

      if (pic_over) begin
        over <= 1'b1;
      end

      // a picture is owed its report from the setup until the report is taken
      if (pic_fire) begin
        owed <= 1'b1;
      end else if (state_fire) begin
        owed <= 1'b0;
      end

      if (answer && !pic_fire && int'(row) < MaxMbRows) begin
        answered[row] <= 1'b1;
        answered_qp[row] <= qp;
      end

      if (req_valid && !req_ready && seen && final_due) begin
        wait_cycles <= wait_cycles + 1;
      end else begin
        wait_cycles <= 0;
      end
    end
  end


  // the fields rate control leaves alone
  always_comb begin
    carried = start_state;
    returned = state_out;
    carried.qp6 = '0;
    carried.bucket_level = '0;
    carried.scene_change = 1'b0;
    carried.skip_next = 1'b0;
    carried.prev_still = 1'b0;
    returned.qp6 = '0;
    returned.bucket_level = '0;
    returned.scene_change = 1'b0;
    returned.skip_next = 1'b0;
    returned.prev_still = 1'b0;
  end

  // quiet in reset
  assert property (@(posedge clk) !rst_n |-> !req_ready && !state_valid)
  else gv_chk_pkg::fail($sformatf("%m: output valid while rst_n is low"));

  // handshakes held until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && pic_valid && !pic_ready |=> pic_valid && $stable(
      pic
  ))
  else gv_chk_pkg::fail($sformatf("%m: picture setup changed before it was taken"));

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && req_valid && !req_ready |=> req_valid && $stable(
      row
  ))
  else gv_chk_pkg::fail($sformatf("%m: row QP request changed before it was answered"));

  // lag of the decision MB, and a bounded wait once the row is due
  a_row_lag :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && answer |-> seen && final_due)
  else
    gv_chk_pkg::fail($sformatf("%m: row %0d answered before its decision MB, %0d columns", row, cols
                     ));

  a_row_wait :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> wait_cycles < MaxAnswerWait)
  else
    gv_chk_pkg::fail($sformatf("%m: row %0d held %0d cycles after it was due", row, wait_cycles));

  // no decision is lost for want of room
  a_decide_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && decide_push |-> decide_room)
  else gv_chk_pkg::fail($sformatf("%m: decision queue full"));

  a_still_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && still_push |-> still_room)
  else gv_chk_pkg::fail($sformatf("%m: queue of still counts full"));

  // row QPs inside the limits and the range around the picture QP
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && answer && setup.cfg.rc_enable |->
      qp >= setup.cfg.qp_min && qp <= setup.cfg.qp_max)
  else
    gv_chk_pkg::fail(
        $sformatf(
        "%m: row %0d QP %0d outside %0d to %0d", row, qp, setup.cfg.qp_min, setup.cfg.qp_max));

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && answer && !setup.cfg.rc_enable |-> qp == setup.qp)
  else
    gv_chk_pkg::fail($sformatf(
                     "%m: row %0d QP %0d with rate control off, job QP %0d", row, qp, setup.qp));

  a_row_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && answer && steered |->
      int'(qp) >= pic_qp - int'(RowRange) && int'(qp) <= pic_qp + 1 + int'(RowRange))
  else
    gv_chk_pkg::fail(
        $sformatf("%m: row %0d QP %0d outside the range around picture QP %0d", row, qp, pic_qp));

  // rows without a decision take their plan, and a skip-only picture the
  // picture QP
  a_row_plan :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && answer && steered && (int'(row) < lead_rows || (ended && !decided[row])) |->
      int'(qp) == plan_of(
      int'(row)
  ))
  else
    gv_chk_pkg::fail(
        $sformatf("%m: row %0d QP %0d without a decision, planned %0d", row, qp, plan_of(int'(row))
        ));

  a_row_skip :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && answer && setup.cfg.rc_enable && setup.pic_type == PIC_P_SKIP |->
      int'(qp) == clip(
      pic_qp
  ))
  else gv_chk_pkg::fail($sformatf("%m: row %0d QP %0d of a skip-only picture", row, qp));

  // a decided row lies within the row step of the row above
  a_row_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && answer && steered && row != '0 && decided[row] && answered[row-1] |->
      (qp <= answered_qp[row-1] + setup.cfg.qp_row_step) &&
      (qp + setup.cfg.qp_row_step >= answered_qp[row-1]))
  else
    gv_chk_pkg::fail($sformatf(
                     "%m: row %0d QP %0d after %0d, row step %0d",
                     row,
                     qp,
                     answered_qp[row-1],
                     setup.cfg.qp_row_step
                     ));

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && answer && answered[row] |-> qp == answered_qp[row])
  else
    gv_chk_pkg::fail($sformatf("%m: row %0d answered %0d, before %0d", row, qp, answered_qp[row]));

  c_row_up :
  cover property (@(posedge clk) disable iff (!rst_n)
      answer && steered && decided[row] && int'(qp) >= pic_qp + 3);

  c_row_down :
  cover property (@(posedge clk) disable iff (!rst_n)
      answer && steered && decided[row] && int'(qp) + 3 <= pic_qp);

  c_two_rows :
  cover property (@(posedge clk) disable iff (!rst_n)
      answer && steered && decided[row] && lead_rows == 2);

  // report held until the sequencer takes it
  a_state_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && state_valid && !state_ready |=> state_valid && $stable(
      state_stream
  ) && $stable(
      state_none
  ) && $stable(
      state_out
  ))
  else gv_chk_pkg::fail($sformatf("%m: state report changed or dropped before it was taken"));

  // one report per picture, with state after a pic_end event and without after an end that had none
  a_state_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && state_valid |-> owed && state_stream == setup.stream &&
      (state_none ? over && !ended : ended))
  else gv_chk_pkg::fail($sformatf("%m: state report without a picture end, or a second one"));

  a_setup_after_report :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pic_fire |-> !owed || state_fire)
  else
    gv_chk_pkg::fail($sformatf("%m: picture set up before the report of the one before was taken"));

  a_over_once :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pic_over |-> seen && !over)
  else gv_chk_pkg::fail($sformatf("%m: end of picture without a picture, or twice"));

  a_pic_end_before_over :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && acct_own && acct_pic_end |-> !over)
  else gv_chk_pkg::fail($sformatf("%m: pic_end event after the sequencer ended the picture"));

  c_state_waits :
  cover property (@(posedge clk) disable iff (!rst_n) state_valid && !state_ready && !state_none);

  c_state_none :
  cover property (@(posedge clk) disable iff (!rst_n) state_fire && state_none);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && state_valid |-> returned == carried)
  else gv_chk_pkg::fail($sformatf("%m: state report changed a field rate control does not own"));

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && state_valid && !state_none && setup.cfg.rc_enable |->
      state_out.bucket_level <= 32'(setup.cfg.rc_bucket_size) &&
      (setup.pic_type == PIC_P || !state_out.skip_next))
  else
    gv_chk_pkg::fail($sformatf(
                     "%m: bucket level %0d over %0d, or skip asked after type %0d",
                     state_out.bucket_level,
                     setup.cfg.rc_bucket_size,
                     setup.pic_type
                     ));

  // the fractional QP moves only after a P picture with a reference, and stays
  // inside the limits
  a_state_qp6 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && state_valid && !state_none && setup.cfg.rc_enable |->
      (!start_state.ref_valid ? int'(state_out.qp6) == q6 :
       setup.pic_type != PIC_P ? state_out.qp6 == start_state.qp6 :
       state_out.qp6 == start_state.qp6 ||
       (int'(state_out.qp6) >= 6 * int'(setup.cfg.qp_min) &&
        int'(state_out.qp6) <= 6 * int'(setup.cfg.qp_max))))
  else
    gv_chk_pkg::fail(
        $sformatf(
        "%m: fractional QP %0d after %0d, type %0d", state_out.qp6, start_state.qp6, setup.pic_type
        ));

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && state_valid && !state_none && !setup.cfg.rc_enable |->
      int'(state_out.qp6) == 6 * int'(setup.qp) &&
      state_out.bucket_level == start_state.bucket_level && !state_out.scene_change &&
      !state_out.skip_next && !state_out.prev_still)
  else gv_chk_pkg::fail($sformatf("%m: state report with rate control off changed the bucket"));

endmodule
