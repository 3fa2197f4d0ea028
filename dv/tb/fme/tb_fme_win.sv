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

  gv_win_req_delay u_delay (
      .take (win.req_valid && win.req_ready),
      .req_x(int'(win.req_x)),
      .req_y(int'(win.req_y)),
      .*
  );

  // the response is built WinReadLatency - 1 cycles after the handshake and
  // seen one cycle later
  always @(posedge clk) begin
    int unsigned noise;
    win.req_ready <= (u_delay.next_rand() % 100) < ready_percent;
    win.rsp_valid <= rst_n && u_delay.stage_valid;

    noise = u_delay.next_rand();
    for (int row = 0; row < 4; row++) begin
      for (int column = 0; column < 16; column++) begin
        if (u_delay.stage_valid) begin
          win.rsp_pixels[row][column] <= 8'(gv_fme_model_sample(
              PlaneLuma,
              16 * u_delay.stage_mb_x + u_delay.stage_x + column,
              16 * u_delay.stage_mb_y + u_delay.stage_y + row
          ));
        end else begin
          win.rsp_pixels[row][column] <= 8'(noise >> (2 * column + row));
        end
      end
    end
  end

endmodule
