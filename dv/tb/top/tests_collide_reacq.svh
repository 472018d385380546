// =============================================================================
// tests_collide_reacq.svh : top-level tests, reacquisition offers against host
// =============================================================================

// ---------------------------------------------------------------------------
// Registers and fields
// ---------------------------------------------------------------------------
localparam logic [11:0] CRQ_CH_PRN          = 12'h200;
localparam logic [11:0] CRQ_CH_COMMIT       = 12'h220;
localparam logic [11:0] CRQ_LOOP_CTRL       = 12'h400;
localparam logic [11:0] CRQ_DLL_K1          = 12'h418;
localparam logic [11:0] CRQ_CODE_AID        = 12'h420;
localparam logic [11:0] CRQ_CLOCK_THR       = 12'h428;
localparam logic [11:0] CRQ_LOSS_CFG        = 12'h444;
localparam logic [11:0] CRQ_LOST_STATUS     = 12'h464;
localparam logic [11:0] CRQ_REACQ_PENDING   = 12'h468;
localparam logic [11:0] CRQ_REACQ_PUSHED    = 12'h46C;
localparam logic [11:0] CRQ_REACQ_REFUSED   = 12'h470;
localparam logic [11:0] CRQ_REACQ_CANCELLED = 12'h474;

localparam int unsigned CRQ_CHANNEL       = 5;
localparam int unsigned CRQ_TAG           = 8'h80 + CRQ_CHANNEL;
localparam int unsigned CRQ_HELD          = 7;
localparam int unsigned CRQ_FREE_LEVEL    = ACQ_QUEUE - 2;
localparam int unsigned CRQ_DUMP_CYCLES   = 64 * 1280;
localparam int unsigned CRQ_OFFER_LIMIT   = 8 * CRQ_DUMP_CYCLES;

// Every dump of the channel is bad and the first one declares the loss.
// A C/N0 window of one dump gives an estimate at every dump, which lies
// below CN0_MIN, and the code lock thresholds are out of reach on noise.
// A code rate of 1023 chips in 4096 samples puts one epoch in every 64
// blocks, and with DLL_K1 and CODE_AID at 0 the loop keeps that rate, so
// the offers of a pending job come at a fixed period.
localparam logic [31:0] CRQ_LOOP_CTRL_ONE = 32'h0000_0501;
localparam logic [31:0] CRQ_CLOCK_THR_MAX = 32'h0FFF_0FFF;
localparam logic [31:0] CRQ_LOSS_AT_ONCE  = 32'h0001_FFFF;
localparam logic [31:0] CRQ_CODE_RATE     = 32'h3FF0_0000;
localparam logic [31:0] CRQ_G2_INIT       = 32'h0000_03EC;
localparam logic [31:0] CRQ_SPACING       = 32'h0100_0080;
localparam logic [31:0] CRQ_MODE          = 32'h0000_0004;

// ---------------------------------------------------------------------------
// Test state
// ---------------------------------------------------------------------------
// The queue is kept as the tag of the running host job and the queued tags
// in push order, with CRQ_TAG for the reacquisition job.
int unsigned     crq_running;
int unsigned     crq_queue[$];
int unsigned     crq_snapshot;
bit              crq_pending;
int unsigned     crq_pushed;
int unsigned     crq_refused;
int unsigned     crq_commits;
longint unsigned crq_period;
longint unsigned crq_latency;
int              crq_offers_taken;
col_offer_t      crq_last;
bit              crq_last_usable;

