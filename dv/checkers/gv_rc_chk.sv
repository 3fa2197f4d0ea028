module gv_rc_chk
  import gv_pkg::*;
  import gv_rc_pkg::*;
#(
    localparam int unsigned MaxAnswerWait = 32
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             pic_valid,
    input logic                             pic_ready,
    input gv_pic_t                          pic,
    input logic                             acct_valid,
    input stream_e                          acct_stream,
    input logic                             acct_row_end,
    input logic                             acct_pic_end,
    input logic             [AcctBitsW-1:0] acct_bits,
    input logic                             req_valid,
    input logic                             req_ready,
    input logic             [     MbYW-1:0] row,
    input logic             [      QpW-1:0] qp,
    input gv_stream_state_t                 state_in,
    input logic                             pic_over,
    input logic                             state_valid,
    input logic                             state_ready,
    input stream_e                          state_stream,
    input logic                             state_none,
    input gv_stream_state_t                 state_out,
    input logic                             table_busy,
    input logic                             decide_valid,
    input logic             [     MbYW-1:0] decide_row,
    input logic             [   ShareW-1:0] decide_share,
    input logic             [   ShareW-1:0] share_total
);

  localparam int RowLead = 2;

  // row budget band in 32nds, and the least offset from the picture QP beyond it
  localparam longint unsigned BandLow = 28;
  localparam longint unsigned BandHigh = 36;
  localparam int BeyondOffset = 2;

  // picture in flight, from the setup handshake and the accounting events
  logic                             active;
  logic                             seen;
  logic                             ended;
  logic                             over;
  logic                             owed;
  gv_pic_t                          setup;
  gv_stream_state_t                 start_state;
  int unsigned                      rows_ended;
  int unsigned                      wait_cycles;
  logic             [MaxMbRows-1:0] answered;
  logic             [      QpW-1:0] answered_qp [MaxMbRows];

  // bits up to each row end, and where they lay against the row's budget
  longint unsigned                  pic_bits;
  longint unsigned                  bits_at_end [MaxMbRows];
  logic             [MaxMbRows-1:0] judged;
  logic             [MaxMbRows-1:0] over_band;
  logic             [MaxMbRows-1:0] under_band;
  longint unsigned                  target_eff;
  longint unsigned                  committed;
  longint unsigned                  budget;

  logic                             pic_fire;
  logic                             acct_own;
  logic                             answer;
  logic                             state_fire;
  logic                             held_flat;
  gv_stream_state_t                 carried;
  gv_stream_state_t                 returned;

  assign pic_fire = pic_valid && pic_ready;
  assign acct_own = active && acct_valid && acct_stream == setup.stream && !pic_fire;
  assign answer = req_valid && req_ready;
  assign state_fire = state_valid && state_ready;
  assign held_flat = !setup.cfg.rc_enable || setup.pic_type == PIC_P_SKIP;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      seen <= 1'b0;
      ended <= 1'b0;
      over <= 1'b0;
      owed <= 1'b0;
      rows_ended <= 0;
      wait_cycles <= 0;
      answered <= '0;
    end else begin
      if (pic_fire) begin
        active <= 1'b1;
        seen <= 1'b1;
        ended <= 1'b0;
        over <= 1'b0;
        setup <= pic;
        start_state <= state_in;
        rows_ended <= 0;
        answered <= '0;
        pic_bits <= 0;
        judged <= '0;
      end else if (acct_own) begin
        pic_bits <= pic_bits + longint'(acct_bits);
        if (acct_row_end) begin
          rows_ended <= rows_ended + 1;
          if (rows_ended < MaxMbRows) begin
            bits_at_end[rows_ended] <= pic_bits + longint'(acct_bits);
          end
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

      // the band of the row decided at this row end
      if (decide_valid && !pic_fire && int'(decide_row) + RowLead < MaxMbRows) begin
        judged[int'(decide_row)+RowLead] <= 1'b1;
        over_band[int'(decide_row)+RowLead] <= committed >= BandHigh * budget;
        under_band[int'(decide_row)+RowLead] <= committed < BandLow * budget;
      end

      if (answer && !pic_fire && int'(row) < MaxMbRows) begin
        answered[row] <= 1'b1;
        answered_qp[row] <= qp;
      end

      if (req_valid && !req_ready && seen && int'(row) < int'(rows_ended) + RowLead) begin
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
    carried.prev_qp = '0;
    carried.prev_bytes = '0;
    carried.bucket_level = '0;
    carried.scene_change = 1'b0;
    carried.skip_next = 1'b0;
    carried.prev_still = 1'b0;
    returned.prev_qp = '0;
    returned.prev_bytes = '0;
    returned.bucket_level = '0;
    returned.scene_change = 1'b0;
    returned.skip_next = 1'b0;
    returned.prev_still = 1'b0;
  end

  // V and W of the row rule at the decided row end, from the setup, the
  // accounted bits and the row shares in use
  always_comb begin
    target_eff = longint'(start_state.bucket_level) >> 3;
    if (target_eff > (longint'(setup.cfg.rc_target) >> 5)) begin
      target_eff = longint'(setup.cfg.rc_target) >> 5;
    end
    target_eff = longint'(setup.cfg.rc_target) - target_eff;
    committed = 32 * bits_at_end[decide_row] * longint'(share_total);
    budget = 8 * target_eff * longint'(decide_share);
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

  // two-row lag, and a bounded wait once the lag allows the answer
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && answer |-> seen && int'(row) < int'(rows_ended) + RowLead)
  else gv_chk_pkg::fail($sformatf("%m: row %0d answered with %0d rows ended", row, rows_ended));

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> wait_cycles < MaxAnswerWait)
  else
    gv_chk_pkg::fail(
        $sformatf("%m: row %0d held %0d cycles with %0d rows ended", row, wait_cycles, rows_ended));

  // row QPs inside the limits, stepped by at most the row step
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

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && answer && row != '0 && answered[row-1] |->
      (held_flat || row == MbYW'(1) ? qp == answered_qp[row-1] :
       (qp <= answered_qp[row-1] + setup.cfg.qp_row_step) &&
       (qp + setup.cfg.qp_row_step >= answered_qp[row-1])))
  else
    gv_chk_pkg::fail($sformatf(
                     "%m: row %0d QP %0d after %0d, row step %0d",
                     row,
                     qp,
                     answered_qp[row-1],
                     setup.cfg.qp_row_step
                     ));

  // Inside 7/8 to 9/8 of the budget at its row end a row lies within 1 of the
  // picture QP, which rows 0 and 1 carry, or has moved toward it by exactly the
  // row step. No limit cuts such a step, because the picture QP lies inside.
  a_row_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && answer && answered[0] && row > MbYW'(1) && answered[row-1] && !held_flat &&
      judged[row] && !over_band[row] && !under_band[row] |->
      ((qp <= answered_qp[0] + 1) && (qp + 1 >= answered_qp[0])) ||
      (qp + setup.cfg.qp_row_step == answered_qp[row-1] && qp > answered_qp[0] + 1) ||
      (qp == answered_qp[row-1] + setup.cfg.qp_row_step && qp + 1 < answered_qp[0]))
  else
    gv_chk_pkg::fail($sformatf(
                     "%m: row %0d QP %0d inside the band after %0d, picture QP %0d, row step %0d",
                     row,
                     qp,
                     answered_qp[row-1],
                     answered_qp[0],
                     setup.cfg.qp_row_step
                     ));

  // Beyond the band the offset is at least 2 in size, so the row reaches 2
  // from the picture QP, or moves by the row step toward it, or stops at the
  // limit on that side.
  a_row_over :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && answer && answered[0] && row > MbYW'(1) && answered[row-1] && !held_flat &&
      judged[row] && over_band[row] |->
      (int'(qp) >= int'(answered_qp[0]) + BeyondOffset) ||
      (qp == answered_qp[row-1] + setup.cfg.qp_row_step) || (qp == setup.cfg.qp_max))
  else
    gv_chk_pkg::fail($sformatf(
                     "%m: row %0d QP %0d over the band after %0d, picture QP %0d, row step %0d",
                     row,
                     qp,
                     answered_qp[row-1],
                     answered_qp[0],
                     setup.cfg.qp_row_step
                     ));

  a_row_under :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && answer && answered[0] && row > MbYW'(1) && answered[row-1] && !held_flat &&
      judged[row] && under_band[row] |->
      (int'(qp) + BeyondOffset <= int'(answered_qp[0])) ||
      (qp + setup.cfg.qp_row_step == answered_qp[row-1]) || (qp == setup.cfg.qp_min))
  else
    gv_chk_pkg::fail($sformatf(
                     "%m: row %0d QP %0d under the band after %0d, picture QP %0d, row step %0d",
                     row,
                     qp,
                     answered_qp[row-1],
                     answered_qp[0],
                     setup.cfg.qp_row_step
                     ));

  c_row_band_step :
  cover property (@(posedge clk) disable iff (!rst_n)
      answer && answered[0] && row > MbYW'(1) && answered[row-1] && !held_flat && judged[row] &&
      !over_band[row] && !under_band[row] && (qp > answered_qp[0] + 1 || qp + 1 < answered_qp[0]));

  c_row_over :
  cover property (@(posedge clk) disable iff (!rst_n)
      answer && row > MbYW'(1) && !held_flat && judged[row] && over_band[row]);

  c_row_under :
  cover property (@(posedge clk) disable iff (!rst_n)
      answer && row > MbYW'(1) && !held_flat && judged[row] && under_band[row]);

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && answer && answered[row] |-> qp == answered_qp[row])
  else
    gv_chk_pkg::fail($sformatf("%m: row %0d answered %0d, before %0d", row, qp, answered_qp[row]));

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

  // the row table of the picture before is complete when the next is set up
  a_table_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pic_fire |-> !table_busy)
  else gv_chk_pkg::fail($sformatf("%m: picture set up while the row table is written"));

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

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && state_valid && !state_none && !setup.cfg.rc_enable |->
      state_out.prev_qp == setup.qp && state_out.bucket_level == start_state.bucket_level &&
      !state_out.scene_change && !state_out.skip_next && !state_out.prev_still)
  else gv_chk_pkg::fail($sformatf("%m: state report with rate control off changed the bucket"));

endmodule
