module gv_regs
  import gv_pkg::*;
  import gv_regs_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
           gv_apb_if.sub    apb,
           gv_job_if.src    job,
           gv_cpl_if.dst    cpl,
           gv_ctl_if.regs   ctl,
           gv_state_if.regs state,
           gv_ring_if.regs  ring,
           gv_err_if.dst    rd_err,
           gv_err_if.dst    wr_err,
    output logic            irq
);

  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned CplCountW = $clog2(CplDepth + 1);
  localparam int unsigned FlightW = 4;
  localparam int unsigned PendingW = 4;
  localparam int unsigned CplW = $bits(gv_cpl_t);

  // APB phases
  logic setup;
  logic access_done;
  logic write_done;
  logic [ApbAddrW-1:0] addr;
  logic [3:0] page;
  logic [7:0] offset;
  logic [NumStreams-1:0] ctx_page;
  logic submit_cmd;
  logic pop_cmd;
  logic reset_cmd;

  logic pready_q;
  logic pslverr_q;
  logic [ApbDataW-1:0] prdata_q;

  // global registers
  logic ctrl_enable;
  logic [IrqW-1:0] irq_status;
  logic [IrqW-1:0] irq_enable;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic [AddrW-1:0] bus_err_addr;
  logic [1:0] bus_err_resp;
  logic [1:0] bus_err_client;
  logic bus_err_is_write;
  logic bus_err_valid;

  // job window
  logic [AddrW-1:0] job_src_luma;
  logic [AddrW-1:0] job_src_chroma;
  stream_e job_stream;
  logic job_force_idr;
  logic [QpW-1:0] job_qp;
  status_e submit_status;
  logic [JobIdW-1:0] submit_job_id;
  logic submit_accepted;
  abort_result_e abort_status;
  logic [JobIdW-1:0] next_job_id;

  // submission
  logic submit_start;
  logic submit_pending;
  logic submit_commit;
  logic check_last;
  status_e check_status;
  status_e final_status;
  logic accept;
  gv_job_t candidate;
  gv_job_t queued_job;

  // queue and completions
  logic queue_head_valid;
  gv_job_t queue_head;
  logic [QueueCountW-1:0] queue_count;
  logic queue_full;
  logic queue_pop;
  logic abort_request;
  abort_result_e abort_result;
  // verilator lint_off UNUSEDSIGNAL
  // in_flight and oldest_job_id are read by the bound checker only
  logic [FlightW-1:0] in_flight;
  logic [JobIdW-1:0] oldest_job_id;
  // verilator lint_on UNUSEDSIGNAL
  logic cpl_fire;
  logic cpl_pop;
  logic cpl_head_valid;
  gv_cpl_t cpl_head;
  logic [CplCountW-1:0] cpl_count;
  logic [PendingW-1:0] pending[NumStreams];

  // contexts
  gv_stream_cfg_t ctx_cfg[NumStreams];
  logic [ApbDataW-1:0] ctx_rdata[NumStreams];
  logic [NumStreams-1:0] ctx_mapped;
  logic [NumStreams-1:0] ctx_write;
  logic [NumStreams-1:0] stream_busy;
  logic [NumStreams-1:0] reset_state;

  // read path
  logic [ApbDataW-1:0] read_data;
  logic read_mapped;
  logic stream_cmd_refused;

  assign setup = apb.psel && !apb.penable;
  assign access_done = apb.psel && apb.penable && pready_q;
  assign write_done = access_done && apb.pwrite;
  assign addr = {apb.paddr[ApbAddrW-1:2], 2'b00};
  assign page = addr[11:8];
  assign offset = addr[7:0];
  assign ctx_page[STREAM_MAIN] = (page == CtxMainPage);
  assign ctx_page[STREAM_PREVIEW] = (page == CtxPreviewPage);
  assign submit_cmd = apb.pstrb[JobSubmitBit/8] && apb.pwdata[JobSubmitBit];
  assign pop_cmd = apb.pstrb[CplPopBit/8] && apb.pwdata[CplPopBit];
  assign reset_cmd = apb.pstrb[StreamCmdResetStateBit/8] && apb.pwdata[StreamCmdResetStateBit];

  // PREADY is gated with the reset so that it is low from the first reset cycle
  assign apb.pready = pready_q && rst_n;
  assign apb.pslverr = pslverr_q;
  assign apb.prdata = prdata_q;

  // A STREAM_CMD reset is decoded in the setup phase, so that the address
  // decode stays off the resets of the stream state in the access phase.
  logic [NumStreams-1:0] stream_cmd_q;

  always_ff @(posedge clk) begin
    if (setup) begin
      for (int s = 0; s < NumStreams; s++) begin
        stream_cmd_q[s] <= ctx_page[s] && (offset == CtxStreamCmd) && reset_cmd;
      end
    end
  end

  // stream contexts
  for (genvar s = 0; s < NumStreams; s++) begin : g_ctx
    gv_regs_ctx u_ctx (
        .clk        (clk),
        .rst_n      (rst_n),
        .offset     (offset),
        .write      (ctx_write[s]),
        .wdata      (apb.pwdata),
        .wstrb      (apb.pstrb),
        .reset_state(reset_state[s]),
        .state_write(state.wr_valid && (state.wr_stream == stream_e'(s))),
        .state_in   (state.wr_state),
        .publish    (ring.publish && (ring.publish_stream == stream_e'(s))),
        .publish_ptr(ring.publish_ptr),
        .cfg        (ctx_cfg[s]),
        .state      (state.state[s]),
        .rd_ptr     (ring.rd_ptr[s]),
        .wr_ptr     (ring.wr_ptr[s]),
        .rdata      (ctx_rdata[s]),
        .mapped     (ctx_mapped[s])
    );

    assign ctx_write[s] = write_done && ctx_page[s];
    assign stream_busy[s] = (pending[s] != '0) ||
        (ctl.running && (ctl.running_stream == stream_e'(s)));
    assign reset_state[s] = write_done && stream_cmd_q[s] && !pslverr_q;
  end

  // read mux
  always_comb begin
    read_data   = '0;
    read_mapped = 1'b1;
    if (ctx_page[STREAM_MAIN]) begin
      read_data   = ctx_rdata[STREAM_MAIN];
      read_mapped = ctx_mapped[STREAM_MAIN];
    end else if (ctx_page[STREAM_PREVIEW]) begin
      read_data   = ctx_rdata[STREAM_PREVIEW];
      read_mapped = ctx_mapped[STREAM_PREVIEW];
    end else begin
      case (addr)
        RegId:           read_data = IdValue;
        RegCtrl:         read_data[CtrlEnableBit] = ctrl_enable;
        RegStatus: begin
          read_data[StatusBusyBit] = ctl.busy;
          read_data[StatusQueueCountLsb+:3] = 3'(queue_count);
          read_data[StatusCplCountLsb+:4] = 4'(cpl_count);
          read_data[StatusQueueFullBit] = queue_full;
          read_data[StatusCplValidBit] = cpl_head_valid;
        end
        RegIrqStatus:    read_data[IrqW-1:0] = irq_status;
        RegIrqEnable:    read_data[IrqW-1:0] = irq_enable;
        RegBusErrAddr:   read_data = bus_err_addr;
        RegBusErrInfo: begin
          read_data[BusErrRespLsb+:2] = bus_err_resp;
          read_data[BusErrClientLsb+:2] = bus_err_client;
          read_data[BusErrIsWriteBit] = bus_err_is_write;
          read_data[BusErrValidBit] = bus_err_valid;
        end
        RegJobSrcLuma:   read_data = job_src_luma;
        RegJobSrcChroma: read_data = job_src_chroma;
        RegJobCtrl: begin
          read_data[JobCtrlStreamBit]   = job_stream;
          read_data[JobCtrlForceIdrBit] = job_force_idr;
          read_data[JobCtrlQpLsb+:QpW]  = job_qp;
        end
        RegJobSubmit:    read_data = '0;
        RegSubmitStatus: begin
          read_data[SubmitStatusLsb+:4] = submit_status;
          read_data[SubmitJobIdLsb+:JobIdW] = submit_job_id;
          read_data[SubmitAcceptedBit] = submit_accepted;
        end
        RegJobAbort:     read_data = '0;
        RegAbortStatus:  read_data[1:0] = abort_status;
        RegCplInfo: begin
          if (cpl_head_valid) begin
            read_data[CplJobIdLsb+:JobIdW] = cpl_head.job_id;
            read_data[CplStreamBit] = cpl_head.stream;
            read_data[CplStatusLsb+:4] = cpl_head.status;
            read_data[CplPicTypeLsb+:2] = cpl_head.pic_type;
            read_data[CplRefBufBit] = cpl_head.ref_buf;
            read_data[CplWakeBit] = cpl_head.wake;
            read_data[CplValidBit] = 1'b1;
          end
        end
        RegCplBytes:     read_data = cpl_head_valid ? cpl_head.bytes : '0;
        // the offset alone, the wrap bit of the pointer reads as 0
        RegCplRingStart: begin
          if (cpl_head_valid) begin
            read_data[CplRingOffsetW-1:0] = cpl_head.ring_start[CplRingOffsetW-1:0];
          end
        end
        RegCplSlices:    read_data = cpl_head_valid ? 32'(cpl_head.slices) : '0;
        RegCplFillers:   read_data = cpl_head_valid ? 32'(cpl_head.fillers) : '0;
        RegCplMbs:       read_data = cpl_head_valid ? 32'(cpl_head.committed_mbs) : '0;
        RegCplPop:       read_data = '0;
        default:         read_mapped = 1'b0;
      endcase
    end
  end

  // A STREAM_CMD reset is refused while a job of its stream is queued or held
  // by the sequencer, so the sequencer never writes that state at the same time.
  always_comb begin
    stream_cmd_refused = 1'b0;
    for (int s = 0; s < NumStreams; s++) begin
      if (ctx_page[s] && offset == CtxStreamCmd && apb.pwrite && reset_cmd && stream_busy[s]) begin
        stream_cmd_refused = 1'b1;
      end
    end
  end

  assign submit_start = setup && apb.pwrite && (addr == RegJobSubmit) && submit_cmd;

  // APB response registers, loaded in the setup phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else if (setup) begin
      pready_q  <= !submit_start;
      pslverr_q <= !read_mapped || stream_cmd_refused;
      // an unmapped address already reads 0, which keeps its decode off the data
      prdata_q  <= apb.pwrite ? '0 : read_data;
    end else if (check_last) begin
      pready_q <= 1'b1;
    end
  end

  // global registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable <= 1'b0;
      irq_enable <= '0;
      job_src_luma <= '0;
      job_src_chroma <= '0;
      job_stream <= STREAM_MAIN;
      job_force_idr <= 1'b0;
      job_qp <= '0;
    end else if (write_done) begin
      case (addr)
        RegCtrl: begin
          if (apb.pstrb[0]) begin
            ctrl_enable <= apb.pwdata[CtrlEnableBit];
          end
        end
        RegIrqEnable: begin
          if (apb.pstrb[0]) begin
            irq_enable <= apb.pwdata[IrqW-1:0];
          end
        end
        RegJobSrcLuma: job_src_luma <= merge_bytes(job_src_luma, apb.pwdata, apb.pstrb);
        RegJobSrcChroma: job_src_chroma <= merge_bytes(job_src_chroma, apb.pwdata, apb.pstrb);
        RegJobCtrl: begin
          if (apb.pstrb[0]) begin
            job_stream <= stream_e'(apb.pwdata[JobCtrlStreamBit]);
            job_force_idr <= apb.pwdata[JobCtrlForceIdrBit];
          end
          if (apb.pstrb[1]) begin
            job_qp <= apb.pwdata[JobCtrlQpLsb+:QpW];
          end
        end
        default: ;
      endcase
    end
  end

  // submission check
  gv_regs_check u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (submit_start),
      .stream    (job_stream),
      .src_luma  (job_src_luma),
      .src_chroma(job_src_chroma),
      .qp        (job_qp),
      .force_idr (job_force_idr),
      .cfg       (ctx_cfg[job_stream]),
      .last      (check_last),
      .status    (check_status),
      .job       (candidate)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      submit_pending <= 1'b0;
    end else if (submit_start) begin
      submit_pending <= 1'b1;
    end else if (submit_commit) begin
      submit_pending <= 1'b0;
    end
  end

  assign submit_commit = access_done && submit_pending;
  assign final_status = queue_full ? STATUS_REJ_QUEUE_FULL : check_status;
  assign accept = submit_commit && (final_status == STATUS_OK);

  always_comb begin
    queued_job = candidate;
    queued_job.job_id = next_job_id;
    queued_job.abort = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      submit_status <= STATUS_OK;
      submit_job_id <= '0;
      submit_accepted <= 1'b0;
      next_job_id <= '0;
    end else if (submit_commit) begin
      submit_status   <= final_status;
      submit_accepted <= (final_status == STATUS_OK);
      if (final_status == STATUS_OK) begin
        submit_job_id <= next_job_id;
        next_job_id   <= next_job_id + 1'b1;
      end
    end
  end

  // job queue
  assign queue_pop = job.valid && job.ready;
  assign abort_request = write_done && (addr == RegJobAbort) && apb.pstrb[0];

  gv_regs_queue u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (accept),
      .push_job     (queued_job),
      .pop          (queue_pop),
      .head_valid   (queue_head_valid),
      .head_job     (queue_head),
      .count        (queue_count),
      .full         (queue_full),
      .abort_request(abort_request),
      .abort_job_id (apb.pwdata[AbortJobIdLsb+:JobIdW]),
      .abort_result (abort_result),
      .cpl_fire     (cpl_fire),
      .cpl_job_id   (cpl.cpl.job_id),
      .in_flight    (in_flight),
      .oldest_job_id(oldest_job_id)
  );

  assign job.valid = queue_head_valid && ctrl_enable;
  assign job.job   = queue_head;

  // abort
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_status <= ABORT_NONE;
      ctl.abort <= 1'b0;
      ctl.abort_job_id <= '0;
    end else begin
      ctl.abort <= abort_request && (abort_result == ABORT_RUNNING);
      if (abort_request) begin
        abort_status <= abort_result;
        ctl.abort_job_id <= apb.pwdata[AbortJobIdLsb+:JobIdW];
      end
    end
  end

  assign ctl.enable = ctrl_enable;

  // jobs of each stream between acceptance and completion
  for (genvar s = 0; s < NumStreams; s++) begin : g_pending
    logic add;
    logic retire;

    assign add = accept && (candidate.stream == stream_e'(s));
    assign retire = cpl_fire && (cpl.cpl.stream == stream_e'(s));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending[s] <= '0;
      end else if (add && !retire) begin
        pending[s] <= pending[s] + 1'b1;
      end else if (retire && !add) begin
        pending[s] <= pending[s] - 1'b1;
      end
    end
  end

  // completion FIFO
  assign cpl_fire = cpl.valid && cpl.ready;
  assign cpl_pop  = write_done && (addr == RegCplPop) && pop_cmd;

  gv_fifo #(
      .Width(CplW),
      .Depth(CplDepth)
  ) u_cpl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (cpl.valid),
      .in_ready (cpl.ready),
      .in_data  (cpl.cpl),
      .out_valid(cpl_head_valid),
      .out_ready(cpl_pop),
      .out_data (cpl_head),
      .count    (cpl_count)
  );

  // interrupt sources
  always_comb begin
    irq_set = '0;
    irq_set[IrqDoneBit] = cpl_fire;
    irq_set[IrqErrorBit] = cpl_fire && (cpl.cpl.status != STATUS_OK);
    irq_set[IrqWakeMainBit] = ctl.wake && (ctl.wake_stream == STREAM_MAIN);
    irq_set[IrqWakePreviewBit] = ctl.wake && (ctl.wake_stream == STREAM_PREVIEW);
    irq_set[IrqRejectBit] = submit_commit && (final_status != STATUS_OK);
    irq_set[IrqBusErrorBit] = rd_err.valid || wr_err.valid;

    irq_clear = '0;
    if (write_done && addr == RegIrqStatus && apb.pstrb[0]) begin
      irq_clear = apb.pwdata[IrqW-1:0];
    end
  end

  // an event in the cycle of its clear wins, so no event is lost
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
    end
  end

  assign irq = |(irq_status & irq_enable);

  // first bus error since the last BUS_ERROR clear, a read error wins a tie
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_err_valid <= 1'b0;
      bus_err_addr <= '0;
      bus_err_resp <= '0;
      bus_err_client <= '0;
      bus_err_is_write <= 1'b0;
    end else if ((rd_err.valid || wr_err.valid) && (!bus_err_valid || irq_clear[IrqBusErrorBit])) begin
      bus_err_valid <= 1'b1;
      bus_err_addr <= rd_err.valid ? rd_err.err.addr : wr_err.err.addr;
      bus_err_resp <= rd_err.valid ? rd_err.err.resp : wr_err.err.resp;
      bus_err_client <= rd_err.valid ? rd_err.err.client : wr_err.err.client;
      bus_err_is_write <= !rd_err.valid;
    end else if (irq_clear[IrqBusErrorBit]) begin
      bus_err_valid <= 1'b0;
      bus_err_addr <= '0;
      bus_err_resp <= '0;
      bus_err_client <= '0;
      bus_err_is_write <= 1'b0;
    end
  end

endmodule
