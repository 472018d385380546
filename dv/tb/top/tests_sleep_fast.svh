// =============================================================================
// tests_sleep_fast.svh : top-level tests, wakes with nothing to propagate
// =============================================================================

// ---------------------------------------------------------------------------
// Registers and settings
// ---------------------------------------------------------------------------
localparam logic [11:0] SLF_RXTIME_HI    = 12'h084;
localparam logic [11:0] SLF_TMARK_LOST   = 12'h0A8;

localparam int unsigned SLF_WAKES        = 11;
localparam int unsigned SLF_CAL_K        = 6;
localparam int unsigned SLF_TICKS_MIN    = 4;
localparam int unsigned SLF_TICKS_SPAN   = 7;
localparam int unsigned SLF_RING_SIZE    = 64;
localparam int unsigned SLF_ASLEEP_POLL  = 1500;
localparam int unsigned SLF_CLOCK_TICKS  = 40;
localparam int unsigned SLF_TICK_CYCLES  = 2498;
localparam int unsigned SLF_WAKE_LIMIT   = 200_000;

// Divider phase wanted at the set of each wake after the first, which
// measures the cycles from the restart to the set
int unsigned slf_targets[SLF_WAKES-1] = '{4, 3, 2, 1, 0, 4, 4, 1, 4, 3};

// ---------------------------------------------------------------------------
// Probe of the set strobe
// ---------------------------------------------------------------------------
longint unsigned slf_set_cycle = 0;
int unsigned     slf_set_phase = 0;

always @(posedge core_clk) begin
  if (core_rst_n === 1'b1 && slp_log != 0 && dut.pwr_tbase_sleep.set === 1'b1) begin
    slf_set_cycle <= cycle;
    slf_set_phase <= dut.tbase_slot ? 0 : int'((cycle - slp_strobe_cycle) % CORE_PER_SLOT);
  end
end

// ---------------------------------------------------------------------------
// Register samples
// ---------------------------------------------------------------------------
// SLEEP_STATUS and receiver time, each logged with the cycle after its
// access cycle
task automatic slf_sample(output logic [31:0] status);
  logic [31:0]     low;
  logic [31:0]     high;
  longint unsigned status_cycle;
  longint unsigned time_cycle;
  reg_read(SLP_SLEEP_STATUS, status);
  status_cycle = apb_access_cycle + 1;
  reg_read(SLP_RXTIME_LO, low);
  time_cycle = apb_access_cycle + 1;
  reg_read(SLF_RXTIME_HI, high);
  $fdisplay(slp_log, "read %0d %0d %0d %0d", status_cycle, status, time_cycle, {high[15:0], low});
endtask

