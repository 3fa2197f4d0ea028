bind gv_rdma gv_rdma_chk #(
    .Outstanding (Outstanding),
    .RequestDepth(RequestDepth)
) u_rdma_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_valid  ({hist_rd.req_valid, roi_rd.req_valid, ref_rd.req_valid, src_rd.req_valid}),
    .req_ready  ({hist_rd.req_ready, roi_rd.req_ready, ref_rd.req_ready, src_rd.req_ready}),
    .req        ({hist_rd.req, roi_rd.req, ref_rd.req, src_rd.req}),
    .data_valid ({hist_rd.data_valid, roi_rd.data_valid, ref_rd.data_valid, src_rd.data_valid}),
    .data_bad   ({hist_rd.data_bad, roi_rd.data_bad, ref_rd.data_bad, src_rd.data_bad}),
    .data_last  ({hist_rd.data_last, roi_rd.data_last, ref_rd.data_last, src_rd.data_last}),
    .data_tag   ({hist_rd.data_tag, roi_rd.data_tag, ref_rd.data_tag, src_rd.data_tag}),
    .flush      ({hist_rd.flush, roi_rd.flush, ref_rd.flush, src_rd.flush}),
    .flush_done ({hist_rd.flush_done, roi_rd.flush_done, ref_rd.flush_done, src_rd.flush_done}),
    .arvalid    (axi.arvalid),
    .arready    (axi.arready),
    .araddr     (axi.araddr),
    .arlen      (axi.arlen),
    .rvalid     (axi.rvalid),
    .rready     (axi.rready),
    .rlast      (axi.rlast),
    .rresp      (axi.rresp),
    .err_valid  (err.valid),
    .idle       (idle),
    .burst_valid(burst_valid),
    .grant      (grant),
    .tag_valid  (tag_valid),
    .tag_pop    (tag_pop),
    .burst_end  (burst_end),
    .tag_count  (tag_count),
    .addr_count (addr_count)
);

bind gv_rdma gv_axi_rd_chk #(
    .MaxOutstanding(Outstanding)
) u_axi_rd_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .arid   (axi.arid),
    .araddr (axi.araddr),
    .arlen  (axi.arlen),
    .arsize (axi.arsize),
    .arburst(axi.arburst),
    .arlock (axi.arlock),
    .arcache(axi.arcache),
    .arprot (axi.arprot),
    .arqos  (axi.arqos),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .rid    (axi.rid),
    .rdata  (axi.rdata),
    .rresp  (axi.rresp),
    .rlast  (axi.rlast),
    .rvalid (axi.rvalid),
    .rready (axi.rready)
);
