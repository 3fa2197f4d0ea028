module tb_top_regs;
  import tb_top_pkg::*;

  localparam int unsigned Base = 32'h1000_0000;
  localparam int unsigned LegalRing = 32'h0001_1000;
  localparam int MinimumCap = 800;
  localparam int Mbs = 16;

  typedef struct {
    logic [11:0] addr;
    logic [31:0] mask;
  } field_t;

  // rejected submissions, one fault or a pair of faults each
  typedef enum int {
    WidthOdd,
    WidthSmall,
    WidthLarge,
    HeightSmall,
    HeightLarge,
    QpJob,
    QpMax,
    QpOrder,
    LumaAlign,
    ChromaAlign,
    ReconAlign,
    MmapAlign,
    RoiAlign,
    RingAlign,
    SrcStrideAlign,
    ReconStrideAlign,
    RingSizeAlign,
    SrcStrideSmall,
    ReconStrideSmall,
    ReconOverlap,
    RingOverlap,
    SourceOverlap,
    MmapOverlap,
    RingSmall,
    CapSmall,
    BucketHigh,
    IdrRatio,
    SizeBeforeQp,
    QpBeforeAlign,
    AlignBeforeOverlap,
    StrideBeforeOverlap,
    OverlapBeforeRing,
    RingBeforeParam,
    FaultCount
  } fault_e;

  function automatic tb_stream_cfg legal();
    tb_stream_cfg cfg = new();
    cfg.width  = 64;
    cfg.height = 64;
    cfg.place(Base, LegalRing);
    return cfg;
  endfunction

  function automatic tb_job legal_job(input tb_stream_cfg cfg, input string label);
    tb_picture pic = new(cfg.width, cfg.height);
    pic.flat(128, 128, 128);
    return tb_top.u_host.new_job(0, pic, 26, label);
  endfunction

  task automatic access (input bit is_write, input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    tb_top.u_host.reg_access(is_write, addr, data, strb, rdata, slverr);
  endtask

  function automatic void fail(input string message);
    tb_top.u_host.fail(message);
  endfunction

  // every register of the map, reset value 0 except ID and the pre-analysis
  // defaults of the interface document
  task automatic check_reset_values();
    logic [11:0] zero[$] = '{
        RegCtrl,
        RegStatus,
        RegIrqStatus,
        RegIrqEnable,
        RegBusErrAddr,
        RegBusErrInfo,
        RegJobSrcLuma,
        RegJobSrcChroma,
        RegJobCtrl,
        RegJobSubmit,
        RegSubmitStatus,
        RegJobAbort,
        RegAbortStatus,
        RegCplInfo,
        RegCplBytes,
        RegCplRingStart,
        RegCplSlices,
        RegCplFillers,
        RegCplMbs,
        RegCplPop
    };
    for (int s = 0; s < 2; s++) begin
      for (int offset = 0; offset <= 'h50; offset += 4) begin
        if (offset < int'(CtxPreGain) || offset > int'(CtxPreFloor)) begin
          zero.push_back(ctx_addr(s, 12'(offset)));
        end
      end
      for (int offset = 'h60; offset <= 'h78; offset += 4) zero.push_back(ctx_addr(s, 12'(offset)));
      tb_top.u_host.expect_reg(ctx_addr(s, CtxPreGain), '1, 32'h0000_2020, "reset value");
      tb_top.u_host.expect_reg(ctx_addr(s, CtxPreStillOffset), '1, 32'd256, "reset value");
      tb_top.u_host.expect_reg(ctx_addr(s, CtxPreMotionOffset), '1, 32'd512, "reset value");
      tb_top.u_host.expect_reg(ctx_addr(s, 12'h54), '1, PreHistReset, "reset value");
      tb_top.u_host.expect_reg(ctx_addr(s, 12'h58), '1, PreColdReset, "reset value");
      tb_top.u_host.expect_reg(ctx_addr(s, CtxRcIdr), '1, RcIdrReset, "reset value");
      tb_top.u_host.expect_reg(ctx_addr(s, CtxPreFloor), '1, (32'd2048 << 16) | 32'd32,
                               "reset value");
    end
    tb_top.u_host.expect_reg(RegId, '1, IdValue, "ID");
    foreach (zero[i]) tb_top.u_host.expect_reg(zero[i], '1, '0, "reset value");
    if (tb_top.irq !== 1'b0) fail("irq set after reset");
  endtask

  task automatic check_fields();
    field_t fields[$] = '{
        '{RegCtrl, 32'h1},
        '{RegIrqEnable, 32'h3F},
        '{RegJobSrcLuma, '1},
        '{RegJobSrcChroma, '1},
        '{RegJobCtrl, 32'h3F03}
    };
    field_t context_fields[$] = '{
        '{CtxSize, 32'h0FFF_0FFF},
        '{CtxSrcStride, 32'hFFFF},
        '{CtxReconStride, 32'hFFFF},
        '{CtxReconBase0, '1},
        '{CtxReconBase1, '1},
        '{CtxMmapBase, '1},
        '{CtxRoiBase, '1},
        '{CtxRingBase, '1},
        '{CtxRingSize, '1},
        '{CtxSliceCap, 32'hFFFF},
        '{CtxIdrPeriod, 32'hFFFF},
        '{CtxMode, 32'h7},
        '{CtxQpLimits, 32'h7_3F3F},
        '{CtxRcTarget, 32'hFF_FFFF},
        '{CtxRcBucket, 32'h0FFF_FFFF},
        '{CtxRcCtrl, 32'hFFFF_007F},
        '{CtxRcIdr, 32'h3F},
        '{CtxPreGain, 32'hFFFF},
        '{CtxPreStillOffset, 32'hFFFF},
        '{CtxPreMotionOffset, 32'hFFFF},
        '{CtxPreFloor, 32'hFFFF_003F},
        '{CtxWakeThreshold, 32'h7FFF},
        '{CtxRingRdptr, '1}
    };
    for (int s = 0; s < 2; s++)
      foreach (context_fields[i])
        fields.push_back('{ctx_addr(s, context_fields[i].addr), context_fields[i].mask});
    foreach (fields[i]) begin
      logic [31:0] pattern = $urandom;
      tb_top.u_host.reg_write(fields[i].addr, '1);
      tb_top.u_host.expect_reg(fields[i].addr, '1, fields[i].mask, "all ones written");
      tb_top.u_host.reg_write(fields[i].addr, pattern);
      tb_top.u_host.expect_reg(fields[i].addr, '1, pattern & fields[i].mask, "pattern written");
      tb_top.u_host.reg_write(fields[i].addr, '0);
      tb_top.u_host.expect_reg(fields[i].addr, '1, '0, "zero written");
    end
    for (int s = 0; s < 2; s++) tb_top.u_host.reg_write(ctx_addr(s, CtxRcIdr), RcIdrReset);
    if (tb_top.irq !== 1'b0) fail("irq set with IRQ_STATUS clear");
  endtask

  task automatic check_strobes();
    logic [11:0] addr = ctx_addr(0, CtxRingBase);
    logic [31:0] data;
    logic slverr;
    tb_top.u_host.reg_write(addr, 32'h1122_3344);
    access (1'b1, addr, 32'hAABB_CCDD, 4'b0101, data, slverr);
    tb_top.u_host.expect_reg(addr, '1, 32'h11BB_33DD, "lanes 0 and 2 strobed");
    access (1'b1, addr, 32'hFFFF_FFFF, 4'b0000, data, slverr);
    tb_top.u_host.expect_reg(addr, '1, 32'h11BB_33DD, "no lane strobed");
    tb_top.u_host.reg_write(addr, '0);
  endtask

  task automatic check_unmapped();
    logic [11:0] holes[] = '{
        12'h00C,
        12'h020,
        12'h0FC,
        12'h180,
        12'h17C,
        12'h1FC,
        12'h2F0,
        12'h27C,
        12'h31C,
        12'h37C,
        12'h39C,
        12'h400,
        12'h800,
        12'hFFC
    };
    foreach (holes[i]) begin
      logic [31:0] data;
      logic slverr;
      access (1'b0, holes[i], '0, 4'h0, data, slverr);
      if (!slverr || data !== '0)
        fail(
            $sformatf(
            "read of unmapped %03h: PSLVERR %0b data %08h, expected 1 and 0", holes[i], slverr, data
            ));
      access (1'b1, holes[i], '1, 4'hF, data, slverr);
      if (!slverr) fail($sformatf("write to unmapped %03h answered without PSLVERR", holes[i]));
    end
  endtask

  task automatic check_read_only();
    logic [11:0] read_only[] = '{
        RegStatus,
        RegBusErrAddr,
        RegBusErrInfo,
        RegSubmitStatus,
        RegAbortStatus,
        RegCplInfo,
        RegCplBytes,
        RegCplRingStart,
        RegCplSlices,
        RegCplFillers,
        RegCplMbs,
        ctx_addr(0, CtxRingWrptr),
        ctx_addr(0, CtxState),
        ctx_addr(0, CtxNoiseFloor),
        ctx_addr(1, CtxBucketLevel)
    };
    tb_top.u_host.reg_write(RegId, '1);
    tb_top.u_host.expect_reg(RegId, '1, IdValue, "ID after a write");
    foreach (read_only[i]) begin
      tb_top.u_host.reg_write(read_only[i], '1);
      tb_top.u_host.expect_reg(read_only[i], '1, '0, "read-only register after a write");
    end
  endtask

  // each fault applied to a legal context and job
  function automatic string apply_fault(input fault_e fault, input tb_stream_cfg cfg,
                                        input tb_job job, output int code);
    case (fault)
      WidthOdd: begin
        cfg.width = 63;
        code = StRejSize;
        return "width 63";
      end
      WidthSmall: begin
        cfg.width = 62;
        code = StRejSize;
        return "width 62";
      end
      WidthLarge: begin
        cfg.width = 2562;
        code = StRejSize;
        return "width 2562";
      end
      HeightSmall: begin
        cfg.height = 30;
        code = StRejSize;
        return "height 30";
      end
      HeightLarge: begin
        cfg.height = 2050;
        code = StRejSize;
        return "height 2050";
      end
      QpJob: begin
        job.qp = 52;
        code   = StRejQp;
        return "job QP 52";
      end
      QpMax: begin
        cfg.qp_max = 52;
        code = StRejQp;
        return "QP_MAX 52";
      end
      QpOrder: begin
        cfg.qp_min = 30;
        cfg.qp_max = 20;
        code = StRejQp;
        return "QP_MIN 30 above QP_MAX 20";
      end
      LumaAlign: begin
        job.src_luma += 8;
        code = StRejAlign;
        return "JOB_SRC_LUMA off by 8";
      end
      ChromaAlign: begin
        job.src_chroma += 4;
        code = StRejAlign;
        return "JOB_SRC_CHROMA off by 4";
      end
      ReconAlign: begin
        cfg.recon_base[1] += 8;
        code = StRejAlign;
        return "RECON_BASE1 off by 8";
      end
      MmapAlign: begin
        cfg.mode = 1 << ModeMmapEn;
        cfg.mmap_base += 8;
        code = StRejAlign;
        return "MMAP_BASE off by 8 with MMAP_EN";
      end
      RoiAlign: begin
        cfg.mode = 1 << ModeRoiEn;
        cfg.roi_base += 8;
        code = StRejAlign;
        return "ROI_BASE off by 8 with ROI_EN";
      end
      RingAlign: begin
        cfg.ring_base += 8;
        code = StRejAlign;
        return "RING_BASE off by 8";
      end
      SrcStrideAlign: begin
        cfg.src_stride = 72;
        code = StRejAlign;
        return "SRC_STRIDE 72";
      end
      ReconStrideAlign: begin
        cfg.recon_stride = 72;
        code = StRejAlign;
        return "RECON_STRIDE 72";
      end
      RingSizeAlign: begin
        cfg.ring_size += 8;
        code = StRejAlign;
        return "RING_SIZE off by 8";
      end
      SrcStrideSmall: begin
        cfg.src_stride = 48;
        code = StRejStride;
        return "SRC_STRIDE 48 for width 64";
      end
      ReconStrideSmall: begin
        cfg.width = 66;
        cfg.src_stride = 80;
        cfg.recon_stride = 64;
        code = StRejStride;
        return "RECON_STRIDE 64 for coded width 80";
      end
      ReconOverlap: begin
        cfg.recon_base[1] = cfg.recon_base[0] + 32'h0000_1000;
        code = StRejOverlap;
        return "RECON_BASE1 inside buffer 0";
      end
      RingOverlap: begin
        cfg.ring_base = cfg.recon_base[0] + cfg.recon_bytes() - 16;
        code = StRejOverlap;
        return "ring over the last 16 bytes of buffer 0";
      end
      SourceOverlap: begin
        job.src_luma = cfg.recon_base[1];
        code = StRejOverlap;
        return "source luma inside buffer 1";
      end
      MmapOverlap: begin
        cfg.mode = 1 << ModeMmapEn;
        cfg.mmap_base = cfg.ring_base + cfg.ring_size - 16;
        code = StRejOverlap;
        return "motion map over the end of the ring";
      end
      RingSmall: begin
        cfg.ring_size = 4 * Mbs + RingSlack + NoCapBytes - 16;
        code = StRejRing;
        return "RING_SIZE 16 below the minimum without a cap";
      end
      CapSmall: begin
        cfg.slice_cap = MinimumCap - 1;
        code = StRejRing;
        return "SLICE_CAP 799";
      end
      BucketHigh: begin
        cfg.rc_ctrl = 101;
        code = StRejParam;
        return "BUCKET_HIGH 101";
      end
      IdrRatio: begin
        cfg.rc_idr = 3;
        code = StRejParam;
        return "IDR_RATIO 3";
      end
      SizeBeforeQp: begin
        cfg.width = 63;
        job.qp = 52;
        code = StRejSize;
        return "width 63 and QP 52";
      end
      QpBeforeAlign: begin
        job.qp = 52;
        job.src_luma += 8;
        code = StRejQp;
        return "QP 52 and a misaligned source";
      end
      AlignBeforeOverlap: begin
        job.src_chroma = cfg.recon_base[0] + 4;
        code = StRejAlign;
        return "misaligned source chroma inside buffer 0";
      end
      StrideBeforeOverlap: begin
        cfg.src_stride = 48;
        cfg.recon_base[1] = cfg.recon_base[0];
        code = StRejStride;
        return "SRC_STRIDE 48 and both buffers at one address";
      end
      OverlapBeforeRing: begin
        cfg.recon_base[1] = cfg.recon_base[0];
        cfg.slice_cap = MinimumCap - 1;
        code = StRejOverlap;
        return "both buffers at one address and SLICE_CAP 799";
      end
      default: begin
        cfg.slice_cap = MinimumCap - 1;
        cfg.rc_ctrl = 101;
        code = StRejRing;
        return "SLICE_CAP 799 and BUCKET_HIGH 101";
      end
    endcase
  endfunction

  task automatic check_rejections();
    for (int f = 0; f < FaultCount; f++) begin
      tb_stream_cfg cfg = legal();
      tb_job job = legal_job(cfg, "rejected job");
      int code;
      string what = apply_fault(fault_e'(f), cfg, job, code);
      tb_top.u_host.program_stream(0, cfg);
      tb_top.u_host.submit_reject(job, code, what);
      tb_top.u_host.expect_reg(RegIrqStatus, 32'(1) << IrqReject, 32'(1) << IrqReject, {
                               "IRQ_STATUS.REJECT after ", what});
      tb_top.u_host.reg_write(RegIrqStatus, 32'(1) << IrqReject);
    end
  endtask

  // four accepted jobs at the edges of the checks fill the queue
  task automatic check_accepted();
    tb_stream_cfg cfg = legal();
    tb_job jobs[4];
    logic [31:0] data;
    logic slverr;

    jobs[0] = legal_job(cfg, "legal job");
    tb_top.u_host.program_stream(0, cfg);
    tb_top.u_host.submit(jobs[0]);
    tb_top.u_host.expect_reg(RegStatus, '1, 32'(1) << StatusQueueCountLsb, "one job queued");

    // JOB_SUBMIT without lane 0 strobed submits nothing
    access (1'b1, RegJobSubmit, 32'h1, 4'b1110, data, slverr);
    tb_top.u_host.expect_reg(RegSubmitStatus, '1, 32'(1) << SubmitAccepted,
                             "SUBMIT_STATUS after JOB_SUBMIT without lane 0");
    tb_top.u_host.expect_reg(RegStatus, '1, 32'(1) << StatusQueueCountLsb,
                             "STATUS after JOB_SUBMIT without lane 0");

    cfg = legal();
    cfg.mmap_base += 8;
    jobs[1] = legal_job(cfg, "misaligned MMAP_BASE with MMAP_EN clear");
    tb_top.u_host.program_stream(0, cfg);
    tb_top.u_host.submit(jobs[1]);

    cfg = legal();
    cfg.recon_base[0] = 32'h0000_0000;
    cfg.ring_base = 32'hFFFF_F000;
    jobs[2] = legal_job(cfg, "ring past the top of the address space");
    tb_top.u_host.program_stream(0, cfg);
    tb_top.u_host.submit(jobs[2]);

    cfg = legal();
    cfg.slice_cap = MinimumCap;
    cfg.ring_size = 4 * Mbs + RingSlack + MinimumCap;
    cfg.rc_idr = 4;
    jobs[3] = legal_job(cfg, "smallest ring for a cap of 800 and IDR_RATIO 4");
    tb_top.u_host.program_stream(0, cfg);
    tb_top.u_host.submit(jobs[3]);

    tb_top.u_host.expect_reg(RegStatus, '1,
                             32'(4) << StatusQueueCountLsb | 32'(1) << StatusQueueFull,
                             "four jobs queued");
    cfg.width = 63;
    tb_top.u_host.program_stream(0, cfg);
    tb_top.u_host.submit_reject(legal_job(cfg, "fifth job"), StRejQueueFull,
                                "a full queue and width 63");
    tb_top.u_host.reg_write(RegIrqStatus, 32'(1) << IrqReject);

    // aborts of a queued job and of no job
    tb_top.u_host.abort(jobs[2], AbortQueued);
    begin
      tb_job nobody = legal_job(cfg, "job never submitted");
      nobody.id = 200;
      tb_top.u_host.abort(nobody, AbortNone);
    end

    // RESET_STATE refused while the stream has jobs, taken for the other one
    access (1'b1, ctx_addr(0, CtxStreamCmd), 32'h1, 4'hF, data, slverr);
    if (!slverr) fail("RESET_STATE of the main stream with jobs queued answered without PSLVERR");
    tb_top.u_host.reg_write(ctx_addr(1, CtxStreamCmd), 32'h1);

    // completion FIFO empty, nothing ran
    tb_top.u_host.reg_write(RegCplPop, 32'h1);
    tb_top.u_host.expect_reg(RegCplInfo, '1, '0, "CPL_INFO with no completion");
    tb_top.u_host.expect_reg(
        RegStatus, 32'(1) << StatusBusy | 32'hF << StatusCplCountLsb | 32'(1) << StatusCplValid, '0,
        "STATUS with ENABLE clear");
    if (tb_top.u_host.u_mem.rd_bursts != 0 || tb_top.u_host.u_mem.wr_bursts != 0)
      fail("AXI traffic with CTRL.ENABLE clear");
  endtask

  task automatic check_interrupt();
    tb_top.u_host.reg_write(RegIrqEnable, '0);
    tb_top.u_host.submit_reject(legal_job(tb_top.u_host.cfg[0], "job on a full queue"),
                                StRejQueueFull, "a full queue");
    if (tb_top.irq !== 1'b0) fail("irq set with IRQ_ENABLE clear");
    tb_top.u_host.reg_write(RegIrqEnable, 32'(1) << IrqReject);
    if (tb_top.irq !== 1'b1) fail("irq clear with REJECT pending and enabled");
    tb_top.u_host.reg_write(RegIrqStatus, '0);
    if (tb_top.irq !== 1'b1) fail("irq cleared by writing 0 to IRQ_STATUS");
    tb_top.u_host.reg_write(RegIrqStatus, 32'(1) << IrqReject);
    if (tb_top.irq !== 1'b0) fail("irq still set after IRQ_STATUS.REJECT was cleared");
    tb_top.u_host.expect_reg(RegIrqStatus, '1, '0, "IRQ_STATUS after the clear");
  endtask

  task automatic run();
    check_reset_values();
    check_fields();
    check_strobes();
    check_unmapped();
    check_read_only();
    check_rejections();
    check_accepted();
    check_interrupt();

    // reset with the queue full, an access in its first cycle, and a clean block after it
    tb_top.reset_block($urandom_range(1, 6));
    check_reset_values();
    tb_top.u_host.program_stream(0, legal());
    begin
      tb_job job = legal_job(legal(), "first job after reset");
      tb_top.u_host.submit(job);
      if (job.id != 0) fail($sformatf("first job after reset got JOB_ID %0d", job.id));
    end
    tb_top.u_host.pending.delete();
  endtask

endmodule
