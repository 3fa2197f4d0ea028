interface gv_pic_if;
  import gv_pkg::*;

  logic    valid;
  logic    ready;
  gv_pic_t pic;

  modport src(output valid, input ready, output pic);
  modport dst(input valid, output ready, input pic);
  modport mon(input valid, input ready, input pic);
endinterface
