// =============================================================================
// tb_snap.sv : capture, replay, flush and power tests of mnm_snap
// =============================================================================

module tb_snap;

  import mnm_pkg::*;

  localparam int unsigned CORE_PER_SAMPLE = 40;
  localparam int unsigned TIMEOUT_CYCLES = 12_000_000;
  localparam int unsigned WORDS = SNAP_SAMPLES / 8;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned     errors = 0;

  always #5 clk = ~clk;

  // Cycle budget from +max_cycles
  longint unsigned watchdog_cycles = 0;
  longint unsigned watchdog_limit = 0;

  initial void'($value$plusargs("max_cycles=%d", watchdog_limit));

  always @(posedge clk) begin
    watchdog_cycles++;
    if (watchdog_limit != 0 && watchdog_cycles > watchdog_limit) begin
      $display("TEST FAILED: cycle watchdog at %0d cycles", watchdog_limit);
      $finish;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > TIMEOUT_CYCLES) begin
      $display("TEST FAILED tb_snap: time-out");
      $fatal(1, "time-out");
    end
  end

  function automatic void fail(input string message);
    errors++;
    $display("[%0d] ERROR %s", cycle, message);
    if (errors > 20) begin
      $display("TEST FAILED tb_snap: too many errors");
      $fatal(1, "too many errors");
    end
  endfunction

  // Sample m of the front end, a fixed hash of its index
  function automatic sample_t sample_of(input longint unsigned index);
    logic [31:0] mixed;
    mixed = 32'(index) * 32'h9E37_79B1;
    mixed = mixed ^ (mixed >> 15);
    return mixed[7:4];
  endfunction

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  sample_strobe_t                fe_snap_sample;
  logic           [RXTIME_W-4:0] fe_snap_index;
  rxtime_t                       tbase_rxtime;
  capture_req_t                  capture_req;
  logic                          capture_abort;
  snap_status_t                  status;
  replay_req_t                   replay_req;
  logic                          replay_ready;
  logic                          flush;
  logic                          hold;
  snap_cfg_t                     snap_cfg;
  replay_sample_t                replay_sample;
  logic                          sample_ready;
  logic                          pwr_want;
  logic                          pwr_ready;
  record_req_t                   record;
  logic                          record_ready;

  mnm_snap u_dut (
      .core_clk                (clk),
      .core_rst_n              (rst_n),
      .fe_snap_sample          (fe_snap_sample),
      .fe_snap_index           (fe_snap_index),
      .tbase_rxtime            (tbase_rxtime),
      .acqctl_snap_capture     (capture_req),
      .acqctl_snap_abort       (capture_abort),
      .snap_acqctl_status      (status),
      .acqctl_snap_replay      (replay_req),
      .snap_acqctl_replay_ready(replay_ready),
      .acqctl_snap_flush       (flush),
      .acqctl_snap_hold        (hold),
      .host_snap_cfg           (snap_cfg),
      .snap_acqcorr_sample     (replay_sample),
      .acqcorr_snap_ready      (sample_ready),
      .snap_pwr_want           (pwr_want),
      .pwr_snap_ready          (pwr_ready),
      .snap_host_record        (record),
      .host_snap_record_ready  (record_ready)
  );

  // ---------------------------------------------------------------------------
  // Receiver time and snapshot samples
  // ---------------------------------------------------------------------------
  // Sample m is delivered 1 to 8 cycles after the strobe of slot 8m + 7
  int unsigned     slot_phase;
  int              delivery_countdown;
  longint unsigned delivery_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbase_rxtime       <= '0;
      slot_phase         <= 0;
      delivery_countdown <= -1;
      fe_snap_sample     <= '0;
    end else begin
      fe_snap_sample.valid <= 1'b0;
      if (slot_phase == 4) begin
        slot_phase   <= 0;
        tbase_rxtime <= tbase_rxtime + 1'b1;
        if ((tbase_rxtime + 1'b1) % 8 == 7) begin
          delivery_countdown <= 1 + int'($urandom_range(7, 0));
          delivery_index     <= (tbase_rxtime + 1'b1) / 8;
        end
      end else begin
        slot_phase <= slot_phase + 1;
      end
      if (delivery_countdown == 0) begin
        fe_snap_sample.valid  <= 1'b1;
        fe_snap_sample.sample <= sample_of(delivery_index);
        fe_snap_index         <= (RXTIME_W - 3)'(delivery_index);
      end
      if (delivery_countdown >= 0) begin
        delivery_countdown <= delivery_countdown - 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SNAP power controller
  // ---------------------------------------------------------------------------
  int unsigned power_delay;
  int unsigned ready_rises;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_ready   <= 1'b0;
      power_delay <= 0;
      ready_rises <= 0;
    end else if (pwr_want != pwr_ready) begin
      if (power_delay == 0) begin
        power_delay <= 3 + $urandom_range(25, 0);
      end else if (power_delay == 1) begin
        pwr_ready   <= pwr_want;
        power_delay <= 0;
        ready_rises <= ready_rises + int'(pwr_want);
      end else begin
        power_delay <= power_delay - 1;
      end
    end else begin
      power_delay <= 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Capture events
  // ---------------------------------------------------------------------------
  // The snapshot starts at a sample index, checked against the bounds the
  // test expects and then used as the base of every replayed sample.
  longint unsigned       snapshot_base;
  logic            [7:0] snapshot_id;
  int unsigned           events;
  int unsigned           record_wait;
  longint unsigned       expect_low;
  longint unsigned       expect_high;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_ready <= 1'b0;
      record_wait  <= 0;
      events       <= 0;
    end else begin
      record_ready <= record.valid && !record_ready && $urandom_range(3, 0) == 0;
      record_wait  <= record.valid && !record_ready ? record_wait + 1 : 0;
      if (record_wait > 48) begin
        fail("record held more than 48 cycles");
      end
      if (record.valid && record_ready) begin
        longint unsigned time_value;
        time_value = {record.record[111:96], record.record[95:64]};
        events <= events + 1;
        if (record.record[7:0] != REC_EVENT || record.record[39:32] != EVENT_CAPTURE) begin
          fail($sformatf("record type %0h code %0h", record.record[7:0], record.record[39:32]));
        end
        if (record.ring != RING_MEAS) begin
          fail("capture record not for the measurement ring");
        end
        if (record.record[135:128] != snapshot_id) begin
          fail($sformatf(
               "capture record snapshot %0d, expected %0d", record.record[135:128], snapshot_id));
        end
        if (time_value % 8 != 0 || time_value / 8 < expect_low || time_value / 8 > expect_high) begin
          fail($sformatf(
               "snapshot time %0d outside samples %0d to %0d", time_value, expect_low, expect_high
               ));
        end
        snapshot_base <= time_value / 8;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Replay stream
  // ---------------------------------------------------------------------------
  int unsigned     expected_offsets     [$];
  int unsigned     ready_percent = 100;
  longint unsigned delivered = 0;
  longint unsigned bubbles = 0;
  logic            count_bubbles = 1'b0;
  logic            stream_started;

  always @(posedge clk) begin
    sample_ready <= $urandom_range(99, 0) < ready_percent;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_started <= 1'b0;
      expected_offsets.delete();
    end else begin
      // Ready is ignored in a flush cycle, so nothing is delivered in it
      if (flush) begin
        expected_offsets.delete();
        stream_started <= 1'b0;
      end else if (replay_sample.valid && sample_ready) begin
        if (expected_offsets.size() == 0) begin
          fail("sample delivered with no request outstanding");
        end else begin
          sample_t expected;
          expected = sample_of(snapshot_base + expected_offsets[0]);
          if (replay_sample.sample != expected) begin
            fail(
                $sformatf(
                "sample %0d is %h, expected %h", expected_offsets[0], replay_sample.sample, expected
                ));
          end
          void'(expected_offsets.pop_front());
        end
        delivered <= delivered + 1;
        stream_started <= 1'b1;
      end else if (count_bubbles && stream_started && expected_offsets.size() != 0 && sample_ready) begin
        bubbles <= bubbles + 1;
      end
      if (expected_offsets.size() == 0) begin
        stream_started <= 1'b0;
      end
    end
  end

  // Requests queued for the driver
  int unsigned request_starts[$];
  int unsigned request_counts[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_req <= '0;
    end else begin
      if (flush) begin
        replay_req.valid <= 1'b0;
      end else if (replay_req.valid && replay_ready) begin
        for (int unsigned offset = 0; offset < replay_req.count; offset++) begin
          expected_offsets.push_back(replay_req.start + offset);
        end
        replay_req.valid <= 1'b0;
      end
      if (!flush && (!replay_req.valid || replay_ready) && request_starts.size() != 0) begin
        replay_req.valid <= 1'b1;
        replay_req.start <= 16'(request_starts.pop_front());
        replay_req.count <= 16'(request_counts.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Capture abort
  // ---------------------------------------------------------------------------
  // The abort is a pulse from the test, or is raised in the cycle in which
  // the first sample at or after start_target reaches the capture stage,
  // one cycle after the front end offers it.
  logic    abort_pulse;
  logic    abort_at_start;
  logic    abort_start_q;
  rxtime_t start_target;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_start_q <= 1'b0;
    end else begin
      abort_start_q <= abort_at_start && fe_snap_sample.valid && {fe_snap_index, 3'b000} >= start_target;
    end
  end

  assign capture_abort = abort_pulse || abort_start_q;

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic request_capture(input logic at_time, input rxtime_t capture_time);
    @(posedge clk);
    capture_req <= '{
        valid: 1'b1,
        at_time: at_time,
        capture_time: capture_time,
        snapshot_id: snapshot_id + 1'b1
    };
    snapshot_id <= snapshot_id + 1'b1;
    @(posedge clk);
    capture_req.valid <= 1'b0;
  endtask

  // The capture is armed within a few cycles of SNAP power becoming ready, so
  // a capture at once may start at one of two samples.
  task automatic expect_now_start();
    longint unsigned ready_time;
    if (!pwr_ready) begin
      wait (pwr_ready);
    end
    ready_time  = tbase_rxtime;
    expect_low  = ready_time / 8 + 1;
    expect_high = (ready_time + 2) / 8 + 1;
  endtask

  task automatic wait_capture_done();
    wait (status.capturing == 1'b0);
    @(posedge clk);
  endtask

  // The pulse is high in the action cycle, and the task returns in the
  // middle of the cycle after it
  task automatic abort_capture();
    @(posedge clk);
    abort_pulse <= 1'b1;
    @(posedge clk);
    abort_pulse <= 1'b0;
    @(negedge clk);
  endtask

  task automatic check_status_after_abort(input logic [7:0] shown_id, input string what);
    if (status.capturing || status.valid || status.written != '0) begin
      fail($sformatf(
           "%s: capturing %0b valid %0b written %0d after the abort",
           what,
           status.capturing,
           status.valid,
           status.written
           ));
    end
    if (status.snapshot_id != shown_id) begin
      fail($sformatf("%s: snapshot %0d shown, expected %0d", what, status.snapshot_id, shown_id));
    end
  endtask

  task automatic queue_request(input int unsigned start, input int unsigned count);
    request_starts.push_back(start);
    request_counts.push_back(count);
  endtask

  task automatic wait_stream_done();
    wait (request_starts.size() == 0 && !replay_req.valid && expected_offsets.size() == 0);
    @(posedge clk);
  endtask

  task automatic check_status_after_capture();
    if (status.capturing || !status.valid || status.written != 16'(SNAP_SAMPLES)) begin
      fail($sformatf(
           "status after capture: capturing %0b valid %0b written %0d",
           status.capturing,
           status.valid,
           status.written
           ));
    end
    if (status.snapshot_id != snapshot_id || status.snapshot_time != rxtime_t'(snapshot_base * 8)) begin
      fail($sformatf("status snapshot %0d time %0d", status.snapshot_id, status.snapshot_time));
    end
  endtask

  initial begin
    int unsigned events_before;
    capture_req = '0;
    abort_pulse = 1'b0;
    abort_at_start = 1'b0;
    start_target = '0;
    flush = 1'b0;
    hold = 1'b0;
    snap_cfg = '0;
    snapshot_id = 8'd0;
    expect_low = 0;
    expect_high = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait_cycles(3000);

    // 1. Capture at once from power off, replayed while it is written
    $display("[%0d] capture at once with replay behind the write", cycle);
    hold <= 1'b1;
    ready_percent = 80;
    request_capture(1'b0, '0);
    queue_request(0, 2046);
    queue_request(0, 2046);
    queue_request(5, 341);
    queue_request(0, 4096);
    expect_now_start();
    wait_stream_done();
    wait_capture_done();
    check_status_after_capture();
    if (events != 1) begin
      fail($sformatf("%0d capture records after one capture", events));
    end

    // 2. Back-to-back requests with the sample port always ready
    $display("[%0d] back-to-back replay", cycle);
    ready_percent = 100;
    count_bubbles = 1'b1;
    for (int unsigned request = 0; request < 40; request++) begin
      int unsigned count;
      int unsigned start;
      count = 8 + $urandom_range(3000, 0);
      start = $urandom_range(SNAP_SAMPLES - count, 0);
      queue_request(start, count);
    end
    queue_request(0, SNAP_SAMPLES);
    queue_request(SNAP_SAMPLES - 1, 1);
    wait_stream_done();
    count_bubbles = 1'b0;
    if (bubbles != 0) begin
      fail($sformatf("%0d idle cycles inside a replay stream", bubbles));
    end

    // 3. Flush in the middle of a stream, then replay again at once
    $display("[%0d] flush", cycle);
    ready_percent = 70;
    for (int unsigned round = 0; round < 20; round++) begin
      queue_request($urandom_range(20000, 0), 256 + $urandom_range(4000, 0));
      queue_request($urandom_range(20000, 0), 256 + $urandom_range(4000, 0));
      queue_request($urandom_range(20000, 0), 256 + $urandom_range(4000, 0));
      wait_cycles($urandom_range(3000, 1));
      @(posedge clk);
      flush <= 1'b1;
      request_starts.delete();
      request_counts.delete();
      @(posedge clk);
      flush <= 1'b0;
      queue_request($urandom_range(30000, 0), 64 + $urandom_range(500, 0));
      wait_stream_done();
    end

    // 4. Retained snapshot survives the end of the hold, then is released
    $display("[%0d] retain and release", cycle);
    snap_cfg.retain <= 1'b1;
    hold <= 1'b0;
    wait_cycles(200);
    if (!pwr_want || !status.valid) begin
      fail("retained snapshot released");
    end
    snap_cfg.retain <= 1'b0;
    wait_cycles(5);
    if (pwr_want || status.valid) begin
      fail("snapshot not released after retain and hold fell");
    end
    wait_cycles(100);

    // 5. Capture at a future time, superseded half way by a capture at once
    $display("[%0d] capture at time and supersede", cycle);
    hold <= 1'b1;
    begin
      rxtime_t start_time;
      start_time  = tbase_rxtime + 20000 + 3;
      expect_low  = (start_time + 7) / 8;
      expect_high = expect_low;
      request_capture(1'b1, start_time);
      queue_request(0, 512);
      wait_stream_done();
      wait_cycles(400_000);
      events_before = events;
      ready_percent = 90;
      if (!status.valid || status.snapshot_id != snapshot_id) begin
        fail($sformatf("capture at time not valid: valid %0b snapshot %0d", status.valid,
                       status.snapshot_id));
      end
      request_capture(1'b0, '0);
      queue_request(0, 8000);
      queue_request(30000, 100);
      expect_now_start();

      // The request ends the validity of the snapshot before it, whose
      // number stays in the status until the new capture starts
      @(posedge clk);
      if (status.valid || status.snapshot_id != snapshot_id - 8'd1) begin
        fail($sformatf("status after a capture request: valid %0b snapshot %0d", status.valid,
                       status.snapshot_id));
      end
      wait_stream_done();
      wait_capture_done();
      check_status_after_capture();
      if (events != events_before + 1) begin
        fail("no capture record for the superseding capture");
      end
    end

    // 6. Abort of a capture waiting for a time far ahead. Nothing holds the
    // banks, so SNAP power is released at once.
    $display("[%0d] abort of a waiting capture", cycle);
    hold <= 1'b0;
    wait_cycles(100);
    if (pwr_want || pwr_ready) begin
      fail("SNAP power not released before the timed capture");
    end
    events_before = events;
    request_capture(1'b1, tbase_rxtime + 200_000);
    wait (pwr_ready);
    wait_cycles(50);
    if (!status.capturing) begin
      fail("timed capture not waiting");
    end
    abort_capture();
    check_status_after_abort(snapshot_id - 8'd1, "waiting capture");
    wait_cycles(4);
    if (pwr_want) begin
      fail("SNAP power still requested after the abort");
    end
    wait_cycles(200);
    if (events != events_before || record.valid) begin
      fail("capture record for a dropped capture");
    end

    // 7. Abort in the cycle of a request, from power off
    $display("[%0d] abort with the request", cycle);
    @(posedge clk);
    capture_req <= '{valid: 1'b1, at_time: 1'b0, capture_time: '0, snapshot_id: snapshot_id + 1'b1};
    snapshot_id <= snapshot_id + 1'b1;
    abort_pulse <= 1'b1;
    @(posedge clk);
    capture_req.valid <= 1'b0;
    abort_pulse <= 1'b0;
    @(negedge clk);
    check_status_after_abort(snapshot_id - 8'd2, "request cycle");
    wait_cycles(100);
    if (pwr_want || events != events_before) begin
      fail("capture or power-up after an abort in the request cycle");
    end

    // 8. Abort in mid-capture with replay behind the write, then a capture
    // requested in the first cycle after the abort
    $display("[%0d] abort of a running capture", cycle);
    hold <= 1'b1;
    ready_percent = 90;
    request_capture(1'b0, '0);
    queue_request(0, SNAP_SAMPLES);
    expect_now_start();
    wait (status.valid);
    wait_cycles(3000 + $urandom_range(4000, 0));
    if (!status.capturing || expected_offsets.size() == 0) begin
      fail("capture or replay over before the abort");
    end
    abort_capture();
    check_status_after_abort(snapshot_id, "running capture");
    if (events != events_before + 1) begin
      fail($sformatf("%0d capture records for a started capture", events - events_before));
    end
    capture_req <= '{valid: 1'b1, at_time: 1'b0, capture_time: '0, snapshot_id: snapshot_id + 1'b1};
    snapshot_id <= snapshot_id + 1'b1;
    flush <= 1'b1;
    request_starts.delete();
    request_counts.delete();
    @(posedge clk);
    capture_req.valid <= 1'b0;
    flush <= 1'b0;
    queue_request(0, 2046);
    queue_request(40000, 920);
    expect_now_start();
    wait_stream_done();
    wait_capture_done();
    check_status_after_capture();
    if (events != events_before + 2) begin
      fail("no capture record after the abort");
    end

    // 9. Abort in the cycle in which the first sample of a timed capture
    // would be stored
    $display("[%0d] abort at the capture start", cycle);
    events_before = events;
    start_target = tbase_rxtime + 3000;
    abort_at_start <= 1'b1;
    request_capture(1'b1, start_target);
    wait (abort_start_q);
    @(negedge clk);
    abort_at_start <= 1'b0;
    if (!(u_dut.sample_valid_q && u_dut.sample_slot_q >= start_target && status.capturing)) begin
      fail("abort missed the start cycle");
    end
    @(negedge clk);
    check_status_after_abort(snapshot_id - 8'd1, "start cycle");
    wait_cycles(200);
    if (events != events_before || record.valid) begin
      fail("capture record for a capture aborted at its start");
    end

    // 10. Core reset in mid-stream, then a capture from reset
    $display("[%0d] reset in mid-stream", cycle);
    queue_request(0, SNAP_SAMPLES);
    wait_cycles(5000);
    rst_n <= 1'b0;
    wait_cycles(1);
    request_starts.delete();
    request_counts.delete();
    wait_cycles(2);
    if (replay_sample.valid || status.valid || status.capturing || pwr_want || record.valid) begin
      fail("outputs active in reset");
    end
    @(posedge clk);
    rst_n <= 1'b1;
    snapshot_id = 8'd0;
    request_capture(1'b0, '0);
    queue_request(7, 200);
    expect_now_start();
    wait_stream_done();

    hold <= 1'b0;
    wait_cycles(100);
    $display("samples delivered %0d, capture records %0d, power-ups %0d", delivered, events,
             ready_rises);
    if (errors == 0) begin
      $display("TEST PASSED tb_snap");
    end else begin
      $display("TEST FAILED tb_snap: %0d errors", errors);
    end
    $finish;
  end

endmodule
