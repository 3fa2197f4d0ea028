module gv_regs_check
  import gv_pkg::*;
  import gv_regs_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  stream_e                  stream,
    input  logic           [   31:0] src_luma,
    input  logic           [   31:0] src_chroma,
    input  logic           [QpW-1:0] qp,
    input  logic                     force_idr,
    input  gv_stream_cfg_t           cfg,
    output logic                     last,
    output status_e                  status,
    output gv_job_t                  job
);

  typedef enum logic [2:0] {
    STEP_IDLE     = 3'd0,
    STEP_FIELDS   = 3'd1,
    STEP_MULTIPLY = 3'd2,
    STEP_PRODUCT  = 3'd3,
    STEP_SIZES    = 3'd4,
    STEP_ENDS     = 3'd5,
    STEP_OVERLAP  = 3'd6,
    STEP_STATUS   = 3'd7
  } step_e;

  typedef enum int unsigned {
    BUF_SRC_LUMA   = 0,
    BUF_SRC_CHROMA = 1,
    BUF_RECON0     = 2,
    BUF_RECON1     = 3,
    BUF_MMAP       = 4,
    BUF_RING       = 5
  } buffer_e;
  localparam int unsigned NumBuffers = 6;
  localparam int unsigned UnitW = AddrW - AlignBits;
  localparam int unsigned EndW = UnitW + 1;
  localparam int unsigned ProductW = StrideW + DimW;
  localparam int unsigned CountMulW = 8;
  localparam int unsigned NeedW = 18;
  localparam int unsigned EndLowW = UnitW / 2;
  localparam int unsigned EndHighW = EndW - EndLowW;

  step_e step;

  // stage 1 results
  logic size_bad;
  logic qp_bad;
  logic align_bad;
  logic stride_bad;
  logic ring_cap_bad;
  logic param_bad;
  logic [StrideW-1:0] mul_src_stride;
  logic [DimW-1:0] mul_src_height;
  logic [StrideW-1:0] mul_recon_stride;
  logic [DimW-1:0] mul_recon_rows;
  logic [CountMulW-1:0] mul_mmap_row;
  logic [CountMulW-1:0] mul_mb_cols;
  logic [CountMulW-1:0] mul_mb_rows;

  // products
  logic [ProductW-1:0] src_product;
  logic [ProductW-1:0] recon_product;
  logic [2*CountMulW-1:0] mmap_product;
  logic [2*CountMulW-1:0] mbs_product;

  // sizes, ends and overlap
  logic [UnitW-1:0] buf_units[NumBuffers];
  logic [EndLowW:0] end_low[NumBuffers];
  logic [NeedW-1:0] ring_need;
  logic [EndW-1:0] buf_end[NumBuffers];
  logic [NumBuffers-1:0] buf_used;
  logic ring_small;
  logic overlap;

  // combinational helpers for stage 1
  logic [CountMulW-1:0] mb_cols;
  logic [CountMulW-1:0] mb_rows;
  logic [DimW-1:0] coded_width;
  logic [UnitW-1:0] buf_start[NumBuffers];
  logic [UnitW-1:0] units_next[NumBuffers];

  assign last = (step == STEP_STATUS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= STEP_IDLE;
    end else if (start) begin
      step <= STEP_FIELDS;
    end else if (step == STEP_STATUS) begin
      step <= STEP_IDLE;
    end else if (step != STEP_IDLE) begin
      step <= step_e'(step + 3'd1);
    end
  end

  // The candidate follows the registers while idle, which keeps the APB
  // decode of the start off the enable of these flops. It freezes at the
  // edge that starts the check.
  always_ff @(posedge clk) begin
    if (step == STEP_IDLE) begin
      job.job_id     <= '0;
      job.stream     <= stream;
      job.src_luma   <= src_luma;
      job.src_chroma <= src_chroma;
      job.qp         <= qp;
      job.force_idr  <= force_idr;
      job.abort      <= 1'b0;
      job.cfg        <= cfg;
    end
  end

  // stage 1: field checks and multiplier operands
  // MB counts wrap only for sizes that the size check rejects first
  assign mb_cols = job.cfg.width[DimW-1:4] + CountMulW'(|job.cfg.width[3:0]);
  assign mb_rows = job.cfg.height[DimW-1:4] + CountMulW'(|job.cfg.height[3:0]);
  assign coded_width = {mb_cols, 4'b0000};

  always_ff @(posedge clk) begin
    if (step == STEP_FIELDS) begin
      size_bad <= job.cfg.width[0] || job.cfg.height[0] ||
          (job.cfg.width < DimW'(MinWidth)) || (job.cfg.width > DimW'(MaxWidth)) ||
          (job.cfg.height < DimW'(MinHeight)) || (job.cfg.height > DimW'(MaxHeight));

      qp_bad <= (job.qp > QpW'(QpMax)) || (job.cfg.qp_min > QpW'(QpMax)) ||
          (job.cfg.qp_max > QpW'(QpMax)) || (job.cfg.qp_min > job.cfg.qp_max);

      align_bad <= (|job.src_luma[AlignBits-1:0]) || (|job.src_chroma[AlignBits-1:0]) ||
          (|job.cfg.recon_base0[AlignBits-1:0]) || (|job.cfg.recon_base1[AlignBits-1:0]) ||
          (job.cfg.mmap_enable && (|job.cfg.mmap_base[AlignBits-1:0])) ||
          (job.cfg.roi_enable && (|job.cfg.roi_base[AlignBits-1:0])) ||
          (|job.cfg.ring_base[AlignBits-1:0]) || (|job.cfg.src_stride[AlignBits-1:0]) ||
          (|job.cfg.recon_stride[AlignBits-1:0]) || (|job.cfg.ring_size[AlignBits-1:0]);

      stride_bad <= (job.cfg.src_stride < StrideW'(job.cfg.width)) ||
          (job.cfg.recon_stride < StrideW'(coded_width));

      ring_cap_bad <= (job.cfg.slice_cap != '0) && (job.cfg.slice_cap < 16'(MinSliceCap));

      // PERCENTILE is six bits wide and cannot be out of range
      param_bad <= (job.cfg.rc_bucket_high > 7'(MaxBucketHigh)) ||
          (job.cfg.rc_idr_ratio < 6'(MinIdrRatio));

      mul_src_stride <= job.cfg.src_stride;
      mul_src_height <= job.cfg.height;
      mul_recon_stride <= job.cfg.recon_stride;
      mul_recon_rows <= DimW'({mb_rows, 3'b000} + {mb_rows, 4'b0000});
      mul_mb_cols <= mb_cols;
      mul_mb_rows <= mb_rows;
      mul_mmap_row <= (mb_cols + CountMulW'(15)) & ~CountMulW'(15);
    end
  end

  // stages 2 and 3: products
  gv_regs_mul #(
      .AW(StrideW),
      .BW(DimW)
  ) u_mul_src (
      .clk    (clk),
      .a      (mul_src_stride),
      .b      (mul_src_height),
      .product(src_product)
  );

  gv_regs_mul #(
      .AW(StrideW),
      .BW(DimW)
  ) u_mul_recon (
      .clk    (clk),
      .a      (mul_recon_stride),
      .b      (mul_recon_rows),
      .product(recon_product)
  );

  gv_regs_mul #(
      .AW(CountMulW),
      .BW(CountMulW)
  ) u_mul_mmap (
      .clk    (clk),
      .a      (mul_mmap_row),
      .b      (mul_mb_rows),
      .product(mmap_product)
  );

  gv_regs_mul #(
      .AW(CountMulW),
      .BW(CountMulW)
  ) u_mul_mbs (
      .clk    (clk),
      .a      (mul_mb_cols),
      .b      (mul_mb_rows),
      .product(mbs_product)
  );

  // Buffers are compared in 16-byte units. Every base and size is a whole
  // number of units once the size and alignment checks pass, and those
  // checks take priority, so the comparison is exact where it decides. A
  // reconstruction buffer holds 24 lines of the stride per MB row (16 luma and
  // 8 chroma), and its multiplier takes that line count whole.
  assign units_next[BUF_SRC_LUMA] = UnitW'(src_product >> AlignBits);
  assign units_next[BUF_SRC_CHROMA] = UnitW'(src_product >> (AlignBits + 1));
  assign units_next[BUF_RECON0] = UnitW'(recon_product >> AlignBits);
  assign units_next[BUF_RECON1] = UnitW'(recon_product >> AlignBits);
  assign units_next[BUF_MMAP] = UnitW'(mmap_product >> AlignBits);
  assign units_next[BUF_RING] = UnitW'(job.cfg.ring_size >> AlignBits);

  // stage 4: buffer sizes, the low half of each end, and the ring floor
  always_ff @(posedge clk) begin
    if (step == STEP_SIZES) begin
      for (int index = 0; index < NumBuffers; index++) begin
        buf_units[index] <= units_next[index];
        end_low[index] <= {1'b0, buf_start[index][EndLowW-1:0]} +
            {1'b0, units_next[index][EndLowW-1:0]};
      end
      ring_need <= (NeedW'(mbs_product) << 2) + NeedW'(RingSlackBytes) +
          ((job.cfg.slice_cap == '0) ? NeedW'(NoCapBytes) : NeedW'(job.cfg.slice_cap));
    end
  end

  // stage 5: buffer ends
  assign buf_start[BUF_SRC_LUMA]   = UnitW'(job.src_luma >> AlignBits);
  assign buf_start[BUF_SRC_CHROMA] = UnitW'(job.src_chroma >> AlignBits);
  assign buf_start[BUF_RECON0]     = UnitW'(job.cfg.recon_base0 >> AlignBits);
  assign buf_start[BUF_RECON1]     = UnitW'(job.cfg.recon_base1 >> AlignBits);
  assign buf_start[BUF_MMAP]       = UnitW'(job.cfg.mmap_base >> AlignBits);
  assign buf_start[BUF_RING]       = UnitW'(job.cfg.ring_base >> AlignBits);

  always_ff @(posedge clk) begin
    if (step == STEP_ENDS) begin
      for (int index = 0; index < NumBuffers; index++) begin
        buf_end[index] <= {
          EndHighW'(buf_start[index][UnitW-1:EndLowW]) +
              EndHighW'(buf_units[index][UnitW-1:EndLowW]) + EndHighW'(end_low[index][EndLowW]),
          end_low[index][EndLowW-1:0]
        };
        buf_used[index] <= (buf_units[index] != '0);
      end
      buf_used[BUF_MMAP] <= job.cfg.mmap_enable && (buf_units[BUF_MMAP] != '0);
      ring_small <= (job.cfg.ring_size < AddrW'(ring_need));
    end
  end

  // stage 6: every pair with a written buffer in it
  always_ff @(posedge clk) begin
    if (step == STEP_OVERLAP) begin
      logic any_overlap;
      any_overlap = 1'b0;
      for (int first = 0; first < NumBuffers; first++) begin
        for (int second = first + 1; second < NumBuffers; second++) begin
          if (second >= BUF_RECON0 && buf_used[first] && buf_used[second]) begin
            if ((EndW'(buf_start[first]) < buf_end[second]) &&
                (EndW'(buf_start[second]) < buf_end[first])) begin
              any_overlap = 1'b1;
            end
          end
        end
      end
      overlap <= any_overlap;
    end
  end

  // stage 7: first failing check, a full queue is checked at commit
  always_ff @(posedge clk) begin
    if (step == STEP_STATUS) begin
      if (size_bad) begin
        status <= STATUS_REJ_SIZE;
      end else if (qp_bad) begin
        status <= STATUS_REJ_QP;
      end else if (align_bad) begin
        status <= STATUS_REJ_ALIGN;
      end else if (stride_bad) begin
        status <= STATUS_REJ_STRIDE;
      end else if (overlap) begin
        status <= STATUS_REJ_OVERLAP;
      end else if (ring_small || ring_cap_bad) begin
        status <= STATUS_REJ_RING;
      end else if (param_bad) begin
        status <= STATUS_REJ_PARAM;
      end else begin
        status <= STATUS_OK;
      end
    end
  end

endmodule
