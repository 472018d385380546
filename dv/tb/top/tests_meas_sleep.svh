// =============================================================================
// tests_meas_sleep.svh : top-level tests, measurement epochs across sleep
// =============================================================================

// ---------------------------------------------------------------------------
// Registers and settings
// ---------------------------------------------------------------------------
localparam logic [11:0] MSL_MEAS_CTRL       = 12'h088;
localparam logic [11:0] MSL_MEAS_COUNT      = 12'h08C;

localparam int unsigned MSL_STATE_TRK_STOP  = 2;
localparam int unsigned MSL_STATE_NOTE      = 5;
localparam int unsigned MSL_STATE_ASLEEP    = 6;
localparam int unsigned MSL_STATE_WAKE_TIME = 7;
localparam int unsigned MSL_STATE_PROPAGATE = 8;
localparam int unsigned MSL_STATE_RESUME    = 9;
localparam int unsigned MSL_STATE_LIMIT     = 300_000;

// Cycles from the strobe of the latch block's last slot to the request: just
// after the mask strobe, and with the second channel of each engine running
localparam int unsigned     MSL_FIRST_CHANNEL  = 12;
localparam int unsigned     MSL_LAST_CHANNEL   = 100;
localparam int unsigned     MSL_BOUNDARY_AHEAD = 8;
localparam longint unsigned MSL_SERVICE_SLOTS  = 400;
localparam longint unsigned MSL_LEAD_SLOTS     = 1000;
localparam longint unsigned MSL_AWAY_SLOTS     = 2600;
localparam int unsigned     MSL_TICK_CYCLES    = 2497;

// ---------------------------------------------------------------------------
// Probes
// ---------------------------------------------------------------------------
// Each MEAS_CTRL access is logged with the receiver time of the cycle after
// its access cycle, from which the first epoch is counted, and its refusal.
bit              msl_write_q = 1'b0;
logic [31:0]     msl_value_q = '0;
longint unsigned msl_set_cycle = 0;

