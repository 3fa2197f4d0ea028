module gv_issue_fill
  import gv_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            clear,
    input  logic [MbXW-1:0] look_x,
    input  logic [MbYW-1:0] look_y,
    output logic            covered,
    input  logic            mark,
    input  logic [MbXW-1:0] mark_x,
    input  logic [MbYW-1:0] mark_y
);

  // one entry per row parity, because the interlock keeps every MB in flight
  // within two rows and a replay never reaches a row whose entry was reused
  logic [1:0]           valid_q;
  logic [1:0][MbYW-1:0] row_q;
  logic [1:0][MbXW-1:0] first_q;

  logic                 look_slot;
  logic                 mark_slot;
  logic                 mark_covered;

  assign look_slot = look_y[0];
  assign mark_slot = mark_y[0];

  assign covered = valid_q[look_slot] && (row_q[look_slot] == look_y) &&
      (look_x >= first_q[look_slot]);
  assign mark_covered = valid_q[mark_slot] && (row_q[mark_slot] == mark_y) &&
      (mark_x >= first_q[mark_slot]);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_q <= '0;
      row_q   <= '0;
      first_q <= '0;
    end else if (mark && !mark_covered) begin
      valid_q[mark_slot] <= 1'b1;
      row_q[mark_slot]   <= mark_y;
      first_q[mark_slot] <= mark_x;
    end
  end

endmodule
