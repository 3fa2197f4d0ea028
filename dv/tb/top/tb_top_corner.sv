module tb_top_corner;
  import tb_top_pkg::*;

  localparam int unsigned DeepRing = 32'h0004_0000;
  localparam int unsigned LargeRing = 32'h0001_1000;
  localparam int Margin = 10;
  localparam int Shift = 8;
  localparam int StepPictures = 6;
  localparam int FloorMax = 512;
  localparam int KindPSkip = 0;
  localparam int KindPL0 = 1;

  int seed = 1;

  function automatic void fail(input string message);
    tb_top.u_host.fail(message);
  endfunction

  task automatic encode(input int stream, input tb_picture pic, input int qp, input bit force_idr,
                        input string label, output tb_job job);
    tb_top.encode(stream, pic, qp, force_idr, label, job);
  endtask

  // an IDR and a P picture of a moving square at a size of the limits
  task automatic run_size(input int width, input int height);
    tb_stream_cfg cfg = tb_top.stream_cfg(0, width, height, DeepRing);
    tb_job job;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < 2; k++)
      encode(0, tb_top.scene(width, height, k), 30, 1'b0, $sformatf(
             "%s picture %0d", cfg.geometry(), k), job);
    tb_top.u_host.close_streams();
  endtask

  // IDR and P pictures 8 pixels apart diagonally, so that one corner MB of each P picture finds
  // its best vector past that corner of the reference; positions are in quarter samples
  task automatic run_corners();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 64, 64, LargeRing);
    tb_job job;
    int idr_x[4] = '{0, Shift, 0, Shift};
    int idr_y[4] = '{0, Shift, Shift, 0};
    int corner_x[4] = '{0, 3, 0, 3};
    int corner_y[4] = '{0, 3, 3, 0};
    string names[4] = '{"top left", "bottom right", "bottom left", "top right"};

    // Still detection is turned off, because each P picture is the first of its stream and takes
    // its floor from FLOOR_MAX, which makes the shifted corner MB still.
    cfg.pre_gain = 32'h0000_3000;
    cfg.pre_still_offset = 0;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < 4; k++) begin
      tb_picture ref_pic = new(64, 64);
      tb_picture pic = new(64, 64);
      int mb = 4 * corner_y[k] + corner_x[k];
      int x0;
      int y0;
      ref_pic.separable(idr_x[k], idr_y[k], Margin);
      pic.separable(Shift - idr_x[k], Shift - idr_y[k], Margin);
      encode(0, ref_pic, 20, 1'b0, $sformatf("reference for the %s corner", names[k]), job);
      encode(0, pic, 26, 1'b0, $sformatf("P picture for the %s corner", names[k]), job);
      tb_top.u_host.close_streams();
      tb_top.u_host.reg_write(ctx_addr(0, CtxStreamCmd), 32'h1);
      tb_top.u_host.forget_stream(0);
      if (!job.modelled) continue;

      // the block the corner MB predicts from must start or end outside the picture
      x0 = 64 * corner_x[k] + job.model_mv_x[mb];
      y0 = 64 * corner_y[k] + job.model_mv_y[mb];
      $display("tb_top: %s corner MB %0d: kind %0d, vector (%0d, %0d) quarter samples", names[k],
               mb, job.model_kind[mb], job.model_mv_x[mb], job.model_mv_y[mb]);
      if (!(job.model_kind[mb] inside {KindPSkip, KindPL0}) ||
          (corner_x[k] == 0 ? x0 >= 0 : x0 <= 64 * 3) ||
          (corner_y[k] == 0 ? y0 >= 0 : y0 <= 64 * 3))
        fail($sformatf(
             "%s: %s corner MB has kind %0d and vector (%0d, %0d), expected an inter vector past the corner",
             job.describe(),
             names[k],
             job.model_kind[mb],
             job.model_mv_x[mb],
             job.model_mv_y[mb]
             ));
    end
  endtask

  // R-1: a light step up and a smaller one down in the next picture; with the noise floor
  // clamped, the step down is still seen as motion
  task automatic run_light_steps();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 64, 64, LargeRing);
    tb_job jobs[StepPictures];
    tb_rng noise = new(seed);
    int light[StepPictures] = '{0, 0, 0, 40, 20, 20};
    int coded = 0;
    cfg.mode = 1 << ModeMmapEn;
    cfg.pre_floor = 32'(FloorMax) << 16 | 32'd32;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < StepPictures; k++) begin
      tb_picture pic = new(64, 64);
      pic.texture(0, 0, 11);
      foreach (pic.luma[i]) pic.luma[i] = clip8(int'(pic.luma[i]) + light[k]);
      pic.add_noise(noise, 3);
      encode(0, pic, 30, 1'b0, $sformatf("picture %0d with light %0d", k, light[k]), jobs[k]);
      if (jobs[k].floor_read && jobs[k].floor_seen > FloorMax)
        fail($sformatf(
             "%s: NOISE_FLOOR %0d above FLOOR_MAX %0d",
             jobs[k].describe(),
             jobs[k].floor_seen,
             FloorMax
             ));
    end
    tb_top.u_host.close_streams();
    if (!jobs[4].parsed) return;
    foreach (jobs[4].mb_kind[m]) coded += int'(jobs[4].mb_kind[m] != KindPSkip);
    $display("tb_top: step down: %0d of 16 MBs coded, NOISE_FLOOR %0d before it", coded,
             jobs[3].floor_seen);
    if (coded < 14)
      fail($sformatf(
           "%s: %0d of 16 MBs coded after a step down of 20, expected 14 or more",
           jobs[4].describe(),
           coded
           ));
  endtask

  task automatic run(input string name, input int run_seed);
    seed = run_seed;
    case (name)
      "tall": run_size(64, 1080);
      "corners": run_corners();
      "wide": run_size(2560, 32);
      "light_steps": run_light_steps();
      default: fail($sformatf("no corner case named %s", name));
    endcase
  endtask

  initial begin
    wait (tb_top.case_module == tb_top.ModuleCorner);
    run(tb_top.case_name, tb_top.seed);
    tb_top.case_done = 1'b1;
  end

endmodule
