// =============================================================================
// tests_host.svh : top-level tests, host area
// =============================================================================

// ---------------------------------------------------------------------------
// Smoke: identifier and reset values of a few registers
// ---------------------------------------------------------------------------
task automatic test_top_smoke();
  logic [31:0] value;
  reg_read(12'h000, value);
  check_eq(value, 32'h4D4E4D01, "ID");
  reg_read(12'h040, value);
  check_eq(value, 32'h000A0601, "FE_CTRL reset");
  reg_read(12'h10C, value);
  check_eq(value, 32'h00000029, "JOB_BINS reset");
endtask

task automatic run_host_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "top_smoke": test_top_smoke();
    default: known = 1'b0;
  endcase
endtask
