// =============================================================================
// tests_sleep_aon.svh : top-level tests, AON resets through sleep and wake
// =============================================================================

// ---------------------------------------------------------------------------
// Registers, fields and settings
// ---------------------------------------------------------------------------
localparam logic [11:0] SLA_CTRL          = 12'h004;
localparam logic [11:0] SLA_FE_OVERFLOWS  = 12'h060;

localparam int unsigned     SLA_ACQ_KEEP      = 1;
localparam int unsigned     SLA_TIME_UNKNOWN  = 8;
localparam int unsigned     SLA_NOMINAL       = 9;
localparam int unsigned     SLA_CAL_K         = 6;
localparam int unsigned     SLA_TICKS         = 8;
localparam int unsigned     SLA_RING_SIZE     = 64;
localparam int unsigned     SLA_EVENT         = 8'h06;
localparam int unsigned     SLA_SKIPPED       = 3;
localparam longint unsigned SLA_TICK_PS       = 2 * longint'(AON_HALF_PS);
localparam longint unsigned SLA_SLOT_PS       = 10 * longint'(CORE_HALF_PS);
localparam longint unsigned SLA_PULSE_PS      = SLA_TICK_PS / 3;
localparam int unsigned     SLA_DRAIN_TICKS   = 6;
localparam int unsigned     SLA_TICK_LIMIT    = 400;
localparam int unsigned     SLA_ELAPSED_SPAN  = 12;
localparam int unsigned     SLA_AWAKE_CYCLES  = 10000;

// Where the reset falls, counted from the anchor in core cycles unless the
// anchor says otherwise
typedef enum int {
  SLA_AT_NONE,
  SLA_AT_AWAKE,
  SLA_AT_ACQ_STOP,
  SLA_AT_DRAIN,
  SLA_AT_DRAIN_HELD,
  SLA_AT_DRAIN_THROUGH,
  SLA_AT_NOTE,
  SLA_AT_NOTE_EARLY,
  SLA_AT_ACCEPT,
  SLA_AT_STOPPED,
  SLA_AT_RESTART,
  SLA_AT_WAKE_TIME,
  SLA_AT_SET,
  SLA_AT_START,
  SLA_AT_RESUME
} sla_anchor_t;

// Outcome that the specification allows: the elapsed ticks kept, lost
// (E = 0, t1 = t0, TIME_UNKNOWN), or either where the reset meets the arm
// handshake, which is not seen at the ports
typedef enum int {
  SLA_KEPT,
  SLA_LOST,
  SLA_EITHER
} sla_outcome_t;

typedef struct {
  string        name;
  sla_anchor_t  anchor;
  longint       offset;
  sla_outcome_t outcome;
} sla_point_t;

// ---------------------------------------------------------------------------
// Probes
// ---------------------------------------------------------------------------
bit              sla_active = 1'b0;
longint unsigned sla_edge_cycle = 0;
longint unsigned sla_note_lag = 0;
longint unsigned sla_notes = 0;
longint unsigned sla_note_cycle = 0;
longint unsigned sla_note_ticks = 0;
longint unsigned sla_t0 = 0;
longint unsigned sla_sets = 0;
longint unsigned sla_set_cycle = 0;
longint unsigned sla_set_ticks = 0;
longint unsigned sla_elapsed = 0;
bit              sla_set_before = 1'b0;
longint unsigned sla_after_set = 0;
longint unsigned sla_starts = 0;
longint unsigned sla_resume_block = 0;
longint unsigned sla_resumes = 0;
longint unsigned sla_jumps = 0;
longint unsigned sla_jump_cycle = 0;
longint unsigned sla_jump_value = 0;
longint unsigned sla_jump_ps = 0;
longint unsigned sla_slot_before = 0;
bit              sla_slot_seen = 1'b0;
longint unsigned sla_stops = 0;
longint unsigned sla_assert_cycle = 0;
longint unsigned sla_ticks = 0;
bit              sla_placed = 1'b0;

always @(posedge aon_clk) begin
  sla_edge_cycle = cycle;
  sla_ticks++;
