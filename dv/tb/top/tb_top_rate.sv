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
  localparam int Cases = 12;
  localparam int DetailSeed = 110;
  localparam int DetailCases = 6;
  localparam int Pictures = 60;
  localparam int VgaPictures = 24;
  localparam longint unsigned VgaRunCycles = 20_000_000;
  localparam int Settle = 5;
  localparam int FirstQp = 30;
  localparam int unsigned RateRing = 32'h0002_0000;
  localparam int unsigned VgaRing = 32'h0010_0000;
  localparam int ModelPicType = 1;
  localparam int ModelBytes = 4;
  localparam int ModelPicQp = 22;
  localparam int ModelCommitCount = 21;
  localparam int ModelCommitReplayCap = 1;
  localparam int ModelRcTarget = 25;
  localparam int ModelQp6Before = 26;
  localparam int ModelQp6After = 27;
  localparam int ModelQp6Plan = 28;
  localparam int ModelRowOffset = 29;

  // a target and cap at which the model replays the first and the last MB of a row, in the IDR
  // picture and in P pictures
  localparam int CapRowsPictures = 5;
  localparam int unsigned CapRowsTarget = 3000;
  localparam int CapRowsCap = 1000;
  localparam int CapRowsLatencyMin = 20;
  localparam int CapRowsLatencyMax = 150;
  localparam int CapRowsBackpressure = 30;

  // targets of the requirements, in percent
  localparam int PictureBand = 15;
  localparam int TotalBand = 5;

  // pictures after the step whose mean row offset may lie beyond one QP
  localparam int OffsetRunLimit = 2;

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

  // the detailed pan of the 60-picture total: settings at reset apart from rate control, the
  // motion map, QP 0 to 51 and the scene threshold
  localparam int DetailStep = 20;
  localparam int DetailSceneThreshold = 1024;
  localparam int DetailCap = 800;

  // the detailed pan from QP 20 at 8 bytes a MB, whose IDR picture fills the bucket, still more
  // than half full when the light steps up at picture 8. Content seed 6 keeps pictures 13 to 17
  // in the band under a pull of a 32nd of the target, so a miss there comes from the bucket.
  localparam int LowStartPictures = 18;
  localparam int LowStartStep = 8;
  localparam int unsigned LowStartTarget = 792;
  localparam int LowStartQp = 20;
  localparam int LowStartContentSeed = 6;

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
    int idr_period;
    int idr_ratio;
    int bucket_targets;
    int bucket_high;
    int first_qp;
    int qp_min;
    int qp_max;
    int scene_threshold;
    bit mmap;
    bit product_settings;
    bit held_to_band;
    bit held_to_total;
    bit step_checked;
    bit skip_expected;
    bit cap_expected;
    bit full_before_step;
    bit each_in_band;
  } scenario_t;

  // what the model reports of one picture, with its error against its own target and against
  // the configured target, which the band of the requirements is taken from
  typedef struct {
    int pic_type;
    int bytes;
    int target;
    int qp6_plan;
    int qp6_before;
    int qp6_after;
    int row_offset;
    int error;
    int band;
  } picture_t;

  int seed = 1;

  function automatic void fail(input string message);
    tb_top.u_host.fail(message);
  endfunction

  function automatic string name_of(input int index);
    if (index >= DetailSeed)
      case (index - DetailSeed)
        0: return "rate_detail_pan";
        1: return "rate_detail_pan_qp37";
        2: return "rate_detail_pan_large";
        3: return "rate_detail_pan_large_qp37";
        4: return "rate_detail_pan_cap";
        5: return "rate_low_start_step";
        default: return "unknown";
      endcase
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
      9: return "rate_scene_skip";
      10: return "rate_idr_period";
      11: return "rate_right_detail";
      default: return "unknown";
    endcase
  endfunction

  function automatic bit owns(input string name);
    for (int index = FirstSeed; index < FirstSeed + Cases; index++)
    if (name == name_of(index)) return 1'b1;
    for (int index = DetailSeed; index < DetailSeed + DetailCases; index++)
    if (name == name_of(index)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic scenario_t settings(input string folder, input string name, input int width,
                                         input int height, input int unsigned target,
                                         input int pictures, input int step_at);
    scenario_t scenario;
    string size = $sformatf("%0dx%0d", width, height);
    scenario.path = {folder, "/", name, "_", size, ".nv12"};
    scenario.width = width;
    scenario.height = height;
    scenario.pictures = pictures;
    scenario.target = target;
    scenario.step_at = step_at;
    scenario.slice_cap = 0;
    scenario.idr_period = 0;
    scenario.idr_ratio = int'(RcIdrReset);
    scenario.bucket_targets = BucketTargets;
    scenario.bucket_high = BucketHigh;
    scenario.first_qp = FirstQp;
    scenario.qp_min = QpMin;
    scenario.qp_max = QpMax;
    scenario.scene_threshold = SceneThreshold;
    scenario.mmap = 1'b0;
    scenario.product_settings = 1'b0;
    scenario.held_to_band = 1'b1;
    scenario.held_to_total = 1'b1;
    scenario.step_checked = 1'b0;
    scenario.skip_expected = 1'b0;
    scenario.cap_expected = 1'b0;
    scenario.full_before_step = 1'b0;
    scenario.each_in_band = 1'b0;
    return scenario;
  endfunction

  // the step at picture step_at, half way unless given
  function automatic scenario_t numpy(input string folder, input string name, input int width,
                                      input int height, input real sigma, input int unsigned target,
                                      input int pictures, input int step_at = -1);
    scenario_t scenario;
    if (step_at < 0) step_at = pictures / 2;
    scenario = settings(folder, name, width, height, target, pictures, step_at);
    scenario.command = $sformatf(
        "python3 dv/tests/cases/gen_cases.py %s --size %0dx%0d --frames %0d --step-at %0d --case %s --sigma %0.0f",
        folder,
        width,
        height,
        pictures,
        step_at,
        name,
        sigma
    );
    return scenario;
  endfunction

  function automatic scenario_t lavfi(input string folder, input string name, input int width,
                                      input int height, input int unsigned target,
                                      input int step_at);
    scenario_t scenario = settings(folder, name, width, height, target, Pictures, step_at);
    scenario.command = $sformatf("sh dv/tests/cases/lavfi_cases.sh %s %0dx%0d %0d", folder, width,
                                 height, Pictures);
    return scenario;
  endfunction

  // Pictures that need their target all the way and a light step at picture 20, so the total and
  // the band after the step are both held. No picture is mostly still under these settings.
  function automatic scenario_t detail_pan(input string folder, input int width, input int height,
                                           input int unsigned target, input int first_qp,
                                           input int scene_threshold);
    scenario_t scenario = numpy(
        folder, "detail_pan", width, height, 4, target, Pictures, DetailStep
    );
    scenario.first_qp = first_qp;
    scenario.qp_min = 0;
    scenario.qp_max = 51;
    scenario.scene_threshold = scene_threshold;
    scenario.mmap = 1'b1;
    scenario.product_settings = 1'b1;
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
      // a static porch codes far below its target by design, so the band and the total are not
      // held, but the step picture and the one after it are
      scenario = lavfi(folder, "lavfi_porch_light_on", 176, 144, 700, 20);
      scenario.slice_cap = 1200;
      scenario.product_settings = 1'b1;
      scenario.held_to_band = 1'b0;
      scenario.held_to_total = 1'b0;
      scenario.step_checked = 1'b1;
    end else if (name == "rate_scene_skip") begin
      // a bucket of two targets with its high mark at 60%, which the excess of the step picture
      // passes (988 bytes on the model) and that of the IDR picture does not (590)
      scenario = numpy(folder, "pan_step", 176, 144, 4, 700, Pictures);
      scenario.bucket_targets = 2;
      scenario.bucket_high = 60;
      scenario.skip_expected = 1'b1;
    end else if (name == "rate_idr_period") begin
      // the step at picture 40, away from the IDR pictures at 0 and 30
      scenario = numpy(folder, "pan_step", 176, 144, 4, 700, Pictures, 40);
      scenario.idr_period = 30;
    end else if (name == "rate_right_detail") begin
      scenario = numpy(folder, "right_detail", 176, 144, 4, 500, Pictures);
    end else if (name == "rate_detail_pan") begin
      scenario = detail_pan(folder, 64, 32, 160, 30, DetailSceneThreshold);
    end else if (name == "rate_detail_pan_qp37") begin
      scenario = detail_pan(folder, 64, 32, 160, 37, 0);
    end else if (name == "rate_detail_pan_large") begin
      scenario = detail_pan(folder, 96, 48, 360, 30, DetailSceneThreshold);
    end else if (name == "rate_detail_pan_large_qp37") begin
      scenario = detail_pan(folder, 96, 48, 360, 37, 0);
    end else if (name == "rate_detail_pan_cap") begin
      // the smallest cap that a job takes, which splits the first pictures into slices
      scenario = detail_pan(folder, 96, 48, 360, 30, DetailSceneThreshold);
      scenario.slice_cap = DetailCap;
      scenario.cap_expected = 1'b1;
    end else if (name == "rate_low_start_step") begin
      scenario =
          numpy(folder, "detail_pan", 176, 144, 4, LowStartTarget, LowStartPictures, LowStartStep);
      scenario.command = $sformatf("%s --seed %0d", scenario.command, LowStartContentSeed);
      scenario.first_qp = LowStartQp;
      scenario.qp_min = 0;
      scenario.qp_max = 51;
      scenario.scene_threshold = 0;
      scenario.mmap = 1'b1;
      scenario.product_settings = 1'b1;
      // every miss of the band is reported, so the check of the worst picture alone is off
      scenario.held_to_band = 1'b0;
      scenario.full_before_step = 1'b1;
      scenario.each_in_band = 1'b1;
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

  // a sum over the rows as their mean in tenths, rounded half away from zero
  function automatic int tenths_of(input int sum, input int rows);
    int tenths = (20 * magnitude(sum) + rows) / (2 * rows);
    return sum < 0 ? -tenths : tenths;
  endfunction

  function automatic string mean_of(input int sum, input int rows);
    int tenths = tenths_of(sum, rows);
    return $sformatf(
        "%s%0d.%0d", pick(tenths < 0, "-", "+"), magnitude(tenths) / 10, magnitude(tenths) % 10
    );
  endfunction

  function automatic string qp6_of(input int qp6);
    return $sformatf("%0d (QP %0d + %0d/6)", qp6, qp6 / 6, qp6 % 6);
  endfunction

  // rate settings of the main stream
  function automatic tb_stream_cfg rate_cfg(input scenario_t scenario);
    tb_stream_cfg cfg = tb_top.stream_cfg(
        0, scenario.width, scenario.height, scenario.width > 176 ? VgaRing : RateRing
    );
    cfg.mode = 1 << ModeRcEn | int'(scenario.mmap) << ModeMmapEn;
    cfg.slice_cap = scenario.slice_cap;
    cfg.idr_period = scenario.idr_period;
    cfg.rc_target = scenario.target;
    cfg.rc_bucket = scenario.bucket_targets * scenario.target;
    cfg.rc_ctrl = scenario.bucket_high | scenario.scene_threshold << 16;
    cfg.rc_idr = scenario.idr_ratio;
    cfg.qp_min = scenario.qp_min;
    cfg.qp_max = scenario.qp_max;
    cfg.row_step = RowStep;
    if (!scenario.product_settings) begin
      cfg.pre_gain = PreGain;
      cfg.pre_still_offset = PreStillOffset;
    end
    return cfg;
  endfunction

  // a picture as the model coded it; the run fails where the RTL's picture differs
  function automatic picture_t model_picture(input int unsigned target);
    picture_t pic;
    pic.pic_type = tb_top_model_field(ModelPicType);
    pic.bytes = tb_top_model_field(ModelBytes);
    pic.target = tb_top_model_field(ModelRcTarget);
    pic.qp6_plan = tb_top_model_field(ModelQp6Plan);
    pic.qp6_before = tb_top_model_field(ModelQp6Before);
    pic.qp6_after = tb_top_model_field(ModelQp6After);
    pic.row_offset = tb_top_model_field(ModelRowOffset);
    pic.error = error_of(pic.bytes, pic.target);
    pic.band = error_of(pic.bytes, target);
    return pic;
  endfunction

  function automatic string size_of(input picture_t pic);
    return $sformatf("%0d bytes against %0d (%s)", pic.bytes, pic.target, percent(pic.error));
  endfunction

  // the step on the main stream, every picture compared with the model
  task automatic case_rate(input string name, input scenario_t scenario);
    tb_picture pictures[$];
    tb_stream_cfg cfg = rate_cfg(scenario);
    picture_t coded[$];
    int rows = cfg.mb_rows();
    longint total = 0;
    int worst = 0;
    int worst_picture = -1;
    int total_error;
    string qps = "";
    int skip_after = -1;
    int run_length = 0;
    int longest_run = 0;
    int longest_end = -1;
    int previous_change = 0;
    string alternations = "";
    int split_pictures = 0;

    load_content(scenario, pictures);
    if (scenario.width > 176) tb_top.max_run_cycles = VgaRunCycles;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);

    for (int k = 0; k < scenario.pictures; k++) begin
      tb_job job;
      picture_t pic;
      logic [31:0] level;
      tb_top.encode(0, pictures[k], scenario.first_qp, 1'b0, $sformatf("%s picture %0d", name, k),
                    job);
      pic = model_picture(scenario.target);
      coded.push_back(pic);
      if (job.slices > 1) split_pictures++;
      tb_top.u_host.reg_read(ctx_addr(0, CtxBucketLevel), level);
      $display("tb_top: rate %s picture %0d %s: %s, qp6 %s to %0d, mean row offset %s, bucket %0d",
               name, k, pic_type_name(pic.pic_type), size_of(pic), qp6_of(pic.qp6_plan),
               pic.qp6_after, mean_of(pic.row_offset, rows), level);
      total += pic.bytes;

      if (k >= scenario.step_at) begin
        qps = $sformatf("%s %0d%s", qps, pic.qp6_after, pick(pic.pic_type == PicSkipOnly, "s", ""));
        if (pic.pic_type == PicSkipOnly && skip_after < 0) skip_after = k;
      end
      if (k > scenario.step_at) begin
        run_length = magnitude(tenths_of(pic.row_offset, rows)) > 10 ? run_length + 1 : 0;
        if (run_length > longest_run) begin
          longest_run = run_length;
          longest_end = k;
        end
      end
      if (k == scenario.step_at - 1 && scenario.full_before_step) begin
        $display("tb_top: rate %s: bucket %0d before the step picture, half of the bucket %0d",
                 name, level, cfg.rc_bucket >> 1);
        if (level <= cfg.rc_bucket >> 1)
          fail($sformatf(
               "%s: the bucket holds %0d bytes before the step picture, not more than half of %0d, so the case misses its condition",
               name,
               level,
               cfg.rc_bucket
               ));
      end
      if (k == scenario.step_at && scenario.step_checked && 100 * level >
          scenario.bucket_high * cfg.rc_bucket)
        fail($sformatf(
             "%s: the step picture leaves the bucket at %0d, over %0d%% of %0d",
             name,
             level,
             scenario.bucket_high,
             cfg.rc_bucket
             ));
      if (k >= scenario.step_at + Settle && magnitude(pic.band) > magnitude(worst)) begin
        worst = pic.band;
        worst_picture = k;
      end

      // steps of the picture loop, which must not swing up and down by more than 1 QP
      if (k >= scenario.step_at + Settle) begin
        int change = pic.qp6_after - pic.qp6_before;
        bit swing = magnitude(change) > 6 && magnitude(previous_change) > 6;
        if (swing && (change > 0) != (previous_change > 0))
          alternations = $sformatf("%s %0d", alternations, k);
        previous_change = change;
      end
    end
    tb_top.u_host.close_streams();

    total_error = error_of(total, longint'(scenario.target) * scenario.pictures);
    $display("tb_top: rate %s: qp6 after the pictures from %0d on:%s", name, scenario.step_at, qps);
    $display(
        "tb_top: rate %s: against the target of %0d, worst picture from %0d on %s (picture %0d), %0d pictures total %s",
        name, scenario.target, scenario.step_at + Settle, percent(worst), worst_picture,
        scenario.pictures, percent(total_error));
    $display(
        "tb_top: rate %s: longest run of pictures after %0d with a mean row offset beyond 1 QP: %0d%s",
        name, scenario.step_at, longest_run, pick(longest_run > 0, $sformatf(" (to picture %0d)",
                                                                             longest_end), ""));
    $display("tb_top: rate %s: qp6 steps beyond 1 QP up and down from %0d on:%s", name,
             scenario.step_at + Settle, pick(alternations == "", " none", alternations));
    if (scenario.step_at > 0 && scenario.step_at + 1 < scenario.pictures)
      $display(
          "tb_top: rate %s: step picture %0d %s, picture %0d %s",
          name,
          scenario.step_at,
          size_of(
              coded[scenario.step_at]
          ),
          scenario.step_at + 1,
          size_of(
              coded[scenario.step_at+1]
          )
      );
    if (skip_after >= 0)
      $display(
          "tb_top: rate %s: first skip-only picture from the step on is picture %0d",
          name,
          skip_after
      );
    else $display("tb_top: rate %s: no skip-only picture from the step on", name);
    $display("TB_METRIC: %s_worst_hundredths=%0d", name, worst);
    $display("TB_METRIC: %s_total_hundredths=%0d", name, total_error);
    $display("TB_METRIC: %s_offset_run=%0d", name, longest_run);

    if (longest_run > OffsetRunLimit)
      fail($sformatf(
           "%s: %0d pictures in a row to picture %0d have a mean row offset beyond 1 QP, more than %0d",
           name,
           longest_run,
           longest_end,
           OffsetRunLimit
           ));
    if (alternations != "")
      fail($sformatf(
           "%s: the picture QP swings by more than 1 QP up and down at pictures%s",
           name,
           alternations
           ));
    if (scenario.held_to_band && magnitude(worst) > 100 * PictureBand)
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
    if (scenario.held_to_total && scenario.pictures == Pictures && magnitude(
            total_error
        ) > 100 * TotalBand)
      fail($sformatf(
           "%s: %0d pictures total %s from the target, more than %0d%%",
           name,
           scenario.pictures,
           percent(
               total_error
           ),
           TotalBand
           ));
    if (scenario.slice_cap != 0)
      $display(
          "tb_top: rate %s: %0d pictures in more than one slice under the cap of %0d bytes",
          name,
          split_pictures,
          scenario.slice_cap
      );
    if (scenario.cap_expected && split_pictures == 0)
      fail($sformatf(
           "%s: no picture reaches the cap of %0d bytes, so the case misses its condition",
           name,
           scenario.slice_cap
           ));
    if (scenario.each_in_band) check_band(name, scenario, coded);
    if (scenario.step_checked) check_step(name, scenario, coded, skip_after);
    if (scenario.skip_expected) check_skip(name, scenario, coded, skip_after);
    if (scenario.idr_period != 0) report_idr(name, coded);
  endtask

  // every picture from the fifth after the step on, each miss on its own
  task automatic check_band(input string name, input scenario_t scenario, input picture_t coded[$]);
    int low = (scenario.target * (100 - PictureBand) + 99) / 100;
    int high = scenario.target * (100 + PictureBand) / 100;
    for (int k = scenario.step_at + Settle; k < scenario.pictures; k++)
      if (coded[k].bytes < low || coded[k].bytes > high)
        fail($sformatf(
             "%s: picture %0d is %0d bytes, outside the band of %0d to %0d bytes (%0d%% around the target of %0d)",
             name,
             k,
             coded[k].bytes,
             low,
             high,
             PictureBand,
             scenario.target
             ));
  endtask

  // the light switching on over a still porch is caught inside its own picture; the porch codes
  // below its target when it is still again, so only the upper edge of the band applies
  task automatic check_step(input string name, input scenario_t scenario, input picture_t coded[$],
                            input int skip_after);
    for (int k = scenario.step_at; k <= scenario.step_at + 1; k++)
      if (coded[k].band > 100 * PictureBand)
        fail($sformatf(
             "%s: picture %0d (step at %0d) is %0d bytes, %s from the target of %0d, more than %0d%% over it",
             name,
             k,
             scenario.step_at,
             coded[k].bytes,
             percent(
                 coded[k].band
             ),
             scenario.target,
             PictureBand
             ));
    if (skip_after >= 0)
      fail($sformatf("%s: picture %0d after the step is skip-only", name, skip_after));
  endtask

  // a skip-only picture after a scene change moves no picture QP, and the picture after it
  // lands in the band
  task automatic check_skip(input string name, input scenario_t scenario, input picture_t coded[$],
                            input int skip_after);
    picture_t next;
    if (skip_after < 0 || skip_after + 1 >= scenario.pictures) begin
      fail($sformatf(
           "%s: no skip-only picture from the step at %0d on, so the case misses its condition",
           name,
           scenario.step_at
           ));
      return;
    end
    next = coded[skip_after+1];
    $display(
        "tb_top: rate %s: skip-only picture %0d at qp6 %0d leaves %0d, picture %0d %s (%s from the target)",
        name, skip_after, coded[skip_after].qp6_before, coded[skip_after].qp6_after,
        skip_after + 1, size_of(next), percent(next.band));
    if (coded[skip_after].qp6_after != coded[skip_after].qp6_before)
      fail($sformatf(
           "%s: skip-only picture %0d moves qp6 from %0d to %0d",
           name,
           skip_after,
           coded[skip_after].qp6_before,
           coded[skip_after].qp6_after
           ));
    if (magnitude(next.band) > 100 * PictureBand)
      fail($sformatf(
           "%s: picture %0d after the skip-only picture is %0d bytes, %s from the target of %0d, more than %0d%%",
           name,
           skip_after + 1,
           next.bytes,
           percent(
               next.band
           ),
           scenario.target,
           PictureBand
           ));
  endtask

  // the picture QP around every IDR picture, which only the first one sets
  task automatic report_idr(input string name, input picture_t coded[$]);
    foreach (coded[k]) begin
      if (coded[k].pic_type != PicIdr) continue;
      $display("tb_top: rate %s: IDR picture %0d %s, qp6 %0d before it and %0d after it", name, k,
               size_of(coded[k]), coded[k].qp6_before, coded[k].qp6_after);
      if (k > 0 && coded[k].qp6_after != coded[k].qp6_before)
        fail($sformatf(
             "%s: IDR picture %0d moves qp6 from %0d to %0d",
             name,
             k,
             coded[k].qp6_before,
             coded[k].qp6_after
             ));
    end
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