always @(posedge core_clk) begin
  if (dut.pwr_tbase_sleep.set === 1'b1) msl_set_cycle <= cycle;
  if (core_rst_n === 1'b1 && slp_log != 0) begin
    if (msl_write_q) $fdisplay(slp_log, "measw %0d %0d %0d %0d", cycle, longint'(dut.tbase_rxtime), msl_value_q, pslverr);
    if (dut.pwr_tbase_sleep.resume) $fdisplay(slp_log, "resume %0d %0d", cycle, longint'(dut.pwr_tbase_sleep.resume_block));
  end
  msl_write_q <= apb_access_now() && pwrite === 1'b1 && paddr[11:2] == MSL_MEAS_CTRL[11:2];
  msl_value_q <= pwdata;
end

// ---------------------------------------------------------------------------
// Steps
// ---------------------------------------------------------------------------
function automatic longint unsigned msl_period();
  return 16368 * trk_settings["period_ms"];
endfunction

function automatic logic [31:0] msl_meas_word(input bit enable);
  return {16'(trk_settings["period_ms"]), 15'h0, enable};
endfunction

// First slot at least away slots ahead that lies phase slots past an epoch
function automatic longint unsigned msl_phase_after(input longint unsigned away, input longint unsigned phase);
  longint unsigned base;
  base = trk_time() + away + msl_period() - phase;
  return (base + msl_period() - 1) / msl_period() * msl_period() - msl_period() + phase;
endfunction

function automatic longint unsigned msl_epoch_after(input longint unsigned away);
  return msl_phase_after(away, 0);
endfunction

function automatic longint unsigned msl_last_slot(input longint unsigned epoch);
  return (epoch / TRK_BLOCK_SLOTS) * TRK_BLOCK_SLOTS + TRK_BLOCK_SLOTS - 1;
endfunction

task automatic msl_meas(input bit enable, input bit refusal);
  bit error;
  apb_write(MSL_MEAS_CTRL, msl_meas_word(enable), error);
  check(error == refusal, $sformatf("MEAS_CTRL MEAS_EN = %0d %s", enable, refusal ? "not refused" : "refused"));
endtask

task automatic msl_request();
  bit error;
  apb_write(SLP_SLEEP_REQ, 32'h1, error);
  check(!error, "SLEEP_REQ refused");
endtask

// Service up to a little before slot, then wait for its strobe.
task automatic msl_reach(input longint unsigned slot);
  if (slot > MSL_SERVICE_SLOTS) slp_service(slot - MSL_SERVICE_SLOTS);
  check(trk_time() < slot, $sformatf("slot %0d passed before its step", slot));
  trk_wait_slot(slot);
endtask

task automatic msl_state(output int unsigned state);
  logic [31:0] value;
  slp_await_clock();
  reg_read(SLP_SLEEP_STATUS, value);
  state = value[3:0];
endtask

// Poll SLEEP_STATUS until it shows a state from first on, or AWAKE again.
task automatic msl_wait_state(input int unsigned first, input int unsigned last, output int unsigned state);
  longint unsigned started;
  started = cycle;
  do msl_state(state); while (state != 0 && state < first && cycle - started < MSL_STATE_LIMIT);
  check(state >= first && state <= last, $sformatf("SLEEP_STATUS.STATE %0d seen, %0d to %0d wanted", state, first,
                                                   last));
endtask

task automatic msl_wait_awake();
  int unsigned state;
  longint unsigned started;
  started = cycle;
  do msl_state(state); while (state != 0 && cycle - started < MSL_STATE_LIMIT);
  check(state == 0, "AWAKE after the wake");
endtask

// ---------------------------------------------------------------------------
// Start and end
// ---------------------------------------------------------------------------
// MEAS_EN is set by slp_start at meas_write of the case.
task automatic msl_begin(input string name);
  slp_prepare(name);
  slp_start(1'b1);
  slp_wait_calibration();
endtask

// The last epoch is cleared well ahead of its latch block, so MEAS_COUNT
// and the ring hold every epoch once the records are in.
task automatic msl_end();
  logic [31:0] count;
  msl_reach(msl_phase_after(MSL_AWAY_SLOTS, msl_period() / 2));
  msl_meas(1'b0, 1'b0);
  check(trk_time() + 16368 <= trk_settings["end_slot"], "steps end at least 1 ms before the end of the case");
  slp_service(trk_settings["end_slot"]);
  reg_read(MSL_MEAS_COUNT, count);
  $fdisplay(slp_log, "meascount %0d", count);
  slp_finish("dv/tb/top/meas_sleep_case.py");
endtask

// ---------------------------------------------------------------------------
// Sleep requested while the engines process a latch block
// ---------------------------------------------------------------------------
// The latch block comes before the stop block, so its epoch is completed
// in entry. A request just before the block boundary may or may not stop
// at the latch block, and the records show which.
task automatic test_top_sleep_meas_latch();
  int unsigned offsets[3] = '{MSL_FIRST_CHANNEL, MSL_LAST_CHANNEL, 0};
  int unsigned ticks[3]   = '{30, 8, 30};
  msl_begin("top_sleep_meas_latch");
  foreach (offsets[i]) begin
    longint unsigned epoch;
    epoch = msl_epoch_after(MSL_AWAY_SLOTS);
    reg_write(SLP_SLEEP_TICKS, ticks[i]);
    if (offsets[i] == 0) begin
      msl_reach(msl_last_slot(epoch) - MSL_BOUNDARY_AHEAD);
    end else begin
      msl_reach(msl_last_slot(epoch));
      core_cycles(offsets[i]);
    end
    msl_request();
    slp_wait_wake(slp_wakes_seen + 1);
  end
  msl_end();
endtask

// ---------------------------------------------------------------------------
// MEAS_EN cleared next to a request while the latch block is processed
// ---------------------------------------------------------------------------
// The clear comes before any channel of the second place can report, so
// the epoch is cancelled and nothing is left to move at wake.
task automatic test_top_sleep_meas_clear_latch(input string name, input bit clear_first);
  longint unsigned epoch;
  msl_begin(name);
  epoch = msl_epoch_after(MSL_AWAY_SLOTS);
  reg_write(SLP_SLEEP_TICKS, 30);
  msl_reach(msl_last_slot(epoch));
  core_cycles(MSL_FIRST_CHANNEL);
  if (clear_first) begin
    msl_meas(1'b0, 1'b0);
    msl_request();
  end else begin
    msl_request();
    msl_meas(1'b0, 1'b0);
  end
  slp_wait_wake(slp_wakes_seen + 1);
  msl_meas(1'b1, 1'b0);
  msl_end();
endtask

// ---------------------------------------------------------------------------
// Epoch in the sleep, MEAS_EN cleared asleep, before the set or after it
// ---------------------------------------------------------------------------
// Asleep means the first ticks of ASLEEP, while the clock still runs. A
// clear after the set finds the epoch already moved and counted.
task automatic test_top_sleep_meas_clear_asleep();
  int unsigned clear_in[3] = '{MSL_STATE_ASLEEP, MSL_STATE_WAKE_TIME, MSL_STATE_PROPAGATE};
  msl_begin("top_sleep_meas_clear_asleep");
  foreach (clear_in[i]) begin
    int unsigned state;
    reg_write(SLP_SLEEP_TICKS, 30);
    msl_reach(msl_epoch_after(MSL_AWAY_SLOTS) - MSL_LEAD_SLOTS);
    msl_request();
    msl_wait_state(clear_in[i], clear_in[i], state);
    msl_meas(1'b0, 1'b0);
    if (i == 0) begin
      msl_wait_awake();
    end else begin
      msl_wait_state(MSL_STATE_RESUME, MSL_STATE_RESUME, state);
    end
    msl_meas(1'b1, 1'b0);
    slp_wait_wake(slp_wakes_seen + 1);
  end
  msl_end();
endtask

// ---------------------------------------------------------------------------
// Epoch moved past the resume block, MEAS_EN cleared right after the wake
// ---------------------------------------------------------------------------
// Whether the moved epoch is complete by then depends on where it falls
// after block R, and the clear is judged against its latch block.
task automatic test_top_sleep_meas_clear_wake();
  int unsigned ticks[2] = '{30, 45};
  msl_begin("top_sleep_meas_clear_wake");
  foreach (ticks[i]) begin
    int unsigned state;
    reg_write(SLP_SLEEP_TICKS, ticks[i]);
    msl_reach(msl_epoch_after(MSL_AWAY_SLOTS) - MSL_LEAD_SLOTS);
    msl_request();
    msl_wait_state(MSL_STATE_RESUME, MSL_STATE_RESUME, state);
    msl_wait_awake();
    msl_meas(1'b0, 1'b0);
    slp_wait_wake(slp_wakes_seen + 1);
    msl_meas(1'b1, 1'b0);
  end
  msl_end();
endtask

// ---------------------------------------------------------------------------
// MEAS_EN set just before the request and in entry
// ---------------------------------------------------------------------------
// Both first epochs fall at or after the stop block, so they are moved at
// the set. A second set while MEAS_EN is 1 is refused in entry as well.
task automatic test_top_sleep_meas_set_entry();
  int unsigned state;
  msl_begin("top_sleep_meas_set_entry");

  // Clear and request back to back, then set in entry
  reg_write(SLP_SLEEP_TICKS, 30);
  msl_reach(msl_epoch_after(MSL_AWAY_SLOTS) - MSL_LEAD_SLOTS);
  msl_meas(1'b0, 1'b0);
  msl_request();
  msl_wait_state(MSL_STATE_TRK_STOP, MSL_STATE_NOTE, state);
  msl_meas(1'b1, 1'b0);
  msl_meas(1'b1, 1'b1);
  slp_wait_wake(slp_wakes_seen + 1);

  // Set and request back to back
  msl_reach(msl_phase_after(MSL_AWAY_SLOTS, msl_period() / 2));
  msl_meas(1'b0, 1'b0);
  reg_write(SLP_SLEEP_TICKS, 20);
  slp_service(trk_time() + MSL_LEAD_SLOTS);
  msl_meas(1'b1, 1'b0);
  msl_request();
  slp_wait_wake(slp_wakes_seen + 1);
  msl_end();
endtask

// ---------------------------------------------------------------------------
// MEAS_EN set asleep and before the set at wake
// ---------------------------------------------------------------------------
// The first epoch is still before the resume block, so it is moved at the
// set by the rule of an epoch not taken.
task automatic test_top_sleep_meas_set_asleep();
  int unsigned set_in[2] = '{MSL_STATE_ASLEEP, MSL_STATE_WAKE_TIME};
  msl_begin("top_sleep_meas_set_asleep");
  foreach (set_in[i]) begin
    int unsigned state;
    reg_write(SLP_SLEEP_TICKS, 30);
    msl_reach(msl_phase_after(MSL_AWAY_SLOTS, msl_period() / 2));
    msl_meas(1'b0, 1'b0);
    slp_service(trk_time() + MSL_LEAD_SLOTS);
    msl_request();
    msl_wait_state(set_in[i], set_in[i], state);
    msl_meas(1'b1, 1'b0);
    slp_wait_wake(slp_wakes_seen + 1);
  end
  msl_end();
endtask

// ---------------------------------------------------------------------------
// MEAS_CTRL written a few cycles from the set
// ---------------------------------------------------------------------------
// The set comes at the tick step after the first one of WAKE_TIME, one
// aon_clk period of 2,497 or 2,498 cycles later, so a write is aimed offset
// cycles from that. It must land on the side of the set that the offset
// names, and the log shows by how much.
task automatic msl_near_set(input bit enable, input int offset);
  int unsigned     state;
  logic [31:0]     first;
  logic [31:0]     ticks;
  longint unsigned step;
  longint unsigned access;
  msl_wait_state(MSL_STATE_WAKE_TIME, MSL_STATE_WAKE_TIME, state);
  reg_read(SLP_TICK_COUNT, first);
  do reg_read(SLP_TICK_COUNT, ticks); while (ticks == first);
  step = apb_access_cycle;
  core_cycles(int'(longint'(step) + MSL_TICK_CYCLES + offset - 1 - longint'(cycle)));
  msl_meas(enable, 1'b0);
  access = apb_access_cycle;
  msl_wait_state(MSL_STATE_PROPAGATE, MSL_STATE_RESUME, state);
  check(offset < 0 ? access < msl_set_cycle : access > msl_set_cycle,
        $sformatf("MEAS_CTRL access cycle %0d aimed %0d cycles from the set in cycle %0d", access, offset,
                  msl_set_cycle));
endtask

// The first epoch of a set before the set strobe is moved by the rule of an
// epoch not taken, and a clear before it leaves nothing to move.
task automatic test_top_sleep_meas_near_set();
  msl_begin("top_sleep_meas_near_set");

  // Set 12 cycles ahead
  reg_write(SLP_SLEEP_TICKS, 30);
  msl_reach(msl_phase_after(MSL_AWAY_SLOTS, msl_period() / 2));
  msl_meas(1'b0, 1'b0);
  slp_service(trk_time() + MSL_LEAD_SLOTS);
  msl_request();
  msl_near_set(1'b1, -12);
  slp_wait_wake(slp_wakes_seen + 1);

  // Clear 12 cycles ahead
  msl_reach(msl_epoch_after(MSL_AWAY_SLOTS) - MSL_LEAD_SLOTS);
  msl_request();
  msl_near_set(1'b0, -12);
  slp_wait_wake(slp_wakes_seen + 1);

  // Set 3 cycles ahead
  msl_reach(msl_phase_after(MSL_AWAY_SLOTS, msl_period() / 2));
  msl_request();
  msl_near_set(1'b1, -3);
  slp_wait_wake(slp_wakes_seen + 1);
  msl_end();
endtask

// A clear after the set finds the epoch already moved, so each wake counts
// the epochs skipped. The last clear comes late in PROPAGATE.
task automatic test_top_sleep_meas_after_set();
  int offsets[3] = '{20, 150, 400};
  msl_begin("top_sleep_meas_after_set");
  reg_write(SLP_SLEEP_TICKS, 30);
  foreach (offsets[i]) begin
    msl_reach(msl_epoch_after(MSL_AWAY_SLOTS) - MSL_LEAD_SLOTS);
    msl_request();
    msl_near_set(1'b0, offsets[i]);
    slp_wait_wake(slp_wakes_seen + 1);
    msl_meas(1'b1, 1'b0);
  end
  msl_end();
endtask

task automatic run_meas_sleep_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "top_sleep_meas_latch":         test_top_sleep_meas_latch();
    "top_sleep_meas_clear_entry":   test_top_sleep_meas_clear_latch(name, 1'b0);
    "top_sleep_meas_clear_request": test_top_sleep_meas_clear_latch(name, 1'b1);
    "top_sleep_meas_clear_asleep":  test_top_sleep_meas_clear_asleep();
    "top_sleep_meas_clear_wake":    test_top_sleep_meas_clear_wake();
    "top_sleep_meas_set_entry":     test_top_sleep_meas_set_entry();
    "top_sleep_meas_set_asleep":    test_top_sleep_meas_set_asleep();
    "top_sleep_meas_near_set":      test_top_sleep_meas_near_set();
    "top_sleep_meas_after_set":     test_top_sleep_meas_after_set();
    default: known = 1'b0;
  endcase
endtask