end

always @(posedge core_clk) begin
  if (core_rst_n === 1'b1 && sla_active) begin
    longint unsigned now;
    now = longint'(dut.tbase_rxtime);
    if (dut.pwr_tbase_sleep.note === 1'b1) begin
      sla_notes++;
      sla_note_cycle = cycle;
      sla_note_lag   = cycle - sla_edge_cycle;
      sla_t0         = now;
      sla_note_ticks = sla_ticks;
    end
    if (sla_set_before) sla_after_set = now;
    sla_set_before = dut.pwr_tbase_sleep.set === 1'b1;
    if (sla_set_before) begin
      sla_sets++;
      sla_set_cycle = cycle;
      sla_set_ticks = sla_ticks;
      sla_elapsed   = longint'(dut.pwr_tbase_sleep.elapsed);
    end
    if (dut.pwr_trk_sleep.start === 1'b1) begin
      sla_starts++;
      sla_resume_block = longint'(dut.pwr_trk_sleep.resume_block);
    end
    if (dut.pwr_tbase_sleep.resume === 1'b1) sla_resumes++;
    if (dut.tbase_slot === 1'b1) begin
      if (sla_slot_seen && now != sla_slot_before + 1) begin
        sla_jumps++;
        sla_jump_cycle = cycle;
        sla_jump_value = now;
        sla_jump_ps    = $time;
      end
      sla_slot_before = now;
      sla_slot_seen   = 1'b1;
    end
  end
end

// The clock may stop in ASLEEP alone, where pwr_fe_disable is high and,
// with FE_EN set, fe_enable has fallen.
always @(negedge core_clk_running) begin
  if (sla_active) begin
    sla_stops++;
    check(dut.pwr_fe_disable === 1'b1 && fe_enable === 1'b0,
          $sformatf({"core clock stopped outside ASLEEP: pwr_fe_disable %b, fe_enable %b, pwr_acq_stop %b, ",
                     "pwr_host_drain %b, %0d cycles after the last note and %0d after the last set"},
                    dut.pwr_fe_disable, fe_enable, dut.pwr_acq_stop, dut.pwr_host_drain, cycle - sla_note_cycle,
                    cycle - sla_set_cycle));
  end
end

always @(posedge core_clk_running) begin
  if (sla_active) check(dut.pwr_fe_disable === 1'b1, "core clock restarted outside ASLEEP");
end

always @(negedge aon_clk) begin
  if (sla_active && aon_rst_n === 1'b0) check(core_clk_req === 1'b1, "core_clk_req high under the AON reset");
end

// ---------------------------------------------------------------------------
// Reset placement
// ---------------------------------------------------------------------------
task automatic sla_assert();
  #1 aon_rst_n = 1'b0;
  sla_assert_cycle = cycle;
  #1 check(core_clk_req === 1'b1, "core_clk_req raised at once by the AON reset");
endtask

task automatic sla_pulse(input longint unsigned width_ps);
  sla_assert();
  #(width_ps) aon_rst_n = 1'b1;
endtask

task automatic sla_wait_ticks(input int unsigned count);
  repeat (count) @(posedge aon_clk);
endtask

// Waits give up after SLA_TICK_LIMIT ticks, so that a clock that never
// runs again ends the test rather than the run.
typedef enum int {
  SLA_SETS,
  SLA_STARTS,
  SLA_RESUMES
} sla_strobe_t;

function automatic longint unsigned sla_count(input sla_strobe_t which);
  case (which)
    SLA_SETS:   return sla_sets;
    SLA_STARTS: return sla_starts;
    default:    return sla_resumes;
  endcase
endfunction

task automatic sla_wait_strobe(input sla_strobe_t which, input longint unsigned target, output bit seen);
  longint unsigned started;
  started = sla_ticks;
  while (sla_count(which) < target && sla_ticks - started < SLA_TICK_LIMIT) begin
    if (core_clk_running) @(posedge core_clk);
    else @(posedge aon_clk);
  end
  seen = sla_count(which) >= target;
endtask

typedef enum int {
  SLA_ACQ_STOP,
  SLA_HOST_DRAIN,
  SLA_FE_DISABLE,
  SLA_CLK_REQ
} sla_level_t;

function automatic logic sla_level(input sla_level_t which);
  case (which)
    SLA_ACQ_STOP:   return dut.pwr_acq_stop;
    SLA_HOST_DRAIN: return dut.pwr_host_drain;
    SLA_FE_DISABLE: return dut.pwr_fe_disable;
    default:        return core_clk_req;
  endcase
endfunction

task automatic sla_wait_level(input sla_level_t which, input logic value, output bit seen);
  longint unsigned started;
  started = sla_ticks;
  while (sla_level(which) !== value && sla_ticks - started < SLA_TICK_LIMIT) begin
    if (core_clk_running) @(posedge core_clk or negedge core_clk_req);
    else @(posedge aon_clk or negedge core_clk_req);
  end
  seen = sla_level(which) === value;
endtask

// DRAIN is held past the arm handshake by the ACQ power acknowledge, which
// the SoC model keeps high until released at a falling aon_clk edge. DRAIN
// then ends mid-tick, and the note follows the next rising edge by the lag
// measured at the notes before.
task automatic sla_release_drain();
  @(negedge aon_clk);
  acq_pwr.hold = 1'b0;
endtask

task automatic sla_place(input sla_point_t point, input longint unsigned notes, input longint unsigned sets,
                         input longint unsigned starts, input longint unsigned resumes);
  bit seen;
  seen = 1'b1;
  case (point.anchor)
    SLA_AT_ACQ_STOP: begin
      sla_wait_level(SLA_ACQ_STOP, 1'b1, seen);
      repeat (point.offset) @(posedge core_clk);
      sla_pulse(SLA_PULSE_PS);
    end
    SLA_AT_DRAIN: begin
      sla_wait_level(SLA_HOST_DRAIN, 1'b1, seen);
      repeat (point.offset) @(posedge core_clk);
      sla_pulse(SLA_PULSE_PS);
    end
    SLA_AT_DRAIN_HELD: begin
      sla_wait_level(SLA_HOST_DRAIN, 1'b1, seen);
      sla_wait_ticks(SLA_DRAIN_TICKS);
      sla_pulse(SLA_PULSE_PS);
      sla_wait_ticks(3);
      sla_release_drain();
    end
    SLA_AT_DRAIN_THROUGH: begin
      sla_wait_level(SLA_HOST_DRAIN, 1'b1, seen);
      sla_wait_ticks(SLA_DRAIN_TICKS);
      sla_assert();
      sla_wait_ticks(1);
      sla_release_drain();
      sla_wait_ticks(1);
      #1 aon_rst_n = 1'b1;
    end
    SLA_AT_NOTE: begin
      do begin
        @(posedge core_clk);
        #1;
      end while (dut.pwr_tbase_sleep.note !== 1'b1 && sla_notes <= notes);
      repeat (point.offset) @(posedge core_clk);
      sla_pulse(SLA_PULSE_PS);
    end
    SLA_AT_NOTE_EARLY: begin
      sla_wait_level(SLA_HOST_DRAIN, 1'b1, seen);
      sla_wait_ticks(SLA_DRAIN_TICKS);
      sla_release_drain();
      @(posedge aon_clk);
      repeat (longint'(sla_note_lag) + point.offset) @(posedge core_clk);
      sla_pulse(SLA_PULSE_PS);
    end
    SLA_AT_ACCEPT: begin
      sla_wait_level(SLA_CLK_REQ, 1'b0, seen);
      sla_pulse(SLA_PULSE_PS);
    end
    SLA_AT_STOPPED: begin
      sla_wait_level(SLA_FE_DISABLE, 1'b1, seen);
      if (seen) wait (core_clk_running === 1'b0);
      sla_wait_ticks(2);
      sla_pulse(SLA_PULSE_PS);
    end
    SLA_AT_RESTART: begin
      sla_wait_level(SLA_FE_DISABLE, 1'b1, seen);
      if (seen) wait (core_clk_running === 1'b0);
      wait (core_clk_running === 1'b1);
      repeat (point.offset) @(posedge core_clk);
      sla_pulse(SLA_PULSE_PS);
    end
    SLA_AT_WAKE_TIME: begin
      sla_wait_level(SLA_FE_DISABLE, 1'b1, seen);
      if (seen) sla_wait_level(SLA_FE_DISABLE, 1'b0, seen);
      #(SLA_TICK_PS / 2);
      sla_pulse(SLA_PULSE_PS);
    end
    SLA_AT_SET: begin
      sla_wait_strobe(SLA_SETS, sets + 1, seen);
      repeat (point.offset) @(posedge core_clk);
      sla_pulse(SLA_PULSE_PS);
    end
    SLA_AT_START: begin
      sla_wait_strobe(SLA_STARTS, starts + 1, seen);
      repeat (point.offset) @(posedge core_clk);
      sla_pulse(SLA_PULSE_PS);
    end
    SLA_AT_RESUME: begin
      sla_wait_strobe(SLA_RESUMES, resumes + 1, seen);
      if (point.offset < 0) #(SLA_TICK_PS);
      else repeat (point.offset) @(posedge core_clk);
      sla_pulse(SLA_PULSE_PS);
    end
    default: ;
  endcase
  check(seen, $sformatf("%s: anchor of the reset reached", point.name));
  acq_pwr.hold = 1'b0;
  sla_placed   = 1'b1;
endtask

// ---------------------------------------------------------------------------
// One sleep with one AON reset
// ---------------------------------------------------------------------------
task automatic sla_poll(input bit with_channels);
  slp_await_clock();
  trk_ring_poll();
  if (with_channels) slp_bits_poll();
endtask

function automatic longint unsigned sla_delta(input longint unsigned ticks, input longint unsigned cal,
                                              input int unsigned log2);
  return (((2 * ticks * cal) >> log2) + 5) / 10;
endfunction

task automatic sla_sleep(input sla_point_t point, input int unsigned ticks, input bit with_channels);
  logic [31:0]     value;
  logic [31:0]     count_before;
  logic [31:0]     overflows_before;
  logic [31:0]     status;
  logic [31:0]     elapsed;
  logic [31:0]     resume;
  logic [31:0]     t1_low;
  logic [31:0]     t1_high;
  logic [31:0]     cal;
  logic [31:0]     control;
  logic [31:0]     causes;
  logic [31:0]     overflows;
  longint unsigned notes;
  longint unsigned sets;
  longint unsigned starts;
  longint unsigned resumes;
  longint unsigned jumps;
  longint unsigned stops;
  longint unsigned started;
  longint unsigned t0;
  longint unsigned t1;
  longint unsigned t1_want;
  longint unsigned resume_want;
  longint unsigned slots;
  longint          advance;
  longint unsigned expected_ticks;
  bit              lost;
  string           name;
  record_words_t   skipped[$];

  name = point.name;
  reg_read(SLP_SLEEP_COUNT, count_before);
  reg_read(SLA_FE_OVERFLOWS, overflows_before);
  notes   = sla_notes;
  sets    = sla_sets;
  starts  = sla_starts;
  resumes = sla_resumes;
  jumps   = sla_jumps;
  stops   = sla_stops;

  // A reset while awake ends before the request, so the arm handshake of
  // this sleep clears its flag.
  if (point.anchor == SLA_AT_AWAKE) begin
    sla_pulse(SLA_PULSE_PS);
    sla_wait_ticks(4);
  end
  if (point.anchor inside {SLA_AT_DRAIN_HELD, SLA_AT_DRAIN_THROUGH, SLA_AT_NOTE_EARLY}) acq_pwr.hold = 1'b1;

  // Request, with the reset placed beside it
  reg_write(SLP_SLEEP_TICKS, ticks);
  sla_placed = 1'b0;
  fork
    sla_place(point, notes, sets, starts, resumes);
  join_none
  reg_write(SLP_SLEEP_REQ, 32'h1);

  // Back to AWAKE, then the placement ends
  started = sla_ticks;
  do begin
    sla_poll(with_channels);
    reg_read(SLP_SLEEP_STATUS, status);
  end while (status[3:0] != SLP_STATE_AWAKE && sla_ticks - started < SLA_TICK_LIMIT);
  check_eq(status[3:0], SLP_STATE_AWAKE, $sformatf("%s: SLEEP_STATUS.STATE after the wake", name));
  started = sla_ticks;
  while (!sla_placed && sla_ticks - started < SLA_TICK_LIMIT) @(posedge aon_clk);
  check(sla_placed, $sformatf("%s: reset placed", name));
  if (point.anchor inside {SLA_AT_NOTE, SLA_AT_NOTE_EARLY}) begin
    $display("figure: %s: AON reset asserted %0d core cycles from the note cycle", name,
             longint'(sla_assert_cycle) - longint'(sla_note_cycle));
  end

  // Registers of the sleep
  started = cycle;
  while (cycle - started < SLA_AWAKE_CYCLES) begin
    sla_poll(with_channels);
    core_cycles(100);
  end
  sla_poll(with_channels);
  reg_read(SLP_SLEEP_STATUS, status);
  reg_read(SLP_SLEEP_COUNT, value);
  reg_read(SLP_SLEEP_ELAPSE, elapsed);
  reg_read(SLP_SLEEP_RESUME, resume);
  reg_read(SLP_WAKE_T1_LO, t1_low);
  reg_read(SLP_WAKE_T1_HI, t1_high);
  reg_read(SLP_CAL_VALUE, cal);
  reg_read(SLP_PWR_CTRL, control);
  reg_read(SLP_IRQ_STATUS, causes);
  reg_read(SLA_FE_OVERFLOWS, overflows);
  t1 = {t1_high[15:0], t1_low};
  lost = status[SLA_TIME_UNKNOWN];
  t0   = sla_t0;
  if (with_channels) slp_note_wakes();

  // Outcome of the reset
  check_eq(value, count_before + 1, $sformatf("%s: SLEEP_COUNT", name));
  check(causes[SLP_WAKE_IRQ], $sformatf("%s: IRQ_STATUS 0x%08h, WAKE cause", name, causes));
  check_eq(overflows, overflows_before, $sformatf("%s: FE_OVERFLOWS", name));
  check_eq(status[SLA_NOMINAL], 0, $sformatf("%s: SLEEP_STATUS.NOMINAL", name));
  if (point.outcome != SLA_EITHER) begin
    check_eq(lost, point.outcome == SLA_LOST, $sformatf("%s: SLEEP_STATUS.TIME_UNKNOWN", name));
  end
  check_eq(sla_notes - notes, 1, $sformatf("%s: note strobes", name));
  check_eq(sla_sets - sets, 1, $sformatf("%s: set strobes", name));
  check_eq(sla_starts - starts, 1, $sformatf("%s: start strobes", name));
  check_eq(sla_resumes - resumes, 1, $sformatf("%s: resume strobes", name));
  if (lost) begin
    check(sla_stops - stops <= 1, $sformatf("%s: %0d clock stops", name, sla_stops - stops));
    check_eq(elapsed, 0, $sformatf("%s: SLEEP_ELAPSED after a lost sleep", name));
    check_eq(sla_elapsed, 0, $sformatf("%s: elapsed of the set strobe after a lost sleep", name));
    t1_want = t0;
  end else begin
    expected_ticks = sla_set_ticks - sla_note_ticks;
    check_eq(sla_stops - stops, 1, $sformatf("%s: clock stops", name));
    check_eq(elapsed, expected_ticks, $sformatf("%s: SLEEP_ELAPSED against the ticks from the note to the set", name));
    check(elapsed > ticks && elapsed <= ticks + SLA_ELAPSED_SPAN,
          $sformatf("%s: SLEEP_ELAPSED %0d for SLEEP_TICKS %0d", name, elapsed, ticks));
    t1_want = t0 + sla_delta(elapsed, cal, control[15:12] + control[18:16]);
    check_eq(sla_elapsed, t1_want - t0, $sformatf("%s: elapsed of the set strobe", name));
  end
  check_eq(t1, t1_want, $sformatf("%s: WAKE_T1 (t0 %0d)", name, t0));
  resume_want = (t1_want > sla_after_set ? t1_want : sla_after_set) / TRK_BLOCK_SLOTS + RESUME_BLOCKS;
  check_eq(resume, resume_want[31:0], $sformatf("%s: SLEEP_RESUME", name));
  check_eq(sla_resume_block, resume_want, $sformatf("%s: resume block of the start strobe", name));

  // Receiver time jumps once, to t1, then runs with the clock
  check_eq(sla_jumps - jumps, 1, $sformatf("%s: receiver time jumps", name));
  check(sla_jump_cycle >= sla_set_cycle + 2 && sla_jump_cycle <= sla_set_cycle + 2 + CORE_PER_SLOT,
        $sformatf("%s: jump %0d cycles after the set", name, sla_jump_cycle - sla_set_cycle));
  check_eq(sla_jump_value, t1_want, $sformatf("%s: receiver time after the jump", name));
  @(posedge core_clk);
  slots   = ($time - sla_jump_ps) / SLA_SLOT_PS;
  advance = longint'(dut.tbase_rxtime) - longint'(sla_jump_value);
  check(advance == slots || advance == slots + 1,
        $sformatf("%s: receiver time %0d slots after the jump, %0d slots of time", name, advance, slots));

  // The SKIPPED record of the wake carries t0 and t1
  foreach (trk_records[i]) begin
    if (trk_records[i][0][7:0] == SLA_EVENT && trk_records[i][1][7:0] == SLA_SKIPPED) skipped.push_back(trk_records[i]);
  end
  check_eq(skipped.size(), value, $sformatf("%s: SKIPPED records against SLEEP_COUNT", name));
  if (skipped.size() != 0) begin
    record_words_t words;
    words = skipped[$];
    check_eq({words[3][15:0], words[2]}, t1_want, $sformatf("%s: t1 of the SKIPPED record", name));
    check_eq({words[6][15:0], words[5]}, t0, $sformatf("%s: t0 of the SKIPPED record", name));
  end

  $display("figure: %s: %s, E %0d, t0 %0d, t1 %0d, R %0d, %0d clock stops", name, lost ? "lost" : "kept", elapsed,
           t0, t1, resume, sla_stops - stops);
  reg_write(SLP_IRQ_STATUS, 32'h1 << SLP_WAKE_IRQ);
  if (lost) reg_write(SLP_SLEEP_STATUS, 32'h1 << SLA_TIME_UNKNOWN);
endtask

// ---------------------------------------------------------------------------
// Placements
// ---------------------------------------------------------------------------
function automatic sla_point_t sla_point(input string name, input sla_anchor_t anchor, input longint offset,
                                        input sla_outcome_t outcome);
  sla_point_t point;
  point.name    = name;
  point.anchor  = anchor;
  point.offset  = offset;
  point.outcome = outcome;
  return point;
endfunction

// Every reset falls after the arm handshake of its sleep unless it is
// placed before the request, at the first cycle of ACQ_STOP or at DRAIN,
// which the handshake may still overlap.
function automatic void sla_sweep_points(ref sla_point_t points[$]);
  points.push_back(sla_point("awake", SLA_AT_AWAKE, 0, SLA_KEPT));
  points.push_back(sla_point("acq_stop", SLA_AT_ACQ_STOP, 0, SLA_KEPT));
  points.push_back(sla_point("acq_stop_tick", SLA_AT_ACQ_STOP, 2500, SLA_EITHER));
  points.push_back(sla_point("drain_first", SLA_AT_DRAIN, 0, SLA_EITHER));
  points.push_back(sla_point("drain_late", SLA_AT_DRAIN_HELD, 0, SLA_LOST));
  points.push_back(sla_point("drain_through", SLA_AT_DRAIN_THROUGH, 0, SLA_LOST));
  points.push_back(sla_point("note_minus_4", SLA_AT_NOTE_EARLY, -4, SLA_LOST));
  points.push_back(sla_point("note_minus_2", SLA_AT_NOTE_EARLY, -2, SLA_LOST));
  points.push_back(sla_point("note_minus_1", SLA_AT_NOTE_EARLY, -1, SLA_LOST));
  points.push_back(sla_point("note", SLA_AT_NOTE, 0, SLA_LOST));
  points.push_back(sla_point("note_plus_1", SLA_AT_NOTE, 1, SLA_LOST));
  points.push_back(sla_point("note_plus_3", SLA_AT_NOTE, 3, SLA_LOST));
  points.push_back(sla_point("asleep_running", SLA_AT_NOTE, 2500, SLA_LOST));
  points.push_back(sla_point("accept", SLA_AT_ACCEPT, 0, SLA_LOST));
  points.push_back(sla_point("asleep_stopped", SLA_AT_STOPPED, 0, SLA_LOST));
  points.push_back(sla_point("restart", SLA_AT_RESTART, 4, SLA_LOST));
  points.push_back(sla_point("wake_time", SLA_AT_WAKE_TIME, 0, SLA_LOST));
  points.push_back(sla_point("set", SLA_AT_SET, 1, SLA_KEPT));
  points.push_back(sla_point("propagate", SLA_AT_START, 1, SLA_KEPT));
  points.push_back(sla_point("resume", SLA_AT_RESUME, 1, SLA_KEPT));
  points.push_back(sla_point("resume_tick", SLA_AT_RESUME, -1, SLA_KEPT));
endfunction

function automatic void sla_track_points(ref sla_point_t points[$]);
  points.push_back(sla_point("drain_late", SLA_AT_DRAIN_HELD, 0, SLA_LOST));
  points.push_back(sla_point("note", SLA_AT_NOTE, 0, SLA_LOST));
  points.push_back(sla_point("asleep_running", SLA_AT_NOTE, 2500, SLA_LOST));
  points.push_back(sla_point("wake_time", SLA_AT_WAKE_TIME, 0, SLA_LOST));
  points.push_back(sla_point("propagate", SLA_AT_START, 1, SLA_KEPT));
  points.push_back(sla_point("resume", SLA_AT_RESUME, 1, SLA_KEPT));
endfunction

// The points named in +points, a comma-separated list, or all of them,
// then an ordinary sleep
task automatic sla_select(input sla_point_t all[$], output sla_point_t points[$]);
  string wanted;
  string names[$];
  int    from;
  if (!$value$plusargs("points=%s", wanted)) wanted = "";
  from = 0;
  for (int i = 0; i <= wanted.len(); i++) begin
    if (i == wanted.len() || wanted[i] == ",") begin
      if (i > from) names.push_back(wanted.substr(from, i - 1));
      from = i + 1;
    end
  end
  foreach (all[i]) begin
    bit named;
    named = names.size() == 0;
    foreach (names[n]) named |= all[i].name == names[n];
    if (named) points.push_back(all[i]);
  end
  check_eq(points.size(), names.size() == 0 ? all.size() : names.size(), $sformatf("points of +points=%s", wanted));
  points.push_back(sla_point("ordinary_after", SLA_AT_NONE, 0, SLA_KEPT));
endtask

// ---------------------------------------------------------------------------
// Sweep with no channel enabled
// ---------------------------------------------------------------------------
// fe_clk keeps running through every sleep, so a clock stop with the front
// end enabled fills the sample FIFO and counts in FE_OVERFLOWS.
task automatic test_top_sleep_aon_sweep(input string name);
  logic [31:0] value;
  logic [31:0] control;
  sla_point_t  all[$];
  sla_point_t  points[$];

  if (!$value$plusargs("work=%s", trk_dir)) trk_dir = {"build/tests/sleep/", name};
  void'($system({"mkdir -p ", trk_dir, " && rm -f ", trk_dir, "/*.log"}));
  slp_log = $fopen({trk_dir, "/sleep.log"}, "w");
  check(slp_log != 0, "sleep.log opened");
  tb_clock_may_stop = 1'b1;

  // Ring, front end, ACQ domain kept on, calibration
  ring_setup(RING_MEAS, TRK_RING_BASE, SLA_RING_SIZE);
  trk_ring_size = SLA_RING_SIZE;
  trk_rptr      = 0;
  reg_write(SLA_CTRL, 32'h1);
  reg_read(SLP_PWR_CTRL, control);
  control[SLP_CAL_EN]   = 1'b1;
  control[SLA_ACQ_KEEP] = 1'b1;
  control[15:12]        = 4'(SLA_CAL_K);
  reg_write(SLP_PWR_CTRL, control);
  reg_write(SLP_SLEEP_STATUS, 32'h1 << SLA_TIME_UNKNOWN);
  slp_wait_calibration();
  reg_read(SLP_PWR_STATUS, value);
  check(value[1:0] == 2'b11, $sformatf("PWR_STATUS 0x%08h: ACQ requested and acknowledged", value));
  sla_active = 1'b1;

  // The first sleep also measures the lag from an aon_clk edge to the note.
  sla_sweep_points(all);
  sla_select(all, points);
  points.push_front(sla_point("ordinary", SLA_AT_NONE, 0, SLA_KEPT));
  foreach (points[i]) sla_sleep(points[i], SLA_TICKS, 1'b0);

  sla_active = 1'b0;
  reg_read(TRK_MRING_DROPS, value);
  check_eq(value, 0, "MRING_DROPS");
  check_eq(slp_strobe_errors, 0, "slot strobes not five cycles apart");
  check_eq(acq_pwr.protocol_errors + snap_pwr.protocol_errors, 0, "power handshake errors");
  $fclose(slp_log);
  slp_log = 0;
endtask

// ---------------------------------------------------------------------------
// Placements with three channels tracked, compared with the model
// ---------------------------------------------------------------------------
task automatic test_top_sleep_aon_track(input string name);
  logic [31:0] control;
  sla_point_t  all[$];
  sla_point_t  points[$];
  slp_prepare(name);
  slp_start(1'b1);
  reg_read(SLP_PWR_CTRL, control);
  control[SLA_ACQ_KEEP] = 1'b1;
  reg_write(SLP_PWR_CTRL, control);
  slp_wait_calibration();
  trk_service(trk_settings["sleep_start"]);
  sla_active = 1'b1;

  sla_track_points(all);
  sla_select(all, points);
  foreach (points[i]) begin
    sla_sleep(points[i], trk_settings["sleep_ticks"], 1'b1);
    slp_service(trk_time() + trk_settings["wake_ms"] * 16368);
  end

  sla_active = 1'b0;
  slp_service(trk_settings["end_slot"]);
  slc_finish();
endtask

task automatic run_sleep_aon_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "top_sleep_aon_entry":       test_top_sleep_aon_sweep(name);
    "top_sleep_aon_drain_late":  test_top_sleep_aon_sweep(name);
    "top_sleep_aon_drain_end":   test_top_sleep_aon_sweep(name);
    "top_sleep_aon_note_early4": test_top_sleep_aon_sweep(name);
    "top_sleep_aon_note_early2": test_top_sleep_aon_sweep(name);
    "top_sleep_aon_note_early1": test_top_sleep_aon_sweep(name);
    "top_sleep_aon_note":        test_top_sleep_aon_sweep(name);
    "top_sleep_aon_note_late1":  test_top_sleep_aon_sweep(name);
    "top_sleep_aon_note_late3":  test_top_sleep_aon_sweep(name);
    "top_sleep_aon_asleep":      test_top_sleep_aon_sweep(name);
    "top_sleep_aon_wake":        test_top_sleep_aon_sweep(name);
    "top_sleep_aon_track":       test_top_sleep_aon_track(name);
    "top_sleep_aon_track_drain": test_top_sleep_aon_track(name);
    default: known = 1'b0;
  endcase
endtask
