// =============================================================================
// tb_pwr.sv : unit testbench for mnm_pwr
// =============================================================================

`timescale 1ps / 1ps

module tb_pwr;
  import mnm_pkg::*;

  localparam longint unsigned CORE_PERIOD_PS = 12000;
  localparam longint unsigned AON_PERIOD_PS = 30_518_000;

  // ---------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------
  logic core_clk_free = 1'b0;
  logic core_clk_run = 1'b1;
  logic core_clk_gate = 1'b1;
  logic core_clk;
  logic aon_clk = 1'b0;
  logic core_rst_raw_n = 1'b1;
  logic aon_rst_raw_n = 1'b1;

  // The raw resets fall just after time 0, so that flops starting from
  // random values see a reset edge
  initial begin
    #1;
    core_rst_raw_n = 1'b0;
    aon_rst_raw_n  = 1'b0;
  end
  logic core_rst_n;
  logic aon_rst_n;

  // The SoC clock controller stops the core clock only in its low phase
  always #(CORE_PERIOD_PS / 2) core_clk_free = !core_clk_free;
  always @(negedge core_clk_free) core_clk_gate <= core_clk_run;
  assign core_clk = core_clk_free && core_clk_gate;

  // Cycle budget from +max_cycles, counted on the free-running clock so that
  // a clock that never restarts still ends the test
  longint unsigned watchdog_cycles = 0;
  longint unsigned watchdog_limit = 0;

  initial void'($value$plusargs("max_cycles=%d", watchdog_limit));

  always @(posedge core_clk_free) begin
    watchdog_cycles++;
    if (watchdog_limit != 0 && watchdog_cycles > watchdog_limit) begin
      $display("TEST FAILED: cycle watchdog at %0d cycles", watchdog_limit);
      $finish;
    end
  end

  initial begin
    #3333;
    forever #(AON_PERIOD_PS / 2) aon_clk = !aon_clk;
  end

  mnm_rst_sync u_core_rst_sync (
      .clk      (core_clk),
      .rst_n_in (core_rst_raw_n),
      .scan_en  (1'b0),
      .rst_n_out(core_rst_n)
  );

  mnm_rst_sync u_aon_rst_sync (
      .clk      (aon_clk),
      .rst_n_in (aon_rst_raw_n),
      .scan_en  (1'b0),
      .rst_n_out(aon_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  pwr_cfg_t                            cfg;
  pwr_status_t                         status;
  logic              [NUM_ENGINES-1:0] eng_busy = '0;
  logic              [NUM_ENGINES-1:0] eng_clk_en;
  logic                                loop_busy = 1'b0;
  logic                                loop_clk_en;
  logic                                acq_want = 1'b0;
  logic                                acq_ready;
  logic                                acq_clk_en;
  logic                                acq_rst_n;
  logic                                snap_want = 1'b0;
  logic                                snap_ready;
  logic                                acq_pwr_req;
  logic                                acq_pwr_ack = 1'b0;
  logic                                acq_iso_en;
  logic                                snap_pwr_req;
  logic                                snap_pwr_ack = 1'b0;
  logic                                snap_iso_en;
  logic                                core_clk_req;
  logic                                core_clk_ack = 1'b1;
  logic                                wake_req = 1'b0;
  logic                                slot;
  rxtime_t                             rxtime;
  logic                                acq_idle;
  logic                                acq_stop;
  sleep_trk_ctrl_t                     trk_ctrl;
  sleep_trk_status_t                   trk_status;
  logic                                loop_idle;
  sleep_tbase_ctrl_t                   tbase_ctrl;
  logic                                tbase_idle;
  logic                                fe_disable;
  logic                                drain;
  logic                                drained;

  mnm_pwr u_dut (
      .core_clk           (core_clk),
      .core_rst_n         (core_rst_n),
      .aon_clk            (aon_clk),
      .aon_rst_n          (aon_rst_n),
      .scan_en            (1'b0),
      .host_pwr_cfg       (cfg),
      .pwr_host_status    (status),
      .trk_pwr_eng_busy   (eng_busy),
      .pwr_eng_clk_en     (eng_clk_en),
      .loop_pwr_busy      (loop_busy),
      .pwr_loop_clk_en    (loop_clk_en),
      .acqctl_pwr_acq_want(acq_want),
      .pwr_acq_ready      (acq_ready),
      .pwr_acq_clk_en     (acq_clk_en),
      .pwr_acq_rst_n      (acq_rst_n),
      .snap_pwr_want      (snap_want),
      .pwr_snap_ready     (snap_ready),
      .acq_pwr_req        (acq_pwr_req),
      .acq_pwr_ack        (acq_pwr_ack),
      .acq_iso_en         (acq_iso_en),
      .snap_pwr_req       (snap_pwr_req),
      .snap_pwr_ack       (snap_pwr_ack),
      .snap_iso_en        (snap_iso_en),
      .core_clk_req       (core_clk_req),
      .core_clk_ack       (core_clk_ack),
      .aon_wake_req       (wake_req),
      .tbase_slot         (slot),
      .tbase_rxtime       (rxtime),
      .acqctl_pwr_idle    (acq_idle),
      .pwr_acq_stop       (acq_stop),
      .pwr_trk_sleep      (trk_ctrl),
      .trk_pwr_sleep      (trk_status),
      .loop_pwr_idle      (loop_idle),
      .pwr_tbase_sleep    (tbase_ctrl),
      .tbase_pwr_idle     (tbase_idle),
      .pwr_fe_disable     (fe_disable),
      .pwr_host_drain     (drain),
      .host_pwr_drained   (drained)
  );

  int unsigned errors = 0;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("%0t tb_pwr: %s", $time, message);
  endtask

  task automatic wait_cycles(longint unsigned count);
    repeat (count) @(posedge core_clk);
  endtask

  // ---------------------------------------------------------------------------
  // SoC power controller
  // ---------------------------------------------------------------------------
  // Acknowledges follow requests after a random delay that is not aligned to
  // the core clock.
  always @(acq_pwr_req) begin
    logic level;
    level = acq_pwr_req;
    #($urandom_range(900_000, 20_000));
    if (acq_pwr_req == level) acq_pwr_ack = level;
  end

  always @(snap_pwr_req) begin
    logic level;
    level = snap_pwr_req;
    #($urandom_range(900_000, 20_000));
    if (snap_pwr_req == level) snap_pwr_ack = level;
  end

  // ---------------------------------------------------------------------------
  // ACQ domain as seen from inside
  // ---------------------------------------------------------------------------
  // A gated copy of the core clock counts the edges the domain sees in reset
  // after each power-up, and every step is checked against the raw
  // acknowledge.
  logic        acq_clk;
  int unsigned reset_edges = 0;
  int unsigned acq_power_ups = 0;
  int unsigned snap_power_ups = 0;

  mnm_clk_gate u_acq_clk_gate (
      .clk      (core_clk),
      .clk_en   (acq_clk_en),
      .test_en  (1'b0),
      .clk_gated(acq_clk)
  );

  always @(posedge acq_clk) begin
    if (!acq_rst_n) reset_edges++;
    if (core_rst_n && !acq_pwr_ack) fail("ACQ clock runs without acknowledge");
  end

  always @(posedge acq_clk_en) reset_edges = 0;

  // Edges from random initial values before the raw reset falls are ignored
  always @(posedge acq_rst_n) begin
    if (core_rst_n && $time > 1) begin
      if (reset_edges != 4) fail($sformatf("ACQ reset held for %0d clock edges", reset_edges));
      if (!acq_pwr_ack) fail("ACQ reset released without acknowledge");
      acq_power_ups++;
    end
  end

  always @(negedge acq_iso_en) begin
    if (!acq_rst_n || !acq_pwr_ack) fail("ACQ clamps opened before power and reset release");
  end

  always @(negedge snap_iso_en) begin
    if (!snap_pwr_ack) fail("SNAP clamps opened before acknowledge");
    snap_power_ups++;
  end

  always @(posedge core_clk) begin
    if (core_rst_n) begin
      if (acq_ready && (acq_iso_en || !acq_rst_n)) fail("ACQ ready while not fully up");
      if (snap_ready && snap_iso_en) fail("SNAP ready while clamped");
    end
  end

  task automatic wait_acq(logic ready_level);
    longint unsigned waited;
    waited = 0;
    while ((acq_ready !== ready_level || (ready_level == 0 && (acq_pwr_ack || acq_pwr_req))) &&
           waited < 400) begin
      @(posedge core_clk);
      waited++;
    end
    if (waited >= 400) fail($sformatf("ACQ domain did not reach ready %0b", ready_level));
  endtask

  task automatic wait_snap(logic ready_level);
    longint unsigned waited;
    waited = 0;
    while ((snap_ready !== ready_level || (ready_level == 0 && (snap_pwr_ack || snap_pwr_req))) &&
           waited < 400) begin
      @(posedge core_clk);
      waited++;
    end
    if (waited >= 400) fail($sformatf("SNAP domain did not reach ready %0b", ready_level));
  endtask

  // ---------------------------------------------------------------------------
  // Clock enables and activity counts
  // ---------------------------------------------------------------------------
  longint unsigned                   cycles_model = 0;
  longint unsigned                   eng_on_model         [NUM_ENGINES];
  logic            [NUM_ENGINES-1:0] eng_expected = '0;
  logic                              loop_expected = 1'b0;
  bit                                random_busy = 1'b0;

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      cycles_model  = 0;
      eng_on_model  = '{0, 0};
      eng_expected  = '0;
      loop_expected = 1'b0;
    end else begin
      if (eng_clk_en != eng_expected) begin
        fail($sformatf("engine clock enables %b, expected %b", eng_clk_en, eng_expected));
      end
      if (loop_clk_en != loop_expected) fail("loop clock enable");
      if (status.cycle_count != 32'(cycles_model)) begin
        fail($sformatf("CYCLE_COUNT %0d, expected %0d", status.cycle_count, cycles_model));
      end
      if (status.eng0_on_count != 32'(eng_on_model[0]) ||
          status.eng1_on_count != 32'(eng_on_model[1])) begin
        fail($sformatf(
             "ENG_ON %0d %0d, expected %0d %0d",
             status.eng0_on_count,
             status.eng1_on_count,
             eng_on_model[0],
             eng_on_model[1]
             ));
      end

      // Values after this edge
      if (cfg.count_clear) begin
        cycles_model = 0;
        eng_on_model = '{0, 0};
      end else begin
        cycles_model++;
        for (int engine = 0; engine < NUM_ENGINES; engine++) begin
          eng_on_model[engine] += eng_expected[engine];
        end
      end
      eng_expected  = eng_busy | {NUM_ENGINES{!cfg.gate_enable}};
      loop_expected = loop_busy || !cfg.gate_enable;

      if (random_busy) begin
        eng_busy  <= 2'($urandom());
        loop_busy <= $urandom_range(3) == 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Always-on counter
  // ---------------------------------------------------------------------------
  longint unsigned aon_ticks = 0;
  int unsigned     tick_checks = 0;

  always @(posedge aon_clk) begin
    if (!aon_rst_n) aon_ticks = 0;
    else aon_ticks++;
  end

  // The count reaches the core within a few core cycles of each aon edge
  always @(posedge aon_clk) begin
    #(20 * CORE_PERIOD_PS);
    if (core_rst_n && aon_rst_n && aon_ticks > 2 && !sleep_mode) begin
      tick_checks++;
      if (status.tick_count != 32'(aon_ticks)) begin
        fail($sformatf("TICK_COUNT %0d, expected %0d", status.tick_count, aon_ticks));
      end
      if (!core_clk_req) fail("core clock request low");
    end
  end

  // Restarts calibration and checks the next results against the clock
  // periods, allowing one core cycle for the tick synchronizer
  int unsigned cal_checks = 0;

  task automatic check_calibration(int unsigned k, int unsigned avg_log2, int unsigned windows);
    longint unsigned        expected_x1000;
    longint unsigned        value;
    longint unsigned        deadline;
    int unsigned            seen;
    logic            [31:0] last_value;

    cfg.cal_enable <= 1'b0;
    wait_cycles(2);
    cfg.cal_k        <= 4'(k);
    cfg.cal_avg_log2 <= 3'(avg_log2);
    cfg.cal_enable   <= 1'b1;
    expected_x1000 = (longint'(1) << (k + avg_log2)) * AON_PERIOD_PS * 1000 / CORE_PERIOD_PS;
    deadline       = (windows + 2) * (expected_x1000 / 1000 + 10);
    seen           = 0;
    last_value     = status.cal_value;
    while (seen < windows && deadline != 0) begin
      @(posedge core_clk);
      deadline--;
      if (status.cal_valid && status.cal_value != last_value) begin
        value      = status.cal_value;
        last_value = status.cal_value;
        seen++;
        cal_checks++;
        if (value * 1000 + 1000 < expected_x1000 || value * 1000 > expected_x1000 + 1000) begin
          fail($sformatf(
               "CAL_VALUE %0d for 2^%0d ticks, expected %0d.%03d",
               value,
               k + avg_log2,
               expected_x1000 / 1000,
               expected_x1000 % 1000
               ));
        end
      end
    end
    if (seen == 0) fail($sformatf("no calibration result for 2^%0d ticks", k + avg_log2));
    $display("tb_pwr: %0d calibration results for 2^%0d ticks, last %0d, expected %0d.%03d", seen,
             k + avg_log2, last_value, expected_x1000 / 1000, expected_x1000 % 1000);
  endtask

  // Waits for the next calibration result and checks it against a window of
  // 2^window_log2 ticks, allowing one core cycle for the tick synchronizer
  task automatic expect_cal_window(int unsigned window_log2, string what);
    longint unsigned        expected_x1000;
    longint unsigned        deadline;
    longint unsigned        value;
    logic            [31:0] last_value;

    expected_x1000 = (longint'(1) << window_log2) * AON_PERIOD_PS * 1000 / CORE_PERIOD_PS;
    deadline       = 2 * (longint'(1) << window_log2) * (AON_PERIOD_PS / CORE_PERIOD_PS + 10);
    last_value     = status.cal_value;
    while (status.cal_value == last_value && deadline != 0) begin
      @(posedge core_clk);
      deadline--;
    end
    value = status.cal_value;
    cal_checks++;
    if (deadline == 0) begin
      fail($sformatf("%s: no calibration result", what));
    end else if (value * 1000 + 1000 < expected_x1000 || value * 1000 > expected_x1000 + 1000) begin
      fail($sformatf(
           "%s: CAL_VALUE %0d, expected %0d.%03d for 2^%0d ticks",
           what,
           value,
           expected_x1000 / 1000,
           expected_x1000 % 1000,
           window_log2
           ));
    end
  endtask

  // CAL_K and CAL_AVG written inside the first window after CAL_EN rises,
  // and again one tick into the second. Each window differs in length from
  // the one before it, so every result shows as a change of CAL_VALUE. The
  // AON domain leaves its reset a few ticks into the run, which ends a
  // window, so the test starts later.
  task automatic test_cal_write();
    wait_cycles(8 * AON_PERIOD_PS / CORE_PERIOD_PS);
    cfg.cal_k        <= 4'd1;
    cfg.cal_avg_log2 <= 3'd0;
    cfg.cal_enable   <= 1'b1;
    wait_cycles(3 * AON_PERIOD_PS / CORE_PERIOD_PS / 2);
    cfg.cal_k        <= 4'd2;
    cfg.cal_avg_log2 <= 3'd1;
    expect_cal_window(1, "window running at the first write");
    wait_cycles(AON_PERIOD_PS / CORE_PERIOD_PS);
    cfg.cal_k        <= 4'd0;
    cfg.cal_avg_log2 <= 3'd0;
    expect_cal_window(3, "window running at the second write");
    expect_cal_window(0, "window after the second write");
  endtask

  // ---------------------------------------------------------------------------
  // SoC clock controller
  // ---------------------------------------------------------------------------
  // The clock stops and starts after a random delay, and the acknowledge
  // follows three periods later
  int unsigned clock_delay_max_ps = 300_000;
  int unsigned clock_stops = 0;

  always @(core_clk_req) begin
    logic level;
    level = core_clk_req;
    #($urandom_range(clock_delay_max_ps, 20_000));
    if (core_clk_req === level) begin
      if (!level) begin
        core_clk_run = 1'b0;
        #(3 * CORE_PERIOD_PS);
        core_clk_ack = 1'b0;
        clock_stops++;
      end else begin
        core_clk_run = 1'b1;
        #(3 * CORE_PERIOD_PS);
        core_clk_ack = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Receiver time
  // ---------------------------------------------------------------------------
  // Slots every five cycles, with the strobe in the cycle of the new value.
  // The set takes effect in the cycle after its strobe, and only if it moves
  // receiver time forward.
  int unsigned slot_phase;
  rxtime_t     noted_time;
  rxtime_t     set_time;
  logic        set_pending;

  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rxtime      <= '0;
      slot        <= 1'b0;
      slot_phase  <= 0;
      noted_time  <= '0;
      set_pending <= 1'b0;
    end else begin
      set_pending <= tbase_ctrl.set;
      if (tbase_ctrl.set) set_time <= noted_time + tbase_ctrl.elapsed;
      slot       <= slot_phase == 4;
      slot_phase <= slot_phase == 4 ? 0 : slot_phase + 1;
      if (tbase_ctrl.note) noted_time <= rxtime;
      if (set_pending && set_time > rxtime) rxtime <= set_time;
      else if (slot_phase == 4) rxtime <= rxtime + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Other units
  // ---------------------------------------------------------------------------
  // Each unit answers at once unless the test stalls it. The engines stop at a
  // block boundary and finish propagation after a random delay.
  bit          stall_acq = 1'b0;
  bit          stall_trk = 1'b0;
  bit          stall_loop = 1'b0;
  bit          stall_tbase = 1'b0;
  bit          stall_drain = 1'b0;
  int unsigned propagate_left;
  logic        trk_held;
  logic        trk_done;
  block_t      stop_block;

  assign acq_idle   = !stall_acq;
  assign loop_idle  = !stall_loop;
  assign tbase_idle = !stall_tbase;
  assign drained    = !stall_drain;
  assign trk_status = '{held: trk_held, stop_block: stop_block, done: trk_done};

  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      trk_held       <= 1'b0;
      trk_done       <= 1'b0;
      stop_block     <= '0;
      propagate_left <= 0;
    end else begin
      trk_done <= 1'b0;
      if (!trk_ctrl.hold) begin
        trk_held <= 1'b0;
      end else if (!trk_held && !stall_trk && slot && rxtime[7:0] == 8'd0) begin
        trk_held   <= 1'b1;
        stop_block <= block_t'(rxtime >> 8);
      end
      if (trk_ctrl.start) begin
        propagate_left <= $urandom_range(3000, 30);
      end else if (propagate_left != 0) begin
        propagate_left <= propagate_left - 1;
        if (propagate_left == 1) trk_done <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sleep reference
  // ---------------------------------------------------------------------------
  // Elapsed slots as the specification writes them, by a wide division
  function automatic rxtime_t expected_slots(input logic [31:0] ticks, input logic [31:0] cal_value,
                                             input int unsigned shift, input bit cal_valid);
    logic [127:0] numerator;
    logic [127:0] denominator;
    if (!cal_valid) begin
      cal_value = 32'd639375;
      shift     = 8;
    end
    numerator   = 128'(ticks) * 128'(cal_value) * 2 + (128'(5) << shift);
    denominator = 128'(10) << shift;
    return rxtime_t'(numerator / denominator);
  endfunction

  localparam int AWAKE = 0;
  localparam int ACQ_STOP = 1;
  localparam int TRK_STOP = 2;
  localparam int TIME_STOP = 3;
  localparam int DRAIN = 4;
  localparam int NOTE = 5;
  localparam int ASLEEP = 6;
  localparam int WAKE_TIME = 7;
  localparam int PROPAGATE = 8;
  localparam int RESUME = 9;

  bit                 sleep_mode = 1'b0;
  bit                 expect_lost = 1'b0;
  bit                 expect_duty = 1'b0;
  bit                 time_unknown_model = 1'b1;
  int unsigned        cal_shift_model = 0;
  logic        [31:0] note_tick;
  logic        [31:0] last_tick;
  logic        [31:0] wake_ticks;
  rxtime_t            wake_slots;
  rxtime_t            wake_t1;
  block_t             wake_block;
  int unsigned        notes_seen = 0;
  int unsigned        sets_seen = 0;
  int unsigned        wakes_seen = 0;
  int unsigned        duty_starts = 0;
  int unsigned        steps_since_wake = 0;
  int unsigned        last_state = 0;
  logic        [31:0] sleep_count_model = 0;
  rxtime_t            duty_end_model;
  rxtime_t            duty_start_slot;
  logic               duty_enable_prev = 1'b0;
  logic               duty_due_prev = 1'b0;
  int unsigned        duty_rise_cycle = 0;
  int unsigned        model_cycle = 0;
  int unsigned        propagate_wake_ms = 0;
  logic               request_prev = 1'b0;

  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      last_state        = AWAKE;
      sleep_count_model = 0;
      duty_enable_prev  = 1'b0;
      duty_due_prev     = 1'b0;
      duty_rise_cycle   = model_cycle;
      request_prev      = 1'b0;
      steps_since_wake  = 0;
    end else if (sleep_mode) begin
      // Tick edges seen since the wake report
      if (status.sleep_state == WAKE_TIME && status.tick_count != last_tick) begin
        steps_since_wake++;
      end

      if (tbase_ctrl.note) begin
        notes_seen++;
        note_tick = status.tick_count;
        if (status.sleep_state != NOTE) fail("note outside NOTE");
        if (status.tick_count != last_tick + 1) fail("note not at a tick step");
        if (!drain || !trk_ctrl.hold || !acq_stop || !tbase_ctrl.asleep || !drained)
          fail("note before entry done");
      end

      if (tbase_ctrl.set) begin
        sets_seen++;
        wake_ticks = expect_lost ? 32'd0 : status.tick_count - note_tick;
        wake_slots =
            expected_slots(wake_ticks, status.cal_value, cal_shift_model, status.cal_valid);
        wake_t1 = noted_time + wake_slots;
        if (status.tick_count != last_tick + 1) fail("receiver time set off a tick step");
        if (steps_since_wake < 2) fail("receiver time set at the first tick edge after wake");
        if (fe_disable) fail("receiver time set with the front end disabled");
        if (tbase_ctrl.elapsed != wake_slots) begin
          fail($sformatf(
               "elapsed %0d slots for %0d ticks, expected %0d",
               tbase_ctrl.elapsed,
               wake_ticks,
               wake_slots
               ));
        end
      end

      if (set_pending) begin
        wake_block = block_t'((wake_t1 > rxtime ? wake_t1 : rxtime) >> 8) + RESUME_BLOCKS;
        if (expect_lost && wake_t1 > rxtime) fail("t1 ahead of receiver time after an AON reset");
      end
      if (trk_ctrl.start && trk_ctrl.resume_block != wake_block) begin
        fail($sformatf("resume block %0d, expected %0d", trk_ctrl.resume_block, wake_block));
      end
      if (tbase_ctrl.resume && tbase_ctrl.resume_block != wake_block) fail("resume block to tbase");
      if (trk_done && rxtime >= rxtime_t'(wake_block) * 256)
        fail("propagation past the resume block");

      if (fe_disable != (status.sleep_state == ASLEEP)) begin
        fail("front-end disable outside ASLEEP");
      end

      // Completion of a sleep
      if (last_state == RESUME && status.sleep_state == AWAKE) begin
        wakes_seen++;
        sleep_count_model++;
        if (status.sleep_elapsed != wake_ticks) fail("SLEEP_ELAPSED");
        if (status.sleep_resume != wake_block[31:0]) fail("SLEEP_RESUME");
        if (status.time_unknown != (time_unknown_model || expect_lost))
          fail("TIME_UNKNOWN after wake");
        if (status.nominal != !status.cal_valid) fail("NOMINAL after wake");
      end
      if (status.sleep_count != sleep_count_model) fail("SLEEP_COUNT");

      // Wake period from the later of the first DUTY_EN cycle and the last
      // PROPAGATE cycle, the first DUTY_EN cycle winning a tie
      if (cfg.duty_enable && !duty_enable_prev) begin
        duty_rise_cycle = model_cycle;
        duty_end_model  = rxtime + rxtime_t'(cfg.wake_ms) * SLOTS_PER_MS;
      end
      if (last_state == PROPAGATE && status.sleep_state == RESUME &&
          model_cycle - 1 > duty_rise_cycle) begin
        duty_end_model = {wake_block, 8'd0} + rxtime_t'(propagate_wake_ms) * SLOTS_PER_MS;
      end
      if (status.sleep_state == PROPAGATE) propagate_wake_ms = cfg.wake_ms;

      // The duty cycle leaves AWAKE after the first slot at or after the end
      // of the wake period, and at no other time
      if (duty_due_prev && status.sleep_state != ACQ_STOP) begin
        fail($sformatf("no sleep after slot %0d, the end of the wake period", duty_end_model));
      end
      if (last_state == AWAKE && status.sleep_state == ACQ_STOP && !request_prev) begin
        duty_starts++;
        duty_start_slot = rxtime;
        if (!expect_duty) fail("sleep started without a request");
        else if (!duty_due_prev) begin
          fail($sformatf("duty-cycle sleep at slot %0d, expected %0d", rxtime, duty_end_model));
        end
      end
      duty_due_prev = cfg.duty_enable && slot && status.sleep_state == AWAKE &&
          rxtime >= duty_end_model;
      if (status.wake_event != (last_state == RESUME && status.sleep_state == AWAKE)) begin
        fail("wake event not in the first cycle awake");
      end

      duty_enable_prev = cfg.duty_enable;
      request_prev     = cfg.sleep_request;
      last_state       = status.sleep_state;
      model_cycle++;
    end
    last_tick = status.tick_count;
    if (status.sleep_state != WAKE_TIME) steps_since_wake = 0;
  end

  // Every calibration result during the sleep tests against the clock
  // periods, so that the elapsed-time check does not rest on the design's
  // own value
  logic [31:0] cal_seen = '0;
  int unsigned cal_results = 0;

  always @(posedge core_clk) begin
    if (sleep_mode && core_rst_n && status.cal_valid && status.cal_value != cal_seen) begin
      longint unsigned expected_x1000;
      cal_seen = status.cal_value;
      cal_results++;
      expected_x1000 = (longint'(1) << cal_shift_model) * AON_PERIOD_PS * 1000 / CORE_PERIOD_PS;
      if (longint'(cal_seen) * 1000 + 1000 < expected_x1000 ||
          longint'(cal_seen) * 1000 > expected_x1000 + 1000) begin
        fail($sformatf(
             "CAL_VALUE %0d after sleep, expected %0d.%03d",
             cal_seen,
             expected_x1000 / 1000,
             expected_x1000 % 1000
             ));
      end
    end
  end

  // Clock request low time in ticks, and the cycles with it low
  int unsigned req_low_ticks = 0;

  always @(posedge aon_clk) begin
    if (!core_clk_req) req_low_ticks++;
  end

  // ---------------------------------------------------------------------------
  // Elapsed arithmetic on its own
  // ---------------------------------------------------------------------------
  logic    calc_start = 1'b0;
  logic    [31:0] calc_ticks = '0;
  logic    [31:0] calc_cal = '0;
  logic    [ 4:0] calc_shift = '0;
  logic    calc_busy;
  logic    calc_done;
  rxtime_t calc_slots;

  mnm_pwr_elapsed u_elapsed (
      .clk      (core_clk),
      .rst_n    (core_rst_n),
      .start    (calc_start),
      .ticks    (calc_ticks),
      .cal_value(calc_cal),
      .cal_shift(calc_shift),
      .busy     (calc_busy),
      .done     (calc_done),
      .slots    (calc_slots)
  );

  task automatic check_elapsed(int unsigned vectors);
    int unsigned cycles;
    for (int vector = 0; vector < vectors; vector++) begin
      case (vector % 5)
        0: calc_ticks <= $urandom_range(40000, 1);
        1: calc_ticks <= $urandom();
        2: calc_ticks <= vector < 5 ? '1 : $urandom_range(16, 0);
        default: calc_ticks <= $urandom_range(1 << 24, 1);
      endcase
      case (vector % 3)
        0: calc_cal <= vector < 3 ? '1 : $urandom();
        1: calc_cal <= 32'd2497 << $urandom_range(11, 0);
        default: calc_cal <= $urandom_range(32'h00100000, 0);
      endcase
      calc_shift <= 5'($urandom_range(22, 0));
      calc_start <= 1'b1;
      @(posedge core_clk);
      calc_start <= 1'b0;
      cycles = 0;
      do begin
        @(posedge core_clk);
        cycles++;
      end while (!calc_done && cycles < 200);
      if (cycles > 110) fail($sformatf("elapsed arithmetic took %0d cycles", cycles));
      if (calc_slots != expected_slots(calc_ticks, calc_cal, calc_shift, 1'b1)) begin
        fail($sformatf(
             "%0d ticks x %0d / 5 x 2^%0d gave %0d, expected %0d",
             calc_ticks,
             calc_cal,
             calc_shift,
             calc_slots,
             expected_slots(
                 calc_ticks, calc_cal, calc_shift, 1'b1
             )
             ));
      end
    end
    $display("tb_pwr: %0d elapsed-slot vectors checked", vectors);
  endtask

  // ---------------------------------------------------------------------------
  // Sleep scenarios
  // ---------------------------------------------------------------------------
  task automatic wait_free(longint unsigned cycles);
    repeat (cycles) @(posedge core_clk_free);
  endtask

  task automatic wait_state(int state, longint unsigned limit, string what);
    longint unsigned waited = 0;
    while (status.sleep_state != state && waited < limit) begin
      @(posedge core_clk_free);
      waited++;
    end
    if (waited >= limit) fail($sformatf("%s: state %0d not reached", what, state));
    wait_cycles(2);
  endtask

  task automatic clear_time_unknown();
    @(posedge core_clk);
    cfg.time_unknown_clear <= 1'b1;
    @(posedge core_clk);
    cfg.time_unknown_clear <= 1'b0;
    time_unknown_model = 1'b0;
    @(posedge core_clk);
    if (status.time_unknown) fail("TIME_UNKNOWN not cleared");
  endtask

  task automatic request_sleep();
    @(posedge core_clk);
    cfg.sleep_request <= 1'b1;
    @(posedge core_clk);
    cfg.sleep_request <= 1'b0;
  endtask

  // One sleep of the given length, with random short stalls of every unit
  task automatic sleep_by_timer(int unsigned ticks, string what);
    int unsigned wakes_before = wakes_seen;
    cfg.sleep_ticks <= SLEEP_TICKS_W'(ticks);
    req_low_ticks = 0;
    stall_acq = $urandom_range(1);
    stall_loop = $urandom_range(1);
    stall_tbase = $urandom_range(1);
    stall_drain = $urandom_range(1);
    request_sleep();
    wait_cycles($urandom_range(400, 10));
    stall_acq = 1'b0;
    wait_cycles($urandom_range(400, 10));
    stall_loop = 1'b0;
    wait_cycles($urandom_range(400, 10));
    stall_tbase = 1'b0;
    wait_cycles($urandom_range(400, 10));
    stall_drain = 1'b0;
    wait_state(ASLEEP, 40 * 2600, what);
    wait_state(AWAKE, (ticks + 40) * 2600, what);
    if (wakes_seen != wakes_before + 1) fail($sformatf("%s: no completed wake", what));
    if (ticks >= 3 ? req_low_ticks != ticks + 1 : req_low_ticks > 4) begin
      fail($sformatf("%s: clock request low for %0d ticks, sleep of %0d", what, req_low_ticks, ticks
           ));
    end
    if (status.sleep_elapsed < ticks + 3)
      fail($sformatf("%s: only %0d ticks elapsed", what, status.sleep_elapsed));
    $display("tb_pwr: %s, %0d ticks asleep, %0d elapsed, resume block %0d", what, req_low_ticks,
             status.sleep_elapsed, status.sleep_resume);
  endtask

  task automatic test_sleep_basic();
    // Without calibration the nominal ratio is used
    sleep_by_timer(12, "sleep with nominal calibration");
    if (!status.nominal) fail("NOMINAL not set");

    cfg.cal_k        <= 4'd2;
    cfg.cal_avg_log2 <= 3'd1;
    cfg.cal_enable   <= 1'b1;
    cal_shift_model = 3;
    wait_free(20 * 2600);
    if (!status.cal_valid) fail("no calibration before sleep");

    // The ACQ domain kept by ACQ_KEEP is switched off for the sleep
    cfg.acq_keep <= 1'b1;
    wait_acq(1'b1);
    fork
      sleep_by_timer(25, "sleep by timer with ACQ kept");
      begin
        wait_state(NOTE, 40 * 2600, "ACQ release");
        if (acq_pwr_req || acq_pwr_ack) fail("ACQ powered at the note");
      end
    join
    wait_acq(1'b1);

    // ACQ_RETAIN keeps it through the sleep
    cfg.acq_retain <= 1'b1;
    fork
      sleep_by_timer(7, "sleep with ACQ retained");
      begin
        wait_state(ASLEEP, 40 * 2600, "ACQ retain");
        if (!acq_pwr_req) fail("retained ACQ domain released");
      end
    join
    cfg.acq_retain <= 1'b0;
    cfg.acq_keep   <= 1'b0;
    wait_acq(1'b0);

    for (int round = 0; round < 3; round++) begin
      sleep_by_timer($urandom_range(60, 1), "sleep by timer");
    end
  endtask

  task automatic test_entry_order();
    int unsigned wakes_before = wakes_seen;
    cfg.sleep_ticks <= SLEEP_TICKS_W'(5);
    stall_acq   = 1'b1;
    stall_trk   = 1'b1;
    stall_loop  = 1'b1;
    stall_tbase = 1'b1;
    stall_drain = 1'b1;
    request_sleep();
    wait_cycles(3000);
    if (status.sleep_state != ACQ_STOP || trk_ctrl.hold) fail("entry passed a busy acquisition");
    stall_acq = 1'b0;
    wait_cycles(3000);
    if (status.sleep_state != TRK_STOP || tbase_ctrl.asleep) fail("entry passed running engines");
    stall_trk = 1'b0;
    wait_cycles(3000);
    if (status.sleep_state != TRK_STOP || tbase_ctrl.asleep) fail("entry passed a busy loop");
    stall_loop = 1'b0;
    wait_cycles(3000);
    if (status.sleep_state != TIME_STOP || drain) fail("entry passed an open epoch");
    stall_tbase = 1'b0;

    // Long enough for the arm handshake with the AON domain to end
    repeat (8) begin
      wait_cycles(3000);
      if (status.sleep_state != DRAIN || fe_disable || tbase_ctrl.note)
        fail("entry passed an undrained host");
    end
    stall_drain = 1'b0;
    wait_state(AWAKE, 60 * 2600, "entry order");
    if (wakes_seen != wakes_before + 1) fail("entry order: no wake");
  endtask

  task automatic test_wake_pin();
    int unsigned wakes_before = wakes_seen;
    cfg.sleep_ticks <= SLEEP_TICKS_W'(4000);
    req_low_ticks = 0;
    request_sleep();
    wait_state(ASLEEP, 40 * 2600, "pin wake");
    wait_free(30 * 2600);
    @(posedge aon_clk);
    wake_req <= 1'b1;
    wait (core_clk_req);
    @(posedge aon_clk);
    wake_req <= 1'b0;
    wait_state(AWAKE, 40 * 2600, "pin wake");
    if (wakes_seen != wakes_before + 1) fail("pin wake: no wake");
    if (req_low_ticks > 40) fail($sformatf("pin wake after %0d ticks", req_low_ticks));
    $display("tb_pwr: wake by pin after %0d ticks, %0d elapsed", req_low_ticks,
             status.sleep_elapsed);
  endtask

  // A wake request held from entry gives the shortest sleep
  task automatic test_wake_during_entry();
    int unsigned wakes_before = wakes_seen;
    int unsigned stops_before = clock_stops;
    cfg.sleep_ticks <= SLEEP_TICKS_W'(4000);
    req_low_ticks = 0;
    stall_drain   = 1'b1;
    request_sleep();
    wait_state(DRAIN, 40 * 2600, "wake during entry");
    @(posedge aon_clk);
    wake_req <= 1'b1;
    wait_cycles(500);
    stall_drain = 1'b0;
    wait_state(WAKE_TIME, 40 * 2600, "wake during entry");
    @(posedge aon_clk);
    wake_req <= 1'b0;
    wait_state(AWAKE, 40 * 2600, "wake during entry");
    if (wakes_seen != wakes_before + 1) fail("wake during entry: no wake");
    if (clock_stops != stops_before + 1) fail("wake during entry: clock not stopped once");
    if (req_low_ticks > 3) fail($sformatf("wake during entry slept %0d ticks", req_low_ticks));
  endtask

  // DR6: the core reset withdraws the request and the core leaves reset awake
  task automatic test_core_reset_asleep();
    cfg.sleep_ticks <= SLEEP_TICKS_W'(4000);
    request_sleep();
    wait (!core_clk_ack);
    wait_free(5000);
    req_low_ticks  = 0;
    core_rst_raw_n = 1'b0;
    wait (core_clk_req);
    if (req_low_ticks > 3)
      fail($sformatf("core reset woke the clock after %0d ticks", req_low_ticks));
    wait (core_clk_ack);
    wait_cycles(10);
    core_rst_raw_n = 1'b1;
    @(posedge core_rst_n);
    @(posedge core_clk);
    if (status.sleep_state != AWAKE || !status.time_unknown || drain || acq_stop || trk_ctrl.hold) begin
      fail("core did not leave reset awake with receiver time unknown");
    end
    sleep_count_model  = 0;
    time_unknown_model = 1'b1;
    wait_free(4 * 2600);
    clear_time_unknown();
    sleep_by_timer(9, "sleep after core reset");
  endtask

  // An AON reset ends the sleep, and receiver time keeps t0
  task automatic test_aon_reset_asleep();
    cfg.sleep_ticks <= SLEEP_TICKS_W'(4000);
    request_sleep();
    wait (!core_clk_ack);
    wait_free(5000);
    expect_lost   = 1'b1;
    aon_rst_raw_n = 1'b0;
    #(2 * AON_PERIOD_PS);
    aon_rst_raw_n = 1'b1;
    wait_state(AWAKE, 40 * 2600, "AON reset asleep");
    if (!status.time_unknown) fail("AON reset: TIME_UNKNOWN not set");
    expect_lost = 1'b0;
    time_unknown_model = 1'b1;
    clear_time_unknown();
    sleep_by_timer(6, "sleep after AON reset");
  endtask

  // An AON reset in DRAIN after the arm handshake ends the sleep at the
  // note, and the clock must not stop at all, neither in the sleep nor
  // after it. The reset is released before DRAIN ends, or held past it so
  // that the note follows its release.
  task automatic test_aon_reset_entry(bit held_past_drain, string what);
    int unsigned stops_before = clock_stops;
    cfg.sleep_ticks <= SLEEP_TICKS_W'(8);
    stall_drain = 1'b1;
    request_sleep();
    wait_state(DRAIN, 40 * 2600, what);

    // Six ticks give the arm handshake time to end
    wait_free(6 * 2600);
    req_low_ticks = 0;
    expect_lost   = 1'b1;
    aon_rst_raw_n = 1'b0;
    #(2 * AON_PERIOD_PS);
    if (held_past_drain) begin
      stall_drain = 1'b0;
      wait_state(NOTE, 40 * 2600, what);
      #(2 * AON_PERIOD_PS);
      aon_rst_raw_n = 1'b1;
    end else begin
      aon_rst_raw_n = 1'b1;
      wait_free(2600);
      stall_drain = 1'b0;
    end
    wait_state(AWAKE, 40 * 2600, what);
    if (!status.time_unknown) fail($sformatf("%s: TIME_UNKNOWN not set", what));

    // Long enough for a late acceptance of the request to stop the clock
    wait_free(12 * 2600);
    if (clock_stops != stops_before || req_low_ticks != 0) begin
      fail($sformatf(
           "%s: clock stopped %0d times, request low for %0d ticks",
           what,
           clock_stops - stops_before,
           req_low_ticks
           ));
    end
    expect_lost = 1'b0;
    time_unknown_model = 1'b1;
    clear_time_unknown();
    sleep_by_timer(6, $sformatf("sleep after %s", what));
  endtask

  task automatic test_duty_cycle();
    int unsigned wakes_before = wakes_seen;
    cfg.sleep_ticks <= SLEEP_TICKS_W'(40);
    cfg.wake_ms     <= WAKE_MS_W'(2);
    expect_duty = 1'b1;
    @(posedge core_clk);
    cfg.duty_enable <= 1'b1;
    while (wakes_seen < wakes_before + 3) begin
      wait_free(1000);
    end
    cfg.duty_enable <= 1'b0;
    wait_state(AWAKE, 40 * 2600, "duty cycle end");
    wait_free(300_000);

    // DUTY_EN set at each phase of the slot starts no sleep before its
    // wake period has run. Phase 4 goes first, so that DUTY_EN rises on a
    // slot strobe after the last wake period has run out.
    for (int step = 0; step < 5; step++) begin
      int phase = (step + 4) % 5;
      @(posedge core_clk);
      while (slot_phase != phase) @(posedge core_clk);
      cfg.duty_enable <= 1'b1;
      wait_cycles(40);
      cfg.duty_enable <= 1'b0;
      wait_cycles(10);
    end

    if (wakes_seen != wakes_before + 3) fail("sleep after the duty cycle ended");
    if (duty_starts != 3) fail($sformatf("%0d duty-cycle sleeps", duty_starts));
    expect_duty = 1'b0;
  endtask

  // DUTY_EN rises in the cycle of this falling edge with WAKE_MS 1, and
  // WAKE_MS is 2 from the next cycle, so the end of the wake period shows
  // which start and which WAKE_MS were taken
  task automatic raise_duty(output rxtime_t rise_slot);
    cfg.duty_enable = 1'b1;
    cfg.wake_ms     = WAKE_MS_W'(1);
    rise_slot       = rxtime;
    @(negedge core_clk);
    cfg.wake_ms = WAKE_MS_W'(2);
  endtask

  typedef enum int {
    RISE_BEFORE_REQUEST,
    RISE_IN_DRAIN,
    RISE_IN_WAKE_TIME,
    RISE_IN_PROPAGATE,
    RISE_NEAR_RESUME,
    RISE_AWAKE,
    RISE_AT_SLOT
  } duty_rise_t;

  // One DUTY_EN rise against a SLEEP_REQ sleep. For RISE_NEAR_RESUME the
  // rise is the given number of cycles after the last PROPAGATE cycle, which
  // the bench places from its own propagation count. RISE_AT_SLOT rises on a
  // slot strobe with no sleep, after the last wake period has run out.
  task automatic duty_rise_case(duty_rise_t point, int offset, string what);
    int unsigned     starts_before = duty_starts;
    longint unsigned waited = 0;
    bit              from_rise;
    rxtime_t         rise_slot;
    rxtime_t         expected;

    cfg.sleep_ticks <= SLEEP_TICKS_W'(6);
    cfg.wake_ms     <= WAKE_MS_W'(3);
    @(negedge core_clk);
    case (point)
      RISE_BEFORE_REQUEST: begin
        raise_duty(rise_slot);
        request_sleep();
      end
      RISE_IN_DRAIN: begin
        stall_drain = 1'b1;
        request_sleep();
        wait_state(DRAIN, 40 * 2600, what);
        @(negedge core_clk);
        raise_duty(rise_slot);
        wait_cycles(200);
        stall_drain = 1'b0;
      end
      RISE_IN_WAKE_TIME: begin
        request_sleep();
        wait_state(WAKE_TIME, 60 * 2600, what);
        @(negedge core_clk);
        raise_duty(rise_slot);
      end
      RISE_IN_PROPAGATE: begin
        request_sleep();
        wait_state(PROPAGATE, 60 * 2600, what);
        @(negedge core_clk);
        raise_duty(rise_slot);
      end
      RISE_NEAR_RESUME: begin
        request_sleep();
        wait_state(PROPAGATE, 60 * 2600, what);
        do @(negedge core_clk); while (propagate_left != 2);
        repeat (offset + 2) @(negedge core_clk);
        raise_duty(rise_slot);
      end
      RISE_AWAKE: begin
        request_sleep();
        wait_state(RESUME, 60 * 2600, what);
        wait_state(AWAKE, 10 * 2600, what);
        wait_cycles(100);
        @(negedge core_clk);
        raise_duty(rise_slot);
      end
      default: begin
        wait_free(200_000);
        do @(negedge core_clk); while (!slot);
        raise_duty(rise_slot);
      end
    endcase

    // A rise in the last PROPAGATE cycle or later keeps its own period
    from_rise = point == RISE_AWAKE || point == RISE_AT_SLOT ||
        (point == RISE_NEAR_RESUME && offset >= 0);
    while (duty_starts == starts_before && waited < 500_000) begin
      @(posedge core_clk_free);
      waited++;
    end
    expected = from_rise ? rise_slot + rxtime_t'(SLOTS_PER_MS) :
        {wake_block, 8'd0} + rxtime_t'(2 * SLOTS_PER_MS);
    if (duty_starts == starts_before) begin
      fail($sformatf("%s: no duty-cycle sleep", what));
    end else if (duty_start_slot != expected) begin
      fail($sformatf(
           "%s: duty-cycle sleep at slot %0d, expected %0d", what, duty_start_slot, expected));
    end
    $display("tb_pwr: %s, duty-cycle sleep at slot %0d, expected %0d", what, duty_start_slot,
             expected);
    @(posedge core_clk);
    cfg.duty_enable <= 1'b0;
    wait_state(AWAKE, 60 * 2600, what);
  endtask

  task automatic test_duty_rise();
    expect_duty = 1'b1;
    duty_rise_case(RISE_BEFORE_REQUEST, 0, "DUTY_EN set before SLEEP_REQ");
    duty_rise_case(RISE_IN_DRAIN, 0, "DUTY_EN set in DRAIN");
    duty_rise_case(RISE_IN_WAKE_TIME, 0, "DUTY_EN set in WAKE_TIME");
    duty_rise_case(RISE_IN_PROPAGATE, 0, "DUTY_EN set early in PROPAGATE");
    for (int offset = -2; offset <= 3; offset++) begin
      duty_rise_case(RISE_NEAR_RESUME, offset, $sformatf(
                     "DUTY_EN first high %0d cycles after the last PROPAGATE cycle", offset));
    end
    duty_rise_case(RISE_AWAKE, 0, "DUTY_EN set after the wake");
    duty_rise_case(RISE_AT_SLOT, 0, "DUTY_EN set on a slot strobe after the period ran out");
    expect_duty = 1'b0;
  endtask

  `include "tb_pwr_collide.svh"

  task automatic run_sleep_tests(bit duty);
    sleep_mode      = 1'b1;
    cfg.sleep_ticks = SLEEP_TICKS_W'(32768);
    cfg.wake_ms     = WAKE_MS_W'(100);
    wait_cycles(20);
    if (!status.time_unknown || status.sleep_state != AWAKE) fail("sleep status after reset");
    clear_time_unknown();
    if (duty) begin
      cfg.cal_k      <= 4'd1;
      cfg.cal_enable <= 1'b1;
      cal_shift_model = 1;
      wait_free(8 * 2600);
      if ($test$plusargs("duty_request")) begin
        test_duty_request();
      end else begin
        test_duty_cycle();
        test_duty_rise();
      end
    end else begin
      check_elapsed(300);
      test_sleep_basic();
      test_entry_order();
      test_wake_pin();
      test_wake_during_entry();
      test_aon_reset_asleep();
      test_aon_reset_entry(1'b0, "AON reset late in DRAIN");
      test_aon_reset_entry(1'b1, "AON reset through the end of DRAIN");
      test_core_reset_asleep();
    end
    $display("tb_pwr: %0d notes, %0d sets, %0d wakes, %0d clock stops", notes_seen, sets_seen,
             wakes_seen, clock_stops);
    if (wakes_seen < (duty ? 3 : 12)) fail("too few wakes");
    if (cal_results < 5) fail($sformatf("only %0d calibration results", cal_results));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    cfg             = '0;
    cfg.gate_enable = 1'b1;
    cfg.cal_k       = 4'd11;
    eng_on_model    = '{0, 0};

    wait_cycles(5);
    aon_rst_raw_n  = 1'b1;
    core_rst_raw_n = 1'b1;
    wait_cycles(20);

    if ($test$plusargs("sleep") || $test$plusargs("duty")) begin
      string run_name;
      run_name = "tb_pwr";
      void'($value$plusargs("test=%s", run_name));
      run_sleep_tests($test$plusargs("duty"));
      if (errors == 0) $display("TEST PASSED %s", run_name);
      else $display("tb_pwr: FAIL, %0d errors", errors);
      $finish;
    end
    if ($test$plusargs("cal_write")) begin
      test_cal_write();
      if (cal_checks != 3) fail("too few calibration checks");
      if (errors == 0) $display("TEST PASSED tb_pwr_cal_write");
      else $display("tb_pwr: FAIL, %0d errors", errors);
      $finish;
    end
    if (acq_pwr_req || !acq_iso_en || acq_rst_n || acq_clk_en || acq_ready) begin
      fail("ACQ domain not off after reset");
    end

    // ACQ power-up and power-down, by job and by keep
    for (int round = 0; round < 6; round++) begin
      acq_want <= 1'b1;
      wait_acq(1'b1);
      wait_cycles($urandom_range(60, 5));
      acq_want <= 1'b0;
      wait_acq(1'b0);
    end
    cfg.acq_keep <= 1'b1;
    wait_acq(1'b1);
    acq_want <= 1'b1;
    wait_cycles(30);
    cfg.acq_keep <= 1'b0;
    wait_cycles(30);
    if (!acq_ready) fail("ACQ dropped while a job still wants it");
    acq_want <= 1'b0;
    wait_acq(1'b0);

    // Want withdrawn before the acknowledge arrives
    for (int round = 0; round < 4; round++) begin
      acq_want <= 1'b1;
      wait_cycles(3);
      acq_want <= 1'b0;
      wait_acq(1'b0);
      wait_cycles(10);
    end

    // SNAP domain, including overlap with ACQ
    for (int round = 0; round < 4; round++) begin
      snap_want <= 1'b1;
      acq_want  <= round[0];
      wait_snap(1'b1);
      wait_cycles($urandom_range(40, 2));
      snap_want <= 1'b0;
      wait_snap(1'b0);
      acq_want <= 1'b0;
      wait_acq(1'b0);
    end
    $display("tb_pwr: ACQ power-ups %0d, SNAP power-ups %0d", acq_power_ups, snap_power_ups);
    if (acq_power_ups < 7 || snap_power_ups < 4) fail("too few power-ups");

    // Clock enables with gating on and off, and a counter clear
    random_busy = 1'b1;
    wait_cycles(2000);
    cfg.gate_enable <= 1'b0;
    wait_cycles(500);
    cfg.gate_enable <= 1'b1;
    wait_cycles(500);
    cfg.count_clear <= 1'b1;
    @(posedge core_clk);
    cfg.count_clear <= 1'b0;
    wait_cycles(1000);
    random_busy = 1'b0;
    eng_busy  <= '0;
    loop_busy <= 1'b0;

    // Calibration over 1, 2 and 8 ticks
    check_calibration(0, 0, 3);
    check_calibration(1, 0, 3);
    check_calibration(2, 1, 2);

    // An AON reset in the middle of a window discards it, so every result
    // that follows still covers whole windows
    fork
      begin
        wait_cycles(8000);
        aon_rst_raw_n = 1'b0;
        #(2 * AON_PERIOD_PS);
        aon_rst_raw_n = 1'b1;
      end
    join_none
    check_calibration(2, 1, 2);

    // Core reset with the ACQ domain up
    acq_want <= 1'b1;
    wait_acq(1'b1);
    core_rst_raw_n = 1'b0;
    #1;
    if (acq_rst_n || !acq_iso_en || acq_ready || acq_clk_en) fail("core reset left ACQ open");
    acq_want <= 1'b0;
    wait_cycles(4);
    core_rst_raw_n = 1'b1;
    wait (!acq_pwr_ack);
    wait_cycles(10);
    acq_want <= 1'b1;
    wait_acq(1'b1);
    acq_want <= 1'b0;
    wait_acq(1'b0);

    $display("tb_pwr: %0d tick count checks", tick_checks);
    if (tick_checks < 20 || cal_checks < 8) fail("too few tick count or calibration checks");
    if (errors == 0) $display("TEST PASSED tb_pwr");
    else $display("tb_pwr: FAIL, %0d errors", errors);
    $finish;
  end

endmodule
