module tb_fme_cwin (
    input logic             clk,
    input logic             rst_n,
          gv_win_crd_if.win cwin,
    input int               mb_x,
    input int               mb_y,
    input int               ready_percent,
    input int unsigned      seed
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

  always @(posedge clk) begin
    int unsigned noise;
    cwin.req_ready <= (next_rand() % 100) < ready_percent;

    if (!rst_n) begin
      stage_valid    <= 1'b0;
      cwin.rsp_valid <= 1'b0;
    end else begin
      stage_valid    <= cwin.req_valid && cwin.req_ready;
      stage_x        <= int'(cwin.req_x);
      stage_y        <= int'(cwin.req_y);
      stage_mb_x     <= mb_x;
      stage_mb_y     <= mb_y;
      cwin.rsp_valid <= stage_valid;
    end

    // byte 2p is Cb and byte 2p + 1 is Cr of pair p
    noise = next_rand();
    for (int row = 0; row < 4; row++) begin
      for (int pair = 0; pair < 8; pair++) begin
        if (stage_valid) begin
          cwin.rsp_bytes[row][2*pair] <= 8'(gv_fme_model_sample(
              PlaneCb, 8 * stage_mb_x + stage_x + pair, 8 * stage_mb_y + stage_y + row
          ));
          cwin.rsp_bytes[row][2*pair+1] <= 8'(gv_fme_model_sample(
              PlaneCr, 8 * stage_mb_x + stage_x + pair, 8 * stage_mb_y + stage_y + row
          ));
        end else begin
          cwin.rsp_bytes[row][2*pair]   <= 8'(noise >> (2 * pair + row));
          cwin.rsp_bytes[row][2*pair+1] <= 8'(noise >> (2 * pair + row + 1));
        end
      end
    end
  end

endmodule
