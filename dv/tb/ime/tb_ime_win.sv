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

  int          pixels      [MaxHeight][MaxWidth];
  int          width = 16;
  int          height = 16;
  int unsigned state = 0;

  // requests wait WinReadLatency - 1 cycles before their data is built
  localparam int unsigned Stages = WinReadLatency - 1;

  logic line_valid  [Stages];
  int   line_x      [Stages];
  int   line_y      [Stages];
  int   line_mb_x   [Stages];
  int   line_mb_y   [Stages];
  logic stage_valid;
  int   stage_x;
  int   stage_y;
  int   stage_mb_x;
  int   stage_mb_y;

  always_comb begin
    stage_valid = line_valid[Stages-1];
    stage_x = line_x[Stages-1];
    stage_y = line_y[Stages-1];
    stage_mb_x = line_mb_x[Stages-1];
    stage_mb_y = line_mb_y[Stages-1];
  end

  function automatic void set_size(input int new_width, input int new_height);
    width  = new_width;
    height = new_height;
  endfunction

  function automatic void set_row(input int row, input int values[MaxWidth]);
    for (int column = 0; column < MaxWidth; column++) begin
      pixels[row][column] = values[column];
    end
  endfunction

  function automatic int unsigned next_rand();
    if (state == 0) begin
      state = seed | 32'h1;
    end
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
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
    win.req_ready <= (next_rand() % 100) < ready_percent;

    if (!rst_n) begin
      for (int index = 0; index < Stages; index++) begin
        line_valid[index] <= 1'b0;
      end
      win.rsp_valid <= 1'b0;
    end else begin
      line_valid[0] <= win.req_valid && win.req_ready;
      line_x[0] <= int'(win.req_x);
      line_y[0] <= int'(win.req_y);
      line_mb_x[0] <= mb_x;
      line_mb_y[0] <= mb_y;
      for (int index = 1; index < Stages; index++) begin
        line_valid[index] <= line_valid[index-1];
        line_x[index] <= line_x[index-1];
        line_y[index] <= line_y[index-1];
        line_mb_x[index] <= line_mb_x[index-1];
        line_mb_y[index] <= line_mb_y[index-1];
      end
      win.rsp_valid <= stage_valid;
    end

    noise = next_rand();
    for (int row = 0; row < 4; row++) begin
      for (int column = 0; column < 16; column++) begin
        if (stage_valid) begin
          win.rsp_pixels[row][column] <=
              8'(sample (16 * stage_mb_x + stage_x + column, 16 * stage_mb_y + stage_y + row));
        end else begin
          win.rsp_pixels[row][column] <= 8'(noise >> (2 * column + row));
        end
      end
    end
  end

endmodule
