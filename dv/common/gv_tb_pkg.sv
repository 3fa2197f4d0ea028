package gv_tb_pkg;

  function automatic int unsigned pick(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  // a signed range, such as that of a vector component
  function automatic int urange(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // every bit of T from $urandom, 32 at a time, the first draw in the top bits
  class random_bits #(
      type T = logic [31:0]
  );
    static function T draw();
      logic [$bits(T)-1:0] raw;
      raw = '0;
      for (int i = 0; i < $bits(T); i += 32) raw = (raw << 32) | $urandom;
      return raw;
    endfunction
  endclass

  // the verdict line that the test scripts read, then the end of the run
  function automatic void end_run(input int errors);
    if (errors == 0) begin
      $display("TB_RESULT: PASS");
      $finish;
    end else begin
      $display("TB_RESULT: FAIL %0d errors", errors);
      $fatal(1);
    end
  endfunction

endpackage
