// =============================================================================
// tests_snap_abort.svh : top-level tests, snapshot capture abort
// =============================================================================

// ---------------------------------------------------------------------------
// Registers and fields
// ---------------------------------------------------------------------------
localparam logic [11:0] CAB_PWR_STATUS        = 12'h0C4;
localparam logic [11:0] CAB_SLEEP_REQ         = 12'h0E4;
localparam logic [11:0] CAB_SLEEP_TICKS       = 12'h0E8;
localparam logic [11:0] CAB_SLEEP_STATUS      = 12'h0F0;
localparam logic [11:0] CAB_SLEEP_COUNT       = 12'h0F4;
localparam logic [11:0] CAB_SNAP_TIME_LO      = 12'h12C;
localparam logic [11:0] CAB_SNAP_TIME_HI      = 12'h130;

localparam logic [31:0] CAB_ABORT_FLUSH       = 32'h2;
localparam logic [31:0] CAB_ABORT_CAPTURE     = 32'h4;
localparam logic [31:0] CAB_SNAP_NOW          = 32'h1;
localparam logic [31:0] CAB_SNAP_AT_TIME      = 32'h3;
localparam logic [31:0] CAB_SNAP_RETAIN       = 32'h4;

localparam int unsigned CAB_SLOTS_PER_SAMPLE  = 8;
localparam int unsigned CAB_CYCLES_PER_SAMPLE = 40;
localparam int unsigned CAB_SLOTS_PER_MS      = 16368;
localparam int unsigned CAB_ACQ_STOP          = 1;
localparam int unsigned CAB_SLEEP_TICKS_SHORT = 40;
localparam int unsigned CAB_POWER_LIMIT       = 1000;

// ---------------------------------------------------------------------------
// SNAP power request, counted from a mark
// ---------------------------------------------------------------------------
int unsigned     cab_snap_rises = 0;
longint unsigned cab_snap_fall_cycle = 0;
longint unsigned cab_snap_ack_cycle = 0;
logic            cab_snap_req_q = 1'b0;
logic            cab_snap_ack_q = 1'b0;
bit              cab_fall_before_ack = 1'b0;

