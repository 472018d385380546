// =============================================================================
// tests_acq.svh : top-level tests, acq area
// =============================================================================

// ---------------------------------------------------------------------------
// Registers and fields
// ---------------------------------------------------------------------------
localparam logic [11:0] ACQ_CTRL          = 12'h004;
localparam logic [11:0] ACQ_IRQ_STATUS    = 12'h00C;
localparam logic [11:0] ACQ_FE_GAPS       = 12'h05C;
localparam logic [11:0] ACQ_FE_START_LO   = 12'h068;
localparam logic [11:0] ACQ_RXTIME_LO     = 12'h080;
localparam logic [11:0] ACQ_RXTIME_HI     = 12'h084;
localparam logic [11:0] ACQ_JOB_PRN       = 12'h100;
localparam logic [11:0] ACQ_JOB_PUSH      = 12'h11C;
localparam logic [11:0] ACQ_STATUS        = 12'h120;
localparam logic [11:0] ACQ_ABORT         = 12'h124;
localparam logic [11:0] ACQ_SNAP_CTRL     = 12'h128;
localparam logic [11:0] ACQ_SNAP_T0_LO    = 12'h134;
localparam logic [11:0] ACQ_SNAP_T0_HI    = 12'h138;
localparam logic [11:0] ACQ_JOB_FOLD      = 12'h140;
localparam logic [11:0] ACQ_MRING_WPTR    = 12'h30C;

localparam logic [31:0] ACQ_RING_BASE     = 32'h1000_0000;
localparam int unsigned ACQ_RING_SIZE     = 256;
localparam int unsigned ACQ_JOB_WORDS     = 8;
localparam int unsigned ACQ_JOB_FOLD_WORD = 7;
localparam int unsigned ACQ_QUEUE         = 8;
localparam int unsigned ACQ_SNAP_SAMPLES  = 40920;
localparam int unsigned ACQ_PASS_BLOCKS   = 8;
localparam int unsigned ACQ_BUDGET_CYCLES = 24_000_000;
localparam int unsigned ACQ_POLL_CYCLES   = 1000;

localparam int unsigned ACQ_STATUS_DETECTED = 0;
localparam int unsigned ACQ_STATUS_ABORTED  = 2;
localparam int unsigned ACQ_STATUS_REJECTED = 3;

// ---------------------------------------------------------------------------
// Test state
// ---------------------------------------------------------------------------
typedef logic [31:0] acq_job_words_t[ACQ_JOB_WORDS];

string           acq_case;
string           acq_dir;
acq_job_words_t  acq_jobs[$];
record_words_t   acq_records[$];
int unsigned     acq_record_seq_errors;
int              acq_last_seq = -1;
longint unsigned acq_fe_gaps;

// Snapshot samples seen at the sample path output, by index
logic [3:0]      acq_probe[longint unsigned];
bit              acq_probe_on = 1'b0;
longint unsigned acq_probe_limit = '1;

