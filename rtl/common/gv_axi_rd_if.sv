interface gv_axi_rd_if;
  import gv_pkg::*;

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

  modport mgr(
      output arid,
      output araddr,
      output arlen,
      output arsize,
      output arburst,
      output arlock,
      output arcache,
      output arprot,
      output arqos,
      output arvalid,
      input arready,
      input rid,
      input rdata,
      input rresp,
      input rlast,
      input rvalid,
      output rready
  );

  modport mon(
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input arlock,
      input arcache,
      input arprot,
      input arqos,
      input arvalid,
      input arready,
      input rid,
      input rdata,
      input rresp,
      input rlast,
      input rvalid,
      input rready
  );
endinterface
