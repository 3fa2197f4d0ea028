interface gv_commit_if;
  import gv_pkg::*;

  // broadcast, every listener takes it in the cycle it is valid
  logic       valid;
  gv_commit_t commit;

  modport src(output valid, output commit);
  modport dst(input valid, input commit);
endinterface