always @(posedge core_clk) begin
  if (acq_probe_on && dut.fe_snap_sample.valid && longint'(dut.fe_snap_index) < acq_probe_limit)
    acq_probe[longint'(dut.fe_snap_index)] = dut.fe_snap_sample.sample;
end

// Write responses, for the cycle at which the last record is in memory
longint unsigned acq_b_count = 0;
longint unsigned acq_b_cycle = 0;

always @(posedge core_clk) begin
  if (bvalid && bready) begin
    acq_b_count <= acq_b_count + 1;
    acq_b_cycle <= cycle;
  end
end

// ---------------------------------------------------------------------------
// Model and files
// ---------------------------------------------------------------------------
task automatic acq_model(input string arguments);
  int status;
  status = $system($sformatf("PYTHONPATH=dv/model python3 -m mnm_model.acq %s >> %s/model.log 2>&1", arguments,
                             acq_dir));
  check(status == 0, $sformatf("model command '%s' failed, see %s/model.log", arguments, acq_dir));
endtask

task automatic acq_prepare(input string name);
  int fd;
  int count;
  if (!$value$plusargs("case=%s", acq_case)) acq_case = name;
  if (!$value$plusargs("work=%s", acq_dir)) acq_dir = {"build/tests/acq/", name};
  void'($system({"mkdir -p ", acq_dir, " && rm -f ", acq_dir, "/*.txt ", acq_dir, "/*.hex ", acq_dir, "/model.log"}));
  acq_model($sformatf("top --case dv/tests/cases/%s.txt --out %s", acq_case, acq_dir));

  fd = $fopen({acq_dir, "/jobs.txt"}, "r");
  check(fd != 0, "jobs.txt written by the model");
  if (fd == 0) return;
  while (!$feof(fd)) begin
    acq_job_words_t words;
    count = $fscanf(fd, "%h %h %h %h %h %h %h %h\n", words[0], words[1], words[2], words[3], words[4], words[5],
                    words[6], words[7]);
    if (count != ACQ_JOB_WORDS) break;
    acq_jobs.push_back(words);
  end
  $fclose(fd);

  count = fe_player.load({acq_dir, "/sky.bin"});
  check(count > 0, "sky file loaded");
endtask

function automatic int unsigned acq_job_tag(input int index);
  return acq_jobs[index][0][23:16];
endfunction

function automatic longint unsigned acq_job_samples(input int index);
  return longint'(acq_jobs[index][3][7:0]) * ACQ_PASS_BLOCKS * acq_jobs[index][4][14:0] * acq_jobs[index][4][23:16];
endfunction

// ---------------------------------------------------------------------------
// Front end and capture
// ---------------------------------------------------------------------------
task automatic acq_read_time(output longint unsigned value);
  logic [31:0] low, high;
  reg_read(ACQ_RXTIME_LO, low);
  reg_read(ACQ_RXTIME_HI, high);
  value = {high[15:0], low};
endtask

// Every slot before the file is a gap, so FE_GAPS read while the file plays
// tells the model where the file starts.
task automatic acq_start_front_end();
  logic [31:0] value, again;
  ring_setup(RING_MEAS, ACQ_RING_BASE, ACQ_RING_SIZE);
  // The host port monitors check every burst against the rings they know.
  host_ring_base_addr[0] = ACQ_RING_BASE;
  host_ring_size[0]      = ACQ_RING_SIZE;
  reg_write(ACQ_CTRL, 32'h1);
  do begin
    core_cycles(50);
    reg_read(ACQ_FE_START_LO, value);
  end while (value == 0);
  acq_probe_on = 1'b1;
  fe_player.start();
  core_cycles(4000);
  reg_read(ACQ_FE_GAPS, value);
  core_cycles(2000);
  reg_read(ACQ_FE_GAPS, again);
  check_eq(again, value, "FE_GAPS steady while the file plays");
  acq_fe_gaps = value;
endtask

// Capture now, and return the write cycle, the snapshot number and its time.
task automatic acq_capture(input logic [31:0] control, output longint unsigned write_cycle,
                           output int unsigned number, output longint unsigned t0);
  longint unsigned time_before, time_seen;
  logic [31:0] status, low, high;
  acq_read_time(time_before);
  reg_write(ACQ_SNAP_CTRL, control);
  write_cycle = cycle;
  do begin
    core_cycles(20);
    reg_read(ACQ_STATUS, status);
  end while (!status[6]);
  acq_read_time(time_seen);
  reg_read(ACQ_SNAP_T0_LO, low);
  reg_read(ACQ_SNAP_T0_HI, high);
  t0     = {high[15:0], low};
  number = high[31:24];
  check_eq(status[15:8], number, "ACQ_STATUS.SNAP_ID against SNAP_T0_HI");
  check(t0 % 8 == 0, $sformatf("snapshot time %0d is a snapshot sample boundary", t0));
  check(t0 > time_before && t0 <= time_seen + 8,
        $sformatf("snapshot time %0d lies after the capture write (%0d) and by SNAP_VALID (%0d)", t0, time_before, time_seen));
endtask

// ---------------------------------------------------------------------------
// Jobs and records
// ---------------------------------------------------------------------------
// JOB_FOLD is written for fold jobs alone, so other jobs run on a block
// without the register
task automatic acq_write_job(input int index);
  for (int word = 0; word < ACQ_JOB_FOLD_WORD; word++) reg_write(ACQ_JOB_PRN + 12'(4 * word), acq_jobs[index][word]);
  if (acq_jobs[index][5][1:0] == 2'd2) reg_write(ACQ_JOB_FOLD, acq_jobs[index][ACQ_JOB_FOLD_WORD]);
endtask

task automatic acq_push(input int index, output bit refused);
  acq_write_job(index);
  apb_write(ACQ_JOB_PUSH, 32'h1, refused);
endtask

task automatic acq_push_ok(input int index);
  bit refused;
  acq_push(index, refused);
  check(!refused, $sformatf("push of job %0d accepted", index));
endtask

task automatic acq_queue_status(output int unsigned level, output bit busy);
  logic [31:0] value;
  reg_read(ACQ_STATUS, value);
  level = value[3:0];
  busy  = value[4];
endtask

// Read new records from the measurement ring and check SEQ.
task automatic acq_collect();
  record_words_t fresh[$];
  ring_drain(RING_MEAS, fresh);
  foreach (fresh[i]) begin
    int seq;
    seq = fresh[i][0][31:24];
    if (acq_last_seq >= 0) check_eq(seq, (acq_last_seq + 1) % 256, "record SEQ steps by one");
    acq_last_seq = seq;
    acq_records.push_back(fresh[i]);
  end
endtask

function automatic int acq_count(input logic [7:0] record_type);
  int total;
  total = 0;
  foreach (acq_records[i]) if (acq_records[i][0][7:0] == record_type) total++;
  return total;
endfunction

task automatic acq_wait_records(input int acq_total, input longint unsigned limit);
  longint unsigned start;
  start = cycle;
  acq_collect();
  while (acq_count(8'h05) < acq_total && cycle - start < limit) begin
    core_cycles(ACQ_POLL_CYCLES);
    acq_collect();
  end
  check(acq_count(8'h05) >= acq_total, $sformatf("%0d ACQ records within %0d cycles, %0d seen", acq_total, limit,
                                                  acq_count(8'h05)));
endtask

function automatic int acq_find_record(input int unsigned tag);
  int found;
  found = -1;
  foreach (acq_records[i]) begin
    if (acq_records[i][0][7:0] == 8'h05 && acq_records[i][0][23:16] == tag) begin
      if (found >= 0) return -2;
      found = i;
    end
  end
  return found;
endfunction

// EVENT CAPTURE of a snapshot, against the registers read at capture
task automatic acq_check_capture_event(input int unsigned number, input longint unsigned t0);
  int found;
  found = 0;
  foreach (acq_records[i]) begin
    if (acq_records[i][0][7:0] == 8'h06 && acq_records[i][1][7:0] == 8'h02 && acq_records[i][4][7:0] == number) begin
      found++;
      check_eq({acq_records[i][3][15:0], acq_records[i][2]}, t0, $sformatf("EVENT CAPTURE time of snapshot %0d", number));
      check_eq(acq_records[i][0][23:8], 0, "EVENT header channel and tag");
    end
  end
  check_eq(found, 1, $sformatf("EVENT CAPTURE records of snapshot %0d", number));
endtask

// ---------------------------------------------------------------------------
// Expected records from the model
// ---------------------------------------------------------------------------
int unsigned acq_obs_jobs[$];
int unsigned acq_obs_snap[$];

task automatic acq_observe_snapshot(input int unsigned number, input longint unsigned t0, input int fd);
  int hex;
  $fdisplay(fd, "snapshot %0d %0d", number, t0);
  hex = $fopen($sformatf("%s/probe_%0d.hex", acq_dir, number), "w");
  for (longint unsigned m = t0 / 8; m < t0 / 8 + ACQ_SNAP_SAMPLES && acq_probe.exists(m); m++) begin
    $fdisplay(hex, "%h", acq_probe[m]);
  end
  $fclose(hex);
  check(acq_probe.exists(t0 / 8), $sformatf("sample path output seen at snapshot %0d sample 0", number));
endtask

// The jobs to check and the snapshot each names are in acq_obs_jobs and
// acq_obs_snap. The model skips the search of jobs that will be aborted.
task automatic acq_expect(input int unsigned snapshots[$], input longint unsigned times[$], input bit aborted[$]);
  int fd;
  fd = $fopen({acq_dir, "/observe.txt"}, "w");
  $fdisplay(fd, "fe_gaps %0d", acq_fe_gaps);
  foreach (snapshots[i]) acq_observe_snapshot(snapshots[i], times[i], fd);
  foreach (acq_obs_jobs[i]) $fdisplay(fd, "job %0d %0d 1 %0d", acq_obs_jobs[i], acq_obs_snap[i], aborted[i]);
  $fclose(fd);
  acq_model($sformatf("expect --case dv/tests/cases/%s.txt --dir %s", acq_case, acq_dir));
endtask

// Compare the record of every listed job with the model. Aborted jobs are
// compared on status, tag and snapshot only, and the cycle count is checked
// against the pass samples it must at least contain.
task automatic acq_compare(input bit aborted[$]);
  int fd;
  int count;
  string kind;
  int index;
  record_words_t want;
  record_words_t expected_by_job[int];
  fd = $fopen({acq_dir, "/expected.txt"}, "r");
  check(fd != 0, "expected.txt written by the model");
  if (fd == 0) return;
  while (!$feof(fd)) begin
    count = $fscanf(fd, "%s", kind);
    if (count != 1) break;
    if (kind == "record") begin
      count = $fscanf(fd, "%d %h %h %h %h %h %h %h %h\n", index, want[0], want[1], want[2], want[3], want[4],
                      want[5], want[6], want[7]);
      if (count == 9) expected_by_job[index] = want;
    end else begin
      void'($fgets(kind, fd));
    end
  end
  $fclose(fd);

  foreach (acq_obs_jobs[i]) begin
    int job;
    int found;
    record_words_t seen;
    string name;
    job  = acq_obs_jobs[i];
    name = $sformatf("job %0d (tag 0x%02h)", job, acq_job_tag(job));
    found = acq_find_record(acq_job_tag(job));
    check(found >= 0, $sformatf("%s: exactly one ACQ record (%0d)", name, found));
    if (found < 0) continue;
    seen = acq_records[found];
    if (aborted[i]) begin
      check_eq(seen[0][15:13], ACQ_STATUS_ABORTED, {name, " status"});
      check_eq(seen[2][7:0], acq_obs_snap[i], {name, " snapshot"});
      continue;
    end
    if (!expected_by_job.exists(job)) begin
      check(1'b0, {name, ": no expected record from the model"});
      continue;
    end
    want = expected_by_job[job];
    check_eq(seen[0][23:0], want[0][23:0], {name, " word 0 (type, status, tag)"});
    if (want[0][15:13] == ACQ_STATUS_REJECTED) begin
      check_eq(seen[2][7:0], want[2][7:0], {name, " snapshot"});
      continue;
    end
    check_eq(seen[1], want[1], {name, " word 1 (phase, bin, segments, step)"});
    check_eq(seen[2][7:0], want[2][7:0], {name, " snapshot"});
    check(seen[2][31:8] >= acq_job_samples(job) || acq_job_samples(job) > 24'hFFFFFF || acq_jobs[job][5][1:0] != 0,
          $sformatf("%s: %0d cycles used, at least %0d pass samples", name, seen[2][31:8], acq_job_samples(job)));
    for (int word = 3; word < 8; word++) check_eq(seen[word], want[word], $sformatf("%s E%0d", name, word - 2));
  end
endtask

// ---------------------------------------------------------------------------
// Search of a four-satellite sky
// ---------------------------------------------------------------------------
task automatic test_top_acq_search();
  longint unsigned write_cycle, t0;
  int unsigned number;
  int unsigned snapshots[$];
  longint unsigned times[$];
  bit aborted[$];
  logic [31:0] irq_status;
  int order[$];

  acq_prepare("top_acq_search");
  acq_start_front_end();
  acq_capture(32'h1, write_cycle, number, t0);
  check_eq(number, 1, "first snapshot after reset is number 1");

  foreach (acq_jobs[index]) begin
    acq_push_ok(index);
    acq_obs_jobs.push_back(index);
    acq_obs_snap.push_back(number);
    aborted.push_back(1'b0);
  end
  acq_wait_records(acq_jobs.size(), 4_000_000);
  core_cycles(ACQ_POLL_CYCLES);
  acq_collect();
  acq_probe_on = 1'b0;

  acq_check_capture_event(number, t0);
  snapshots.push_back(number);
  times.push_back(t0);
  acq_expect(snapshots, times, aborted);
  acq_compare(aborted);

  // Jobs end in push order
  foreach (acq_records[i]) if (acq_records[i][0][7:0] == 8'h05) order.push_back(acq_records[i][0][23:16]);
  foreach (order[i]) if (i < acq_jobs.size()) check_eq(order[i], acq_job_tag(i), "ACQ records in push order");
  check_eq(acq_count(8'h05), acq_jobs.size(), "ACQ records in the ring");

  reg_read(ACQ_IRQ_STATUS, irq_status);
  check(irq_status[6], "ACQ_DONE cause set");
endtask

// ---------------------------------------------------------------------------
// Queue: fresh capture, overtaking, full queue, abort and flush
// ---------------------------------------------------------------------------
// Jobs 0 to 5 are J0, R1, F, J1, R2, J2 (R1 and R2 are rejected, F asks for
// a fresh capture). Jobs 6 to 15 are long jobs L0 to L9.
task automatic test_top_acq_queue();
  longint unsigned write_cycle, t0_first, t0_second;
  int unsigned first, second;
  int unsigned snapshots[$];
  longint unsigned times[$];
  bit aborted[$];
  int unsigned level;
  bit busy;
  bit refused;
  int order[$];
  int searched[$];
  int records_before;

  acq_prepare("top_acq_queue");
  check_eq(acq_jobs.size(), 16, "jobs in the case");
  acq_start_front_end();

  // Retain keeps the fresh snapshot valid for the long jobs after it.
  acq_capture(32'h5, write_cycle, first, t0_first);
  check_eq(first, 1, "first snapshot after reset is number 1");
  for (int index = 0; index < 6; index++) begin
    acq_push_ok(index);
    acq_obs_jobs.push_back(index);
    acq_obs_snap.push_back(index < 2 ? first : (first + 1) % 256);
    aborted.push_back(1'b0);
  end
  acq_wait_records(6, 3_000_000);

  // The fresh capture is the next snapshot
  core_cycles(ACQ_POLL_CYCLES);
  acq_collect();
  second = (first + 1) % 256;
  t0_second = 0;
  foreach (acq_records[i]) begin
    if (acq_records[i][0][7:0] == 8'h06 && acq_records[i][1][7:0] == 8'h02 && acq_records[i][4][7:0] == second)
      t0_second = {acq_records[i][3][15:0], acq_records[i][2]};
  end
  check(t0_second > t0_first, "EVENT CAPTURE of the fresh snapshot after the first");
  acq_check_capture_event(first, t0_first);
  acq_check_capture_event(second, t0_second);

  // Searched jobs end in push order
  searched = '{0, 2, 3, 5};
  foreach (acq_records[i]) begin
    if (acq_records[i][0][7:0] == 8'h05 && acq_records[i][0][15:13] != ACQ_STATUS_REJECTED)
      order.push_back(acq_records[i][0][23:16]);
  end
  check_eq(order.size(), searched.size(), "searched jobs with a record");
  foreach (order[i]) if (i < searched.size()) check_eq(order[i], acq_job_tag(searched[i]), "search order");

  // Eight queued behind a running job, then a refusal
  acq_push_ok(6);
  acq_obs_jobs.push_back(6);
  acq_obs_snap.push_back(second);
  aborted.push_back(1'b1);
  do begin
    core_cycles(20);
    acq_queue_status(level, busy);
  end while (!(busy && level == 0));
  for (int index = 7; index < 15; index++) begin
    acq_push_ok(index);
    acq_obs_jobs.push_back(index);
    acq_obs_snap.push_back(second);
    aborted.push_back(1'b1);
    acq_queue_status(level, busy);
    check_eq(level, index - 6, "QUEUE_LEVEL after a push");
  end
  acq_push(15, refused);
  check(refused, "push with eight jobs queued refused");
  acq_queue_status(level, busy);
  check_eq(level, ACQ_QUEUE, "QUEUE_LEVEL after the refused push");
  apb_write(ACQ_SNAP_CTRL, 32'h5, refused);
  check(refused, "capture refused while jobs are queued");

  // Abort ends L0 and L1 starts, then abort with flush ends the rest.
  records_before = acq_count(8'h05);
  reg_write(ACQ_ABORT, 32'h1);
  acq_wait_records(records_before + 1, 200_000);
  core_cycles(200);
  acq_queue_status(level, busy);
  check(busy && level == ACQ_QUEUE - 1, $sformatf("after the abort L1 runs (busy %0d, level %0d)", busy, level));
  reg_write(ACQ_ABORT, 32'h3);
  acq_wait_records(records_before + 9, 200_000);
  core_cycles(2 * ACQ_POLL_CYCLES);
  acq_collect();
  acq_queue_status(level, busy);
  check(!busy && level == 0, "queue empty after the flush");
  check(acq_find_record(acq_job_tag(15)) == -1, "refused job has no record");

  order.delete();
  foreach (acq_records[i]) begin
    if (acq_records[i][0][7:0] == 8'h05 && acq_records[i][0][15:13] == ACQ_STATUS_ABORTED)
      order.push_back(acq_records[i][0][23:16]);
  end
  check_eq(order.size(), 9, "aborted records");
  foreach (order[i]) if (i < 9) check_eq(order[i], acq_job_tag(6 + i), "aborted records in queue order");

  // An abort with nothing running is ignored.
  records_before = acq_count(8'h05);
  reg_write(ACQ_ABORT, 32'h1);
  core_cycles(3 * ACQ_POLL_CYCLES);
  acq_collect();
  check_eq(acq_count(8'h05), records_before, "abort with no job gives no record");
  acq_probe_on = 1'b0;

  snapshots = '{first, second};
  times     = '{t0_first, t0_second};
  acq_expect(snapshots, times, aborted);
  acq_compare(aborted);
endtask

// ---------------------------------------------------------------------------
// Cold search budget
// ---------------------------------------------------------------------------
task automatic test_top_acq_budget();
  longint unsigned write_cycle, t0;
  int unsigned number;
  int unsigned snapshots[$];
  longint unsigned times[$];
  bit aborted[$];
  int unsigned level;
  bit busy;
  int next;
  longint unsigned responses_before;
  longint unsigned elapsed;

  acq_prepare("top_acq_budget");
  check_eq(acq_jobs.size(), 32, "jobs in the case");
  acq_start_front_end();
  responses_before = acq_b_count;
  acq_capture(32'h1, write_cycle, number, t0);
  acq_probe_limit = t0 / 8 + ACQ_SNAP_SAMPLES;

  // Push as the queue allows
  next = 0;
  while (next < acq_jobs.size()) begin
    acq_queue_status(level, busy);
    if (level < ACQ_QUEUE) begin
      acq_push_ok(next);
      acq_obs_jobs.push_back(next);
      acq_obs_snap.push_back(number);
      aborted.push_back(1'b0);
      next++;
    end else begin
      core_cycles(200);
    end
  end

  // One EVENT CAPTURE and one ACQ record per job
  while (acq_b_count - responses_before < acq_jobs.size() + 1 && cycle - write_cycle < 2 * ACQ_BUDGET_CYCLES)
    core_cycles(ACQ_POLL_CYCLES);
  elapsed = acq_b_cycle - write_cycle;
  $display("cold search: %0d cycles from the SNAP_CTRL write to the last record in memory", elapsed);
  check(acq_b_count - responses_before == acq_jobs.size() + 1, "every record written");
  check(elapsed <= ACQ_BUDGET_CYCLES, $sformatf("cold search of %0d cycles within %0d", elapsed, ACQ_BUDGET_CYCLES));

  acq_collect();
  acq_probe_on = 1'b0;
  acq_check_capture_event(number, t0);
  snapshots.push_back(number);
  times.push_back(t0);
  acq_expect(snapshots, times, aborted);
  acq_compare(aborted);
endtask

// ---------------------------------------------------------------------------
// Two-step and fold jobs on a four-satellite sky
// ---------------------------------------------------------------------------
task automatic test_top_acq_modes();
  longint unsigned write_cycle, t0;
  int unsigned number;
  int unsigned snapshots[$];
  longint unsigned times[$];
  bit aborted[$];
  int order[$];

  acq_prepare("top_acq_modes");
  acq_start_front_end();
  acq_capture(32'h1, write_cycle, number, t0);
  check_eq(number, 1, "first snapshot after reset is number 1");

  foreach (acq_jobs[index]) begin
    acq_push_ok(index);
    acq_obs_jobs.push_back(index);
    acq_obs_snap.push_back(number);
    aborted.push_back(1'b0);
  end
  acq_wait_records(acq_jobs.size(), 3_000_000);
  core_cycles(ACQ_POLL_CYCLES);
  acq_collect();
  acq_probe_on = 1'b0;

  acq_check_capture_event(number, t0);
  snapshots.push_back(number);
  times.push_back(t0);
  acq_expect(snapshots, times, aborted);
  acq_compare(aborted);

  foreach (acq_records[i]) if (acq_records[i][0][7:0] == 8'h05) order.push_back(acq_records[i][0][23:16]);
  foreach (order[i]) if (i < acq_jobs.size()) check_eq(order[i], acq_job_tag(i), "ACQ records in push order");
  check_eq(acq_count(8'h05), acq_jobs.size(), "ACQ records in the ring");
endtask

task automatic run_acq_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "top_acq_search": test_top_acq_search();
    "top_acq_queue":  test_top_acq_queue();
    "top_acq_budget": test_top_acq_budget();
    "top_acq_modes":  test_top_acq_modes();
    default: known = 1'b0;
  endcase
endtask
