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


  gv_win_req_delay u_delay (
      .take (cwin.req_valid && cwin.req_ready),
      .req_x(int'(cwin.req_x)),
      .req_y(int'(cwin.req_y)),
      .*
  );

  always @(posedge clk) begin
    int unsigned noise;
    cwin.req_ready <= (u_delay.next_rand() % 100) < ready_percent;
    cwin.rsp_valid <= rst_n && u_delay.stage_valid;

    // byte 2p is Cb and byte 2p + 1 is Cr of pair p
    noise = u_delay.next_rand();
    for (int row = 0; row < 4; row++) begin
      for (int pair = 0; pair < 8; pair++) begin
        if (u_delay.stage_valid) begin
          cwin.rsp_bytes[row][2*pair] <= 8'(gv_fme_model_sample(
              PlaneCb,
              8 * u_delay.stage_mb_x + u_delay.stage_x + pair,
              8 * u_delay.stage_mb_y + u_delay.stage_y + row
          ));
          cwin.rsp_bytes[row][2*pair+1] <= 8'(gv_fme_model_sample(
              PlaneCr,
              8 * u_delay.stage_mb_x + u_delay.stage_x + pair,
              8 * u_delay.stage_mb_y + u_delay.stage_y + row
          ));
        end else begin
          cwin.rsp_bytes[row][2*pair]   <= 8'(noise >> (2 * pair + row));
          cwin.rsp_bytes[row][2*pair+1] <= 8'(noise >> (2 * pair + row + 1));
        end
      end
    end
  end

endmodule
