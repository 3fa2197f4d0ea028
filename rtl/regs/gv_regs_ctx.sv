module gv_regs_ctx
  import gv_pkg::*;
  import gv_regs_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic             [ 7:0] offset,
    input  logic                    write,
    input  logic             [31:0] wdata,
    input  logic             [ 3:0] wstrb,
    input  logic                    reset_state,
    input  logic                    state_write,
    input  gv_stream_state_t        state_in,
    input  logic                    publish,
    input  logic             [31:0] publish_ptr,
    output gv_stream_cfg_t          cfg,
    output gv_stream_state_t        state,
    output logic             [31:0] rd_ptr,
    output logic             [31:0] wr_ptr,
    output logic             [31:0] rdata,
    output logic                    mapped
);

  logic [31:0] size_word;
  logic [31:0] mode_word;
  logic [31:0] qp_limits_word;
  logic [31:0] rc_ctrl_word;
  logic [31:0] pre_gain_word;
  logic [31:0] pre_floor_word;
  logic [31:0] pre_hist_word;
  logic [31:0] pre_cold_word;
  logic [31:0] rc_idr_word;
  logic [31:0] state_word;
  logic [31:0] old_word;
  logic [31:0] new_word;

  // register images
  always_comb begin
    size_word = '0;
    size_word[SizeWidthLsb+:DimW] = cfg.width;
    size_word[SizeHeightLsb+:DimW] = cfg.height;

    mode_word = '0;
    mode_word[ModeMmapEnBit] = cfg.mmap_enable;
    mode_word[ModeRoiEnBit] = cfg.roi_enable;
    mode_word[ModeRcEnBit] = cfg.rc_enable;

    qp_limits_word = '0;
    qp_limits_word[QpMinLsb+:QpW] = cfg.qp_min;
    qp_limits_word[QpMaxLsb+:QpW] = cfg.qp_max;
    qp_limits_word[QpRowStepLsb+:3] = cfg.qp_row_step;

    rc_ctrl_word = '0;
    rc_ctrl_word[RcBucketHighLsb+:7] = cfg.rc_bucket_high;
    rc_ctrl_word[RcSceneThresholdLsb+:16] = cfg.scene_threshold;

    pre_gain_word = '0;
    pre_gain_word[StillGainLsb+:8] = cfg.still_gain;
    pre_gain_word[MotionGainLsb+:8] = cfg.motion_gain;

    pre_floor_word = '0;
    pre_floor_word[FloorPercentileLsb+:6] = cfg.floor_percentile;
    pre_floor_word[FloorMaxLsb+:SadW] = cfg.floor_max;

    pre_hist_word = '0;
    pre_hist_word[LevelGainLsb+:8] = cfg.level_gain;
    pre_hist_word[LevelStepLsb+:4] = cfg.level_step;
    pre_hist_word[ExplainLsb+:4] = cfg.explain;
    pre_hist_word[LevelOffsetLsb+:SadW] = cfg.level_offset;

    pre_cold_word = '0;
    pre_cold_word[ColdGainLsb+:8] = cfg.cold_gain;
    pre_cold_word[ColdOffsetLsb+:SadW] = cfg.cold_offset;

    rc_idr_word = '0;
    rc_idr_word[RcIdrRatioLsb+:6] = cfg.rc_idr_ratio;

    state_word = '0;
    state_word[StateRefValidBit] = state.ref_valid;
    state_word[StateRefBufBit] = state.ref_buf;
    state_word[StateRefDamagedBit] = state.ref_damaged;
    state_word[StateSkipNextBit] = state.skip_next;
    state_word[StateMmapHistBit] = state.mmap_hist_valid;
    state_word[StatePrevStillBit] = state.prev_still;
    state_word[StateQp6Lsb+:Qp6W] = state.qp6;
    state_word[StateFrameNumLsb+:FrameNumW] = state.frame_num;
  end

  // read mux
  always_comb begin
    rdata  = '0;
    mapped = 1'b1;
    case (offset)
      CtxSize:            rdata = size_word;
      CtxSrcStride:       rdata = 32'(cfg.src_stride);
      CtxReconStride:     rdata = 32'(cfg.recon_stride);
      CtxReconBase0:      rdata = cfg.recon_base0;
      CtxReconBase1:      rdata = cfg.recon_base1;
      CtxMmapBase:        rdata = cfg.mmap_base;
      CtxRoiBase:         rdata = cfg.roi_base;
      CtxRingBase:        rdata = cfg.ring_base;
      CtxRingSize:        rdata = cfg.ring_size;
      CtxSliceCap:        rdata = 32'(cfg.slice_cap);
      CtxIdrPeriod:       rdata = 32'(cfg.idr_period);
      CtxMode:            rdata = mode_word;
      CtxQpLimits:        rdata = qp_limits_word;
      CtxRcTarget:        rdata = 32'(cfg.rc_target);
      CtxRcBucket:        rdata = 32'(cfg.rc_bucket_size);
      CtxRcCtrl:          rdata = rc_ctrl_word;
      CtxPreGain:         rdata = pre_gain_word;
      CtxPreStillOffset:  rdata = 32'(cfg.still_offset);
      CtxPreMotionOffset: rdata = 32'(cfg.motion_offset);
      CtxPreFloor:        rdata = pre_floor_word;
      CtxWakeThreshold:   rdata = 32'(cfg.wake_threshold);
      CtxPreHist:         rdata = pre_hist_word;
      CtxPreCold:         rdata = pre_cold_word;
      CtxRcIdr:           rdata = rc_idr_word;
      CtxRingRdPtr:       rdata = rd_ptr;
      CtxRingWrPtr:       rdata = wr_ptr;
      CtxState:           rdata = state_word;
      CtxNoiseFloor:      rdata = 32'(state.noise_floor);
      CtxBucketLevel:     rdata = state.bucket_level;
      CtxStreamCmd:       rdata = '0;
      CtxMmapPrev:        rdata = state.mmap_prev_base;
      default:            mapped = 1'b0;
    endcase
  end

  assign old_word = rdata;
  assign new_word = merge_bytes(old_word, wdata, wstrb);

  // configuration registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg                  <= '0;
      cfg.still_gain       <= StillGainReset;
      cfg.motion_gain      <= MotionGainReset;
      cfg.still_offset     <= StillOffsetReset;
      cfg.motion_offset    <= MotionOffsetReset;
      cfg.floor_percentile <= FloorPercentileReset;
      cfg.floor_max        <= FloorMaxReset;
      cfg.level_gain       <= LevelGainReset;
      cfg.level_step       <= LevelStepReset;
      cfg.explain          <= ExplainReset;
      cfg.level_offset     <= LevelOffsetReset;
      cfg.cold_gain        <= ColdGainReset;
      cfg.cold_offset      <= ColdOffsetReset;
      cfg.rc_idr_ratio     <= IdrRatioReset;
    end else if (write) begin
      case (offset)
        CtxSize: begin
          cfg.width  <= new_word[SizeWidthLsb+:DimW];
          cfg.height <= new_word[SizeHeightLsb+:DimW];
        end
        CtxSrcStride:       cfg.src_stride <= new_word[StrideW-1:0];
        CtxReconStride:     cfg.recon_stride <= new_word[StrideW-1:0];
        CtxReconBase0:      cfg.recon_base0 <= new_word;
        CtxReconBase1:      cfg.recon_base1 <= new_word;
        CtxMmapBase:        cfg.mmap_base <= new_word;
        CtxRoiBase:         cfg.roi_base <= new_word;
        CtxRingBase:        cfg.ring_base <= new_word;
        CtxRingSize:        cfg.ring_size <= new_word;
        CtxSliceCap:        cfg.slice_cap <= new_word[15:0];
        CtxIdrPeriod:       cfg.idr_period <= new_word[15:0];
        CtxMode: begin
          cfg.mmap_enable <= new_word[ModeMmapEnBit];
          cfg.roi_enable  <= new_word[ModeRoiEnBit];
          cfg.rc_enable   <= new_word[ModeRcEnBit];
        end
        CtxQpLimits: begin
          cfg.qp_min      <= new_word[QpMinLsb+:QpW];
          cfg.qp_max      <= new_word[QpMaxLsb+:QpW];
          cfg.qp_row_step <= new_word[QpRowStepLsb+:3];
        end
        CtxRcTarget:        cfg.rc_target <= new_word[23:0];
        CtxRcBucket:        cfg.rc_bucket_size <= new_word[27:0];
        CtxRcCtrl: begin
          cfg.rc_bucket_high  <= new_word[RcBucketHighLsb+:7];
          cfg.scene_threshold <= new_word[RcSceneThresholdLsb+:16];
        end
        CtxPreGain: begin
          cfg.still_gain  <= new_word[StillGainLsb+:8];
          cfg.motion_gain <= new_word[MotionGainLsb+:8];
        end
        CtxPreStillOffset:  cfg.still_offset <= new_word[SadW-1:0];
        CtxPreMotionOffset: cfg.motion_offset <= new_word[SadW-1:0];
        CtxPreFloor: begin
          cfg.floor_percentile <= new_word[FloorPercentileLsb+:6];
          cfg.floor_max        <= new_word[FloorMaxLsb+:SadW];
        end
        CtxWakeThreshold:   cfg.wake_threshold <= new_word[MbAddrW-1:0];
        CtxPreHist: begin
          cfg.level_gain   <= new_word[LevelGainLsb+:8];
          cfg.level_step   <= new_word[LevelStepLsb+:4];
          cfg.explain      <= new_word[ExplainLsb+:4];
          cfg.level_offset <= new_word[LevelOffsetLsb+:SadW];
        end
        CtxPreCold: begin
          cfg.cold_gain   <= new_word[ColdGainLsb+:8];
          cfg.cold_offset <= new_word[ColdOffsetLsb+:SadW];
        end
        CtxRcIdr:           cfg.rc_idr_ratio <= new_word[RcIdrRatioLsb+:6];
        default:            ;
      endcase
    end
  end

  // stream state, written whole by the sequencer
  always_ff @(posedge clk) begin
    if (!rst_n || reset_state) begin
      state <= '0;
    end else if (state_write) begin
      state <= state_in;
    end
  end

  // ring pointers
  always_ff @(posedge clk) begin
    if (!rst_n || reset_state) begin
      rd_ptr <= '0;
    end else if (write && offset == CtxRingRdPtr) begin
      rd_ptr <= new_word;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reset_state) begin
      wr_ptr <= '0;
    end else if (publish) begin
      wr_ptr <= publish_ptr;
    end
  end

endmodule
