interface gv_state_if;
  import gv_pkg::*;

  gv_stream_state_t [NumStreams-1:0] state;
  logic                              wr_valid;
  stream_e                           wr_stream;
  gv_stream_state_t                  wr_state;

  modport regs(output state, input wr_valid, input wr_stream, input wr_state);
  modport seq(input state, output wr_valid, output wr_stream, output wr_state);
endinterface
