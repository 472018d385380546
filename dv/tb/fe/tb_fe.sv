// =============================================================================
// tb_fe.sv : unit testbench for mnm_fe
// =============================================================================

`timescale 1ps / 1ps

module tb_fe;
  import mnm_pkg::*;

  localparam int unsigned CORE_HALF_PS = 6000;
  localparam int unsigned FE_NOMINAL_HALF_PS = 5 * CORE_HALF_PS;

  // ---------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------
  logic        core_clk = 1'b0;
  logic        fe_clk = 1'b0;
  int unsigned fe_half_ps = FE_NOMINAL_HALF_PS;
  logic        core_rst_raw_n = 1'b1;
  logic        fe_rst_raw_n = 1'b1;

  // The raw resets fall just after time 0, so that flops starting from
  // random values see a reset edge. The bench synchronizers pass them
  // through with scan_en until then, because a synchronizer that starts low
  // gives the DUT no edge, and the synchronizers inside the sample FIFO then
  // keep their random state until the first clock.
  logic        bench_scan_en = 1'b1;

  initial begin
    #1;
    core_rst_raw_n = 1'b0;
    fe_rst_raw_n   = 1'b0;
    #1;
    bench_scan_en = 1'b0;
  end
  logic        core_rst_n;
  logic        fe_rst_n;

  always #(CORE_HALF_PS) core_clk = !core_clk;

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
    #7300;
    forever #(fe_half_ps) fe_clk = !fe_clk;
  end

  mnm_rst_sync u_core_rst_sync (
      .clk      (core_clk),
      .rst_n_in (core_rst_raw_n),
      .scan_en  (bench_scan_en),
      .rst_n_out(core_rst_n)
  );

  mnm_rst_sync u_fe_rst_sync (
      .clk      (fe_clk),
      .rst_n_in (fe_rst_raw_n && core_rst_raw_n),
      .scan_en  (bench_scan_en),
      .rst_n_out(fe_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Slot strobe and receiver time
  // ---------------------------------------------------------------------------
  logic        [2:0] slot_phase;
  logic              tbase_slot;
  rxtime_t           tbase_rxtime;
  logic              first_slot_done;

  // A receiver time set after sleep: the slot after a request takes jump_to
  int unsigned       jump_requests = 0;
  int unsigned       jumps_made = 0;
  rxtime_t           jump_to = '0;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      slot_phase      <= 3'd4;
      tbase_slot      <= 1'b0;
      tbase_rxtime    <= '0;
      first_slot_done <= 1'b0;
    end else begin
      tbase_slot <= slot_phase == 3'd4;
      slot_phase <= slot_phase == 3'd4 ? 3'd0 : slot_phase + 3'd1;
      if (slot_phase == 3'd4) begin
        if (jump_requests != jumps_made) begin
          tbase_rxtime <= jump_to;
          jumps_made   <= jumps_made + 1;
        end else if (first_slot_done) begin
          tbase_rxtime <= tbase_rxtime + 1;
        end
        first_slot_done <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Front-end pins
  // ---------------------------------------------------------------------------
  logic fe_i_sign = 1'b0;
  logic fe_i_mag = 1'b0;
  logic fe_q_sign = 1'b0;
  logic fe_q_mag = 1'b0;
  logic fe_valid = 1'b0;
  int   valid_percent = 97;
  int   mag_percent = 30;
  int   pulse_left = 0;
  int   pulse_percent = 0;

  always @(posedge fe_clk) begin
    logic [4:0] value;
    value[0] = $urandom_range(99) < 50;
    value[2] = $urandom_range(99) < 50;
    value[1] = $urandom_range(99) < mag_percent;
    value[3] = $urandom_range(99) < mag_percent;
    value[4] = $urandom_range(99) < valid_percent;
    if (pulse_left == 0 && $urandom_range(9999) < pulse_percent) begin
      pulse_left = $urandom_range(40, 4);
    end
    if (pulse_left != 0) begin
      pulse_left = pulse_left - 1;
      value[1]   = 1'b1;
      value[3]   = 1'b1;
    end
    fe_i_sign <= #1000 value[0];
    fe_i_mag  <= #1000 value[1];
    fe_q_sign <= #1000 value[2];
    fe_q_mag  <= #1000 value[3];
    fe_valid  <= #1000 value[4];
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  fe_cfg_t                       cfg;
  fe_status_t                    status;
  logic                          fe_enable;
  logic                          pwr_fe_disable = 1'b0;
  sample_strobe_t                trk_sample;
  logic           [RXTIME_W-3:0] trk_index;
  sample_strobe_t                snap_sample;
  logic           [RXTIME_W-4:0] snap_index;

  mnm_fe u_dut (
      .fe_clk        (fe_clk),
      .fe_rst_n      (fe_rst_n),
      .core_clk      (core_clk),
      .core_rst_n    (core_rst_n),
      .fe_i_sign     (fe_i_sign),
      .fe_i_mag      (fe_i_mag),
      .fe_q_sign     (fe_q_sign),
      .fe_q_mag      (fe_q_mag),
      .fe_valid      (fe_valid),
      .fe_enable     (fe_enable),
      .pwr_fe_disable(pwr_fe_disable),
      .tbase_slot    (tbase_slot),
      .tbase_rxtime  (tbase_rxtime),
      .host_fe_cfg   (cfg),
      .fe_host_status(status),
      .fe_trk_sample (trk_sample),
      .fe_trk_index  (trk_index),
      .fe_snap_sample(snap_sample),
      .fe_snap_index (snap_index),
      .scan_en       (bench_scan_en)
  );

  // ---------------------------------------------------------------------------
  // Reference model of the core side
  // ---------------------------------------------------------------------------
  // The model sees which entry the FIFO wrapper hands out at each slot and
  // checks the pop itself against the refill rule. Everything after the pop
  // is recomputed here from the interface specification.
  typedef struct {
    longint unsigned    index;
    logic [3:0] sample;
  } expected_t;

  typedef struct {int unsigned counts[4];} agc_result_t;

  int unsigned            errors = 0;
  int unsigned            trk_checked = 0;
  int unsigned            snap_checked = 0;
  int unsigned            agc_checked = 0;
  bit                     refilling = 1'b1;
  bit                     start_pending = 1'b1;
  longint unsigned        expected_start = 0;
  bit                     start_check = 1'b0;
  longint unsigned        gaps = 0;
  longint unsigned        blanked = 0;
  longint unsigned        pops = 0;
  logic            [31:0] history = '0;
  int unsigned            hold_left = 0;
  int                     trk_i_sum = 0;
  int                     trk_q_sum = 0;
  int                     snap_i_sum = 0;
  int                     snap_q_sum = 0;
  bit                     agc_pending = 1'b0;
  int unsigned            agc_slots = 0;
  int unsigned            agc_counts           [4];
  expected_t              trk_expected         [$];
  expected_t              snap_expected        [$];
  agc_result_t            agc_expected         [$];
  longint unsigned        drops = 0;
  bit                     wr_ready_seen = 1'b0;
  int unsigned            fe_up_cycles = 0;
  bit                     discarding = 1'b0;
  bit                     slot_seen = 1'b0;
  longint unsigned        last_slot = 0;
  int unsigned            jumps_checked = 0;
  int unsigned            discards = 0;
  int unsigned            disabled_writes = 0;
  int unsigned            disabled_edges = 0;
  int unsigned            disabled_slots = 0;

  function automatic int component(bit sign, bit mag, bit gap);
    if (gap) return 0;
    return (sign ? -1 : 1) * (mag ? 3 : 1);
  endfunction

  function automatic logic [1:0] requantize(int sum, longint unsigned index, int threshold);
    bit sign;
    bit mag;
    sign = sum < 0 || (sum == 0 && index[0]);
    mag  = (sum < 0 ? -sum : sum) >= threshold;
    return {mag, sign};
  endfunction

  task automatic model_reset();
    refilling     = 1'b1;
    start_pending = 1'b1;
    start_check   = 1'b0;
    gaps          = 0;
    blanked       = 0;
    history       = '0;
    hold_left     = 0;
    agc_pending   = 1'b0;
    agc_slots     = 0;
    agc_counts    = '{0, 0, 0, 0};
    drops         = 0;
    discarding    = 1'b0;
    slot_seen     = 1'b0;
    trk_expected.delete();
    snap_expected.delete();
    agc_expected.delete();
  endtask

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("%0t tb_fe: %s", $time, message);
  endtask

  task automatic model_slot(longint unsigned slot, bit pop, logic [4:0] entry, bit jump);
    bit gap;
    bit i_mag;
    bit q_mag;
    int i_value;
    int q_value;
    int mixed_i;
    int mixed_q;
    bit blank;
    bit active;
    int count;
    int event_flags[4];

    gap   = !pop || !entry[4];
    i_mag = entry[1] && cfg.mode_2bit;
    q_mag = entry[3] && cfg.mode_2bit;
    if (gap) gaps++;

    // Mix
    i_value = component(entry[0], i_mag, gap);
    q_value = component(entry[2], q_mag, gap);
    mixed_i = i_value;
    mixed_q = q_value;
    if (cfg.mix == MIX_UP) begin
      case (slot % 4)
        1: begin
          mixed_i = -q_value;
          mixed_q = i_value;
        end
        2: begin
          mixed_i = -i_value;
          mixed_q = -q_value;
        end
        3: begin
          mixed_i = q_value;
          mixed_q = -i_value;
        end
        default: ;
      endcase
    end else if (cfg.mix == MIX_DOWN) begin
      case (slot % 4)
        1: begin
          mixed_i = q_value;
          mixed_q = -i_value;
        end
        2: begin
          mixed_i = -i_value;
          mixed_q = -q_value;
        end
        3: begin
          mixed_i = -q_value;
          mixed_q = i_value;
        end
        default: ;
      endcase
    end

    // Blanking
    active = cfg.blank_enable && cfg.mode_2bit;
    blank  = 1'b0;
    if (!active) begin
      history   = '0;
      hold_left = 0;
    end else begin
      history = {history[30:0], !gap && (i_mag || q_mag)};
      count   = 0;
      for (int position = 0; position <= int'(cfg.blank_window_m1); position++) begin
        count += history[position];
      end
      if (cfg.blank_threshold != 0 && count >= int'(cfg.blank_threshold)) begin
        blank     = 1'b1;
        hold_left = cfg.blank_hold;
      end else if (hold_left != 0) begin
        blank = 1'b1;
        hold_left--;
      end
    end
    if (blank) begin
      mixed_i = 0;
      mixed_q = 0;
      if (!gap) blanked++;
    end

    // AGC
    if (cfg.agc_window != 0) begin
      if (agc_pending) begin
        agc_slots  = 0;
        agc_counts = '{0, 0, 0, 0};
      end
      event_flags = '{
          int'(mixed_i == 3 || mixed_i == -3),
          int'(mixed_i > 0),
          int'(mixed_q == 3 || mixed_q == -3),
          int'(mixed_q > 0)
      };
      for (int index = 0; index < 4; index++) agc_counts[index] += event_flags[index];
      agc_slots++;
      if (agc_slots == cfg.agc_window) begin
        agc_result_t result;
        result.counts = agc_counts;
        agc_expected.push_back(result);
        agc_slots  = 0;
        agc_counts = '{0, 0, 0, 0};
      end
    end else begin
      agc_slots  = 0;
      agc_counts = '{0, 0, 0, 0};
    end
    agc_pending = 1'b0;

    // Decimators. A jump of receiver time starts new sums.
    if (slot % 4 == 0 || jump) begin
      trk_i_sum = 0;
      trk_q_sum = 0;
    end
    if (slot % 8 == 0 || jump) begin
      snap_i_sum = 0;
      snap_q_sum = 0;
    end
    trk_i_sum += mixed_i;
    trk_q_sum += mixed_q;
    snap_i_sum += mixed_i;
    snap_q_sum += mixed_q;
    if (slot % 4 == 3) begin
      expected_t sample;
      logic [1:0] i_bits;
      logic [1:0] q_bits;
      sample.index = slot / 4;
      i_bits = requantize(trk_i_sum, sample.index, cfg.dec4_threshold);
      q_bits = requantize(trk_q_sum, sample.index, cfg.dec4_threshold);
      sample.sample = {q_bits, i_bits};
      trk_expected.push_back(sample);
    end
    if (slot % 8 == 7) begin
      expected_t sample;
      logic [1:0] i_bits;
      logic [1:0] q_bits;
      sample.index = slot / 8;
      i_bits = requantize(snap_i_sum, sample.index, cfg.dec8_threshold);
      q_bits = requantize(snap_q_sum, sample.index, cfg.dec8_threshold);
      sample.sample = {q_bits, i_bits};
      snap_expected.push_back(sample);
    end
  endtask

  // Pop rule, slot model and counter checks
  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      model_reset();
    end else begin
      if (!fe_rst_n) begin
        refilling     = 1'b1;
        start_pending = 1'b1;
        fe_up_cycles  = 0;
      end else if (fe_up_cycles < 100) begin
        fe_up_cycles++;
      end

      if (start_check) begin
        start_check = 1'b0;
        if (status.start_time != expected_start) begin
          fail($sformatf("FE_START %0d, expected %0d", status.start_time, expected_start));
        end
      end

      if (tbase_slot) begin
        bit expect_pop;
        bit jump;
        jump = slot_seen && tbase_rxtime != last_slot + 1;
        slot_seen = 1'b1;
        last_slot = tbase_rxtime;
        if (status.gap_count != 32'(gaps)) begin
          fail($sformatf("FE_GAPS %0d, expected %0d", status.gap_count, gaps));
        end
        if (status.blank_count != 32'(blanked)) begin
          fail($sformatf("FE_BLANKED %0d, expected %0d", status.blank_count, blanked));
        end
        if (fe_up_cycles > 8 && status.running == refilling) begin
          fail("FE_RUNNING does not match the refill state");
        end
        expect_pop = !refilling && !jump && u_dut.u_fifo.rd_valid;
        if (u_dut.u_fifo.rd_ready != (expect_pop || (discarding && u_dut.u_fifo.rd_valid))) begin
          fail($sformatf(
               "slot %0d pop %0b, expected %0b", tbase_rxtime, u_dut.u_fifo.rd_ready, expect_pop));
        end
        if (jump) begin
          jumps_checked++;
          refilling     = 1'b1;
          start_pending = 1'b1;
        end else if (expect_pop) begin
          pops++;
          if (start_pending) begin
            start_pending  = 1'b0;
            expected_start = tbase_rxtime;
            start_check    = 1'b1;
          end
        end else if (!refilling) begin
          refilling     = 1'b1;
          start_pending = 1'b1;
        end
        model_slot(tbase_rxtime, expect_pop, u_dut.u_fifo.rd_data, jump);
        if (jump) begin
          // Entries already queued are dropped until the FIFO is seen empty
          discarding = 1'b1;
        end else begin
          if (refilling && !discarding && u_dut.u_fifo.rd_level >= 4) refilling = 1'b0;
          if (discarding && !u_dut.u_fifo.rd_valid) discarding = 1'b0;
        end
      end else begin
        if (discarding) begin
          if (u_dut.u_fifo.rd_ready != u_dut.u_fifo.rd_valid) begin
            fail("FIFO entry not discarded after a receiver time jump");
          end
          if (u_dut.u_fifo.rd_ready) discards++;
        end else if (u_dut.u_fifo.rd_ready) begin
          fail("FIFO popped outside a slot");
        end
        if (refilling && !discarding && u_dut.u_fifo.rd_level >= 4) refilling = 1'b0;
        if (discarding && !u_dut.u_fifo.rd_valid) discarding = 1'b0;
      end

      if (cfg.agc_restart) agc_pending = 1'b1;
    end
  end

  // Output streams
  always @(posedge core_clk) begin
    if (core_rst_n && trk_sample.valid) begin
      if (trk_expected.size() == 0) begin
        fail($sformatf("unexpected tracking sample %0d", trk_index));
      end else begin
        expected_t sample;
        sample = trk_expected.pop_front();
        trk_checked++;
        if (trk_index != sample.index[RXTIME_W-3:0] || trk_sample.sample != sample.sample) begin
          fail($sformatf(
               "tracking sample %0d = %h, expected %0d = %h",
               trk_index,
               trk_sample.sample,
               sample.index,
               sample.sample
               ));
        end
      end
    end
    if (core_rst_n && snap_sample.valid) begin
      if (snap_expected.size() == 0) begin
        fail($sformatf("unexpected snapshot sample %0d", snap_index));
      end else begin
        expected_t sample;
        sample = snap_expected.pop_front();
        snap_checked++;
        if (snap_index != sample.index[RXTIME_W-4:0] || snap_sample.sample != sample.sample) begin
          fail($sformatf(
               "snapshot sample %0d = %h, expected %0d = %h",
               snap_index,
               snap_sample.sample,
               sample.index,
               sample.sample
               ));
        end
      end
    end
    if (core_rst_n && status.agc_done) begin
      if (agc_expected.size() == 0) begin
        fail("unexpected AGC window end");
      end else begin
        agc_result_t result;
        result = agc_expected.pop_front();
        agc_checked++;
        if (status.agc_i_mag != 24'(result.counts[0]) || status.agc_i_pos != 24'(result.counts[1]) ||
            status.agc_q_mag != 24'(result.counts[2]) || status.agc_q_pos != 24'(result.counts[3])) begin
          fail($sformatf(
               "AGC %0d %0d %0d %0d, expected %0d %0d %0d %0d",
               status.agc_i_mag,
               status.agc_i_pos,
               status.agc_q_mag,
               status.agc_q_pos,
               result.counts[0],
               result.counts[1],
               result.counts[2],
               result.counts[3]
               ));
        end
      end
    end
  end

  // Writes refused by a full FIFO. While the sleep disable has been high for
  // three fe_clk edges nothing may be written or counted.
  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      wr_ready_seen = 1'b0;
    end else begin
      if (u_dut.u_fifo.wr_valid && !u_dut.u_fifo.wr_ready && wr_ready_seen) drops++;
      if (u_dut.u_fifo.wr_ready) wr_ready_seen = 1'b1;
      if (disabled_edges >= 3 && u_dut.u_fifo.wr_valid) disabled_writes++;
    end
    disabled_edges = pwr_fe_disable ? disabled_edges + 1 : 0;
  end

  // fe_enable is registered, so each falling edge shows FE_EN and not the
  // sleep disable as they stood at the falling edge before
  logic fe_enable_expected = 1'b0;
  logic fe_enable_known = 1'b0;

  always @(negedge core_clk) begin
    if (!core_rst_n && fe_enable !== 1'b0) begin
      fail("fe_enable high in core reset");
    end
    if (core_rst_n && fe_enable_known && fe_enable !== fe_enable_expected) begin
      fail("fe_enable is not FE_EN and not the sleep disable of the cycle before");
    end
    fe_enable_expected = cfg.enable && !pwr_fe_disable;
    fe_enable_known    = core_rst_n;
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic wait_slots(int unsigned count);
    repeat (count * 5) @(posedge core_clk);
  endtask

  task automatic apply_reset(fe_cfg_t new_cfg);
    core_rst_raw_n = 1'b0;
    repeat (20) @(posedge core_clk);
    cfg = new_cfg;
    core_rst_raw_n = 1'b1;
    fe_rst_raw_n = 1'b1;
  endtask

  task automatic check_drained(string phase);
    wait_slots(4);
    if (trk_expected.size() > 2 || snap_expected.size() > 2) begin
      fail($sformatf(
           "%s: %0d tracking and %0d snapshot samples outstanding",
           phase,
           trk_expected.size(),
           snap_expected.size()
           ));
    end
    $display("tb_fe: %-28s trk %0d snap %0d agc %0d pops %0d gaps %0d blanked %0d", phase,
             trk_checked, snap_checked, agc_checked, pops, gaps, blanked);
  endtask

  function automatic fe_cfg_t default_cfg();
    fe_cfg_t value;
    value                 = '0;
    value.enable          = 1'b1;
    value.mode_2bit       = 1'b1;
    value.mix             = MIX_NONE;
    value.dec4_threshold  = 4'd6;
    value.dec8_threshold  = 5'd10;
    value.blank_window_m1 = 5'd7;
    value.blank_threshold = 6'd5;
    value.blank_hold      = 16'd10;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Sleep: front end disabled, then receiver time set
  // ---------------------------------------------------------------------------
  task automatic request_jump(longint unsigned target);
    @(posedge core_clk);
    jump_to = 48'(target);
    jump_requests++;
    while (jumps_made != jump_requests) @(posedge core_clk);
  endtask

  task automatic sleep_cycle(longint unsigned advance, int unsigned awake_slots, string phase);
    longint unsigned overflow_before;
    longint unsigned gaps_before;

    // Entry: the disable rises, the FIFO runs empty and every slot is a gap
    @(posedge core_clk);
    pwr_fe_disable <= 1'b1;
    overflow_before = status.overflow_count;
    wait_slots(200);
    gaps_before = gaps;
    wait_slots(100);
    if (gaps - gaps_before != 100) begin
      fail($sformatf("%s: %0d gaps in 100 slots with the front end off", phase, gaps - gaps_before));
    end
    if (status.overflow_count != 32'(overflow_before)) begin
      fail($sformatf("%s: overflow counted with the front end off", phase));
    end

    // Wake: the front end comes back, the FIFO refills, then the set
    @(posedge core_clk);
    pwr_fe_disable <= 1'b0;
    wait_slots(awake_slots);
    request_jump(tbase_rxtime + advance);
    wait_slots(300);
    check_drained(phase);
  endtask

  task automatic sleep_sequence();
    fe_cfg_t phase_cfg;

    #3;
    apply_reset(default_cfg());
    wait_slots(500);
    check_drained("before sleep");

    // Every phase of the set against the decimators, awake long enough to
    // refill before the set
    for (int offset = 0; offset < 8; offset++) begin
      sleep_cycle(longint'(16368) * 300 + offset * 3 + 1, 80,
                  $sformatf("sleep, set phase %0d", offset));
    end

    // Set while the FIFO is still refilling after the wake
    sleep_cycle(5_000_001, 0, "sleep, set during refill");
    sleep_cycle(5_000_002, 1, "sleep, set one slot after");

    // The mix follows the new receiver time
    phase_cfg     = default_cfg();
    phase_cfg.mix = MIX_UP;
    cfg           = phase_cfg;
    wait_slots(200);
    sleep_cycle(7_777_777, 60, "sleep, mix +fs/4");
    phase_cfg.mix = MIX_DOWN;
    cfg           = phase_cfg;
    wait_slots(200);
    sleep_cycle(7_777_778, 60, "sleep, mix -fs/4");

    // FE_EN low stays low across the disable
    cfg.enable <= 1'b0;
    sleep_cycle(1_000_003, 40, "sleep, FE_EN low");
    cfg.enable <= 1'b1;

    // A set with the front end running and no sleep before it
    request_jump(tbase_rxtime + 123_457);
    wait_slots(300);
    check_drained("set without sleep");

    $display("tb_fe: %0d jumps, %0d entries discarded, %0d writes while disabled", jumps_checked,
             discards, disabled_writes);
    if (jumps_checked != 14) fail($sformatf("%0d jumps seen, expected 14", jumps_checked));
    if (discards == 0) fail("no entry was discarded after a jump");
    if (disabled_writes != 0) fail("FIFO written while the front end was disabled");
    if (trk_checked < 2000 || snap_checked < 1000) begin
      fail($sformatf("too few checks: %0d %0d", trk_checked, snap_checked));
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_fe_sleep");
    end else begin
      $display("tb_fe: FAIL, %0d errors", errors);
    end
  endtask

  // Blanking across the jump. Most slots are high and the hold is long, so
  // a hold runs at every jump and the window of the first slots popped after
  // it reaches back to slots strobed before it.
  task automatic blank_sleep_sequence();
    fe_cfg_t phase_cfg;

    #3;
    phase_cfg                 = default_cfg();
    phase_cfg.blank_enable    = 1'b1;
    phase_cfg.blank_window_m1 = 5'd31;
    phase_cfg.blank_threshold = 6'd12;
    phase_cfg.blank_hold      = 16'd60;
    mag_percent               = 60;
    apply_reset(phase_cfg);
    wait_slots(500);
    check_drained("blanking before sleep");

    for (int offset = 0; offset < 6; offset++) begin
      sleep_cycle(longint'(16368) * 300 + offset * 5 + 1, 80,
                  $sformatf("sleep with blanking, set phase %0d", offset));
    end

    $display("tb_fe: %0d jumps, %0d slots blanked", jumps_checked, blanked);
    if (jumps_checked != 6) fail($sformatf("%0d jumps seen, expected 6", jumps_checked));
    if (errors == 0) begin
      $display("TEST PASSED tb_fe_sleep_blank");
    end else begin
      $display("tb_fe: FAIL, %0d errors", errors);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Thresholds written between the slots of a sample
  // ---------------------------------------------------------------------------
  // Each write takes effect at the strobe of a slot 8m + 7, the last slot of
  // a tracking and of a snapshot sample whose earlier slots saw the other
  // value. The thresholds swap between extremes, so any nonzero sum shows
  // which value the sample took.
  task automatic threshold_sequence();
    #3;
    apply_reset(default_cfg());
    wait_slots(300);
    for (int round = 0; round < 32; round++) begin
      do @(posedge core_clk); while (!(tbase_slot && tbase_rxtime[2:0] == 3'd6));
      repeat (4) @(posedge core_clk);
      cfg.dec4_threshold <= round[0] ? 4'd15 : 4'd1;
      cfg.dec8_threshold <= round[0] ? 5'd31 : 5'd1;
      wait_slots($urandom_range(24, 1));
    end
    wait_slots(50);
    check_drained("thresholds written mid-sample");
    if (trk_checked < 150 || snap_checked < 75) begin
      fail($sformatf("too few checks: %0d %0d", trk_checked, snap_checked));
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_fe_threshold_write");
    end else begin
      $display("tb_fe: FAIL, %0d errors", errors);
    end
  endtask

  initial begin
    fe_cfg_t phase_cfg;
    cfg = default_cfg();

    if ($test$plusargs("sleep_blank")) begin
      blank_sleep_sequence();
      $finish;
    end
    if ($test$plusargs("threshold_write")) begin
      threshold_sequence();
      $finish;
    end

    if ($test$plusargs("sleep")) begin
      sleep_sequence();
      $finish;
    end

    // Plain 2-bit stream with invalid entries, once the resets have fallen
    #3;
    apply_reset(default_cfg());
    wait_slots(4000);
    check_drained("2-bit, no mix");

    // Mixes
    phase_cfg     = default_cfg();
    phase_cfg.mix = MIX_UP;
    apply_reset(phase_cfg);
    wait_slots(2000);
    check_drained("mix +fs/4");

    phase_cfg     = default_cfg();
    phase_cfg.mix = MIX_DOWN;
    apply_reset(phase_cfg);
    wait_slots(2000);
    check_drained("mix -fs/4");

    // Blanking on pulse bursts
    phase_cfg              = default_cfg();
    phase_cfg.blank_enable = 1'b1;
    pulse_percent          = 40;
    mag_percent            = 15;
    apply_reset(phase_cfg);
    wait_slots(4000);
    check_drained("blanking 8/5/10");

    phase_cfg                 = default_cfg();
    phase_cfg.blank_enable    = 1'b1;
    phase_cfg.blank_window_m1 = 5'd31;
    phase_cfg.blank_threshold = 6'd20;
    phase_cfg.blank_hold      = 16'd0;
    phase_cfg.mix             = MIX_UP;
    apply_reset(phase_cfg);
    wait_slots(4000);
    check_drained("blanking 32/20/0 with mix");

    // 1-bit mode ignores magnitudes and blanking
    phase_cfg                = default_cfg();
    phase_cfg.mode_2bit      = 1'b0;
    phase_cfg.blank_enable   = 1'b1;
    phase_cfg.dec4_threshold = 4'd4;
    phase_cfg.dec8_threshold = 5'd6;
    apply_reset(phase_cfg);
    wait_slots(2000);
    check_drained("1-bit");
    pulse_percent = 0;
    mag_percent = 30;

    // AGC windows, restarted mid-window
    phase_cfg = default_cfg();
    apply_reset(phase_cfg);
    wait_slots(50);
    @(posedge core_clk);
    cfg.agc_window  <= 24'd100;
    cfg.agc_restart <= 1'b1;
    @(posedge core_clk);
    cfg.agc_restart <= 1'b0;
    wait_slots(537);
    @(posedge core_clk);
    cfg.agc_window  <= 24'd37;
    cfg.agc_restart <= 1'b1;
    @(posedge core_clk);
    cfg.agc_restart <= 1'b0;
    wait_slots(1000);
    check_drained("AGC windows");

    // Front-end reset under traffic, receiver time keeps running
    fe_rst_raw_n = 1'b0;
    repeat (3) @(posedge fe_clk);
    fe_rst_raw_n = 1'b1;
    wait_slots(2000);
    check_drained("fe reset");

    // Slow front-end clock empties the FIFO, a fast one fills it
    fe_half_ps = FE_NOMINAL_HALF_PS + 600;
    wait_slots(2000);
    fe_half_ps = FE_NOMINAL_HALF_PS - 600;
    wait_slots(2000);
    fe_half_ps = FE_NOMINAL_HALF_PS;
    wait_slots(200);
    check_drained("clock drift");
    $display("tb_fe: %0d writes refused by a full FIFO", drops);
    if (drops == 0) fail("the fast clock produced no overflow");
    if (status.overflow_count != 32'(drops)) begin
      fail($sformatf("FE_OVERFLOWS %0d, expected %0d", status.overflow_count, drops));
    end

    // Overflow count survives an fe reset
    fe_rst_raw_n = 1'b0;
    repeat (2) @(posedge fe_clk);
    fe_rst_raw_n = 1'b1;
    wait_slots(500);
    check_drained("fe reset after overflow");
    if (status.overflow_count != 32'(drops)) begin
      fail($sformatf("FE_OVERFLOWS %0d after fe reset, expected %0d", status.overflow_count, drops
           ));
    end

    if (trk_checked < 6000 || snap_checked < 3000 || agc_checked < 100) begin
      fail($sformatf("too few checks: %0d %0d %0d", trk_checked, snap_checked, agc_checked));
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_fe");
      $display("tb_fe: %0d tracking, %0d snapshot and %0d AGC results checked", trk_checked,
               snap_checked, agc_checked);
    end else begin
      $display("tb_fe: FAIL, %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #2_000_000_000;
    $display("tb_fe: FAIL, time-out");
    $finish;
  end

endmodule
