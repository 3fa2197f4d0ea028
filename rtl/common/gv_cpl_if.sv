interface gv_cpl_if;
  import gv_pkg::*;

  logic    valid;
  logic    ready;
  gv_cpl_t cpl;

  modport src(output valid, input ready, output cpl);
  modport dst(input valid, output ready, input cpl);
  modport mon(input valid, input ready, input cpl);
endinterface
