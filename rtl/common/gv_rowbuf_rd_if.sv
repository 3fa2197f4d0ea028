interface gv_rowbuf_rd_if;
  import gv_pkg::*;

  // unfiltered bottom row of the committed MB above (mb_x, mb_y - 1), one
  // cycle after the request; word 0 is luma, word 1 interleaved CbCr
  logic                 req_valid;
  logic [MbXW-1:0]      req_mb_x;
  logic [MbYW-1:0]      req_mb_y;
  logic                 req_word;
  logic [    15:0][7:0] rsp_row;

  modport client(
      output req_valid,
      output req_mb_x,
      output req_mb_y,
      output req_word,
      input rsp_row
  );
  modport buffer(input req_valid, input req_mb_x, input req_mb_y, input req_word, output rsp_row);
  modport mon(input req_valid, input req_mb_x, input req_mb_y, input req_word, input rsp_row);
endinterface
