interface gv_ring_if;
  import gv_pkg::*;

  // ring pointers are byte offsets in bits 30:0 with the wrap bit in bit 31
  logic    [NumStreams-1:0][31:0] rd_ptr;
  logic    [NumStreams-1:0][31:0] wr_ptr;
  logic                           publish;
  stream_e                        publish_stream;
  logic    [          31:0]       publish_ptr;

  modport regs(
      output rd_ptr,
      output wr_ptr,
      input publish,
      input publish_stream,
      input publish_ptr
  );

  modport writer(
      input rd_ptr,
      input wr_ptr,
      output publish,
      output publish_stream,
      output publish_ptr
  );
endinterface
