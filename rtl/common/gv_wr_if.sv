interface gv_wr_if;
  import gv_pkg::*;

  logic                      req_valid;
  logic                      req_ready;
  gv_wr_req_t                req;
  logic                      wvalid;
  logic                      wready;
  logic       [AxiDataW-1:0] wdata;
  logic       [AxiStrbW-1:0] wstrb;
  logic                      wlast;
  logic                      bvalid;
  logic                      berr;
  logic                      idle;

  modport client(
      output req_valid,
      input req_ready,
      output req,
      output wvalid,
      input wready,
      output wdata,
      output wstrb,
      output wlast,
      input bvalid,
      input berr,
      input idle
  );

  modport dma(
      input req_valid,
      output req_ready,
      input req,
      input wvalid,
      output wready,
      input wdata,
      input wstrb,
      input wlast,
      output bvalid,
      output berr,
      output idle
  );

  modport mon(
      input req_valid,
      input req_ready,
      input req,
      input wvalid,
      input wready,
      input wdata,
      input wstrb,
      input wlast,
      input bvalid,
      input berr,
      input idle
  );
endinterface
