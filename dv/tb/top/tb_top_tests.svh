// =============================================================================
// tb_top_tests.svh : test dispatch for tb_top
// =============================================================================

`include "tests_host.svh"
`include "tests_apb.svh"
`include "tests_sample.svh"
`include "tests_acq.svh"
`include "tests_trk.svh"
`include "tests_meas.svh"
`include "tests_hwloop.svh"
`include "tests_sleep.svh"
`include "tests_sleep_gaps.svh"
`include "tests_sleep_fast.svh"
`include "tests_sleep_aon.svh"
`include "tests_meas_sleep.svh"
`include "tests_sleep_pps.svh"
`include "tests_snap_abort.svh"
`include "tests_collide.svh"
`include "tests_collide_reacq.svh"

// Each area task sets known when it owns the name.
task automatic run_test(input string name, output bit known);
  known = 1'b0;
  run_host_test(name, known);
  if (!known) run_apb_test(name, known);
  if (!known) run_sample_test(name, known);
  if (!known) run_acq_test(name, known);
  if (!known) run_trk_test(name, known);
  if (!known) run_meas_test(name, known);
  if (!known) run_hwloop_test(name, known);
  if (!known) run_sleep_test(name, known);
  if (!known) run_sleep_gaps_test(name, known);
  if (!known) run_sleep_fast_test(name, known);
  if (!known) run_sleep_aon_test(name, known);
  if (!known) run_meas_sleep_test(name, known);
  if (!known) run_sleep_pps_test(name, known);
  if (!known) run_snap_abort_test(name, known);
  if (!known) run_collide_test(name, known);
endtask
