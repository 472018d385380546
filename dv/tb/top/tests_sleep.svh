// =============================================================================
// tests_sleep.svh : top-level tests, sleep and wake
// =============================================================================

// ---------------------------------------------------------------------------
// Registers and fields
// ---------------------------------------------------------------------------
localparam logic [11:0] SLP_FE_START_LO  = 12'h068;
localparam logic [11:0] SLP_FE_GAPS      = 12'h05C;
localparam logic [11:0] SLP_RXTIME_LO    = 12'h080;
localparam logic [11:0] SLP_PPS_TIME_LO  = 12'h090;
localparam logic [11:0] SLP_PPS_TIME_HI  = 12'h094;
localparam logic [11:0] SLP_PPS_PERIOD   = 12'h098;
localparam logic [11:0] SLP_PPS_CTRL     = 12'h09C;
localparam logic [11:0] SLP_TMARK_LOST   = 12'h0A8;
localparam logic [11:0] SLP_SKIP_COUNT   = 12'h0AC;
localparam logic [11:0] SLP_WAKE_T1_LO   = 12'h0B0;
localparam logic [11:0] SLP_WAKE_T1_HI   = 12'h0B4;
localparam logic [11:0] SLP_PWR_CTRL     = 12'h0C0;
localparam logic [11:0] SLP_PWR_STATUS   = 12'h0C4;
localparam logic [11:0] SLP_TICK_COUNT   = 12'h0C8;
localparam logic [11:0] SLP_CAL_VALUE    = 12'h0CC;
localparam logic [11:0] SLP_CYCLE_COUNT  = 12'h0D0;
localparam logic [11:0] SLP_ENG0_ON      = 12'h0D4;
localparam logic [11:0] SLP_COUNT_CLEAR  = 12'h0DC;
localparam logic [11:0] SLP_SLEEP_CTRL   = 12'h0E0;
localparam logic [11:0] SLP_SLEEP_REQ    = 12'h0E4;
localparam logic [11:0] SLP_SLEEP_TICKS  = 12'h0E8;
localparam logic [11:0] SLP_WAKE_MS      = 12'h0EC;
localparam logic [11:0] SLP_SLEEP_STATUS = 12'h0F0;
localparam logic [11:0] SLP_SLEEP_COUNT  = 12'h0F4;
localparam logic [11:0] SLP_SLEEP_ELAPSE = 12'h0F8;
localparam logic [11:0] SLP_SLEEP_RESUME = 12'h0FC;
localparam logic [11:0] SLP_JOB_PRN      = 12'h100;
localparam logic [11:0] SLP_JOB_PUSH     = 12'h11C;
localparam logic [11:0] SLP_ACQ_STATUS   = 12'h120;
localparam logic [11:0] SLP_SNAP_CTRL    = 12'h128;
localparam logic [11:0] SLP_IRQ_STATUS   = 12'h00C;
localparam logic [11:0] SLP_BRING_WPTR   = 12'h32C;

localparam logic [31:0] SLP_BITS_BASE      = 32'h3000_0000;
localparam int unsigned SLP_BITS_SIZE      = 64;
localparam int unsigned SLP_STATE_AWAKE    = 0;
localparam int unsigned SLP_STATE_ASLEEP   = 6;
localparam int unsigned SLP_CAL_EN         = 8;
localparam int unsigned SLP_CAL_POLL       = 20_000;
localparam int unsigned SLP_SAMPLES_LOGGED = 1100;
localparam int unsigned SLP_CLOCK_TICKS    = 3;
localparam int unsigned SLP_RESET_TICKS    = 6;
localparam int unsigned SLP_WAKE_IRQ       = 10;
localparam real         SLP_ENABLE_TARGET  = 25.0;

// ---------------------------------------------------------------------------
// Test state
// ---------------------------------------------------------------------------
int              slp_log = 0;
int unsigned     slp_wakes_seen = 0;
longint unsigned slp_resume_block = '1;
int unsigned     slp_samples_logged = 0;
int unsigned     slp_starts = 0;
longint unsigned slp_rxtime_before = 0;
bit              slp_held_before = 1'b0;
bit              slp_pps_before = 1'b0;
bit              slp_reset_test = 1'b0;
record_words_t   slp_bit_records[$];
int unsigned     slp_bit_rptr = 0;
int unsigned     slp_clock_stop_errors = 0;
int unsigned     slp_strobe_errors = 0;
longint unsigned slp_strobe_cycle = 0;

