// =============================================================================
// tests_sleep_pps.svh : top-level tests, PPS move at wake
// =============================================================================

// ---------------------------------------------------------------------------
// Settings
// ---------------------------------------------------------------------------
localparam int unsigned SPP_TICKS       = 29;
localparam int unsigned SPP_OFFSET      = 3;
localparam int unsigned SPP_WIDTH       = 27;
localparam int unsigned SPP_RING_SIZE   = 64;
localparam int unsigned SPP_RISE_LIMIT  = 150_000;
localparam int unsigned SPP_RISE_POLL   = 50;
localparam int unsigned SPP_TRAIN_FIRST = 9;
localparam int unsigned SPP_TRAIN_COUNT = 7;
localparam int unsigned SPP_QUIET_SLOTS = 6000;

// Offset that stands for a train of writes across the set
localparam int          SPP_TRAIN       = 9999;

// ---------------------------------------------------------------------------
// Probes
// ---------------------------------------------------------------------------
// Each PPS register access is logged with its access cycle and pslverr,
// each fall of pps with its cycle. The rises are logged by the sleep probe.
bit              spp_write_q = 1'b0;
logic [11:0]     spp_address_q = '0;
logic [31:0]     spp_value_q = '0;
longint unsigned spp_access_q = 0;
bit              spp_pps_q = 1'b0;
int unsigned     spp_rises = 0;

