interface gv_rowqp_if;
  import gv_pkg::*;

  // a stage asks for the QP of MB row `row`; the answer comes once row - 2 has ended
  logic            req_valid;
  logic            req_ready;
  logic [MbYW-1:0] row;
  logic [ QpW-1:0] qp;

  modport ctl(input req_valid, output req_ready, input row, output qp);
  modport stage(output req_valid, input req_ready, output row, input qp);
endinterface
