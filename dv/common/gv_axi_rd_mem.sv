module gv_axi_rd_mem #(
    parameter int unsigned MaxReads = 32
) (
    input logic        clk,
    input logic        rst_n,
          gv_axi_rd_if axi
);

  gv_axi_mem #(
      .MaxReads(MaxReads)
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   ('0),
      .m_axi_awaddr ('0),
      .m_axi_awlen  ('0),
      .m_axi_awsize ('0),
      .m_axi_awburst('0),
      .m_axi_awlock (1'b0),
      .m_axi_awcache('0),
      .m_axi_awprot ('0),
      .m_axi_awqos  ('0),
      .m_axi_awvalid(1'b0),
      .m_axi_awready(),
      .m_axi_wdata  ('0),
      .m_axi_wstrb  ('0),
      .m_axi_wlast  (1'b0),
      .m_axi_wvalid (1'b0),
      .m_axi_wready (),
      .m_axi_bid    (),
      .m_axi_bresp  (),
      .m_axi_bvalid (),
      .m_axi_bready (1'b1),
      .m_axi_arid   (axi.arid),
      .m_axi_araddr (axi.araddr),
      .m_axi_arlen  (axi.arlen),
      .m_axi_arsize (axi.arsize),
      .m_axi_arburst(axi.arburst),
      .m_axi_arlock (axi.arlock),
      .m_axi_arcache(axi.arcache),
      .m_axi_arprot (axi.arprot),
      .m_axi_arqos  (axi.arqos),
      .m_axi_arvalid(axi.arvalid),
      .m_axi_arready(axi.arready),
      .m_axi_rid    (axi.rid),
      .m_axi_rdata  (axi.rdata),
      .m_axi_rresp  (axi.rresp),
      .m_axi_rlast  (axi.rlast),
      .m_axi_rvalid (axi.rvalid),
      .m_axi_rready (axi.rready)
  );

endmodule
