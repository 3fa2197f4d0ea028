interface gv_nbr_rd_if;
  import gv_pkg::*;

  // committed entry of one MB column, one cycle after the request
  logic               req_valid;
  logic    [MbXW-1:0] req_mb_x;
  gv_nbr_t            rsp;

  modport client(output req_valid, output req_mb_x, input rsp);
  modport store(input req_valid, input req_mb_x, output rsp);
endinterface
