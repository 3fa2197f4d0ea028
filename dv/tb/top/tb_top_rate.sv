module tb_top_rate;
  import tb_top_pkg::*;

  import "DPI-C" function int tb_top_open(
    input string path,
    input string mode
  );
  import "DPI-C" function int tb_top_get(input int slot);
  import "DPI-C" function void tb_top_close(input int slot);
  import "DPI-C" function int tb_top_model_field(input int index);
  import "DPI-C" function int tb_top_model_commit(
    input int index,
    input int field
  );

  localparam int FirstSeed = 36;
  localparam int Cases = 9;
  localparam int Pictures = 60;
  localparam int VgaPictures = 24;
  localparam longint unsigned VgaRunCycles = 20_000_000;
  localparam int Settle = 5;
  localparam int FirstQp = 30;
  localparam int unsigned RateRing = 32'h0002_0000;
  localparam int unsigned VgaRing = 32'h0010_0000;
  localparam int ModelPicQp = 22;
  localparam int ModelCommitCount = 21;
  localparam int ModelCommitReplayCap = 1;

  // a target and cap at which the model replays the first and the last MB of a row, in the IDR
  // picture and in P pictures
  localparam int CapRowsPictures = 5;
  localparam int unsigned CapRowsTarget = 3000;
  localparam int CapRowsCap = 900;
  localparam int CapRowsLatencyMin = 20;
  localparam int CapRowsLatencyMax = 150;
  localparam int CapRowsBackpressure = 30;

  // targets of the requirements, in percent
  localparam int PictureBand = 15;
  localparam int TotalBand = 5;

  // rate settings of the measurement: bucket of eight targets, high mark 80%, scene threshold
  // 2000, QP 10 to 45 with row steps of 1, and still detection off so that rate control steers
  // every MB, unless a case takes the default pre-analysis settings
  localparam int BucketTargets = 8;
  localparam int BucketHigh = 80;
  localparam int SceneThreshold = 2000;
  localparam int QpMin = 10;
  localparam int QpMax = 45;
  localparam int RowStep = 1;
  localparam int unsigned PreGain = 32'h0000_3000;
  localparam int unsigned PreStillOffset = 0;

  // one sequence: content, size, target, step picture and settings
  typedef struct {
    string command;
    string path;
    int width;
    int height;
    int pictures;
    int unsigned target;
    int step_at;
    int slice_cap;
    bit product_settings;
    bit held_to_band;
  } scenario_t;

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
      4: return "rate_light_off";
      5: return "rate_vga_pan";
      6: return "rate_texture";
      7: return "rate_porch_light_on";
      8: return "rate_cap_rows";
      default: return "unknown";
    endcase
  endfunction

  function automatic bit owns(input string name);
    for (int index = FirstSeed; index < FirstSeed + Cases; index++)
    if (name == name_of(index)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic scenario_t numpy(input string folder, input string name, input int width,
                                      input int height, input real sigma, input int unsigned target,
                                      input int pictures);
    scenario_t scenario;
    string size = $sformatf("%0dx%0d", width, height);
    scenario.command = $sformatf(
        "python3 dv/tests/cases/gen_cases.py %s --size %s --frames %0d --step-at %0d --case %s --sigma %0.0f",
        folder,
        size,
        pictures,
        pictures / 2,
        name,
        sigma
    );
    scenario.path = {folder, "/", name, "_", size, ".nv12"};
    scenario.width = width;
    scenario.height = height;
    scenario.pictures = pictures;
    scenario.target = target;
    scenario.step_at = pictures / 2;
    scenario.slice_cap = 0;
    scenario.product_settings = 1'b0;
    scenario.held_to_band = 1'b1;
    return scenario;
  endfunction

  function automatic scenario_t lavfi(input string folder, input string name, input int width,
                                      input int height, input int unsigned target,
                                      input int step_at);
    scenario_t scenario;
    string size = $sformatf("%0dx%0d", width, height);
    scenario.command =
        $sformatf("sh dv/tests/cases/lavfi_cases.sh %s %s %0d", folder, size, Pictures);
    scenario.path = {folder, "/", name, "_", size, ".nv12"};
    scenario.width = width;
    scenario.height = height;
    scenario.pictures = Pictures;
    scenario.target = target;
    scenario.step_at = step_at;
    scenario.slice_cap = 0;
    scenario.product_settings = 1'b0;
    scenario.held_to_band = 1'b1;
    return scenario;
  endfunction

  task automatic run(input string name, input int run_seed);
    string folder = $sformatf("%s/content", tb_top.u_host.out_dir);
    scenario_t scenario;
    seed = run_seed;
    if (name == "rate_pan_noise4") begin
      scenario = numpy(folder, "pan_step", 176, 144, 4, 700, Pictures);
    end else if (name == "rate_pan_noise8") begin
      scenario = numpy(folder, "pan_step", 176, 144, 8, 1500, Pictures);
    end else if (name == "rate_lavfi_pan") begin
      scenario = lavfi(folder, "lavfi_pan_step", 176, 144, 800, 30);
    end else if (name == "rate_porch_light") begin
      scenario = numpy(folder, "illumination_step", 176, 144, 4, 700, Pictures);
    end else if (name == "rate_light_off") begin
      scenario = numpy(folder, "illumination_off", 176, 144, 4, 700, Pictures);
      scenario.slice_cap = 1200;
    end else if (name == "rate_vga_pan") begin
      // fewer pictures, because a 640x480 picture takes about 450,000 cycles
      scenario = numpy(folder, "pan_step", 640, 480, 4, 6000, VgaPictures);
    end else if (name == "rate_texture") begin
      scenario = lavfi(folder, "lavfi_texture_step", 176, 144, 2000, 30);
      scenario.slice_cap = 1200;
      scenario.product_settings = 1'b1;
    end else if (name == "rate_porch_light_on") begin
      // a static porch codes far below its target by design, so only the caps and the step
      // picture are held to a figure
      scenario = lavfi(folder, "lavfi_porch_light_on", 176, 144, 700, 20);
      scenario.slice_cap = 1200;
      scenario.product_settings = 1'b1;
      scenario.held_to_band = 1'b0;
    end else if (name == "rate_cap_rows") begin
      scenario = numpy(folder, "illumination_off", 176, 144, 4, CapRowsTarget, CapRowsPictures);
      scenario.slice_cap = CapRowsCap;
      case_cap_rows(name, scenario);
      return;
    end else begin
      fail($sformatf("no rate control case named %s", name));
      return;
    end
    case_rate(name, scenario);
  endtask

  // every frame of a generated scenario
  task automatic load_content(input scenario_t scenario, output tb_picture pictures[$]);
    int slot;
    int value = 0;
    if ($system({scenario.command, " > /dev/null"}) != 0)
      tb_top.u_host.fatal($sformatf("content command failed: %s", scenario.command));
    slot = tb_top_open(scenario.path, "rb");
    for (int k = 0; k < scenario.pictures; k++) begin
      tb_picture pic = new(scenario.width, scenario.height);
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
      tb_top.u_host.fatal(
          $sformatf("rate content %s has fewer than %0d frames", scenario.path, scenario.pictures));
  endtask

  // error of a size against its goal, in hundredths of a percent
  function automatic int error_of(input longint size, input longint goal);
    return int'((10000 * (size - goal)) / goal);
  endfunction

  function automatic string percent(input int hundredths);
    int magnitude = hundredths < 0 ? -hundredths : hundredths;
    return $sformatf("%s%0d.%02d%%", hundredths < 0 ? "-" : "+", magnitude / 100, magnitude % 100);
  endfunction

  function automatic int magnitude(input int value);
    return value < 0 ? -value : value;
  endfunction

  // rate settings of the main stream
  function automatic tb_stream_cfg rate_cfg(input scenario_t scenario);
    tb_stream_cfg cfg = tb_top.stream_cfg(
        0, scenario.width, scenario.height, scenario.width > 176 ? VgaRing : RateRing
    );
    cfg.mode = 1 << ModeRcEn;
    cfg.slice_cap = scenario.slice_cap;
    cfg.rc_target = scenario.target;
    cfg.rc_bucket = BucketTargets * scenario.target;
    cfg.rc_ctrl = BucketHigh | SceneThreshold << 16;
    cfg.qp_min = QpMin;
    cfg.qp_max = QpMax;
    cfg.row_step = RowStep;
    if (!scenario.product_settings) begin
      cfg.pre_gain = PreGain;
      cfg.pre_still_offset = PreStillOffset;
    end
    return cfg;
  endfunction

  // the step on the main stream, every picture compared with the model
  task automatic case_rate(input string name, input scenario_t scenario);
    tb_picture pictures[$];
    tb_stream_cfg cfg = rate_cfg(scenario);
    longint total = 0;
    int worst = 0;
    int worst_picture = -1;
    int total_error;
    int unsigned bucket = BucketTargets * scenario.target;
    string qps = "";
    int skip_after = -1;

    load_content(scenario, pictures);
    if (scenario.width > 176) tb_top.max_run_cycles = VgaRunCycles;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);

    for (int k = 0; k < scenario.pictures; k++) begin
      tb_job job;
      int error;
      int qp;
      logic [31:0] level;
      tb_top.encode(0, pictures[k], FirstQp, 1'b0, $sformatf("%s picture %0d", name, k), job);
      qp = tb_top_model_field(ModelPicQp);
      tb_top.u_host.reg_read(ctx_addr(0, CtxBucketLevel), level);
      error = error_of(job.bytes, scenario.target);
      $display("tb_top: %s picture %0d type %0d QP %0d: %0d bytes, %s, bucket %0d", name, k,
               job.pic_type, qp, job.bytes, percent(error), level);
      total += job.bytes;
      if (k >= scenario.step_at) begin
        qps = $sformatf("%s %0d%s", qps, qp, job.pic_type == PicSkipOnly ? "s" : "");
        if (job.pic_type == PicSkipOnly && skip_after < 0) skip_after = k;
      end
      if (k == scenario.step_at) begin
        $display(
            "tb_top: rate %s: step picture %0d is %0d bytes against a target of %0d (%s), bucket %0d of %0d after it",
            name, k, job.bytes, scenario.target, percent(error), level, bucket);
        if (!scenario.held_to_band && 100 * level > BucketHigh * bucket)
          fail($sformatf(
               "%s: the step picture leaves the bucket at %0d, over %0d%% of %0d",
               name,
               level,
               BucketHigh,
               bucket
               ));
      end
      if (k >= scenario.step_at + Settle && magnitude(error) > magnitude(worst)) begin
        worst = error;
        worst_picture = k;
      end
    end
    tb_top.u_host.close_streams();

    total_error = error_of(total, longint'(scenario.target) * scenario.pictures);
    $display("tb_top: rate %s: picture QPs from the step at %0d on:%s", name, scenario.step_at,
             qps);
    if (skip_after >= 0)
      $display(
          "tb_top: rate %s: first skip-only picture after the step is picture %0d", name, skip_after
      );
    else $display("tb_top: rate %s: no skip-only picture after the step", name);
    $display("tb_top: rate %s: worst picture from %0d on %s (picture %0d), total %s", name,
             scenario.step_at + Settle, percent(worst), worst_picture, percent(total_error));
    $display("TB_METRIC: %s_worst_hundredths=%0d", name, worst);
    $display("TB_METRIC: %s_total_hundredths=%0d", name, total_error);
    if (!scenario.held_to_band) begin
      if (skip_after >= 0)
        fail($sformatf("%s: picture %0d after the step is skip-only", name, skip_after));
      return;
    end
    if (magnitude(worst) > 100 * PictureBand)
      fail($sformatf(
           "%s: picture %0d is %s from the target of %0d bytes, more than %0d%% after the step",
           name,
           worst_picture,
           percent(
               worst
           ),
           scenario.target,
           PictureBand
           ));
    // the total of the requirements is taken over 60 pictures
    if (scenario.pictures == Pictures && magnitude(total_error) > 100 * TotalBand)
      fail($sformatf(
           "%s: %0d pictures total %s from the target, more than %0d%%",
           name,
           scenario.pictures,
           percent(
               total_error
           ),
           TotalBand
           ));
  endtask

  // Cap replays of the first and the last MB of a row, whose slice trailer and new slice header
  // fall on either side of the row end that sets a row QP. Reads take 20 to 150 cycles and the
  // memory refuses a write address or beat in 30% of cycles, so that replays, row ends and row QP
  // requests meet at other cycles than with an ideal memory. Every picture is compared with the
  // model, and the case fails if the model's replays miss either kind of MB.
  task automatic case_cap_rows(input string name, input scenario_t scenario);
    tb_picture pictures[$];
    tb_stream_cfg cfg = rate_cfg(scenario);
    int cols = scenario.width / 16;
    int first_mbs = 0;
    int last_mbs = 0;

    load_content(scenario, pictures);
    tb_top.open_stream(0, cfg);
    tb_top.u_host.u_mem.set_read_latency(CapRowsLatencyMin, CapRowsLatencyMax);
    tb_top.u_host.u_mem.set_write_backpressure(CapRowsBackpressure);
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < scenario.pictures; k++) begin
      tb_job job;
      string replays = "";
      tb_top.encode(0, pictures[k], FirstQp, 1'b0, $sformatf("%s picture %0d", name, k), job);
      for (int n = 0; n < tb_top_model_field(ModelCommitCount); n++) begin
        int mb = tb_top_model_commit(n, 0);
        if (tb_top_model_commit(n, 1) != ModelCommitReplayCap) continue;
        replays = $sformatf("%s %0d", replays, mb);
        if (mb % cols == 0) first_mbs++;
        if (mb % cols == cols - 1) last_mbs++;
      end
      $display(
          "tb_top: %s picture %0d type %0d QP %0d: %0d bytes in %0d slices, cap replays at MB%s",
          name, k, job.pic_type, tb_top_model_field(ModelPicQp), job.bytes, job.slices, replays);
    end
    tb_top.u_host.close_streams();

    $display("tb_top: %s: %0d cap replays of the first MB of a row and %0d of the last", name,
             first_mbs, last_mbs);
    if (first_mbs == 0 || last_mbs == 0)
      fail($sformatf(
           "%s: the model replays %0d first and %0d last MBs of a row, so the case misses its condition",
           name,
           first_mbs,
           last_mbs
           ));
  endtask

  initial begin
    wait (tb_top.case_module == tb_top.ModuleRate);
    run(tb_top.case_name, tb_top.seed);
    tb_top.case_done = 1'b1;
  end

endmodule
