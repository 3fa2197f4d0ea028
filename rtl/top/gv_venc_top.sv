module gv_venc_top
  import gv_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic [ApbDataW-1:0] pwdata,
    input  logic [         3:0] pstrb,
    input  logic [         2:0] pprot,
    output logic [ApbDataW-1:0] prdata,
    output logic                pready,
    output logic                pslverr,
    output logic [  AxiIdW-1:0] m_axi_awid,
    output logic [   AddrW-1:0] m_axi_awaddr,
    output logic [ AxiLenW-1:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic                m_axi_awlock,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic [         3:0] m_axi_awqos,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [AxiDataW-1:0] m_axi_wdata,
    output logic [AxiStrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    input  logic [  AxiIdW-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    output logic [  AxiIdW-1:0] m_axi_arid,
    output logic [   AddrW-1:0] m_axi_araddr,
    output logic [ AxiLenW-1:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic                m_axi_arlock,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    output logic [         3:0] m_axi_arqos,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    input  logic [  AxiIdW-1:0] m_axi_rid,
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    output logic                irq
);

  // APB port
  gv_apb_if apb ();

  assign apb.psel = psel;
  assign apb.penable = penable;
  assign apb.pwrite = pwrite;
  assign apb.paddr = paddr;
  assign apb.pwdata = pwdata;
  assign apb.pstrb = pstrb;
  assign apb.pprot = pprot;
  assign prdata = apb.prdata;
  assign pready = apb.pready;
  assign pslverr = apb.pslverr;

  // AXI read channels
  gv_axi_rd_if axi_rd ();

  assign m_axi_arid = axi_rd.arid;
  assign m_axi_araddr = axi_rd.araddr;
  assign m_axi_arlen = axi_rd.arlen;
  assign m_axi_arsize = axi_rd.arsize;
  assign m_axi_arburst = axi_rd.arburst;
  assign m_axi_arlock = axi_rd.arlock;
  assign m_axi_arcache = axi_rd.arcache;
  assign m_axi_arprot = axi_rd.arprot;
  assign m_axi_arqos = axi_rd.arqos;
  assign m_axi_arvalid = axi_rd.arvalid;
  assign axi_rd.arready = m_axi_arready;
  assign axi_rd.rid = m_axi_rid;
  assign axi_rd.rdata = m_axi_rdata;
  assign axi_rd.rresp = m_axi_rresp;
  assign axi_rd.rlast = m_axi_rlast;
  assign axi_rd.rvalid = m_axi_rvalid;
  assign m_axi_rready = axi_rd.rready;

  // AXI write channels
  gv_axi_wr_if axi_wr ();

  assign m_axi_awid = axi_wr.awid;
  assign m_axi_awaddr = axi_wr.awaddr;
  assign m_axi_awlen = axi_wr.awlen;
  assign m_axi_awsize = axi_wr.awsize;
  assign m_axi_awburst = axi_wr.awburst;
  assign m_axi_awlock = axi_wr.awlock;
  assign m_axi_awcache = axi_wr.awcache;
  assign m_axi_awprot = axi_wr.awprot;
  assign m_axi_awqos = axi_wr.awqos;
  assign m_axi_awvalid = axi_wr.awvalid;
  assign axi_wr.awready = m_axi_awready;
  assign m_axi_wdata = axi_wr.wdata;
  assign m_axi_wstrb = axi_wr.wstrb;
  assign m_axi_wlast = axi_wr.wlast;
  assign m_axi_wvalid = axi_wr.wvalid;
  assign axi_wr.wready = m_axi_wready;
  assign axi_wr.bid = m_axi_bid;
  assign axi_wr.bresp = m_axi_bresp;
  assign axi_wr.bvalid = m_axi_bvalid;
  assign m_axi_bready = axi_wr.bready;

  // unit connections
  gv_job_if regs_job ();
  gv_cpl_if regs_cpl ();
  gv_ctl_if regs_ctl ();
  gv_state_if regs_state ();
  gv_ring_if regs_ring ();
  gv_err_if rd_err ();
  gv_err_if wr_err ();
  gv_rd_if src_rd ();
  gv_rd_if ref_rd ();
  gv_rd_if roi_rd ();
  gv_wr_if recon_wr ();
  gv_wr_if ring_wr ();
  gv_wr_if mmap_wr ();
  logic rdma_idle;
  logic wdma_idle;

  // register file and job queue
  gv_regs u_regs (
      .clk   (clk),
      .rst_n (rst_n),
      .apb   (apb),
      .job   (regs_job),
      .cpl   (regs_cpl),
      .ctl   (regs_ctl),
      .state (regs_state),
      .ring  (regs_ring),
      .rd_err(rd_err),
      .wr_err(wr_err),
      .irq   (irq)
  );

  // read DMA
  gv_rdma u_rdma (
      .clk   (clk),
      .rst_n (rst_n),
      .src_rd(src_rd),
      .ref_rd(ref_rd),
      .roi_rd(roi_rd),
      .axi   (axi_rd),
      .err   (rd_err),
      .idle  (rdma_idle)
  );

  // write DMA
  gv_wdma u_wdma (
      .clk     (clk),
      .rst_n   (rst_n),
      .recon_wr(recon_wr),
      .ring_wr (ring_wr),
      .mmap_wr (mmap_wr),
      .axi     (axi_wr),
      .err     (wr_err),
      .idle    (wdma_idle)
  );

  // idle ties in place of the sequencer, pipeline, writer and deblocking filter
  assign regs_job.ready = 1'b0;

  assign regs_cpl.valid = 1'b0;
  assign regs_cpl.cpl = '0;

  assign regs_ctl.busy = 1'b0;
  assign regs_ctl.running = 1'b0;
  assign regs_ctl.running_job_id = '0;
  assign regs_ctl.running_stream = STREAM_MAIN;
  assign regs_ctl.wake = 1'b0;
  assign regs_ctl.wake_stream = STREAM_MAIN;

  assign regs_state.wr_valid = 1'b0;
  assign regs_state.wr_stream = STREAM_MAIN;
  assign regs_state.wr_state = '0;

  assign regs_ring.publish = 1'b0;
  assign regs_ring.publish_stream = STREAM_MAIN;
  assign regs_ring.publish_ptr = '0;

  assign src_rd.req_valid = 1'b0;
  assign src_rd.req = '0;
  assign src_rd.flush = 1'b0;
  assign ref_rd.req_valid = 1'b0;
  assign ref_rd.req = '0;
  assign ref_rd.flush = 1'b0;
  assign roi_rd.req_valid = 1'b0;
  assign roi_rd.req = '0;
  assign roi_rd.flush = 1'b0;

  assign recon_wr.req_valid = 1'b0;
  assign recon_wr.req = '0;
  assign recon_wr.wvalid = 1'b0;
  assign recon_wr.wdata = '0;
  assign recon_wr.wstrb = '0;
  assign recon_wr.wlast = 1'b0;
  assign ring_wr.req_valid = 1'b0;
  assign ring_wr.req = '0;
  assign ring_wr.wvalid = 1'b0;
  assign ring_wr.wdata = '0;
  assign ring_wr.wstrb = '0;
  assign ring_wr.wlast = 1'b0;
  assign mmap_wr.req_valid = 1'b0;
  assign mmap_wr.req = '0;
  assign mmap_wr.wvalid = 1'b0;
  assign mmap_wr.wdata = '0;
  assign mmap_wr.wstrb = '0;
  assign mmap_wr.wlast = 1'b0;

  // outputs kept for the pipeline units that will read them
  // verilator lint_off UNUSEDSIGNAL
  logic unused_outputs;
  assign unused_outputs = ^{
          regs_job.valid,
          regs_job.job,
          regs_cpl.ready,
          regs_ctl.enable,
          regs_ctl.abort,
          regs_ctl.abort_job_id,
          regs_state.state,
          regs_ring.rd_ptr,
          regs_ring.wr_ptr,
          src_rd.req_ready,
          src_rd.data_valid,
          src_rd.data,
          src_rd.data_bad,
          src_rd.data_last,
          src_rd.data_tag,
          src_rd.flush_done,
          ref_rd.req_ready,
          ref_rd.data_valid,
          ref_rd.data,
          ref_rd.data_bad,
          ref_rd.data_last,
          ref_rd.data_tag,
          ref_rd.flush_done,
          roi_rd.req_ready,
          roi_rd.data_valid,
          roi_rd.data,
          roi_rd.data_bad,
          roi_rd.data_last,
          roi_rd.data_tag,
          roi_rd.flush_done,
          recon_wr.req_ready,
          recon_wr.wready,
          recon_wr.bvalid,
          recon_wr.berr,
          recon_wr.idle,
          ring_wr.req_ready,
          ring_wr.wready,
          ring_wr.bvalid,
          ring_wr.berr,
          ring_wr.idle,
          mmap_wr.req_ready,
          mmap_wr.wready,
          mmap_wr.bvalid,
          mmap_wr.berr,
          mmap_wr.idle,
          rdma_idle,
          wdma_idle
      };
  // verilator lint_on UNUSEDSIGNAL

endmodule
