module tb_top;
  import gv_pkg::*;
  import gv_regs_pkg::*;

  localparam int unsigned WatchdogCycles = 20_000;
  localparam int unsigned ResetCycles = 20;
  localparam logic [11:0] MainPage = {CtxMainPage, 8'h00};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed = 1;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  // APB
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [         3:0] pstrb;
  logic [         2:0] pprot;
  logic [ApbDataW-1:0] prdata;
  logic                pready;
  logic                pslverr;

  // AXI
  logic [  AxiIdW-1:0] awid;
  logic [   AddrW-1:0] awaddr;
  logic [ AxiLenW-1:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic                awlock;
  logic [         3:0] awcache;
  logic [         2:0] awprot;
  logic [         3:0] awqos;
  logic                awvalid;
  logic                awready;
  logic [AxiDataW-1:0] wdata;
  logic [AxiStrbW-1:0] wstrb;
  logic                wlast;
  logic                wvalid;
  logic                wready;
  logic [  AxiIdW-1:0] bid;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready;
  logic [  AxiIdW-1:0] arid;
  logic [   AddrW-1:0] araddr;
  logic [ AxiLenW-1:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic                arlock;
  logic [         3:0] arcache;
  logic [         2:0] arprot;
  logic [         3:0] arqos;
  logic                arvalid;
  logic                arready;
  logic [  AxiIdW-1:0] rid;
  logic [AxiDataW-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready;
  logic                irq;

  gv_venc_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock (awlock),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_awqos  (awqos),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arlock (arlock),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_arqos  (arqos),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .irq          (irq)
  );

  gv_axi_mem u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock (awlock),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_awqos  (awqos),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arlock (arlock),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_arqos  (arqos),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready)
  );

  gv_apb_bfm u_apb (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  function automatic void fail(input string message);
    errors++;
    $display("ERROR at %0t: %s", $time, message);
  endfunction

  // no port takes a transfer in reset, and the first cycle after it carries an access
  logic in_reset = 1'b1;

  always @(posedge clk) begin
    in_reset <= !rst_n;
    if (rst_n && in_reset && !psel) fail("no APB access in the first cycle after reset");
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("ERROR: watchdog expired");
      $display("TB_RESULT: FAIL %0d errors", errors + 1);
      $fatal(1);
    end
    if (!rst_n && (awvalid || wvalid || bready || arvalid || rready || pready)) begin
      fail($sformatf(
           "handshake in reset: aw %0b w %0b b %0b ar %0b r %0b pready %0b",
           awvalid,
           wvalid,
           bready,
           arvalid,
           rready,
           pready
           ));
    end
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic slverr;
    u_apb.write(addr, data, 4'hf, slverr);
    if (slverr) fail($sformatf("write to %03h answered with PSLVERR", addr));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    u_apb.read(addr, data, slverr);
    if (slverr) fail($sformatf("read of %03h answered with PSLVERR", addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] mask,
                            input logic [31:0] expected);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== expected) begin
      fail($sformatf(
           "register %03h reads %08h, expected %08h under mask %08h", addr, data, expected, mask));
    end
  endtask

  // a legal 176x144 main-stream picture
  task automatic program_main();
    reg_write(MainPage | 12'(CtxSize), 32'(144) << SizeHeightLsb | 32'(176) << SizeWidthLsb);
    reg_write(MainPage | 12'(CtxSrcStride), 32'd176);
    reg_write(MainPage | 12'(CtxReconStride), 32'd176);
    reg_write(MainPage | 12'(CtxReconBase0), 32'h0100_0000);
    reg_write(MainPage | 12'(CtxReconBase1), 32'h0110_0000);
    reg_write(MainPage | 12'(CtxRingBase), 32'h0200_0000);
    reg_write(MainPage | 12'(CtxRingSize), 32'h0002_0000);
    reg_write(MainPage | 12'(CtxQpLimits), 32'(51) << QpMaxLsb);
    reg_write(RegJobSrcLuma, 32'h0300_0000);
    reg_write(RegJobSrcChroma, 32'h0310_0000);
  endtask

  task automatic submit(input logic [QpW-1:0] qp);
    reg_write(RegJobCtrl, 32'(qp) << JobCtrlQpLsb);
    reg_write(RegJobSubmit, 32'(1) << JobSubmitBit);
  endtask

  task automatic apply_reset(input int unsigned cycles);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    rst_n <= 1'b1;
  endtask

  initial begin
    logic [31:0] data;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    u_mem.set_seed(seed);
    $display("seed %0d", seed);

    // reset from an arbitrary state, then an access in the first cycle after it
    wait_cycles(ResetCycles);
    rst_n <= 1'b1;
    expect_reg(RegId, '1, IdValue);
    expect_reg(RegStatus, '1, '0);
    expect_reg(RegIrqStatus, '1, '0);
    if (irq) fail("irq set after reset");

    // register access through the top
    reg_write(RegIrqEnable, 32'h0000_002a);
    expect_reg(RegIrqEnable, '1, 32'h0000_002a);
    program_main();
    expect_reg(MainPage | 12'(CtxSize), '1, 32'(144) << SizeHeightLsb | 32'(176));
    expect_reg(MainPage | 12'(CtxReconBase1), '1, 32'h0110_0000);

    // a legal job waits in the queue, with nothing on the bus
    reg_write(RegCtrl, '0);
    submit(26);
    expect_reg(RegSubmitStatus, 32'(1) << SubmitAcceptedBit | 32'hf << SubmitStatusLsb,
               32'(1) << SubmitAcceptedBit | 32'(STATUS_OK) << SubmitStatusLsb);
    expect_reg(RegStatus, 32'h7 << StatusQueueCountLsb | 32'(1) << StatusBusyBit,
               32'(1) << StatusQueueCountLsb);
    submit(30);
    expect_reg(RegStatus, 32'h7 << StatusQueueCountLsb, 32'(2) << StatusQueueCountLsb);
    if (u_mem.rd_bursts != 0 || u_mem.wr_bursts != 0) fail("bus traffic without a running job");

    // a rejected job raises IRQ_STATUS, which drives irq only when enabled
    reg_write(MainPage | 12'(CtxSize), 32'(144) << SizeHeightLsb | 32'(175));
    reg_write(RegIrqEnable, '0);
    submit(26);
    expect_reg(RegSubmitStatus, 32'(1) << SubmitAcceptedBit | 32'hf << SubmitStatusLsb,
               32'(STATUS_REJ_SIZE) << SubmitStatusLsb);
    expect_reg(RegIrqStatus, 32'(1) << IrqRejectBit, 32'(1) << IrqRejectBit);
    expect_reg(RegStatus, 32'h7 << StatusQueueCountLsb, 32'(2) << StatusQueueCountLsb);
    if (irq) fail("irq set with IRQ_ENABLE clear");
    reg_write(RegIrqEnable, 32'(1) << IrqRejectBit);
    wait_cycles(1);
    if (!irq) fail("irq clear with the reject interrupt pending and enabled");
    reg_write(RegIrqStatus, 32'(1) << IrqRejectBit);
    wait_cycles(1);
    if (irq) fail("irq still set after IRQ_STATUS was cleared");
    expect_reg(RegIrqStatus, 32'(1) << IrqRejectBit, '0);

    // reset in the middle: queue and registers clear, first access right after
    reg_write(RegIrqEnable, 32'(1) << IrqRejectBit);
    apply_reset(ResetCycles + $urandom % 10);
    expect_reg(RegStatus, '1, '0);
    expect_reg(RegIrqEnable, '1, '0);
    expect_reg(MainPage | 12'(CtxSize), '1, '0);
    expect_reg(RegId, '1, IdValue);
    if (irq) fail("irq set after the second reset");
    if (u_mem.rd_bursts != 0 || u_mem.wr_bursts != 0) fail("bus traffic without a running job");

    errors += gv_chk_pkg::failures + u_apb.timeouts;
    if (errors == 0) begin
      $display("TB_RESULT: PASS");
      $finish;
    end else begin
      $display("TB_RESULT: FAIL %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
