module tb_top_porch;
  import tb_top_pkg::*;

  int seed = 1;

  function automatic void fail(input string message);
    tb_top.u_host.fail(message);
  endfunction

  function automatic string name_of(input int index);
    return "unknown";
  endfunction

  function automatic bit owns(input string name);
    return 1'b0;
  endfunction

  task automatic run(input string name, input int run_seed);
    seed = run_seed;
    fail($sformatf("no pre-analysis and the static porch case named %s", name));
  endtask

endmodule
