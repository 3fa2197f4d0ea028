module gv_win_req_delay
  import gv_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        take,
    input int          req_x,
    input int          req_y,
    input int          mb_x,
    input int          mb_y,
    input int unsigned seed
);

  // requests wait WinReadLatency - 1 cycles before their data is built
  localparam int unsigned Stages = WinReadLatency - 1;

  logic        line_valid  [Stages];
  int          line_x      [Stages];
  int          line_y      [Stages];
  int          line_mb_x   [Stages];
  int          line_mb_y   [Stages];
  int unsigned state = 0;
  logic        stage_valid;
  int          stage_x;
  int          stage_y;
  int          stage_mb_x;
  int          stage_mb_y;

  always_comb begin
    stage_valid = line_valid[Stages-1];
    stage_x = line_x[Stages-1];
    stage_y = line_y[Stages-1];
    stage_mb_x = line_mb_x[Stages-1];
    stage_mb_y = line_mb_y[Stages-1];
  end

  // only the owner draws, so the ready and noise draws of a cycle keep their order
  function automatic int unsigned next_rand();
    if (state == 0) begin
      state = seed | 32'h1;
    end
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < Stages; index++) begin
        line_valid[index] <= 1'b0;
      end
    end else begin
      line_valid[0] <= take;
      line_x[0] <= req_x;
      line_y[0] <= req_y;
      line_mb_x[0] <= mb_x;
      line_mb_y[0] <= mb_y;
      for (int index = 1; index < Stages; index++) begin
        line_valid[index] <= line_valid[index-1];
        line_x[index] <= line_x[index-1];
        line_y[index] <= line_y[index-1];
        line_mb_x[index] <= line_mb_x[index-1];
        line_mb_y[index] <= line_mb_y[index-1];
      end
    end
  end

endmodule
