// =============================================================================
// tests_sample.svh : top-level tests, sample area
// =============================================================================

task automatic run_sample_test(input string name, output bit known);
  known = 1'b0;
endtask
