interface gv_flush_if;
  import gv_pkg::*;

  // records whose epoch differs from the current one are dropped by every stage
  logic              flush;
  logic [EpochW-1:0] epoch;

  modport src(output flush, output epoch);
  modport dst(input flush, input epoch);
endinterface
