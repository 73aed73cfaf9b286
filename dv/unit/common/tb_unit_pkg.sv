package tb_unit_pkg;

  function automatic void read_test_args(input string default_test, output string test_name,
                                         output int unsigned seed);
    if (!$value$plusargs("test=%s", test_name)) test_name = default_test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
  endfunction

  function automatic void finish_test(int errors);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  endfunction

endpackage
