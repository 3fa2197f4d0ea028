bind gv_regs gv_regs_chk u_regs_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .job_valid          (job.valid),
    .job_ready          (job.ready),
    .job_data           (job.job),
    .cpl_valid          (cpl.valid),
    .cpl_ready          (cpl.ready),
    .cpl_data           (cpl.cpl),
    .ctl_enable         (ctl.enable),
    .ctl_abort          (ctl.abort),
    .ctl_running        (ctl.running),
    .ctl_running_stream (ctl.running_stream),
    .state_wr_valid     (state.wr_valid),
    .state_wr_stream    (state.wr_stream),
    .ring_publish       (ring.publish),
    .ring_publish_stream(ring.publish_stream),
    .reset_state        (reset_state),
    .pending_main       (pending[0]),
    .pending_preview    (pending[1]),
    .queue_count        (queue_count),
    .queue_full         (queue_full),
    .cpl_count          (cpl_count),
    .in_flight          (in_flight),
    .accept             (accept),
    .irq_status         (irq_status),
    .irq_enable         (irq_enable),
    .irq                (irq)
);

bind gv_regs gv_apb_chk #(
    .AddrW  (12),
    .DataW  (32),
    .MaxWait(16)
) u_apb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (apb.psel),
    .penable(apb.penable),
    .pwrite (apb.pwrite),
    .paddr  (apb.paddr),
    .pwdata (apb.pwdata),
    .pstrb  (apb.pstrb),
    .pprot  (apb.pprot),
    .prdata (apb.prdata),
    .pready (apb.pready),
    .pslverr(apb.pslverr)
);
