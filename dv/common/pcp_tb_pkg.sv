package pcp_tb_pkg;

  int unsigned n_checks = 0;
  int unsigned n_errors = 0;

  function automatic void check(input bit ok, input string what);
    n_checks++;
    if (!ok) begin
      n_errors++;
      $error("CHECK FAILED: %s", what);
    end
  endfunction

  function automatic void finish(input int unsigned min_checks);
    if (n_errors == 0 && n_checks >= min_checks) begin
      $display("%0d checks", n_checks);
      // the test runner looks for this line to pass a test
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d failed of %0d checks (at least %0d expected)", n_errors, n_checks,
               min_checks);
      $error("test failed");
    end
    $finish;
  endfunction

endpackage
