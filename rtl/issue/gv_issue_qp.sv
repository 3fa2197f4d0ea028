module gv_issue_qp
  import gv_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           restart,
    input  logic                           active,
    input  logic             [MbRowsW-1:0] mb_rows,
    input  logic             [   MbYW-1:0] row,
    input  logic                           row_done,
    input  logic             [MbRowsW-1:0] commit_row,
    output logic             [    QpW-1:0] qp,
    output logic                           qp_valid,
    output logic                           busy,
           gv_rowqp_if.stage               row_qp
);

  // one slot per row parity, for the current row and the next
  logic [    QpW-1:0] slot_qp    [2];
  logic [        1:0] slot_valid;
  logic               req_q;
  logic [   MbYW-1:0] req_row_q;
  logic               stale_q;

  logic               cur_slot;
  logic               next_slot;
  logic [MbRowsW-1:0] row_wide;
  logic               want_cur;
  logic               want_next;
  logic               answer;

  assign cur_slot = row[0];
  assign next_slot = ~row[0];
  assign row_wide = MbRowsW'(row);

  // a row is asked for once the row two above it has committed, so the
  // answer never waits on MBs that are not issued yet
  assign want_cur = active && !slot_valid[cur_slot] && (commit_row + 1'b1 >= row_wide);
  assign want_next = active && slot_valid[cur_slot] && !slot_valid[next_slot] &&
      (row_wide + 1'b1 < mb_rows) && (commit_row >= row_wide);

  assign row_qp.req_valid = rst_n && req_q;
  assign row_qp.row = req_row_q;
  assign answer = req_q && row_qp.req_ready;

  assign qp = slot_qp[cur_slot];
  assign qp_valid = slot_valid[cur_slot];
  assign busy = req_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      req_q <= 1'b0;
      req_row_q <= '0;
      stale_q <= 1'b0;
    end else begin
      // the request is held until it is answered, even when a flush or a
      // restart has made it useless, and its answer is then dropped
      if (answer) begin
        req_q   <= 1'b0;
        stale_q <= 1'b0;
        if (!stale_q && !restart) begin
          slot_valid[req_row_q[0]] <= 1'b1;
        end
      end else if (!req_q && !restart && (want_cur || want_next)) begin
        req_q <= 1'b1;
        req_row_q <= want_cur ? row : row + 1'b1;
      end

      if (row_done) begin
        slot_valid[cur_slot] <= 1'b0;
      end

      if (restart) begin
        slot_valid <= '0;
        if (req_q && !answer) begin
          stale_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (answer && !stale_q) begin
      slot_qp[req_row_q[0]] <= row_qp.qp;
    end
  end

endmodule
