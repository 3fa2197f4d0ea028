module gv_rc_pic
  import gv_pkg::*;
  import gv_rc_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  logic                         rc_enable,
    input  pic_type_e                    pic_type,
    input  logic      [         QpW-1:0] job_qp,
    input  logic      [         QpW-1:0] qp_min,
    input  logic      [         QpW-1:0] qp_max,
    input  logic      [     TargetW-1:0] target,
    input  logic                         ref_valid,
    input  logic                         after_idr,
    input  logic                         prev_still,
    input  logic      [         QpW-1:0] prev_qp,
    input  logic      [            31:0] prev_bytes,
    input  logic      [BucketLevelW-1:0] bucket_level,
    output logic                         done,
    output logic      [         QpW-1:0] qp,
    output logic      [     TargetW-1:0] target_eff
);

  localparam int unsigned TableLen = StepLen;
  localparam int unsigned IndexW = $clog2(TableLen);
  localparam int unsigned FactorW = StepFactorW;
  localparam int unsigned ProductW = TargetW + FactorW;
  localparam int unsigned ScaledW = 32 + StepScale;
  localparam int unsigned CountW = $clog2(TableLen + 1);
  localparam int unsigned MulLatency = 3;

  // effective target
  logic [TargetW-1:0] drain;
  logic               drain_valid;
  logic               walking;
  logic [ IndexW-1:0] index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_valid <= 1'b0;
      walking <= 1'b0;
      index <= '0;
    end else begin
      drain_valid <= start;
      if (start) begin
        walking <= 1'b0;
      end else if (drain_valid) begin
        walking <= 1'b1;
        index   <= '0;
      end else if (walking) begin
        index <= index + 1'b1;
        if (index == IndexW'(TableLen - 1)) begin
          walking <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      if ((bucket_level >> DrainShift) > BucketLevelW'(target >> DrainCapShift)) begin
        drain <= target >> DrainCapShift;
      end else begin
        drain <= TargetW'(bucket_level >> DrainShift);
      end
    end
    if (drain_valid) begin
      target_eff <= target - drain;
    end
  end

  // one raise and one lower factor per cycle through the multipliers
  logic                factor_valid;
  logic                factor_last;
  logic [ FactorW-1:0] raise_in;
  logic [ FactorW-1:0] lower_in;
  logic [ProductW-1:0] raise_product;
  logic [ProductW-1:0] lower_product;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      factor_valid <= 1'b0;
      factor_last  <= 1'b0;
    end else begin
      factor_valid <= walking;
      factor_last  <= walking && index == IndexW'(TableLen - 1);
    end
  end

  always_ff @(posedge clk) begin
    raise_in <= StepRaise[index];
    lower_in <= StepLower[index];
  end

  gv_rc_mul #(
      .AW(TargetW),
      .BW(FactorW)
  ) u_raise_mul (
      .clk    (clk),
      .a      (target_eff),
      .b      (raise_in),
      .product(raise_product)
  );

  gv_rc_mul #(
      .AW(TargetW),
      .BW(FactorW)
  ) u_lower_mul (
      .clk    (clk),
      .a      (target_eff),
      .b      (lower_in),
      .product(lower_product)
  );

  // walk position alongside the products
  logic [MulLatency-1:0] mul_valid;
  logic [MulLatency-1:0] mul_last;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      mul_valid <= '0;
      mul_last  <= '0;
    end else begin
      mul_valid <= {mul_valid[MulLatency-2:0], factor_valid};
      mul_last  <= {mul_last[MulLatency-2:0], factor_last};
    end
  end

  // compare with 64 times the previous size
  logic [ScaledW-1:0] scaled;
  logic               hit_valid;
  logic               hit_last;
  logic               raise_hit;
  logic               lower_hit;

  assign scaled = {prev_bytes, StepScale'(0)};

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      hit_valid <= 1'b0;
      hit_last  <= 1'b0;
    end else begin
      hit_valid <= mul_valid[MulLatency-1];
      hit_last  <= mul_last[MulLatency-1];
    end
  end

  always_ff @(posedge clk) begin
    raise_hit <= scaled >= ScaledW'(raise_product);
    lower_hit <= scaled < ScaledW'(lower_product);
  end

  // count the entries that hold
  logic [CountW-1:0] raise_count;
  logic [CountW-1:0] lower_count;
  logic              count_done;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      raise_count <= '0;
      lower_count <= '0;
      count_done  <= 1'b0;
    end else begin
      count_done <= hit_valid && hit_last;
      if (hit_valid) begin
        raise_count <= raise_count + CountW'(raise_hit);
        lower_count <= lower_count + CountW'(lower_hit);
      end
    end
  end

  // stepped QP, clipped, and the cases that take no step
  logic signed [SQpW-1:0] stepped;
  logic signed [SQpW-1:0] base;
  logic        [ QpW-1:0] chosen;
  logic                   take_step;

  always_comb begin
    take_step = 1'b0;
    if (!rc_enable) begin
      base = SQpW'(job_qp);
    end else if (pic_type == PIC_P_SKIP) begin
      base = SQpW'(prev_qp);
    end else if (!ref_valid) begin
      base = SQpW'(job_qp);
    end else if (after_idr) begin
      base = SQpW'(prev_qp);
    end else begin
      base = SQpW'(prev_qp);
      take_step = 1'b1;
    end

    // a mostly still reference never lowers the QP
    stepped = base;
    if (take_step && !(prev_still && lower_count > raise_count)) begin
      stepped = base + SQpW'(raise_count) - SQpW'(lower_count);
    end

    if (!rc_enable) begin
      chosen = job_qp;
    end else if (stepped < $signed(SQpW'(qp_min))) begin
      chosen = qp_min;
    end else if (stepped > $signed(SQpW'(qp_max))) begin
      chosen = qp_max;
    end else begin
      chosen = QpW'(stepped);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      done <= 1'b0;
    end else begin
      done <= count_done;
    end
  end

  always_ff @(posedge clk) begin
    if (count_done) begin
      qp <= chosen;
    end
  end

endmodule
