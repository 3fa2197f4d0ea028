interface gv_apb_if;
  import gv_pkg::*;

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

  modport mgr(
      output psel,
      output penable,
      output pwrite,
      output paddr,
      output pwdata,
      output pstrb,
      output pprot,
      input prdata,
      input pready,
      input pslverr
  );

  modport sub(
      input psel,
      input penable,
      input pwrite,
      input paddr,
      input pwdata,
      input pstrb,
      input pprot,
      output prdata,
      output pready,
      output pslverr
  );

  modport mon(
      input psel,
      input penable,
      input pwrite,
      input paddr,
      input pwdata,
      input pstrb,
      input pprot,
      input prdata,
      input pready,
      input pslverr
  );
endinterface
