interface gv_axi_wr_if;
  import gv_pkg::*;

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

  modport mgr(
      output awid,
      output awaddr,
      output awlen,
      output awsize,
      output awburst,
      output awlock,
      output awcache,
      output awprot,
      output awqos,
      output awvalid,
      input awready,
      output wdata,
      output wstrb,
      output wlast,
      output wvalid,
      input wready,
      input bid,
      input bresp,
      input bvalid,
      output bready
  );

  modport mon(
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awlock,
      input awcache,
      input awprot,
      input awqos,
      input awvalid,
      input awready,
      input wdata,
      input wstrb,
      input wlast,
      input wvalid,
      input wready,
      input bid,
      input bresp,
      input bvalid,
      input bready
  );
endinterface
