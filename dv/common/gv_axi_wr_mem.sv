module gv_axi_wr_mem #(
    parameter int unsigned MaxWrites = 32
) (
    input logic        clk,
    input logic        rst_n,
          gv_axi_wr_if axi
);

  gv_axi_mem #(
      .MaxWrites(MaxWrites)
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (axi.awid),
      .m_axi_awaddr (axi.awaddr),
      .m_axi_awlen  (axi.awlen),
      .m_axi_awsize (axi.awsize),
      .m_axi_awburst(axi.awburst),
      .m_axi_awlock (axi.awlock),
      .m_axi_awcache(axi.awcache),
      .m_axi_awprot (axi.awprot),
      .m_axi_awqos  (axi.awqos),
      .m_axi_awvalid(axi.awvalid),
      .m_axi_awready(axi.awready),
      .m_axi_wdata  (axi.wdata),
      .m_axi_wstrb  (axi.wstrb),
      .m_axi_wlast  (axi.wlast),
      .m_axi_wvalid (axi.wvalid),
      .m_axi_wready (axi.wready),
      .m_axi_bid    (axi.bid),
      .m_axi_bresp  (axi.bresp),
      .m_axi_bvalid (axi.bvalid),
      .m_axi_bready (axi.bready),
      .m_axi_arid   ('0),
      .m_axi_araddr ('0),
      .m_axi_arlen  ('0),
      .m_axi_arsize ('0),
      .m_axi_arburst('0),
      .m_axi_arlock (1'b0),
      .m_axi_arcache('0),
      .m_axi_arprot ('0),
      .m_axi_arqos  ('0),
      .m_axi_arvalid(1'b0),
      .m_axi_arready(),
      .m_axi_rid    (),
      .m_axi_rdata  (),
      .m_axi_rresp  (),
      .m_axi_rlast  (),
      .m_axi_rvalid (),
      .m_axi_rready (1'b0)
  );

endmodule
