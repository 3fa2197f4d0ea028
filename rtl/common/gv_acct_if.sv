interface gv_acct_if;
  import gv_pkg::*;

  // one event per commit point, broadcast without backpressure; bits and bytes
  // cover everything written since the previous event, after emulation prevention
  logic                  valid;
  stream_e               stream;
  logic                  mb_valid;
  logic    [MbAddrW-1:0] mb_addr;
  logic    [   MbYW-1:0] mb_y;
  logic                  row_end;
  logic                  pic_end;
  logic    [       15:0] bytes;
  logic    [       18:0] bits;

  modport src(
      output valid,
      output stream,
      output mb_valid,
      output mb_addr,
      output mb_y,
      output row_end,
      output pic_end,
      output bytes,
      output bits
  );

  modport dst(
      input valid,
      input stream,
      input mb_valid,
      input mb_addr,
      input mb_y,
      input row_end,
      input pic_end,
      input bytes,
      input bits
  );
endinterface
