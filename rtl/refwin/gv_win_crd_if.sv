interface gv_win_crd_if;
  import gv_pkg::*;
  import gv_refwin_pkg::*;

  // one block of 8 CbCr pairs by 4 rows, with x in pairs and y in chroma rows
  // from the MB's top-left chroma sample
  logic                                     req_valid;
  logic                                     req_ready;
  logic signed [ChromaOffXW-1:0]            req_x;
  logic signed [ChromaOffYW-1:0]            req_y;
  logic                                     rsp_valid;
  logic        [            3:0][15:0][7:0] rsp_bytes;

  modport client(
      output req_valid,
      input req_ready,
      output req_x,
      output req_y,
      input rsp_valid,
      input rsp_bytes
  );

  modport win(
      input req_valid,
      output req_ready,
      input req_x,
      input req_y,
      output rsp_valid,
      output rsp_bytes
  );

  modport mon(
      input req_valid,
      input req_ready,
      input req_x,
      input req_y,
      input rsp_valid,
      input rsp_bytes
  );
endinterface
