module tb_top_rate;
  import tb_top_pkg::*;

  import "DPI-C" function int tb_top_open(
    input string path,
    input string mode
  );
  import "DPI-C" function int tb_top_get(input int slot);
  import "DPI-C" function void tb_top_close(input int slot);

  localparam int FirstSeed = 36;
  localparam int Cases = 4;
  localparam int Width = 176;
  localparam int Height = 144;
  localparam int Pictures = 60;
  localparam int StepAt = 30;
  localparam int Settle = 5;
  localparam int FirstQp = 30;
  localparam int unsigned RateRing = 32'h0002_0000;

  // targets of the requirements, in percent
  localparam int PictureBand = 15;
  localparam int TotalBand = 5;

  // rate settings of the measurement: bucket of eight targets, high mark 80%, scene threshold
  // 2000, QP 10 to 45 with row steps of 1, and still detection off so that rate control steers
  // every MB
  localparam int BucketTargets = 8;
  localparam int BucketHigh = 80;
  localparam int SceneThreshold = 2000;
  localparam int QpMin = 10;
  localparam int QpMax = 45;
  localparam int RowStep = 1;
  localparam int unsigned PreGain = 32'h0000_3000;
  localparam int unsigned PreStillOffset = 0;

  int seed = 1;

  function automatic void fail(input string message);
    tb_top.u_host.fail(message);
  endfunction

  function automatic string name_of(input int index);
    case (index - FirstSeed)
      0: return "rate_pan_noise4";
      1: return "rate_pan_noise8";
      2: return "rate_lavfi_pan";
      3: return "rate_porch_light";
      default: return "unknown";
    endcase
  endfunction

  function automatic bit owns(input string name);
    for (int index = FirstSeed; index < FirstSeed + Cases; index++)
    if (name == name_of(index)) return 1'b1;
    return 1'b0;
  endfunction

  task automatic run(input string name, input int run_seed);
    string folder = $sformatf("%s/content", tb_top.u_host.out_dir);
    string numpy = $sformatf(
        "python3 dv/tests/cases/gen_cases.py %s --size %0dx%0d --frames %0d --step-at %0d",
        folder,
        Width,
        Height,
        Pictures,
        StepAt
    );
    string picture_size = $sformatf("%0dx%0d", Width, Height);
    seed = run_seed;
    if (name == "rate_pan_noise4")
      case_rate(name, {numpy, " --case pan_step --sigma 4"}, {
                folder, "/pan_step_", picture_size, ".nv12"}, 700);
    else if (name == "rate_pan_noise8")
      case_rate(name, {numpy, " --case pan_step --sigma 8"}, {
                folder, "/pan_step_", picture_size, ".nv12"}, 1500);
    else if (name == "rate_lavfi_pan")
      case_rate(name, $sformatf(
                "sh dv/tests/cases/lavfi_cases.sh %s %s %0d", folder, picture_size, Pictures), {
                folder, "/lavfi_pan_step_", picture_size, ".nv12"}, 800);
    else if (name == "rate_porch_light")
      case_rate(name, {numpy, " --case illumination_step --sigma 4"}, {
                folder, "/illumination_step_", picture_size, ".nv12"}, 700);
    else fail($sformatf("no rate control case named %s", name));
  endtask

  // every frame of a generated sequence
  task automatic load_content(input string command, input string path,
                              output tb_picture pictures[$]);
    int slot;
    int value = 0;
    if ($system({command, " > /dev/null"}) != 0)
      tb_top.u_host.fatal($sformatf("content command failed: %s", command));
    slot = tb_top_open(path, "rb");
    for (int k = 0; k < Pictures; k++) begin
      tb_picture pic = new(Width, Height);
      foreach (pic.luma[i]) begin
        value = tb_top_get(slot);
        pic.luma[i] = byte'(value);
      end
      foreach (pic.chroma[i]) begin
        value = tb_top_get(slot);
        pic.chroma[i] = byte'(value);
      end
      pictures.push_back(pic);
    end
    tb_top_close(slot);
    if (slot < 0 || value < 0)
      tb_top.u_host.fatal($sformatf("rate content %s has fewer than %0d frames", path, Pictures));
  endtask

  // error of a size against its goal, in hundredths of a percent
  function automatic int error_of(input longint size, input longint goal);
    return int'((10000 * (size - goal)) / goal);
  endfunction

  function automatic string percent(input int hundredths);
    int magnitude = hundredths < 0 ? -hundredths : hundredths;
    return $sformatf("%s%0d.%02d%%", hundredths < 0 ? "-" : "+", magnitude / 100, magnitude % 100);
  endfunction

  // the illumination step at StepAt on the main stream, every picture compared with the model
  task automatic case_rate(input string name, input string command, input string path,
                           input int unsigned target);
    tb_picture pictures[$];
    tb_stream_cfg cfg = tb_top.stream_cfg(0, Width, Height, RateRing);
    longint total = 0;
    int worst = 0;
    int worst_picture = -1;
    int total_error;

    load_content(command, path, pictures);
    cfg.mode = 1 << ModeRcEn;
    cfg.rc_target = target;
    cfg.rc_bucket = BucketTargets * target;
    cfg.rc_ctrl = BucketHigh | SceneThreshold << 16;
    cfg.qp_min = QpMin;
    cfg.qp_max = QpMax;
    cfg.row_step = RowStep;
    cfg.pre_gain = PreGain;
    cfg.pre_still_offset = PreStillOffset;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);

    for (int k = 0; k < Pictures; k++) begin
      tb_job job;
      int error;
      tb_top.encode(0, pictures[k], FirstQp, 1'b0, $sformatf("%s picture %0d", name, k), job);
      error = error_of(job.bytes, target);
      $display("tb_top: %s picture %0d type %0d: %0d bytes, %s", name, k, job.pic_type, job.bytes,
               percent(error));
      total += job.bytes;
      if (k >= StepAt + Settle && (error < 0 ? -error : error) > (worst < 0 ? -worst : worst)) begin
        worst = error;
        worst_picture = k;
      end
    end
    tb_top.u_host.close_streams();

    total_error = error_of(total, longint'(target) * Pictures);
    $display("tb_top: rate %s: worst picture from %0d on %s (picture %0d), total %s", name,
             StepAt + Settle, percent(worst), worst_picture, percent(total_error));
    $display("TB_METRIC: %s_worst_hundredths=%0d", name, worst);
    $display("TB_METRIC: %s_total_hundredths=%0d", name, total_error);
    if ((worst < 0 ? -worst : worst) > 100 * PictureBand)
      fail($sformatf(
           "%s: picture %0d is %s from the target of %0d bytes, more than %0d%% after the step",
           name,
           worst_picture,
           percent(
               worst
           ),
           target,
           PictureBand
           ));
    if ((total_error < 0 ? -total_error : total_error) > 100 * TotalBand)
      fail($sformatf(
           "%s: %0d pictures total %s from the target, more than %0d%%",
           name,
           Pictures,
           percent(
               total_error
           ),
           TotalBand
           ));
  endtask

  initial begin
    wait (tb_top.case_module == tb_top.ModuleRate);
    run(tb_top.case_name, tb_top.seed);
    tb_top.case_done = 1'b1;
  end

endmodule
