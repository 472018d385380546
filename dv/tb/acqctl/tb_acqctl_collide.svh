// =============================================================================
// tb_acqctl_collide.svh : host abort against the end of a job
// =============================================================================

// A job of fixed length runs once to find the cycle of its record, then
// again with a second job queued behind it and the abort strobe moved
// across its end one cycle at a time. An abort that meets the end is
// ignored and one after it ends the next job, so either record is accepted
// for both jobs. Every job must still have exactly one record, one abort
// must never end two jobs, and some step of the sweep must leave both jobs
// detected.
longint unsigned last_record_cycle = 0;
int unsigned     aborted_records = 0;
bit              abort_or_end[int];

always @(posedge clk) begin
  if (record.valid && record_ready) begin
    last_record_cycle <= cycle;
    if (record.record[15:13] == 3'(ACQ_ABORTED)) begin
      aborted_records <= aborted_records + 1;
    end
  end
end

function automatic acq_job_t fixed_job();
  acq_job_t job;
  job = random_job(4'd1);
  job.bin_count = 8'd1;
  job.segment_length = 15'd256;
  job.segment_count = 8'd1;
  job.checkpoint_spacing = 8'd0;
  return job;
endfunction

task automatic run_abort_at_end();
  longint unsigned pushed;
  longint unsigned length;
  int unsigned     aborted_before;
  int unsigned     ignored = 0;
  int              tag;

  snap_cfg.retain <= 1'b1;
  host_capture_now();

  // Length from the push to the record, with a job queued behind
  pushed = cycle;
  push_job(fixed_job(), ACQ_DETECTED);
  tag = tag_of_last_push();
  push_job(fixed_job(), ACQ_DETECTED);
  wait (!expected.exists(tag));
  length = last_record_cycle - pushed;
  wait_all_records();
  $display("[%0d] fixed job ends %0d cycles after its push", cycle, length);

  for (int early = 40; early >= -4; early--) begin
    aborted_before = aborted_records;
    pushed = cycle;
    push_job(fixed_job(), ACQ_DETECTED);
    tag = tag_of_last_push();
    abort_or_end[tag] = 1'b1;
    push_job(fixed_job(), ACQ_DETECTED);
    abort_or_end[tag_of_last_push()] = 1'b1;
    while (cycle + 1 < pushed + length - longint'(early)) begin
      @(posedge clk);
    end
    strobe_abort(1'b1, 1'b0);
    wait_all_records();
    if (aborted_records > aborted_before + 1) begin
      fail($sformatf("abort %0d cycles before the end ended two jobs", early));
    end
    ignored += int'(aborted_records == aborted_before);
  end
  if (ignored == 0) begin
    fail("no abort of the sweep met the end of its job");
  end
endtask
