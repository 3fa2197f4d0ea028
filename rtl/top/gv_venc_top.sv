module gv_venc_top
  import gv_pkg::*;
  import gv_ime_pkg::*;
  import gv_fme_pkg::*;
  import gv_dbf_pkg::*;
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

  // registered reset, one branch per unit and one for the ports
  localparam int unsigned ResetPorts = 0;
  localparam int unsigned ResetRegs = 1;
  localparam int unsigned ResetRdma = 2;
  localparam int unsigned ResetWdma = 3;
  localparam int unsigned ResetSeq = 4;
  localparam int unsigned ResetRc = 5;
  localparam int unsigned ResetIssue = 6;
  localparam int unsigned ResetNbr = 7;
  localparam int unsigned ResetSrcbuf = 8;
  localparam int unsigned ResetRefwin = 9;
  localparam int unsigned ResetPre = 10;
  localparam int unsigned ResetIme = 11;
  localparam int unsigned ResetFme = 12;
  localparam int unsigned ResetIntra = 13;
  localparam int unsigned ResetS3 = 14;
  localparam int unsigned ResetCavlc = 15;
  localparam int unsigned ResetBsw = 16;
  localparam int unsigned ResetRowbuf = 17;
  localparam int unsigned ResetRecq = 18;
  localparam int unsigned ResetDbf = 19;
  localparam int unsigned ResetBranches = 20;

  logic [ResetBranches-1:0] unit_rst_n;
  logic                     reset_settled;
  logic                     ports_live;

  gv_reset_reg #(
      .Count(ResetBranches)
  ) u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(unit_rst_n),
      .settled   (reset_settled)
  );

  // The units leave reset one cycle after rst_n rises. Every handshake at the
  // ports is gated with both resets, so no transfer is offered or taken while
  // rst_n is low or a unit is still in reset.
  assign ports_live = rst_n && unit_rst_n[ResetPorts];

  // APB port
  gv_apb_if apb ();

  // An access whose setup phase fell in the cycle in which the register file
  // was still in reset is shown to it as a new setup phase, which costs one
  // wait state. PSEL is gated with the registered reset alone, so that an
  // access the register file has seen does not vanish in the cycle rst_n falls.
  assign apb.psel = psel && unit_rst_n[ResetPorts];
  assign apb.penable = penable && reset_settled;
  assign apb.pwrite = pwrite;
  assign apb.paddr = paddr;
  assign apb.pwdata = pwdata;
  assign apb.pstrb = pstrb;
  assign apb.pprot = pprot;
  assign prdata = apb.prdata;
  assign pready = apb.pready && ports_live;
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
  assign m_axi_arvalid = axi_rd.arvalid && ports_live;
  assign axi_rd.arready = m_axi_arready && ports_live;
  assign axi_rd.rid = m_axi_rid;
  assign axi_rd.rdata = m_axi_rdata;
  assign axi_rd.rresp = m_axi_rresp;
  assign axi_rd.rlast = m_axi_rlast;
  assign axi_rd.rvalid = m_axi_rvalid && ports_live;
  assign m_axi_rready = axi_rd.rready && ports_live;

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
  assign m_axi_awvalid = axi_wr.awvalid && ports_live;
  assign axi_wr.awready = m_axi_awready && ports_live;
  assign m_axi_wdata = axi_wr.wdata;
  assign m_axi_wstrb = axi_wr.wstrb;
  assign m_axi_wlast = axi_wr.wlast;
  assign m_axi_wvalid = axi_wr.wvalid && ports_live;
  assign axi_wr.wready = m_axi_wready && ports_live;
  assign axi_wr.bid = m_axi_bid;
  assign axi_wr.bresp = m_axi_bresp;
  assign axi_wr.bvalid = m_axi_bvalid && ports_live;
  assign m_axi_bready = axi_wr.bready && ports_live;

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
  gv_rd_if win_rd ();
  gv_rd_if roi_rd ();
  gv_rd_if hist_rd ();
  gv_wr_if recon_wr ();
  gv_wr_if ring_wr ();
  gv_wr_if mmap_wr ();
  logic rdma_idle;
  logic wdma_idle;
  logic regs_irq;

  // picture setup, runs, flush and commit
  gv_pic_if pic_pre ();
  gv_pic_if pic_bsw ();
  gv_pic_if pic_dbf ();
  gv_flush_if flush ();
  gv_commit_if commit ();
  gv_picdone_if pic_done ();
  gv_acct_if acct ();
  gv_rowqp_if row_qp ();
  logic                           run_start;
  gv_pic_t                        run_pic;
  logic             [MbAddrW-1:0] run_mb_addr;
  logic             [   MbXW-1:0] run_mb_x;
  logic             [   MbYW-1:0] run_mb_y;
  logic                           run_first_in_slice;
  logic                           run_force_pcm;
  logic                           run_window;
  logic                           run_stop;
  logic                           close_req;
  logic                           recq_close_fill;

  // pre-analysis and rate state
  gv_stream_state_t               pre_state_in;
  logic                           pre_pic_end;
  logic                           pre_pic_empty;
  logic                           pre_state_valid;
  logic                           pre_state_ready;
  gv_stream_state_t               pre_state_out;
  logic             [MbAddrW-1:0] pre_moving_count;
  logic                           pre_pic_wake;
  logic                           pre_wake;
  stream_e                        pre_wake_stream;
  logic                           pre_idle;
  logic                           rc_state_valid;
  logic                           rc_state_ready;
  stream_e                        rc_state_stream;
  logic                           rc_state_none;
  gv_stream_state_t               rc_state_out;
  gv_stream_state_t               rc_state_in;

  // S1
  gv_mb_if s1_mb ();
  gv_ime_ctx_t s1_ctx;
  gv_mb_if ime_out ();
  gv_ime_res_t ime_res;
  gv_win_rd_if s1_win ();
  gv_src_rd_if ime_src ();
  logic                      pa_sad_valid;
  logic       [    SadW-1:0] pa_sad;
  logic       [QuadSadW-1:0] pa_quad_sad;
  gv_mb_rec_t                pa_rec;
  logic                      pa_ans_valid;
  logic                      pa_ans_ready;
  logic                      pa_still;
  logic                      pa_moving;
  logic                      pa_roi;
  gv_ime_pa_t                pa_ans;
  logic                      s1_adv_valid;
  logic                      s1_adv_ready;
  logic                      s1_bad;
  logic                      src_next_ready;
  logic                      ime_idle;

  // S2
  gv_mb_if s2_mb ();
  gv_ime_res_t s2_ime_res;
  gv_fme_ctx_t s2_ctx;
  gv_mb_if fme_out ();
  gv_fme_res_t fme_res;
  logic        fme_dec_valid;
  gv_fme_dec_t fme_dec;
  gv_win_rd_if s2_win ();
  gv_win_crd_if s2_cwin ();
  gv_src_rd_if fme_src ();
  gv_fme_pred_if fme_pred ();
  logic s2_adv_valid;
  logic s2_adv_ready;
  logic s2_release;
  logic s2_bad;
  logic fme_idle;
  gv_srcbuf_rd_if intra_src ();
  gv_rowbuf_rd_if intra_row ();
  gv_s2dec_if s2_dec ();
  logic intra_idle;
  logic issue_idle;

  // S3 and S4
  gv_srcbuf_rd_if s3_src ();
  gv_rowbuf_rd_if s3_row ();
  gv_nbr_rd_if nbr_issue ();
  gv_nbr_rd_if nbr_s3 ();
  gv_mbsyn_if mb_syntax ();
  gv_bits_if mb_bits ();
  logic                          src_release;
  logic       [MbAddrW-1:0]      src_release_mb_addr;
  logic                          s3_idle;
  logic                          srcbuf_bad;
  logic                          srcbuf_idle;

  // reconstruction queue and deblocking
  logic                          recq_ready;
  logic                          recq_begin;
  logic       [MbAddrW-1:0]      recq_begin_addr;
  logic       [ EpochW-1:0]      recq_begin_epoch;
  logic                          recq_blk_valid;
  logic       [        1:0]      recq_blk_plane;
  logic       [        3:0]      recq_blk_pos;
  logic       [       15:0][7:0] recq_blk_pix;
  logic                          recq_end;
  gv_dbf_mb_t                    recq_dbf;
  logic                          row_wr_valid;
  logic       [   MbXW-1:0]      row_wr_mb_x;
  logic       [   MbYW-1:0]      row_wr_mb_y;
  logic       [       15:0][7:0] row_wr_luma;
  logic       [       15:0][7:0] row_wr_chroma;
  gv_dbf_in_if dbf_in ();
  logic recq_idle;
  logic dbf_pic_done;
  logic dbf_pic_err;
  logic dbf_idle;
  logic pipe_idle;

  // register file and job queue
  gv_regs u_regs (
      .clk   (clk),
      .rst_n (unit_rst_n[ResetRegs]),
      .apb   (apb),
      .job   (regs_job),
      .cpl   (regs_cpl),
      .ctl   (regs_ctl),
      .state (regs_state),
      .ring  (regs_ring),
      .rd_err(rd_err),
      .wr_err(wr_err),
      .irq   (regs_irq)
  );

  assign irq = regs_irq && ports_live;

  // read DMA
  gv_rdma u_rdma (
      .clk   (clk),
      .rst_n (unit_rst_n[ResetRdma]),
      .src_rd(src_rd),
      .ref_rd(ref_rd),
      .roi_rd(roi_rd),
      .hist_rd(hist_rd),
      .axi   (axi_rd),
      .err   (rd_err),
      .idle  (rdma_idle)
  );

  // write DMA
  gv_wdma u_wdma (
      .clk     (clk),
      .rst_n   (unit_rst_n[ResetWdma]),
      .recon_wr(recon_wr),
      .ring_wr (ring_wr),
      .mmap_wr (mmap_wr),
      .axi     (axi_wr),
      .err     (wr_err),
      .idle    (wdma_idle)
  );

  // picture sequencer
  gv_seq u_seq (
      .clk               (clk),
      .rst_n             (unit_rst_n[ResetSeq]),
      .job               (regs_job),
      .cpl               (regs_cpl),
      .ctl               (regs_ctl),
      .state             (regs_state),
      .pic_pre           (pic_pre),
      .pic_bsw           (pic_bsw),
      .pic_dbf           (pic_dbf),
      .pre_state_in      (pre_state_in),
      .run_start         (run_start),
      .run_pic           (run_pic),
      .run_mb_addr       (run_mb_addr),
      .run_mb_x          (run_mb_x),
      .run_mb_y          (run_mb_y),
      .run_first_in_slice(run_first_in_slice),
      .run_force_pcm     (run_force_pcm),
      .run_window        (run_window),
      .run_stop          (run_stop),
      .flush             (flush),
      .commit            (commit),
      .done              (pic_done),
      .close_req         (close_req),
      .recq_close_fill   (recq_close_fill),
      .pre_pic_end       (pre_pic_end),
      .pre_pic_empty     (pre_pic_empty),
      .pre_state_valid   (pre_state_valid),
      .pre_state_ready   (pre_state_ready),
      .pre_state_out     (pre_state_out),
      .pre_moving_count  (pre_moving_count),
      .pre_pic_wake      (pre_pic_wake),
      .pre_wake          (pre_wake),
      .pre_wake_stream   (pre_wake_stream),
      .rc_state_valid    (rc_state_valid),
      .rc_state_ready    (rc_state_ready),
      .rc_state_stream   (rc_state_stream),
      .rc_state_none     (rc_state_none),
      .rc_state_out      (rc_state_out),
      .rc_state_in       (rc_state_in),
      .dbf_pic_done      (dbf_pic_done),
      .dbf_pic_err       (dbf_pic_err),
      .rd_err_valid      (rd_err.valid),
      .rd_err            (rd_err.err),
      .wr_err_valid      (wr_err.valid),
      .wr_err            (wr_err.err),
      .pipe_idle         (pipe_idle),
      .rdma_idle         (rdma_idle),
      .wdma_idle         (wdma_idle)
  );

  // rate control
  gv_rc u_rc (
      .clk         (clk),
      .rst_n       (unit_rst_n[ResetRc]),
      .pic_in      (pic_bsw),
      .acct        (acct),
      .commit      (commit),
      .row_qp      (row_qp),
      .state_in    (rc_state_in),
      .pic_over    (pre_pic_end),
      .state_valid (rc_state_valid),
      .state_ready (rc_state_ready),
      .state_stream(rc_state_stream),
      .state_none  (rc_state_none),
      .state_out   (rc_state_out)
  );

  // MB issue and neighbour store
  gv_issue u_issue (
      .clk               (clk),
      .rst_n             (unit_rst_n[ResetIssue]),
      .run_start         (run_start),
      .run_pic           (run_pic),
      .run_mb_addr       (run_mb_addr),
      .run_mb_x          (run_mb_x),
      .run_mb_y          (run_mb_y),
      .run_first_in_slice(run_first_in_slice),
      .run_force_pcm     (run_force_pcm),
      .run_window        (run_window),
      .run_stop          (run_stop),
      .flush             (flush),
      .commit            (commit),
      .row_qp            (row_qp),
      .nbr_rd            (nbr_issue),
      .s1_adv_valid      (s1_adv_valid),
      .s1_adv_ready      (s1_adv_ready),
      .src_next_ready    (src_next_ready),
      .src_bad           (srcbuf_bad),
      .s1_bad            (s1_bad),
      .s1_mb             (s1_mb),
      .s1_ctx            (s1_ctx),
      .ime_out           (ime_out),
      .ime_res           (ime_res),
      .s2_adv_valid      (s2_adv_valid),
      .s2_adv_ready      (s2_adv_ready),
      .s2_bad            (s2_bad),
      .s2_release        (s2_release),
      .s2_mb             (s2_mb),
      .s2_ime_res        (s2_ime_res),
      .s2_ctx            (s2_ctx),
      .idle              (issue_idle)
  );

  gv_nbr u_nbr (
      .clk     (clk),
      .rst_n   (unit_rst_n[ResetNbr]),
      .commit  (commit),
      .rd_issue(nbr_issue),
      .rd_s3   (nbr_s3)
  );

  // source buffer
  gv_srcbuf u_srcbuf (
      .clk               (clk),
      .rst_n             (unit_rst_n[ResetSrcbuf]),
      .run_start         (run_start),
      .run_pic           (run_pic),
      .run_mb_addr       (run_mb_addr),
      .flush             (flush),
      .rd                (src_rd),
      .src_next_ready    (src_next_ready),
      .ime_take          (s1_mb.valid && s1_mb.ready),
      .ime_src           (ime_src),
      .fme_take          (s2_mb.valid && s2_mb.ready),
      .fme_src           (fme_src),
      .intra_rd          (intra_src),
      .s3_rd             (s3_src),
      .s3_release        (src_release),
      .s3_release_mb_addr(src_release_mb_addr),
      .bad               (srcbuf_bad),
      .idle              (srcbuf_idle)
  );

  // reference window
  gv_refwin u_refwin (
      .clk         (clk),
      .rst_n       (unit_rst_n[ResetRefwin]),
      .start       (run_start && run_window),
      .start_pic   (run_pic),
      .start_mb_x  (run_mb_x),
      .start_mb_y  (run_mb_y),
      .s1_adv_valid(s1_adv_valid),
      .s1_adv_ready(s1_adv_ready),
      .s1_bad      (s1_bad),
      .s1_win      (s1_win),
      .s2_adv_valid(s2_adv_valid),
      .s2_adv_ready(s2_adv_ready),
      .s2_release  (s2_release),
      .s2_bad      (s2_bad),
      .s2_win      (s2_win),
      .s2_cwin     (s2_cwin),
      .rd          (win_rd)
  );

  // pre-analysis
  gv_pre u_pre (
      .clk            (clk),
      .rst_n          (unit_rst_n[ResetPre]),
      .pic            (pic_pre),
      .state_in       (pre_state_in),
      .pic_end        (pre_pic_end),
      .pic_empty      (pre_pic_empty),
      .state_out_valid(pre_state_valid),
      .state_out_ready(pre_state_ready),
      .state_out      (pre_state_out),
      .moving_count   (pre_moving_count),
      .pic_wake       (pre_pic_wake),
      .pa_sad_valid   (pa_sad_valid),
      .pa_sad         (pa_sad),
      .pa_quad_sad    (pa_quad_sad),
      .pa_rec         (pa_rec),
      .pa_ans_valid   (pa_ans_valid),
      .pa_ans_ready   (pa_ans_ready),
      .pa_still       (pa_still),
      .pa_moving      (pa_moving),
      .pa_roi         (pa_roi),
      .commit         (commit),
      .flush          (flush),
      .roi_rd         (roi_rd),
      .hist_rd        (hist_rd),
      .mmap_wr        (mmap_wr),
      .wake           (pre_wake),
      .wake_stream    (pre_wake_stream),
      .idle           (pre_idle)
  );

  assign pa_ans = '{still: pa_still, moving: pa_moving, roi: pa_roi};

  // S1 integer search
  gv_ime u_ime (
      .clk         (clk),
      .rst_n       (unit_rst_n[ResetIme]),
      .mb_in       (s1_mb),
      .ctx_in      (s1_ctx),
      .mb_out      (ime_out),
      .res_out     (ime_res),
      .win         (s1_win),
      .src         (ime_src),
      .pa_sad_valid(pa_sad_valid),
      .pa_sad      (pa_sad),
      .pa_quad_sad (pa_quad_sad),
      .pa_rec      (pa_rec),
      .pa_ans_valid(pa_ans_valid),
      .pa_ans_ready(pa_ans_ready),
      .pa_ans      (pa_ans),
      .flush       (flush),
      .idle        (ime_idle)
  );

  // S2 sub-pel refinement and motion compensation
  gv_fme u_fme (
      .clk      (clk),
      .rst_n    (unit_rst_n[ResetFme]),
      .mb_in    (s2_mb),
      .ime_in   (s2_ime_res),
      .ctx_in   (s2_ctx),
      .mb_out   (fme_out),
      .res_out  (fme_res),
      .dec_valid(fme_dec_valid),
      .dec      (fme_dec),
      .win      (s2_win),
      .cwin     (s2_cwin),
      .src      (fme_src),
      .pred     (fme_pred),
      .flush    (flush),
      .idle     (fme_idle)
  );

  // S2 intra costs and MB type decision
  gv_intra u_intra (
      .clk         (clk),
      .rst_n       (unit_rst_n[ResetIntra]),
      .run_start   (run_start),
      .run_pic     (run_pic),
      .flush       (flush),
      .fme_take    (s2_mb.valid && s2_mb.ready),
      .fme_take_rec(s2_mb.rec),
      .fme_out     (fme_out),
      .fme_res     (fme_res),
      .dec_valid   (fme_dec_valid),
      .dec         (fme_dec),
      .src_rd      (intra_src),
      .row_rd      (intra_row),
      .s2_out      (s2_dec),
      .idle        (intra_idle)
  );

  // S3 prediction, transform and reconstruction
  gv_s3 u_s3 (
      .clk                (clk),
      .rst_n              (unit_rst_n[ResetS3]),
      .flush              (flush),
      .commit             (commit),
      .s2_in              (s2_dec),
      .pred               (fme_pred),
      .src_rd             (s3_src),
      .src_release        (src_release),
      .src_release_mb_addr(src_release_mb_addr),
      .row_rd             (s3_row),
      .nbr_rd             (nbr_s3),
      .recq_ready         (recq_ready),
      .recq_begin         (recq_begin),
      .recq_begin_addr    (recq_begin_addr),
      .recq_begin_epoch   (recq_begin_epoch),
      .recq_blk_valid     (recq_blk_valid),
      .recq_blk_plane     (recq_blk_plane),
      .recq_blk_pos       (recq_blk_pos),
      .recq_blk_pix       (recq_blk_pix),
      .recq_end           (recq_end),
      .recq_dbf           (recq_dbf),
      .syn_out            (mb_syntax),
      .idle               (s3_idle)
  );

  // S4 CAVLC and bitstream writer
  gv_cavlc u_cavlc (
      .clk     (clk),
      .rst_n   (unit_rst_n[ResetCavlc]),
      .syn_in  (mb_syntax),
      .bits_out(mb_bits)
  );

  gv_bsw u_bsw (
      .clk       (clk),
      .rst_n     (unit_rst_n[ResetBsw]),
      .pic_in    (pic_bsw),
      .bits_in   (mb_bits),
      .commit_out(commit),
      .ring_wr   (ring_wr),
      .ring      (regs_ring),
      .acct      (acct),
      .done      (pic_done),
      .flush     (flush),
      .close_req (close_req)
  );

  // intra row buffer and reconstruction queue
  gv_rowbuf u_rowbuf (
      .clk      (clk),
      .rst_n    (unit_rst_n[ResetRowbuf]),
      .wr_valid (row_wr_valid),
      .wr_mb_x  (row_wr_mb_x),
      .wr_mb_y  (row_wr_mb_y),
      .wr_luma  (row_wr_luma),
      .wr_chroma(row_wr_chroma),
      .rd_intra (intra_row),
      .rd_s3    (s3_row)
  );

  gv_recq u_recq (
      .clk           (clk),
      .rst_n         (unit_rst_n[ResetRecq]),
      .run_start     (run_start),
      .run_pic       (run_pic),
      .flush         (flush),
      .commit        (commit),
      .mb_ready      (recq_ready),
      .mb_begin      (recq_begin),
      .mb_begin_addr (recq_begin_addr),
      .mb_begin_epoch(recq_begin_epoch),
      .blk_valid     (recq_blk_valid),
      .blk_plane     (recq_blk_plane),
      .blk_pos       (recq_blk_pos),
      .blk_pix       (recq_blk_pix),
      .mb_end        (recq_end),
      .mb_dbf        (recq_dbf),
      .row_wr_valid  (row_wr_valid),
      .row_wr_mb_x   (row_wr_mb_x),
      .row_wr_mb_y   (row_wr_mb_y),
      .row_wr_luma   (row_wr_luma),
      .row_wr_chroma (row_wr_chroma),
      .close_fill    (recq_close_fill),
      .fill_blank    (pre_pic_empty),
      .win_rd        (win_rd),
      .ref_rd        (ref_rd),
      .dbf           (dbf_in),
      .idle          (recq_idle)
  );

  // deblocking filter
  gv_dbf u_dbf (
      .clk     (clk),
      .rst_n   (unit_rst_n[ResetDbf]),
      .pic     (pic_dbf),
      .mb      (dbf_in),
      .wr      (recon_wr),
      .pic_done(dbf_pic_done),
      .pic_err (dbf_pic_err),
      .idle    (dbf_idle)
  );

  assign pipe_idle = issue_idle && ime_idle && fme_idle && intra_idle && s3_idle && srcbuf_idle
      && recq_idle && dbf_idle && pre_idle;

endmodule
