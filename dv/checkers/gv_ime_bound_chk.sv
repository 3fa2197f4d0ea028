module gv_ime_bound_chk
  import gv_pkg::*;
  import gv_ime_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       accept,
    input logic                       flush,
    input logic                       win_req_valid,
    input logic                       win_req_ready,
    input logic signed [WinOffXW-1:0] win_req_x,
    input logic signed [WinOffYW-1:0] win_req_y,
    input logic                       pa_ans_ready,
    input logic                       plan,
    input logic                       result_waiting,
    input logic                       result_push,
    input logic signed [     MvW-1:0] result_x,
    input logic signed [     MvW-1:0] result_y
);

  localparam int RangeX = SearchRangeX;
  localparam int RangeY = SearchRangeY;
  localparam int unsigned CycleW = 10;
  localparam int unsigned ReadW = 7;
  localparam int unsigned VisitW = 5;
  localparam int unsigned StartBound = 28 + WinReadLatency;
  localparam int unsigned IterBound = 25 + WinReadLatency;

  logic active;
  logic read_fire;
  logic stalled;
  logic [1:0] req_group;
  logic [ReadW-1:0] reads;
  logic [VisitW-1:0] visits;
  logic [CycleW-1:0] elapsed;
  logic [CycleW-1:0] phase_cycles;
  logic signed [WinOffYW-1:0] group_y;

  assign read_fire = win_req_valid && win_req_ready;
  assign stalled   = (win_req_valid && !win_req_ready) || pa_ans_ready || result_waiting;
  assign group_y   = win_req_y - WinOffYW'({req_group, 2'b00});

  // reads, iterations and cycles of the MB in the search
  always_ff @(posedge clk) begin
    if (!rst_n || flush || accept) begin
      active <= rst_n && !flush && accept;
      req_group <= '0;
      reads <= '0;
      visits <= '0;
      elapsed <= '0;
      phase_cycles <= '0;
    end else if (active) begin
      if (result_push) begin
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
    end
  end

  // window offsets and result inside the range
  a_req_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_req_valid |-> win_req_x >= -WinOffXW'(RangeX) && win_req_x <= WinOffXW'(RangeX) &&
      group_y >= -WinOffYW'(RangeY) && group_y <= WinOffYW'(RangeY))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_result_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_push |-> result_x[1:0] == '0 && result_y[1:0] == '0 &&
      result_x >= -MvW'(4 * RangeX) && result_x <= MvW'(4 * RangeX) &&
      result_y >= -MvW'(4 * RangeY) && result_y <= MvW'(4 * RangeY))
  else gv_chk_pkg::fail($sformatf("%m"));

  // search bounds
  a_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reads <= ReadW'(CandMax))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_iter_bound :
  assert property (@(posedge clk) disable iff (!rst_n) visits <= VisitW'(IterMax))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_phase_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_cycles <= CycleW'((visits == '0) ? StartBound : IterBound))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_cycle_bound :
  assert property (@(posedge clk) disable iff (!rst_n) elapsed <= CycleW'(CycleBound))
  else gv_chk_pkg::fail($sformatf("%m"));

endmodule
