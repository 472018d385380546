// =============================================================================
// tb_tbase.sv : unit testbench for mnm_tbase
// =============================================================================

`timescale 1ps / 1ps

module tb_tbase;
  import mnm_pkg::*;

  localparam int unsigned CORE_HALF_PS = 6000;
  localparam longint unsigned SLOTS_PER_MS_L = 16368;

  // ---------------------------------------------------------------------------
  // Clock, reset and cycle count
  // ---------------------------------------------------------------------------
  logic            core_clk = 1'b0;
  logic            core_rst_raw_n = 1'b1;
  logic            core_rst_n;
  longint unsigned first_edge_ps = 0;
  bit              started = 1'b0;

  always #(CORE_HALF_PS) core_clk = !core_clk;

  // The raw reset falls just after time 0, so that the synchronizer and the
  // flops behind it see an edge whatever their random start values
  initial #1 core_rst_raw_n = 1'b0;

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

  mnm_rst_sync u_core_rst_sync (
      .clk      (core_clk),
      .rst_n_in (core_rst_raw_n),
      .scan_en  (1'b0),
      .rst_n_out(core_rst_n)
  );

  // Position 0 is the cycle of the slot 0 strobe, which starts at the first
  // edge after the synchronized reset is released. Receiver time is then
  // position / 5 and the slot phase position % 5. Positions come from $time
  // so that no process races another for a shared counter.
  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      started = 1'b0;
    end else if (!started) begin
      started       = 1'b1;
      first_edge_ps = $time;
    end
  end

  // Cycle that starts at the current edge
  function automatic longint unsigned current_position();
    return ($time - first_edge_ps) / (2 * CORE_HALF_PS);
  endfunction

  // Cycle whose values are sampled at the current edge
  function automatic longint unsigned sampled_position();
    return current_position() - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  tbase_cfg_t        cfg;
  tbase_status_t     status;
  logic              timemark = 1'b0;
  logic              pps;
  logic              tbase_slot;
  rxtime_t           tbase_rxtime;
  latch_t            latch;
  block_report_t     report          [NUM_ENGINES];
  block_mask_t       mask;
  record_req_t       record;
  logic              record_ready;
  sleep_tbase_ctrl_t sleep_ctrl = '0;
  logic              tbase_idle;
  prop_report_t      prop = '0;

  mnm_tbase u_dut (
      .core_clk               (core_clk),
      .core_rst_n             (core_rst_n),
      .timemark               (timemark),
      .pps                    (pps),
      .host_tbase_cfg         (cfg),
      .tbase_host_status      (status),
      .tbase_slot             (tbase_slot),
      .tbase_rxtime           (tbase_rxtime),
      .tbase_trk_latch        (latch),
      .trk_tbase_report       (report),
      .trk_tbase_mask         (mask),
      .loop_status            ('0),
      .post_tbase_sync        ('0),
      .tbase_host_record      (record),
      .host_tbase_record_ready(record_ready),
      .pwr_tbase_sleep        (sleep_ctrl),
      .tbase_pwr_idle         (tbase_idle),
      .trk_tbase_prop         (prop)
  );

  int unsigned errors = 0;

  task automatic wait_cycles(longint unsigned count);
    repeat (count) @(posedge core_clk);
  endtask

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("%0t tb_tbase: %s", $time, message);
  endtask

  // ---------------------------------------------------------------------------
  // Receiver time
  // ---------------------------------------------------------------------------
  // Receiver time counts slots from base_time at base_position, a slot strobe
  // position. A set after sleep moves the base to the slot strobe of t1.
  int unsigned     slots_checked = 0;
  longint unsigned base_position = 0;
  longint unsigned base_time = 0;
  longint unsigned old_base_position = 0;
  longint unsigned old_base_time = 0;

  function automatic longint unsigned rxtime_at(longint unsigned position);
    if (position < base_position) return old_base_time + (position - old_base_position) / 5;
    return base_time + (position - base_position) / 5;
  endfunction

  function automatic void set_base(longint unsigned position, longint unsigned time_value);
    old_base_position = base_position;
    old_base_time     = base_time;
    base_position     = position;
    base_time         = time_value;
  endfunction

  always @(posedge core_clk) begin
    if (core_rst_n && started && $time > first_edge_ps) begin
      if (tbase_rxtime != rxtime_at(sampled_position())) begin
        fail($sformatf("receiver time %0d at position %0d", tbase_rxtime, sampled_position()));
      end
      if (tbase_slot != (sampled_position() % 5 == 0)) begin
        fail($sformatf("slot strobe %0b at position %0d", tbase_slot, sampled_position()));
      end
      if (tbase_slot) slots_checked++;
    end
  end

  // ---------------------------------------------------------------------------
  // Expected records
  // ---------------------------------------------------------------------------
  record_t     expected_records           [$];
  int unsigned records_checked = 0;
  int unsigned meas_checked = 0;
  int unsigned events_checked = 0;
  int unsigned epochs_expected = 0;

  // Host side of the record port, ready within 48 cycles unless blocked
  int unsigned ready_wait = 0;
  bit          slow_host = 1'b0;
  bit          host_blocked = 1'b0;
  bit          record_valid_before = 1'b0;

  // Timemark queue model. A lost timemark is flagged in the next EVENT record
  // formed, which is the one whose valid rises next.
  int unsigned events_waiting = 0;
  int unsigned lost_since = 0;
  int unsigned lost_total = 0;
  int unsigned lost_flags_checked = 0;

  // The SKIPPED record and a timemark taken just after the set may be
  // queued in either order, because the specification gives the SKIPPED
  // record only a deadline. The expected record of the same code is then
  // brought to the front before its fields are compared.
  bit          event_order_free = 1'b0;

  function automatic void take_event_first(logic [7:0] code);
    record_t words;
    if (expected_records.size() == 0 || expected_records[0][32+:8] == code) return;
    foreach (expected_records[index]) begin
      if (expected_records[index][7:0] == REC_EVENT && expected_records[index][32+:8] == code) begin
        words = expected_records[index];
        expected_records.delete(index);
        expected_records.push_front(words);
        return;
      end
    end
  endfunction

  always @(posedge core_clk) begin
    if (core_rst_n && record.valid && !record_valid_before && record.record[7:0] == REC_EVENT) begin
      if (events_waiting == 0) fail("EVENT record formed with none waiting in the model");
      else events_waiting--;
      if (event_order_free) take_event_first(record.record[32+:8]);
      if (expected_records.size() != 0 && expected_records[0][7:0] == REC_EVENT) begin
        expected_records[0][32+8] = lost_since != 0;
        expected_records[0][32+16+:8] = 8'(lost_since > 255 ? 255 : lost_since);
        if (lost_since != 0) lost_flags_checked++;
      end
      lost_since = 0;
    end
    record_valid_before = core_rst_n && record.valid;
  end

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      record_ready <= 1'b0;
      ready_wait = 0;
    end else if (host_blocked) begin
      record_ready <= 1'b0;
    end else begin
      if (record.valid && record_ready && record.record[7:0] == REC_MEAS_HDR) claim_optional();
      if (record.valid && record_ready) begin
        record_t expected;
        records_checked++;
        if (record.ring != RING_MEAS) fail("record not for the measurement ring");
        if (expected_records.size() == 0) begin
          fail($sformatf("unexpected record type %0h", record.record[7:0]));
        end else begin
          expected = expected_records.pop_front();
          for (int word = 0; word < RECORD_WORDS; word++) begin
            if (record.record[32*word+:32] != expected[32*word+:32]) begin
              fail($sformatf(
                   "record type %0h word %0d = %h, expected %h",
                   expected[7:0],
                   word,
                   record.record[32*word+:32],
                   expected[32*word+:32]
                   ));
            end
          end
          if (expected[7:0] == REC_MEAS) meas_checked++;
          if (expected[7:0] == REC_EVENT) events_checked++;
        end
      end
      if (record.valid && !(record_ready && ready_wait == 0)) begin
        if (ready_wait == 0) ready_wait = slow_host ? 40 : $urandom_range(40);
        else ready_wait--;
        record_ready <= ready_wait == 0;
      end else begin
        record_ready <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracking engine model
  // ---------------------------------------------------------------------------
  // Every block is processed during the next one. The enabled channels are
  // dealt alternately to the engines, and each engine reports a channel every
  // 64 cycles, engine 1 one cycle after engine 0 or in the same cycle.
  logic            [NUM_CHANNELS-1:0] enabled = '1;
  int unsigned                        restart_percent = 1;
  int unsigned                        epoch_percent = 15;
  int unsigned                        same_cycle = 0;
  bit                                 fixed_report_timing = 1'b0;
  longint unsigned                    report_position = 0;

  longint unsigned                    cycles_count               [NUM_CHANNELS];
  longint unsigned                    epochs_count               [NUM_CHANNELS];
  logic            [            31:0] channel_generation         [NUM_CHANNELS];

  bit                                 meas_enabled = 1'b0;
  longint unsigned                    next_epoch = 0;
  longint unsigned                    period_slots = 0;
  longint unsigned                    epoch_index = 0;
  longint unsigned                    epoch_floor = 0;
  record_t                            meas_pending               [NUM_CHANNELS];
  bit                                 latch_seen_at_start = 1'b0;
  longint unsigned                    latch_valid_since = 0;
  longint unsigned                    latch_margin_min = '1;

  // Latch timing and value
  always @(posedge core_clk) begin
    if (core_rst_n && started) begin
      if (latch.valid && latch_valid_since == 0) latch_valid_since = sampled_position();
      if (!latch.valid) latch_valid_since = 0;
    end
  end

  // MEAS_EN clears. An epoch is cancelled by a clear before the cycle in
  // which it closes, by its last report or by the three-block rule, and
  // written whole after it. A clear in that very cycle may go either way,
  // so its records wait in optional_records until a MEAS_HDR claims them.
  typedef enum int {
    EPOCH_CANCELLED,
    EPOCH_WRITTEN,
    EPOCH_EITHER
  } outcome_e;

  longint unsigned clear_positions              [$];
  record_t         optional_records             [$];
  int unsigned     optional_claimed = 0;
  int unsigned     stale_reports = 0;
  outcome_e        last_outcome = EPOCH_WRITTEN;
  longint unsigned latch_close_position = 0;

  function automatic bit cleared_before(int unsigned clears_seen, longint unsigned position);
    return clear_positions.size() > clears_seen && clear_positions[clears_seen] < position;
  endfunction

  function automatic outcome_e epoch_outcome(int unsigned clears_seen,
                                             longint unsigned close_position);
    if (clear_positions.size() <= clears_seen) return EPOCH_WRITTEN;
    if (clear_positions[clears_seen] < close_position) return EPOCH_CANCELLED;
    if (clear_positions[clears_seen] == close_position) return EPOCH_EITHER;
    return EPOCH_WRITTEN;
  endfunction

  // A header with none expected takes the records of an epoch left open
  function automatic void claim_optional();
    if (expected_records.size() != 0 || optional_records.size() == 0) return;
    foreach (optional_records[index]) expected_records.push_back(optional_records[index]);
    optional_records.delete();
    optional_claimed++;
    epoch_index++;
    epochs_expected++;
  endfunction

  int unsigned resets = 0;

  task automatic model_reset();
    epoch_floor = 0;
    foreach (cycles_count[channel]) begin
      cycles_count[channel]       = 0;
      epochs_count[channel]       = 0;
      channel_generation[channel] = '0;
    end
    expected_records.delete();
    meas_enabled      = 1'b0;
    epoch_index       = 0;
    base_position     = 0;
    base_time         = 0;
    old_base_position = 0;
    old_base_time     = 0;
    events_waiting    = 0;
    lost_since        = 0;
    lost_total        = 0;
  endtask

  task automatic process_block(longint unsigned block);
    int              channels       [$];
    record_t         header;
    record_t         words          [$];
    bit              is_latch_block;
    int unsigned     latch_position;
    bit              latch_taken;
    bit              latch_expected;
    longint unsigned mask_position;
    longint unsigned close_position;

    int unsigned     reset_seen;
    int unsigned     clears_seen;

    reset_seen     = resets;
    clears_seen    = clear_positions.size();
    is_latch_block = meas_enabled && next_epoch / 256 == block;
    latch_position = (next_epoch / 4) % 64;
    if (is_latch_block) begin
      if (!latch.valid || latch.block != 40'(block) || latch.position != 6'(latch_position)) begin
        fail($sformatf(
             "latch %0b %0d:%0d at the start of latch block %0d:%0d",
             latch.valid,
             latch.block,
             latch.position,
             block,
             latch_position
             ));
      end
      if (latch.valid && current_position() - latch_valid_since < latch_margin_min) begin
        latch_margin_min = current_position() - latch_valid_since;
      end
    end

    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (enabled[channel]) channels.push_back(channel);
    end

    @(posedge core_clk);
    mask.valid    <= 1'b1;
    mask.block    <= 40'(block);
    mask.channels <= enabled;
    @(posedge core_clk);
    mask.valid <= 1'b0;

    // The engines take the latch in the cycle of the mask strobe. A clear
    // withdraws it from the cycle after the first one with MEAS_EN at 0.
    mask_position  = sampled_position();
    latch_taken    = latch.valid && latch.block == 40'(block);
    latch_expected = is_latch_block && !cleared_before(clears_seen, mask_position);
    if (latch_taken != latch_expected) begin
      fail($sformatf(
           "latch %0b for block %0d at its mask strobe, expected %0b",
           latch_taken,
           block,
           latch_expected
           ));
    end

    header = '0;
    if (is_latch_block) begin
      header[0+:32]  = {24'd0, REC_MEAS_HDR};
      header[32+:32] = next_epoch[31:0];
      header[64+:32] = {epoch_index[15:0], next_epoch[47:32]};
      header[96+:32] = {8'd0, enabled};
    end

    // Reports, two engines in parallel. Timemarks can be forced just before
    // the last report and just after it, on either side of the epoch close.
    for (int turn = 0; turn < (channels.size() + 1) / 2; turn++) begin
      if (resets != reset_seen) return;
      if (is_latch_block && marks_at_epochs && turn == (channels.size() + 1) / 2 - 1) begin
        fork
          begin
            wait_cycles(10);
            pulse_timemark(3000);
            pulse_timemark(5000);
            pulse_timemark(7000);
          end
        join_none
      end
      repeat (62) @(posedge core_clk);
      if (latch_taken && cleared_before(clears_seen, current_position())) stale_reports++;
      send_report(0, channels[2*turn], block, latch_taken, latch_position);
      if (!same_cycle[0]) begin
        @(posedge core_clk);
        report[0].valid <= 1'b0;
      end
      if (2 * turn + 1 < channels.size()) begin
        if (latch_taken && cleared_before(clears_seen, current_position())) stale_reports++;
        send_report(1, channels[2*turn+1], block, latch_taken, latch_position);
      end
      @(posedge core_clk);
      report[0].valid <= 1'b0;
      report[1].valid <= 1'b0;
      same_cycle = $urandom_range(1);
      if (fixed_report_timing) same_cycle = 0;
    end

    // Records are made once the last report is in, after any timemark
    // event queued in the same cycle
    #1;
    if (resets != reset_seen || !is_latch_block) return;
    close_position       = channels.size() == 0 ? mask_position : report_position;
    latch_close_position = close_position;
    last_outcome         = epoch_outcome(clears_seen, close_position);
    words.push_back(header);
    foreach (channels[index]) words.push_back(meas_pending[channels[index]]);
    unique case (last_outcome)
      EPOCH_WRITTEN: begin
        expected_records.push_back(header);
        if (marks_at_epochs) begin
          fork
            pulse_timemark(100);
          join_none
        end
        foreach (channels[index]) expected_records.push_back(meas_pending[channels[index]]);
        epoch_index++;
        epochs_expected++;
      end
      EPOCH_EITHER: optional_records = words;
      default: ;
    endcase
    if (clear_positions.size() == clears_seen) next_epoch += period_slots;
  endtask

  task automatic send_report(int engine, int channel, longint unsigned block, bit is_latch_block,
                             int unsigned latch_position);
    block_report_t value;
    int            wraps_before;
    bit            epoch_before;

    value            = '0;
    value.valid      = 1'b1;
    value.channel    = channel_t'(channel);
    value.block      = 40'(block);
    value.restart    = $urandom_range(99) < restart_percent;
    value.wraps      = 8'($signed($urandom_range(6)) - 3);
    value.epoch      = $urandom_range(99) < epoch_percent;
    value.generation = channel_generation[channel][7:0];
    if (value.restart) begin
      channel_generation[channel] = channel_generation[channel] + 1;
      value.generation            = channel_generation[channel][7:0];
    end

    if (is_latch_block) begin
      value.latch            = 1'b1;
      value.wraps_after      = 8'($signed($urandom_range(4)) - 2);
      value.epoch_after      = value.epoch && $urandom_range(1);
      value.latch_carr_phase = $urandom();
      value.latch_chip       = 10'($urandom_range(1022));
      value.latch_code_frac  = $urandom();
      value.latch_carr_freq  = $urandom();
    end

    // Counts up to the latch sample, then the rest
    if (value.restart) begin
      cycles_count[channel] = 0;
      epochs_count[channel] = 0;
    end
    wraps_before = int'(value.wraps) - int'(value.wraps_after);
    epoch_before = value.epoch && !value.epoch_after;
    cycles_count[channel] += longint'(wraps_before);
    epochs_count[channel] += epoch_before;
    if (is_latch_block) begin
      record_t words;
      words    = '0;
      words[0+:32] = {8'd0, value.generation, 3'd0, 5'(channel), REC_MEAS};
      words[32+:32] = epochs_count[channel][31:0];
      words[64+:32] = {22'd0, value.latch_chip};
      words[96+:32] = value.latch_code_frac;
      words[128+:32] = cycles_count[channel][31:0];
      words[160+:32] = value.latch_carr_phase;
      words[192+:32] = value.latch_carr_freq;
      words[224+:32] = {16'd0, epoch_index[15:0]};
      meas_pending[channel] = words;
    end
    cycles_count[channel] += longint'(int'(value.wraps_after));
    epochs_count[channel] += value.epoch_after;

    report[engine] <= value;
    report_position = current_position();
  endtask

  // Block boundaries: block b is complete once slot 256b + 255 has passed.
  // From the stop block no block is processed until the resume block, even
  // when receiver time is set backwards.
  longint unsigned hold_from = '1;
  longint unsigned resume_from = '1;
  longint unsigned last_processed = 0;
  bit              tracking_held = 1'b0;

  initial begin
    forever begin
      @(posedge core_clk);
      if (core_rst_n && tbase_slot && tbase_rxtime % 256 == 0 && tbase_rxtime != 0) begin
        longint unsigned block;
        block = tbase_rxtime / 256 - 1;
        repeat (6) @(posedge core_clk);
        if (block >= hold_from) tracking_held = 1'b1;
        if (tracking_held && block == resume_from) begin
          tracking_held = 1'b0;
          hold_from     = '1;
        end
        if (!tracking_held) begin
          process_block(block);
          last_processed = block;
        end
      end
    end
  end

  // First epoch from the receiver time at which MEAS_EN is seen, and not
  // before the resume block of the last sleep
  always @(posedge core_clk) begin
    if (core_rst_n && cfg.meas_enable && !meas_enabled) begin
      longint unsigned earliest;
      meas_enabled = 1'b1;
      period_slots = longint'(cfg.meas_period_ms) * SLOTS_PER_MS_L;
      earliest     = tbase_rxtime + 512 > epoch_floor ? tbase_rxtime + 512 : epoch_floor;
      next_epoch   = (earliest + period_slots - 1) / period_slots * period_slots;
    end else if (!cfg.meas_enable) begin
      if (meas_enabled) clear_positions.push_back(sampled_position());
      meas_enabled = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Timemark
  // ---------------------------------------------------------------------------
  bit mark_busy = 1'b0;
  bit marks_at_epochs = 1'b0;

  task automatic pulse_timemark(int unsigned offset_ps);
    longint unsigned edge_position;
    longint unsigned slot;
    int unsigned     phase;

    while (mark_busy) @(posedge core_clk);
    mark_busy = 1'b1;
    @(posedge core_clk);
    #(offset_ps);
    timemark = 1'b1;

    // The stored value is that of the cycle after the second synchronizer
    // edge, two to three cycles after the pin
    @(posedge core_clk);
    edge_position = current_position() + 2;
    repeat (8) @(posedge core_clk);
    timemark = 1'b0;
    slot = rxtime_at(edge_position);
    phase = edge_position % 5;
    repeat (4) @(posedge core_clk);
    mark_busy = 1'b0;
    if (status.timemark_time != 48'(slot) || status.timemark_phase != 3'(phase) ||
        !status.timemark_valid) begin
      fail($sformatf(
           "timemark %0d.%0d, expected %0d.%0d",
           status.timemark_time,
           status.timemark_phase,
           slot,
           phase
           ));
    end
    repeat (8) @(posedge core_clk);
  endtask

  // Expected EVENT record, queued in the order the block makes it, unless
  // four are already waiting
  always @(posedge core_clk) begin
    if (core_rst_n && status.timemark_event && events_waiting >= 4) begin
      lost_since++;
      lost_total++;
    end else if (core_rst_n && status.timemark_event) begin
      record_t words;
      events_waiting++;
      words    = '0;
      words[0+:32] = {24'd0, REC_EVENT};
      words[32+:32] = {24'd0, EVENT_TIMEMARK};
      words[64+:32] = status.timemark_time[31:0];
      words[96+:32] = {13'd0, status.timemark_phase, status.timemark_time[47:32]};
      expected_records.push_back(words);
    end
  end

  // ---------------------------------------------------------------------------
  // PPS
  // ---------------------------------------------------------------------------
  bit              pps_model_on = 1'b0;
  longint unsigned pps_first = 0;
  longint unsigned pps_period = 0;
  longint unsigned pps_width = 1;
  int unsigned     pps_offset = 0;
  longint unsigned pps_enabled_at = 0;
  longint unsigned pps_disabled_at = '1;
  int unsigned     pps_rises = 0;

  function automatic bit pps_expected(longint unsigned at);
    longint unsigned start;
    // The output register clears in the cycle after the enable falls
    if (!pps_model_on || at > pps_disabled_at) return 1'b0;
    for (longint unsigned pulse = 0; pulse < 64; pulse++) begin
      if (pulse > 0 && pps_period == 0) break;
      start = 5 * (pps_first + pulse * pps_period) + pps_offset;
      // A pulse whose register load falls before the enable is skipped
      if (start == 0 || start - 1 < pps_enabled_at) continue;
      if (at >= start && at < start + 5 * pps_width) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Across sleep the pulses are checked against receiver time instead
  bit              pps_by_time = 1'b0;
  bit              pps_paused = 1'b0;
  longint unsigned pps_note_position = 0;
  longint unsigned pps_target = 0;
  longint unsigned pps_rise_position = 0;

  always @(posedge core_clk) begin
    if (core_rst_n && started && $time > first_edge_ps && !pps_by_time && !pps_by_write &&
        !pps_by_log) begin
      if (pps !== pps_expected(sampled_position())) begin
        fail($sformatf("pps %0b at position %0d", pps, sampled_position()));
      end
      if ($rose(pps)) pps_rises++;
    end
  end

  always @(posedge core_clk) begin
    if (core_rst_n && started && pps_by_time) begin
      if ($rose(pps)) begin
        pps_rises++;
        pps_rise_position = sampled_position();
        if (pps_paused) fail("pps rose between the note and the move");
        if (tbase_rxtime != pps_target || sampled_position() % 5 != pps_offset) begin
          fail($sformatf(
               "pps rose at slot %0d phase %0d, expected slot %0d phase %0d",
               tbase_rxtime,
               sampled_position() % 5,
               pps_target,
               pps_offset
               ));
        end
        pps_target += pps_period;
      end
      if ($fell(
              pps
          ) && !pps_paused && sampled_position() - pps_rise_position != 5 * pps_width) begin
        fail($sformatf("pps high for %0d cycles", sampled_position() - pps_rise_position));
      end
      if (pps_paused && pps && sampled_position() > pps_note_position) begin
        fail("pps high after the note");
      end
      if (!pps_paused && tbase_slot && tbase_rxtime > pps_target + 1) begin
        fail($sformatf("pulse at slot %0d missing", pps_target));
        pps_target += pps_period;
      end
    end
  end

  task automatic start_pps(longint signed first_from_now, longint unsigned period,
                           longint unsigned width, int unsigned offset);
    @(posedge core_clk);
    cfg.pps_enable <= 1'b0;
    pps_disabled_at = current_position();
    repeat (4) @(posedge core_clk);
    cfg.pps_time   <= 48'(longint'(tbase_rxtime) + first_from_now);
    cfg.pps_period <= 32'(period);
    cfg.pps_width  <= 24'(width);
    cfg.pps_offset <= 3'(offset);
    pps_model_on = 1'b0;
    pps_first = longint'(tbase_rxtime) + first_from_now;
    pps_period = period;
    pps_width = width == 0 ? 1 : width;
    pps_offset = offset;
    repeat (3) @(posedge core_clk);
    cfg.pps_enable <= 1'b1;
    pps_model_on    = 1'b0;
    pps_enabled_at  = current_position();
    pps_disabled_at = '1;
    pps_model_on    = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Sleep
  // ---------------------------------------------------------------------------
  int unsigned skipped_records = 0;
  int unsigned props_sent = 0;

  // A timemark while receiver time is stale is lost and leaves TMARK alone
  task automatic pulse_timemark_lost(int unsigned offset_ps);
    rxtime_t time_before;
    while (mark_busy) @(posedge core_clk);
    mark_busy   = 1'b1;
    time_before = status.timemark_time;
    @(posedge core_clk);
    #(offset_ps);
    timemark = 1'b1;
    repeat (9) @(posedge core_clk);
    timemark = 1'b0;
    repeat (4) @(posedge core_clk);
    lost_since++;
    lost_total++;
    mark_busy = 1'b0;
    if (status.timemark_time != time_before) fail("a lost timemark changed TMARK");
    repeat (8) @(posedge core_clk);
  endtask

  // Entry up to the point where the receiver time unit is idle
  task automatic enter_sleep(longint unsigned stop_block, string phase);
    longint unsigned deadline;
    hold_from   = stop_block;
    resume_from = '1;
    while (last_processed + 1 < stop_block) @(posedge core_clk);
    wait_cycles(200);
    sleep_ctrl.asleep <= 1'b1;
    wait_cycles(3);
    deadline = current_position() + 200_000;
    while (!tbase_idle && current_position() < deadline) @(posedge core_clk);
    if (!tbase_idle) fail($sformatf("%s: receiver time unit never idle", phase));
    foreach (expected_records[index]) begin
      if (expected_records[index][7:0] inside {REC_MEAS_HDR, REC_MEAS}) begin
        fail($sformatf("%s: idle with measurement records outstanding", phase));
        break;
      end
    end
  endtask

  // Moves of the epoch and PPS past T_R, as the model predicts them
  function automatic longint unsigned move_count(
      inout longint unsigned next, input longint unsigned period, input longint unsigned limit);
    longint unsigned count;
    if (next >= limit) return 0;
    count = (limit - next + period - 1) / period;
    next += count * period;
    return count;
  endfunction

  task automatic propagate_channels();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      prop_report_t value;
      value             = '0;
      value.valid       = 1'b1;
      value.channel     = channel_t'(channel);
      value.carr_cycles = $urandom();
      value.code_epochs = $urandom_range(400);
      cycles_count[channel] += longint'(value.carr_cycles);
      epochs_count[channel] += longint'(value.code_epochs);
      @(posedge core_clk);
      prop <= value;
      @(posedge core_clk);
      prop.valid <= 1'b0;
      wait_cycles($urandom_range(30));
      props_sent++;
    end
  endtask

  task automatic push_skipped(longint unsigned t0, longint unsigned t1, longint unsigned epochs,
                              longint unsigned pulses);
    record_t words;
    words          = '0;
    words[0+:32]   = {24'd0, REC_EVENT};
    words[32+:32]  = {24'd0, EVENT_SKIPPED};
    words[64+:32]  = t1[31:0];
    words[96+:32]  = {16'd0, t1[47:32]};
    words[128+:32] = {16'(pulses > 65535 ? 65535 : pulses), 16'(epochs > 65535 ? 65535 : epochs)};
    words[160+:32] = t0[31:0];
    words[192+:32] = {16'd0, t0[47:32]};
    expected_records.push_back(words);
    events_waiting++;
    skipped_records++;
  endtask

  // Note at a tick edge
  task automatic note_time(output longint unsigned note_position);
    wait_cycles($urandom_range(40, 3));
    sleep_ctrl.note <= 1'b1;
    @(posedge core_clk);
    sleep_ctrl.note <= 1'b0;
    note_position     = sampled_position();
    pps_note_position = note_position;
    pps_paused        = 1'b1;
  endtask

  // Set in the current cycle, with the moves and the SKIPPED record that the
  // model predicts. Returns in the middle of the cycle after the set. A
  // negative elapsed gives a t1 before the running receiver time, which is
  // loaded all the same.
  longint unsigned        wake_t1 = 0;
  logic            [31:0] wake_skip_count = '0;

  // Resume strobe for block R, from which tracking is expected again
  task automatic resume_at(longint unsigned resume_block);
    resume_from = resume_block;
    sleep_ctrl.resume       <= 1'b1;
    sleep_ctrl.resume_block <= 40'(resume_block);
    sleep_ctrl.asleep       <= 1'b0;
    @(posedge core_clk);
    sleep_ctrl.resume <= 1'b0;
  endtask

  task automatic set_time(longint unsigned note_position, longint signed elapsed, string phase,
                          output longint unsigned set_position,
                          output longint unsigned resume_block);
    longint unsigned t0;
    longint unsigned running;
    longint unsigned limit;
    longint unsigned epochs;
    longint unsigned pulses;
    longint unsigned slot_position;

    t0 = rxtime_at(note_position);
    sleep_ctrl.set <= 1'b1;
    sleep_ctrl.elapsed <= 48'(elapsed < 0 ? (current_position() - note_position) / 5 + elapsed : elapsed);
    @(posedge core_clk);
    sleep_ctrl.set <= 1'b0;
    set_position = sampled_position();
    wake_t1 = 48'(t0 + sleep_ctrl.elapsed);

    // The power unit takes R from the running time when t1 is behind it
    @(negedge core_clk);
    running = tbase_rxtime;
    slot_position = (set_position + 2 + 4) / 5 * 5;
    set_base(slot_position, wake_t1);
    resume_block    = (wake_t1 > running ? wake_t1 : running) / 256 + RESUME_BLOCKS;
    limit           = resume_block * 256;
    epoch_floor     = limit;
    epochs          = meas_enabled ? move_count(next_epoch, period_slots, limit) : 0;
    pulses          = cfg.pps_enable ? move_count(pps_target, pps_period, limit) : 0;
    wake_skip_count = {16'(pulses), 16'(epochs)};
    pps_paused      = 1'b0;
    push_skipped(t0, wake_t1, epochs, pulses);
    $display("tb_tbase: %-24s t0 %0d t1 %0d resume block %0d, %0d epochs and %0d pulses skipped",
             phase, t0, wake_t1, resume_block, epochs, pulses);
  endtask

  task automatic check_wake_status(string phase);
    if (status.skip_count != wake_skip_count || status.wake_time != 48'(wake_t1)) begin
      fail($sformatf("%s: SKIP_COUNT %h WAKE_T1 %0d", phase, status.skip_count, status.wake_time));
    end
  endtask

  // Note, sleep, set, propagation and resume
  task automatic sleep_once(longint unsigned stop_block, longint signed elapsed, bit mark,
                            string phase);
    longint unsigned note_position;
    longint unsigned set_position;
    longint unsigned resume_block;

    enter_sleep(stop_block, phase);
    note_time(note_position);

    // Clock stopped and started again. Receiver time runs on for the two to
    // three ticks before the stop and the tick or two after the start, which
    // is more than the three blocks after which an epoch would close late.
    wait_cycles(300);
    if (mark) pulse_timemark_lost($urandom_range(11000, 500));
    wait_cycles($urandom_range(14000, 9000));

    set_time(note_position, elapsed, phase, set_position, resume_block);
    wait_cycles(200);
    check_wake_status(phase);

    // Propagation, then tracking resumes at block R
    propagate_channels();
    while (tbase_rxtime / 256 + 3 < resume_block) @(posedge core_clk);
    resume_at(resume_block);
  endtask

  // A wake before the note: only the epoch moves, and t0 and t1 are the
  // receiver time of the resume strobe
  task automatic sleep_early(longint unsigned stop_block, string phase);
    longint unsigned resume_block;
    longint unsigned resume_time;
    longint unsigned epochs;
    enter_sleep(stop_block, phase);
    wait_cycles(500);
    resume_block = tbase_rxtime / 256 + 4;
    resume_at(resume_block);
    resume_time = rxtime_at(sampled_position());
    epoch_floor = resume_block * 256;
    epochs = meas_enabled ? move_count(next_epoch, period_slots, resume_block * 256) : 0;
    push_skipped(resume_time, resume_time, epochs, 0);
    $display("tb_tbase: %-24s resume block %0d, %0d epochs skipped", phase, resume_block, epochs);
  endtask

  // A wake with no channel to propagate. The set falls in the last cycle of
  // a slot, so t1 takes effect at the slot strobe six cycles later, and the
  // resume strobe comes before that strobe. One timemark is detected in the
  // cycle before the strobe, where it is lost, or in the cycle of the
  // strobe, where it is taken against t1.
  task automatic sleep_short(int unsigned resume_delay, bit mark_known, string phase);
    longint unsigned note_position;
    longint unsigned set_position;
    longint unsigned resume_block;
    longint unsigned t1_position;

    enter_sleep(tbase_rxtime / 256 + 2, phase);
    note_time(note_position);
    wait_cycles($urandom_range(600, 300));
    while (current_position() % 5 != 4) @(posedge core_clk);
    set_time(note_position, $urandom_range(5000, 2000), phase, set_position, resume_block);
    t1_position = set_position + 6;

    // The pin rises three cycles before the timemark is detected
    fork
      begin
        if (mark_known) begin
          @(posedge core_clk);
          pulse_timemark($urandom_range(11000, 500));
        end else begin
          pulse_timemark_lost($urandom_range(11000, 500));
        end
      end
    join_none

    repeat (resume_delay - 1) @(posedge core_clk);
    resume_at(resume_block);
    if (sampled_position() != set_position + resume_delay) begin
      fail($sformatf("%s: resume not %0d cycles after the set", phase, resume_delay));
    end

    while (sampled_position() < t1_position) @(posedge core_clk);
    if (!tbase_slot || tbase_rxtime != 48'(wake_t1)) begin
      fail($sformatf(
           "%s: slot %0b receiver time %0d six cycles after the set, expected t1 %0d",
           phase,
           tbase_slot,
           tbase_rxtime,
           wake_t1
           ));
    end

    wait_cycles(200);
    check_wake_status(phase);
    wait_for_epochs(epochs_expected + 1, phase);
  endtask

  task automatic start_pps_by_time(longint unsigned first_from_now, longint unsigned period,
                                   longint unsigned width, int unsigned offset);
    pps_paused = 1'b1;
    @(posedge core_clk);
    cfg.pps_enable <= 1'b0;
    repeat (3) @(posedge core_clk);
    cfg.pps_time   <= 48'(tbase_rxtime + first_from_now);
    cfg.pps_period <= 32'(period);
    cfg.pps_width  <= 24'(width);
    cfg.pps_offset <= 3'(offset);
    pps_target = tbase_rxtime + first_from_now;
    pps_period = period;
    pps_width  = width;
    pps_offset = offset;
    repeat (3) @(posedge core_clk);
    cfg.pps_enable <= 1'b1;
    pps_note_position = '1;
    pps_paused = 1'b0;
  endtask

  task automatic sleep_sequence();
    int unsigned marks;

    wait_cycles(10);
    core_rst_raw_n = 1'b1;
    wait_cycles(3000);
    pps_by_time = 1'b1;
    start_pps_by_time(3000, 8184, 3, 2);

    cfg.meas_period_ms <= 16'd1;
    cfg.meas_enable    <= 1'b1;
    wait_for_epochs(3, "before sleep");

    // An epoch in flight at entry completes, and its records hold off idle
    slow_host = 1'b1;
    wait_cycles(2000);
    sleep_once(next_epoch / 256 + 1, longint'(16368) * 300 + 12345, 1'b1, "latch block before S");
    slow_host = 1'b0;
    wait_for_epochs(epochs_expected + 3, "after sleep 1");

    // The next epoch is not taken and moves, PPS with width across the note
    start_pps_by_time(600, 16368 * 7 + 3, 2000, 0);
    wait_cycles(2000);
    sleep_once(next_epoch / 256, longint'(16368) * 250 + 777, 1'b1, "latch block at S");
    wait_for_epochs(epochs_expected + 3, "after sleep 2");

    // Six timemarks while the host takes nothing: one finds four waiting
    cfg.meas_enable <= 1'b0;
    wait_cycles(3000);
    host_blocked = 1'b1;
    for (marks = 0; marks < 6; marks++) pulse_timemark($urandom_range(11000, 500));
    if (lost_total != 3) fail($sformatf("%0d timemarks lost in total, expected 3", lost_total));
    host_blocked = 1'b0;
    wait_cycles(2000);
    if (expected_records.size() != 0) fail("timemark records not delivered");

    // A wake before the note, with a 3 ms period
    cfg.meas_period_ms <= 16'd3;
    cfg.meas_enable    <= 1'b1;
    wait_for_epochs(epochs_expected + 1, "3 ms");
    sleep_early(next_epoch / 256, "wake before the note");
    wait_for_epochs(epochs_expected + 2, "after early wake");

    // A set before the running receiver time, as after an AON reset
    sleep_once(tbase_rxtime / 256 + 2, -100, 1'b0, "set backwards");
    wait_for_epochs(epochs_expected + 2, "after set backwards");

    // Elapsed time lost to an AON reset: t1 = t0, many blocks behind the
    // running time, so the moves must take T_R from the running time
    start_pps_by_time(600, 1001, 3, 1);
    wait_cycles(2000);
    sleep_once(tbase_rxtime / 256 + 2, 0, 1'b0, "elapsed time lost");
    wait_for_epochs(epochs_expected + 2, "after elapsed time lost");

    // Resume before the slot strobe of t1
    event_order_free = 1'b1;
    sleep_short(5, 1'b1, "resume at set + 5");
    sleep_short(2, 1'b0, "resume at set + 2");
    sleep_short(4, 1'b0, "resume at set + 4");
    sleep_short(3, 1'b1, "resume at set + 3");
    event_order_free = 1'b0;
    cfg.meas_enable <= 1'b0;
    wait_cycles(2000);

    if (status.timemark_lost != 32'(lost_total)) begin
      fail($sformatf("TMARK_LOST %0d, expected %0d", status.timemark_lost, lost_total));
    end
    if (skipped_records != 9 || lost_flags_checked < 4 || props_sent != 4 * NUM_CHANNELS ||
        meas_checked < 200 || pps_rises < 10) begin
      fail($sformatf(
           "too few checks: skipped %0d lost flags %0d props %0d meas %0d pps %0d",
           skipped_records,
           lost_flags_checked,
           props_sent,
           meas_checked,
           pps_rises
           ));
    end
    if (expected_records.size() != 0) begin
      fail($sformatf("%0d records not delivered", expected_records.size()));
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_tbase_sleep");
      $display("tb_tbase: %0d records (%0d MEAS, %0d EVENT), %0d SKIPPED, %0d timemarks lost",
               records_checked, meas_checked, events_checked, skipped_records, lost_total);
    end else begin
      $display("tb_tbase: FAIL, %0d errors", errors);
    end
  endtask

  // ---------------------------------------------------------------------------
  // MEAS_EN clears around the latch block
  // ---------------------------------------------------------------------------
  // Each case clears MEAS_EN at an offset from the epoch slot strobe, the
  // strobe of the last slot of the latch block, the last report of that
  // block or the three-block limit, and may set it again a few cycles later.
  // A held case processes no block from the latch block for three blocks,
  // so the epoch can close only by the three-block rule.
  typedef enum int {
    AT_EPOCH,
    AT_LAST_SLOT,
    AT_LAST_REPORT,
    AT_LIMIT
  } anchor_e;

  typedef struct {
    anchor_e     anchor;
    int          offset;
    int unsigned set_delay;
    bit          held;
    int unsigned clear_again;
  } clear_case_t;

  int unsigned outcome_counts[3] = '{0, 0, 0};

  function automatic string anchor_name(anchor_e anchor);
    unique case (anchor)
      AT_EPOCH:       return "epoch slot";
      AT_LAST_SLOT:   return "last slot";
      AT_LAST_REPORT: return "last report";
      default:        return "limit";
    endcase
  endfunction

  function automatic longint unsigned slot_position(longint unsigned slot);
    return base_position + 5 * (slot - base_time);
  endfunction

  // Epoch closed by the three-block rule, with no channel reported
  task automatic close_at_limit(longint unsigned epoch_slot, int unsigned clears_seen);
    record_t         header;
    longint unsigned limit_position;

    limit_position = slot_position((epoch_slot / 256 + 3) * 256);
    while (current_position() <= limit_position) @(posedge core_clk);
    #1;
    header         = '0;
    header[0+:32]  = {24'd0, REC_MEAS_HDR};
    header[32+:32] = epoch_slot[31:0];
    header[64+:32] = {epoch_index[15:0], epoch_slot[47:32]};
    last_outcome   = epoch_outcome(clears_seen, limit_position);
    unique case (last_outcome)
      EPOCH_WRITTEN: begin
        expected_records.push_back(header);
        epoch_index++;
        epochs_expected++;
      end
      EPOCH_EITHER: optional_records.push_back(header);
      default: ;
    endcase
    if (clear_positions.size() == clears_seen) next_epoch += period_slots;
  endtask

  task automatic clear_trial(clear_case_t trial);
    longint unsigned epoch_slot;
    longint unsigned block;
    longint unsigned epoch_position;
    longint unsigned last_slot_position;
    longint unsigned report_predicted;
    longint unsigned limit_position;
    longint unsigned anchor_position;
    longint unsigned clear_position;
    longint unsigned end_position;
    longint unsigned lead;
    int unsigned     claimed_before;
    int unsigned     clears_seen;
    string           outcome;
    string           variant;

    // MEAS_EN set 600 to 2600 slots before a period boundary
    lead = 600 + $urandom_range(2000);
    while (!tbase_slot || (tbase_rxtime + lead) % SLOTS_PER_MS_L != 0) @(posedge core_clk);
    cfg.meas_enable <= 1'b1;
    wait_cycles(3);

    // Positions of the epoch, with the mask strobe of the engine model 13
    // cycles after the last slot and its reports 64 cycles apart
    epoch_slot         = next_epoch;
    block              = epoch_slot / 256;
    epoch_position     = slot_position(epoch_slot);
    last_slot_position = slot_position(block * 256 + 255);
    report_predicted   = last_slot_position + 13 + 64 * ((NUM_CHANNELS + 1) / 2);
    limit_position     = slot_position((block + 3) * 256);
    unique case (trial.anchor)
      AT_EPOCH:       anchor_position = epoch_position;
      AT_LAST_SLOT:   anchor_position = last_slot_position;
      AT_LAST_REPORT: anchor_position = report_predicted;
      default:        anchor_position = limit_position;
    endcase
    clear_position = longint'(anchor_position) + longint'(trial.offset);
    if (clear_position <= current_position() + 1) begin
      fail($sformatf("clear at %0d is already due", clear_position));
    end

    // A clear before the latch block starts leaves the model nothing to close
    claimed_before = optional_claimed;
    clears_seen    = clear_positions.size();
    last_outcome   = EPOCH_CANCELLED;
    if (trial.held) begin
      hold_from   = block;
      resume_from = block + 3;
      fork
        close_at_limit(epoch_slot, clears_seen);
      join_none
    end

    // Clear, set again after set_delay cycles and clear again after
    // clear_again more
    while (current_position() < clear_position) @(posedge core_clk);
    cfg.meas_enable <= 1'b0;
    if (trial.set_delay != 0) begin
      wait_cycles(trial.set_delay);
      cfg.meas_enable <= 1'b1;
    end
    if (trial.clear_again != 0) begin
      wait_cycles(trial.clear_again);
      cfg.meas_enable <= 1'b0;
    end

    end_position = clear_position > limit_position + 600 ? clear_position : limit_position + 600;
    while (current_position() < end_position + 3000) @(posedge core_clk);
    if (trial.anchor == AT_LAST_REPORT && latch_close_position != report_predicted) begin
      fail($sformatf("last report at %0d, predicted %0d", latch_close_position, report_predicted));
    end
    if (clear_positions.size() == clears_seen || clear_positions[clears_seen] != clear_position) begin
      fail($sformatf("clear not seen at %0d", clear_position));
    end

    // An epoch left open is cancelled unless its header came
    optional_records.delete();
    if (last_outcome == EPOCH_EITHER) begin
      outcome = optional_claimed != claimed_before ? "either, written" : "either, cancelled";
    end else begin
      outcome = last_outcome == EPOCH_WRITTEN ? "written" : "cancelled";
    end
    outcome_counts[last_outcome]++;
    if (status.meas_epoch_count != 32'(epochs_expected)) begin
      fail($sformatf("MEAS_COUNT %0d, expected %0d", status.meas_epoch_count, epochs_expected));
    end
    if (expected_records.size() != 0) begin
      fail($sformatf("%0d records not delivered", expected_records.size()));
    end
    variant = trial.set_delay != 0 ? $sformatf(", set after %0d", trial.set_delay) : "";
    if (trial.clear_again != 0) begin
      variant = {variant, $sformatf(", cleared %0d later", trial.clear_again)};
    end
    if (trial.held) variant = {variant, ", held"};
    $display("tb_tbase: clear at %-11s %5d%s: epoch %0d, %0d cycles after its slot, %s",
             anchor_name(trial.anchor), trial.offset, variant, epoch_slot,
             longint'(clear_position) - longint'(epoch_position), outcome);

    // The epoch after a quick set is written whole
    if (trial.set_delay != 0 && trial.clear_again == 0) begin
      wait_for_epochs(epochs_expected + 1, "after the quick set");
      cfg.meas_enable <= 1'b0;
    end
    wait_cycles(20);
  endtask

  task automatic meas_clear_sequence();
    clear_case_t cases[$];
    int epoch_offsets[] = '{-600, -200, -1, 0, 1, 300};
    int mask_offsets[] = '{-1, 0, 10, 12, 13, 14};
    int processing_offsets[] = '{20, 30, 40, 50, 60, 62, 75, 76, 77, 100, 400, 700};
    int report_offsets[] = '{-64, -2, -1, 0, 1, 2, 20, 300, 900};
    int limit_offsets[] = '{-600, -1, 0, 1, 600};
    int limit_offsets_held[] = '{-600, -2, -1, 0, 1, 2, 600};

    // Epoch slot, processing of the latch block, records, three-block limit
    foreach (epoch_offsets[index]) cases.push_back('{AT_EPOCH, epoch_offsets[index], 0, 1'b0, 0});
    foreach (mask_offsets[index]) cases.push_back('{AT_LAST_SLOT, mask_offsets[index], 0, 1'b0, 0});
    foreach (processing_offsets[index]) begin
      cases.push_back('{AT_LAST_SLOT, processing_offsets[index], 0, 1'b0, 0});
    end
    foreach (report_offsets[index]) begin
      cases.push_back('{AT_LAST_REPORT, report_offsets[index], 0, 1'b0, 0});
    end
    foreach (limit_offsets[index]) cases.push_back('{AT_LIMIT, limit_offsets[index], 0, 1'b0, 0});

    // MEAS_EN set again at once
    cases.push_back('{AT_EPOCH, -600, 1, 1'b0, 0});
    cases.push_back('{AT_LAST_SLOT, 12, 1, 1'b0, 0});
    cases.push_back('{AT_LAST_SLOT, 13, 1, 1'b0, 0});
    cases.push_back('{AT_LAST_SLOT, 30, 1, 1'b0, 0});
    cases.push_back('{AT_LAST_SLOT, 60, 2, 1'b0, 0});
    cases.push_back('{AT_LAST_SLOT, 700, 40, 1'b0, 0});
    cases.push_back('{AT_LAST_REPORT, -1, 1, 1'b0, 0});
    cases.push_back('{AT_LAST_REPORT, 0, 1, 1'b0, 0});
    cases.push_back('{AT_LAST_REPORT, 1, 1, 1'b0, 0});
    cases.push_back('{AT_LAST_REPORT, 300, 1, 1'b0, 0});

    // Set again at once and cleared again while the latch block is reported
    cases.push_back('{AT_LAST_SLOT, 13, 1, 1'b0, 60});
    cases.push_back('{AT_LAST_SLOT, 30, 1, 1'b0, 100});
    cases.push_back('{AT_LAST_SLOT, 200, 2, 1'b0, 300});

    // No block processed, so the three-block rule closes the epoch
    cases.push_back('{AT_EPOCH, -600, 0, 1'b1, 0});
    cases.push_back('{AT_EPOCH, 0, 0, 1'b1, 0});
    cases.push_back('{AT_LAST_SLOT, 30, 0, 1'b1, 0});
    cases.push_back('{AT_LAST_SLOT, 700, 0, 1'b1, 0});
    foreach (limit_offsets_held[index]) begin
      cases.push_back('{AT_LIMIT, limit_offsets_held[index], 0, 1'b1, 0});
    end
    cases.push_back('{AT_LIMIT, -1, 1, 1'b1, 0});
    cases.push_back('{AT_LIMIT, 0, 1, 1'b1, 0});
    cases.push_back('{AT_LIMIT, 1, 1, 1'b1, 0});

    wait_cycles(10);
    core_rst_raw_n = 1'b1;
    wait_cycles(3000);
    enabled             = '1;
    fixed_report_timing = 1'b1;
    same_cycle          = 0;
    slow_host           = 1'b1;
    cfg.meas_period_ms <= 16'd1;

    foreach (cases[index]) clear_trial(cases[index]);

    // Epochs after the last clear
    slow_host = 1'b0;
    cfg.meas_enable <= 1'b1;
    wait_for_epochs(epochs_expected + 2, "after the clears");
    cfg.meas_enable <= 1'b0;
    wait_cycles(100);

    if (outcome_counts[EPOCH_CANCELLED] < 30 || outcome_counts[EPOCH_WRITTEN] < 15 ||
        outcome_counts[EPOCH_EITHER] < 4 || stale_reports < 100) begin
      fail($sformatf(
           "too few checks: %0d cancelled, %0d written, %0d either, %0d stale latch reports",
           outcome_counts[EPOCH_CANCELLED],
           outcome_counts[EPOCH_WRITTEN],
           outcome_counts[EPOCH_EITHER],
           stale_reports
           ));
    end
    if (expected_records.size() != 0) begin
      fail($sformatf("%0d records not delivered", expected_records.size()));
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_tbase_meas_clear");
      $display(
          "tb_tbase: %0d cases, %0d cancelled, %0d written, %0d either, %0d stale latch reports",
          cases.size(), outcome_counts[EPOCH_CANCELLED], outcome_counts[EPOCH_WRITTEN],
          outcome_counts[EPOCH_EITHER], stale_reports);
    end else begin
      $display("tb_tbase: FAIL, %0d errors", errors);
    end
  endtask

  // ---------------------------------------------------------------------------
  // PPS with OFFSET written while enabled
  // ---------------------------------------------------------------------------
  // One OFFSET write is in force at a time. offset_change_at is the first
  // cycle that uses offset_new, and pulses that rose before it used
  // offset_old.
  bit              pps_by_write = 1'b0;
  bit              offset_model_on = 1'b0;
  longint unsigned offset_due = 0;
  longint unsigned offset_period = 0;
  longint unsigned offset_width = 1;
  int unsigned     offset_old = 0;
  int unsigned     offset_new = 0;
  longint unsigned offset_change_at = 0;
  bit              offset_high = 1'b0;
  longint unsigned offset_rise_at = 0;
  int unsigned     offset_rises = 0;
  int unsigned     offset_skips = 0;
  int unsigned     offset_ends_short = 0;
  int unsigned     offset_ends_long = 0;
  int unsigned     offset_trials = 0;

  // Rise position of the pulse of a slot, or all ones when it is skipped
  function automatic longint unsigned offset_rise(longint unsigned slot);
    if (5 * slot + offset_old <= offset_change_at) return 5 * slot + offset_old;
    if (5 * slot + offset_new > offset_change_at) return 5 * slot + offset_new;
    return '1;
  endfunction

  // A pulse high in the first cycle of a new OFFSET ends at that offset,
  // less than one slot from its usual end
  function automatic bit offset_fall_ok(longint unsigned at);
    longint unsigned usual_end;
    usual_end = offset_rise_at + 5 * offset_width;
    if (offset_old == offset_new || offset_change_at < offset_rise_at ||
        offset_change_at >= usual_end) begin
      return at == usual_end;
    end
    return at % 5 == offset_new && at > offset_change_at && at + 5 > usual_end &&
        at < usual_end + 5;
  endfunction

  always @(posedge core_clk) begin
    if (core_rst_n && started && pps_by_write) begin
      longint unsigned at;
      longint unsigned rise;
      at = sampled_position();
      if (!offset_model_on) begin
        if (pps) fail($sformatf("pps high at position %0d while disabled", at));
      end else if (offset_high) begin
        if (!pps) begin
          if (!offset_fall_ok(at)) begin
            fail($sformatf(
                 "pps fell at position %0d after rising at %0d, OFFSET %0d to %0d from %0d",
                 at,
                 offset_rise_at,
                 offset_old,
                 offset_new,
                 offset_change_at
                 ));
          end else if (at < offset_rise_at + 5 * offset_width) begin
            offset_ends_short++;
          end else if (at > offset_rise_at + 5 * offset_width) begin
            offset_ends_long++;
          end
          offset_high = 1'b0;
        end else if (at == offset_rise_at + 5 * offset_width + 5) begin
          fail($sformatf("pps still high at position %0d after rising at %0d", at, offset_rise_at));
        end
      end else begin
        rise = offset_rise(offset_due);
        if (rise == '1) begin
          offset_skips++;
          offset_due += offset_period;
          rise = offset_rise(offset_due);
        end
        if (pps) begin
          if (at != rise) begin
            fail($sformatf(
                 "pps rose at position %0d, expected %0d (slot %0d), OFFSET %0d to %0d from %0d",
                 at,
                 rise,
                 offset_due,
                 offset_old,
                 offset_new,
                 offset_change_at
                 ));
          end
          offset_high    = 1'b1;
          offset_rise_at = at;
          offset_due += offset_period;
          offset_rises++;
        end else if (at >= rise) begin
          fail($sformatf("pulse of slot %0d missing at position %0d", offset_due, at));
          offset_due += offset_period;
        end
      end
    end
  end

  // Next three pulses made and none high
  task automatic offset_wait_quiet();
    int unsigned     count;
    longint unsigned deadline;
    count    = offset_rises + 3;
    deadline = current_position() + 20 * offset_period + 5 * offset_width + 100;
    while ((offset_rises < count || offset_high) && current_position() < deadline) begin
      @(posedge core_clk);
    end
    if (current_position() >= deadline) fail("no pulses after an OFFSET write");
  endtask

  // PPS_CTRL write of a new OFFSET with EN kept at 1, used from the given
  // cycle. The access cycle is the one before it.
  task automatic offset_write(longint unsigned used_from, int unsigned value);
    do @(posedge core_clk); while (current_position() < used_from);
    if (current_position() != used_from) fail("OFFSET write target already passed");
    cfg.pps_offset <= 3'(value);
    offset_old       = offset_new;
    offset_new       = value;
    offset_change_at = current_position();
  endtask

  // The write is used from cycle 5T + lead, where T is the slot of a pulse
  // not yet made
  task automatic offset_trial(int unsigned old_offset, int unsigned new_offset, int lead);
    longint unsigned slot;
    if (offset_new != old_offset) begin
      offset_write(current_position() + 1, old_offset);
      offset_wait_quiet();
    end
    slot = offset_due;
    while (longint'(5 * slot) + lead < longint'(current_position()) + 3) slot += offset_period;
    offset_write(longint'(5 * slot) + lead, new_offset);
    offset_wait_quiet();
    offset_trials++;
  endtask

  task automatic offset_start(longint unsigned period, longint unsigned width, int unsigned offset);
    longint unsigned first;

    // Stop between pulses
    if (offset_model_on) begin
      while (offset_high || offset_rise(offset_due) < current_position() + 4) @(posedge core_clk);
    end
    @(posedge core_clk);
    cfg.pps_enable <= 1'b0;
    offset_model_on = 1'b0;
    repeat (4) @(posedge core_clk);

    first = rxtime_at(current_position()) + 20;
    cfg.pps_time   <= 48'(first);
    cfg.pps_period <= 32'(period);
    cfg.pps_width  <= 24'(width);
    cfg.pps_offset <= 3'(offset);
    repeat (3) @(posedge core_clk);
    cfg.pps_enable <= 1'b1;
    offset_due       = first;
    offset_period    = period;
    offset_width     = width == 0 ? 1 : width;
    offset_old       = offset;
    offset_new       = offset;
    offset_change_at = 0;
    offset_high      = 1'b0;
    offset_model_on  = 1'b1;
    offset_wait_quiet();
  endtask

  task automatic pps_offset_sequence();
    longint unsigned periods[4] = '{3, 5, 11, 16};
    longint unsigned widths [4] = '{1, 0, 1, 6};
    longint unsigned width;

    wait_cycles(10);
    core_rst_raw_n = 1'b1;
    pps_by_write   = 1'b1;
    wait_cycles(3000);

    // Every old and new offset, written from slot T - 1 to the end of the
    // pulse of slot T
    foreach (periods[index]) begin
      width = widths[index] == 0 ? 1 : widths[index];
      offset_start(periods[index], widths[index], 0);
      for (int old_offset = 0; old_offset < 5; old_offset++) begin
        for (int new_offset = 0; new_offset < 5; new_offset++) begin
          for (int lead = -5; lead < 5 * int'(width) + 5; lead++) begin
            offset_trial(old_offset, new_offset, lead);
          end
        end
      end
      $display("tb_tbase: period %0d width %0d, %0d trials %0d rises %0d skipped %0d ends moved",
               periods[index], widths[index], offset_trials, offset_rises, offset_skips,
               offset_ends_short + offset_ends_long);
    end
    offset_wait_quiet();
    @(posedge core_clk);
    cfg.pps_enable <= 1'b0;
    offset_model_on = 1'b0;
    wait_cycles(10);

    if (offset_trials != 25 * (15 + 15 + 15 + 40) || offset_skips < 50 ||
        offset_ends_short + offset_ends_long < 50 || offset_rises < 3 * offset_trials) begin
      fail($sformatf(
           "too few checks: trials %0d rises %0d skipped %0d ends moved %0d and %0d",
           offset_trials,
           offset_rises,
           offset_skips,
           offset_ends_short,
           offset_ends_long
           ));
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_tbase_pps_offset");
      $display(
          "tb_tbase: %0d OFFSET writes, %0d pulses, %0d skipped, %0d shortened, %0d lengthened",
          offset_trials, offset_rises, offset_skips, offset_ends_short, offset_ends_long);
    end else begin
      $display("tb_tbase: FAIL, %0d errors", errors);
    end
  endtask

  // ---------------------------------------------------------------------------
  // MEAS_EN written in the cycles around the set of a sleep
  // ---------------------------------------------------------------------------
  localparam longint unsigned WAKE_RESUME_BLOCKS = 8;

  bit              at_set_watch = 1'b0;
  longint unsigned at_set_resume_slot = 0;
  longint unsigned at_set_slots              [$];
  int unsigned     at_set_skipped = 0;
  longint unsigned at_set_skipped_epochs = 0;
  int unsigned     skipped_taken = 0;
  int unsigned     headers_taken = 0;

  // Headers and SKIPPED records as the host takes them
  always @(posedge core_clk) begin
    if (core_rst_n && at_set_watch && record.valid && record_ready) begin
      if (record.record[7:0] == REC_MEAS_HDR) begin
        longint unsigned slot;
        slot = {record.record[64+:16], record.record[32+:32]};
        headers_taken++;
        at_set_slots.push_back(slot);
        if (slot < at_set_resume_slot) begin
          fail($sformatf(
               "MEAS_HDR for slot %0d before the resume block at slot %0d", slot, at_set_resume_slot
               ));
        end
      end
      if (record.record[7:0] == REC_EVENT && record.record[32+:8] == EVENT_SKIPPED) begin
        skipped_taken++;
        at_set_skipped++;
        at_set_skipped_epochs = record.record[128+:16];
      end
    end
  end

  task automatic meas_enable_at(longint unsigned position);
    while (current_position() < position) @(posedge core_clk);
    cfg.meas_enable <= 1'b1;
  endtask

  // One sleep whose MEAS_EN access cycle is lead cycles before the set
  // strobe, or one cycle after it for a lead of -1. A value driven at an edge
  // is seen from the cycle that the edge starts, so the access cycle is the
  // cycle before that one.
  task automatic sleep_meas_at_set(int lead, longint unsigned periods, bit quick_resume,
                                   string phase);
    longint unsigned note_position;
    longint unsigned set_position;
    longint unsigned enable_position;
    longint unsigned resume_position;
    longint unsigned period;
    longint unsigned t0;
    longint unsigned t1;
    longint unsigned resume_block;
    longint unsigned lead_slot;
    longint unsigned unmoved;
    longint unsigned first;
    longint unsigned skipped;
    int unsigned     epochs_before;
    int unsigned     headers_before;
    int unsigned     errors_before;

    period         = SLOTS_PER_MS_L;
    errors_before  = errors;
    epochs_before  = epochs_expected;
    headers_before = headers_taken;
    at_set_slots.delete();
    at_set_skipped = 0;

    // Entry and note with MEAS_EN at 0
    enter_sleep(tbase_rxtime / 256 + 2, phase);
    note_time(note_position);
    wait_cycles($urandom_range(2500, 1500));
    t0 = rxtime_at(note_position);
    t1 = t0 + periods * period + $urandom_range(8000) - 4000;

    // MEAS_EN write and set strobe
    set_position    = current_position() + 60;
    enable_position = lead >= 0 ? set_position + 1 - longint'(lead) : set_position + 2;
    fork
      meas_enable_at(enable_position);
    join_none
    while (current_position() < set_position) @(posedge core_clk);
    sleep_ctrl.set     <= 1'b1;
    sleep_ctrl.elapsed <= 48'(t1 - t0);
    @(posedge core_clk);
    sleep_ctrl.set <= 1'b0;
    @(negedge core_clk);
    set_base((set_position + 2 + 4) / 5 * 5, t1);
    resume_block       = t1 / 256 + WAKE_RESUME_BLOCKS;
    at_set_resume_slot = 256 * resume_block;
    epoch_floor        = at_set_resume_slot;

    // First epoch and skipped count from the lead and the move past T_R
    lead_slot          = rxtime_at(enable_position) + 512;
    if (lead >= 0) begin
      unmoved = next_multiple(lead_slot, period);
      skipped = unmoved >= at_set_resume_slot ? 0 :
          (at_set_resume_slot - unmoved + period - 1) / period;
      first = unmoved + skipped * period;
    end else begin
      first =
          next_multiple(lead_slot > at_set_resume_slot ? lead_slot : at_set_resume_slot, period);
      skipped = 0;
    end

    // An epoch that the bench model armed before the set takes the move, and
    // one armed later starts from epoch_floor
    if (meas_enabled) next_epoch = first;
    wake_t1         = t1;
    wake_skip_count = {16'd0, 16'(skipped)};
    push_skipped(t0, t1, skipped, 0);
    $display(
        "tb_tbase: %-44s t0 %0d t1 %0d MEAS_EN slot %0d, T_R %0d, first epoch %0d, %0d skipped",
        phase, t0, t1, lead_slot - 512, at_set_resume_slot, first, skipped);

    // Resume a few cycles after the set, or after propagation
    if (quick_resume) begin
      resume_position = set_position + $urandom_range(5, 3);
      while (current_position() < resume_position) @(posedge core_clk);
    end else begin
      propagate_channels();
    end
    resume_at(resume_block);
    wait_cycles(200);
    check_wake_status(phase);

    // Nothing written up to the first epoch
    while (rxtime_at(current_position()) < first) @(posedge core_clk);
    if (status.meas_epoch_count != 32'(headers_before) || at_set_slots.size() != 0) begin
      fail($sformatf(
           "%s: MEAS_COUNT %0d with %0d headers before the first epoch",
           phase,
           status.meas_epoch_count,
           at_set_slots.size()
           ));
    end

    // Three epochs a period apart, one SKIPPED record
    wait_for_epochs(epochs_before + 3, phase);
    if (at_set_slots.size() != 3) begin
      fail($sformatf("%s: %0d epochs after the wake, expected 3", phase, at_set_slots.size()));
    end
    foreach (at_set_slots[index]) begin
      if (at_set_slots[index] != first + index * period) begin
        fail($sformatf(
             "%s: epoch %0d after the wake at slot %0d, expected %0d",
             phase,
             index,
             at_set_slots[index],
             first + index * period
             ));
      end
    end
    if (at_set_skipped != 1 || at_set_skipped_epochs != skipped) begin
      fail($sformatf(
           "%s: %0d SKIPPED records, last with %0d epochs, expected one with %0d",
           phase,
           at_set_skipped,
           at_set_skipped_epochs,
           skipped
           ));
    end
    if (status.meas_epoch_count != 32'(headers_taken)) begin
      fail($sformatf(
           "%s: MEAS_COUNT %0d after %0d headers", phase, status.meas_epoch_count, headers_taken));
    end
    if (errors != errors_before)
      $display("tb_tbase: %s: %0d errors", phase, errors - errors_before);
    cfg.meas_enable <= 1'b0;
    wait_cycles(20);
  endtask

  task automatic meas_at_set_sequence();
    int          leads      [12] = '{45, 40, 35, 34, 30, 20, 10, 5, 2, 1, 0, -1};
    int unsigned sleeps = 0;

    wait_cycles(10);
    core_rst_raw_n = 1'b1;
    wait_cycles(3000);
    cfg.meas_period_ms <= 16'd1;
    at_set_watch = 1'b1;

    // Short and long sleeps, each with a quick and a late resume
    foreach (leads[index]) begin
      for (int trial = 0; trial < 4; trial++) begin
        longint unsigned periods;
        bit              quick_resume;
        string           phase;
        periods = trial < 2 ? 1 : 50;
        quick_resume = trial % 2 == 0;
        phase = $sformatf(
            "MEAS_EN at set %s%0d, %0d ms, %s",
            leads[index] < 0 ? "+ " : "- ",
            leads[index] < 0 ? -leads[index] : leads[index],
            periods,
            quick_resume ? "quick resume" : "propagated"
        );
        sleep_meas_at_set(leads[index], periods, quick_resume, phase);
        sleeps++;
      end
    end

    if (skipped_taken != sleeps || headers_taken != 3 * sleeps ||
        props_sent != sleeps / 2 * NUM_CHANNELS || meas_checked < 3 * sleeps * NUM_CHANNELS) begin
      fail($sformatf(
           "too few checks: SKIPPED %0d headers %0d props %0d meas %0d",
           skipped_taken,
           headers_taken,
           props_sent,
           meas_checked
           ));
    end
    if (expected_records.size() != 0) begin
      fail($sformatf("%0d records not delivered", expected_records.size()));
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_tbase_meas_at_set");
      $display("tb_tbase: %0d sleeps, %0d records (%0d MEAS, %0d EVENT)", sleeps, records_checked,
               meas_checked, events_checked);
    end else begin
      $display("tb_tbase: FAIL, %0d errors", errors);
    end
  endtask

  // ---------------------------------------------------------------------------
  // MEAS_EN set around the set of a sleep
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    MEAS_BEFORE_SET,
    MEAS_LAST_BEFORE_SET,
    MEAS_AFTER_SET,
    MEAS_IN_PROPAGATION,
    MEAS_AT_RESUME,
    MEAS_BEFORE_RESUME_BLOCK,
    MEAS_AFTER_RESUME_BLOCK
  } meas_point_e;

  bit              late_watch = 1'b0;
  longint unsigned late_floor = 0;
  longint unsigned late_first = '1;
  longint unsigned late_enable_time = 0;

  always @(posedge core_clk) begin
    if (core_rst_n && late_watch && record.valid && record_ready &&
        record.record[7:0] == REC_MEAS_HDR) begin
      longint unsigned slot;
      slot = {record.record[64+:16], record.record[32+:32]};
      if (slot < late_floor) begin
        fail($sformatf(
             "epoch record for slot %0d before the resume block at slot %0d", slot, late_floor));
      end
      if (late_first == '1) late_first = slot;
    end
  end

  // Called at a clock edge, so MEAS_EN is seen from the cycle that starts
  task automatic meas_enable_now();
    cfg.meas_enable <= 1'b1;
    late_enable_time = rxtime_at(current_position());
  endtask

  function automatic longint unsigned next_multiple(longint unsigned value,
                                                    longint unsigned period);
    return (value + period - 1) / period * period;
  endfunction

  task automatic sleep_meas_late(meas_point_e point, int unsigned period_ms, string phase);
    longint unsigned note_position;
    longint unsigned set_position;
    longint unsigned resume_block;
    longint unsigned model_block;
    longint unsigned t0;
    longint unsigned t1;
    longint unsigned period;
    longint unsigned boundary;
    longint unsigned first;
    longint unsigned skipped;
    int unsigned     epochs_before;

    period        = longint'(period_ms) * SLOTS_PER_MS_L;
    epochs_before = epochs_expected;
    late_first    = '1;
    cfg.meas_period_ms <= 16'(period_ms);
    enter_sleep(tbase_rxtime / 256 + 2, phase);
    note_time(note_position);
    wait_cycles(2000);

    // t1 is placed so that block R - 1 holds a multiple of the period that
    // lies after the lead of a MEAS_EN set at the resume strobe
    t0       = rxtime_at(note_position);
    boundary = next_multiple(t0 + 20 * SLOTS_PER_MS_L, period);
    while (boundary % 256 < 64 || boundary % 256 > 224) boundary += period;
    resume_block = boundary / 256 + 1;
    t1           = 256 * (resume_block - RESUME_BLOCKS) + 100;

    // Controls before the set
    if (point == MEAS_BEFORE_SET) begin
      meas_enable_now();
      wait_cycles(30);
    end
    if (point == MEAS_LAST_BEFORE_SET) begin
      meas_enable_now();
      @(posedge core_clk);
    end

    set_time(note_position, longint'(t1 - t0), phase, set_position, model_block);
    late_floor = 256 * resume_block;
    if (model_block != resume_block) fail($sformatf("%s: resume block %0d", phase, model_block));
    if (point == MEAS_AFTER_SET) begin
      @(posedge core_clk);
      meas_enable_now();
    end
    wait_cycles(200);
    check_wake_status(phase);

    if (point == MEAS_IN_PROPAGATION) begin
      fork
        begin
          wait_cycles(150);
          meas_enable_now();
        end
      join_none
    end
    propagate_channels();
    while (tbase_rxtime / 256 + 3 < resume_block) @(posedge core_clk);
    if (point == MEAS_AT_RESUME) meas_enable_now();
    resume_at(resume_block);

    if (point inside {MEAS_BEFORE_RESUME_BLOCK, MEAS_AFTER_RESUME_BLOCK}) begin
      longint unsigned target;
      target = point == MEAS_BEFORE_RESUME_BLOCK ? late_floor - 1 : late_floor + 1;
      do @(posedge core_clk); while (rxtime_at(current_position()) != target);
      meas_enable_now();
    end

    // Expected first epoch and skipped count
    if (point inside {MEAS_BEFORE_SET, MEAS_LAST_BEFORE_SET}) begin
      longint unsigned scheduled;
      scheduled = next_multiple(late_enable_time + 512, period);
      first     = next_multiple(late_floor, period);
      skipped   = (first - scheduled) / period;
    end else begin
      first = next_multiple(
          late_enable_time + 512 > late_floor ? late_enable_time + 512 : late_floor, period);
      skipped = 0;
    end
    $display("tb_tbase: %-36s MEAS_EN at slot %0d, resume slot %0d, first epoch %0d, %0d skipped",
             phase, late_enable_time, late_floor, first, skipped);
    if (status.skip_count[15:0] != 16'(skipped)) begin
      fail($sformatf(
           "%s: SKIP_COUNT epochs %0d, expected %0d", phase, status.skip_count[15:0], skipped));
    end

    // Nothing before the first epoch, then two epochs a period apart
    while (rxtime_at(current_position()) < first) @(posedge core_clk);
    if (status.meas_epoch_count != 32'(epochs_before) || late_first != '1) begin
      fail($sformatf(
           "%s: MEAS_COUNT %0d and epoch slot %0d seen before the first epoch",
           phase,
           status.meas_epoch_count,
           late_first
           ));
    end
    wait_for_epochs(epochs_before + 2, phase);
    if (late_first != first) begin
      fail($sformatf("%s: first epoch at slot %0d, expected %0d", phase, late_first, first));
    end
    cfg.meas_enable <= 1'b0;
    wait_cycles(20);
  endtask

  task automatic meas_after_set_sequence();
    wait_cycles(10);
    core_rst_raw_n = 1'b1;
    wait_cycles(3000);
    late_watch = 1'b1;

    sleep_meas_late(MEAS_BEFORE_SET, 1, "MEAS_EN 30 cycles before the set");
    sleep_meas_late(MEAS_LAST_BEFORE_SET, 2, "MEAS_EN in the cycle before the set");
    sleep_meas_late(MEAS_AFTER_SET, 1, "MEAS_EN after the set");
    sleep_meas_late(MEAS_IN_PROPAGATION, 2, "MEAS_EN in propagation, 2 ms");
    sleep_meas_late(MEAS_IN_PROPAGATION, 1, "MEAS_EN in propagation, 1 ms");
    sleep_meas_late(MEAS_AT_RESUME, 1, "MEAS_EN at the resume strobe");
    sleep_meas_late(MEAS_BEFORE_RESUME_BLOCK, 1, "MEAS_EN before the resume block");
    sleep_meas_late(MEAS_AFTER_RESUME_BLOCK, 2, "MEAS_EN after the resume block");

    if (skipped_records != 8 || props_sent != 8 * NUM_CHANNELS || meas_checked < 16 * 24) begin
      fail($sformatf(
           "too few checks: skipped %0d props %0d meas %0d",
           skipped_records,
           props_sent,
           meas_checked
           ));
    end
    if (expected_records.size() != 0) begin
      fail($sformatf("%0d records not delivered", expected_records.size()));
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_tbase_meas_after_set");
      $display("tb_tbase: %0d records (%0d MEAS, %0d EVENT), %0d SKIPPED", records_checked,
               meas_checked, events_checked, skipped_records);
    end else begin
      $display("tb_tbase: FAIL, %0d errors", errors);
    end
  endtask

  // ---------------------------------------------------------------------------
  // PPS_PERIOD and EN written around a pulse and around a wake
  // ---------------------------------------------------------------------------
  // Every rise is logged and compared with the expected list at the end of
  // each case. A port value driven at an edge is seen from the cycle that the
  // edge starts, which is the cycle after the access cycle of its write.
  localparam int unsigned PPS_PERIOD_LEAD = 2;
  localparam int unsigned PPS_MOVE_END = 52;
  localparam int unsigned PPS_LOG_WIDTH = 27;
  localparam int unsigned PPS_LOG_OFFSET = 3;
  localparam int unsigned PPS_SHORT_WIDTH = 3;
  localparam longint unsigned T1_IN_BLOCK = 98;

  bit              pps_by_log = 1'b0;
  longint unsigned log_rises             [$];
  longint unsigned log_width = 1;
  longint unsigned log_rise_at = 0;
  int unsigned     log_cases = 0;
  int unsigned     log_cases_failed = 0;
  int unsigned     log_errors_before = 0;
  int unsigned     log_rises_checked = 0;

  always @(posedge core_clk) begin
    if (core_rst_n && started && pps_by_log) begin
      if ($rose(pps)) begin
        log_rises.push_back(sampled_position());
        log_rise_at = sampled_position();
      end
      if ($fell(pps) && sampled_position() - log_rise_at != 5 * log_width) begin
        fail($sformatf(
             "pps high for %0d cycles from position %0d",
             sampled_position() - log_rise_at,
             log_rise_at
             ));
      end
    end
  end

  function automatic string rise_name(longint unsigned position);
    return $sformatf("%0d.%0d", rxtime_at(position), position % 5);
  endfunction

  function automatic string rise_list(longint unsigned positions[$]);
    string text;
    text = "";
    foreach (positions[index]) text = {text, index == 0 ? "" : " ", rise_name(positions[index])};
    return positions.size() == 0 ? "none" : text;
  endfunction

  // Rises as slot.phase, all of them since the last restart
  task automatic check_rises(longint unsigned expected[$], string phase);
    bit same;
    same = log_rises.size() == expected.size();
    foreach (expected[index]) begin
      if (same && log_rises[index] != expected[index]) same = 1'b0;
    end
    if (!same) begin
      fail($sformatf("%s: rises %s, expected %s", phase, rise_list(log_rises), rise_list(expected)
           ));
    end
    log_rises_checked += expected.size();
    log_cases++;
    if (errors != log_errors_before) begin
      log_cases_failed++;
      $display("tb_tbase: %s: failed", phase);
    end
    log_errors_before = errors;
  endtask

  task automatic log_restart(longint unsigned first, longint unsigned period,
                             longint unsigned width, int unsigned offset);
    while (pps) @(posedge core_clk);
    @(posedge core_clk);
    cfg.pps_enable <= 1'b0;
    repeat (3) @(posedge core_clk);
    cfg.pps_time   <= 48'(first);
    cfg.pps_period <= 32'(period);
    cfg.pps_width  <= 24'(width);
    cfg.pps_offset <= 3'(offset);
    log_width = width;
    repeat (3) @(posedge core_clk);
    cfg.pps_enable <= 1'b1;
    log_rises.delete();
  endtask

  task automatic period_write_at(longint unsigned position, longint unsigned value);
    while (current_position() < position) @(posedge core_clk);
    if (current_position() != position) fail("PPS_PERIOD write target already passed");
    cfg.pps_period <= 32'(value);
  endtask

  // EN cleared from the given cycle and, with a set delay, set again that
  // many cycles later with a new PPS_TIME
  task automatic enable_clear_at(longint unsigned position, int unsigned set_delay,
                                 longint unsigned new_first);
    while (current_position() < position) @(posedge core_clk);
    if (current_position() != position) fail("EN clear target already passed");
    cfg.pps_enable <= 1'b0;
    if (set_delay != 0) begin
      cfg.pps_time <= 48'(new_first);
      wait_cycles(set_delay);
      cfg.pps_enable <= 1'b1;
    end
  endtask

  // Reset release and the pulse log shared by the PPS write tests
  task automatic pps_log_start();
    wait_cycles(10);
    core_rst_raw_n = 1'b1;
    wait_cycles(3000);
    pps_by_log = 1'b1;
  endtask

  // Every wake must have made its SKIPPED record and its rises checked
  task automatic pps_wake_report(string test, int cases, int unsigned rises);
    if (log_cases != cases || skipped_records != cases || log_rises_checked != rises ||
        events_checked != cases) begin
      fail($sformatf(
           "too few checks: cases %0d SKIPPED %0d records %0d rises %0d",
           log_cases,
           skipped_records,
           events_checked,
           log_rises_checked
           ));
    end
    if (expected_records.size() != 0) begin
      fail($sformatf("%0d records not delivered", expected_records.size()));
    end
    if (errors == 0) begin
      $display("TEST PASSED %s", test);
      $display("tb_tbase: %0d wakes, %0d rises checked", log_cases, log_rises_checked);
    end else begin
      $display("tb_tbase: FAIL, %0d errors in %0d of %0d wakes", errors, log_cases_failed, cases);
    end
  endtask

  function automatic longint unsigned ceil_div(longint unsigned value, longint unsigned divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  // One wake with the next pulse Q lead slots after the note and distance
  // slots before T_R. PPS is started so that the pulse before Q is made.
  typedef struct {
    longint unsigned first;
    longint unsigned next;
    longint unsigned limit;
    longint unsigned t0;
    longint unsigned t1;
    longint unsigned resume_block;
    longint unsigned note_position;
    longint unsigned set_position;
  } wake_plan_t;

  task automatic wake_start(longint unsigned period, longint unsigned lead,
                            longint unsigned distance, output wake_plan_t plan,
                            output longint unsigned first_rise, input string phase);
    // Wait for the engine model to leave the hold of the last wake, because
    // a new entry would overwrite its resume block
    while (tracking_held) @(posedge core_clk);
    plan.first = rxtime_at(current_position()) + 800;
    plan.first += (256 - (plan.first + period + distance) % 256) % 256;
    plan.next = plan.first + period;
    plan.limit = plan.next + distance;
    plan.t0 = plan.next - lead;
    plan.resume_block = plan.limit / 256;
    plan.t1 = plan.limit - 256 * RESUME_BLOCKS + T1_IN_BLOCK;
    log_restart(plan.first, period, PPS_LOG_WIDTH, PPS_LOG_OFFSET);
    first_rise = slot_position(plan.first) + PPS_LOG_OFFSET;

    // Entry, then the note in the strobe cycle of t0
    enter_sleep(tbase_rxtime / 256 + 1, phase);
    if (current_position() >= slot_position(plan.t0)) begin
      fail($sformatf("%s: note slot passed", phase));
    end
    while (current_position() < slot_position(plan.t0)) @(posedge core_clk);
    sleep_ctrl.note <= 1'b1;
    @(posedge core_clk);
    sleep_ctrl.note <= 1'b0;
    plan.note_position = sampled_position();
    wait_cycles(300);
    plan.set_position = current_position() + 20;
  endtask

  // Set strobe in the planned cycle, then the SKIPPED record and the status
  // that the bench expects
  task automatic wake_set(wake_plan_t plan, longint unsigned pulses, string phase);
    while (current_position() < plan.set_position) @(posedge core_clk);
    sleep_ctrl.set     <= 1'b1;
    sleep_ctrl.elapsed <= 48'(plan.t1 - plan.t0);
    @(posedge core_clk);
    sleep_ctrl.set <= 1'b0;
    @(negedge core_clk);
    if (tbase_rxtime >= plan.t1) fail($sformatf("%s: t1 not ahead of receiver time", phase));
    set_base((plan.set_position + 2 + 4) / 5 * 5, plan.t1);
    epoch_floor     = plan.limit;
    wake_t1         = plan.t1;
    wake_skip_count = {16'(pulses), 16'd0};
    push_skipped(plan.t0, plan.t1, 0, pulses);
  endtask

  task automatic wake_finish(wake_plan_t plan, longint unsigned pulses, string phase);
    wait_cycles(200);
    check_wake_status(phase);
    if (status.skip_count[31:16] != 16'(pulses)) begin
      fail($sformatf(
           "%s: SKIP_COUNT pulses %0d, expected %0d", phase, status.skip_count[31:16], pulses));
    end
    while (tbase_rxtime / 256 + 3 < plan.resume_block) @(posedge core_clk);
    resume_at(plan.resume_block);
  endtask

  task automatic wait_past(longint unsigned position);
    while (current_position() < position) @(posedge core_clk);
  endtask

  // PPS_PERIOD written with its access cycle at the given offset from the
  // set strobe. The move divides by the value seen two cycles after the
  // strobe, and the moved pulse is followed by the new period.
  task automatic wake_period_case(longint unsigned old_period, longint unsigned new_period,
                                  longint unsigned lead, longint unsigned distance,
                                  int access_offset);
    wake_plan_t      plan;
    longint unsigned expected       [$];
    longint unsigned rise;
    longint unsigned write_position;
    longint unsigned divisor;
    longint unsigned pulses;
    longint unsigned moved;
    string           phase;

    phase = $sformatf(
        "PPS_PERIOD %0d to %0d at set %s%0d",
        old_period,
        new_period,
        access_offset < 0 ? "- " : "+ ",
        access_offset < 0 ? -access_offset : access_offset
    );
    wake_start(old_period, lead, distance, plan, rise, phase);
    expected.push_back(rise);

    write_position = longint'(plan.set_position) + access_offset + 1;
    fork
      period_write_at(write_position, new_period);
    join_none

    // Expected move from the formula of the wake. With a divisor of 0 the
    // pulse is skipped and none follows.
    divisor = write_position <= plan.set_position + PPS_PERIOD_LEAD ? new_period : old_period;
    pulses  = divisor == 0 ? 1 : ceil_div(plan.limit - plan.next, divisor);
    moved   = plan.next + pulses * divisor;
    wake_set(plan, pulses, phase);
    if (divisor != 0) begin
      expected.push_back(slot_position(moved) + PPS_LOG_OFFSET);
      for (int index = 1; index < 3 && new_period != 0; index++) begin
        expected.push_back(slot_position(moved + index * new_period) + PPS_LOG_OFFSET);
      end
    end
    wake_finish(plan, pulses, phase);

    // A last pulse is followed by two old periods without one
    if (new_period != 0) begin
      wait_past(expected[$] + 5 * PPS_LOG_WIDTH + 10);
    end else begin
      wait_past(slot_position(plan.limit + 2 * old_period));
    end
    check_rises(expected, phase);
    $display("tb_tbase: %-34s Q %0d T_R %0d, divisor %0d, %0d skipped, moved to %0d", phase,
             plan.next, plan.limit, divisor, pulses, moved);
  endtask

  task automatic pps_wake_period_sequence();
    localparam int FIRST_ACCESS = -2;
    localparam int LAST_ACCESS = 56;
    longint unsigned old_periods[5] = '{2679, 2468, 1000, 64, 2679};
    longint unsigned new_periods[5] = '{352, 4125, 64, 1000, 0};
    longint unsigned leads      [5] = '{2077, 1500, 500, 30, 2077};
    longint unsigned distances  [5] = '{17356, 23624, 20480, 20480, 17356};
    int              cases = 0;
    int unsigned     rises = 0;

    pps_log_start();

    foreach (old_periods[pair]) begin
      for (int access_offset = FIRST_ACCESS; access_offset <= LAST_ACCESS; access_offset++) begin
        wake_period_case(old_periods[pair], new_periods[pair], leads[pair], distances[pair],
                         access_offset);
        cases++;
        rises += new_periods[pair] != 0 ? 4 : access_offset <= 1 ? 1 : 2;
      end
    end
    @(posedge core_clk);
    cfg.pps_enable <= 1'b0;
    wait_cycles(200);

    pps_wake_report("tb_tbase_pps_wake_period", cases, rises);
  endtask

  // EN cleared at the given offset from the set strobe. A clear seen before
  // the move ends cancels the move with nothing skipped, and a later one
  // leaves the skipped count. With a set delay, EN is set again with a new
  // PPS_TIME off the old grid, and the pulses follow the new PPS_TIME, moved
  // past T_R when EN is 1 again in the cycle of the move.
  task automatic wake_enable_case(longint unsigned period, longint unsigned lead,
                                  longint unsigned distance, int unsigned clear,
                                  int unsigned set_delay);
    wake_plan_t      plan;
    longint unsigned expected       [$];
    longint unsigned rise;
    longint unsigned clear_position;
    longint unsigned new_first;
    longint unsigned reset_first;
    longint unsigned pulses;
    longint unsigned moved;
    string           phase;

    phase = $sformatf(
        "EN clear at set + %0d%s",
        clear,
        set_delay != 0 ? $sformatf(
            ", set %0d later", set_delay
        ) : ""
    );
    wake_start(period, lead, distance, plan, rise, phase);
    expected.push_back(rise);

    new_first = plan.t1 + 300;
    if ((new_first - plan.first) % period == 0) new_first++;
    clear_position = plan.set_position + clear;
    fork
      enable_clear_at(clear_position, set_delay, new_first);
    join_none

    pulses = ceil_div(plan.limit - plan.next, period);
    moved  = plan.next + pulses * period;
    if (clear_position < plan.set_position + PPS_MOVE_END) pulses = 0;

    // EN set again by the cycle of the move makes the new PPS_TIME the
    // pulse that is moved
    reset_first = new_first;
    if (set_delay != 0 && clear + set_delay <= PPS_PERIOD_LEAD && new_first < plan.limit) begin
      pulses      = ceil_div(plan.limit - new_first, period);
      reset_first = new_first + pulses * period;
    end
    wake_set(plan, pulses, phase);
    if (set_delay != 0) begin
      for (int index = 0; index < 3; index++) begin
        expected.push_back(slot_position(reset_first + index * period) + PPS_LOG_OFFSET);
      end
    end
    wake_finish(plan, pulses, phase);

    if (set_delay != 0) begin
      wait_past(expected[$] + 5 * PPS_LOG_WIDTH + 10);
      @(posedge core_clk);
      cfg.pps_enable <= 1'b0;
    end else begin
      wait_past(slot_position(moved + 20));
    end
    check_rises(expected, phase);
    $display("tb_tbase: %-34s Q %0d T_R %0d, %0d skipped, moved pulse %0d if EN stayed", phase,
             plan.next, plan.limit, pulses, moved);
  endtask

  task automatic pps_wake_enable_sequence();
    int unsigned set_delays[3] = '{0, 1, 4};
    int unsigned set_delay;
    int          cases = 0;
    int unsigned rises = 0;

    pps_log_start();

    foreach (set_delays[variant]) begin
      set_delay = set_delays[variant];
      for (int unsigned clear = 0; clear <= PPS_MOVE_END + 1; clear++) begin
        wake_enable_case(1213, 700, 17356, clear, set_delay);
        cases++;
        rises += set_delay != 0 ? 4 : 1;
      end
    end
    wait_cycles(200);

    pps_wake_report("tb_tbase_pps_wake_enable", cases, rises);
  endtask

  // PPS_PERIOD written with its access cycle at the given offset from the
  // rise of a pulse. The pulse that rises three or more cycles after the
  // access cycle is followed by the new period, or is the last one for 0.
  task automatic period_case(longint unsigned old_period, longint unsigned new_period,
                             int unsigned offset, int access_offset);
    longint unsigned expected       [$];
    longint unsigned first;
    longint unsigned rise;
    longint unsigned write_position;
    longint unsigned distance;
    longint unsigned end_position;
    string           phase;

    phase = $sformatf(
        "PPS_PERIOD %0d to %0d, OFFSET %0d, at rise %s%0d",
        old_period,
        new_period,
        offset,
        access_offset < 0 ? "- " : "+ ",
        access_offset < 0 ? -access_offset : access_offset
    );
    first = rxtime_at(current_position()) + 40;
    log_restart(first, old_period, PPS_SHORT_WIDTH, offset);
    rise = slot_position(first) + offset;
    write_position = longint'(rise) + access_offset + 1;
    fork
      period_write_at(write_position, new_period);
    join_none

    // Rises up to three new periods on
    expected.push_back(rise);
    distance = write_position + PPS_PERIOD_LEAD <= rise ? new_period : old_period;
    while (distance != 0 && expected.size() < 4) begin
      expected.push_back(expected[$] + 5 * distance);
      distance = new_period;
    end
    end_position = expected[$] + 5 * 3 * (old_period > new_period ? old_period : new_period);
    if (new_period != 0) end_position = expected[$] + 5 * PPS_SHORT_WIDTH + 10;
    wait_past(end_position);
    check_rises(expected, phase);
  endtask

  task automatic pps_period_sequence();
    localparam int RISE_ACCESS = 8;
    longint unsigned new_periods[3] = '{37, 83, 0};
    int unsigned     offsets    [2] = '{3, 0};
    int              cases = 0;
    int unsigned     rises = 0;

    pps_log_start();

    foreach (offsets[offset]) begin
      foreach (new_periods[value]) begin
        for (int access_offset = -RISE_ACCESS; access_offset <= RISE_ACCESS; access_offset++) begin
          period_case(50, new_periods[value], offsets[offset], access_offset);
          cases++;
          rises += new_periods[value] != 0 ? 4 : access_offset <= -3 ? 1 : 2;
        end
      end
    end
    @(posedge core_clk);
    cfg.pps_enable <= 1'b0;
    wait_cycles(20);

    if (log_cases != cases || log_rises_checked != rises) begin
      fail($sformatf("too few checks: cases %0d rises %0d", log_cases, log_rises_checked));
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_tbase_pps_period");
      $display("tb_tbase: %0d PPS_PERIOD writes, %0d rises checked", log_cases, log_rises_checked);
    end else begin
      $display("tb_tbase: FAIL, %0d errors in %0d of %0d writes", errors, log_cases_failed, cases);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic wait_for_epochs(int unsigned count, string phase);
    longint unsigned deadline;
    deadline = current_position() + 1_000_000;
    while (epochs_expected < count && current_position() < deadline) @(posedge core_clk);
    wait_cycles(3000);
    if (status.meas_epoch_count != 32'(epochs_expected)) begin
      fail($sformatf(
           "%s: MEAS_COUNT %0d, expected %0d", phase, status.meas_epoch_count, epochs_expected));
    end
    if (expected_records.size() != 0) begin
      fail($sformatf("%s: %0d records not delivered", phase, expected_records.size()));
    end
    $display("tb_tbase: %-24s epochs %0d records %0d meas %0d events %0d pps %0d", phase,
             epochs_expected, records_checked, meas_checked, events_checked, pps_rises);
  endtask

  initial begin
    cfg            = '0;
    cfg.pps_period = 32'd16368000;
    cfg.pps_width  = 24'h3FF0;
    mask           = '0;
    report[0]      = '0;
    report[1]      = '0;
    model_reset();

    if ($test$plusargs("meas_at_set")) begin
      meas_at_set_sequence();
      $finish;
    end

    if ($test$plusargs("sleep")) begin
      sleep_sequence();
      $finish;
    end

    if ($test$plusargs("meas_clear")) begin
      meas_clear_sequence();
      $finish;
    end

    if ($test$plusargs("pps_offset")) begin
      pps_offset_sequence();
      $finish;
    end

    if ($test$plusargs("meas_after_set")) begin
      meas_after_set_sequence();
      $finish;
    end

    if ($test$plusargs("pps_wake_period")) begin
      pps_wake_period_sequence();
      $finish;
    end

    if ($test$plusargs("pps_wake_enable")) begin
      pps_wake_enable_sequence();
      $finish;
    end

    if ($test$plusargs("pps_period")) begin
      pps_period_sequence();
      $finish;
    end

    wait_cycles(10);
    core_rst_raw_n = 1'b1;
    wait_cycles(3000);

    // Measurements every 1 ms over all 24 channels, with timemarks mixed in
    cfg.meas_period_ms <= 16'd1;
    cfg.meas_enable    <= 1'b1;
    fork
      begin
        for (int mark = 0; mark < 12; mark++) begin
          wait_cycles($urandom_range(30000, 3000));
          pulse_timemark($urandom_range(11000, 500));
        end
      end
    join_none
    wait_for_epochs(4, "1 ms, 24 channels");
    marks_at_epochs = 1'b1;
    slow_host       = 1'b1;
    wait_for_epochs(6, "1 ms, marks at epochs");
    marks_at_epochs = 1'b0;
    slow_host       = 1'b0;

    // Period of 3 ms with a subset of channels
    cfg.meas_enable <= 1'b0;
    wait_cycles(20);
    enabled = 24'h5A_0F31;
    restart_percent = 10;
    cfg.meas_period_ms <= 16'd3;
    cfg.meas_enable    <= 1'b1;
    wait_for_epochs(10, "3 ms, 12 channels");

    // No channel at all gives headers only
    cfg.meas_enable <= 1'b0;
    wait_cycles(20);
    enabled = '0;
    cfg.meas_period_ms <= 16'd1;
    cfg.meas_enable    <= 1'b1;
    wait_for_epochs(12, "1 ms, no channel");
    cfg.meas_enable <= 1'b0;
    enabled = '1;
    restart_percent = 1;

    // Core reset while an epoch is being written out
    cfg.meas_enable <= 1'b0;
    wait_cycles(20);
    slow_host = 1'b1;
    cfg.meas_period_ms <= 16'd1;
    cfg.meas_enable    <= 1'b1;
    while (!record.valid || record.record[7:0] != REC_MEAS) @(posedge core_clk);
    wait_cycles(100);
    core_rst_raw_n = 1'b0;
    #1;
    if (record.valid) fail("record valid during core reset");
    resets++;
    cfg.meas_enable <= 1'b0;
    report[0].valid <= 1'b0;
    report[1].valid <= 1'b0;
    mask.valid      <= 1'b0;
    wait_cycles(2);
    model_reset();
    epochs_expected = 0;
    slow_host = 1'b0;
    wait_cycles(5);
    core_rst_raw_n = 1'b1;
    wait_cycles(50);
    cfg.meas_enable <= 1'b1;
    wait_for_epochs(2, "after core reset");
    cfg.meas_enable <= 1'b0;

    // MEAS_EN seen exactly 512 slots before a period boundary, so the first
    // epoch is the earliest allowed and its latch lead is shortest
    wait_cycles(20);
    while (tbase_rxtime % SLOTS_PER_MS_L != SLOTS_PER_MS_L - 512 || !tbase_slot) begin
      @(posedge core_clk);
    end
    cfg.meas_enable <= 1'b1;
    wait_for_epochs(4, "earliest first epoch");
    cfg.meas_enable <= 1'b0;

    // PPS: future start, late start with skipped pulses, single pulse
    start_pps(300, 1000, 3, 2);
    wait_cycles(5 * 3500);
    start_pps(-2500, 1000, 0, 0);
    wait_cycles(5 * 3500);
    start_pps(200, 0, 7, 4);
    wait_cycles(5 * 500);
    start_pps(10, 40, 50, 1);
    wait_cycles(5 * 500);
    @(posedge core_clk);
    cfg.pps_enable <= 1'b0;
    pps_disabled_at = current_position();
    wait_cycles(10);
    $display("tb_tbase: PPS rises %0d", pps_rises);

    if (slots_checked < 100000 || meas_checked < 100 || events_checked < 18 || pps_rises < 8) begin
      fail($sformatf(
           "too few checks: slots %0d meas %0d events %0d pps %0d",
           slots_checked,
           meas_checked,
           events_checked,
           pps_rises
           ));
    end
    $display("tb_tbase: shortest latch lead %0d cycles", latch_margin_min);
    if (errors == 0) begin
      $display("TEST PASSED tb_tbase");
      $display("tb_tbase: %0d records (%0d MEAS, %0d EVENT) and %0d PPS pulses checked",
               records_checked, meas_checked, events_checked, pps_rises);
    end else begin
      $display("tb_tbase: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
