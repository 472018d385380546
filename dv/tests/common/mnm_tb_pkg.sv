// =============================================================================
// mnm_tb_pkg.sv : test name, error count and pass or fail report
// =============================================================================

package mnm_tb_pkg;

  localparam int unsigned MAX_REPORTED_ERRORS = 10;

  int unsigned error_count = 0;

  // Name given by the runner as +test=<name>
  function automatic string test_name();
    string name;
    if (!$value$plusargs("test=%s", name)) begin
      name = "unnamed";
    end
    return name;
  endfunction

  // Count a mismatch, and stop once enough have been seen to debug
  function automatic void error(input string message);
    error_count++;
    $display("[%0t] ERROR %s: %s", $time, test_name(), message);
    if (error_count >= MAX_REPORTED_ERRORS) begin
      $display("TEST FAILED %s: %0d errors", test_name(), error_count);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      error(message);
    end
  endfunction

  function automatic void fail(input string message);
    $display("TEST FAILED %s: %s", test_name(), message);
    $fatal(1, message);
  endfunction

  // The one place where a test declares success
  function automatic void finish();
    if (error_count == 0) begin
      $display("TEST PASSED %s", test_name());
      $finish;
    end else begin
      fail($sformatf("%0d errors", error_count));
    end
  endfunction

endpackage
