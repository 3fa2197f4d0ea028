module gv_intra
  import gv_pkg::*;
  import gv_ime_pkg::*;
  import gv_fme_pkg::*;
  import gv_intra_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  run_start,
    // only the width of the picture setup is needed here
    // verilator lint_off UNUSEDSIGNAL
    input  gv_pic_t               run_pic,
    // verilator lint_on UNUSEDSIGNAL
           gv_flush_if.dst        flush,
    input  logic                  fme_take,
    input  gv_mb_rec_t            fme_take_rec,
           gv_mb_if.dst           fme_out,
    // the SATD fields of the result are not part of the decision
    // verilator lint_off UNUSEDSIGNAL
    input  gv_fme_res_t           fme_res,
    // verilator lint_on UNUSEDSIGNAL
    output logic                  dec_valid,
    output gv_fme_dec_t           dec,
           gv_srcbuf_rd_if.client src_rd,
           gv_rowbuf_rd_if.client row_rd,
           gv_s2dec_if.src        s2_out,
    output logic                  idle
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned JobW = $bits(gv_intra_job_t);
  localparam int unsigned CostEntryW = $bits(gv_intra_cost_t);
  localparam int unsigned OutW = $bits(gv_mb_rec_t) + $bits(gv_s2_dec_t);

  logic clear;

  assign clear = flush.flush;

  // take register; an MB of an old epoch is dropped here
  logic take_valid;
  // only the position, slice, kind and QP of the record are needed here
  // verilator lint_off UNUSEDSIGNAL
  gv_mb_rec_t take_rec;
  // verilator lint_on UNUSEDSIGNAL
  logic take_keep;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      take_valid <= 1'b0;
    end else begin
      take_valid <= fme_take && (fme_take_rec.epoch == flush.epoch);
    end
  end

  always_ff @(posedge clk) begin
    if (fme_take) begin
      take_rec <= fme_take_rec;
    end
  end

  assign take_keep = take_valid && !clear;

  // picture width in MBs, from the setup of each run
  logic [MbAddrW-1:0] mb_cols;
  logic [MbAddrW-1:0] slice_dist;
  logic [  MbAddrW:0] slice_reach;

  always_ff @(posedge clk) begin
    if (run_start) begin
      mb_cols <= MbAddrW'(run_pic.mb_cols);
    end
  end

  assign slice_dist  = take_rec.mb_addr - take_rec.slice_first_mb;
  assign slice_reach = (MbAddrW + 1)'(slice_dist) + 1'b1;

  // MBs taken, waiting for the cost engine
  gv_intra_job_t take_job;
  // queue space is read by the bound checker only, because the sub-pel unit
  // holds at most two MBs that have not been decided
  // verilator lint_off UNUSEDSIGNAL
  logic job_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic job_valid;
  logic job_ready;
  gv_intra_job_t job;
  logic [QueueCountW-1:0] job_count;

  always_comb begin
    take_job.mb_addr = take_rec.mb_addr;
    take_job.mb_x = take_rec.mb_x;
    take_job.mb_y = take_rec.mb_y;
    take_job.avail_a = (take_rec.mb_x != '0) && (slice_dist != '0);
    take_job.avail_b = (take_rec.mb_y != '0) && (slice_dist >= mb_cols);
    take_job.avail_d = (take_rec.mb_x != '0) && (take_rec.mb_y != '0) && (slice_dist > mb_cols);
    take_job.avail_c = (take_rec.mb_y != '0) && ((MbAddrW'(take_rec.mb_x) + 1'b1) < mb_cols)
        && (slice_reach >= (MbAddrW + 1)'(mb_cols));
    take_job.costed = !take_rec.force_pcm && ((take_rec.pic_type == PIC_IDR)
        || ((take_rec.pic_type == PIC_P) && !take_rec.still && !take_rec.filler));
    take_job.lambda = lambda_of(take_rec.qp);
  end

  gv_fifo #(
      .Width(JobW),
      .Depth(QueueDepth)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (take_keep),
      .in_ready (job_in_ready),
      .in_data  (take_job),
      .out_valid(job_valid),
      .out_ready(job_ready),
      .out_data (job),
      .count    (job_count)
  );

  // intra costs
  logic cost_valid;
  gv_intra_cost_t cost;
  logic cost_busy;

  gv_intra_cost u_cost (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .job_valid (job_valid),
      .job_ready (job_ready),
      .job_in    (job),
      .src_rd    (src_rd),
      .row_rd    (row_rd),
      .cost_valid(cost_valid),
      .cost      (cost),
      .busy      (cost_busy)
  );

  logic head_valid;
  // the address of the head entry and the queue space are read by the bound
  // checker only
  // verilator lint_off UNUSEDSIGNAL
  logic cost_in_ready;
  gv_intra_cost_t head;
  // verilator lint_on UNUSEDSIGNAL
  logic [QueueCountW-1:0] cost_count;
  logic out_fire;

  gv_fifo #(
      .Width(CostEntryW),
      .Depth(QueueDepth)
  ) u_costs (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (cost_valid),
      .in_ready (cost_in_ready),
      .in_data  (cost),
      .out_valid(head_valid),
      .out_ready(out_fire),
      .out_data (head),
      .count    (cost_count)
  );

  // decision on the result at the head of fme_out
  logic s2_in_ready;
  gv_s2_dec_t decision;
  logic inter;

  assign fme_out.ready = rst_n && !clear && head_valid && s2_in_ready;
  assign out_fire = fme_out.valid && fme_out.ready;

  always_comb begin
    decision = '0;
    decision.pred_valid = fme_res.inter;
    decision.buf_id = fme_res.buf_id;
    decision.mvp_x = fme_res.mvp_x;
    decision.mvp_y = fme_res.mvp_y;
    decision.skip_mv_x = fme_res.skip_mv_x;
    decision.skip_mv_y = fme_res.skip_mv_y;
    decision.c_avail = head.avail_c;
    if (fme_out.rec.force_pcm) begin
      decision.kind = MB_I_PCM;
    end else if ((fme_out.rec.pic_type == PIC_IDR) && fme_out.rec.filler) begin
      decision.kind = MB_I16;
    end else if ((fme_out.rec.pic_type != PIC_IDR) && fme_res.forced) begin
      decision.kind = fme_res.forced_kind;
    end else if ((fme_out.rec.pic_type != PIC_IDR) && fme_res.inter && (!head.costed
        || !fme_out.rec.moving || (fme_res.cost <= FmeCostW'(head.intra_cost)))) begin
      decision.kind = MB_P_L0;
    end else begin
      decision.kind = head.use_i4 ? MB_I4 : MB_I16;
    end

    inter = (decision.kind == MB_P_SKIP) || (decision.kind == MB_P_L0);
    if (inter) begin
      decision.mv_x = fme_res.mv_x;
      decision.mv_y = fme_res.mv_y;
    end
    // a filler of an IDR picture predicts DC from its neighbours alone
    if (decision.kind == MB_I16) begin
      decision.i16_mode = fme_out.rec.filler ? I16Dc : head.i16_mode;
      decision.chroma_mode = fme_out.rec.filler ? ChromaDc : head.chroma_mode;
    end else if (decision.kind == MB_I4) begin
      decision.chroma_mode = head.chroma_mode;
    end
  end

  logic dec_pending;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      dec_pending <= 1'b0;
    end else begin
      dec_pending <= out_fire;
    end
  end

  assign dec_valid = rst_n && dec_pending && !clear;

  always_ff @(posedge clk) begin
    if (out_fire) begin
      dec.inter <= inter;
      dec.mv_x  <= decision.mv_x;
      dec.mv_y  <= decision.mv_y;
    end
  end

  // MBs decided, waiting for S3
  logic out_valid;
  logic [QueueCountW-1:0] out_count;

  assign s2_out.valid = out_valid && !clear;

  gv_fifo #(
      .Width(OutW),
      .Depth(QueueDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (out_fire),
      .in_ready (s2_in_ready),
      .in_data  ({fme_out.rec, decision}),
      .out_valid(out_valid),
      .out_ready(s2_out.ready && !clear),
      .out_data ({s2_out.rec, s2_out.dec}),
      .count    (out_count)
  );

  assign idle = !take_valid && (job_count == '0) && !cost_busy && (cost_count == '0) && (out_count == '0)
      && !dec_pending;

endmodule
