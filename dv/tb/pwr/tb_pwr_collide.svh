// =============================================================================
// tb_pwr_collide.svh : SLEEP_REQ in the cycle a wake period ends
// =============================================================================

// The request is raised for exactly the cycle that sees the slot at which
// the first wake period ends, so the host request and the duty cycle ask
// for a sleep together. One sleep must follow, counted as requested, and
// the duty cycle must restart from its resume block and go on as before.
task automatic test_duty_request();
  int unsigned wakes_before = wakes_seen;
  int unsigned starts_before = duty_starts;
  cfg.sleep_ticks <= SLEEP_TICKS_W'(40);
  cfg.wake_ms     <= WAKE_MS_W'(2);
  expect_duty = 1'b1;
  @(posedge core_clk);
  cfg.duty_enable <= 1'b1;
  @(posedge core_clk);

  // Slot and receiver time hold at the falling edge what the unit samples
  // at the next rising one
  do begin
    @(negedge core_clk);
  end while (!(slot && rxtime == duty_end_model));
  cfg.sleep_request = 1'b1;
  @(negedge core_clk);
  cfg.sleep_request = 1'b0;

  // The shared sleep and two more by the duty cycle
  while (wakes_seen < wakes_before + 3) begin
    wait_free(1000);
  end
  cfg.duty_enable <= 1'b0;
  wait_state(AWAKE, 40 * 2600, "duty cycle end");
  wait_free(300_000);
  if (wakes_seen != wakes_before + 3) begin
    fail($sformatf("%0d sleeps, expected 3", wakes_seen - wakes_before));
  end
  if (duty_starts != starts_before + 2) begin
    fail($sformatf("%0d sleeps started by the duty cycle alone, expected 2",
                   duty_starts - starts_before));
  end
  expect_duty = 1'b0;
endtask
