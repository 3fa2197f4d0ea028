interface gv_mb_if;
  import gv_pkg::*;

  logic       valid;
  logic       ready;
  gv_mb_rec_t rec;

  modport src(output valid, input ready, output rec);
  modport dst(input valid, output ready, input rec);
  modport mon(input valid, input ready, input rec);
endinterface
