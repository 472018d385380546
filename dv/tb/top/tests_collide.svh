// =============================================================================
// tests_collide.svh : top-level tests, requests meeting at the job queue
// =============================================================================

// ---------------------------------------------------------------------------
// Registers and fields
// ---------------------------------------------------------------------------
localparam logic [11:0] COL_PWR_CTRL        = 12'h0C0;
localparam logic [11:0] COL_SLEEP_REQ       = 12'h0E4;
localparam logic [11:0] COL_SLEEP_TICKS     = 12'h0E8;
localparam logic [11:0] COL_SLEEP_STATUS    = 12'h0F0;

localparam logic [31:0] COL_ABORT           = 32'h1;
localparam logic [31:0] COL_FLUSH           = 32'h2;
localparam logic [31:0] COL_CAPTURE_ABORT   = 32'h4;
localparam logic [31:0] COL_SNAP_NOW        = 32'h1;
localparam logic [31:0] COL_SNAP_AT_TIME    = 32'h3;
localparam logic [31:0] COL_SNAP_RETAIN     = 32'h4;
localparam int unsigned COL_ACQ_KEEP        = 1;

localparam int unsigned COL_STATUS_NOT_DETECTED = 1;
localparam int unsigned COL_SLOTS_PER_MS        = 16368;
localparam int unsigned COL_SLEEP_TICKS_SHORT   = 40;
localparam int unsigned COL_RECORD_LIMIT        = 200_000;
localparam int unsigned COL_SEARCH_LIMIT        = 1_000_000;

// ---------------------------------------------------------------------------
// Access cycles and intake strobes
// ---------------------------------------------------------------------------
// The last access cycle of a write to each address is kept with the SNAP
// acknowledge and the job status of mnm_acqctl in that cycle. The job
// status port carries what ACQ_STATUS reads (BUSY, QUEUE_LEVEL, CAPTURING).
// The unit-level strobes and offers are logged by cycle for the
// reacquisition tests.
typedef struct {
  longint unsigned cycle;
  bit              ready;
  logic [7:0]      tag;
} col_offer_t;

longint unsigned col_write_cycle[logic [11:0]];
bit              col_write_snap_ack[logic [11:0]];
acq_status_t     col_write_acq_status[logic [11:0]];
longint unsigned col_push_strobes[$];
col_offer_t      col_offers[$];

