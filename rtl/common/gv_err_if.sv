interface gv_err_if;
  import gv_pkg::*;

  logic        valid;
  gv_bus_err_t err;

  modport src(output valid, output err);
  modport dst(input valid, input err);
endinterface