// The clock is watched in steps of one core period while it may be stopped.
task automatic slf_wait_clock(input bit running, input string what);
  longint unsigned steps;
  steps = 0;
  while (core_clk_running !== running && steps < 64'(SLF_CLOCK_TICKS) * SLF_TICK_CYCLES) begin
    #(2 * CORE_HALF_PS);
    steps++;
  end
  check(core_clk_running === running, what);
endtask

// ---------------------------------------------------------------------------
// Wakes with no channel enabled, the set swept over the slot divider
// ---------------------------------------------------------------------------
task automatic test_top_sleep_fast_wake(input string name);
  logic [31:0]     value;
  logic [31:0]     status;
  logic [31:0]     cal_before;
  logic [31:0]     control;
  int unsigned     cycles_to_set;
  bit              learned;
  longint unsigned started;

  if (!$value$plusargs("work=%s", trk_dir)) trk_dir = {"build/tests/sleep/", name};
  void'($system({"mkdir -p ", trk_dir, " && rm -f ", trk_dir, "/*.log"}));
  slp_log = $fopen({trk_dir, "/sleep.log"}, "w");
  check(slp_log != 0, "sleep.log opened");
  tb_clock_may_stop = 1'b1;

  // Ring, calibration and known time
  ring_setup(RING_MEAS, TRK_RING_BASE, SLF_RING_SIZE);
  trk_ring_size = SLF_RING_SIZE;
  trk_rptr      = 0;
  reg_read(SLP_PWR_CTRL, control);
  control[SLP_CAL_EN] = 1'b1;
  control[15:12]      = 4'(SLF_CAL_K);
  reg_write(SLP_PWR_CTRL, control);
  reg_write(SLP_SLEEP_STATUS, 32'h100);
  reg_read(SLP_SLEEP_STATUS, value);
  check_eq(value, 0, "SLEEP_STATUS after TIME_UNKNOWN is cleared");
  slp_wait_calibration();

  learned       = 1'b0;
  cycles_to_set = 0;
  for (int wake = 0; wake < SLF_WAKES; wake++) begin
    int unsigned     ticks;
    int unsigned     target;
    int unsigned     delay;
    int unsigned     phase_next;
    longint unsigned first_cycle;
    logic [31:0]     count;
    logic [31:0]     elapsed;
    logic [31:0]     resume;
    logic [31:0]     t1_low;
    logic [31:0]     t1_high;
    logic [31:0]     cal_after;
    logic [31:0]     skips;
    logic [31:0]     causes;

    // Request
    ticks = SLF_TICKS_MIN + (3 * wake) % SLF_TICKS_SPAN;
    reg_read(SLP_CAL_VALUE, cal_before);
    reg_read(SLP_PWR_CTRL, control);
    reg_write(SLP_SLEEP_TICKS, ticks);
    $fdisplay(slp_log, "request %0d %0d %0d %0d", wake, ticks, cal_before, control[15:12] + control[18:16]);
    reg_write(SLP_SLEEP_REQ, 32'h1);

    // Entry, and ASLEEP while the AON domain cannot yet have taken the sleep
    started = cycle;
    do slf_sample(status); while (status[3:0] != SLP_STATE_ASLEEP && cycle - started < SLF_WAKE_LIMIT);
    check_eq(status[3:0], SLP_STATE_ASLEEP, $sformatf("wake %0d: SLEEP_STATUS.STATE after entry", wake));
    started = cycle;
    while (cycle - started < SLF_ASLEEP_POLL) slf_sample(status);
    slf_wait_clock(1'b0, $sformatf("wake %0d: core clock stopped", wake));

    // The set comes a fixed number of core edges after the restart, so each
    // cycle of restart delay moves it back by one divider phase. That
    // number is taken from the first wake.
    #(2 * CORE_HALF_PS);
    first_cycle = cycle;
    phase_next  = int'((first_cycle - slp_strobe_cycle) % CORE_PER_SLOT);
    target      = wake == 0 ? 0 : slf_targets[wake-1];
    delay       = learned ? (phase_next + cycles_to_set + CORE_PER_SLOT - target) % CORE_PER_SLOT : 0;
    tb_restart_delay = longint'(delay) * 2 * CORE_HALF_PS;
    $fdisplay(slp_log, "restart %0d %0d %0d %0d", wake, delay, phase_next, target);
    slf_wait_clock(1'b1, $sformatf("wake %0d: core clock restarted", wake));
    tb_restart_delay = 0;

    // WAKE_TIME, PROPAGATE and RESUME, sampled until AWAKE
    started = cycle;
    do slf_sample(status); while (status[3:0] != SLP_STATE_AWAKE && cycle - started < SLF_WAKE_LIMIT);
    check_eq(status[3:0], SLP_STATE_AWAKE, $sformatf("wake %0d: SLEEP_STATUS.STATE after the wake", wake));
    $fdisplay(slp_log, "phase %0d %0d %0d %0d", wake, slf_set_cycle, slf_set_phase, first_cycle);
    if (wake != 0 && learned && slf_set_phase != target) begin
      $display("[%0t] note: wake %0d set in phase %0d, aimed at %0d", $time, wake, slf_set_phase, target);
    end
    cycles_to_set = int'((slf_set_cycle - first_cycle + delay) % CORE_PER_SLOT);
    learned       = 1'b1;

    // Registers of the completed sleep
    reg_read(SLP_SLEEP_COUNT, count);
    reg_read(SLP_SLEEP_ELAPSE, elapsed);
    reg_read(SLP_SLEEP_RESUME, resume);
    reg_read(SLP_WAKE_T1_LO, t1_low);
    reg_read(SLP_WAKE_T1_HI, t1_high);
    reg_read(SLP_CAL_VALUE, cal_after);
    reg_read(SLP_SKIP_COUNT, skips);
    reg_read(SLP_IRQ_STATUS, causes);
    $fdisplay(slp_log, "regs %0d %0d %0d %0d %0d %0d %0d %0d", wake, count, elapsed, resume, {t1_high[15:0], t1_low},
              cal_after, skips, causes[SLP_WAKE_IRQ]);
    check_eq(count, wake + 1, $sformatf("wake %0d: SLEEP_COUNT", wake));
    check(status[9:8] == 2'b00, $sformatf("wake %0d: SLEEP_STATUS 0x%08h, TIME_UNKNOWN and NOMINAL clear", wake,
                                          status));
    check_eq(cal_after, cal_before, $sformatf("wake %0d: CAL_VALUE kept over the sleep", wake));
    check_eq(skips, 0, $sformatf("wake %0d: SKIP_COUNT with no epoch or pulse armed", wake));
    check(causes[SLP_WAKE_IRQ], $sformatf("wake %0d: IRQ_STATUS 0x%08h, WAKE cause", wake, causes));
    reg_write(SLP_IRQ_STATUS, 32'h1 << SLP_WAKE_IRQ);

    // Awake for a while, so that the requests also move against the ticks
    started = cycle;
    while (cycle - started < 600 + 900 * (wake % 4)) slf_sample(status);
    trk_ring_poll();
  end

  // End of the run
  trk_ring_poll();
  foreach (trk_records[i]) begin
    $fdisplay(slp_log, "record %0d %0d %0d %0d %0d %0d %0d %0d", trk_records[i][0], trk_records[i][1],
              trk_records[i][2], trk_records[i][3], trk_records[i][4], trk_records[i][5], trk_records[i][6],
              trk_records[i][7]);
  end
  reg_read(TRK_MRING_DROPS, value);
  check_eq(value, 0, "MRING_DROPS");
  reg_read(SLF_TMARK_LOST, value);
  check_eq(value, 0, "TMARK_LOST with no timemark");
  check_eq(slp_strobe_errors, 0, "slot strobes not five cycles apart");
  $fclose(slp_log);
  slp_log = 0;
  begin
    int result;
    result = $system({"python3 dv/tb/top/sleep_fast_case.py check --dir ", trk_dir});
    check(result == 0, $sformatf("comparison with the model failed with status %0d", result));
  end
endtask

task automatic run_sleep_fast_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "top_sleep_fast_wake": test_top_sleep_fast_wake(name);
    default: known = 1'b0;
  endcase
endtask
