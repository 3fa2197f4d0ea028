interface gv_s2dec_if;
  import gv_pkg::*;

  logic       valid;
  logic       ready;
  gv_mb_rec_t rec;
  gv_s2_dec_t dec;

  modport src(output valid, input ready, output rec, output dec);
  modport dst(input valid, output ready, input rec, input dec);
  modport mon(input valid, input ready, input rec, input dec);
endinterface