// ---------------------------------------------------------------------------
// Setup
// ---------------------------------------------------------------------------
task automatic crq_setup(input string name);
  longint unsigned t0;
  acq_prepare(name);
  check_eq(acq_jobs.size(), 1, "jobs in the case");
  acq_start_front_end();
  fe_player.repeat_file = 1'b1;
  acq_probe_on          = 1'b0;
  sample_power_on       = 1'b1;
  reg_write(CRQ_LOOP_CTRL, CRQ_LOOP_CTRL_ONE);
  reg_write(CRQ_DLL_K1, 32'h0);
  reg_write(CRQ_CODE_AID, 32'h0);
  reg_write(CRQ_CLOCK_THR, CRQ_CLOCK_THR_MAX);
  reg_write(CRQ_LOSS_CFG, CRQ_LOSS_AT_ONCE);

  crq_running      = 0;
  crq_queue        = '{};
  crq_pending      = 1'b0;
  crq_pushed       = 0;
  crq_refused      = 0;
  crq_commits      = 0;
  crq_offers_taken = 0;
  crq_latency      = 0;
  crq_last_usable  = 1'b0;
  reg_write(ACQ_SNAP_CTRL, COL_SNAP_NOW | COL_SNAP_RETAIN);
  col_wait_started(1, "host snapshot", t0);
  crq_snapshot = 1;
endtask

// ---------------------------------------------------------------------------
// Queue
// ---------------------------------------------------------------------------
// The push strobe lags the access cycle by a delay that the stimulus is
// aimed with and that each push measures again.
task automatic crq_push(output int unsigned tag);
  int strobe_count;
  tag          = col_next_tag();
  col_write_job(0, tag);
  strobe_count = col_push_strobes.size();
  reg_write(ACQ_JOB_PUSH, 32'h1);
  core_cycles(4);
  check_eq(col_push_strobes.size(), strobe_count + 1, "one push strobe for an accepted JOB_PUSH");
  if (col_push_strobes.size() > strobe_count)
    crq_latency = col_push_strobes[strobe_count] - col_write_cycle[ACQ_JOB_PUSH];
endtask

// A running job and CRQ_HELD queued, so that an offer is refused
task automatic crq_hold();
  int unsigned tag;
  if (crq_running == 0) begin
    crq_push(tag);
    crq_running = tag;
    col_wait_running(0, "first host job");
  end
  while (crq_queue.size() < CRQ_HELD) begin
    crq_push(tag);
    crq_queue.push_back(tag);
  end
  col_wait_running(CRQ_HELD, "queue held");
endtask

// The running job is aborted and the first queued host job runs, because a
// reacquisition job waits for a capture of its own.
task automatic crq_abort_running();
  record_words_t taken[$];
  int            next;
  reg_write(ACQ_ABORT, COL_ABORT);
  col_next_records(1, COL_RECORD_LIMIT, "abort of the running job", taken);
  if (taken.size() == 1) col_check_aborted_running(taken[0], crq_running, crq_snapshot, "aborted running job");
  next = -1;
  foreach (crq_queue[i]) if (next < 0 && crq_queue[i] != CRQ_TAG) next = i;
  check(next >= 0, "a host job queued to run after the abort");
  if (next < 0) return;
  crq_running = crq_queue[next];
  crq_queue.delete(next);
  col_wait_running(crq_queue.size(), "after the abort");
endtask

// ACQ_ABORT with FLUSH, and ABORT or CAPTURE as given. The records come in
// queue order after that of the running job. A reacquisition job names the
// snapshot after the host one, because the numbers of flushed jobs are
// given again.
task automatic crq_check_flush(input bit with_abort, input string what);
  record_words_t taken[$];
  int unsigned   expected[$];
  bit            ran[$];
  if (with_abort && crq_running != 0) begin
    expected.push_back(crq_running);
    ran.push_back(1'b1);
  end
  foreach (crq_queue[i]) begin
    expected.push_back(crq_queue[i]);
    ran.push_back(1'b0);
  end
  col_next_records(expected.size(), COL_RECORD_LIMIT, what, taken);
  foreach (taken[i]) begin
    string name;
    name = $sformatf("%s, record %0d", what, i);
    if (ran[i]) col_check_aborted_running(taken[i], expected[i], crq_snapshot, name);
    else if (expected[i] == CRQ_TAG) col_check_bare(taken[i], CRQ_TAG, ACQ_STATUS_ABORTED, crq_snapshot + 1, name);
    else col_check_bare(taken[i], expected[i], ACQ_STATUS_ABORTED, crq_snapshot, name);
  end
  crq_queue = '{};
  if (with_abort) begin
    crq_running = 0;
    col_wait_idle(COL_RECORD_LIMIT, what);
  end else begin
    col_wait_running(0, what);
  end
endtask

task automatic crq_flush(input logic [31:0] control, input string what);
  reg_write(ACQ_ABORT, control);
  crq_check_flush(control[0], what);
endtask

// ---------------------------------------------------------------------------
// Channel and offers
// ---------------------------------------------------------------------------
task automatic crq_commit();
  trk_wait_no_pending();
  reg_write(CRQ_CH_PRN + 12'h00, CRQ_G2_INIT);
  reg_write(CRQ_CH_PRN + 12'h04, 32'h0);
  reg_write(CRQ_CH_PRN + 12'h08, 32'h0);
  reg_write(CRQ_CH_PRN + 12'h0C, CRQ_CODE_RATE);
  reg_write(CRQ_CH_PRN + 12'h10, 32'h0);
  reg_write(CRQ_CH_PRN + 12'h14, 32'h0);
  reg_write(CRQ_CH_PRN + 12'h18, CRQ_SPACING);
  reg_write(CRQ_CH_PRN + 12'h1C, CRQ_MODE);
  reg_write(CRQ_CH_COMMIT, {22'h0, 2'(TRK_KIND_FULL), 3'h0, 5'(CRQ_CHANNEL)});
  trk_wait_no_pending();
  crq_commits++;
endtask

task automatic crq_next_offer(input string what, output col_offer_t offer);
  longint unsigned start;
  start = cycle;
  while (col_offers.size() <= crq_offers_taken && cycle - start < CRQ_OFFER_LIMIT) core_cycles(1);
  check(col_offers.size() > crq_offers_taken, $sformatf("%s: reacquisition offer within %0d cycles", what,
                                                        CRQ_OFFER_LIMIT));
  if (col_offers.size() <= crq_offers_taken) begin
    offer.cycle = cycle;
    offer.ready = 1'b0;
    offer.tag   = '0;
    return;
  end
  offer = col_offers[crq_offers_taken];
  crq_offers_taken++;
  check_eq(offer.tag, CRQ_TAG, {what, ": offer TAG"});
endtask

// An offer against the held queue is refused and the job stays pending.
task automatic crq_observe(input string what);
  col_offer_t offer;
  crq_next_offer(what, offer);
  check(!offer.ready, {what, ": offer refused with the queue held"});
  crq_refused++;
  crq_pending     = 1'b1;
  crq_last        = offer;
  crq_last_usable = 1'b1;
endtask

task automatic crq_check_counts(input string what);
  logic [31:0] value;
  core_cycles(100);
  check_eq(col_offers.size(), crq_offers_taken, {what, ": every offer accounted for"});
  reg_read(CRQ_REACQ_PUSHED, value);
  check_eq(value, crq_pushed, {what, ": REACQ_PUSHED"});
  reg_read(CRQ_REACQ_REFUSED, value);
  check_eq(value, crq_refused, {what, ": REACQ_REFUSED"});
  reg_read(CRQ_REACQ_PENDING, value);
  check_eq(value, crq_pending << CRQ_CHANNEL, {what, ": REACQ_PENDING"});
  reg_read(CRQ_REACQ_CANCELLED, value);
  check_eq(value, 0, {what, ": REACQ_CANCELLED"});
  reg_read(CRQ_LOST_STATUS, value);
  check_eq(value, 1 << CRQ_CHANNEL, {what, ": LOST_STATUS"});
endtask

// A refused offer just seen, with the queue held. A new generation gives a
// new pending job once none is left.
task automatic crq_arm(input string what);
  if (crq_pending && crq_last_usable && crq_running != 0 && crq_queue.size() == CRQ_HELD) return;
  if (crq_running != 0 || crq_queue.size() != 0) crq_flush(COL_ABORT | COL_FLUSH, {what, ": clearing flush"});
  crq_hold();
  if (!crq_pending) crq_commit();
  crq_observe({what, ": held offer"});
endtask

// Two refused offers give the period.
task automatic crq_learn_period();
  longint unsigned first;
  crq_arm("first generation");
  first = crq_last.cycle;
  crq_observe("second offer");
  crq_period = crq_last.cycle - first;
  check(crq_period >= 63 * 1280 && crq_period <= 65 * 1280,
        $sformatf("offers of a pending job %0d cycles apart, one dump period", crq_period));
  $display("offers %0d cycles apart, push strobe %0d cycles after the access cycle", crq_period, crq_latency);
endtask

task automatic crq_finish();
  record_words_t list[$];
  int            events;
  crq_flush(COL_ABORT | COL_FLUSH | COL_CAPTURE_ABORT, "final flush");
  crq_check_counts("end of the test");
  acq_collect();
  events = 0;
  foreach (acq_records[i]) begin
    if (acq_records[i][0][7:0] == 8'h06 && acq_records[i][1][7:0] == 8'h04) begin
      events++;
      check_eq(acq_records[i][0][12:8], CRQ_CHANNEL, "EVENT LOSS_LOCK channel");
      check_eq(acq_records[i][4][18], 1, "EVENT LOSS_LOCK with REACQ");
    end
  end
  check_eq(events, crq_commits, "one EVENT LOSS_LOCK per generation");
  col_no_more_records("end of the test");
  cab_finish();
endtask

// ---------------------------------------------------------------------------
// Host push against an offer
// ---------------------------------------------------------------------------
// The queue holds `level` jobs when the push is made. An offer is taken
// while two places remain free after a host push of its own cycle or
// earlier, so the push strobe is placed at each offset from the offer.
task automatic crq_trial_push(input int unsigned level, input int offset, ref int seen[$]);
  string           what;
  int unsigned     tag;
  longint unsigned predicted;
  int              strobe_count;
  int              delta;
  bit              refused;
  bit              accept;
  col_offer_t      offer;

  what = $sformatf("push strobe aimed %0d cycles after the offer with %0d queued", offset, level);
  crq_arm(what);
  while (crq_queue.size() > level) crq_abort_running();
  tag = col_next_tag();
  col_write_job(0, tag);
  predicted = crq_last.cycle + crq_period;
  strobe_count = col_push_strobes.size();
  col_align(longint'(predicted) + longint'(offset) - longint'(crq_latency), what);
  apb_write(ACQ_JOB_PUSH, 32'h1, refused);
  check(!refused, {what, ": push accepted"});
  crq_next_offer(what, offer);
  core_cycles(4);
  check(col_push_strobes.size() > strobe_count, {what, ": push strobe seen"});
  if (col_push_strobes.size() <= strobe_count) return;
  delta = longint'(col_push_strobes[strobe_count]) - longint'(offer.cycle);
  if (offer.cycle != predicted) $display("%s: offer at cycle %0d, predicted %0d", what, offer.cycle, predicted);
  what = $sformatf("push strobe %0d cycles after the offer with %0d queued", delta, level);

  // The host job is queued first when it comes in the offer cycle.
  accept = level + (delta <= 0) <= CRQ_FREE_LEVEL;
  check_eq(offer.ready, accept, {what, ": offer taken"});
  if (delta <= 0) crq_queue.push_back(tag);
  if (accept) crq_queue.push_back(CRQ_TAG);
  if (delta > 0) crq_queue.push_back(tag);
  if (accept) crq_pushed++;
  else crq_refused++;
  crq_pending     = !accept;
  crq_last        = offer;
  crq_last_usable = !accept;
  crq_check_counts(what);
  col_wait_running(crq_queue.size(), what);
  seen.push_back(delta);
  $display("%s: offer %s", what, col_pick(accept, "taken", "refused"));
endtask

task automatic test_top_collide_reacq_push();
  int seen[$];
  int seen_full[$];

  crq_setup("top_collide_reacq_push");
  crq_learn_period();
  crq_trial_push(6, -2, seen);
  crq_trial_push(6, -1, seen);
  crq_trial_push(6, 0, seen);
  crq_trial_push(5, 0, seen_full);
  crq_trial_push(6, 1, seen);
  crq_trial_push(6, 2, seen);
  foreach (seen[i]) $display("six queued: push strobe %0d cycles after the offer", seen[i]);
  check(col_has(seen, -1) && col_has(seen, 0) && col_has(seen, 1),
        "push strobes one before, in and one after the offer cycle");
  check(seen_full.size() == 1 && seen_full[0] == 0, "push strobe in the offer cycle with five queued");
  crq_finish();
endtask

// ---------------------------------------------------------------------------
// Flush against an offer
// ---------------------------------------------------------------------------
// An offer is refused from the cycle after the access cycle of an ACQ_ABORT
// write with FLUSH until the flushed jobs have ended. One taken in the
// access cycle or before is flushed with the queue.
task automatic crq_trial_flush(input logic [31:0] control, input int offset, ref int seen[$]);
  string           what;
  longint unsigned predicted;
  int              delta;
  bit              accept;
  col_offer_t      offer;

  what = $sformatf("ACQ_ABORT 0x%0h aimed %0d cycles before the offer", control, offset);
  crq_arm(what);
  while (crq_queue.size() > CRQ_FREE_LEVEL) crq_abort_running();
  predicted = crq_last.cycle + crq_period;
  col_align(longint'(predicted) - longint'(offset), what);
  reg_write(ACQ_ABORT, control);
  crq_next_offer(what, offer);
  delta = longint'(offer.cycle) - longint'(col_write_cycle[ACQ_ABORT]);
  if (offer.cycle != predicted) $display("%s: offer at cycle %0d, predicted %0d", what, offer.cycle, predicted);
  what = $sformatf("offer %0d cycles after ACQ_ABORT 0x%0h", delta, control);

  accept = delta <= 0;
  check_eq(offer.ready, accept, {what, ": offer taken"});
  if (accept) begin
    crq_queue.push_back(CRQ_TAG);
    crq_pushed++;
  end else begin
    crq_refused++;
  end
  crq_pending = !accept;
  crq_check_flush(control[0], what);
  crq_check_counts(what);
  if (!accept) crq_hold();
  crq_last        = offer;
  crq_last_usable = !accept;
  seen.push_back(delta);
  $display("%s: offer %s", what, col_pick(accept, "taken and flushed", "refused"));
endtask

task automatic test_top_collide_reacq_flush();
  int seen[$];
  int seen_only[$];

  crq_setup("top_collide_reacq_flush");
  crq_learn_period();
  crq_trial_flush(COL_ABORT | COL_FLUSH, -1, seen);
  crq_trial_flush(COL_ABORT | COL_FLUSH, 0, seen);
  crq_trial_flush(COL_ABORT | COL_FLUSH, 1, seen);
  crq_trial_flush(COL_ABORT | COL_FLUSH, 2, seen);
  crq_trial_flush(COL_FLUSH, 0, seen_only);
  crq_trial_flush(COL_FLUSH, 1, seen_only);
  check(col_has(seen, -1) && col_has(seen, 0) && col_has(seen, 1) && col_has(seen, 2),
        "offers one before, in, one and two after the access cycle of the flush");
  check(col_has(seen_only, 0) && col_has(seen_only, 1), "offers in and one after the access cycle of a flush alone");
  crq_finish();
endtask

// ---------------------------------------------------------------------------
// Host capture against an offer
// ---------------------------------------------------------------------------
// With nothing queued or captured, a SNAP_CTRL capture and an offer meet.
// The capture is refused once the job is queued, that is after an offer
// before or in its access cycle, and the offer is refused in the two
// cycles after an accepted capture.
task automatic crq_trial_capture(input int offset, ref int seen[$]);
  string           what;
  longint unsigned predicted;
  int              delta;
  bit              refused;
  bit              accept;
  int unsigned     id;
  bit              valid;
  bit              capturing;
  col_offer_t      offer;
  record_words_t   taken[$];

  what = $sformatf("capture aimed %0d cycles before the offer", offset);
  crq_arm(what);
  crq_flush(COL_ABORT | COL_FLUSH | COL_CAPTURE_ABORT, {what, ": queue and capture cleared"});
  col_snapshot_id(id, valid, capturing);
  check_eq(capturing, 0, {what, ": no capture before the trial"});
  predicted = crq_last.cycle + crq_period;
  col_align(longint'(predicted) - longint'(offset), what);
  apb_write(ACQ_SNAP_CTRL, COL_SNAP_NOW | COL_SNAP_RETAIN, refused);
  crq_next_offer(what, offer);
  delta = longint'(offer.cycle) - longint'(col_write_cycle[ACQ_SNAP_CTRL]);
  if (offer.cycle != predicted) $display("%s: offer at cycle %0d, predicted %0d", what, offer.cycle, predicted);
  what = $sformatf("offer %0d cycles after the capture", delta);

  accept = !(delta == 1 || delta == 2);
  check_eq(offer.ready, accept, {what, ": offer taken"});
  check_eq(refused, delta <= 0, {what, ": capture refused"});
  if (accept) crq_pushed++;
  else crq_refused++;
  crq_pending = !accept;
  crq_check_counts(what);
  seen.push_back(delta);
  $display("%s: offer %s, capture %s", what, col_pick(accept, "taken", "refused"),
           col_pick(refused, "refused", "accepted"));

  // Back to a held queue on a new host snapshot
  reg_write(ACQ_ABORT, COL_ABORT | COL_FLUSH | COL_CAPTURE_ABORT);
  if (accept) begin
    col_next_records(1, COL_RECORD_LIMIT, what, taken);
    if (taken.size() == 1)
      check_eq(taken[0][0][23:13], {8'(CRQ_TAG), 3'(ACQ_STATUS_ABORTED)}, {what, ": reacquisition job aborted"});
  end
  col_wait_idle(COL_RECORD_LIMIT, what);
  col_snapshot_id(id, valid, capturing);
  reg_write(ACQ_SNAP_CTRL, COL_SNAP_NOW | COL_SNAP_RETAIN);
  crq_wait_new_snapshot(id, what);
  crq_hold();
  crq_last        = offer;
  crq_last_usable = !accept;
endtask

// The host capture takes the number after the last one requested, which
// an aborted reacquisition capture may have used.
task automatic crq_wait_new_snapshot(input int unsigned id_before, input string what);
  logic [31:0]     status;
  longint unsigned start;
  start = cycle;
  do begin
    core_cycles(50);
    reg_read(ACQ_STATUS, status);
  end while (!(status[6] && status[15:8] != id_before) && cycle - start < 20_000);
  check(status[6] && status[15:8] != id_before, $sformatf("%s: new host snapshot started (0x%08h)", what, status));
  crq_snapshot = status[15:8];
endtask

task automatic test_top_collide_reacq_capture();
  int seen[$];

  crq_setup("top_collide_reacq_capture");
  crq_learn_period();
  crq_trial_capture(-2, seen);
  crq_trial_capture(-1, seen);
  crq_trial_capture(0, seen);
  crq_trial_capture(1, seen);
  crq_trial_capture(2, seen);
  crq_trial_capture(3, seen);
  check(col_has(seen, -1) && col_has(seen, 0) && col_has(seen, 1) && col_has(seen, 2) && col_has(seen, 3),
        "offers from one before to three after the access cycle of the capture");
  crq_finish();
endtask

task automatic run_collide_reacq_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "top_collide_reacq_push":    test_top_collide_reacq_push();
    "top_collide_reacq_flush":   test_top_collide_reacq_flush();
    "top_collide_reacq_capture": test_top_collide_reacq_capture();
    default: known = 1'b0;
  endcase
endtask
