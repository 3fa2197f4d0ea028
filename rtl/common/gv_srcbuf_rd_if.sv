interface gv_srcbuf_rd_if;
  import gv_pkg::*;

  // one 16-byte row of a held MB's source, one cycle after the handshake;
  // rows 0 to 15 are luma, rows 16 to 23 interleaved CbCr
  logic                    req_valid;
  logic                    req_ready;
  logic [MbAddrW-1:0]      req_mb_addr;
  logic [        4:0]      req_row;
  logic                    rsp_valid;
  logic [       15:0][7:0] rsp_row;

  modport client(
      output req_valid,
      input req_ready,
      output req_mb_addr,
      output req_row,
      input rsp_valid,
      input rsp_row
  );

  modport buffer(
      input req_valid,
      output req_ready,
      input req_mb_addr,
      input req_row,
      output rsp_valid,
      output rsp_row
  );

  modport mon(
      input req_valid,
      input req_ready,
      input req_mb_addr,
      input req_row,
      input rsp_valid,
      input rsp_row
  );
endinterface
