bind gv_venc_top gv_venc_known_chk u_known_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .pready       (pready),
    .pslverr      (pslverr),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_rready (m_axi_rready),
    .irq          (irq)
);
