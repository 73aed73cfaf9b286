package tb_unit_pkg;

  function automatic void finish_test(int errors);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  endfunction

endpackage
