module tb_top_i4;
  import tb_top_pkg::*;

  localparam int unsigned LargeRing = 32'h0001_1000;
  localparam int unsigned DeepRing = 32'h0004_0000;
  localparam int MinimumCap = 800;
  localparam int RevealPictures = 4;
  localparam int SlicePictures = 2;
  localparam int ThroughputPictures = 3;
  localparam int KindPSkip = 0;
  localparam int KindPL0 = 1;
  localparam int KindI16 = 2;
  localparam int KindI4 = 3;
  localparam int KindPcm = 4;

  int seed = 1;

  function automatic void fail(input string message);
    tb_top.u_host.fail(message);
  endfunction

  task automatic encode(input int stream, input tb_picture pic, input int qp, input bit force_idr,
                        input string label, output tb_job job);
    tb_top.encode(stream, pic, qp, force_idr, label, job);
  endtask

  function automatic tb_picture content(input string name, input int width, input int height,
                                        input int index);
    return tb_top.u_host.generated(name, width, height, index, seed);
  endfunction

  function automatic int count_kind(input tb_job job, input int kind);
    int count = 0;
    foreach (job.mb_kind[m]) count += int'(job.mb_kind[m] == kind);
    return count;
  endfunction

  function automatic string kind_counts(input tb_job job);
    return $sformatf(
        "P_Skip %0d, P_L0 %0d, I16x16 %0d, I4x4 %0d, I_PCM %0d",
        count_kind(
            job, KindPSkip
        ),
        count_kind(
            job, KindPL0
        ),
        count_kind(
            job, KindI16
        ),
        count_kind(
            job, KindI4
        ),
        count_kind(
            job, KindPcm
        )
    );
  endfunction

  function automatic void note_kind(ref bit seen[5], input int kind);
    if (kind >= KindPSkip && kind <= KindPcm) seen[kind] = 1'b1;
  endfunction

  function automatic string slice_list(input tb_job job);
    string text = "";
    foreach (job.slice_first[n])
    text = {text, $sformatf("%s%0d", pick(n == 0, "", " "), job.slice_first[n])};
    return text;
  endfunction

  // first MB of the slice that holds MB m, from the parsed slice starts
  function automatic int slice_start_of(input tb_job job, input int m);
    int first = 0;
    foreach (job.slice_first[n]) if (job.slice_first[n] <= m) first = job.slice_first[n];
    return first;
  endfunction

  // IDR pictures of oriented texture at a low and a middle QP
  task automatic run_idr();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 96, 64, LargeRing);
    tb_job jobs[2];
    int qps[2] = '{20, 32};
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    foreach (jobs[k])
      encode(0, content("diagonal", 96, 64, k), qps[k], k != 0, $sformatf(
             "oriented texture IDR at QP %0d", qps[k]), jobs[k]);
    tb_top.u_host.close_streams();

    foreach (jobs[k]) begin
      int intra4;
      if (!jobs[k].parsed) continue;
      intra4 = count_kind(jobs[k], KindI4);
      $display("tb_top: %s: %s", jobs[k].describe(), kind_counts(jobs[k]));
      $display("TB_METRIC: i4_mbs_qp%0d=%0d", qps[k], intra4);
      if (intra4 == 0)
        fail($sformatf(
             "%s: no Intra4x4 MB among %0d, expected at least one",
             jobs[k].describe(),
             jobs[k].mb_kind.size()
             ));
    end
  endtask

  // new oriented texture in the second picture, beside still, panned and flat new content
  task automatic run_p();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 96, 64, LargeRing);
    tb_job jobs[RevealPictures];
    int cols = cfg.mb_cols();
    int rows = cfg.mb_rows();
    int intra4 = 0;
    bit beside[5];
    cfg.mode = 1 << ModeMmapEn;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < RevealPictures; k++)
      encode(0, content("reveal", 96, 64, k), 26, 1'b0, $sformatf("reveal picture %0d", k),
             jobs[k]);
    tb_top.u_host.close_streams();

    for (int k = 1; k < RevealPictures; k++) begin
      tb_job job = jobs[k];
      if (!job.parsed) continue;
      $display("tb_top: %s: %s", job.describe(), kind_counts(job));
      if (job.pic_type != PicP) continue;
      for (int m = 0; m < cols * rows; m++) begin
        int x = m % cols;
        int y = m / cols;
        if (job.mb_kind[m] != KindI4) continue;
        intra4++;
        if (x > 0) note_kind(beside, job.mb_kind[m-1]);
        if (x + 1 < cols) note_kind(beside, job.mb_kind[m+1]);
        if (y > 0) note_kind(beside, job.mb_kind[m-cols]);
        if (y + 1 < rows) note_kind(beside, job.mb_kind[m+cols]);
      end
    end
    $display("TB_METRIC: i4_mbs_p=%0d", intra4);
    $display("tb_top: Intra4x4 MBs of P pictures beside P_Skip %0b, P_L0 %0b, I16x16 %0b",
             beside[KindPSkip], beside[KindPL0], beside[KindI16]);
    if (intra4 == 0) fail("reveal: no Intra4x4 MB in the P pictures, expected at least one");
    else if (!beside[KindPSkip] && !beside[KindPL0])
      fail("reveal: no Intra4x4 MB of a P picture lies beside a P_Skip or P_L0 MB");
  endtask

  // 4 MBs wide with a small cap: slices start in mid-row, so C is missing at the right edge and
  // for the MBs of a slice's first W-1 addresses
  task automatic run_slices();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 64, 96, LargeRing);
    tb_job jobs[SlicePictures];
    int cols = cfg.mb_cols();
    bit mid_row = 1'b0;
    bit right_edge = 1'b0;
    bit cut = 1'b0;
    cfg.slice_cap = MinimumCap;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < SlicePictures; k++)
      encode(0, content("diagonal", 64, 96, k), 22, 1'b0, $sformatf(
             "oriented texture %s at QP 22, cap 800", pick(k == 0, "IDR", "P")), jobs[k]);
    tb_top.u_host.close_streams();

    foreach (jobs[k]) begin
      tb_job job = jobs[k];
      if (!job.parsed) continue;
      $display("tb_top: %s: slices from MBs %s; %s", job.describe(), slice_list(job), kind_counts(
               job));
      foreach (job.mb_kind[m]) begin
        int x = m % cols;
        int y = m / cols;
        int first = slice_start_of(job, m);
        if (job.mb_kind[m] != KindI4) continue;
        if (m == first && x != 0) mid_row = 1'b1;
        if (y > 0 && x == cols - 1 && m - cols >= first) right_edge = 1'b1;
        if (y > 0 && x + 1 < cols && m - cols + 1 < first) cut = 1'b1;
      end
    end
    if (!mid_row) fail("capped oriented texture: no slice starts in mid-row at an Intra4x4 MB");
    if (!right_edge)
      fail("capped oriented texture: no Intra4x4 MB at the right edge below an available B");
    if (!cut)
      fail("capped oriented texture: no Intra4x4 MB whose C lies before the start of its slice");
  endtask

  // DR-4 on Intra4x4 content: QP 0 pushes the noisier MBs over 3,200 bits into I_PCM replays
  task automatic run_pcm();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 96, 64, LargeRing);
    tb_job jobs[3];
    int replays = 0;
    int pcm = 0;
    int intra4 = 0;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.enable(1'b1);
    encode(0, content("diagonal_noise", 96, 64, 0), 0, 1'b0, "noisy oriented texture IDR at QP 0",
           jobs[0]);
    encode(0, content("diagonal_noise", 96, 64, 1), 0, 1'b0, "noisy oriented texture P at QP 0",
           jobs[1]);
    encode(0, content("flare", 96, 64, 4), 0, 1'b1, "flare IDR at QP 0", jobs[2]);
    tb_top.u_host.close_streams();

    foreach (jobs[k]) begin
      if (!jobs[k].parsed) continue;
      $display("tb_top: %s: %s, %0d PCM replays in the model", jobs[k].describe(), kind_counts(
               jobs[k]), jobs[k].model_pcm_replays);
      replays += jobs[k].model_pcm_replays;
      pcm += jobs[k].pcm_mbs;
      intra4 += count_kind(jobs[k], KindI4);
    end
    $display("TB_METRIC: i4_pcm_i4_mbs=%0d", intra4);
    $display("TB_METRIC: i4_pcm_replays=%0d", replays);
    if (replays == 0 || pcm == 0)
      fail($sformatf(
           "QP 0 oriented texture and flare: %0d I_PCM MBs in the streams and %0d PCM replays in the model, expected both above 0",
           pcm,
           replays
           ));
    if (intra4 == 0) fail("QP 0 oriented texture and flare: no Intra4x4 MB, expected some");
  endtask

  // cycles per MB of IDR pictures that are mostly Intra4x4, with the throughput case's bus
  task automatic run_throughput();
    tb_stream_cfg cfg = tb_top.stream_cfg(0, 176, 144, DeepRing);
    tb_job jobs[ThroughputPictures];
    longint unsigned cycles;
    int mbs;
    int intra4 = 0;
    tb_top.open_stream(0, cfg);
    tb_top.u_host.u_mem.set_read_latency(150, 150);
    tb_top.u_host.u_mem.set_write_backpressure(10);
    tb_top.u_host.enable(1'b1);
    for (int k = 0; k < ThroughputPictures; k++) begin
      jobs[k] = tb_top.u_host.new_job(0, content("diagonal", 176, 144, k), 28,
                                      $sformatf("176x144 oriented texture IDR %0d", k));
      jobs[k].force_idr = k != 0;
      tb_top.u_host.submit(jobs[k]);
    end
    tb_top.u_host.drain();
    tb_top.u_host.close_streams();

    cycles = jobs[ThroughputPictures-1].done_cycle - jobs[0].done_cycle;
    mbs = (ThroughputPictures - 1) * cfg.mb_cols() * cfg.mb_rows();
    for (int k = 1; k < ThroughputPictures; k++) begin
      if (jobs[k].pic_type != PicIdr || jobs[k].status != StOk) begin
        fail(
            "Intra4x4 throughput not measured: a picture after the first is not an OK IDR picture");
        return;
      end
      if (jobs[k].parsed) intra4 += count_kind(jobs[k], KindI4);
    end
    $display("TB_METRIC: i4_idr_cycles_per_mb=%0d", cycles / mbs);
    $display("TB_METRIC: i4_idr_i4_percent=%0d", 100 * intra4 / mbs);
    if (intra4 == 0) fail("Intra4x4 throughput: no Intra4x4 MB in the measured pictures");
  endtask

  task automatic run(input string name, input int run_seed);
    seed = run_seed;
    case (name)
      "i4_idr": run_idr();
      "i4_p": run_p();
      "i4_slices": run_slices();
      "i4_pcm": run_pcm();
      "i4_throughput": run_throughput();
      default: fail($sformatf("no Intra4x4 case named %s", name));
    endcase
  endtask

  initial begin
    wait (tb_top.case_module == tb_top.ModuleI4);
    run(tb_top.case_name, tb_top.seed);
    tb_top.case_done = 1'b1;
  end

endmodule