always @(posedge core_clk) begin
  if (apb_access_now() && pwrite === 1'b1) begin
    col_write_cycle[paddr]      = cycle;
    col_write_snap_ack[paddr]   = snap_pwr_ack;
    col_write_acq_status[paddr] = dut.acq_host_status;
  end
  if (dut.host_acq_push === 1'b1) col_push_strobes.push_back(cycle);
  if (dut.post_acq_job.valid === 1'b1) begin
    col_offer_t offer;
    offer.cycle = cycle;
    offer.ready = dut.acq_post_job_ready;
    offer.tag   = dut.post_acq_job.job.tag;
    col_offers.push_back(offer);
  end
end

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------
int          col_acq_checked = 0;
int unsigned col_tag = 0;

// Host tags stay below 0x80, the range of the reacquisition jobs.
function automatic int unsigned col_next_tag();
  col_tag = col_tag % 8'h7F + 1;
  return col_tag;
endfunction

task automatic col_write_job(input int index, input int unsigned tag);
  for (int word = 0; word < ACQ_JOB_FOLD_WORD; word++) begin
    logic [31:0] value;
    value = acq_jobs[index][word];
    if (word == 0) value[23:16] = tag[7:0];
    reg_write(ACQ_JOB_PRN + 12'(4 * word), value);
  end
endtask

// Called one time unit after a clock edge, as every APB task returns. The
// bench then waits until the next APB access has its setup cycle just
// before access_cycle.
task automatic col_align(input longint unsigned access_cycle, input string what);
  check(cycle + 1 <= access_cycle, $sformatf("%s: access cycle %0d already passed at %0d", what, access_cycle, cycle));
  check(access_cycle < cycle + COL_SEARCH_LIMIT, $sformatf("%s: access cycle %0d too far from %0d", what,
                                                           access_cycle, cycle));
  if (access_cycle >= cycle + COL_SEARCH_LIMIT) return;
  while (cycle + 1 < access_cycle) cab_cycle_start();
endtask

function automatic string col_pick(input bit condition, input string when_true, input string when_false);
  return condition ? when_true : when_false;
endfunction

function automatic bit col_has(input int list[$], input int value);
  foreach (list[i]) if (list[i] == value) return 1'b1;
  return 1'b0;
endfunction

function automatic void col_acq_list(ref record_words_t list[$]);
  list.delete();
  foreach (acq_records[i]) if (acq_records[i][0][7:0] == 8'h05) list.push_back(acq_records[i]);
endfunction

// The next count ACQ records in ring order
task automatic col_next_records(input int count, input longint unsigned limit, input string what,
                                ref record_words_t taken[$]);
  record_words_t   list[$];
  longint unsigned start;
  start = cycle;
  acq_collect();
  col_acq_list(list);
  while (list.size() < col_acq_checked + count && cycle - start < limit) begin
    core_cycles(200);
    acq_collect();
    col_acq_list(list);
  end
  check(list.size() >= col_acq_checked + count, $sformatf("%s: %0d ACQ records within %0d cycles, %0d seen", what,
                                                          count, limit, list.size() - col_acq_checked));
  taken.delete();
  for (int i = col_acq_checked; i < list.size() && i < col_acq_checked + count; i++) taken.push_back(list[i]);
  col_acq_checked += taken.size();
endtask

task automatic col_no_more_records(input string what);
  record_words_t list[$];
  core_cycles(ACQ_POLL_CYCLES);
  acq_collect();
  col_acq_list(list);
  check_eq(list.size(), col_acq_checked, {what, ": ACQ records in the ring"});
endtask

task automatic col_check_tag_status(input record_words_t words, input int unsigned tag, input int unsigned status,
                                    input int unsigned snapshot, input string what);
  check_eq(words[0][23:16], tag, {what, ": TAG"});
  check_eq(words[0][15:13], status, {what, ": status"});
  check_eq(words[2][7:0], snapshot, {what, ": snapshot"});
endtask

// A queued job that is flushed or rejected keeps only its status, tag and
// snapshot number.
task automatic col_check_bare(input record_words_t words, input int unsigned tag, input int unsigned status,
                              input int unsigned snapshot, input string what);
  check_eq(words[0][23:0], {8'(tag), 3'(status), 13'h0005}, {what, ": word 0"});
  check_eq(words[1], 0, {what, ": word 1"});
  check_eq(words[2], snapshot, {what, ": word 2 (snapshot, no cycles)"});
  for (int word = 3; word < 8; word++) check_eq(words[word], 0, $sformatf("%s: E%0d", what, word - 2));
endtask

// An aborted exhaustive job reports step, factor and SEGMENTS 0.
task automatic col_check_aborted_running(input record_words_t words, input int unsigned tag,
                                         input int unsigned snapshot, input string what);
  col_check_tag_status(words, tag, ACQ_STATUS_ABORTED, snapshot, what);
  check_eq(words[1][31:19], 0, {what, ": FACTOR, STEP and SEGMENTS"});
endtask

// The record that the model expects for a job of the case
task automatic col_model_record(input int job, output record_words_t want, output bit found);
  int    fd;
  int    count;
  int    index;
  string kind;
  record_words_t words;
  found = 1'b0;
  fd = $fopen({acq_dir, "/expected.txt"}, "r");
  check(fd != 0, "expected.txt written by the model");
  if (fd == 0) return;
  while (!$feof(fd)) begin
    count = $fscanf(fd, "%s", kind);
    if (count != 1) break;
    if (kind == "record") begin
      count = $fscanf(fd, "%d %h %h %h %h %h %h %h %h\n", index, words[0], words[1], words[2], words[3], words[4],
                      words[5], words[6], words[7]);
      if (count == 9 && index == job) begin
        want  = words;
        found = 1'b1;
      end
    end else begin
      void'($fgets(kind, fd));
    end
  end
  $fclose(fd);
endtask

task automatic col_compare_model(input record_words_t seen, input int job, input string what);
  record_words_t want;
  bit            found;
  col_model_record(job, want, found);
  check(found, {what, ": record from the model"});
  if (!found) return;
  check_eq(seen[0][23:0], want[0][23:0], {what, ": word 0 (type, status, tag)"});
  check_eq(seen[1], want[1], {what, ": word 1 (phase, bin, segments, step)"});
  check_eq(seen[2][7:0], want[2][7:0], {what, ": snapshot"});
  for (int word = 3; word < 8; word++) check_eq(seen[word], want[word], $sformatf("%s: E%0d", what, word - 2));
endtask

task automatic col_wait_idle(input longint unsigned limit, input string what);
  logic [31:0]     status;
  longint unsigned start;
  start = cycle;
  do begin
    core_cycles(50);
    reg_read(ACQ_STATUS, status);
  end while ((status[4] || status[3:0] != 0) && cycle - start < limit);
  check(!status[4] && status[3:0] == 0, $sformatf("%s: no job queued or running within %0d cycles (0x%08h)", what,
                                                  limit, status));
endtask

task automatic col_wait_running(input int unsigned level, input string what);
  logic [31:0]     status;
  longint unsigned start;
  start = cycle;
  do begin
    core_cycles(20);
    reg_read(ACQ_STATUS, status);
  end while (!(status[4] && status[3:0] == level) && cycle - start < 20_000);
  check(status[4] && status[3:0] == level, $sformatf("%s: a job runs and %0d wait (ACQ_STATUS 0x%08h)", what, level,
                                                     status));
endtask

task automatic col_snapshot_id(output int unsigned id, output bit valid, output bit capturing);
  logic [31:0] status;
  reg_read(ACQ_STATUS, status);
  id        = status[15:8];
  valid     = status[6];
  capturing = status[5];
endtask

// Snapshot number and time once the capture has started
task automatic col_wait_started(input int unsigned number, input string what, output longint unsigned t0);
  logic [31:0]     status, low, high;
  longint unsigned start;
  start = cycle;
  do begin
    core_cycles(50);
    reg_read(ACQ_STATUS, status);
  end while (!(status[15:8] == number && status[6]) && cycle - start < 20_000);
  check(status[15:8] == number && status[6], $sformatf("%s: snapshot %0d started (ACQ_STATUS 0x%08h)", what, number,
                                                       status));
  reg_read(ACQ_SNAP_T0_LO, low);
  reg_read(ACQ_SNAP_T0_HI, high);
  t0 = {high[15:0], low};
  check_eq(high[31:24], number, {what, ": SNAP_T0_HI.SNAP_ID"});
endtask

// ---------------------------------------------------------------------------
// Captures and pushes in adjacent accesses
// ---------------------------------------------------------------------------
// Snapshot 1 is requested twice in a row and stopped. F asks for snapshot 2
// and a capture follows in the next access. Snapshot 3 is requested with J
// pushed in the next access and a capture in the access after that. F and
// J are compared with the model on their snapshots.
task automatic test_top_collide_capture_push();
  logic [31:0]     value;
  bit              refused;
  longint unsigned t0_first;
  longint unsigned t0_fresh;
  longint unsigned t0_host;
  int unsigned     snapshots[$];
  longint unsigned times[$];
  bit              aborted[$];
  record_words_t   taken[$];

  acq_prepare("top_collide_capture_push");
  check_eq(acq_jobs.size(), 2, "jobs in the case");
  acq_start_front_end();
  sample_power_on = 1'b1;

  // Capture in the access after a capture
  reg_write(ACQ_SNAP_CTRL, COL_SNAP_NOW);
  apb_write(ACQ_SNAP_CTRL, COL_SNAP_NOW | COL_SNAP_RETAIN, refused);
  check(refused, "capture in the access after an accepted capture refused");
  reg_read(ACQ_SNAP_CTRL, value);
  check_eq(value, COL_SNAP_NOW, "SNAP_CTRL keeps the accepted value after the refused write");
  col_wait_started(1, "first capture", t0_first);
  reg_write(ACQ_ABORT, COL_CAPTURE_ABORT);
  cab_expect_after("snapshot 1 stopped", 1, t0_first);

  // Capture in the access after a push of F
  acq_write_job(0);
  reg_write(ACQ_JOB_PUSH, 32'h1);
  apb_write(ACQ_SNAP_CTRL, COL_SNAP_NOW | COL_SNAP_RETAIN, refused);
  check(refused, "capture in the access after a push refused");
  reg_read(ACQ_SNAP_CTRL, value);
  check_eq(value, COL_SNAP_NOW, "SNAP_CTRL after the capture refused behind F");
  col_wait_started(2, "capture of F", t0_fresh);
  col_next_records(1, COL_SEARCH_LIMIT, "F", taken);
  reg_write(ACQ_ABORT, COL_CAPTURE_ABORT);
  cab_expect_after("snapshot 2 stopped after F", 2, t0_fresh);

  // Push in the access after a capture, then a capture
  acq_write_job(1);
  reg_write(ACQ_SNAP_CTRL, COL_SNAP_NOW);
  apb_write(ACQ_JOB_PUSH, 32'h1, refused);
  check(!refused, "push in the access after a capture accepted");
  apb_write(ACQ_SNAP_CTRL, COL_SNAP_NOW | COL_SNAP_RETAIN, refused);
  check(refused, "capture in the access after a push that followed a capture refused");
  reg_read(ACQ_SNAP_CTRL, value);
  check_eq(value, COL_SNAP_NOW, "SNAP_CTRL after the refused capture behind J");
  col_wait_started(3, "host capture of J", t0_host);
  col_next_records(1, COL_SEARCH_LIMIT, "J", taken);
  reg_write(ACQ_ABORT, COL_CAPTURE_ABORT);
  acq_collect();
  acq_probe_on = 1'b0;

  acq_check_capture_event(1, t0_first);
  acq_check_capture_event(2, t0_fresh);
  acq_check_capture_event(3, t0_host);
  acq_obs_jobs = '{0, 1};
  acq_obs_snap = '{2, 3};
  aborted      = '{1'b0, 1'b0};
  snapshots    = '{2, 3};
  times        = '{t0_fresh, t0_host};
  acq_expect(snapshots, times, aborted);
  acq_compare(aborted);
  col_no_more_records("end of the test");
  cab_finish();
endtask

// ---------------------------------------------------------------------------
// Flushes against pushes in the adjacent accesses
// ---------------------------------------------------------------------------
// The queue is filled and the eighth job is pushed twice more in the
// accesses after it. A flush with ABORT is then followed by pushes of K1
// in every access until one is taken. X is pushed in the access before a
// flush with ABORT and again in the access after it. A flush without ABORT
// leaves S0 running and K4 is pushed in the access after it.
task automatic test_top_collide_flush();
  longint unsigned write_cycle;
  longint unsigned t0;
  int unsigned     number;
  int unsigned     level;
  bit              busy;
  bit              refused;
  int              attempts;
  int unsigned     snapshots[$];
  longint unsigned times[$];
  bit              aborted[$];
  record_words_t   taken[$];

  acq_prepare("top_collide_flush");
  check_eq(acq_jobs.size(), 19, "jobs in the case");
  acq_start_front_end();
  sample_power_on = 1'b1;
  acq_capture(COL_SNAP_NOW | COL_SNAP_RETAIN, write_cycle, number, t0);
  check_eq(number, 1, "first snapshot after reset is number 1");

  // Two pushes in the accesses after the one that fills the queue
  acq_push_ok(0);
  col_wait_running(0, "job 0");
  for (int index = 1; index < 8; index++) acq_push_ok(index);
  acq_write_job(8);
  apb_write(ACQ_JOB_PUSH, 32'h1, refused);
  check(!refused, "eighth queued job accepted");
  apb_write(ACQ_JOB_PUSH, 32'h1, refused);
  check(refused, "push in the access after the queue filled refused");
  apb_write(ACQ_JOB_PUSH, 32'h1, refused);
  check(refused, "second push against the full queue refused");
  acq_queue_status(level, busy);
  check(busy && level == ACQ_QUEUE, $sformatf("full queue (busy %0d, level %0d)", busy, level));

  // K1 pushed from the access after the flush until a place is free
  acq_write_job(9);
  reg_write(ACQ_ABORT, COL_ABORT | COL_FLUSH);
  attempts = 0;
  do begin
    apb_write(ACQ_JOB_PUSH, 32'h1, refused);
    if (attempts == 0) check(refused, "push in the access after the flush finds the queue full of flushed jobs");
    attempts++;
  end while (refused && attempts < 1000);
  check(!refused, "K1 accepted once a flushed job has ended");
  $display("K1 accepted at push %0d after the flush", attempts);
  acq_push_ok(10);
  col_next_records(11, COL_SEARCH_LIMIT, "flush of a full queue", taken);
  if (taken.size() == 11) begin
    col_check_aborted_running(taken[0], acq_job_tag(0), 1, "running job 0");
    for (int index = 1; index < 9; index++)
      col_check_bare(taken[index], acq_job_tag(index), ACQ_STATUS_ABORTED, 1, $sformatf("flushed job %0d", index));
    check_eq(taken[9][0][23:16], acq_job_tag(9), "K1 after the flushed jobs");
    check_eq(taken[10][0][23:16], acq_job_tag(10), "K2 after K1");
  end

  // X in the accesses before and after a flush
  col_wait_idle(COL_RECORD_LIMIT, "K1 and K2");
  acq_push_ok(11);
  col_wait_running(0, "L");
  acq_push_ok(12);
  acq_push_ok(13);
  acq_write_job(14);
  apb_write(ACQ_JOB_PUSH, 32'h1, refused);
  check(!refused, "X before the flush accepted");
  reg_write(ACQ_ABORT, COL_ABORT | COL_FLUSH);
  apb_write(ACQ_JOB_PUSH, 32'h1, refused);
  check(!refused, "X in the access after the flush accepted");
  col_next_records(5, COL_SEARCH_LIMIT, "flush between two pushes of X", taken);
  if (taken.size() == 5) begin
    col_check_aborted_running(taken[0], acq_job_tag(11), 1, "running job L");
    col_check_bare(taken[1], acq_job_tag(12), ACQ_STATUS_ABORTED, 1, "flushed Q1");
    col_check_bare(taken[2], acq_job_tag(13), ACQ_STATUS_ABORTED, 1, "flushed Q2");
    col_check_bare(taken[3], acq_job_tag(14), ACQ_STATUS_ABORTED, 1, "X pushed before the flush");
    check_eq(taken[4][0][23:16], acq_job_tag(14), "X pushed after the flush is kept");
  end

  // K4 in the access after a flush without ABORT
  col_wait_idle(COL_RECORD_LIMIT, "X");
  acq_push_ok(15);
  col_wait_running(0, "S0");
  acq_push_ok(16);
  acq_push_ok(17);
  acq_write_job(18);
  reg_write(ACQ_ABORT, COL_FLUSH);
  apb_write(ACQ_JOB_PUSH, 32'h1, refused);
  check(!refused, "K4 in the access after a flush without ABORT accepted");
  col_next_records(4, COL_SEARCH_LIMIT, "flush without ABORT", taken);
  if (taken.size() == 4) begin
    col_check_bare(taken[0], acq_job_tag(16), ACQ_STATUS_ABORTED, 1, "flushed Q3");
    col_check_bare(taken[1], acq_job_tag(17), ACQ_STATUS_ABORTED, 1, "flushed Q4");
    check_eq(taken[2][0][23:16], acq_job_tag(15), "S0 ends after the flushed jobs");
    check_eq(taken[3][0][23:16], acq_job_tag(18), "K4 after S0");
  end
  col_wait_idle(COL_RECORD_LIMIT, "end of the jobs");
  acq_collect();
  acq_probe_on = 1'b0;

  // Searched jobs against the model. X has two records, so its kept one
  // is compared here.
  acq_obs_jobs = '{9, 10, 15, 18, 14};
  acq_obs_snap = '{1, 1, 1, 1, 1};
  aborted      = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b0};
  snapshots    = '{1};
  times        = '{t0};
  acq_expect(snapshots, times, aborted);
  begin
    record_words_t list[$];
    col_acq_list(list);
    if (list.size() >= 16) col_compare_model(list[15], 14, "X pushed after the flush");
  end
  acq_obs_jobs = '{9, 10, 15, 18};
  acq_obs_snap = '{1, 1, 1, 1};
  aborted      = '{1'b0, 1'b0, 1'b0, 1'b0};
  acq_compare(aborted);
  col_no_more_records("end of the test");
  cab_finish();
endtask

// ---------------------------------------------------------------------------
// Capture aborts against pushes
// ---------------------------------------------------------------------------
// J (FRESH = 0) is pushed a number of cycles before a capture abort of a
// waiting timed capture, with ACQ_KEEP 0 and 1. The shortest lead is that
// of the next access, three cycles. J ends aborted if it runs in the action
// cycle and rejected if it still waits there, so the outcome changes at
// most once as the lead grows. The access after the abort holds a capture
// or a second push of J, which names the aborted snapshot and is rejected.
// The capture must be refused exactly when J is still queued or running in
// its access cycle, which the write monitor takes from the job status port
// of mnm_acqctl (BUSY and QUEUE_LEVEL, as ACQ_STATUS reads them) and not
// from the refusal. An accepted capture takes the next number and is
// withdrawn by a capture abort in the next access, so SNAP_ID names it
// only if it had started.
//
// F (FRESH = 1) is then pushed ahead of a capture abort with nothing else
// requested. F runs normally when its capture is not yet requested in the
// action cycle, and otherwise its capture is dropped while it waits or
// stopped once it runs. The outcome only moves in that order as the lead
// grows.
task automatic col_abort_sweep_host(input bit keep, inout int unsigned requested, inout int unsigned started,
                                    inout int unsigned stopped);
  int              leads[$] = '{3, 4, 6, 8, 12, 20, 40, 80};
  bit              ran[$];
  int              changes;
  logic [31:0]     value;
  longint unsigned now;
  longint unsigned push_cycle;
  bit              refused;
  acq_status_t     status;
  bit              job_left;
  record_words_t   taken[$];

  reg_read(COL_PWR_CTRL, value);
  value[COL_ACQ_KEEP] = keep;
  reg_write(COL_PWR_CTRL, value);
  core_cycles(500);

  foreach (leads[point]) begin
    string       what;
    int unsigned tag;
    int unsigned id;
    bit          valid;
    bit          capturing;
    bit          capture_after;
    bit          accepted;
    int unsigned snapshot;
    what          = $sformatf("ACQ_KEEP %0d, J pushed %0d cycles before the capture abort", keep, leads[point]);
    capture_after = point % 2 == 0;
    accepted      = 1'b0;
    requested++;
    snapshot = requested;
    tag = col_next_tag();
    col_write_job(0, tag);
    acq_read_time(now);
    cab_set_time((now + 4 * COL_SLOTS_PER_MS) & ~longint'(7));
    reg_write(ACQ_SNAP_CTRL, COL_SNAP_AT_TIME);

    reg_write(ACQ_JOB_PUSH, 32'h1);
    push_cycle = col_write_cycle[ACQ_JOB_PUSH];
    col_align(push_cycle + leads[point], what);
    reg_write(ACQ_ABORT, COL_CAPTURE_ABORT);
    check_eq(col_write_cycle[ACQ_ABORT] - push_cycle, leads[point], {what, ": abort access after the push"});
    if (capture_after) begin
      apb_write(ACQ_SNAP_CTRL, COL_SNAP_NOW, refused);
      check_eq(col_write_cycle[ACQ_SNAP_CTRL] - col_write_cycle[ACQ_ABORT], 3,
               {what, ": capture in the access after the abort"});
      status   = col_write_acq_status[ACQ_SNAP_CTRL];
      job_left = status.busy || status.queue_level != 0;
      check_eq(status.capturing, 0, {what, ": CAPTURING in the access cycle of the capture"});
      check_eq(refused, job_left, $sformatf("%s: capture %s with BUSY %0d and QUEUE_LEVEL %0d in its access cycle",
                                            what, col_pick(job_left, "refused", "accepted"), status.busy,
                                            status.queue_level));
      $display("%s: capture %s, J %s in its access cycle", what, col_pick(refused, "refused", "accepted"),
               col_pick(job_left, "queued or running", "ended"));
      if (!refused) begin
        accepted = 1'b1;
        requested++;
        reg_write(ACQ_ABORT, COL_CAPTURE_ABORT);
      end
    end else begin
      apb_write(ACQ_JOB_PUSH, 32'h1, refused);
      check(!refused, {what, ": push in the access after the abort accepted"});
    end

    col_next_records(capture_after ? 1 : 2, COL_RECORD_LIMIT, what, taken);
    if (taken.size() >= 1) begin
      ran.push_back(taken[0][0][15:13] == ACQ_STATUS_ABORTED);
      if (ran[$]) col_check_aborted_running(taken[0], tag, snapshot, {what, ", J aborted"});
      else col_check_bare(taken[0], tag, ACQ_STATUS_REJECTED, snapshot, {what, ", J rejected"});
      if (ran[$]) $display("%s: J aborted as the running job", what);
      else $display("%s: J rejected at the head", what);
    end
    if (!capture_after && taken.size() == 2)
      col_check_bare(taken[1], tag, ACQ_STATUS_REJECTED, snapshot, {what, ", J pushed again after the abort"});
    col_wait_idle(COL_RECORD_LIMIT, what);
    col_snapshot_id(id, valid, capturing);
    if (accepted && id == requested) begin
      started = requested;
      stopped++;
      $display("%s: accepted capture stopped while running", what);
    end
    check_eq(id, started, {what, ": SNAP_ID keeps the last started snapshot"});
    check_eq({valid, capturing}, 2'b00, {what, ": SNAP_VALID and CAPTURING"});
    if (accepted) begin
      acq_collect();
      check_eq(cab_capture_events(requested), id == requested,
               {what, ": EVENT CAPTURE records of the accepted capture"});
    end
  end

  changes = 0;
  foreach (ran[point]) if (point > 0 && ran[point] != ran[point-1]) changes++;
  check(changes == 0 || (changes == 1 && ran[$]),
        $sformatf("ACQ_KEEP %0d: J changes at most once, from rejected to aborted, as the lead grows", keep));
endtask

task automatic col_abort_sweep_fresh(inout int unsigned requested, inout int unsigned started);
  int              leads[$] = '{3, 4, 6, 10, 16, 32, 64, 128};
  int              outcome[$];
  int              changes;
  longint unsigned push_cycle;
  record_words_t   taken[$];

  foreach (leads[point]) begin
    string       what;
    int unsigned tag;
    int unsigned id;
    bit          valid;
    bit          capturing;
    int          status;
    what = $sformatf("F pushed %0d cycles before the capture abort", leads[point]);
    requested++;
    tag = col_next_tag();
    col_write_job(1, tag);
    reg_write(ACQ_JOB_PUSH, 32'h1);
    push_cycle = col_write_cycle[ACQ_JOB_PUSH];
    col_align(push_cycle + leads[point], what);
    reg_write(ACQ_ABORT, COL_CAPTURE_ABORT);
    check_eq(col_write_cycle[ACQ_ABORT] - push_cycle, leads[point], {what, ": abort access after the push"});

    col_next_records(1, COL_SEARCH_LIMIT, what, taken);
    if (taken.size() != 1) continue;
    status = taken[0][0][15:13];
    col_snapshot_id(id, valid, capturing);
    check_eq(taken[0][0][23:16], tag, {what, ": TAG"});
    check_eq(taken[0][2][7:0], requested, {what, ": F names the next number"});
    if (status <= COL_STATUS_NOT_DETECTED) begin
      // Not yet requested in the action cycle, so the abort was ignored
      outcome.push_back(0);
      check_eq(id, requested, {what, ", run: SNAP_ID"});
      check(taken[0][2][31:8] > 0, {what, ", run: cycles used"});
      started = requested;
      reg_write(ACQ_ABORT, COL_CAPTURE_ABORT);
    end else begin
      check(status == ACQ_STATUS_ABORTED || status == ACQ_STATUS_REJECTED,
            $sformatf("%s: status %0d aborted or rejected", what, status));
      if (status == ACQ_STATUS_REJECTED) col_check_bare(taken[0], tag, ACQ_STATUS_REJECTED, requested, what);
      check_eq(valid, 0, {what, ": SNAP_VALID after the abort"});
      if (id == requested) begin
        outcome.push_back(2);
        started = requested;
      end else begin
        outcome.push_back(1);
        check_eq(id, started, {what, ", dropped: SNAP_ID keeps the last started snapshot"});
      end
    end
    case (outcome[$])
      0:       $display("%s: F ran on its capture", what);
      1:       $display("%s: capture dropped while waiting", what);
      default: $display("%s: capture stopped while running", what);
    endcase
    col_wait_idle(COL_RECORD_LIMIT, what);
    check_eq(capturing, outcome[$] == 0, {what, ": CAPTURING after the record"});
    acq_collect();
    check_eq(cab_capture_events(requested), outcome[$] != 1, {what, ": EVENT CAPTURE records of its snapshot"});
    core_cycles(100);
  end

  changes = 0;
  foreach (outcome[point]) if (point > 0 && outcome[point] < outcome[point-1]) changes++;
  check(changes == 0, "F moves only from run to dropped to stopped as the lead grows");
endtask

task automatic test_top_collide_capture_abort();
  int unsigned requested;
  int unsigned started;
  int unsigned stopped;

  acq_prepare("top_collide_capture_abort");
  check_eq(acq_jobs.size(), 2, "jobs in the case");
  acq_start_front_end();
  fe_player.repeat_file = 1'b1;
  acq_probe_on = 1'b0;
  sample_power_on = 1'b1;

  requested = 0;
  started   = 0;
  stopped   = 0;
  col_abort_sweep_host(1'b0, requested, started, stopped);
  col_abort_sweep_host(1'b1, requested, started, stopped);
  acq_collect();
  check_eq(cab_event_count(), stopped, "EVENT CAPTURE records, none of the dropped timed captures");
  col_abort_sweep_fresh(requested, started);
  col_no_more_records("end of the test");
  cab_finish();
endtask

// ---------------------------------------------------------------------------
// Pushes and captures next to sleep entry
// ---------------------------------------------------------------------------
// A SLEEP_REQ write is followed in the next accesses by a SLEEP_STATUS read,
// a push or a capture, which ACQ_STOP refuses. Then a push and a capture
// each precede a SLEEP_REQ write by one access. The job ends aborted. The
// capture still waits for SNAP power when entry starts, so it is dropped
// and its number is not given again.
task automatic test_top_collide_sleep();
  logic [31:0]     value;
  bit              error;
  int unsigned     sleeps;
  longint unsigned t0_first;
  longint unsigned t0_third;
  int unsigned     id;
  bit              valid;
  bit              capturing;
  record_words_t   taken[$];

  acq_prepare("top_collide_sleep");
  check_eq(acq_jobs.size(), 3, "jobs in the case");
  acq_start_front_end();
  fe_player.repeat_file = 1'b1;
  acq_probe_on          = 1'b0;
  sample_power_on       = 1'b1;
  tb_clock_may_stop     = 1'b1;
  fe_clk_follows_enable = 1'b1;
  reg_write(COL_SLEEP_TICKS, COL_SLEEP_TICKS_SHORT);
  sleeps = 0;

  // SLEEP_STATUS, then a push
  acq_write_job(0);
  reg_write(COL_SLEEP_REQ, 32'h1);
  apb_read(COL_SLEEP_STATUS, value, error);
  check(!error && value[3:0] != 0, $sformatf("SLEEP_STATUS 0x%08h in the access after SLEEP_REQ", value));
  apb_write(ACQ_JOB_PUSH, 32'h1, error);
  check(error, "push two accesses after SLEEP_REQ refused");
  cab_sleep_until(++sleeps, 200_000, "sleep 1");

  // A push, then a capture
  slp_await_clock();
  reg_write(COL_SLEEP_REQ, 32'h1);
  apb_write(ACQ_JOB_PUSH, 32'h1, error);
  check(error, "push in the access after SLEEP_REQ refused");
  apb_write(ACQ_SNAP_CTRL, COL_SNAP_NOW | COL_SNAP_RETAIN, error);
  check(error, "capture two accesses after SLEEP_REQ refused");
  cab_sleep_until(++sleeps, 200_000, "sleep 2");

  // A capture alone
  slp_await_clock();
  reg_write(COL_SLEEP_REQ, 32'h1);
  apb_write(ACQ_SNAP_CTRL, COL_SNAP_NOW | COL_SNAP_RETAIN, error);
  check(error, "capture in the access after SLEEP_REQ refused");
  reg_read(ACQ_SNAP_CTRL, value);
  check_eq(value, 0, "SNAP_CTRL unchanged by the refused captures");
  cab_sleep_until(++sleeps, 200_000, "sleep 3");
  slp_await_clock();
  col_no_more_records("after the refused pushes");
  col_snapshot_id(id, valid, capturing);
  check_eq(id, 0, "no capture started by the refused writes");

  // A push in the access before SLEEP_REQ, on a retained snapshot that is
  // still being captured. The capture holds ACQ_STOP until an ACQ_ABORT
  // write with CAPTURE stops it.
  reg_write(ACQ_SNAP_CTRL, COL_SNAP_NOW | COL_SNAP_RETAIN);
  col_wait_started(1, "retained snapshot", t0_first);
  acq_write_job(2);
  reg_write(ACQ_JOB_PUSH, 32'h1);
  reg_write(COL_SLEEP_REQ, 32'h1);
  apb_write(ACQ_JOB_PUSH, 32'h1, error);
  check(error, "second push in the access after SLEEP_REQ refused");
  reg_read(COL_SLEEP_STATUS, value);
  check_eq(value[3:0], CAB_ACQ_STOP, "ACQ_STOP held by the running capture");
  apb_write(ACQ_ABORT, COL_CAPTURE_ABORT, error);
  check(!error, "ACQ_ABORT with CAPTURE accepted in ACQ_STOP");
  cab_sleep_until(++sleeps, 200_000, "sleep 4");
  slp_await_clock();
  col_next_records(1, COL_RECORD_LIMIT, "job pushed before SLEEP_REQ", taken);
  if (taken.size() == 1)
    col_check_tag_status(taken[0], acq_job_tag(2), ACQ_STATUS_ABORTED, 1, "job pushed before SLEEP_REQ");
  cab_expect_after("retained snapshot stopped in ACQ_STOP", 1, t0_first);
  reg_write(ACQ_SNAP_CTRL, 32'h0);
  cab_wait_snap_off("RETAIN cleared");

  // A capture in the access before SLEEP_REQ, with SNAP power off
  reg_write(ACQ_SNAP_CTRL, COL_SNAP_NOW);
  reg_write(COL_SLEEP_REQ, 32'h1);
  check_eq(col_write_snap_ack[COL_SLEEP_REQ], 0, "snap_pwr_ack low in the access cycle of SLEEP_REQ");
  cab_sleep_until(++sleeps, 200_000, "sleep 5");
  slp_await_clock();
  cab_expect_after("capture requested before SLEEP_REQ dropped", 1, t0_first);

  // A job of FRESH = 0 names the dropped snapshot, and the next capture
  // takes the number after it.
  acq_push_ok(1);
  col_next_records(1, COL_RECORD_LIMIT, "job on the dropped snapshot", taken);
  if (taken.size() == 1)
    col_check_bare(taken[0], acq_job_tag(1), ACQ_STATUS_REJECTED, 2, "job on the dropped snapshot");
  reg_write(ACQ_SNAP_CTRL, COL_SNAP_NOW);
  col_wait_started(3, "capture after the dropped snapshot", t0_third);
  col_no_more_records("end of the test");
  acq_collect();
  check_eq(cab_capture_events(1), 1, "EVENT CAPTURE records of snapshot 1");
  check_eq(cab_capture_events(2), 0, "EVENT CAPTURE records of the dropped snapshot 2");
  acq_check_capture_event(3, t0_third);
  cab_finish();
endtask

task automatic run_collide_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "top_collide_capture_push":  test_top_collide_capture_push();
    "top_collide_flush":         test_top_collide_flush();
    "top_collide_capture_abort": test_top_collide_capture_abort();
    "top_collide_sleep":         test_top_collide_sleep();
    default: run_collide_reacq_test(name, known);
  endcase
endtask
