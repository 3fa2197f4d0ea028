module tb_fme_win (
    input logic            clk,
    input logic            rst_n,
          gv_win_rd_if.win win,
    input int              mb_x,
    input int              mb_y,
    input int              ready_percent,
    input int unsigned     seed
);
  import gv_pkg::*;
  import tb_fme_dpi::*;

  int unsigned state = 0;

  logic        stage_valid;
  int          stage_x;
  int          stage_y;
  int          stage_mb_x;
  int          stage_mb_y;

  function automatic int unsigned next_rand();
    if (state == 0) begin
      state = seed | 32'h1;
    end
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  // the response is built one cycle after the handshake and seen one cycle later
  always @(posedge clk) begin
    int unsigned noise;
    win.req_ready <= (next_rand() % 100) < ready_percent;

    if (!rst_n) begin
      stage_valid   <= 1'b0;
      win.rsp_valid <= 1'b0;
    end else begin
      stage_valid   <= win.req_valid && win.req_ready;
      stage_x       <= int'(win.req_x);
      stage_y       <= int'(win.req_y);
      stage_mb_x    <= mb_x;
      stage_mb_y    <= mb_y;
      win.rsp_valid <= stage_valid;
    end

    noise = next_rand();
    for (int row = 0; row < 4; row++) begin
      for (int column = 0; column < 16; column++) begin
        if (stage_valid) begin
          win.rsp_pixels[row][column] <=
              8'(gv_fme_model_sample(PlaneLuma, 16 * stage_mb_x + stage_x + column,
                                     16 * stage_mb_y + stage_y + row));
        end else begin
          win.rsp_pixels[row][column] <= 8'(noise >> (2 * column + row));
        end
      end
    end
  end

  initial begin
    if (WinReadLatency != 2) begin
      $fatal(1, "tb_fme_win models a window read latency of 2");
    end
  end

endmodule
