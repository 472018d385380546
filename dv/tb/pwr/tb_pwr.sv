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
  logic core_clk = 1'b0;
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

  always #(CORE_PERIOD_PS / 2) core_clk = !core_clk;

  // Cycle budget from +max_cycles
  longint unsigned watchdog_cycles = 0;
  longint unsigned watchdog_limit = 0;

  initial void'($value$plusargs("max_cycles=%d", watchdog_limit));

  always @(posedge core_clk) begin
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
  pwr_cfg_t                      cfg;
  pwr_status_t                   status;
  logic        [NUM_ENGINES-1:0] eng_busy = '0;
  logic        [NUM_ENGINES-1:0] eng_clk_en;
  logic                          loop_busy = 1'b0;
  logic                          loop_clk_en;
  logic                          acq_want = 1'b0;
  logic                          acq_ready;
  logic                          acq_clk_en;
  logic                          acq_rst_n;
  logic                          snap_want = 1'b0;
  logic                          snap_ready;
  logic                          acq_pwr_req;
  logic                          acq_pwr_ack = 1'b0;
  logic                          acq_iso_en;
  logic                          snap_pwr_req;
  logic                          snap_pwr_ack = 1'b0;
  logic                          snap_iso_en;
  logic                          core_clk_req;
  logic                          core_clk_ack = 1'b1;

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
      .aon_wake_req       (1'b0)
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

  always @(posedge acq_rst_n) begin
    if (core_rst_n) begin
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
    if (core_rst_n && aon_rst_n && aon_ticks > 2) begin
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