always @(posedge core_clk) begin
  if (core_rst_n === 1'b1 && slp_log != 0) begin
    if (spp_write_q) begin
      $fdisplay(slp_log, "ppsw %0d %0d %0d %0d", spp_access_q, spp_address_q, spp_value_q, pslverr);
    end
    if (!pps && spp_pps_q) $fdisplay(slp_log, "ppsfall %0d", cycle);
  end
  if (pps === 1'b1 && !spp_pps_q) spp_rises <= spp_rises + 1;
  spp_pps_q     <= pps === 1'b1;
  spp_write_q   <= apb_access_now() && pwrite === 1'b1 && paddr >= SLP_PPS_TIME_LO && paddr <= SLP_PPS_CTRL;
  spp_address_q <= paddr;
  spp_value_q   <= pwdata;
  spp_access_q  <= cycle;
end

// ---------------------------------------------------------------------------
// Steps
// ---------------------------------------------------------------------------
function automatic logic [31:0] spp_control(input bit enable);
  return {24'(SPP_WIDTH), 1'b0, 3'(SPP_OFFSET), 3'h0, enable};
endfunction

// Wait until count more pulses have risen, or the limit has passed.
task automatic spp_wait_rises(input int unsigned count);
  int unsigned     target;
  longint unsigned started;
  target  = spp_rises + count;
  started = cycle;
  while (spp_rises < target && cycle - started < SPP_RISE_LIMIT) core_cycles(SPP_RISE_POLL);
endtask

// Register write whose access cycle is the given cycle
task automatic spp_write_on(input longint unsigned access, input logic [11:0] address, input logic [31:0] value);
  #1;
  check(cycle + 1 <= access, $sformatf("write of 0x%03h aimed at cycle %0d made from cycle %0d", address, access,
                                       cycle));
  while (cycle + 1 < access) begin
    @(posedge core_clk);
    #1;
  end
  reg_write(address, value);
endtask

// The set comes at the tick step after the first one seen in WAKE_TIME, one
// aon_clk period of 2,497 or 2,498 cycles later, so an access aimed from that
// step lands within a few cycles of its offset from the set.
task automatic spp_aim(input int offset, output longint unsigned access);
  int unsigned state;
  logic [31:0] first;
  logic [31:0] ticks;
  msl_wait_state(MSL_STATE_WAKE_TIME, MSL_STATE_WAKE_TIME, state);
  reg_read(SLP_TICK_COUNT, first);
  do reg_read(SLP_TICK_COUNT, ticks); while (ticks == first);
  access = longint'(apb_access_cycle) + longint'(MSL_TICK_CYCLES) + longint'(offset);
endtask

// The first set strobe after the one in cycle previous
task automatic spp_await_set(input longint unsigned previous, output longint unsigned set_cycle);
  do begin
    @(posedge core_clk);
    #1;
  end while (msl_set_cycle == previous);
  set_cycle = msl_set_cycle;
endtask

// A write offset cycles after the set strobe of the wake under way. From 2
// cycles on it follows the probe of the strobe and lands exactly, and
// earlier it is aimed from the tick step.
task automatic spp_write_at(input int offset, input logic [11:0] address, input logic [31:0] value);
  longint unsigned access;
  longint unsigned set_cycle;
  if (offset >= 2) begin
    spp_await_set(msl_set_cycle, set_cycle);
    spp_write_on(set_cycle + longint'(offset), address, value);
  end else begin
    spp_aim(offset, access);
    spp_write_on(access, address, value);
  end
endtask

// PPS_PERIOD written back to back from SPP_TRAIN_FIRST cycles before the set,
// each write with a value of its own, so the value taken as P shows which
// write was the last one at or before the cycle after the strobe.
task automatic spp_train(input logic [31:0] value);
  longint unsigned access;
  spp_aim(-int'(SPP_TRAIN_FIRST), access);
  spp_write_on(access, SLP_PPS_PERIOD, value);
  for (int i = 1; i < SPP_TRAIN_COUNT; i++) reg_write(SLP_PPS_PERIOD, value + 32'(17 * i));
endtask

task automatic spp_request();
  reg_write(SLP_SLEEP_TICKS, SPP_TICKS);
  reg_write(SLP_SLEEP_REQ, 32'h1);
endtask

// Registers of the sleep just ended, read once AWAKE
task automatic spp_after_wake(output longint unsigned resume_slot);
  logic [31:0] count;
  logic [31:0] elapsed;
  logic [31:0] resume;
  logic [31:0] t1_low;
  logic [31:0] t1_high;
  logic [31:0] skips;
  msl_wait_awake();
  reg_read(SLP_SLEEP_COUNT, count);
  reg_read(SLP_SLEEP_ELAPSE, elapsed);
  reg_read(SLP_SLEEP_RESUME, resume);
  reg_read(SLP_WAKE_T1_LO, t1_low);
  reg_read(SLP_WAKE_T1_HI, t1_high);
  reg_read(SLP_SKIP_COUNT, skips);
  $fdisplay(slp_log, "woken %0d %0d %0d %0d %0d", count, elapsed, resume, {t1_high[15:0], t1_low}, skips);
  check_eq(count, slp_wakes_seen + 1, "SLEEP_COUNT after the wake");
  slp_wakes_seen++;
  resume_slot = 256 * longint'(resume);
endtask

// Pulses from pps_time, PPS_TIME written while EN is 0
task automatic spp_enable(input longint unsigned pps_time);
  reg_write(SLP_PPS_TIME_LO, pps_time[31:0]);
  reg_write(SLP_PPS_TIME_HI, {16'h0, pps_time[47:32]});
  reg_write(SLP_PPS_CTRL, spp_control(1'b1));
endtask

// ---------------------------------------------------------------------------
// Start and end
// ---------------------------------------------------------------------------
// The calibration stays off, so each wake takes the nominal one.
task automatic spp_begin(input string name, input logic [31:0] period, input longint unsigned pps_time);
  if (!$value$plusargs("work=%s", trk_dir)) trk_dir = {"build/tests/sleep/", name};
  void'($system({"mkdir -p ", trk_dir, " && rm -f ", trk_dir, "/*.log"}));
  slp_log = $fopen({trk_dir, "/sleep.log"}, "w");
  check(slp_log != 0, "sleep.log opened");
  tb_clock_may_stop = 1'b1;
  reg_write(SLP_PPS_PERIOD, period);
  spp_enable(pps_time);
  ring_setup(RING_MEAS, TRK_RING_BASE, SPP_RING_SIZE);
  trk_ring_size = SPP_RING_SIZE;
  trk_rptr      = 0;
  reg_write(SLP_SLEEP_STATUS, 32'h100);
endtask

task automatic spp_end(input string name);
  logic [31:0] value;
  trk_ring_poll();
  foreach (trk_records[i]) begin
    $fdisplay(slp_log, "record %0d %0d %0d %0d %0d %0d %0d %0d", trk_records[i][0], trk_records[i][1],
              trk_records[i][2], trk_records[i][3], trk_records[i][4], trk_records[i][5], trk_records[i][6],
              trk_records[i][7]);
  end
  reg_read(TRK_MRING_DROPS, value);
  check_eq(value, 0, "MRING_DROPS");
  check_eq(slp_strobe_errors, 0, "slot strobes not five cycles apart");
  $fdisplay(slp_log, "end %0d", cycle);
  $fclose(slp_log);
  slp_log = 0;
  begin
    int status;
    status = $system({"python3 dv/tb/top/sleep_pps_case.py check --dir ", trk_dir, " --test ", name});
    check(status == 0, $sformatf("comparison with the model failed with status %0d", status));
  end
endtask

// ---------------------------------------------------------------------------
// PPS_PERIOD written across the move
// ---------------------------------------------------------------------------
// Each sleep is requested just after a pulse and the new period is written
// once at its offset from the set, or as a train across it. The first sleep
// follows the third pulse, so the fifth is the one moved. The moved pulse
// and two after it are awaited before the old period is written back. A
// last sleep takes a period of 0 after the set.
task automatic test_top_sleep_pps_period(input string name, input logic [31:0] old_period,
                                         input logic [31:0] new_period, input longint unsigned pps_time,
                                         input int first_offset);
  int offsets[] = '{first_offset, -200, -12, -1, SPP_TRAIN, 0, 1, 2, 3, 10, 25, 40, 51, 52, 53, SPP_TRAIN, 200};
  longint unsigned resume_slot;
  spp_begin(name, old_period, pps_time);
  spp_wait_rises(2);
  foreach (offsets[i]) begin
    spp_wait_rises(1);
    spp_request();
    if (offsets[i] == SPP_TRAIN) spp_train(new_period);
    else spp_write_at(offsets[i], SLP_PPS_PERIOD, new_period);
    spp_after_wake(resume_slot);
    spp_wait_rises(3);
    reg_write(SLP_PPS_PERIOD, old_period);
  end

  // The moved pulse is the last one
  spp_wait_rises(1);
  spp_request();
  spp_write_at(20, SLP_PPS_PERIOD, 32'h0);
  spp_after_wake(resume_slot);
  spp_wait_rises(1);
  trk_wait_slot(trk_time() + 2 * longint'(old_period));
  spp_end(name);
endtask

// ---------------------------------------------------------------------------
// PPS_CTRL.EN cleared around the move
// ---------------------------------------------------------------------------
// A clear before the set or in the move leaves nothing skipped, and one
// after the move ends finds the pulses counted. No pulse may follow until
// EN is set again well after the resume block.
task automatic test_top_sleep_pps_clear(input string name);
  int offsets[] = '{-12, 2, 3, 25, 49, 80, 400};
  longint unsigned resume_slot;
  spp_begin(name, 2679, 344);
  spp_wait_rises(2);
  foreach (offsets[i]) begin
    spp_wait_rises(1);
    spp_request();
    spp_write_at(offsets[i], SLP_PPS_CTRL, spp_control(1'b0));
    spp_after_wake(resume_slot);
    trk_wait_slot(resume_slot + SPP_QUIET_SLOTS);
    spp_enable(trk_time() + 700);
  end
  spp_wait_rises(2);
  spp_end(name);
endtask

// EN set again after a clear in the move: within the 52 cycles of the move
// and before the resume block, in RESUME, and once AWAKE after a new period
// written in the move.
task automatic test_top_sleep_pps_clear_set(input string name);
  longint unsigned resume_slot;
  longint unsigned set_cycle;
  int unsigned     state;
  spp_begin(name, 2679, 344);
  spp_wait_rises(2);

  // Clear 10 and set 30 cycles after the set strobe
  spp_wait_rises(1);
  spp_request();
  spp_await_set(msl_set_cycle, set_cycle);
  spp_write_on(set_cycle + 10, SLP_PPS_CTRL, spp_control(1'b0));
  reg_write(SLP_PPS_TIME_LO, 32'(trk_time() + 600));
  reg_write(SLP_PPS_TIME_HI, 32'h0);
  spp_write_on(set_cycle + 30, SLP_PPS_CTRL, spp_control(1'b1));
  spp_after_wake(resume_slot);
  spp_wait_rises(3);

  // Clear 5 cycles after the set strobe, set in RESUME
  spp_wait_rises(1);
  spp_request();
  spp_write_at(5, SLP_PPS_CTRL, spp_control(1'b0));
  msl_wait_state(MSL_STATE_RESUME, MSL_STATE_RESUME, state);
  spp_enable(trk_time() + 1500);
  spp_after_wake(resume_slot);
  spp_wait_rises(3);

  // Period written 20 and clear 48 cycles after the set strobe, set once AWAKE
  spp_wait_rises(1);
  spp_request();
  spp_await_set(msl_set_cycle, set_cycle);
  spp_write_on(set_cycle + 20, SLP_PPS_PERIOD, 1500);
  spp_write_on(set_cycle + 48, SLP_PPS_CTRL, spp_control(1'b0));
  spp_after_wake(resume_slot);
  spp_enable(trk_time() + 800);
  spp_wait_rises(3);
  spp_end(name);
endtask

task automatic run_sleep_pps_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "top_sleep_pps_shorter":   test_top_sleep_pps_period(name, 2679, 352, 344, 48);
    "top_sleep_pps_longer":    test_top_sleep_pps_period(name, 2468, 4125, 296, 45);
    "top_sleep_pps_clear":     test_top_sleep_pps_clear(name);
    "top_sleep_pps_clear_set": test_top_sleep_pps_clear_set(name);
    default: known = 1'b0;
  endcase
endtask