always @(posedge core_clk) begin
  if (core_rst_n === 1'b1) begin
    if (snap_pwr_req && !cab_snap_req_q) cab_snap_rises++;
    if (!snap_pwr_req && cab_snap_req_q) begin
      cab_snap_fall_cycle = cycle;
      if (!cab_snap_ack_q) cab_fall_before_ack = 1'b1;
    end
    if (snap_pwr_ack && !cab_snap_ack_q) cab_snap_ack_cycle = cycle;
  end
  cab_snap_req_q = snap_pwr_req;
  cab_snap_ack_q = snap_pwr_ack;
end

function automatic void cab_power_mark();
  cab_snap_rises      = 0;
  cab_fall_before_ack = 1'b0;
endfunction

// ---------------------------------------------------------------------------
// First sample of a capture at the sample path output
// ---------------------------------------------------------------------------
// The cycle of each watched index is noted as the sample leaves the sample
// path. The snapshot unit stores it later, by a delay that the
// specification does not give.
longint unsigned cab_watch_index = '1;
longint unsigned cab_watch_cycle = 0;
longint unsigned cab_first_index = '1;
longint unsigned cab_first_cycle = 0;

always @(posedge core_clk) begin
  if (dut.fe_snap_sample.valid) begin
    if (longint'(dut.fe_snap_index) == cab_watch_index) cab_watch_cycle = cycle;
    if (longint'(dut.fe_snap_index) == cab_first_index) cab_first_cycle = cycle;
  end
end

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------
task automatic cab_cycle_start();
  @(posedge core_clk);
  #1;
endtask

task automatic cab_set_time(input longint unsigned capture_time);
  reg_write(CAB_SNAP_TIME_LO, capture_time[31:0]);
  reg_write(CAB_SNAP_TIME_HI, {16'h0, capture_time[47:32]});
endtask

task automatic cab_snapshot(output logic [31:0] status, output longint unsigned t0);
  logic [31:0] low, high;
  reg_read(ACQ_STATUS, status);
  reg_read(ACQ_SNAP_T0_LO, low);
  reg_read(ACQ_SNAP_T0_HI, high);
  t0 = {high[15:0], low};
  check_eq(high[31:24], status[15:8], "SNAP_T0_HI.SNAP_ID against ACQ_STATUS.SNAP_ID");
endtask

// ACQ_STATUS in the first access after the abort, then SNAP_T0
task automatic cab_expect_after(input string what, input int unsigned id, input longint unsigned t0);
  logic [31:0]     status;
  longint unsigned t0_seen;
  cab_snapshot(status, t0_seen);
  check_eq(status[15:8], id, {what, ": ACQ_STATUS.SNAP_ID"});
  check_eq(status[6], 0, {what, ": ACQ_STATUS.SNAP_VALID"});
  check_eq(status[5], 0, {what, ": ACQ_STATUS.CAPTURING"});
  check_eq(t0_seen, t0, {what, ": SNAP_T0"});
endtask

function automatic int cab_capture_events(input int unsigned number);
  int total;
  total = 0;
  foreach (acq_records[i]) begin
    if (acq_records[i][0][7:0] == 8'h06 && acq_records[i][1][7:0] == 8'h02 && acq_records[i][4][7:0] == number)
      total++;
  end
  return total;
endfunction

function automatic int cab_event_count();
  int total;
  total = 0;
  foreach (acq_records[i]) if (acq_records[i][0][7:0] == 8'h06 && acq_records[i][1][7:0] == 8'h02) total++;
  return total;
endfunction

// A rejected record holds only its status, tag and snapshot number.
task automatic cab_check_bare(input int unsigned tag, input int unsigned status, input int unsigned snapshot,
                              input string what);
  int found;
  found = acq_find_record(tag);
  check(found >= 0, $sformatf("%s: exactly one ACQ record for tag 0x%02h (%0d)", what, tag, found));
  if (found < 0) return;
  check_eq(acq_records[found][0][23:0], {8'(tag), 3'(status), 13'h0005}, {what, ": word 0"});
  check_eq(acq_records[found][1], 0, {what, ": word 1"});
  check_eq(acq_records[found][2], snapshot, {what, ": word 2 (snapshot, no cycles)"});
  for (int word = 3; word < 8; word++) check_eq(acq_records[found][word], 0, $sformatf("%s: E%0d", what, word - 2));
endtask

task automatic cab_wait_valid(input longint unsigned limit, output logic [31:0] status);
  longint unsigned start;
  start = cycle;
  do begin
    core_cycles(50);
    reg_read(ACQ_STATUS, status);
  end while (!status[6] && cycle - start < limit);
  check(status[6], $sformatf("SNAP_VALID within %0d cycles", limit));
endtask

task automatic cab_wait_snap_off(input string what);
  longint unsigned start;
  start = cycle;
  while ((snap_pwr_req !== 1'b0 || snap_pwr_ack !== 1'b0) && cycle - start < CAB_POWER_LIMIT) core_cycles(1);
  check(snap_pwr_req === 1'b0, $sformatf("%s: snap_pwr_req falls within %0d cycles", what, CAB_POWER_LIMIT));
endtask

task automatic cab_wait_snap_on();
  longint unsigned start;
  start = cycle;
  while (snap_pwr_ack !== 1'b1 && cycle - start < CAB_POWER_LIMIT) core_cycles(1);
  check(snap_pwr_ack === 1'b1, "SNAP power acknowledged before the abort");
endtask

task automatic cab_wait_time(input longint unsigned slot);
  longint unsigned now;
  acq_read_time(now);
  while (now < slot) begin
    core_cycles(ACQ_POLL_CYCLES);
    acq_read_time(now);
  end
endtask

task automatic cab_finish();
  core_cycles(ACQ_POLL_CYCLES);
  acq_collect();
  sample_check_power_monitor();
endtask

// ---------------------------------------------------------------------------
// Abort of a waiting timed capture
// ---------------------------------------------------------------------------
// Snapshots 1 to 3 are requested with AT_TIME and dropped: with SNAP power
// on, with its power-up still under way, and with RETAIN. A job of FRESH = 0
// pushed after that names snapshot 3 and is rejected.
task automatic test_top_snap_abort_wait();
  logic [31:0]     status;
  logic [31:0]     power;
  longint unsigned now;
  longint unsigned capture_time;
  longint unsigned last_time;
  int              attempts;
  bit              under_way;

  acq_prepare("top_snap_abort_wait");
  check(acq_jobs.size() >= 1, "a job in the case");
  acq_start_front_end();
  sample_power_on = 1'b1;

  // Nothing to abort
  reg_write(ACQ_ABORT, CAB_ABORT_CAPTURE);
  cab_expect_after("abort with no capture", 0, 0);

  // Snapshot 1, with SNAP power on
  acq_read_time(now);
  capture_time = (now + 4 * CAB_SLOTS_PER_MS) & ~longint'(7);
  last_time    = capture_time;
  cab_set_time(capture_time);
  cab_power_mark();
  reg_write(ACQ_SNAP_CTRL, CAB_SNAP_AT_TIME);
  cab_wait_snap_on();
  reg_read(ACQ_STATUS, status);
  check_eq(status[6], 0, "SNAP_VALID while snapshot 1 waits");
  reg_write(ACQ_ABORT, CAB_ABORT_CAPTURE);
  cab_expect_after("waiting snapshot 1 dropped", 0, 0);
  cab_wait_snap_off("snapshot 1 dropped");
  check_eq(cab_snap_rises, 1, "SNAP power requested once for snapshot 1");

  // Snapshot 2, dropped while its power-up is under way. A fast acknowledge
  // gives the case of snapshot 1 again, so the request is repeated.
  snap_pwr.delay_max = 400;
  attempts  = 0;
  under_way = 1'b0;
  while (!under_way && attempts < 4) begin
    cab_power_mark();
    reg_write(ACQ_SNAP_CTRL, CAB_SNAP_AT_TIME);
    for (int wait_cycles = 0; wait_cycles < 100 && snap_pwr_req !== 1'b1; wait_cycles++) core_cycles(1);
    reg_write(ACQ_ABORT, CAB_ABORT_CAPTURE);
    under_way = snap_pwr_req === 1'b1 && snap_pwr_ack === 1'b0;
    attempts++;
    cab_expect_after($sformatf("waiting snapshot %0d dropped at power-up", attempts + 1), 0, 0);
    cab_wait_snap_off("snapshot dropped at power-up");
    check(!cab_fall_before_ack, "snap_pwr_req held until the power-up is acknowledged");
    if (under_way) begin
      check_eq(cab_snap_rises, 1, "SNAP power requested once for the dropped snapshot");
      check(cab_snap_fall_cycle >= cab_snap_ack_cycle, "snap_pwr_req falls after the acknowledge");
    end
  end
  check(under_way, "an abort while the SNAP power-up is under way");
  snap_pwr.delay_max = 20;

  // Snapshot attempts + 2, with RETAIN the request stays
  reg_write(ACQ_SNAP_CTRL, CAB_SNAP_AT_TIME | CAB_SNAP_RETAIN);
  cab_wait_snap_on();
  reg_write(ACQ_ABORT, CAB_ABORT_CAPTURE);
  cab_expect_after("waiting snapshot with RETAIN dropped", 0, 0);
  core_cycles(CAB_POWER_LIMIT);
  reg_read(CAB_PWR_STATUS, power);
  check_eq(power[4:3], 2'b11, "SNAP power kept with RETAIN after the abort");
  reg_write(ACQ_SNAP_CTRL, 32'h0);
  cab_wait_snap_off("RETAIN cleared");

  // A job of FRESH = 0 names the last dropped snapshot and is rejected.
  acq_push_ok(0);
  acq_wait_records(1, 200_000);
  cab_check_bare(acq_job_tag(0), ACQ_STATUS_REJECTED, attempts + 2, "job on the dropped snapshot");

  // Past the capture time nothing has started.
  cab_wait_time(last_time + 2 * CAB_SLOTS_PER_MS);
  cab_expect_after("past SNAP_TIME", 0, 0);
  cab_finish();
  check_eq(cab_event_count(), 0, "EVENT CAPTURE records");
  check_eq(acq_count(8'h05), 1, "ACQ records");
endtask

// ---------------------------------------------------------------------------
// Abort of a running capture with jobs on it
// ---------------------------------------------------------------------------
// J0 runs on snapshot 1, J1 waits on it, J2 asks for a fresh capture and J3
// names the snapshot of J2. The abort stops snapshot 1 four milliseconds in.
task automatic test_top_snap_abort_running();
  longint unsigned write_cycle;
  longint unsigned t0_first;
  longint unsigned t0_second;
  longint unsigned abort_time;
  int unsigned     first;
  int unsigned     level;
  bit              busy;
  int unsigned     snapshots[$];
  longint unsigned times[$];
  bit              aborted[$];
  logic [31:0]     status;
  int              order[$];
  int              found;

  acq_prepare("top_snap_abort_running");
  check_eq(acq_jobs.size(), 4, "jobs in the case");
  acq_start_front_end();
  sample_power_on = 1'b1;
  acq_capture(CAB_SNAP_NOW, write_cycle, first, t0_first);
  check_eq(first, 1, "first snapshot after reset is number 1");
  for (int index = 0; index < 4; index++) acq_push_ok(index);
  for (int poll = 0; poll < 100; poll++) begin
    acq_queue_status(level, busy);
    if (busy) break;
    core_cycles(20);
  end
  check(busy && level == 3, $sformatf("J0 runs and three jobs wait (busy %0d, level %0d)", busy, level));

  // Stop snapshot 1 with J0 searching it
  cab_wait_time(t0_first + 4 * CAB_SLOTS_PER_MS);
  reg_read(ACQ_STATUS, status);
  check(status[4] && status[5] && status[6], $sformatf("ACQ_STATUS 0x%08h busy and capturing at the abort", status));
  acq_read_time(abort_time);
  reg_write(ACQ_ABORT, CAB_ABORT_CAPTURE);
  cab_expect_after("running snapshot 1 stopped", first, t0_first);

  // J2 makes the next capture, which takes number 2.
  acq_wait_records(4, 3_000_000);
  core_cycles(ACQ_POLL_CYCLES);
  acq_collect();
  acq_probe_on = 1'b0;
  acq_check_capture_event(first, t0_first);
  t0_second = 0;
  foreach (acq_records[i]) begin
    if (acq_records[i][0][7:0] == 8'h06 && acq_records[i][1][7:0] == 8'h02 && acq_records[i][4][7:0] == first + 1)
      t0_second = {acq_records[i][3][15:0], acq_records[i][2]};
  end
  check(t0_second > abort_time, $sformatf("snapshot 2 at %0d starts after the abort at %0d", t0_second, abort_time));
  acq_check_capture_event(first + 1, t0_second);
  check_eq(cab_event_count(), 2, "EVENT CAPTURE records");

  // J0 aborted, J1 rejected, J2 and J3 searched
  found = acq_find_record(acq_job_tag(0));
  check(found >= 0, "J0: exactly one ACQ record");
  if (found >= 0) begin
    check_eq(acq_records[found][0][15:13], ACQ_STATUS_ABORTED, "J0 status");
    check_eq(acq_records[found][1][31:19], 0, "J0 FACTOR, STEP and SEGMENTS");
    check_eq(acq_records[found][2][7:0], first, "J0 snapshot");
  end
  cab_check_bare(acq_job_tag(1), ACQ_STATUS_REJECTED, first, "J1 on the stopped snapshot");
  foreach (acq_records[i]) if (acq_records[i][0][7:0] == 8'h05) order.push_back(acq_records[i][0][23:16]);
  check_eq(order.size(), 4, "ACQ records");
  foreach (order[i]) if (i < 4) check_eq(order[i], acq_job_tag(i), "ACQ records in push order");

  acq_obs_jobs = '{2, 3};
  acq_obs_snap = '{first + 1, first + 1};
  aborted      = '{1'b0, 1'b0};
  snapshots    = '{first + 1};
  times        = '{t0_second};
  acq_expect(snapshots, times, aborted);
  acq_compare(aborted);
  cab_finish();
endtask

// ---------------------------------------------------------------------------
// Capture abort and flush in one write
// ---------------------------------------------------------------------------
// The jobs of the running case are queued as before, and one ACQ_ABORT write
// with CAPTURE and FLUSH stops snapshot 1. The queued jobs are flushed
// rather than rejected, so their records come after the action cycle and a
// capture in the next access is refused. Without ABORT the flushed jobs do
// not wait for the running job, so only their own order is checked.
// Snapshot 2 is given again.
task automatic test_top_snap_abort_flush();
  longint unsigned write_cycle;
  longint unsigned t0_first;
  longint unsigned t0_second;
  int unsigned     first;
  int unsigned     second;
  int unsigned     level;
  bit              busy;
  bit              refused;
  int              order[$];
  int              found;

  acq_prepare("top_snap_abort_flush");
  check_eq(acq_jobs.size(), 4, "jobs in the case");
  acq_start_front_end();
  sample_power_on = 1'b1;
  acq_capture(CAB_SNAP_NOW, write_cycle, first, t0_first);
  for (int index = 0; index < 4; index++) acq_push_ok(index);
  for (int poll = 0; poll < 100; poll++) begin
    acq_queue_status(level, busy);
    if (busy) break;
    core_cycles(20);
  end
  check(busy && level == 3, $sformatf("J0 runs and three jobs wait (busy %0d, level %0d)", busy, level));

  cab_wait_time(t0_first + 2 * CAB_SLOTS_PER_MS);
  reg_write(ACQ_ABORT, CAB_ABORT_CAPTURE | CAB_ABORT_FLUSH);
  apb_write(ACQ_SNAP_CTRL, CAB_SNAP_NOW, refused);
  check(refused, "capture in the first access after an abort that found jobs queued");
  acq_wait_records(4, 200_000);
  core_cycles(ACQ_POLL_CYCLES);
  acq_queue_status(level, busy);
  check(level == 0 && !busy, $sformatf("queue empty after the flush (busy %0d, level %0d)", busy, level));
  cab_expect_after("running snapshot 1 stopped with a flush", first, t0_first);

  // Every job ends aborted, the queued ones in the flushed form.
  found = acq_find_record(acq_job_tag(0));
  check(found >= 0, "J0: exactly one ACQ record");
  if (found >= 0) begin
    check_eq(acq_records[found][0][15:13], ACQ_STATUS_ABORTED, "J0 status");
    check_eq(acq_records[found][1][31:19], 0, "J0 FACTOR, STEP and SEGMENTS");
    check_eq(acq_records[found][2][7:0], first, "J0 snapshot");
  end
  cab_check_bare(acq_job_tag(1), ACQ_STATUS_ABORTED, first, "J1 flushed");
  cab_check_bare(acq_job_tag(2), ACQ_STATUS_ABORTED, first + 1, "J2 flushed before its capture");
  cab_check_bare(acq_job_tag(3), ACQ_STATUS_ABORTED, first + 1, "J3 flushed");
  foreach (acq_records[i]) begin
    if (acq_records[i][0][7:0] == 8'h05 && acq_records[i][0][23:16] != acq_job_tag(0))
      order.push_back(acq_records[i][0][23:16]);
  end
  check_eq(order.size(), 3, "ACQ records of the flushed jobs");
  foreach (order[i]) if (i < 3) check_eq(order[i], acq_job_tag(i + 1), "flushed records in push order");
  check_eq(acq_count(8'h05), 4, "ACQ records");

  // The flushed request of J2 is withdrawn, so its number is given again.
  acq_capture(CAB_SNAP_NOW, write_cycle, second, t0_second);
  check_eq(second, first + 1, "capture after the flush");
  cab_finish();
  acq_check_capture_event(first, t0_first);
  acq_check_capture_event(second, t0_second);
  check_eq(cab_event_count(), 2, "EVENT CAPTURE records");
endtask

// ---------------------------------------------------------------------------
// Abort against the first sample of a capture
// ---------------------------------------------------------------------------
// The action cycle is swept across the cycle in which sample 0 leaves the
// sample path. The abort wins over a start in the action cycle, and the
// store lags the sample path by a delay the specification leaves open, so
// each point may drop the waiting capture or stop the running one. The
// outcome must change once, from dropped to stopped, within the sweep.
task automatic test_top_snap_abort_start();
  int              offsets[$] = '{-4, -3, -2, -1, 0, 1, 2, 3, 4, 5, 6};
  int unsigned     number;
  int unsigned     id_before;
  longint unsigned t0_before;
  longint unsigned now;
  longint unsigned capture_time;
  longint unsigned predicted;
  longint unsigned action;
  logic [31:0]     status;
  longint unsigned t0_seen;
  bit              stopped[$];
  int              switches;
  int              first_stopped;

  acq_prepare("top_snap_abort_start");
  acq_start_front_end();
  sample_power_on = 1'b1;
  number    = 0;
  id_before = 0;
  t0_before = 0;

  foreach (offsets[point]) begin
    string what;
    number++;
    what = $sformatf("action cycle %0d after sample 0 leaves the sample path", offsets[point]);
    acq_read_time(now);
    capture_time    = (now + 2000) & ~longint'(7);
    cab_watch_index = capture_time / CAB_SLOTS_PER_SAMPLE - 1;
    cab_first_index = capture_time / CAB_SLOTS_PER_SAMPLE;
    cab_watch_cycle = 0;
    cab_first_cycle = 0;
    cab_set_time(capture_time);
    reg_write(ACQ_SNAP_CTRL, CAB_SNAP_AT_TIME);

    // The write is accepted in its access cycle, one after its setup cycle.
    wait (cab_watch_cycle != 0);
    predicted = cab_watch_cycle + CAB_CYCLES_PER_SAMPLE;
    action    = longint'(predicted) + offsets[point];
    cab_cycle_start();
    while (cycle < action - 2) cab_cycle_start();
    check_eq(cycle, action - 2, {what, ": setup cycle of the write"});
    reg_write(ACQ_ABORT, CAB_ABORT_CAPTURE);
    cab_snapshot(status, t0_seen);

    stopped.push_back(status[15:8] == number);
    if (stopped[$]) begin
      check_eq(t0_seen, capture_time, {what, ", stopped: SNAP_T0"});
      id_before = number;
      t0_before = capture_time;
    end else begin
      check_eq(status[15:8], id_before, {what, ", dropped: SNAP_ID"});
      check_eq(t0_seen, t0_before, {what, ", dropped: SNAP_T0"});
    end
    check_eq(status[6], 0, {what, ": SNAP_VALID"});
    check_eq(status[5], 0, {what, ": CAPTURING"});
    core_cycles(ACQ_POLL_CYCLES);
    acq_collect();
    check_eq(cab_first_cycle, predicted, {what, ": sample 0 one sample period after the one before"});
    check_eq(cab_capture_events(number), stopped[$], {what, ": EVENT CAPTURE records of its snapshot"});
    $display("%s: capture %s", what, stopped[$] ? "stopped" : "dropped");
  end

  switches      = 0;
  first_stopped = -1;
  foreach (stopped[point]) begin
    if (point > 0 && stopped[point] != stopped[point-1]) switches++;
    if (stopped[point] && first_stopped < 0) first_stopped = offsets[point];
  end
  check(!stopped[0] && stopped[$] && switches == 1,
        $sformatf("one change from dropped to stopped across the sweep (%0d changes)", switches));
  $display("first stopped capture with the action cycle %0d cycles after sample 0 leaves the sample path",
           first_stopped);
  cab_finish();
  check_eq(cab_event_count(), stopped.sum() with (int'(item)), "EVENT CAPTURE records of the sweep");
endtask

// ---------------------------------------------------------------------------
// Sleep entry against a capture
// ---------------------------------------------------------------------------
// A capture 50 ms ahead and a job on it do not hold entry, which drops the
// capture and flushes the job. Then a running capture is stopped by an
// ACQ_ABORT write during ACQ_STOP, which entry would otherwise wait for.
task automatic cab_sleep_until(input int unsigned count, input longint unsigned limit, input string what);
  logic [31:0]     value;
  longint unsigned start;
  start = cycle;
  do begin
    slp_await_clock();
    core_cycles(ACQ_POLL_CYCLES);
    slp_await_clock();
    reg_read(CAB_SLEEP_COUNT, value);
  end while (value < count && cycle - start < limit);
  check(value >= count, $sformatf("%s: sleep %0d completed within %0d cycles", what, count, limit));
endtask

task automatic test_top_snap_abort_sleep();
  longint unsigned now;
  longint unsigned capture_time;
  longint unsigned write_cycle;
  longint unsigned t0;
  int unsigned     number;
  logic [31:0]     value;
  bit              error;
  longint unsigned start;
  int              found;

  acq_prepare("top_snap_abort_sleep");
  check(acq_jobs.size() >= 1, "a job in the case");
  acq_start_front_end();
  tb_clock_may_stop     = 1'b1;
  fe_clk_follows_enable = 1'b1;
  reg_write(CAB_SLEEP_TICKS, CAB_SLEEP_TICKS_SHORT);

  // Snapshot 1 far ahead, with a job on it
  acq_read_time(now);
  capture_time = (now + 50 * CAB_SLOTS_PER_MS) & ~longint'(7);
  cab_set_time(capture_time);
  reg_write(ACQ_SNAP_CTRL, CAB_SNAP_AT_TIME);
  acq_push_ok(0);
  reg_write(CAB_SLEEP_REQ, 32'h1);
  cab_sleep_until(1, 20 * CAB_SLOTS_PER_MS * CORE_PER_SLOT, "waiting capture");
  slp_await_clock();
  acq_read_time(now);
  check(now < capture_time, $sformatf("woken at slot %0d, before the capture time %0d", now, capture_time));
  cab_expect_after("waiting capture dropped by sleep entry", 0, 0);
  acq_wait_records(1, 200_000);
  found = acq_find_record(acq_job_tag(0));
  check(found >= 0, "job on the dropped snapshot: exactly one ACQ record");
  if (found >= 0) begin
    check_eq(acq_records[found][0][15:13], ACQ_STATUS_ABORTED, "job on the dropped snapshot: status");
    check_eq(acq_records[found][2][7:0], 1, "job on the dropped snapshot: snapshot");
  end

  // Snapshot 2 takes the number after the dropped one and runs into entry.
  acq_capture(CAB_SNAP_NOW, write_cycle, number, t0);
  check_eq(number, 2, "capture after the dropped snapshot 1");
  reg_write(CAB_SLEEP_REQ, 32'h1);
  start = cycle;
  do reg_read(CAB_SLEEP_STATUS, value); while (value[3:0] != CAB_ACQ_STOP && cycle - start < 10_000);
  check_eq(value[3:0], CAB_ACQ_STOP, "ACQ_STOP held by the running capture");
  core_cycles(ACQ_POLL_CYCLES);
  reg_read(CAB_SLEEP_STATUS, value);
  check_eq(value[3:0], CAB_ACQ_STOP, "ACQ_STOP still held by the running capture");
  apb_write(ACQ_ABORT, CAB_ABORT_CAPTURE, error);
  check(!error, "ACQ_ABORT with CAPTURE accepted during ACQ_STOP");
  cab_sleep_until(2, 12 * CAB_SLOTS_PER_MS * CORE_PER_SLOT, "stopped capture");
  slp_await_clock();
  acq_read_time(now);
  check(now < t0 + 20 * CAB_SLOTS_PER_MS, $sformatf("woken at slot %0d, before the end of snapshot 2", now));
  cab_expect_after("running capture stopped in ACQ_STOP", number, t0);

  // The next capture completes its start as usual.
  acq_capture(CAB_SNAP_NOW, write_cycle, number, t0);
  check_eq(number, 3, "capture after the stopped snapshot 2");
  cab_finish();
  check_eq(cab_capture_events(1), 0, "EVENT CAPTURE records of the dropped snapshot");
  check_eq(cab_capture_events(2), 1, "EVENT CAPTURE records of the stopped snapshot");
  check_eq(cab_capture_events(3), 1, "EVENT CAPTURE records of snapshot 3");
endtask

// ---------------------------------------------------------------------------
// Capture requested in the first access after the abort
// ---------------------------------------------------------------------------
// A timed capture is dropped, and a capture now in the next access runs to
// its end and is searched. Then a running capture is stopped, and a capture
// now in the next access is searched.
task automatic test_top_snap_abort_recapture();
  longint unsigned now;
  longint unsigned capture_time;
  longint unsigned request_time;
  longint unsigned t0_second;
  longint unsigned t0_third;
  longint unsigned t0_fourth;
  logic [31:0]     status;
  logic [31:0]     low;
  logic [31:0]     high;
  bit              refused;
  int unsigned     snapshots[$];
  longint unsigned times[$];
  bit              aborted[$];

  acq_prepare("top_snap_abort_recapture");
  check_eq(acq_jobs.size(), 4, "jobs in the case");
  acq_start_front_end();
  sample_power_on = 1'b1;

  // Snapshot 1 dropped, snapshot 2 requested in the next access
  acq_read_time(now);
  capture_time = (now + 4 * CAB_SLOTS_PER_MS) & ~longint'(7);
  cab_set_time(capture_time);
  reg_write(ACQ_SNAP_CTRL, CAB_SNAP_AT_TIME);
  cab_wait_snap_on();
  acq_read_time(request_time);
  reg_write(ACQ_ABORT, CAB_ABORT_CAPTURE);
  apb_write(ACQ_SNAP_CTRL, CAB_SNAP_NOW | CAB_SNAP_RETAIN, refused);
  check(!refused, "capture now in the first access after the abort of a waiting capture");
  cab_wait_valid(10_000, status);
  reg_read(ACQ_SNAP_T0_LO, low);
  reg_read(ACQ_SNAP_T0_HI, high);
  t0_second = {high[15:0], low};
  check_eq(status[15:8], 2, "SNAP_ID of the capture after dropped snapshot 1");
  check(t0_second > request_time && t0_second < capture_time, $sformatf("snapshot 2 starts at %0d", t0_second));
  acq_push_ok(0);
  acq_push_ok(1);
  acq_wait_records(2, 1_500_000);

  // Snapshot 2 runs to its end and stays valid with RETAIN.
  cab_wait_time(t0_second + 20 * CAB_SLOTS_PER_MS + 2000);
  reg_read(ACQ_STATUS, status);
  check_eq(status[6:5], 2'b10, "snapshot 2 valid and no capture running after its end");

  // Snapshot 3 stopped while it runs, snapshot 4 requested in the next access
  reg_write(ACQ_SNAP_CTRL, CAB_SNAP_NOW);
  cab_wait_valid(10_000, status);
  check_eq(status[15:8], 3, "SNAP_ID of snapshot 3");
  reg_read(ACQ_SNAP_T0_LO, low);
  reg_read(ACQ_SNAP_T0_HI, high);
  t0_third = {high[15:0], low};
  core_cycles(20_000);
  reg_write(ACQ_ABORT, CAB_ABORT_CAPTURE);
  apb_write(ACQ_SNAP_CTRL, CAB_SNAP_NOW, refused);
  check(!refused, "capture now in the first access after the abort of a running capture");
  cab_wait_valid(10_000, status);
  check_eq(status[15:8], 4, "SNAP_ID of the capture after stopped snapshot 3");
  reg_read(ACQ_SNAP_T0_LO, low);
  reg_read(ACQ_SNAP_T0_HI, high);
  t0_fourth = {high[15:0], low};
  check(t0_fourth > t0_third, "snapshot 4 starts after snapshot 3");
  acq_push_ok(2);
  acq_push_ok(3);
  acq_wait_records(4, 1_500_000);
  core_cycles(ACQ_POLL_CYCLES);
  acq_collect();
  acq_probe_on = 1'b0;

  check_eq(cab_capture_events(1), 0, "EVENT CAPTURE records of dropped snapshot 1");
  acq_check_capture_event(2, t0_second);
  acq_check_capture_event(3, t0_third);
  acq_check_capture_event(4, t0_fourth);
  acq_obs_jobs = '{0, 1, 2, 3};
  acq_obs_snap = '{2, 2, 4, 4};
  aborted      = '{1'b0, 1'b0, 1'b0, 1'b0};
  snapshots    = '{2, 4};
  times        = '{t0_second, t0_fourth};
  acq_expect(snapshots, times, aborted);
  acq_compare(aborted);
  cab_finish();
endtask

task automatic run_snap_abort_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "top_snap_abort_wait":      test_top_snap_abort_wait();
    "top_snap_abort_running":   test_top_snap_abort_running();
    "top_snap_abort_flush":     test_top_snap_abort_flush();
    "top_snap_abort_start":     test_top_snap_abort_start();
    "top_snap_abort_sleep":     test_top_snap_abort_sleep();
    "top_snap_abort_recapture": test_top_snap_abort_recapture();
    default: known = 1'b0;
  endcase
endtask
