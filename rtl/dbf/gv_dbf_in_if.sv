interface gv_dbf_in_if;
  import gv_pkg::*;
  import gv_dbf_pkg::*;

  logic                      valid;
  logic                      ready;
  gv_dbf_mb_t                rec;
  logic                      pix_re;
  logic       [ PixRowW-1:0] pix_row;
  logic       [AxiDataW-1:0] pix_data;

  modport src(output valid, input ready, output rec, input pix_re, input pix_row, output pix_data);

  modport dst(input valid, output ready, input rec, output pix_re, output pix_row, input pix_data);

  modport mon(input valid, input ready, input rec, input pix_re, input pix_row, input pix_data);
endinterface
