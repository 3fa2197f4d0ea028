module gv_rc_chk
  import gv_pkg::*;
#(
    localparam int unsigned MaxAnswerWait = 32
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        pic_valid,
    input logic                        pic_ready,
    input gv_pic_t                     pic,
    input logic                        acct_valid,
    input stream_e                     acct_stream,
    input logic                        acct_row_end,
    input logic                        acct_pic_end,
    input logic                        req_valid,
    input logic                        req_ready,
    input logic             [MbYW-1:0] row,
    input logic             [ QpW-1:0] qp,
    input gv_stream_state_t            state_in,
    input logic                        pic_over,
    input logic                        state_valid,
    input logic                        state_ready,
    input stream_e                     state_stream,
    input logic                        state_none,
    input gv_stream_state_t            state_out,
    input logic                        table_busy
);

  localparam int RowLead = 2;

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
      end else if (acct_own) begin
        if (acct_row_end) begin
          rows_ended <= rows_ended + 1;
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

  // A row lies within 1 of the picture QP, which rows 0 and 1 carry, unless it
  // moved by exactly the row step from the row above. A limit can cut that
  // step short, so a row at a limit it moved toward is exempt as well.
  a_row_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && answer && answered[0] && row != '0 && answered[row-1] && !held_flat |->
      ((qp <= answered_qp[0] + 1) && (qp + 1 >= answered_qp[0])) ||
      (qp == answered_qp[row-1] + setup.cfg.qp_row_step) ||
      (qp + setup.cfg.qp_row_step == answered_qp[row-1]) ||
      (qp == setup.cfg.qp_max && qp >= answered_qp[row-1]) ||
      (qp == setup.cfg.qp_min && qp <= answered_qp[row-1]))
  else
    gv_chk_pkg::fail($sformatf(
                     "%m: row %0d QP %0d after %0d, picture QP %0d, row step %0d",
                     row,
                     qp,
                     answered_qp[row-1],
                     answered_qp[0],
                     setup.cfg.qp_row_step
                     ));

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
