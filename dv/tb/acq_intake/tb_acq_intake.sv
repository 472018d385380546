// =============================================================================
// tb_acq_intake.sv : job queue with host and reacquisition sources
// =============================================================================

module tb_acq_intake;

  import mnm_pkg::*;

  localparam int unsigned DRAIN_LATENCY = 5;
  localparam int unsigned CAPTURE_START_DELAY = 40;
  localparam int unsigned CAPTURE_CYCLES = 400;
  localparam int unsigned SEGMENT = 256;
  localparam int unsigned REACQ_LIMIT = 4;
  localparam int PASSING_COUNTS[5] = '{15, 16, 17, 32, 33};

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  mnm_tb_watchdog u_watchdog (
      .clk   (clk),
      .enable(1'b1)
  );

  acq_job_t            host_job;
  logic                host_push = 1'b0;
  logic                host_full;
  acq_job_req_t        post_job;
  logic                post_ready;
  logic                host_abort = 1'b0;
  logic                host_flush = 1'b0;
  logic                host_capture = 1'b0;
  snap_cfg_t           snap_cfg;
  logic                capture_refuse;
  acq_status_t         status;
  acq_pass_t           pass;
  logic                pass_ready;
  logic                abort;
  logic         [15:0] abort_mask;
  acq_drain_t          drain;
  logic                corr_idle;
  capture_req_t        capture_req;
  snap_status_t        snap_status;
  replay_req_t         replay_req;
  logic                replay_ready;
  logic                snap_flush;
  logic                snap_hold;
  logic                acq_want;
  logic                acq_ready;
  record_req_t         record;

  mnm_acqctl u_dut (
      .core_clk                 (clk),
      .core_rst_n               (rst_n),
      .host_acq_job             (host_job),
      .host_acq_push            (host_push),
      .acq_host_full            (host_full),
      .post_acq_job             (post_job),
      .acq_post_job_ready       (post_ready),
      .host_acq_abort           (host_abort),
      .host_acq_flush           (host_flush),
      .host_acq_capture         (host_capture),
      .host_acq_capture_abort   (1'b0),
      .host_snap_cfg            (snap_cfg),
      .acq_host_capture_refuse  (capture_refuse),
      .acq_host_status          (status),
      .acqctl_acqcorr_pass      (pass),
      .acqcorr_acqctl_pass_ready(pass_ready),
      .acqctl_acqcorr_abort     (abort),
      .acqctl_acqcorr_abort_mask(abort_mask),
      .acqcorr_acqctl_drain     (drain),
      .acqcorr_acqctl_idle      (corr_idle),
      .acqctl_snap_capture      (capture_req),
      .acqctl_snap_abort        (),
      .snap_acqctl_status       (snap_status),
      .acqctl_snap_replay       (replay_req),
      .snap_acqctl_replay_ready (replay_ready),
      .acqctl_snap_flush        (snap_flush),
      .acqctl_snap_hold         (snap_hold),
      .acqctl_pwr_acq_want      (acq_want),
      .pwr_acq_ready            (acq_ready),
      .pwr_acq_stop             (1'b0),
      .acqctl_pwr_idle          (),
      .acq_host_record          (record),
      .host_acq_record_ready    (1'b1)
  );

  // ---------------------------------------------------------------------------
  // Power, snapshot and correlator stand-ins
  // ---------------------------------------------------------------------------
  // The stand-ins keep the timing simple: every sample is written at once,
  // each pass takes one segment and drains its lanes one per cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_ready <= 1'b0;
    end else begin
      acq_ready <= acq_want;
    end
  end

  int unsigned captures_seen = 0;
  int unsigned capture_countdown = 0;
  logic [7:0] capture_ids[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_status <= '0;
      replay_ready <= 1'b0;
      capture_countdown <= 0;
    end else begin
      replay_ready <= 1'b1;
      if (capture_req.valid) begin
        captures_seen++;
        capture_ids.push_back(capture_req.snapshot_id);
        snap_status.capturing   <= 1'b1;
        snap_status.valid       <= 1'b0;
        snap_status.snapshot_id <= capture_req.snapshot_id;
        capture_countdown       <= CAPTURE_CYCLES;
      end else if (capture_countdown == CAPTURE_CYCLES - CAPTURE_START_DELAY) begin
        snap_status.valid   <= 1'b1;
        snap_status.written <= 16'(SNAP_SAMPLES);
        capture_countdown   <= capture_countdown - 1;
      end else if (capture_countdown == 1) begin
        snap_status.capturing <= 1'b0;
        capture_countdown     <= 0;
      end else if (capture_countdown > 1) begin
        capture_countdown <= capture_countdown - 1;
      end else if (snap_status.valid && !snap_hold && !snap_cfg.retain) begin
        snap_status.valid <= 1'b0;
      end
    end
  end

  logic abort_expected = 1'b0;

  typedef struct {
    longint     due;
    logic [3:0] tag;
    logic [7:0] lane;
  } drain_entry_t;

  drain_entry_t drains     [$];
  acq_pass_t    running    [$];
  longint       run_end;
  longint       drain_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !acq_ready) begin
      drains.delete();
      running.delete();
      pass_ready <= 1'b0;
      drain      <= '0;
      corr_idle  <= 1'b1;
      run_end    = 0;
      drain_next = 0;
    end else begin
      if (abort && !abort_expected) begin
        $display("TEST FAILED %s: unexpected abort", mnm_tb_pkg::test_name());
        $fatal(1, "abort");
      end
      if (pass.valid && pass_ready) begin
        longint start;
        int     lanes;
        start   = cycle > run_end ? cycle : run_end;
        run_end = start + SEGMENT;
        lanes   = pass.code_block == 3'd7 ? 254 : 256;
        if (drain_next < run_end + DRAIN_LATENCY) begin
          drain_next = run_end + DRAIN_LATENCY;
        end
        for (int lane = 0; lane < lanes; lane++) begin
          drains.push_back('{due: drain_next, tag: pass.pass_tag, lane: 8'(lane)});
          drain_next++;
        end
      end
      // An abort drops the lanes of every pass its mask names
      if (abort) begin
        drain_entry_t kept[$];
        foreach (drains[index]) begin
          if (!abort_mask[drains[index].tag]) begin
            kept.push_back(drains[index]);
          end
        end
        drains = kept;
      end
      pass_ready <= drains.size() < 600;
      drain <= '0;
      if (drains.size() != 0 && drains[0].due <= cycle) begin
        drain_entry_t entry;
        entry = drains.pop_front();
        drain.valid      <= 1'b1;
        drain.pass_tag   <= entry.tag;
        drain.lane       <= entry.lane;
        drain.checkpoint <= '0;
        drain.last       <= 1'b1;
        drain.energy     <= 32'(entry.lane) * 32'd17 + 32'(entry.tag);
      end
      corr_idle <= drains.size() == 0 && cycle >= run_end;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference queue order
  // ---------------------------------------------------------------------------
  // Jobs run in push order, except that a job waiting for a fresh capture is
  // overtaken by every queued job that uses the current snapshot.
  typedef struct {
    int         tag;
    bit         fresh;
    logic [7:0] snapshot;
    bit         aborted;
  } model_job_t;

  model_job_t       queued           [$];
  int               jobs_pushed = 0;
  model_job_t       expected         [$];
  logic       [7:0] requested = 0;
  logic       [7:0] host_newest = 0;
  logic       [7:0] current = 0;
  int               records_seen = 0;
  int               flush_cycles;

  function automatic void model_push(int tag, bit fresh, bit from_loop);
    model_job_t job;
    job.tag     = tag;
    job.fresh   = fresh;
    job.aborted = 1'b0;
    jobs_pushed++;
    if (fresh) begin
      requested++;
      job.snapshot = requested;
      if (!from_loop) begin
        host_newest = requested;
      end
    end else begin
      job.snapshot = host_newest;
    end
    queued.push_back(job);
  endfunction

  function automatic void model_host_capture();
    requested++;
    host_newest = requested;
    current = requested;
  endfunction

  // A flush ends every queued job but the running one, and forgets the
  // captures they asked for
  function automatic void model_flush(int running_tag);
    foreach (queued[index]) begin
      if (queued[index].tag != running_tag) begin
        queued[index].aborted = 1'b1;
        expected.push_back(queued[index]);
      end
    end
    foreach (queued[index]) begin
      if (queued[index].tag == running_tag) begin
        expected.push_back(queued[index]);
      end
    end
    queued.delete();
    requested   = current;
    host_newest = current;
  endfunction

  // An abort with flush ends the running job first and then every queued job
  // in push order
  function automatic void model_abort_flush(int running_tag);
    foreach (queued[index]) begin
      if (queued[index].tag == running_tag) begin
        queued[index].aborted = 1'b1;
        expected.push_back(queued[index]);
      end
    end
    foreach (queued[index]) begin
      if (queued[index].tag != running_tag) begin
        queued[index].aborted = 1'b1;
        expected.push_back(queued[index]);
      end
    end
    queued.delete();
    requested   = current;
    host_newest = current;
  endfunction

  // Take the next job as the dispatcher must. A step that pushes while jobs
  // run only relies on this where no capture can start before its last push.
  function automatic void model_dispatch_one();
    int pick;
    pick = -1;
    foreach (queued[index]) begin
      if (pick < 0 && !queued[index].fresh && queued[index].snapshot == current) begin
        pick = index;
      end
    end
    if (pick < 0) begin
      pick = 0;
    end
    if (queued[pick].fresh) begin
      if (host_newest == current) begin
        host_newest = queued[pick].snapshot;
      end
      current = queued[pick].snapshot;
    end
    expected.push_back(queued[pick]);
    queued.delete(pick);
  endfunction

  // Order the queue once every push of a step is in
  function automatic void model_dispatch_all();
    while (queued.size() != 0) begin
      model_dispatch_one();
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && record.valid) begin
      logic [7:0] tag;
      logic [7:0] snapshot;
      tag = record.record[23:16];
      snapshot = record.record[71:64];
      records_seen++;
      if (expected.size() == 0 && queued.size() != 0) begin
        model_dispatch_one();
      end
      if (expected.size() == 0) begin
        mnm_tb_pkg::error($sformatf("record of job %0h, none expected", tag));
      end else begin
        model_job_t want;
        want = expected.pop_front();
        mnm_tb_pkg::check(int'(tag) == want.tag && snapshot == want.snapshot, $sformatf(
                          "record of job %0h on snapshot %0d, want job %0h on %0d",
                          tag,
                          snapshot,
                          want.tag,
                          want.snapshot
                          ));
        mnm_tb_pkg::check(record.record[15:13] != 3'(ACQ_REJECTED), $sformatf(
                          "job %0h rejected", tag));
        mnm_tb_pkg::check((record.record[15:13] == 3'(ACQ_ABORTED)) == want.aborted, $sformatf(
                          "job %0h status %0d", tag, record.record[15:13]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic acq_job_t make_job(int tag, bit fresh);
    acq_job_t job;
    job = '0;
    job.g2_init = 10'h3A5 ^ 10'(tag);
    job.tag = 8'(tag);
    job.doppler_centre = 32'(tag) << 20;
    job.doppler_step = 32'h0010_0400;
    job.bin_count = 8'd1;
    job.segment_length = 15'(SEGMENT);
    job.segment_count = 8'd1;
    job.mode = ACQ_MODE_EXHAUSTIVE;
    job.fresh_capture = fresh;
    job.threshold_coarse = 16'h0200;
    job.threshold_fine = 16'h0200;
    return job;
  endfunction

  task automatic host_push_job(int tag, bit fresh);
    @(negedge clk);
    mnm_tb_pkg::check(!host_full, $sformatf("queue full at host job %0h", tag));
    host_job  = make_job(tag, fresh);
    host_push = 1'b1;
    model_push(tag, fresh, 1'b0);
    @(negedge clk);
    host_push = 1'b0;
  endtask

  // Offer a reacquisition job for one cycle, with a host push in the same
  // cycle if asked, and compare the answer with the expected one
  task automatic offer(int tag, bit expect_taken, int host_tag = -1, bit host_fresh = 1'b0);
    @(negedge clk);
    post_job.valid = 1'b1;
    post_job.job   = make_job(tag, 1'b1);
    if (host_tag >= 0) begin
      host_job  = make_job(host_tag, host_fresh);
      host_push = 1'b1;
      model_push(host_tag, host_fresh, 1'b0);
    end
    #1;
    mnm_tb_pkg::check(post_ready == expect_taken, $sformatf(
                      "reacquisition job %0h taken %0b, want %0b", tag, post_ready, expect_taken));
    if (post_ready) begin
      model_push(tag, 1'b1, 1'b1);
    end
    @(negedge clk);
    post_job  = '0;
    host_push = 1'b0;
  endtask

  task automatic host_capture_now();
    @(negedge clk);
    mnm_tb_pkg::check(!capture_refuse, "host capture refused");
    host_capture = 1'b1;
    model_host_capture();
    @(negedge clk);
    host_capture = 1'b0;
  endtask

  // A reacquisition job waits while count host jobs of the current snapshot
  // pass it, and a host job with a fresh capture follows them. No capture
  // may start before that push, or the case would not hold the wait.
  task automatic pass_reacq(int count);
    int unsigned captures_before;
    host_capture_now();
    host_push_job(8'h10, 1'b0);
    offer(8'hD0, 1'b1);
    captures_before = captures_seen;
    for (int index = 1; index <= count; index++) begin
      while (host_full) begin
        @(negedge clk);
      end
      host_push_job(8'h10 + index, 1'b0);
    end
    while (host_full) begin
      @(negedge clk);
    end
    mnm_tb_pkg::check(captures_seen == captures_before, $sformatf(
                      "capture started while %0d host jobs passed", count));
    host_push_job(8'h7E, 1'b1);
    model_dispatch_all();
    wait_records();
  endtask

  // A running job of the current snapshot and four queued jobs of newer
  // snapshots, so that none is taken for the next search. The capture has
  // ended by then, so only the jobs hold its snapshot.
  task automatic queue_for_flush();
    host_capture_now();
    host_push_job(8'h40, 1'b0);
    repeat (CAPTURE_CYCLES + 100) @(negedge clk);
    offer(8'hC0, 1'b1);
    host_push_job(8'h41, 1'b1);
    offer(8'hC1, 1'b1);
    host_push_job(8'h42, 1'b0);
    @(negedge clk);
  endtask

  task automatic abort_flush_strobe();
    abort_expected = 1'b1;
    host_abort     = 1'b1;
    host_flush     = 1'b1;
  endtask

  task automatic abort_flush_end();
    host_abort = 1'b0;
    host_flush = 1'b0;
    host_push  = 1'b0;
    model_abort_flush(8'h40);
  endtask

  // Cycles from the ACQ_ABORT strobe to the first cycle after its flush.
  // The count only sets the range of the sweeps.
  task automatic measure_flush(output int cycles);
    queue_for_flush();
    abort_flush_strobe();
    @(negedge clk);
    abort_flush_end();
    cycles = 1;
    while (u_dut.queue_flushing) begin
      @(negedge clk);
      cycles++;
    end
    wait_records();
    abort_expected = 1'b0;
    $display("tb_acq_intake: flush of four queued jobs ends %0d cycles after the strobe", cycles);
  endtask

  // A host push at offset 0 shares the cycle of the strobe and is flushed.
  // Every later one is kept, and its job runs on the snapshot it names.
  task automatic flush_with_push(int offset, bit fresh);
    queue_for_flush();
    abort_flush_strobe();
    if (offset == 0) begin
      host_job  = make_job(8'h43, fresh);
      host_push = 1'b1;
      model_push(8'h43, fresh, 1'b0);
    end
    @(negedge clk);
    abort_flush_end();
    if (offset > 0) begin
      repeat (offset - 1) @(negedge clk);
      mnm_tb_pkg::check(!host_full, $sformatf("queue full at offset %0d of a flush", offset));
      host_job  = make_job(8'h43, fresh);
      host_push = 1'b1;
      model_push(8'h43, fresh, 1'b0);
      @(negedge clk);
      host_push = 1'b0;
    end
    model_dispatch_all();
    wait_records();
    abort_expected = 1'b0;
  endtask

  // A reacquisition offer from the given offset on is refused until the
  // flush has ended, then taken and kept
  task automatic flush_with_offer(int offset);
    bit taken;
    queue_for_flush();
    abort_flush_strobe();
    for (int step = 0;; step++) begin
      if (step == offset) begin
        post_job.valid = 1'b1;
        post_job.job   = make_job(8'hC4, 1'b1);
      end
      #1;
      if (step == 0) begin
        mnm_tb_pkg::check(!post_ready, "offer taken in the cycle of the ACQ_ABORT strobe");
      end
      taken = post_job.valid && post_ready;
      @(negedge clk);
      if (step == 0) begin
        abort_flush_end();
      end
      if (taken) begin
        model_push(8'hC4, 1'b1, 1'b1);
        post_job = '0;
        break;
      end
    end
    model_dispatch_all();
    wait_records();
    abort_expected = 1'b0;
  endtask

  task automatic wait_records();
    int guard;
    guard = 0;
    while ((expected.size() != 0 || queued.size() != 0 || status.busy) && guard < 400000) begin
      @(negedge clk);
      guard++;
    end
    repeat (20) @(negedge clk);
    mnm_tb_pkg::check(expected.size() == 0, $sformatf("%0d jobs never ended", expected.size()));
  endtask

  initial begin
    post_job = '0;
    host_job = '0;
    snap_cfg = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // Overtaking: host jobs of the current snapshot pass a waiting
    // reacquisition job, fresh captures keep their push order
    host_capture_now();
    host_push_job(8'h01, 1'b0);
    offer(8'h85, 1'b1);
    host_push_job(8'h02, 1'b0);
    host_push_job(8'h03, 1'b0);
    host_push_job(8'h04, 1'b1);
    host_push_job(8'h05, 1'b0);
    offer(8'h86, 1'b1);
    model_dispatch_all();
    wait_records();

    // A host push and an offer in one cycle: the host job goes first
    host_capture_now();
    host_push_job(8'h11, 1'b0);
    offer(8'h87, 1'b1, 8'h12, 1'b1);
    offer(8'h88, 1'b1, 8'h13, 1'b0);
    model_dispatch_all();
    wait_records();

    // Places: an offer needs two free places after any host push
    host_capture_now();
    for (int index = 0; index < 5; index++) begin
      host_push_job(8'h20 + index, 1'b0);
    end
    repeat (100) @(negedge clk);
    mnm_tb_pkg::check(int'(status.queue_level) == 4, $sformatf(
                      "queue level %0d after five pushes", status.queue_level));
    offer(8'h89, 1'b1, 8'h25, 1'b0);
    offer(8'h8A, 1'b1);
    offer(8'h8B, 1'b0, 8'h26, 1'b0);
    mnm_tb_pkg::check(host_full && int'(status.queue_level) == 8, $sformatf(
                      "queue level %0d with eight jobs", status.queue_level));
    model_dispatch_all();
    wait_records();

    // At most four reacquisition jobs wait at a time
    host_capture_now();
    host_push_job(8'h30, 1'b0);
    for (int index = 0; index < REACQ_LIMIT; index++) begin
      offer(8'h90 + index, 1'b1);
    end
    offer(8'h9F, 1'b0);
    model_dispatch_all();
    wait_records();

    // No offer is taken in the two cycles after a host capture write
    @(negedge clk);
    host_capture = 1'b1;
    model_host_capture();
    post_job.valid = 1'b1;
    post_job.job   = make_job(8'hA0, 1'b1);
    #1;
    mnm_tb_pkg::check(!post_ready, "offer taken with a host capture strobe");
    @(negedge clk);
    host_capture = 1'b0;
    #1;
    mnm_tb_pkg::check(!post_ready, "offer taken one cycle after a host capture strobe");
    @(negedge clk);
    post_job = '0;
    host_push_job(8'h40, 1'b0);
    model_dispatch_all();
    wait_records();

    // A flush ends the queued jobs of both sources in queue order while the
    // running one goes on, and no offer is taken while it is carried out
    host_capture_now();
    host_push_job(8'h50, 1'b0);
    repeat (200) @(negedge clk);
    host_push_job(8'h51, 1'b0);
    offer(8'hB0, 1'b1);
    @(negedge clk);
    host_flush = 1'b1;
    @(negedge clk);
    host_flush = 1'b0;
    post_job.valid = 1'b1;
    post_job.job = make_job(8'hB1, 1'b1);
    #1;
    mnm_tb_pkg::check(!post_ready, "offer taken during a flush");
    @(negedge clk);
    post_job = '0;
    model_flush(8'h50);
    wait_records();

    // A host job pushed while the flushed reacquisition jobs are being
    // dropped names the current snapshot. It is kept and must not take the
    // place of the second flushed job.
    host_capture_now();
    host_push_job(8'h60, 1'b0);
    repeat (200) @(negedge clk);
    offer(8'hC0, 1'b1);
    offer(8'hC1, 1'b1);
    @(negedge clk);
    host_flush = 1'b1;
    @(negedge clk);
    host_flush = 1'b0;
    model_flush(8'h60);
    @(negedge clk);
    mnm_tb_pkg::check(int'(u_dut.flush_remaining_q) == 2, $sformatf(
                      "%0d flushed jobs left at the host push, want 2", u_dut.flush_remaining_q));
    host_job  = make_job(8'h61, 1'b0);
    host_push = 1'b1;
    model_push(8'h61, 1'b0, 1'b0);
    @(negedge clk);
    host_push = 1'b0;
    model_dispatch_all();
    wait_records();

    // A host job pushed in the cycle in which the flush acts is kept, and its
    // fresh capture takes the first snapshot number after the flush
    host_capture_now();
    host_push_job(8'h62, 1'b0);
    repeat (200) @(negedge clk);
    offer(8'hC2, 1'b1);
    @(negedge clk);
    host_flush = 1'b1;
    @(negedge clk);
    host_flush = 1'b0;
    model_flush(8'h62);
    host_job  = make_job(8'h63, 1'b1);
    host_push = 1'b1;
    model_push(8'h63, 1'b1, 1'b0);
    @(negedge clk);
    host_push = 1'b0;
    model_dispatch_all();
    wait_records();

    // A reacquisition job keeps its place ahead of a later fresh capture
    // however many host jobs of the current snapshot have passed it
    foreach (PASSING_COUNTS[index]) begin
      pass_reacq(PASSING_COUNTS[index]);
    end

    // ABORT with FLUSH against a host push and a reacquisition offer in
    // each cycle from the strobe to the end of the flush. A host job of the
    // current snapshot pushed after the flush may find it released, so its
    // sweep stops at the last cycle of the flush.
    measure_flush(flush_cycles);
    for (int offset = 0; offset < flush_cycles; offset++) begin
      flush_with_push(offset, 1'b0);
    end
    for (int offset = 0; offset <= flush_cycles; offset++) begin
      flush_with_push(offset, 1'b1);
      flush_with_offer(offset);
    end

    mnm_tb_pkg::check(records_seen == jobs_pushed, $sformatf(
                      "%0d records for %0d jobs", records_seen, jobs_pushed));
    $display("tb_acq_intake: %0d records, %0d captures", records_seen, captures_seen);
    mnm_tb_pkg::finish();
  end

endmodule