// ---------------------------------------------------------------------------
// Probes of the unit signals, written to sleep.log for the model
// ---------------------------------------------------------------------------
always @(posedge core_clk) begin
  if (core_rst_n !== 1'b1) begin
    slp_strobe_cycle  <= 0;
    slp_rxtime_before <= 0;
  end else if (slp_log != 0) begin
    longint unsigned now;
    now = longint'(dut.tbase_rxtime);

    if (dut.pwr_tbase_sleep.note) $fdisplay(slp_log, "note %0d %0d", cycle, now);
    if (dut.pwr_tbase_sleep.set) $fdisplay(slp_log, "set %0d %0d", cycle, longint'(dut.pwr_tbase_sleep.elapsed));
    if (dut.trk_pwr_sleep.held && !slp_held_before) begin
      $fdisplay(slp_log, "held %0d %0d", cycle, longint'(dut.trk_pwr_sleep.stop_block));
    end
    slp_held_before <= dut.trk_pwr_sleep.held;
    if (dut.pwr_trk_sleep.start) begin
      $fdisplay(slp_log, "start %0d %0d", cycle, longint'(dut.pwr_trk_sleep.resume_block));
      slp_resume_block   <= longint'(dut.pwr_trk_sleep.resume_block);
      slp_samples_logged <= 0;
      slp_starts         <= slp_starts + 1;
    end

    // Receiver time jumps only at the set, and slots stay five core cycles
    // apart through a stop of the clock.
    if (dut.tbase_slot) begin
      if (now != slp_rxtime_before + 1 && slp_rxtime_before != 0) begin
        $fdisplay(slp_log, "jump %0d %0d %0d %0d", cycle, slp_rxtime_before, now, fe_player.position);
      end
      if (slp_strobe_cycle != 0 && cycle != slp_strobe_cycle + CORE_PER_SLOT) begin
        slp_strobe_errors++;
        if (slp_strobe_errors <= 3) $display("[%0t] ERROR slot strobe %0d cycles after the one before", $time,
                                             cycle - slp_strobe_cycle);
      end
      slp_rxtime_before <= now;
      slp_strobe_cycle  <= cycle;
    end

    // Tracking samples from block R, for the file position after the jump
    if (dut.fe_trk_sample.valid && slp_samples_logged < SLP_SAMPLES_LOGGED && slp_resume_block != '1 &&
        longint'(dut.fe_trk_index) >= 64 * slp_resume_block) begin
      $fdisplay(slp_log, "sample %0d %0d %0d", slp_starts - 1, longint'(dut.fe_trk_index),
                dut.fe_trk_sample.sample);
      slp_samples_logged <= slp_samples_logged + 1;
    end

    if (dut.trk_loop_prop.valid) begin
      $fdisplay(slp_log, "req %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", dut.trk_loop_prop.channel,
                dut.trk_loop_prop.samples, dut.trk_loop_prop.carr_phase, dut.trk_loop_prop.carr_freq,
                dut.trk_loop_prop.code_chip, dut.trk_loop_prop.code_frac, dut.trk_loop_prop.code_rate,
                dut.trk_loop_prop.start_epoch, dut.trk_loop_prop.host_loop, dut.trk_loop_prop.generation);
    end
    if (dut.loop_trk_prop.valid) begin
      $fdisplay(slp_log, "rsp %0d %0d %0d %0d %0d %0d %0d %0d %0d", dut.loop_trk_prop.channel,
                dut.loop_trk_prop.carr_phase, dut.loop_trk_prop.code_chip, dut.loop_trk_prop.code_frac,
                dut.loop_trk_prop.chip_steps, $unsigned(dut.loop_trk_prop.carr_cycles), dut.loop_trk_prop.code_epochs,
                dut.loop_trk_prop.carr_freq, dut.loop_trk_prop.code_rate);
    end
    if (dut.trk_tbase_prop.valid) begin
      $fdisplay(slp_log, "rep %0d %0d %0d", dut.trk_tbase_prop.channel, $unsigned(dut.trk_tbase_prop.carr_cycles),
                dut.trk_tbase_prop.code_epochs);
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (dut.trk_loop_dump[e].valid) begin
        $fdisplay(slp_log, "dump %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                  dut.trk_loop_dump[e].channel, dut.trk_loop_dump[e].generation,
                  longint'(dut.trk_loop_dump[e].block), dut.trk_loop_dump[e].position,
                  18'(dut.trk_loop_dump[e].p_i), 18'(dut.trk_loop_dump[e].p_q), 18'(dut.trk_loop_dump[e].e_i),
                  18'(dut.trk_loop_dump[e].e_q), 18'(dut.trk_loop_dump[e].l_i), 18'(dut.trk_loop_dump[e].l_q),
                  18'(dut.trk_loop_dump[e].ve_i), 18'(dut.trk_loop_dump[e].ve_q),
                  18'(dut.trk_loop_dump[e].vl_i), 18'(dut.trk_loop_dump[e].vl_q));
      end
    end

    if (pps && !slp_pps_before) $fdisplay(slp_log, "pps %0d %0d", cycle, now);
    slp_pps_before <= pps;
  end
end

// The clock may stop only with every AXI burst answered and no beat offered.
always @(negedge core_clk_running) begin
  if (slp_log != 0 && (awvalid || wvalid || axi_mem.aw_queue.size() != 0 || axi_mem.b_queue.size() != 0 ||
                       axi_mem.w_queue.size() != 0 || bvalid)) begin
    slp_clock_stop_errors++;
    $display("[%0t] ERROR core clock stopped with AXI traffic outstanding", $time);
  end
end

// ---------------------------------------------------------------------------
// Preparation and start
// ---------------------------------------------------------------------------
task automatic slp_prepare(input string name);
  int              fd;
  string           key;
  longint unsigned value;
  if (!$value$plusargs("case=%s", trk_case)) trk_case = {"dv/tests/cases/", name, ".txt"};
  if (!$value$plusargs("work=%s", trk_dir)) trk_dir = {"build/tests/sleep/", name};
  tb_clock_may_stop = 1'b1;
  void'($system({"mkdir -p ", trk_dir, " && rm -f ", trk_dir, "/*.log ", trk_dir, "/*.hex"}));
  begin
    int status;
    status = $system({"python3 dv/tb/top/sleep_case.py prep --case ", trk_case, " --out ", trk_dir});
    check(status == 0, $sformatf("stimulus preparation failed with status %0d", status));
  end

  fd = $fopen({trk_dir, "/top.txt"}, "r");
  check(fd != 0, "top.txt written by the model");
  if (fd == 0) return;
  while ($fscanf(fd, "%s %d\n", key, value) == 2) trk_settings[key] = value;
  $fclose(fd);

  fd = $fopen({trk_dir, "/programs.txt"}, "r");
  check(fd != 0, "programs.txt written by the model");
  if (fd != 0) begin
    int              channel;
    longint unsigned block;
    trk_program_t    regs;
    while ($fscanf(fd, "%d %d %d %d %d %d %d %d %d %d\n", channel, block, regs[0], regs[1], regs[2],
                   regs[3], regs[4], regs[5], regs[6], regs[7]) == 10) begin
      if (!trk_intended.exists(channel)) begin
        trk_intended[channel] = block;
        trk_channel_order.push_back(channel);
      end
      trk_programs[channel][block] = regs;
    end
    $fclose(fd);
  end
  check(fe_player.load({trk_dir, "/stimulus.bin"}) > 0, "sky file loaded");
  trk_commit_log = $fopen({trk_dir, "/commits.log"}, "w");
  slp_log        = $fopen({trk_dir, "/sleep.log"}, "w");
  check(trk_commit_log != 0 && slp_log != 0, "logs opened");
endtask

// The front end stops its clock while it is disabled and the sky runs on.
// Loop registers of the case, written before any channel is enabled
task automatic slp_loop_registers();
  int          fd;
  int unsigned offset;
  logic [31:0] value;
  fd = $fopen({trk_dir, "/loop_regs.txt"}, "r");
  check(fd != 0, "loop_regs.txt written by the model");
  if (fd == 0) return;
  while ($fscanf(fd, "%d %d\n", offset, value) == 2) reg_write(12'(offset), value);
  $fclose(fd);
endtask

task automatic slp_start(input bit with_channels);
  logic [31:0] value;
  fe_player.edge_period = 10 * CORE_HALF_PS;
  trk_start_sky();
  fe_clk_follows_enable = 1'b1;
  reg_read(SLP_PWR_CTRL, value);
  value[SLP_CAL_EN] = 1'b1;
  value[15:12]      = 4'(trk_settings["cal_k"]);
  reg_write(SLP_PWR_CTRL, value);
  if (trk_settings["bit_ring"] != 0) begin
    ring_setup(RING_BITS, SLP_BITS_BASE, SLP_BITS_SIZE);
    slp_bit_rptr = 0;
  end
  slp_loop_registers();
  if (with_channels) begin
    trk_program_channels(1'b1);
    foreach (fw_loops[c]) fw_loops[c].active = 1'b0;
  end
  if (trk_settings["period_ms"] != 0) trk_enable_measurements();
  if (trk_settings["pps_period"] != 0) slp_enable_pps();
endtask

// PPS from a whole period after now, logged for the model
task automatic slp_enable_pps();
  int              fd;
  longint unsigned first;
  longint unsigned period;
  longint unsigned enabled_at;
  period = trk_settings["pps_period"];
  first  = (trk_time() / period + 2) * period;
  reg_write(SLP_PPS_TIME_LO, first[31:0]);
  reg_write(SLP_PPS_TIME_HI, {16'h0, first[47:32]});
  reg_write(SLP_PPS_PERIOD, period[31:0]);
  enabled_at = trk_time();
  reg_write(SLP_PPS_CTRL, {24'd4, 1'b0, 3'd2, 3'h0, 1'b1});
  fd = $fopen({trk_dir, "/pps.log"}, "w");
  $fdisplay(fd, "%0d %0d %0d %0d %0d", first, period, 4, 2, enabled_at);
  $fclose(fd);
endtask

task automatic slp_wait_calibration();
  logic [31:0]     value;
  longint unsigned started;
  started = cycle;
  do begin
    trk_ring_poll();
    core_cycles(SLP_CAL_POLL);
    reg_read(SLP_PWR_STATUS, value);
  end while (!value[8] && cycle - started < 64'd8_000_000);
  check(value[8], "CAL_VALID after the first calibration window");
endtask

// ---------------------------------------------------------------------------
// Service while the block sleeps and wakes
// ---------------------------------------------------------------------------
// A register access is only made while the core clock runs. One that starts
// just before the clock stops is answered after wake.
task automatic slp_await_clock();
  if (!core_clk_running) wait (core_clk_running);
endtask

task automatic slp_bits_poll();
  logic [31:0] wptr;
  if (trk_settings["bit_ring"] == 0) return;
  reg_read(SLP_BRING_WPTR, wptr);
  while (slp_bit_rptr != wptr) begin
    record_words_t words;
    for (int w = 0; w < 8; w++) words[w] = axi_mem.read_word(SLP_BITS_BASE + 32 * slp_bit_rptr + 4 * w);
    slp_bit_records.push_back(words);
    slp_bit_rptr = (slp_bit_rptr + 1 == SLP_BITS_SIZE) ? 0 : slp_bit_rptr + 1;
  end
  reg_write(RING_BITS + 12'h08, slp_bit_rptr);
endtask

// Log the registers of each completed sleep.
task automatic slp_note_wakes();
  logic [31:0] count;
  logic [31:0] elapsed;
  logic [31:0] resume;
  logic [31:0] fe_start;
  logic [31:0] cal;
  logic [31:0] control;
  logic [31:0] t1_low;
  logic [31:0] t1_high;
  reg_read(SLP_SLEEP_COUNT, count);
  while (slp_wakes_seen < count) begin
    reg_read(SLP_SLEEP_ELAPSE, elapsed);
    reg_read(SLP_SLEEP_RESUME, resume);
    reg_read(SLP_FE_START_LO, fe_start);
    reg_read(SLP_CAL_VALUE, cal);
    reg_read(SLP_PWR_CTRL, control);
    reg_read(SLP_WAKE_T1_LO, t1_low);
    reg_read(SLP_WAKE_T1_HI, t1_high);
    $fdisplay(slp_log, "wake %0d %0d %0d %0d %0d %0d %0d", slp_wakes_seen, elapsed, resume, fe_start, cal,
              control[15:12] + control[18:16], {t1_high[15:0], t1_low});
    check(count == slp_wakes_seen + 1, $sformatf("SLEEP_COUNT %0d read after %0d wakes", count, slp_wakes_seen));
    slp_wakes_seen++;
  end
endtask

task automatic slp_service(input longint unsigned until_slot);
  longint unsigned report_slot;
  report_slot = trk_time() + TRK_REPORT_SLOTS;
  while (trk_time() < until_slot) begin
    slp_await_clock();
    trk_ring_poll();
    slp_bits_poll();
    slp_note_wakes();
    core_cycles(TRK_POLL_CYCLES);
    if (trk_time() >= report_slot) begin
      $display("[%0t] sleep: receiver time %0d ms, %0d records, %0d wakes", $time, trk_time() / 16368,
               trk_records.size(), slp_wakes_seen);
      $fflush();
      report_slot = trk_time() + TRK_REPORT_SLOTS;
    end
  end
endtask

// One sleep by SLEEP_REQ, and service until it has ended.
task automatic slp_request(input longint unsigned ticks);
  reg_write(SLP_SLEEP_TICKS, ticks[31:0]);
  reg_write(SLP_SLEEP_REQ, 32'h1);
  slp_wait_wake(slp_wakes_seen + 1);
endtask

// Each wake is logged before the next sleep can overwrite its registers.
task automatic slp_wait_wake(input int unsigned count);
  longint unsigned started;
  started = cycle;
  do begin
    slp_await_clock();
    trk_ring_poll();
    slp_bits_poll();
    slp_note_wakes();
    if (slp_wakes_seen < count) core_cycles(TRK_POLL_CYCLES);
  end while (slp_wakes_seen < count && cycle - started < 64'd40_000_000);
  check(slp_wakes_seen >= count, $sformatf("sleep %0d completed", count));
endtask

// ---------------------------------------------------------------------------
// End of a run
// ---------------------------------------------------------------------------
task automatic slp_finish(input string script = "dv/tb/top/sleep_case.py");
  int          fd;
  logic [31:0] value;
  slp_await_clock();
  trk_ring_poll();
  slp_bits_poll();
  slp_note_wakes();
  reg_read(TRK_MRING_DROPS, value);
  check_eq(value, 0, "MRING_DROPS");
  reg_read(SLP_SLEEP_STATUS, value);
  check_eq(value[9], 0, "SLEEP_STATUS.NOMINAL after calibration");
  check_eq(slp_clock_stop_errors, 0, "clock stops with AXI traffic outstanding");
  check_eq(slp_strobe_errors, 0, "slot strobes not five cycles apart");
  check_eq(acq_pwr.protocol_errors + snap_pwr.protocol_errors, 0, "power handshake errors");
  $fclose(trk_commit_log);
  fd = $fopen({trk_dir, "/ring.hex"}, "w");
  foreach (trk_records[i]) begin
    $fdisplay(fd, "%08h %08h %08h %08h %08h %08h %08h %08h", trk_records[i][0], trk_records[i][1],
              trk_records[i][2], trk_records[i][3], trk_records[i][4], trk_records[i][5], trk_records[i][6],
              trk_records[i][7]);
  end
  $fclose(fd);
  fd = $fopen({trk_dir, "/bits.hex"}, "w");
  foreach (slp_bit_records[i]) begin
    $fdisplay(fd, "%08h %08h %08h %08h %08h %08h %08h %08h", slp_bit_records[i][0], slp_bit_records[i][1],
              slp_bit_records[i][2], slp_bit_records[i][3], slp_bit_records[i][4], slp_bit_records[i][5],
              slp_bit_records[i][6], slp_bit_records[i][7]);
  end
  $fclose(fd);
  $fclose(slp_log);
  slp_log = 0;
  $display("sleep: %0d records, %0d BITS records, %0d wakes", trk_records.size(), slp_bit_records.size(),
           slp_wakes_seen);
  begin
    int status;
    status = $system({"python3 ", script, " check --dir ", trk_dir});
    check(status == 0, $sformatf("comparison with the model failed with status %0d", status));
  end
endtask

// ---------------------------------------------------------------------------
// Phase continuity through duty cycles
// ---------------------------------------------------------------------------
task automatic test_top_sleep_duty(input string name);
  slp_prepare(name);
  slp_start(1'b1);
  slp_wait_calibration();
  trk_service(trk_settings["sleep_start"]);
  reg_write(SLP_SLEEP_TICKS, trk_settings["sleep_ticks"]);
  reg_write(SLP_WAKE_MS, trk_settings["wake_ms"]);
  reg_write(SLP_SLEEP_CTRL, 32'h1);
  slp_wait_wake(trk_settings["sleep_count"]);
  reg_write(SLP_SLEEP_CTRL, 32'h0);
  slp_service(trk_settings["end_slot"]);
  slp_finish();
endtask

// ---------------------------------------------------------------------------
// Sleep requested with AXI bursts in flight
// ---------------------------------------------------------------------------
// Responses are held back and W beats refused, then SLEEP_REQ is written
// while a burst waits for its response and its next beat is offered.
task automatic test_top_sleep_axi();
  longint unsigned started;
  slp_prepare("top_sleep_axi");
  slp_start(1'b1);
  slp_wait_calibration();
  trk_service(trk_settings["sleep_start"]);
  axi_mem.b_delay_max      = 300;
  axi_mem.w_ready_percent  = 20;
  axi_mem.aw_ready_percent = 50;
  started = cycle;
  while (!(axi_mem.b_queue.size() != 0 && wvalid && !wready) && cycle - started < 200_000) @(posedge core_clk);
  check(axi_mem.b_queue.size() != 0 && wvalid, "a response outstanding and a beat offered at the request");
  slp_request(trk_settings["sleep_ticks"]);
  axi_mem.b_delay_max      = 0;
  axi_mem.w_ready_percent  = 100;
  axi_mem.aw_ready_percent = 100;
  slp_service(trk_settings["end_slot"]);
  slp_finish();
endtask

// ---------------------------------------------------------------------------
// Sleep requested with a search and a capture running
// ---------------------------------------------------------------------------
task automatic slp_push_job(input int unsigned tag, input logic [9:0] g2_init, input bit fresh);
  logic [31:0] job[TRK_ACQ_WORDS];
  job[0] = {8'h0, 8'(tag), 6'h0, g2_init};
  job[1] = 32'h0;
  job[2] = 32'(trk_acq_step_word());
  job[3] = 32'(TRK_ACQ_BINS);
  job[4] = {8'h0, 8'd1, 1'b0, 15'(TRK_ACQ_SEGMENT)};
  job[5] = {29'h0, fresh, 2'b00};
  job[6] = {16'h0200, 16'(TRK_ACQ_COARSE)};
  for (int w = 0; w < TRK_ACQ_WORDS; w++) reg_write(SLP_JOB_PRN + 12'(4 * w), job[w]);
  reg_write(SLP_JOB_PUSH, 32'h1);
endtask

function automatic int slp_acq_status(input int unsigned tag);
  foreach (trk_records[i]) begin
    if (trk_records[i][0][7:0] == 8'h05 && trk_records[i][0][23:16] == tag) return trk_records[i][0][15:13];
  end
  return -1;
endfunction

task automatic test_top_sleep_acq();
  logic [31:0]     value;
  logic [9:0]      g2_init;
  longint unsigned started;
  bit              refused;
  slp_prepare("top_sleep_acq");
  slp_start(1'b1);
  g2_init = trk_programs[trk_channel_order[0]][trk_intended[trk_channel_order[0]]][0][9:0];
  slp_wait_calibration();

  // A capture now and a job on it, both running at the request
  reg_write(SLP_SNAP_CTRL, 32'h1);
  slp_push_job(1, g2_init, 1'b0);
  core_cycles(2000);
  reg_read(SLP_ACQ_STATUS, value);
  check(value[4] && value[5], $sformatf("ACQ_STATUS 0x%08h busy and capturing at the request", value));
  reg_write(SLP_SLEEP_TICKS, trk_settings["sleep_ticks"]);
  reg_write(SLP_SLEEP_REQ, 32'h1);
  apb_write(SLP_JOB_PUSH, 32'h1, refused);
  check(refused, "JOB_PUSH refused while the acquisition stops");
  slp_wait_wake(1);
  trk_ring_poll();
  check_eq(slp_acq_status(1), 2, "status of the job running at the request (aborted)");
  reg_read(SLP_PWR_STATUS, value);
  check_eq({value[4], value[1]}, 2'b00, "ACQ and SNAP acknowledges low after the sleep");

  // A fresh search after wake finds the strongest satellite
  slp_push_job(2, g2_init, 1'b1);
  started = cycle;
  while (slp_acq_status(2) < 0 && cycle - started < 64'd6_000_000) begin
    trk_ring_poll();
    core_cycles(TRK_ACQ_POLL);
  end
  check_eq(slp_acq_status(2), 0, "status of the search after wake (detected)");
  slp_service(trk_settings["end_slot"]);
  slp_finish();
endtask

// ---------------------------------------------------------------------------
// Front-end gap, epochs and pulses, wake during entry
// ---------------------------------------------------------------------------
// The front end delivers invalid samples for a while after its clock
// restarts. The sky runs on under the gap.
task automatic test_top_sleep_gap();
  logic [31:0] gaps_before;
  logic [31:0] gaps_after;
  slp_prepare("top_sleep_gap");
  slp_start(1'b1);
  slp_wait_calibration();
  trk_service(trk_settings["sleep_start"]);
  reg_read(SLP_FE_GAPS, gaps_before);
  fork
    slp_request(trk_settings["sleep_ticks"]);
    begin
      wait (core_clk_running === 1'b0);
      wait (fe_enable === 1'b1);
      @(posedge fe_clk);
      @(negedge fe_clk);
      fe_player.gap_advances = 1'b1;
      fe_player.insert_gap(trk_settings["gap_edges"]);
      $fdisplay(slp_log, "gap %0d %0d", fe_player.position, trk_settings["gap_edges"]);
    end
  join
  reg_read(SLP_FE_GAPS, gaps_after);
  check(gaps_after - gaps_before >= trk_settings["gap_edges"],
        $sformatf("FE_GAPS grew by %0d over a gap of %0d entries", gaps_after - gaps_before,
                  trk_settings["gap_edges"]));
  slp_service(trk_settings["end_slot"]);
  slp_finish();
endtask

// A timemark while the clock runs again and before receiver time is set is
// lost, counted in TMARK_LOST and flagged in the SKIPPED record.
task automatic test_top_sleep_events();
  logic [31:0] value;
  logic [31:0] lost_before;
  slp_prepare("top_sleep_events");
  slp_start(1'b1);
  slp_wait_calibration();
  trk_service(trk_settings["sleep_start"]);
  reg_read(SLP_TMARK_LOST, lost_before);
  fork
    slp_request(trk_settings["sleep_ticks"]);
    begin
      wait (core_clk_running === 1'b0);
      wait (core_clk_running === 1'b1);
      core_cycles(20);
      #1 timemark = 1'b1;
      core_cycles(8);
      #1 timemark = 1'b0;
      $fdisplay(slp_log, "tmark_lost 0 1");
    end
  join
  reg_read(SLP_SKIP_COUNT, value);
  check(value[15:0] != 0 && value[31:16] != 0, $sformatf("SKIP_COUNT 0x%08h counts epochs and pulses", value));
  reg_read(SLP_TMARK_LOST, value);
  check_eq(value - lost_before, 1, "TMARK_LOST after a timemark before the set");
  slp_service(trk_settings["end_slot"]);
  slp_finish();
endtask

// The SoC raises aon_wake_req while entry is under way and holds it until
// the core clock runs again.
task automatic test_top_sleep_wake_entry();
  logic [31:0] elapsed;
  slp_prepare("top_sleep_wake_entry");
  slp_start(1'b1);
  slp_wait_calibration();
  trk_service(trk_settings["sleep_start"]);
  fork
    slp_request(trk_settings["sleep_ticks"]);
    begin
      wait (dut.pwr_trk_sleep.hold === 1'b1);
      @(posedge aon_clk);
      aon_wake_req = 1'b1;
      wait (core_clk_running === 1'b0);
      wait (core_clk_running === 1'b1);
      repeat (2) @(posedge aon_clk);
      aon_wake_req = 1'b0;
    end
  join
  reg_read(SLP_SLEEP_ELAPSE, elapsed);
  check(elapsed < trk_settings["sleep_ticks"] && elapsed <= 16, $sformatf("SLEEP_ELAPSED %0d ticks", elapsed));
  slp_service(trk_settings["end_slot"]);
  slp_finish();
endtask

// ---------------------------------------------------------------------------
// Core reset while the core clock is stopped
// ---------------------------------------------------------------------------
task automatic test_top_sleep_reset();
  logic [31:0]     value;
  bit              error;
  int unsigned     ticks;
  slp_prepare("top_sleep_reset");
  slp_start(1'b1);
  slp_wait_calibration();
  trk_service(trk_settings["sleep_start"]);
  reg_write(SLP_SLEEP_TICKS, trk_settings["sleep_ticks"]);
  reg_write(SLP_SLEEP_REQ, 32'h1);
  wait (core_clk_running === 1'b0);
  check(core_clk_req === 1'b0, "core_clk_req low while the clock is stopped");
  repeat (2) @(posedge aon_clk);
  #1 core_rst_n = 1'b0;
  ticks = 0;
  while (core_clk_req !== 1'b1 && ticks < 16) begin
    @(posedge aon_clk);
    #1 ticks++;
  end
  check(ticks <= SLP_CLOCK_TICKS, $sformatf("core_clk_req rose %0d ticks after the core reset", ticks));
  repeat (SLP_RESET_TICKS) @(posedge aon_clk);
  check(core_clk_running === 1'b1, "core clock running during the reset");
  #1 core_rst_n = 1'b1;

  // First access in the first cycle after the synchronized reset ends
  wait_core_ready();
  apb_read(SLP_SLEEP_STATUS, value, error);
  check(!error && value[3:0] == SLP_STATE_AWAKE && value[8],
        $sformatf("SLEEP_STATUS 0x%08h read at once after the reset: AWAKE, TIME_UNKNOWN", value));
  reg_read(SLP_RXTIME_LO, value);
  check(value < 16368, $sformatf("receiver time %0d restarted after the reset", value));
  reg_read(SLP_SLEEP_COUNT, value);
  check_eq(value, 0, "SLEEP_COUNT after the reset");
  reg_write(SLP_SLEEP_STATUS, 32'h100);
  reg_read(SLP_SLEEP_STATUS, value);
  check_eq(value[8], 0, "TIME_UNKNOWN cleared by writing 1");

  // A sleep after the reset completes
  $fclose(slp_log);
  slp_log = 0;
  $fclose(trk_commit_log);
  reg_write(SLP_SLEEP_TICKS, 32'd40);
  reg_write(SLP_SLEEP_REQ, 32'h1);
  begin
    longint unsigned started;
    started = cycle;
    do begin
      slp_await_clock();
      core_cycles(TRK_POLL_CYCLES);
      slp_await_clock();
      reg_read(SLP_SLEEP_COUNT, value);
    end while (value == 0 && cycle - started < 64'd2_000_000);
  end
  check_eq(value, 1, "SLEEP_COUNT after a sleep that follows the reset");
endtask

// ---------------------------------------------------------------------------
// Engine clock-enable fraction over a duty cycle
// ---------------------------------------------------------------------------
task automatic test_top_sleep_enable8();
  logic [31:0] cycles;
  logic [31:0] on[NUM_ENGINES];
  logic [31:0] value;
  real         fraction[NUM_ENGINES];
  slp_prepare("top_sleep_enable8");
  slp_start(1'b1);
  slp_wait_calibration();
  trk_service(trk_settings["sleep_start"]);
  reg_write(SLP_SLEEP_TICKS, trk_settings["sleep_ticks"]);
  reg_write(SLP_WAKE_MS, trk_settings["wake_ms"]);
  reg_write(SLP_SLEEP_CTRL, 32'h1);
  slp_wait_wake(1);

  // From one wake to the next
  reg_write(SLP_COUNT_CLEAR, 32'h1);
  slp_wait_wake(slp_wakes_seen + 1);
  reg_read(SLP_CYCLE_COUNT, cycles);
  for (int e = 0; e < NUM_ENGINES; e++) reg_read(SLP_ENG0_ON + 12'(4 * e), on[e]);
  for (int e = 0; e < NUM_ENGINES; e++) begin
    fraction[e] = 100.0 * on[e] / cycles;
    check(fraction[e] <= SLP_ENABLE_TARGET, $sformatf("engine %0d enabled %.1f %% of cycles over a duty cycle", e,
                                                      fraction[e]));
  end
  $display("figure: top_sleep_enable8 ENG0_ON %.1f %% and ENG1_ON %.1f %% of CYCLE_COUNT (%0d cycles) over one duty cycle",
           fraction[0], fraction[1], cycles);
  reg_read(SLP_PWR_STATUS, value);
  check_eq(value[4:3], 2'b00, "SNAP power request and acknowledge low");
  reg_write(SLP_SLEEP_CTRL, 32'h0);
  slp_service(trk_settings["end_slot"]);
  slp_finish();
endtask

task automatic run_sleep_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "top_sleep_proof":      test_top_sleep_duty(name);
    "top_sleep_duty":       test_top_sleep_duty(name);
    "top_sleep_axi":        test_top_sleep_axi();
    "top_sleep_acq":        test_top_sleep_acq();
    "top_sleep_gap":        test_top_sleep_gap();
    "top_sleep_events":     test_top_sleep_events();
    "top_sleep_wake_entry": test_top_sleep_wake_entry();
    "top_sleep_reset":      test_top_sleep_reset();
    "top_sleep_enable8":    test_top_sleep_enable8();
    "top_sleep_note_resume": test_top_sleep_note_resume();
    default: known = 1'b0;
  endcase
endtask

// ---------------------------------------------------------------------------
// Stopped ring enabled in NOTE
// ---------------------------------------------------------------------------
// A stopped ring keeps its FIFO through DRAIN. A write of CTRL.EN = 1 in
// NOTE must not start a burst before the wake, and the kept records follow
// the last record before the stop without a gap in SEQ.
localparam int unsigned SLP_STATE_NOTE = 5;

task automatic test_top_sleep_note_resume();
  logic [31:0]     value;
  longint unsigned started;
  int unsigned     kept;
  int unsigned     before_stop;
  int unsigned     aw_in_sleep;
  int unsigned     seq_gaps;
  bit              watching;
  slp_prepare("top_sleep_note_resume");
  slp_start(1'b1);
  slp_wait_calibration();
  trk_service(trk_settings["sleep_start"]);

  // Records pile up in the FIFO behind a stalled AW, then EN = 0
  axi_mem.stall_cycles = 250_000;
  core_cycles(200_000);
  reg_write(RING_MEAS + HOST_RING_CTRL, 32'h0);
  while (axi_mem.stall_cycles != 0) @(posedge core_clk);
  started = cycle;
  do reg_read(RING_MEAS + HOST_RING_STATUS, value);
  while (value[0] && cycle - started < 2000);
  check_eq(value[0], 0, "MRING_STATUS.RUN after EN = 0");
  trk_ring_poll();
  before_stop = trk_records.size();
  kept = dut.u_host.u_mring.wr_ptr_q - dut.u_host.u_mring.free_ptr_q;
  check(kept != 0, $sformatf("%0d records kept in the FIFO of the stopped ring", kept));

  // Sleep, and EN = 1 in NOTE
  reg_write(SLP_SLEEP_TICKS, trk_settings["sleep_ticks"]);
  reg_write(SLP_SLEEP_REQ, 32'h1);
  started = cycle;
  do reg_read(SLP_SLEEP_STATUS, value);
  while (value[3:0] != SLP_STATE_NOTE && cycle - started < 2_000_000);
  check_eq(value[3:0], SLP_STATE_NOTE, "SLEEP_STATUS.STATE before the EN write");
  aw_in_sleep = 0;
  watching    = 1'b1;
  fork
    begin
      reg_write(RING_MEAS + HOST_RING_CTRL, 32'h1);
      slp_wait_wake(1);
    end
    begin
      while (watching) begin
        @(posedge core_clk);
        if (awvalid) aw_in_sleep++;
        if (!dut.pwr_host_drain) watching = 1'b0;
      end
    end
  join
  check_eq(aw_in_sleep, 0, "AW cycles from the EN write in NOTE until the drain falls");

  // Kept records after the wake
  started = cycle;
  while (trk_records.size() < before_stop + kept && cycle - started < 400_000) begin
    trk_ring_poll();
    core_cycles(TRK_POLL_CYCLES);
  end
  check(trk_records.size() >= before_stop + kept,
        $sformatf("%0d records after the wake, %0d kept", trk_records.size() - before_stop, kept));
  seq_gaps = 0;
  for (int i = 1; i < trk_records.size(); i++) begin
    if (trk_records[i][0][31:24] != 8'(trk_records[i-1][0][31:24] + 1)) begin
      seq_gaps++;
      if (seq_gaps <= 3) $display("ERROR record %0d has SEQ %0d after %0d", i, trk_records[i][0][31:24],
                                  trk_records[i-1][0][31:24]);
    end
  end
  check_eq(seq_gaps, 0, "SEQ gaps in the measurement ring");
  reg_read(RING_MEAS + HOST_RING_STATUS, value);
  check_eq(value[1], 0, "measurement ring ERROR");
  check_eq(slp_clock_stop_errors, 0, "clock stops with AXI traffic outstanding");
  check_eq(acq_pwr.protocol_errors + snap_pwr.protocol_errors, 0, "power handshake errors");
  $fclose(trk_commit_log);
  $fclose(slp_log);
  slp_log = 0;
endtask
