// =============================================================================
// tests_sample.svh : top-level tests, sample path, time and power
// =============================================================================

// ---------------------------------------------------------------------------
// Registers and fields
// ---------------------------------------------------------------------------
localparam logic [11:0] SAMPLE_CTRL          = 12'h004;
localparam logic [11:0] SAMPLE_IRQ_STATUS    = 12'h00C;
localparam logic [11:0] SAMPLE_IRQ_ENABLE    = 12'h010;
localparam logic [11:0] SAMPLE_FE_CTRL       = 12'h040;
localparam logic [11:0] SAMPLE_BLANK_CFG     = 12'h044;
localparam logic [11:0] SAMPLE_AGC_WINDOW    = 12'h048;
localparam logic [11:0] SAMPLE_AGC_I_MAG     = 12'h04C;
localparam logic [11:0] SAMPLE_FE_GAPS       = 12'h05C;
localparam logic [11:0] SAMPLE_FE_OVERFLOWS  = 12'h060;
localparam logic [11:0] SAMPLE_FE_BLANKED    = 12'h064;
localparam logic [11:0] SAMPLE_FE_START_LO   = 12'h068;
localparam logic [11:0] SAMPLE_FE_START_HI   = 12'h06C;
localparam logic [11:0] SAMPLE_RXTIME_LO     = 12'h080;
localparam logic [11:0] SAMPLE_RXTIME_HI     = 12'h084;
localparam logic [11:0] SAMPLE_PPS_TIME_LO   = 12'h090;
localparam logic [11:0] SAMPLE_PPS_TIME_HI   = 12'h094;
localparam logic [11:0] SAMPLE_PPS_PERIOD    = 12'h098;
localparam logic [11:0] SAMPLE_PPS_CTRL      = 12'h09C;
localparam logic [11:0] SAMPLE_TMARK_LO      = 12'h0A0;
localparam logic [11:0] SAMPLE_TMARK_HI      = 12'h0A4;
localparam logic [11:0] SAMPLE_PWR_CTRL      = 12'h0C0;
localparam logic [11:0] SAMPLE_PWR_STATUS    = 12'h0C4;
localparam logic [11:0] SAMPLE_TICK_COUNT    = 12'h0C8;
localparam logic [11:0] SAMPLE_CAL_VALUE     = 12'h0CC;
localparam logic [11:0] SAMPLE_CYCLE_COUNT   = 12'h0D0;
localparam logic [11:0] SAMPLE_ENG0_ON       = 12'h0D4;
localparam logic [11:0] SAMPLE_ENG1_ON       = 12'h0D8;
localparam logic [11:0] SAMPLE_COUNT_CLEAR   = 12'h0DC;
localparam logic [11:0] SAMPLE_JOB_PRN       = 12'h100;
localparam logic [11:0] SAMPLE_JOB_BINS      = 12'h10C;
localparam logic [11:0] SAMPLE_JOB_SEGMENT   = 12'h110;
localparam logic [11:0] SAMPLE_JOB_CONTROL   = 12'h114;
localparam logic [11:0] SAMPLE_JOB_PUSH      = 12'h11C;
localparam logic [11:0] SAMPLE_ACQ_STATUS    = 12'h120;
localparam logic [11:0] SAMPLE_SNAP_CTRL     = 12'h128;

localparam int unsigned SAMPLE_IRQ_AGC       = 8;
localparam int unsigned SAMPLE_IRQ_TIMEMARK  = 9;

localparam logic [31:0] SAMPLE_FE_CTRL_RESET = 32'h000A0601;
localparam logic [31:0] SAMPLE_PWR_CTRL_BASE = 32'h0000B001;
localparam logic [31:0] SAMPLE_RING_BASE     = 32'h2000_0000;
localparam int unsigned SAMPLE_RING_SIZE     = 64;

localparam int unsigned SAMPLE_CORE_PERIOD   = 2 * CORE_HALF_PS;
localparam int unsigned SAMPLE_AON_PERIOD    = 2 * AON_HALF_PS;
localparam int unsigned SAMPLE_DELIVERY_MAX  = 8;

// ---------------------------------------------------------------------------
// Receiver time monitor
// ---------------------------------------------------------------------------
// Every probe samples DUT signals at the core_clk edge that ends a cycle, so
// a value and its receiver time and phase always belong to the same cycle.
longint unsigned sample_zero_cycle      = 0;
bit              sample_time_known      = 1'b0;
bit              sample_in_reset        = 1'b0;
int unsigned     sample_since_release   = 0;
int unsigned     sample_zero_errors     = 0;
string           sample_zero_message    = "";
int unsigned     sample_time_errors     = 0;
string           sample_time_message    = "";
longint unsigned sample_last_time       = 0;
int unsigned     sample_since_strobe    = 0;

