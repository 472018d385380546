// =============================================================================
// tb_acqctl_capture_abort.svh : capture abort against the jobs that wait on it
// =============================================================================

// Host capture without waiting for its start
task automatic host_capture_request();
  @(posedge clk);
  if (capture_refuse) begin
    fail("host capture refused with nothing queued");
  end
  newest_snapshot = newest_snapshot + 1'b1;
  expected_capture_id = newest_snapshot;
  expected_capture_at_time = 1'b0;
  host_capture <= 1'b1;
  @(posedge clk);
  host_capture <= 1'b0;
endtask

// The strobe is high in the action cycle, and the task returns in the
// middle of the cycle after it, where the first APB access could follow
task automatic strobe_capture_abort(input logic with_flush);
  @(posedge clk);
  host_capture_abort <= 1'b1;
  host_flush         <= with_flush;
  @(posedge clk);
  host_capture_abort <= 1'b0;
  host_flush         <= 1'b0;
  @(negedge clk);
endtask

task automatic check_capture_dropped(input string what);
  if (status.capturing || status.snapshot_valid) begin
    fail($sformatf("%s: capturing %0b snapshot valid %0b after the abort", what, status.capturing,
                   status.snapshot_valid));
  end
endtask

task automatic run_capture_abort();
  acq_job_t        job;
  acq_job_t        next_job;
  int              first_tag;
  int unsigned     captures_before;
  longint unsigned stopped;

  snap_cfg.retain <= 1'b1;

  // A waiting capture with a job running on its snapshot, two queued and a
  // fresh-capture job behind them
  $display("[%0d] abort of a waiting capture", cycle);
  host_capture_request();
  job = random_job(4'd3);
  push_job(job, ACQ_DETECTED);
  first_tag = tag_of_last_push();
  push_job(random_job(4'd1), ACQ_REJECTED);
  push_job(random_job(4'd0), ACQ_REJECTED);
  job = random_job(4'd3);
  job.fresh_capture = 1'b1;
  push_job(job, ACQ_DETECTED);
  wait (status.busy);
  if (!snap_status.capturing || snap_status.valid) begin
    fail("capture not waiting at the abort");
  end
  expect_aborted(first_tag);
  expected_capture_id = newest_snapshot;
  strobe_capture_abort(1'b0);
  check_capture_dropped("waiting capture");
  if (!capture_refuse) begin
    fail("host capture accepted with jobs outstanding");
  end
  wait_all_records();
  captured_snapshot = newest_snapshot;

  // A running capture read by a short job, with the next job taken and one
  // queued. The short job may end before the abort acts. The capture of the
  // fresh-capture job can outlast its search, and a host capture is refused
  // until it ends.
  $display("[%0d] abort of a running capture with the next job taken", cycle);
  wait (!snap_status.capturing);
  host_capture_now();
  job = short_job();
  push_job(job, ACQ_DETECTED);
  may_abort[tag_of_last_push()] = 1'b1;
  next_job = random_job(4'd3);
  push_job(next_job, ACQ_DETECTED);
  first_tag = tag_of_last_push();
  push_job(random_job(4'd1), ACQ_REJECTED);
  wait_first_pass(next_job.g2_init);
  if (!snap_status.capturing) begin
    fail("capture over before the abort");
  end
  expect_aborted(first_tag);
  strobe_capture_abort(1'b0);
  check_capture_dropped("running capture");

  // A job without a fresh capture pushed after the abort names the aborted
  // snapshot
  push_job(random_job(4'd0), ACQ_REJECTED);
  wait_all_records();

  // A capture in the first access after an abort that found no job
  $display("[%0d] capture in the first access after the abort", cycle);
  host_capture_request();
  wait_cycles(20);
  strobe_capture_abort(1'b0);
  check_capture_dropped("waiting host capture");
  if (capture_refuse) begin
    fail("host capture refused in the first access after the abort");
  end
  newest_snapshot = newest_snapshot + 1'b1;
  expected_capture_id = newest_snapshot;
  @(posedge clk);
  host_capture <= 1'b1;
  @(posedge clk);
  host_capture <= 1'b0;
  wait (snap_status.valid);
  captured_snapshot = newest_snapshot;
  if (snap_status.snapshot_id != newest_snapshot) begin
    fail($sformatf("snapshot %0d captured, expected %0d", snap_status.snapshot_id, newest_snapshot));
  end
  push_job(random_job(4'd3), ACQ_DETECTED);
  wait_all_records();

  // An abort with no capture requested or running changes nothing
  $display("[%0d] capture abort while idle", cycle);
  wait (!snap_status.capturing);
  strobe_capture_abort(1'b0);
  wait_cycles(100);
  if (!status.snapshot_valid || record.valid || records_seen != record_order.size()) begin
    fail("capture abort with no capture had an effect");
  end
  push_job(random_job(4'd2), ACQ_DETECTED);
  wait_all_records();

  // Capture abort and flush in one write: the queued jobs are flushed
  // rather than rejected
  $display("[%0d] capture abort with flush", cycle);
  host_capture_request();
  job = random_job(4'd3);
  push_job(job, ACQ_DETECTED);
  first_tag = tag_of_last_push();
  push_job(random_job(4'd1), ACQ_DETECTED);
  push_job(random_job(4'd0), ACQ_DETECTED);
  wait (status.busy);
  for (int tag = first_tag; tag < first_tag + 3; tag++) begin
    expect_aborted(tag);
  end
  strobe_capture_abort(1'b1);
  check_capture_dropped("capture abort with flush");
  wait_all_records();

  // Sleep entry stop with a waiting capture and a job on its snapshot. The
  // capture is aborted and never starts, so idle comes long before the
  // capture would have ended, about 10,500 cycles after its request.
  $display("[%0d] stop with a waiting capture", cycle);
  host_capture_request();
  job = random_job(4'd3);
  push_job(job, ACQ_DETECTED);
  first_tag = tag_of_last_push();
  wait (status.busy);
  expect_aborted(first_tag);
  record_order.delete();
  captures_before = captures_seen;
  stopped = cycle;
  acq_stop   <= 1'b1;
  idle_watch <= 1'b1;
  stop_and_release(first_tag, 1, "waiting capture");
  if (snap_status.valid || snap_status.capturing || captures_seen != captures_before) begin
    fail("capture started after the stop");
  end
  if (cycle - stopped > 1000) begin
    fail($sformatf("idle %0d cycles after the stop", cycle - stopped));
  end

  // Normal operation after the stop
  job = random_job(4'd3);
  job.fresh_capture = 1'b1;
  expected_capture_id = newest_snapshot + 1'b1;
  push_job(job, ACQ_DETECTED);
  wait_all_records();

  // A job abort in the cycle in which a two-step job tests its coarse list.
  // The test fails and the job goes on, so the abort must still end it.
  $display("[%0d] abort during a coarse test", cycle);
  wait (snap_status.valid && !snap_status.capturing);
  job = random_job(4'd0);
  job.mode = ACQ_MODE_TWO_STEP;
  job.bin_count = 8'd9;
  job.segment_length = 15'd256;
  job.segment_count = 8'd8;
  job.checkpoint_spacing = 8'd1;
  job.threshold_coarse = 16'hFFFF;
  job.threshold_fine = 16'hFFFF;
  push_job(job, ACQ_DETECTED);
  first_tag = tag_of_last_push();
  wait (status.busy);
  @(negedge clk);
  while (!u_dut.u_step.test_q) begin
    @(negedge clk);
  end
  expect_aborted(first_tag);
  host_abort <= 1'b1;
  @(negedge clk);
  host_abort <= 1'b0;
  wait_all_records();
endtask
