// =============================================================================
// tests_trk.svh : top-level tests, trk area
// =============================================================================

task automatic run_trk_test(input string name, output bit known);
  known = 1'b0;
endtask
