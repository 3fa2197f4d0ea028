interface gv_src_rd_if;
  import gv_pkg::*;

  // four rows of the current MB's source luma, one cycle after the address
  logic                  req_valid;
  logic [1:0]            req_group;
  logic                  rsp_valid;
  logic [3:0][15:0][7:0] rsp_pixels;

  modport client(output req_valid, output req_group, input rsp_valid, input rsp_pixels);
  modport buffer(input req_valid, input req_group, output rsp_valid, output rsp_pixels);
  modport mon(input req_valid, input req_group, input rsp_valid, input rsp_pixels);
endinterface
