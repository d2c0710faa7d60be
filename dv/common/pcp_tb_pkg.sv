// pcp_tb_pkg: tiny testbench helper. Count checks with check(), end the test with
// finish(min_checks): it prints "TEST PASSED" only if no check failed and at least
// min_checks checks ran; else it prints "TEST FAILED" and raises $error.
// tools/run_test.sh passes a test only on the "TEST PASSED" line and a clean exit.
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
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d failed of %0d checks (at least %0d expected)", n_errors, n_checks,
               min_checks);
      $error("test failed");
    end
    $finish;
  endfunction

endpackage
