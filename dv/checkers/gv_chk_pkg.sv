package gv_chk_pkg;

  // failures of every bound checker, added to the testbench result
  int unsigned failures = 0;

  function automatic void fail(input string name);
    failures++;
    $display("ERROR at %0t: assertion %s failed", $time, name);
  endfunction

endpackage