always @(posedge core_clk) begin
  if (dut.core_rst_sync_n !== 1'b1) begin
    sample_in_reset      = 1'b1;
    sample_time_known    = 1'b0;
    sample_since_release = 0;
  end else if (sample_in_reset) begin
    // The first strobe after the release must be slot 0, in the first cycle
    if (dut.tbase_slot === 1'b1 || sample_since_release >= 10) begin
      if (sample_since_release != 0 || dut.tbase_slot !== 1'b1 || dut.tbase_rxtime !== '0) begin
        sample_zero_errors++;
        if (sample_zero_message == "")
          sample_zero_message = $sformatf("first strobe %0d cycles after the release, with time %0d",
                                          sample_since_release, dut.tbase_rxtime);
      end
      sample_in_reset     = 1'b0;
      sample_zero_cycle   = cycle - 5 * longint'(dut.tbase_rxtime);
      sample_time_known   = 1'b1;
      sample_last_time    = dut.tbase_rxtime;
      sample_since_strobe = 0;
    end
    sample_since_release++;
  end else if (sample_time_known) begin
    sample_since_strobe++;
    if (dut.tbase_slot === 1'b1) begin
      if (sample_since_strobe != 5 || dut.tbase_rxtime !== sample_last_time + 1) begin
        sample_time_errors++;
        if (sample_time_message == "")
          sample_time_message = $sformatf("strobe after %0d cycles with time %0d after %0d", sample_since_strobe,
                                          dut.tbase_rxtime, sample_last_time);
      end
      sample_since_strobe = 0;
    end else if (dut.tbase_rxtime !== sample_last_time || sample_since_strobe >= 5) begin
      sample_time_errors++;
      if (sample_time_message == "")
        sample_time_message = $sformatf("time %0d without a strobe, %0d cycles after one", dut.tbase_rxtime,
                                        sample_since_strobe);
    end
    sample_last_time = dut.tbase_rxtime;
  end
end

// Receiver time and phase of the cycle that ends at the current edge
function automatic longint unsigned sample_time_now();
  return longint'(dut.tbase_rxtime);
endfunction

function automatic int unsigned sample_phase_now();
  return int'(cycle - sample_zero_cycle - 5 * longint'(dut.tbase_rxtime));
endfunction

// Cycle, receiver time and phase of the access cycle of the last APB transfer
longint unsigned sample_access_cycle = 0;
longint unsigned sample_access_time  = 0;
int unsigned     sample_access_phase = 0;

always @(posedge core_clk) begin
  if (apb_access_now()) begin
    sample_access_cycle = cycle;
    sample_access_time  = sample_time_now();
    sample_access_phase = sample_phase_now();
  end
end

task automatic sample_check_time_monitor();
  check(sample_time_known, "receiver time known after reset");
  check(sample_time_errors == 0, $sformatf("receiver time advanced by one every five cycles (%0d errors, first: %s)",
                                           sample_time_errors, sample_time_message));
endtask

// ---------------------------------------------------------------------------
// Front-end edge counter and stream probes
// ---------------------------------------------------------------------------
// Edge E is the fe_clk edge counted from 0. A play started between edges
// drives file sample 0 at the next edge, whose number is sample_fe_edge.
longint unsigned sample_fe_edge      = 0;
bit              sample_fe_side_up   = 1'b1;
longint unsigned sample_release_edges[$];

always @(posedge fe_clk) begin
  if ((fe_rst_n & core_rst_n) === 1'b1) begin
    if (!sample_fe_side_up) sample_release_edges.push_back(sample_fe_edge);
    sample_fe_side_up = 1'b1;
  end else begin
    sample_fe_side_up = 1'b0;
  end
  sample_fe_edge = sample_fe_edge + 1;
end

bit              sample_probe_on     = 1'b0;
int              sample_trk_fd       = 0;
int              sample_snap_fd      = 0;
longint          sample_trk_last     = -1;
longint          sample_snap_last    = -1;
int unsigned     sample_probe_errors = 0;
string           sample_probe_message = "";
int unsigned     sample_trk_lag_max  = 0;

function automatic void sample_probe_error(string message);
  sample_probe_errors++;
  if (sample_probe_message == "") sample_probe_message = message;
endfunction

always @(posedge core_clk) begin
  if (sample_probe_on && sample_time_known) begin
    if (dut.fe_trk_sample.valid === 1'b1) begin
      longint index;
      longint lag;
      index = longint'(dut.fe_trk_index);
      lag   = longint'(cycle) - longint'(sample_zero_cycle + 5 * (4 * index + 3));
      $fdisplay(sample_trk_fd, "%0d %h", index, dut.fe_trk_sample.sample);
      if (sample_trk_last >= 0 && index != sample_trk_last + 1)
        sample_probe_error($sformatf("tracking index %0d after %0d", index, sample_trk_last));
      if (lag < 0 || lag > SAMPLE_DELIVERY_MAX)
        sample_probe_error($sformatf("tracking sample %0d delivered %0d cycles after the slot %0d strobe", index, lag,
                                     4 * index + 3));
      if (lag > sample_trk_lag_max) sample_trk_lag_max = int'(lag);
      sample_trk_last = index;
    end
    if (dut.fe_snap_sample.valid === 1'b1) begin
      longint index;
      longint lag;
      index = longint'(dut.fe_snap_index);
      lag   = longint'(cycle) - longint'(sample_zero_cycle + 5 * (8 * index + 7));
      $fdisplay(sample_snap_fd, "%0d %h", index, dut.fe_snap_sample.sample);
      if (sample_snap_last >= 0 && index != sample_snap_last + 1)
        sample_probe_error($sformatf("snapshot index %0d after %0d", index, sample_snap_last));
      if (lag < 0 || lag > SAMPLE_DELIVERY_MAX)
        sample_probe_error($sformatf("snapshot sample %0d delivered %0d cycles after the slot %0d strobe", index, lag,
                                     8 * index + 7));
      sample_snap_last = index;
    end
  end
end

// ---------------------------------------------------------------------------
// Power handshake monitor
// ---------------------------------------------------------------------------
// The clock enable rules hold with PWR_CTRL.GATE_EN = 1, as in every power test.
bit              sample_power_on       = 1'b0;
int unsigned     sample_power_errors   = 0;
string           sample_power_message  = "";
logic            sample_acq_req_q      = 1'b0;
logic            sample_acq_ack_q      = 1'b0;
logic            sample_acq_rst_q      = 1'b0;
logic            sample_snap_req_q     = 1'b0;
logic            sample_snap_ack_q     = 1'b0;
int unsigned     sample_acq_warm       = 0;
int unsigned     sample_acq_rises      = 0;
int unsigned     sample_snap_rises     = 0;
int unsigned     sample_acq_releases   = 0;
longint unsigned sample_acq_rise_cycle = 0;
longint unsigned sample_acq_ack_cycle  = 0;

function automatic void sample_power_error(string message);
  sample_power_errors++;
  if (sample_power_message == "") sample_power_message = $sformatf("cycle %0d: %s", cycle, message);
endfunction

always @(posedge core_clk) begin
  if (sample_power_on && dut.core_rst_sync_n === 1'b1) begin
    logic acq_on, snap_on;
    acq_on  = acq_pwr_req && acq_pwr_ack;
    snap_on = snap_pwr_req && snap_pwr_ack;

    // Four-phase order
    if (acq_pwr_req != sample_acq_req_q && sample_acq_req_q != sample_acq_ack_q)
      sample_power_error("acq_pwr_req changed while it differed from acq_pwr_ack");
    if (snap_pwr_req != sample_snap_req_q && sample_snap_req_q != sample_snap_ack_q)
      sample_power_error("snap_pwr_req changed while it differed from snap_pwr_ack");

    // Isolation, reset and clock of the ACQ domain
    if (!acq_on && acq_iso_en !== 1'b1) sample_power_error("acq_iso_en low while ACQ is not acknowledged on");
    if (!acq_on && dut.pwr_acq_rst_n !== 1'b0) sample_power_error("ACQ reset released while ACQ is not on");
    if (acq_iso_en === 1'b0 && dut.pwr_acq_rst_n !== 1'b1) sample_power_error("acq_iso_en low while ACQ is in reset");
    if (!acq_on && dut.pwr_acq_clk_en === 1'b1)
      sample_power_error("ACQ clock enabled while ACQ is not acknowledged on");
    if (dut.pwr_acq_ready === 1'b1 && !(acq_on && dut.pwr_acq_rst_n === 1'b1 && acq_iso_en === 1'b0))
      sample_power_error("pwr_acq_ready high while ACQ is not on, out of reset and open");
    if (dut.pwr_acq_rst_n === 1'b1 && sample_acq_rst_q === 1'b0 && sample_acq_warm < 4)
      sample_power_error($sformatf("ACQ reset released after %0d cycles of clock with power on", sample_acq_warm));
    sample_acq_warm = (acq_on && dut.pwr_acq_rst_n === 1'b0 && dut.pwr_acq_clk_en === 1'b1) ? sample_acq_warm + 1 : 0;

    // Isolation of the SNAP domain
    if (!snap_on && snap_iso_en !== 1'b1) sample_power_error("snap_iso_en low while SNAP is not acknowledged on");
    if (dut.pwr_snap_ready === 1'b1 && !(snap_on && snap_iso_en === 1'b0))
      sample_power_error("pwr_snap_ready high while SNAP is not on and open");

    // Events for the tests
    if (acq_pwr_req && !sample_acq_req_q) begin
      sample_acq_rises++;
      sample_acq_rise_cycle = cycle;
    end
    if (!acq_pwr_req && sample_acq_req_q) sample_acq_releases++;
    if (acq_pwr_ack && !sample_acq_ack_q) sample_acq_ack_cycle = cycle;
    if (snap_pwr_req && !sample_snap_req_q) sample_snap_rises++;
  end
  sample_acq_req_q  = acq_pwr_req;
  sample_acq_ack_q  = acq_pwr_ack;
  sample_acq_rst_q  = dut.pwr_acq_rst_n;
  sample_snap_req_q = snap_pwr_req;
  sample_snap_ack_q = snap_pwr_ack;
end

task automatic sample_check_power_monitor();
  check(sample_power_errors == 0, $sformatf("power sequencing (%0d errors, first: %s)", sample_power_errors,
                                            sample_power_message));
  check_eq(acq_pwr.protocol_errors, 0, "ACQ handshake errors seen by the power controller model");
  check_eq(snap_pwr.protocol_errors, 0, "SNAP handshake errors seen by the power controller model");
endtask

// ---------------------------------------------------------------------------
// Common helpers
// ---------------------------------------------------------------------------
string sample_dir;

task automatic sample_prepare_dir(input string name);
  if (!$value$plusargs("work=%s", sample_dir)) sample_dir = {"build/tests/sample/", name};
  void'($system({"mkdir -p ", sample_dir, " && rm -f ", sample_dir, "/*.txt ", sample_dir, "/*.log ", sample_dir,
                 "/*.bin"}));
endtask

task automatic sample_python(input string command, input string log, output int status);
  status = $system($sformatf("PYTHONPATH=dv/model %s > %s/%s 2>&1", command, sample_dir, log));
  void'($system($sformatf("cat %s/%s", sample_dir, log)));
endtask

// Read a register and the receiver time of the access cycle.
task automatic sample_read_at(input logic [11:0] address, output logic [31:0] value, output longint unsigned slot);
  reg_read(address, value);
  slot = sample_access_time;
endtask

task automatic sample_read_time(output longint unsigned value);
  logic [31:0] low, high;
  reg_read(SAMPLE_RXTIME_LO, low);
  reg_read(SAMPLE_RXTIME_HI, high);
  value = {high[15:0], low};
endtask

// Start a write in the cycle after a slot strobe, so that its access cycle
// and its ready cycle fall within the same slot, and return that slot.
task automatic sample_write_in_slot(input logic [11:0] address, input logic [31:0] data,
                                    output longint unsigned slot);
  @(posedge core_clk iff dut.tbase_slot === 1'b1);
  slot = sample_time_now();
  reg_write(address, data);
  check(sample_access_time == slot && sample_access_phase < 4,
        $sformatf("write to 0x%03h completed within slot %0d", address, slot));
endtask

// irq may follow IRQ_STATUS through a few register stages.
task automatic sample_check_irq_low(input string what);
  int unsigned waited;
  waited = 0;
  while (irq !== 1'b0 && waited < 50) begin
    @(posedge core_clk);
    waited++;
  end
  check(waited <= 4, $sformatf("%s: irq low within 4 cycles of clearing the cause (%0d)", what, waited));
endtask

task automatic sample_wait_irq(input longint unsigned limit, output bit seen);
  longint unsigned start;
  start = cycle;
  while (irq !== 1'b1 && cycle - start < limit) @(posedge core_clk);
  seen = (irq === 1'b1);
endtask

// ---------------------------------------------------------------------------
// Sample streams
// ---------------------------------------------------------------------------
typedef struct {
  string           preset;
  int unsigned     bits;
  string           intermediate;
  real             ms;
  logic [31:0]     fe_ctrl;
  logic [31:0]     blank_cfg;
  int unsigned     agc_window;
  int unsigned     gap_after;
  int unsigned     gap_edges;
  int unsigned     reset_after;
  int unsigned     reset_cycles;
} sample_stream_t;

function automatic sample_stream_t sample_stream_default();
  sample_stream_t setup;
  setup.preset       = "four_sats";
  setup.bits         = 2;
  setup.intermediate = "0";
  setup.ms           = 2.5;
  setup.fe_ctrl      = SAMPLE_FE_CTRL_RESET;
  setup.blank_cfg    = 32'h0;
  setup.agc_window   = 4000;
  setup.gap_after    = 0;
  setup.gap_edges    = 0;
  setup.reset_after  = 0;
  setup.reset_cycles = 0;
  return setup;
endfunction

int sample_run_fd;

task automatic sample_log_counts();
  logic [31:0] value;
  longint unsigned slot;
  sample_read_at(SAMPLE_FE_GAPS, value, slot);
  $fdisplay(sample_run_fd, "count gaps %0d %0d", slot, value);
  sample_read_at(SAMPLE_FE_BLANKED, value, slot);
  $fdisplay(sample_run_fd, "count blanked %0d %0d", slot, value);
  sample_read_at(SAMPLE_FE_OVERFLOWS, value, slot);
  $fdisplay(sample_run_fd, "count overflows %0d %0d", slot, value);
endtask

// Read the four AGC counts after the AGC cause and clear it.
task automatic sample_log_agc();
  logic [31:0] status, counts[4];
  longint unsigned slot;
  reg_read(SAMPLE_IRQ_STATUS, status);
  check(status[SAMPLE_IRQ_AGC], "AGC cause set with irq high");
  sample_read_at(SAMPLE_AGC_I_MAG, counts[0], slot);
  for (int index = 1; index < 4; index++) reg_read(SAMPLE_AGC_I_MAG + 12'(4 * index), counts[index]);
  $fdisplay(sample_run_fd, "agc %0d %0d %0d %0d %0d", slot, counts[0], counts[1], counts[2], counts[3]);
  reg_write(SAMPLE_IRQ_STATUS, 32'h1 << SAMPLE_IRQ_AGC);
  sample_check_irq_low("AGC");
endtask

// Pulse the front-end reset alone, log the refill and check that the
// registers and receiver time carry on.
task automatic sample_fe_reset(input int unsigned hold_cycles, input longint unsigned fe_start_before);
  logic [31:0] value, low, high, gaps_before, gaps_after, fe_ctrl, blank_cfg, agc_window, irq_enable;
  longint unsigned assert_slot, time_before, time_after, fe_start;
  int unsigned releases;
  bit error;

  reg_read(SAMPLE_FE_CTRL, fe_ctrl);
  reg_read(SAMPLE_BLANK_CFG, blank_cfg);
  reg_read(SAMPLE_AGC_WINDOW, agc_window);
  reg_read(SAMPLE_IRQ_ENABLE, irq_enable);
  reg_read(SAMPLE_FE_GAPS, gaps_before);
  sample_read_time(time_before);

  // Reset in mid-traffic
  releases = sample_release_edges.size();
  @(posedge core_clk);
  fe_rst_n    = 1'b0;
  assert_slot = sample_time_now();
  core_cycles(hold_cycles);
  fe_rst_n = 1'b1;
  apb_read(SAMPLE_FE_GAPS, value, error);
  check(!error, "FE_GAPS read in the first cycle after the front-end reset");
  sample_read_time(time_after);
  check(time_after > time_before + hold_cycles / 5, "receiver time runs through the front-end reset");

  // Refill
  do begin
    core_cycles(20);
    reg_read(SAMPLE_FE_START_LO, low);
    reg_read(SAMPLE_FE_START_HI, high);
    fe_start = {high[15:0], low};
  end while (fe_start == fe_start_before && cycle < max_cycles);
  check(fe_start > assert_slot, $sformatf("FE_START %0d after the front-end reset at slot %0d", fe_start, assert_slot));
  check_eq(sample_release_edges.size(), releases + 1, "one release edge logged for the front-end reset");
  if (sample_release_edges.size() == releases + 1)
    $fdisplay(sample_run_fd, "refill %0d %0d %0d", fe_start, sample_release_edges[releases], assert_slot);
  reg_read(SAMPLE_FE_GAPS, gaps_after);
  check(gaps_after >= gaps_before + (fe_start - assert_slot) - 20,
        $sformatf("FE_GAPS grew by the refill (%0d to %0d)", gaps_before, gaps_after));

  // Registers untouched
  reg_read(SAMPLE_FE_CTRL, value);
  check_eq(value, fe_ctrl, "FE_CTRL after the front-end reset");
  reg_read(SAMPLE_BLANK_CFG, value);
  check_eq(value, blank_cfg, "BLANK_CFG after the front-end reset");
  reg_read(SAMPLE_AGC_WINDOW, value);
  check_eq(value, agc_window, "AGC_WINDOW after the front-end reset");
  reg_read(SAMPLE_IRQ_ENABLE, value);
  check_eq(value, irq_enable, "IRQ_ENABLE after the front-end reset");
endtask

task automatic sample_stream_test(input string name, input sample_stream_t setup);
  logic [31:0] value, low, high;
  longint unsigned fe_start, agc_start, play_edge, gap_edge, end_edge, slot;
  int file_length;
  int unsigned gap_index;
  int status;
  string seed;
  bit seen, gap_done, reset_done;

  sample_prepare_dir(name);
  if (!$value$plusargs("seed=%s", seed)) seed = name;
  sample_python($sformatf("python3 -m mnm_model.cli sky --seed %s --preset %s --ms %0.3f --bits %0d --if %s --out %s",
                          seed, setup.preset, setup.ms, setup.bits, setup.intermediate, sample_dir), "sky.log", status);
  check(status == 0, "sky written by the model");
  file_length = fe_player.load({sample_dir, "/sky.bin"});
  check(file_length > 0, "sky file loaded");
  if (status != 0 || file_length <= 0) return;

  sample_trk_fd  = $fopen({sample_dir, "/trk.txt"}, "w");
  sample_snap_fd = $fopen({sample_dir, "/snap.txt"}, "w");
  sample_run_fd  = $fopen({sample_dir, "/run.txt"}, "w");
  sample_probe_on = 1'b1;

  // Configuration, before the file starts
  reg_write(SAMPLE_IRQ_ENABLE, 32'h1 << SAMPLE_IRQ_AGC);
  reg_write(SAMPLE_BLANK_CFG, setup.blank_cfg);
  reg_write(SAMPLE_FE_CTRL, setup.fe_ctrl);
  reg_write(SAMPLE_CTRL, 32'h1);
  do begin
    core_cycles(20);
    reg_read(SAMPLE_FE_START_LO, low);
  end while (low == 0 && cycle < max_cycles);
  reg_read(SAMPLE_FE_START_HI, high);
  fe_start = {high[15:0], low};
  check(sample_release_edges.size() > 0, "front-end release edge logged");
  reg_read(SAMPLE_CTRL, value);
  check_eq(value, 32'h1, "CTRL.FE_EN");
  check(fe_enable === 1'b1, "fe_enable follows CTRL.FE_EN");
  sample_write_in_slot(SAMPLE_AGC_WINDOW, setup.agc_window, agc_start);
  agc_start++;

  // Playback
  @(negedge fe_clk);
  play_edge = sample_fe_edge;
  fe_player.start();
  $fdisplay(sample_run_fd, "sky %s/sky.bin", sample_dir);
  $fdisplay(sample_run_fd, "fe_ctrl %0d", setup.fe_ctrl);
  $fdisplay(sample_run_fd, "blank_cfg %0d", setup.blank_cfg);
  $fdisplay(sample_run_fd, "agc_window %0d", setup.agc_window);
  $fdisplay(sample_run_fd, "agc_start %0d", agc_start);
  $fdisplay(sample_run_fd, "refill %0d %0d 0", fe_start, sample_release_edges[sample_release_edges.size() - 1]);

  end_edge   = play_edge + file_length + 600;
  gap_index  = 0;
  gap_edge   = 0;
  gap_done   = (setup.gap_edges == 0);
  reset_done = (setup.reset_cycles == 0);
  while (sample_fe_edge < end_edge && cycle < max_cycles) begin
    sample_wait_irq(2000, seen);
    if (seen) sample_log_agc();
    else sample_log_counts();

    if (!gap_done && sample_fe_edge >= play_edge + setup.gap_after) begin
      @(negedge fe_clk);
      gap_edge  = sample_fe_edge;
      gap_index = fe_player.position;
      fe_player.insert_gap(setup.gap_edges);
      end_edge += setup.gap_edges;
      check_eq(gap_index, gap_edge - play_edge, "file position at the inserted gap");
      gap_done = 1'b1;
    end

    if (!reset_done && sample_fe_edge >= play_edge + setup.reset_after) begin
      sample_fe_reset(setup.reset_cycles, fe_start);
      reset_done = 1'b1;
    end
  end
  sample_log_counts();

  if (setup.gap_edges != 0) begin
    $fdisplay(sample_run_fd, "play %0d 0 %0d", play_edge, gap_index);
    $fdisplay(sample_run_fd, "play %0d %0d %0d", gap_edge + setup.gap_edges, gap_index, file_length - gap_index);
  end else begin
    $fdisplay(sample_run_fd, "play %0d 0 %0d", play_edge, file_length);
  end
  $fdisplay(sample_run_fd, "edges %0d", sample_fe_edge);
  sample_probe_on = 1'b0;
  $fclose(sample_trk_fd);
  $fclose(sample_snap_fd);
  $fclose(sample_run_fd);

  check(sample_probe_errors == 0, $sformatf("decimated samples in order and on time (%0d errors, first: %s)",
                                            sample_probe_errors, sample_probe_message));
  $display("largest tracking sample lag %0d cycles", sample_trk_lag_max);
  reg_read(SAMPLE_FE_OVERFLOWS, value);
  check_eq(value, 0, "FE_OVERFLOWS with locked clocks");
  sample_check_time_monitor();

  sample_python($sformatf("python3 dv/model/checks_sample.py %s", sample_dir), "check.log", status);
  check(status == 0, $sformatf("streams and counters against the model, see %s/check.log", sample_dir));
endtask

// ---------------------------------------------------------------------------
// Receiver time
// ---------------------------------------------------------------------------
task automatic test_top_rxtime();
  logic [31:0] low, high;
  longint unsigned expected, first, last;
  longint unsigned first_cycle, last_cycle;
  logic [4:0] phases = '0;

  check(sample_zero_errors == 0, $sformatf("slot 0 strobe in the first cycle after core reset (%0d errors, first: %s)",
                                           sample_zero_errors, sample_zero_message));
  reg_read(SAMPLE_RXTIME_HI, high);
  check_eq(high, 0, "RXTIME_HI before any RXTIME_LO read");

  // Reads at every phase of the slot, including the strobe cycle itself
  for (int read = 0; read < 60; read++) begin
    core_cycles($urandom_range(0, 11));
    reg_read(SAMPLE_RXTIME_LO, low);
    expected = sample_access_time;
    phases[sample_access_phase] = 1'b1;
    check_eq(low, expected[31:0], $sformatf("RXTIME_LO read at phase %0d", sample_access_phase));
    core_cycles($urandom_range(0, 3));
    reg_read(SAMPLE_RXTIME_HI, high);
    check_eq(high, expected[47:32], "RXTIME_HI holds bits 47:32 of the value read with RXTIME_LO");
  end

  check_eq(phases, 5'b11111, "RXTIME_LO read at every phase of the slot");

  // One slot every five cycles over a long stretch
  reg_read(SAMPLE_RXTIME_LO, low);
  first       = low;
  first_cycle = sample_access_cycle;
  core_cycles(50000 + $urandom_range(0, 4));
  reg_read(SAMPLE_RXTIME_LO, low);
  last       = low;
  last_cycle = sample_access_cycle;
  check_eq(first + (last_cycle - sample_zero_cycle) / 5 - (first_cycle - sample_zero_cycle) / 5, last,
           "receiver time against the core cycle count");
  sample_check_time_monitor();
endtask

// ---------------------------------------------------------------------------
// PPS
// ---------------------------------------------------------------------------
// Watch pps for a number of cycles against the pulses due from pps_time.
task automatic sample_pps_watch(input longint unsigned pps_time, input longint unsigned period,
                                input int unsigned width, input int unsigned offset, input longint unsigned enable_slot,
                                input longint unsigned cycles, input int unsigned pulses_expected, input string what);
  longint unsigned first_due;
  int unsigned rises, errors;
  logic previous;
  string message;

  width     = (width == 0) ? 1 : width;
  first_due = pps_time;
  if (period != 0) while (first_due <= enable_slot) first_due += period;
  rises    = 0;
  errors   = 0;
  previous = pps;
  message  = "";
  repeat (cycles) begin
    longint unsigned position, due;
    logic expected;
    @(posedge core_clk);
    position = 5 * sample_time_now() + sample_phase_now();
    expected = 1'b0;
    if (first_due > enable_slot && 5 * first_due + offset <= position) begin
      due = first_due;
      if (period != 0) due = first_due + ((position - 5 * first_due - offset) / (5 * period)) * period;
      expected = (position < 5 * (due + width) + offset);
    end
    if (pps !== expected) begin
      errors++;
      if (message == "")
        message = $sformatf("pps %b at slot %0d phase %0d", pps, sample_time_now(), sample_phase_now());
    end
    if (pps === 1'b1 && previous !== 1'b1) rises++;
    previous = pps;
  end
  check(errors == 0, $sformatf("%s: pps level every cycle (%0d errors, first: %s)", what, errors, message));
  check_eq(rises, pulses_expected, {what, ": pulses seen"});
endtask

task automatic sample_pps_program(input longint unsigned pps_time, input logic [31:0] period,
                                  input int unsigned width, input int unsigned offset,
                                  output longint unsigned enable_slot);
  reg_write(SAMPLE_PPS_CTRL, 32'h0);
  core_cycles(20);
  for (int wait_cycles = 0; pps === 1'b1 && wait_cycles < 10000; wait_cycles++) @(posedge core_clk);
  reg_write(SAMPLE_PPS_TIME_LO, pps_time[31:0]);
  reg_write(SAMPLE_PPS_TIME_HI, {16'h0, pps_time[47:32]});
  reg_write(SAMPLE_PPS_PERIOD, period);
  reg_write(SAMPLE_PPS_CTRL, {width[23:0], 1'b0, offset[2:0], 4'h1});
  enable_slot = sample_access_time;
endtask

task automatic test_top_pps();
  logic [31:0] value;
  longint unsigned now, enable_slot;
  bit error;

  reg_read(SAMPLE_PPS_PERIOD, value);
  check_eq(value, 32'h00F9C180, "PPS_PERIOD reset");
  reg_read(SAMPLE_PPS_CTRL, value);
  check_eq(value, 32'h003FF000, "PPS_CTRL reset");
  check(pps === 1'b0, "pps low after reset");

  // Every offset, three pulses each
  for (int unsigned offset = 0; offset <= 4; offset++) begin
    now = sample_time_now();
    sample_pps_program(now + 60, 700, 3 + offset, offset, enable_slot);
    sample_pps_watch(now + 60, 700, 3 + offset, offset, enable_slot, 5 * (60 + 3 * 700 - 200), 3,
                     $sformatf("offset %0d", offset));
  end

  // Width 0 is one slot, and a wide pulse
  now = sample_time_now();
  sample_pps_program(now + 40, 300, 0, 2, enable_slot);
  sample_pps_watch(now + 40, 300, 0, 2, enable_slot, 5 * (40 + 3 * 300 - 100), 3, "width 0");
  now = sample_time_now();
  sample_pps_program(now + 40, 1500, 1000, 1, enable_slot);
  sample_pps_watch(now + 40, 1500, 1000, 1, enable_slot, 5 * (40 + 2 * 1500 + 1100), 3, "width 1000");

  // A single pulse with period 0
  now = sample_time_now();
  sample_pps_program(now + 50, 0, 5, 3, enable_slot);
  sample_pps_watch(now + 50, 0, 5, 3, enable_slot, 5 * 2000, 1, "period 0");

  // A pulse that has passed is skipped
  now = sample_time_now();
  sample_pps_program(now - 100, 400, 4, 0, enable_slot);
  sample_pps_watch(now - 100, 400, 4, 0, enable_slot, 5 * (3 * 400 - 50), 3, "passed pulse, period 400");
  now = sample_time_now();
  sample_pps_program(now - 100, 0, 4, 0, enable_slot);
  sample_pps_watch(now - 100, 0, 4, 0, enable_slot, 5 * 1000, 0, "passed pulse, period 0");

  // The upper time word takes part
  now = sample_time_now();
  sample_pps_program(now + 40 + (longint'(1) << 32), 200, 2, 0, enable_slot);
  sample_pps_watch(now + 40 + (longint'(1) << 32), 200, 2, 0, enable_slot, 5 * 1000, 0, "pulse time above 2^32");

  // OFFSET above 4 is refused and leaves PPS_CTRL unchanged
  reg_write(SAMPLE_PPS_CTRL, 32'h00000500);
  apb_write(SAMPLE_PPS_CTRL, 32'h00000551, error);
  check(error, "PPS_CTRL with OFFSET 5 refused");
  reg_read(SAMPLE_PPS_CTRL, value);
  check_eq(value, 32'h00000500, "PPS_CTRL after the refused write");
  core_cycles(200);
  check(pps === 1'b0, "pps low with EN 0");
  sample_check_time_monitor();
endtask

// ---------------------------------------------------------------------------
// Timemark
// ---------------------------------------------------------------------------
task automatic test_top_timemark();
  logic [31:0] value, low, high, status;
  longint unsigned marks_time[$];
  int unsigned marks_phase[$];
  record_words_t records[$];
  int count, events;

  ring_setup(RING_MEAS, SAMPLE_RING_BASE, SAMPLE_RING_SIZE);
  reg_write(SAMPLE_IRQ_ENABLE, 32'h1 << SAMPLE_IRQ_TIMEMARK);
  reg_read(SAMPLE_TMARK_HI, value);
  check_eq(value, 0, "TMARK_HI before any timemark");
  reg_read(SAMPLE_TMARK_LO, value);
  check_eq(value, 0, "TMARK_LO before any timemark");
  count = 24;

  for (int mark = 0; mark < count; mark++) begin
    realtime edge_time;
    longint unsigned candidate_time[$];
    int unsigned candidate_phase[$];
    bit found;

    // Rising edge between clock edges
    core_cycles($urandom_range(5, 200));
    repeat ($urandom_range(1, SAMPLE_CORE_PERIOD - 1)) #1;
    timemark  = 1'b1;
    edge_time = $realtime;

    // Cycles that start two to three periods after the edge
    for (int step = 0; step < 6; step++) begin
      realtime start;
      @(posedge core_clk);
      start = $realtime - SAMPLE_CORE_PERIOD;
      if (start >= edge_time + 2 * SAMPLE_CORE_PERIOD && start <= edge_time + 3 * SAMPLE_CORE_PERIOD) begin
        candidate_time.push_back(sample_time_now());
        candidate_phase.push_back(sample_phase_now());
      end
    end
    core_cycles($urandom_range(0, 20));
    timemark = 1'b0;
    core_cycles(4 + $urandom_range(0, 4));

    reg_read(SAMPLE_TMARK_LO, low);
    reg_read(SAMPLE_TMARK_HI, high);
    check(high[31], $sformatf("timemark %0d: TMARK_HI.VALID", mark));
    found = 1'b0;
    foreach (candidate_time[i])
      if ({high[15:0], low} == candidate_time[i] && high[18:16] == candidate_phase[i]) found = 1'b1;
    check(found && candidate_time.size() > 0,
          $sformatf("timemark %0d: time %0d phase %0d within two to three cycles of the edge (first candidate %0d/%0d)",
                    mark, {high[15:0], low}, high[18:16], candidate_time.size() ? candidate_time[0] : 0,
                    candidate_phase.size() ? candidate_phase[0] : 0));
    marks_time.push_back({high[15:0], low});
    marks_phase.push_back(high[18:16]);
    reg_read(SAMPLE_TMARK_HI, value);
    check(!value[31], $sformatf("timemark %0d: TMARK_HI.VALID cleared by the read of TMARK_HI", mark));

    check(irq === 1'b1, $sformatf("timemark %0d: irq", mark));
    reg_read(SAMPLE_IRQ_STATUS, status);
    check(status[SAMPLE_IRQ_TIMEMARK], $sformatf("timemark %0d: TIMEMARK cause", mark));
    reg_write(SAMPLE_IRQ_STATUS, 32'h1 << SAMPLE_IRQ_TIMEMARK);
    sample_check_irq_low($sformatf("timemark %0d", mark));
    reg_read(SAMPLE_TMARK_HI, value);
    check(!value[31], $sformatf("timemark %0d: TMARK_HI.VALID stays clear after the cause is cleared", mark));
  end

  // EVENT records, one per timemark, in order
  core_cycles(500);
  ring_drain(RING_MEAS, records);
  events = 0;
  foreach (records[i]) begin
    if (i > 0) check_eq(records[i][0][31:24], (records[i - 1][0][31:24] + 1) % 256, "record SEQ steps by one");
    if (records[i][0][7:0] == 8'h06 && records[i][1][7:0] == 8'h01) begin
      if (events < marks_time.size()) begin
        check_eq({records[i][3][15:0], records[i][2]}, marks_time[events], $sformatf("EVENT %0d time", events));
        check_eq(records[i][3][18:16], marks_phase[events], $sformatf("EVENT %0d phase", events));
        check_eq(records[i][0][12:8], 0, $sformatf("EVENT %0d channel", events));
      end
      events++;
    end
  end
  check_eq(events, count, "EVENT TIMEMARK records");
  sample_check_time_monitor();
endtask

// ---------------------------------------------------------------------------
// Power domains
// ---------------------------------------------------------------------------
task automatic sample_check_status(input bit acq_on, input bit snap_on, input string what);
  logic [31:0] value;
  reg_read(SAMPLE_PWR_STATUS, value);
  check_eq(value[2:0], acq_on ? 3'b011 : 3'b100, {what, ": PWR_STATUS ACQ bits"});
  check_eq(value[5:3], snap_on ? 3'b011 : 3'b100, {what, ": PWR_STATUS SNAP bits"});
endtask

task automatic sample_wait_acq(input bit on, input longint unsigned limit, input string what);
  longint unsigned start;
  start = cycle;
  if (on) while (dut.pwr_acq_ready !== 1'b1 && cycle - start < limit) @(posedge core_clk);
  else while ((acq_pwr_req !== 1'b0 || acq_pwr_ack !== 1'b0) && cycle - start < limit) @(posedge core_clk);
  check(cycle - start < limit, $sformatf("%s: ACQ %s within %0d cycles", what, on ? "on" : "off", limit));
endtask

task automatic sample_wait_snap(input bit on, input longint unsigned limit, input string what);
  logic [31:0] status;
  longint unsigned start;
  start = cycle;
  if (on) while (dut.pwr_snap_ready !== 1'b1 && cycle - start < limit) @(posedge core_clk);
  else while ((snap_pwr_req !== 1'b0 || snap_pwr_ack !== 1'b0) && cycle - start < limit) @(posedge core_clk);
  check(cycle - start < limit, $sformatf("%s: SNAP %s within %0d cycles, after %0d", what, on ? "on" : "off", limit,
                                         cycle - start));
  if (cycle - start >= limit) begin
    reg_read(SAMPLE_ACQ_STATUS, status);
    $display("%s: ACQ_STATUS 0x%08h with SNAP still %s", what, status, on ? "off" : "on");
  end
endtask

task automatic test_top_pwr_keep();
  int unsigned delays[$] = '{1, 2, 5, 13, 40, 97, 200};
  logic [31:0] value;
  longint unsigned write_cycle;

  sample_power_on = 1'b1;
  reg_read(SAMPLE_PWR_CTRL, value);
  check_eq(value, SAMPLE_PWR_CTRL_BASE, "PWR_CTRL reset");
  sample_check_status(1'b0, 1'b0, "after reset");
  check(acq_iso_en === 1'b1 && snap_iso_en === 1'b1, "isolation on after reset");

  // Full sequences with settled acknowledges
  foreach (delays[i]) begin
    string what;
    what = $sformatf("delay_max %0d", delays[i]);
    acq_pwr.delay_max = delays[i];
    reg_write(SAMPLE_PWR_CTRL, SAMPLE_PWR_CTRL_BASE | 32'h2);
    write_cycle = sample_access_cycle + 1;
    sample_wait_acq(1'b1, 4 * delays[i] + 200, what);
    check(sample_acq_rise_cycle >= write_cycle && sample_acq_rise_cycle - write_cycle <= 8,
          {what, ": acq_pwr_req rises within 8 cycles of ACQ_KEEP"});
    check(cycle - sample_acq_ack_cycle >= 6, {what, ": ACQ opened at least 6 cycles after the acknowledge"});
    core_cycles(20);
    sample_check_status(1'b1, 1'b0, what);
    core_cycles($urandom_range(0, 300));
    reg_write(SAMPLE_PWR_CTRL, SAMPLE_PWR_CTRL_BASE);
    sample_wait_acq(1'b0, 4 * delays[i] + 200, what);
    core_cycles(10);
    sample_check_status(1'b0, 1'b0, what);
  end

  // ACQ_KEEP toggled while acknowledges are in flight
  for (int round = 0; round < 40; round++) begin
    acq_pwr.delay_max = 1 + $urandom_range(0, 199);
    reg_write(SAMPLE_PWR_CTRL, SAMPLE_PWR_CTRL_BASE | 32'h2);
    core_cycles($urandom_range(0, 250));
    reg_write(SAMPLE_PWR_CTRL, SAMPLE_PWR_CTRL_BASE);
    core_cycles($urandom_range(0, 250));
  end
  sample_wait_acq(1'b0, 2000, "after toggling");
  core_cycles(10);
  sample_check_status(1'b0, 1'b0, "after toggling");
  check(sample_acq_releases >= 7, $sformatf("%0d ACQ releases seen", sample_acq_releases));
  sample_check_power_monitor();
endtask

task automatic sample_push_job(input int unsigned tag);
  reg_write(SAMPLE_JOB_PRN, 32'h3EC | (tag << 16));
  reg_write(SAMPLE_JOB_BINS, 32'h1);
  reg_write(SAMPLE_JOB_SEGMENT, 32'h0001_0100);
  reg_write(SAMPLE_JOB_CONTROL, 32'h4);
  reg_write(SAMPLE_JOB_PUSH, 32'h1);
endtask

task automatic sample_wait_job(input longint unsigned limit, input string what);
  logic [31:0] status;
  longint unsigned start;
  start = cycle;
  do begin
    core_cycles(200);
    reg_read(SAMPLE_ACQ_STATUS, status);
  end while ((status[3:0] != 0 || status[4]) && cycle - start < limit);
  check(status[3:0] == 0 && !status[4], $sformatf("%s: job done within %0d cycles", what, limit));
endtask

task automatic test_top_pwr_job();
  int unsigned delays[$] = '{1, 60, 200};
  logic [31:0] value;
  longint unsigned push_cycle, done_cycle;
  int unsigned acq_rises, snap_rises;
  longint unsigned snap_limit;

  // A longer limit measures when SNAP is released if it is late.
  if (!$value$plusargs("snap_release_limit=%d", snap_limit)) snap_limit = 5000;
  sample_power_on = 1'b1;
  ring_setup(RING_MEAS, SAMPLE_RING_BASE, SAMPLE_RING_SIZE);

  // A fresh-capture job requests both domains and releases them at its end
  foreach (delays[i]) begin
    string what;
    what = $sformatf("job, delay_max %0d", delays[i]);
    acq_pwr.delay_max  = delays[i];
    snap_pwr.delay_max = delays[delays.size() - 1 - i];
    acq_rises  = sample_acq_rises;
    snap_rises = sample_snap_rises;
    sample_push_job(i + 1);
    push_cycle = sample_access_cycle + 1;
    sample_wait_job(60000, what);
    done_cycle = cycle;
    check(sample_acq_rises == acq_rises + 1, {what, ": one ACQ request"});
    check(sample_snap_rises == snap_rises + 1, {what, ": one SNAP request"});
    check(sample_acq_rise_cycle - push_cycle <= 50, {what, ": ACQ requested within 50 cycles of the push"});
    sample_wait_acq(1'b0, 1000 + 4 * delays[i], what);
    sample_wait_snap(1'b0, snap_limit + 4 * delays[i], what);
    core_cycles(10);
    sample_check_status(1'b0, 1'b0, what);
  end

  // ACQ_KEEP holds ACQ after the job, RETAIN holds SNAP
  acq_pwr.delay_max  = 30;
  snap_pwr.delay_max = 30;
  reg_write(SAMPLE_SNAP_CTRL, 32'h4);
  reg_write(SAMPLE_PWR_CTRL, SAMPLE_PWR_CTRL_BASE | 32'h2);
  sample_wait_acq(1'b1, 500, "ACQ_KEEP before a job");
  sample_push_job(9);
  sample_wait_job(60000, "job with ACQ_KEEP and RETAIN");
  core_cycles(5000);
  check(dut.pwr_acq_ready === 1'b1, "ACQ stays on with ACQ_KEEP after the job");
  check(dut.pwr_snap_ready === 1'b1, "SNAP stays on with RETAIN after the job");
  sample_check_status(1'b1, 1'b1, "ACQ_KEEP and RETAIN");
  reg_read(SAMPLE_ACQ_STATUS, value);
  check(value[6], "ACQ_STATUS.SNAP_VALID while retained");
  reg_write(SAMPLE_SNAP_CTRL, 32'h0);
  sample_wait_snap(1'b0, snap_limit, "RETAIN cleared");
  reg_write(SAMPLE_PWR_CTRL, SAMPLE_PWR_CTRL_BASE);
  sample_wait_acq(1'b0, 1000, "ACQ_KEEP cleared");
  core_cycles(10);
  sample_check_status(1'b0, 1'b0, "both released");
  sample_check_power_monitor();
endtask

// ---------------------------------------------------------------------------
// Always-on counter and calibration
// ---------------------------------------------------------------------------
// aon_clk edges since the aon reset was last released
longint unsigned sample_aon_edges = 0;

always @(posedge aon_clk) sample_aon_edges = (aon_rst_n === 1'b1) ? sample_aon_edges + 1 : 0;

// Read TICK_COUNT half a tick after an aon_clk edge, away from its increment.
task automatic sample_read_ticks(output logic [31:0] ticks, output longint unsigned edges);
  @(posedge aon_clk);
  core_cycles(SAMPLE_AON_PERIOD / SAMPLE_CORE_PERIOD / 2);
  edges = sample_aon_edges;
  reg_read(SAMPLE_TICK_COUNT, ticks);
endtask

task automatic sample_check_cal(input int unsigned k, input int unsigned average, input string what);
  logic [31:0] value, status;
  longint unsigned ticks;
  real expected;
  ticks    = longint'(1) << (k + average);
  expected = real'(ticks) * real'(SAMPLE_AON_PERIOD) / real'(SAMPLE_CORE_PERIOD);
  reg_read(SAMPLE_PWR_STATUS, status);
  check(status[8], {what, ": CAL_VALID"});
  reg_read(SAMPLE_CAL_VALUE, value);
  check(real'(value) >= expected - 1.0 && real'(value) <= expected + 1.0,
        $sformatf("%s: CAL_VALUE %0d within one of %0.2f", what, value, expected));
endtask

task automatic test_top_pwr_cal();
  logic [31:0] first, second, value;
  longint unsigned first_edges, second_edges;
  int unsigned settings[$] = '{0, 0, 1, 0, 2, 1};

  // TICK_COUNT follows aon_clk once the aon reset synchronizer has released
  sample_read_ticks(first, first_edges);
  check(first <= first_edges && first + 3 >= first_edges,
        $sformatf("TICK_COUNT %0d after %0d aon_clk edges", first, first_edges));
  repeat (3) @(posedge aon_clk);
  sample_read_ticks(first, first_edges);
  for (int step = 0; step < 8; step++) begin
    sample_read_ticks(second, second_edges);
    check(second - first == second_edges - first_edges,
          $sformatf("TICK_COUNT %0d after %0d, across %0d aon_clk edges", second, first, second_edges - first_edges));
    first       = second;
    first_edges = second_edges;
  end

  // Calibration for several window lengths
  reg_read(SAMPLE_PWR_STATUS, value);
  check(!value[8], "CAL_VALID clear before calibration");
  for (int index = 0; index < settings.size(); index += 2) begin
    int unsigned k, average;
    k       = settings[index];
    average = settings[index + 1];
    reg_write(SAMPLE_PWR_CTRL, 32'h1 | (32'h1 << 8) | (k << 12) | (average << 16));
    repeat (2 * (1 << (k + average)) + 3) @(posedge aon_clk);
    core_cycles(20);
    sample_check_cal(k, average, $sformatf("K %0d AVG %0d", k, average));
  end
  sample_check_time_monitor();
endtask

// An aon reset alone restarts the tick counter and discards the running
// calibration window, while the core keeps its clock and receiver time.
task automatic test_top_aon_reset();
  logic [31:0] ticks, value;
  longint unsigned edges, time_before, time_after;
  int unsigned bad;

  reg_write(SAMPLE_PWR_CTRL, 32'h1 | (32'h1 << 8) | (32'h2 << 12));
  repeat (14) @(posedge aon_clk);
  core_cycles(20);
  sample_check_cal(2, 0, "before the aon reset");
  sample_read_ticks(ticks, edges);
  check(ticks >= 10, $sformatf("TICK_COUNT %0d before the aon reset", ticks));

  // Reset in the middle of a window
  repeat (2) @(posedge aon_clk);
  core_cycles(700);
  sample_read_time(time_before);
  aon_rst_n = 1'b0;
  core_cycles(3000);
  check(core_clk_req === 1'b1, "core_clk_req high during the aon reset");
  aon_rst_n = 1'b1;
  sample_read_time(time_after);
  check(time_after >= time_before + 3000 / 5, "receiver time runs through the aon reset");
  sample_read_ticks(ticks, edges);
  check(ticks <= edges && ticks + 3 >= edges,
        $sformatf("TICK_COUNT %0d restarted, %0d edges after the release", ticks, edges));

  // Every value seen after the reset is a whole window
  bad = 0;
  for (int poll = 0; poll < 60; poll++) begin
    real expected;
    core_cycles(600);
    reg_read(SAMPLE_CAL_VALUE, value);
    expected = 4.0 * real'(SAMPLE_AON_PERIOD) / real'(SAMPLE_CORE_PERIOD);
    if (real'(value) < expected - 1.0 || real'(value) > expected + 1.0) begin
      bad++;
      $display("[%0t] CAL_VALUE %0d after the aon reset, expected %0.2f", $time, value, expected);
    end
    check(core_clk_req === 1'b1, "core_clk_req stays high");
  end
  check_eq(bad, 0, "CAL_VALUE reads outside one count after the aon reset");
  sample_check_cal(2, 0, "after the aon reset");
  sample_check_time_monitor();
endtask

// ---------------------------------------------------------------------------
// Clock-gate counters
// ---------------------------------------------------------------------------
longint unsigned sample_eng_on[2] = '{0, 0};

always @(posedge core_clk) begin
  if (dut.pwr_eng_clk_en[0] === 1'b1) sample_eng_on[0]++;
  if (dut.pwr_eng_clk_en[1] === 1'b1) sample_eng_on[1]++;
end

task automatic sample_check_counters(input longint unsigned clear_cycle, input longint unsigned eng_at_clear[2],
                                     input bit gating, input string what);
  logic [31:0] cycles, first, second, eng[2];
  longint unsigned read_cycle, first_cycle;

  reg_read(SAMPLE_CYCLE_COUNT, cycles);
  read_cycle = cycle;
  check(cycles + 3 >= read_cycle - clear_cycle && cycles <= read_cycle - clear_cycle + 3,
        $sformatf("%s: CYCLE_COUNT %0d, %0d cycles after COUNT_CLEAR", what, cycles, read_cycle - clear_cycle));
  reg_read(SAMPLE_ENG0_ON, eng[0]);
  reg_read(SAMPLE_ENG1_ON, eng[1]);
  for (int engine = 0; engine < 2; engine++) begin
    longint unsigned seen;
    seen = sample_eng_on[engine] - eng_at_clear[engine];
    check(eng[engine] + 8 >= seen && eng[engine] <= seen + 8,
          $sformatf("%s: ENG%0d_ON %0d against %0d enabled cycles probed", what, engine, eng[engine], seen));
    if (gating)
      check(eng[engine] * 100 <= cycles, $sformatf("%s: ENG%0d_ON %0d of %0d cycles with no channel", what, engine,
                                                     eng[engine], cycles));
    else
      check(eng[engine] + 16 >= cycles, $sformatf("%s: ENG%0d_ON %0d of %0d cycles with GATE_EN 0", what, engine,
                                                  eng[engine], cycles));
  end

  // Back-to-back reads step by the cycles between them
  reg_read(SAMPLE_CYCLE_COUNT, first);
  first_cycle = cycle;
  core_cycles($urandom_range(0, 40));
  reg_read(SAMPLE_CYCLE_COUNT, second);
  check_eq(second - first, cycle - first_cycle, {what, ": CYCLE_COUNT step between two reads"});
endtask

task automatic test_top_pwr_counters();
  logic [31:0] value;
  longint unsigned clear_cycle;
  longint unsigned eng_at_clear[2];

  reg_read(SAMPLE_COUNT_CLEAR, value);
  check_eq(value, 0, "COUNT_CLEAR reads 0");
  for (int round = 0; round < 2; round++) begin
    bit gating;
    gating = (round == 0);
    reg_write(SAMPLE_PWR_CTRL, gating ? SAMPLE_PWR_CTRL_BASE : SAMPLE_PWR_CTRL_BASE & ~32'h1);
    core_cycles(10);
    reg_write(SAMPLE_COUNT_CLEAR, 32'h1);
    clear_cycle  = cycle;
    eng_at_clear = sample_eng_on;
    core_cycles(30000 + $urandom_range(0, 999));
    sample_check_counters(clear_cycle, eng_at_clear, gating, gating ? "GATE_EN 1" : "GATE_EN 0");
  end
  reg_write(SAMPLE_PWR_CTRL, SAMPLE_PWR_CTRL_BASE);
  reg_write(SAMPLE_COUNT_CLEAR, 32'h0);
  reg_read(SAMPLE_CYCLE_COUNT, value);
  check(value <= 4, $sformatf("CYCLE_COUNT %0d just after COUNT_CLEAR", value));
  reg_read(SAMPLE_ENG0_ON, value);
  check_eq(value, 0, "ENG0_ON after COUNT_CLEAR with gating on");
  reg_read(SAMPLE_ENG1_ON, value);
  check_eq(value, 0, "ENG1_ON after COUNT_CLEAR with gating on");
endtask

// ---------------------------------------------------------------------------
// Dispatch
// ---------------------------------------------------------------------------
task automatic run_sample_test(input string name, output bit known);
  sample_stream_t setup;
  setup = sample_stream_default();
  known = 1'b1;
  case (name)
    "top_fe_two_bit": sample_stream_test(name, setup);
    "top_fe_one_bit": begin
      setup.bits    = 1;
      setup.fe_ctrl = 32'h0005_0300;
      sample_stream_test(name, setup);
    end
    "top_fe_one_bit_mode": begin
      setup.fe_ctrl   = 32'h0006_020E;
      setup.blank_cfg = 32'h0000_0100;
      sample_stream_test(name, setup);
    end
    "top_fe_mix_up": begin
      setup.intermediate = "minus";
      setup.fe_ctrl      = 32'h0009_0703;
      sample_stream_test(name, setup);
    end
    "top_fe_mix_down": begin
      setup.intermediate = "plus";
      setup.fe_ctrl      = 32'h000B_0505;
      sample_stream_test(name, setup);
    end
    "top_fe_blank": begin
      setup.preset     = "blank_pulses";
      setup.ms         = 3.0;
      setup.fe_ctrl    = 32'h000A_0609;
      setup.blank_cfg  = 32'h00C8_1A1F;
      setup.agc_window = 5000;
      sample_stream_test(name, setup);
    end
    "top_fe_blank_single": begin
      setup.fe_ctrl   = 32'h000A_060B;
      setup.blank_cfg = 32'h0000_0100;
      sample_stream_test(name, setup);
    end
    "top_fe_blank_hold": begin
      setup.preset    = "blank_pulses";
      setup.ms        = 3.0;
      setup.fe_ctrl   = 32'h000A_060D;
      setup.blank_cfg = 32'h0BB8_1110;
      sample_stream_test(name, setup);
    end
    "top_fe_gap": begin
      setup.preset    = "gaps";
      setup.ms        = 3.0;
      setup.fe_ctrl   = 32'h0009_0501;
      setup.gap_after = 13000;
      setup.gap_edges = 37;
      sample_stream_test(name, setup);
    end
    "top_fe_reset": begin
      setup.reset_after  = 15000;
      setup.reset_cycles = 63;
      sample_stream_test(name, setup);
    end
    "top_rxtime": test_top_rxtime();
    "top_pps": test_top_pps();
    "top_timemark": test_top_timemark();
    "top_pwr_keep": test_top_pwr_keep();
    "top_pwr_job": test_top_pwr_job();
    "top_pwr_cal": test_top_pwr_cal();
    "top_aon_reset": test_top_aon_reset();
    "top_pwr_counters": test_top_pwr_counters();
    default: known = 1'b0;
  endcase
  if (known) $display("cycles used: %0d", cycle);
endtask
