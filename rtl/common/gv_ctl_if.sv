interface gv_ctl_if;
  import gv_pkg::*;

  // register file to sequencer
  logic                 enable;
  logic                 abort;
  logic    [JobIdW-1:0] abort_job_id;

  // sequencer to register file
  logic                 busy;
  logic                 running;
  logic    [JobIdW-1:0] running_job_id;
  stream_e              running_stream;
  logic                 wake;
  stream_e              wake_stream;

  modport regs(
      output enable,
      output abort,
      output abort_job_id,
      input busy,
      input running,
      input running_job_id,
      input running_stream,
      input wake,
      input wake_stream
  );

  modport seq(
      input enable,
      input abort,
      input abort_job_id,
      output busy,
      output running,
      output running_job_id,
      output running_stream,
      output wake,
      output wake_stream
  );
endinterface
