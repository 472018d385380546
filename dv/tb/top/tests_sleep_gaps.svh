// =============================================================================
// tests_sleep_gaps.svh : top-level tests, commits, resets and timemarks in sleep
// =============================================================================

// ---------------------------------------------------------------------------
// Registers and fields
// ---------------------------------------------------------------------------
localparam logic [11:0] SLC_TMARK_LO      = 12'h0A0;
localparam logic [11:0] SLC_TMARK_HI      = 12'h0A4;

localparam int unsigned SLC_KIND_DISABLE  = 2;
localparam int unsigned SLC_STATE_TRK     = 2;
localparam int unsigned SLC_STATE_NOTE    = 5;
localparam int unsigned SLC_STATE_ASLEEP  = 6;
localparam int unsigned SLC_STATE_PROP    = 8;
localparam int unsigned SLC_TIME_UNKNOWN  = 8;
localparam int unsigned SLC_IRQ_TIMEMARK  = 9;
localparam int unsigned SLC_IDLE_CHANNEL  = 20;
localparam int unsigned SLC_MARKS         = 5;
localparam int unsigned SLC_MARK_CYCLES   = 5;
localparam int unsigned SLC_MARK_DELAY    = 140;
localparam int unsigned SLC_AWAKE_MS      = 3;
localparam longint      SLC_CODE_UNITS    = 64'd1023 << 32;

// ---------------------------------------------------------------------------
// Probes
// ---------------------------------------------------------------------------
// Receiver time in the cycle after each set strobe, from which the power
// unit takes R when t1 is not later, and the sky file position there.
bit              slc_set_before = 1'b0;
longint unsigned slc_slot_cycle = 0;
longint unsigned slc_note_time = 0;

