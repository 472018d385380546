// =============================================================================
// tests_acq.svh : top-level tests, acq area
// =============================================================================

task automatic run_acq_test(input string name, output bit known);
  known = 1'b0;
endtask
