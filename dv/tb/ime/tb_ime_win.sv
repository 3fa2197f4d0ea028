module tb_ime_win #(
    parameter int MaxWidth  = 256,
    parameter int MaxHeight = 128
) (
    input logic            clk,
    input logic            rst_n,
          gv_win_rd_if.win win,
    input int              mb_x,
    input int              mb_y,
    input int              ready_percent,
    input int unsigned     seed
);
  import gv_pkg::*;

  int pixels      [MaxHeight][MaxWidth];
  int width = 16;
  int height = 16;

  gv_win_req_delay u_delay (
      .take (win.req_valid && win.req_ready),
      .req_x(int'(win.req_x)),
      .req_y(int'(win.req_y)),
      .*
  );

  function automatic void set_size(input int new_width, input int new_height);
    width  = new_width;
    height = new_height;
  endfunction

  function automatic void set_row(input int row, input int values[MaxWidth]);
    for (int column = 0; column < MaxWidth; column++) begin
      pixels[row][column] = values[column];
    end
  endfunction

  // picture edges repeat outwards
  function automatic int sample (input int x, input int y);
    int column;
    int row;
    column = (x < 0) ? 0 : ((x >= width) ? width - 1 : x);
    row = (y < 0) ? 0 : ((y >= height) ? height - 1 : y);
    return pixels[row][column];
  endfunction

  always @(posedge clk) begin
    int unsigned noise;
    win.req_ready <= (u_delay.next_rand() % 100) < ready_percent;
    win.rsp_valid <= rst_n && u_delay.stage_valid;

    noise = u_delay.next_rand();
    for (int row = 0; row < 4; row++) begin
      for (int column = 0; column < 16; column++) begin
        if (u_delay.stage_valid) begin
          win.rsp_pixels[row][column] <= 8'(sample (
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