always @(posedge core_clk) begin
  if (core_rst_n === 1'b1 && slp_log != 0) begin
    if (slc_set_before) begin
      $fdisplay(slp_log, "setnext %0d %0d %0d", cycle, longint'(dut.tbase_rxtime), fe_player.position);
    end
    slc_set_before <= dut.pwr_tbase_sleep.set;
    if (dut.pwr_tbase_sleep.note) slc_note_time <= longint'(dut.tbase_rxtime);
  end
  if (dut.tbase_slot) slc_slot_cycle <= cycle;
end

// ---------------------------------------------------------------------------
// Commits held through a sleep
// ---------------------------------------------------------------------------
typedef struct {
  int              channel;
  int unsigned     kind;
  trk_program_t    regs;
  longint unsigned written;
} slc_commit_t;

// A program of the channel's satellite for block, extrapolated from the one
// computed for its intended block at the rates of that program
function automatic trk_program_t slc_program_at(input int channel, input longint unsigned block);
  trk_program_t    regs;
  longint unsigned origin;
  longint          samples;
  longint          code;
  longint          carrier;
  origin  = trk_intended[channel];
  regs    = trk_programs[channel][origin];
  samples = 64 * (longint'(block) - longint'(origin));
  code    = (longint'(regs[1]) << 32) + longint'(regs[2]) + samples * longint'(regs[3]);
  code    = code % SLC_CODE_UNITS;
  if (code < 0) code += SLC_CODE_UNITS;
  carrier = longint'(regs[4]) + samples * longint'($signed(regs[5]));
  regs[1] = 32'(code >>> 32);
  regs[2] = code[31:0];
  regs[4] = carrier[31:0];
  return regs;
endfunction

task automatic slc_commit_write(input slc_commit_t commit_in, output slc_commit_t commit_out);
  logic [31:0] status;
  commit_out = commit_in;
  if (commit_in.kind == TRK_KIND_FULL) begin
    for (int r = 0; r < 8; r++) reg_write(TRK_CH_PRN + 12'(4 * r), commit_in.regs[r]);
  end else if (commit_in.kind == TRK_KIND_RATE) begin
    reg_write(TRK_CH_CODE_RATE, commit_in.regs[3]);
    reg_write(TRK_CH_CARR_FREQ, commit_in.regs[5]);
  end
  commit_out.written = trk_time();
  reg_write(TRK_CH_COMMIT, {22'h0, 2'(commit_in.kind), 3'h0, 5'(commit_in.channel)});
  reg_read(TRK_CH_STATUS, status);
  check(status[0] && status[12:8] == commit_in.channel,
        $sformatf("CH_STATUS 0x%08h pending for channel %0d after the commit", status, commit_in.channel));
endtask

task automatic slc_check_state(input int unsigned low, input int unsigned high, input string what);
  logic [31:0] value;
  reg_read(SLP_SLEEP_STATUS, value);
  check(value[3:0] >= low && value[3:0] <= high,
        $sformatf("%s: SLEEP_STATUS.STATE %0d, expected %0d to %0d", what, value[3:0], low, high));
endtask

// Pending through the sleep, taken at block R, and logged for the model
task automatic slc_commit_finish(input slc_commit_t commit);
  logic [31:0]     status;
  logic [31:0]     block;
  longint unsigned started;
  slp_await_clock();
  reg_read(TRK_CH_STATUS, status);
  if (dut.trk_pwr_sleep.held === 1'b1) begin
    check(status[0], $sformatf("channel %0d: commit no longer pending before block R", commit.channel));
  end
  started = cycle;
  do begin
    core_cycles(50);
    slp_await_clock();
    reg_read(TRK_CH_STATUS, status);
  end while (status[0] && cycle - started < 64'd2_000_000);
  check(!status[0], $sformatf("channel %0d: commit still pending after the sleep", commit.channel));
  reg_read(TRK_CH_COMMIT_BLOCK, block);
  check_eq(block, slp_resume_block[31:0], $sformatf("channel %0d: CH_COMMIT_BLOCK against R", commit.channel));
  $fdisplay(trk_commit_log, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", block, commit.channel, commit.kind,
            commit.regs[0], commit.regs[1], commit.regs[2], commit.regs[3], commit.regs[4], commit.regs[5],
            commit.regs[6], commit.regs[7], commit.written);
endtask

// The commit of one sleep: FULL of an enabled channel, RATE, DISABLE of an
// enabled channel, then FULL of the channel disabled before
function automatic slc_commit_t slc_commit_of(input int step, input longint unsigned block);
  slc_commit_t commit;
  int          channels[$];
  channels = trk_channel_order;
  commit.written = 0;
  foreach (commit.regs[r]) commit.regs[r] = '0;
  case (step)
    0: begin
      commit.channel = channels[0];
      commit.kind    = TRK_KIND_FULL;
      commit.regs    = slc_program_at(channels[0], block);
    end
    1: begin
      commit.channel = channels[1];
      commit.kind    = TRK_KIND_RATE;
      commit.regs    = trk_programs[channels[1]][trk_intended[channels[1]]];
      commit.regs[5] = commit.regs[5] + fw_word(6.0);
      commit.regs[3] = commit.regs[3] + 32'd4096;
    end
    2: begin
      commit.channel = channels[2];
      commit.kind    = SLC_KIND_DISABLE;
    end
    default: begin
      commit.channel = channels[2];
      commit.kind    = TRK_KIND_FULL;
      commit.regs    = slc_program_at(channels[2], block);
    end
  endcase
  return commit;
endfunction

// Resume block estimated before t1 is known, for a FULL written in entry
function automatic longint unsigned slc_resume_guess(input longint unsigned ticks);
  return (trk_time() + ticks * 500 + 4 * 500) / TRK_BLOCK_SLOTS + RESUME_BLOCKS;
endfunction

task automatic slc_check_enabled(input slc_commit_t commit);
  logic [31:0] enabled;
  reg_read(TRK_CH_ENABLED, enabled);
  check(enabled[commit.channel] == (commit.kind != SLC_KIND_DISABLE),
        $sformatf("CH_ENABLED 0x%06h after kind %0d to channel %0d", enabled, commit.kind, commit.channel));
endtask

// Four sleeps, each with one commit written in entry (after the stop block
// is fixed) or asleep (after the note, or after the set with R known).
task automatic test_top_sleep_commits(input string name, input bit in_entry);
  longint unsigned ticks;
  slp_prepare(name);
  slp_start(1'b1);
  slp_wait_calibration();
  trk_service(trk_settings["sleep_start"]);
  ticks = trk_settings["sleep_ticks"];
  for (int step = 0; step < 4; step++) begin
    slc_commit_t commit;
    slc_commit_t written;
    bit          after_set;
    after_set = !in_entry && (step == 0 || step == 3);
    reg_write(SLP_SLEEP_TICKS, ticks[31:0]);
    reg_write(SLP_SLEEP_REQ, 32'h1);

    if (in_entry) begin
      wait (dut.trk_pwr_sleep.held === 1'b1);
      slc_check_state(SLC_STATE_TRK, SLC_STATE_NOTE, $sformatf("commit %0d before", step));

      // A DISABLE of a disabled channel completes at once, also in entry
      if (step == 3) begin
        logic [31:0] status;
        logic [31:0] enabled;
        reg_read(TRK_CH_ENABLED, enabled);
        reg_write(TRK_CH_COMMIT, {22'h0, 2'(SLC_KIND_DISABLE), 3'h0, 5'(SLC_IDLE_CHANNEL)});
        reg_read(TRK_CH_STATUS, status);
        check(!status[0], "DISABLE of a disabled channel pending in entry");
        reg_read(TRK_CH_ENABLED, status);
        check_eq(status, enabled, "CH_ENABLED after a DISABLE of a disabled channel");
      end
      commit = slc_commit_of(step, slc_resume_guess(ticks));
      slc_commit_write(commit, written);
      slc_check_state(SLC_STATE_TRK, SLC_STATE_NOTE, $sformatf("commit %0d after", step));
    end else if (after_set) begin
      logic [31:0] t1_low;
      logic [31:0] t1_high;
      wait (core_clk_running === 1'b0);
      wait (core_clk_running === 1'b1);
      wait (dut.pwr_tbase_sleep.set === 1'b1);
      @(posedge core_clk);
      reg_read(SLP_WAKE_T1_LO, t1_low);
      reg_read(SLP_WAKE_T1_HI, t1_high);
      commit = slc_commit_of(step, {t1_high[15:0], t1_low} / TRK_BLOCK_SLOTS + RESUME_BLOCKS);
      slc_commit_write(commit, written);
      slc_check_state(SLC_STATE_PROP, SLC_STATE_PROP, $sformatf("commit %0d after the set", step));
    end else begin
      wait (dut.pwr_tbase_sleep.note === 1'b1);
      @(posedge core_clk);
      commit = slc_commit_of(step, 0);
      slc_commit_write(commit, written);
      slc_check_state(SLC_STATE_ASLEEP, SLC_STATE_ASLEEP, $sformatf("commit %0d after the note", step));
    end

    // Still pending once the clock runs again, before block R
    if (!after_set) begin
      logic [31:0] status;
      wait (core_clk_running === 1'b0);
      wait (core_clk_running === 1'b1);
      reg_read(TRK_CH_STATUS, status);
      check(status[0], $sformatf("commit %0d not pending when the clock runs again", step));
      slc_check_state(SLC_STATE_ASLEEP, SLC_STATE_PROP, $sformatf("commit %0d at wake", step));
    end
    slc_commit_finish(written);
    slc_check_enabled(written);
    slp_wait_wake(slp_wakes_seen + 1);
    slp_service(trk_time() + SLC_AWAKE_MS * 16368);
  end
  slp_service(trk_settings["end_slot"]);
  slc_finish();
endtask

// ---------------------------------------------------------------------------
// AON reset while the core clock is stopped
// ---------------------------------------------------------------------------
task automatic test_top_sleep_aon_reset();
  logic [31:0] value;
  logic [31:0] t1_low;
  logic [31:0] t1_high;
  slp_prepare("top_sleep_aon_reset");
  slp_start(1'b1);
  slp_wait_calibration();
  trk_service(trk_settings["sleep_start"]);
  reg_write(SLP_SLEEP_TICKS, trk_settings["sleep_ticks"]);
  reg_write(SLP_SLEEP_REQ, 32'h1);
  wait (core_clk_running === 1'b0);
  repeat (4) @(posedge aon_clk);
  #1000 aon_rst_n = 1'b0;
  #(AON_HALF_PS);
  check(core_clk_req === 1'b1, "core_clk_req high within half a tick of the AON reset");
  repeat (2) @(posedge aon_clk);
  #1000 aon_rst_n = 1'b1;
  slp_wait_wake(1);

  reg_read(SLP_SLEEP_STATUS, value);
  check(value[SLC_TIME_UNKNOWN], $sformatf("SLEEP_STATUS 0x%08h: TIME_UNKNOWN after the AON reset", value));
  reg_read(SLP_SLEEP_ELAPSE, value);
  check_eq(value, 0, "SLEEP_ELAPSED after the AON reset");
  reg_read(SLP_WAKE_T1_LO, t1_low);
  reg_read(SLP_WAKE_T1_HI, t1_high);
  check_eq({t1_high[15:0], t1_low}, slc_note_time, "WAKE_T1 against t0 after the AON reset");
  reg_write(SLP_SLEEP_STATUS, 32'h1 << SLC_TIME_UNKNOWN);

  // Tracking goes on, and a later sleep counts its ticks again
  slp_service(trk_time() + trk_settings["wake_ms"] * 16368);
  slp_request(trk_settings["sleep_ticks"]);
  reg_read(SLP_SLEEP_STATUS, value);
  check(!value[SLC_TIME_UNKNOWN], $sformatf("SLEEP_STATUS 0x%08h: TIME_UNKNOWN after a normal sleep", value));
  reg_read(SLP_SLEEP_ELAPSE, value);
  check(value > trk_settings["sleep_ticks"], $sformatf("SLEEP_ELAPSED %0d after a normal sleep", value));
  slp_service(trk_settings["end_slot"]);
  slc_finish();
endtask

// ---------------------------------------------------------------------------
// Timemarks behind four waiting EVENT records
// ---------------------------------------------------------------------------
typedef struct {
  longint unsigned time_value[$];
  int unsigned     phase[$];
} slc_mark_t;

// One pulse at one time unit after a clock edge, with the receiver time and
// phase of the cycles that start one to three periods after the edge
task automatic slc_pulse_mark(output slc_mark_t mark);
  #1 timemark = 1'b1;
  for (int step = 0; step < SLC_MARK_CYCLES; step++) begin
    @(posedge core_clk);
    #1;
    if (step >= 1 && step <= 3) begin
      mark.time_value.push_back(longint'(dut.tbase_rxtime));
      mark.phase.push_back(dut.tbase_slot ? 0 : int'(cycle - slc_slot_cycle));
    end
  end
  timemark = 1'b0;
  core_cycles(SLC_MARK_CYCLES);
endtask

function automatic bit slc_mark_matches(input slc_mark_t mark, input longint unsigned time_value,
                                        input int unsigned phase);
  foreach (mark.time_value[i]) begin
    if (mark.time_value[i] == time_value && mark.phase[i] == phase) return 1'b1;
  end
  return 1'b0;
endfunction

task automatic test_top_sleep_tmark();
  slc_mark_t       marks[SLC_MARKS];
  slc_mark_t       asleep;
  logic [31:0]     lost_before;
  logic [31:0]     value;
  logic [31:0]     low;
  logic [31:0]     high;
  longint unsigned set_cycle;
  int              first_record;
  bit              blocked;
  slp_prepare("top_sleep_tmark");
  slp_start(1'b1);
  slp_wait_calibration();
  trk_service(trk_settings["sleep_start"]);
  trk_ring_poll();
  first_record = trk_records.size();
  reg_read(SLP_TMARK_LOST, lost_before);
  reg_write(SLP_SLEEP_TICKS, trk_settings["sleep_ticks"]);
  reg_write(SLP_SLEEP_REQ, 32'h1);

  // Lost while receiver time is unknown, and flagged in the SKIPPED record
  wait (dut.pwr_tbase_sleep.note === 1'b1);
  core_cycles(20);
  slc_pulse_mark(asleep);
  check(core_clk_running === 1'b1, "clock still running after the timemark that follows the note");
  $fdisplay(slp_log, "tmark_lost 0 1");

  // Five timemarks after t1, while records are blocked and the SKIPPED
  // record is at the port: four wait and the fifth is lost
  wait (core_clk_running === 1'b0);
  wait (core_clk_running === 1'b1);
  wait (dut.pwr_tbase_sleep.set === 1'b1);
  set_cycle = cycle;
  while (cycle < set_cycle + SLC_MARK_DELAY) @(posedge core_clk);
  for (int m = 0; m < SLC_MARKS; m++) slc_pulse_mark(marks[m]);
  blocked = dut.pwr_host_drain === 1'b1;
  check(blocked, "records still blocked after the fifth timemark");
  slp_wait_wake(1);

  reg_read(SLP_TMARK_LOST, value);
  check_eq(value - lost_before, 2, "TMARK_LOST after one timemark in sleep and one behind four records");
  reg_read(SLC_TMARK_LO, low);
  reg_read(SLC_TMARK_HI, high);
  check(high[31], "TMARK_HI.VALID after the lost timemark");
  check(slc_mark_matches(marks[SLC_MARKS-1], {high[15:0], low}, high[18:16]),
        $sformatf("TMARK %0d phase %0d from the fifth timemark", {high[15:0], low}, high[18:16]));
  reg_read(SLP_IRQ_STATUS, value);
  check(value[SLC_IRQ_TIMEMARK], $sformatf("IRQ_STATUS 0x%08h: TIMEMARK cause", value));

  slp_service(trk_settings["end_slot"]);
  slc_finish();

  // EVENT records after the request: SKIPPED, then the four timemarks, the
  // first of them flagged with the one lost behind them
  begin
    record_words_t events[$];
    for (int i = first_record; i < trk_records.size(); i++) begin
      if (trk_records[i][0][7:0] == 8'h06) events.push_back(trk_records[i]);
    end
    check_eq(events.size(), SLC_MARKS, "EVENT records after the sleep request");
    if (events.size() == SLC_MARKS) begin
      check_eq(events[0][1][7:0], 3, "first EVENT record after the request is SKIPPED");
      for (int m = 0; m < SLC_MARKS - 1; m++) begin
        record_words_t words;
        words = events[m+1];
        check_eq(words[1], m == 0 ? 32'h0001_0101 : 32'h0000_0001,
                 $sformatf("timemark record %0d: code, LOST and LOST_COUNT", m));
        check(slc_mark_matches(marks[m], {words[3][15:0], words[2]}, words[3][18:16]),
              $sformatf("timemark record %0d: time %0d phase %0d within one to three cycles of its edge", m,
                        {words[3][15:0], words[2]}, words[3][18:16]));
      end
    end
  end
endtask

// ---------------------------------------------------------------------------
// End of a run
// ---------------------------------------------------------------------------
task automatic slc_finish();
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
  $fclose(slp_log);
  slp_log = 0;
  $display("sleep: %0d records, %0d wakes", trk_records.size(), slp_wakes_seen);
  begin
    int status;
    status = $system({"python3 dv/tb/top/sleep_gaps_case.py check --dir ", trk_dir});
    check(status == 0, $sformatf("comparison with the model failed with status %0d", status));
  end
endtask

task automatic run_sleep_gaps_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "top_sleep_commits_entry":  test_top_sleep_commits(name, 1'b1);
    "top_sleep_commits_asleep": test_top_sleep_commits(name, 1'b0);
    "top_sleep_aon_reset":      test_top_sleep_aon_reset();
    "top_sleep_tmark":          test_top_sleep_tmark();
    default: known = 1'b0;
  endcase
endtask
