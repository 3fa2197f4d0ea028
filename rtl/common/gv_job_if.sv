interface gv_job_if;
  import gv_pkg::*;

  logic    valid;
  logic    ready;
  gv_job_t job;

  modport src(output valid, input ready, output job);
  modport dst(input valid, output ready, input job);
  modport mon(input valid, input ready, input job);
endinterface
