module gv_issue_qp
  import gv_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           restart,
    input  logic                           hold,
    input  logic                           active,
    input  logic             [   MbXW-1:0] mb_cols,
    input  logic             [MbRowsW-1:0] mb_rows,
    input  logic             [   MbYW-1:0] row,
    input  logic             [MbAddrW-1:0] row_start,
    input  logic                           row_done,
    input  logic             [MbAddrW-1:0] commit_addr,
    output logic             [    QpW-1:0] qp,
    output logic                           qp_valid,
    output logic                           busy,
           gv_rowqp_if.stage               row_qp
);

  // Rate control decides row n at the commit of MB n * mb_cols - RowLead - 1,
  // so the commit pointer has then reached n * mb_cols - RowLead.
  localparam int unsigned RowLead = 6;
  localparam int unsigned LagW = MbAddrW + 1;

  // one slot per row parity, for the current row and the next
  logic [    QpW-1:0] slot_qp     [2];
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
  logic [   LagW-1:0] commit_lead;
  logic [   LagW-1:0] next_start;
  logic               lag_cur_q;
  logic               lag_next_q;

  assign cur_slot = row[0];
  assign next_slot = ~row[0];
  assign row_wide = MbRowsW'(row);

  // A row is asked for only once the MB that decides it has committed, so the
  // answer never waits on an MB that a replay would have to issue again. A
  // request held over a restart would otherwise block the request of the
  // replayed row. The comparisons are registered and cleared whenever the row
  // start or the commit pointer may move back, so a late result is never
  // too permissive.
  assign commit_lead = LagW'(commit_addr) + LagW'(RowLead);
  assign next_start = LagW'(row_start) + LagW'(mb_cols);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lag_cur_q  <= 1'b0;
      lag_next_q <= 1'b0;
    end else begin
      lag_cur_q  <= !(restart || hold || row_done) && (commit_lead >= LagW'(row_start));
      lag_next_q <= !(restart || hold || row_done) && (commit_lead >= next_start);
    end
  end

  assign want_cur = active && !slot_valid[cur_slot] && lag_cur_q;
  assign want_next = active && slot_valid[cur_slot] && !slot_valid[next_slot] &&
      (row_wide + 1'b1 < mb_rows) && lag_next_q;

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
