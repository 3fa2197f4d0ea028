interface gv_win_rd_if;
  import gv_pkg::*;

  // one 16x4 luma block of the current MB's window per request, answered
  // WinReadLatency cycles after the handshake; x and y are pixel offsets of
  // the block's top-left sample from the MB's top-left sample
  logic                                  req_valid;
  logic                                  req_ready;
  logic signed [WinOffXW-1:0]            req_x;
  logic signed [WinOffYW-1:0]            req_y;
  logic                                  rsp_valid;
  logic        [         3:0][15:0][7:0] rsp_pixels;

  modport client(
      output req_valid,
      input req_ready,
      output req_x,
      output req_y,
      input rsp_valid,
      input rsp_pixels
  );

  modport win(
      input req_valid,
      output req_ready,
      input req_x,
      input req_y,
      output rsp_valid,
      output rsp_pixels
  );

  modport mon(
      input req_valid,
      input req_ready,
      input req_x,
      input req_y,
      input rsp_valid,
      input rsp_pixels
  );
endinterface
