// =============================================================================
// tests_trk.svh : top-level tests, trk area
// =============================================================================

`include "mnm_tb_fw_loop.svh"

// ---------------------------------------------------------------------------
// Registers and fields
// ---------------------------------------------------------------------------
localparam logic [11:0] TRK_CTRL            = 12'h004;
localparam logic [11:0] TRK_FE_GAPS         = 12'h05C;
localparam logic [11:0] TRK_FE_START_LO     = 12'h068;
localparam logic [11:0] TRK_MEAS_CTRL       = 12'h088;
localparam logic [11:0] TRK_MEAS_COUNT      = 12'h08C;
localparam logic [11:0] TRK_CYCLE_COUNT     = 12'h0D0;
localparam logic [11:0] TRK_ENG0_ON         = 12'h0D4;
localparam logic [11:0] TRK_ENG1_ON         = 12'h0D8;
localparam logic [11:0] TRK_COUNT_CLEAR     = 12'h0DC;
localparam logic [11:0] TRK_PWR_CTRL        = 12'h0C0;
localparam logic [11:0] TRK_PWR_STATUS      = 12'h0C4;
localparam logic [11:0] TRK_JOB_PRN         = 12'h100;
localparam logic [11:0] TRK_JOB_PUSH        = 12'h11C;
localparam logic [11:0] TRK_SNAP_CTRL       = 12'h128;
localparam logic [11:0] TRK_SNAP_T0_LO      = 12'h134;
localparam logic [11:0] TRK_SNAP_T0_HI      = 12'h138;
localparam logic [11:0] TRK_CH_PRN          = 12'h200;
localparam logic [11:0] TRK_CH_CODE_RATE    = 12'h20C;
localparam logic [11:0] TRK_CH_CARR_FREQ    = 12'h214;
localparam logic [11:0] TRK_CH_COMMIT       = 12'h220;
localparam logic [11:0] TRK_CH_STATUS       = 12'h224;
localparam logic [11:0] TRK_CH_ENABLED      = 12'h228;
localparam logic [11:0] TRK_CH_COMMIT_BLOCK = 12'h22C;
localparam logic [11:0] TRK_MRING_WPTR      = 12'h30C;
localparam logic [11:0] TRK_MRING_STATUS    = 12'h314;
localparam logic [11:0] TRK_MRING_DROPS     = 12'h318;

localparam logic [31:0]     TRK_RING_BASE     = 32'h2000_0000;
localparam longint unsigned TRK_BLOCK_SLOTS   = 256;
localparam int unsigned     TRK_COMMIT_LIMIT  = 2 * 1280;
localparam int unsigned     TRK_POLL_CYCLES   = 400;
localparam longint unsigned TRK_REPORT_SLOTS  = 50 * 16368;
localparam int unsigned     TRK_STREAM_MAX    = 1 << 22;
localparam int unsigned     TRK_KIND_FULL     = 0;
localparam int unsigned     TRK_KIND_RATE     = 1;
localparam real             TRK_ENABLE_TARGET = 25.0;

// Search and conversion of the ACQ records
localparam int unsigned     TRK_ACQ_BINS       = 41;
localparam real             TRK_ACQ_STEP_HZ    = 250.0;
localparam int unsigned     TRK_ACQ_SEGMENT    = 2046;
localparam int unsigned     TRK_ACQ_SEGMENTS   = 4;
localparam int unsigned     TRK_ACQ_COARSE     = 'h180;
localparam int unsigned     TRK_ACQ_WORDS      = 7;
localparam longint unsigned TRK_ACQ_LIMIT      = 14_000_000;
localparam int unsigned     TRK_ACQ_POLL       = 1000;
localparam real             TRK_ACQ_CODE_LIMIT = 0.75;
localparam real             TRK_ACQ_FREQ_LIMIT = TRK_ACQ_STEP_HZ + 10.0;
localparam real             TRK_SNAP_RATE_HZ   = 2.046e6;
localparam real             TRK_SAMPLE_RATE_HZ = 4.092e6;
localparam real             TRK_SLOT_RATE_HZ   = 16.368e6;
localparam real             TRK_CHIP_RATE_HZ   = 1.023e6;
localparam real             TRK_L1_HZ          = 1575.42e6;
localparam real             TRK_CODE_CHIPS     = 1023.0;
localparam real             TRK_TWO_32         = 4294967296.0;

// ---------------------------------------------------------------------------
// Test state
// ---------------------------------------------------------------------------
typedef logic [31:0] trk_program_t[8];

string           trk_dir;
string           trk_case;
longint unsigned trk_settings[string];
trk_program_t    trk_programs[int][longint unsigned];
longint unsigned trk_intended[int];
logic [63:0]     trk_carrier_bits[int];
int              trk_channel_order[$];
record_words_t   trk_records[$];
int unsigned     trk_ring_size;
int unsigned     trk_rptr;
int              trk_commit_log;
longint unsigned trk_fe_edges = 0;

always @(posedge fe_clk) trk_fe_edges <= trk_fe_edges + 1;

// Tracking samples at the sample path output against the model stream
logic [3:0]      trk_stream[TRK_STREAM_MAX];
longint unsigned trk_stream_length = 0;
longint unsigned trk_probe_first = '1;
longint unsigned trk_probe_count = 0;
longint unsigned trk_probe_errors = 0;

always @(posedge core_clk) begin
  if (dut.fe_trk_sample.valid) begin
    longint unsigned index;
    index = longint'(dut.fe_trk_index);
    if (index >= trk_probe_first && index < trk_stream_length) begin
      trk_probe_count <= trk_probe_count + 1;
      if (dut.fe_trk_sample.sample != trk_stream[index[21:0]]) begin
        if (trk_probe_errors < 5) begin
          $display("[%0t] ERROR tracking sample %0d is %h, model %h", $time, index, dut.fe_trk_sample.sample,
                   trk_stream[index[21:0]]);
        end
        trk_probe_errors <= trk_probe_errors + 1;
      end
    end
  end
end

// Engine gate-on cycles seen at the interconnect, for ENG0_ON and ENG1_ON
longint unsigned trk_gate_on[NUM_ENGINES];
longint unsigned trk_gate_cycles = 0;

always @(posedge core_clk) begin
  trk_gate_cycles <= trk_gate_cycles + 1;
  for (int e = 0; e < NUM_ENGINES; e++) trk_gate_on[e] <= trk_gate_on[e] + dut.pwr_eng_clk_en[e];
end

// ---------------------------------------------------------------------------
// Model and files
// ---------------------------------------------------------------------------
function automatic longint unsigned trk_time();
  return longint'(dut.tbase_rxtime);
endfunction

task automatic trk_model(input string arguments, input string what, input string script = "dv/tb/trkeng/trk_case.py");
  int status;
  status = $system({"python3 ", script, " ", arguments});
  check(status == 0, $sformatf("%s failed with status %0d", what, status));
endtask

task automatic trk_prepare(input string name, input string script = "dv/tb/trkeng/trk_case.py");
  int    fd;
  string key;
  longint unsigned value;
  if (!$value$plusargs("case=%s", trk_case)) trk_case = {"dv/tests/cases/", name, ".txt"};
  if (!$value$plusargs("work=%s", trk_dir)) trk_dir = {"build/tests/trk/", name};
  void'($system({"mkdir -p ", trk_dir, " && rm -f ", trk_dir, "/*.log ", trk_dir, "/ring.hex ", trk_dir, "/loop_start.txt"}));
  trk_model({"top-prep --case ", trk_case, " --out ", trk_dir}, "stimulus preparation", script);

  fd = $fopen({trk_dir, "/top.txt"}, "r");
  check(fd != 0, "top.txt written by the model");
  if (fd == 0) return;
  while ($fscanf(fd, "%s %d\n", key, value) == 2) trk_settings[key] = value;
  $fclose(fd);

  // Programs for a few candidate blocks per channel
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

  fd = $fopen({trk_dir, "/loop_init.txt"}, "r");
  if (fd != 0) begin
    int              channel;
    longint unsigned block;
    logic [63:0]     bits;
    while ($fscanf(fd, "%d %d %h\n", channel, block, bits) == 3) trk_carrier_bits[channel] = bits;
    $fclose(fd);
  end

  // One byte per sample in the binary copy gives the length
  trk_stream_length = 0;
  fd = $fopen({trk_dir, "/tracking.bin"}, "rb");
  if (fd != 0) begin
    void'($fseek(fd, 0, 2));
    trk_stream_length = $ftell(fd);
    $fclose(fd);
  end
  check(trk_stream_length > 0 && trk_stream_length <= TRK_STREAM_MAX,
        $sformatf("model stream of %0d samples", trk_stream_length));
  if (trk_stream_length > 0 && trk_stream_length <= TRK_STREAM_MAX) $readmemh({trk_dir, "/tracking.hex"}, trk_stream);
  check(fe_player.load({trk_dir, "/stimulus.bin"}) > 0, "sky file loaded");
  trk_commit_log = $fopen({trk_dir, "/commits.log"}, "w");
  check(trk_commit_log != 0, "commit log opened");
endtask

task automatic trk_wait_slot(input longint unsigned slot);
  while (trk_time() < slot) @(posedge core_clk);
endtask

// ---------------------------------------------------------------------------
// Front end
// ---------------------------------------------------------------------------
// A short burst of the file locates the fixed relation between fe_clk edges
// and slots (FE_GAPS is the slot of the first valid entry), then the file
// proper starts at the edge that puts its first byte in slot time_start.
task automatic trk_start_sky();
  logic [31:0]     value;
  logic [31:0]     again;
  longint unsigned first_edge;
  longint unsigned stop_edge;
  longint unsigned start_edge;
  longint          edge_to_slot;
  longint unsigned time_start;
  longint unsigned burst;
  time_start = trk_settings["time_start"];
  burst      = trk_settings["dummy_slots"];
  ring_setup(RING_MEAS, TRK_RING_BASE, trk_settings["ring_size"]);
  trk_ring_size = trk_settings["ring_size"];
  trk_rptr      = 0;
  reg_write(TRK_CTRL, 32'h1);
  do begin
    core_cycles(50);
    reg_read(TRK_FE_START_LO, value);
  end while (value == 0);

  @(negedge fe_clk);
  first_edge = trk_fe_edges;
  fe_player.start();
  repeat (burst / 2) @(posedge fe_clk);
  reg_read(TRK_FE_GAPS, value);
  core_cycles(200);
  reg_read(TRK_FE_GAPS, again);
  check_eq(again, value, "FE_GAPS steady while the file plays");
  while (trk_fe_edges < first_edge + burst) @(negedge fe_clk);
  stop_edge = trk_fe_edges;
  fe_player.stop();
  edge_to_slot = longint'(value) - longint'(first_edge);

  start_edge = longint'(time_start) - edge_to_slot;
  check(start_edge > trk_fe_edges + 16, $sformatf("time_start %0d already passed", time_start));
  while (trk_fe_edges < start_edge) @(negedge fe_clk);
  fe_player.start();
  trk_probe_first = time_start / 4 + 1;

  trk_wait_slot(time_start + 64);
  reg_read(TRK_FE_GAPS, value);
  check_eq(value, time_start - (stop_edge - first_edge), "FE_GAPS once the file plays from time_start");
endtask

// ---------------------------------------------------------------------------
// Channel commits
// ---------------------------------------------------------------------------
task automatic trk_wait_no_pending();
  logic [31:0] status;
  int unsigned polls = 0;
  do begin
    reg_read(TRK_CH_STATUS, status);
    polls++;
  end while (status[0] && polls < TRK_COMMIT_LIMIT);
  check(!status[0], "commit still pending");
endtask

task automatic trk_commit(input int channel, input int unsigned kind, input trk_program_t regs,
                          output longint unsigned block);
  logic [31:0]     status;
  longint unsigned written;
  longint unsigned started;
  trk_wait_no_pending();
  if (kind == TRK_KIND_FULL) begin
    for (int r = 0; r < 8; r++) reg_write(TRK_CH_PRN + 12'(4 * r), regs[r]);
  end else begin
    reg_write(TRK_CH_CODE_RATE, regs[3]);
    reg_write(TRK_CH_CARR_FREQ, regs[5]);
  end
  written = trk_time();
  started = cycle;
  reg_write(TRK_CH_COMMIT, {22'h0, kind[1:0], 3'h0, channel[4:0]});
  do reg_read(TRK_CH_STATUS, status); while (status[0] && cycle < started + 2 * TRK_COMMIT_LIMIT);
  check(cycle <= started + TRK_COMMIT_LIMIT + 8,
        $sformatf("commit to channel %0d took %0d cycles", channel, cycle - started));
  reg_read(TRK_CH_COMMIT_BLOCK, status);
  block = status;
  $fdisplay(trk_commit_log, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", block, channel, kind, regs[0],
            regs[1], regs[2], regs[3], regs[4], regs[5], regs[6], regs[7], written);
endtask

// FULL commits in the fill of the block they were computed for. A commit
// that lands elsewhere is repeated for the block after the current one.
task automatic trk_program_channels(input bit service);
  foreach (trk_channel_order[i]) begin
    int              channel;
    longint unsigned block;
    longint unsigned target;
    channel = trk_channel_order[i];
    target  = trk_intended[channel];
    for (int attempt = 0; attempt < 2; attempt++) begin
      if (trk_time() + 8 > target * TRK_BLOCK_SLOTS) target = trk_time() / TRK_BLOCK_SLOTS + 1;
      if (!trk_programs[channel].exists(target)) begin
        check(0, $sformatf("no regs of channel %0d for block %0d", channel, target));
        break;
      end
      while (trk_time() < target * TRK_BLOCK_SLOTS + 8) begin
        if (service) trk_ring_poll();
        core_cycles(50);
      end
      trk_commit(channel, TRK_KIND_FULL, trk_programs[channel][target], block);
      if (block == target) break;
      $display("[%0t] channel %0d: FULL commit for block %0d took effect at block %0d", $time, channel, target,
               block);
      target = block + 2;
    end
    if (trk_carrier_bits.exists(channel)) fw_loop_start(channel, $bitstoreal(trk_carrier_bits[channel]));
  end
endtask

// ---------------------------------------------------------------------------
// Measurement ring and the firmware loops
// ---------------------------------------------------------------------------
function automatic int trk_field16(input logic [31:0] word, input int lsb);
  logic signed [15:0] value;
  value = word[lsb+:16];
  return int'(value);
endfunction

// The ring poll and the loop updates behind it are called from many places.
// They run as a class method, which is compiled once and out of line, where
// a module task would be inlined at every call.
class trk_ring_poller;
  task poll();
    logic [31:0] wptr;
    bit          moved = 1'b0;
    reg_read(TRK_MRING_WPTR, wptr);
    while (trk_rptr != wptr) begin
      record_words_t words;
      for (int w = 0; w < 8; w++) words[w] = axi_mem.read_word(TRK_RING_BASE + 32 * trk_rptr + 4 * w);
      trk_records.push_back(words);
      trk_rptr = (trk_rptr + 1 == trk_ring_size) ? 0 : trk_rptr + 1;
      moved    = 1'b1;
      if (words[0][7:0] == 8'h02 && fw_loops[words[0][12:8]].active) trk_close_loop(words);
    end
    if (moved) reg_write(RING_MEAS + 12'h08, trk_rptr);
  endtask
endclass

trk_ring_poller trk_poller = new();

task automatic trk_ring_poll();
  trk_poller.poll();
endtask

task automatic trk_close_loop(input record_words_t disc);
  int              channel;
  logic [31:0]     carr_freq;
  logic [31:0]     code_rate;
  trk_program_t    regs;
  longint unsigned block;
  channel = disc[0][12:8];
  fw_loop_update(channel, trk_field16(disc[2], 0), trk_field16(disc[2], 16), disc[0][13], trk_field16(disc[3], 0),
                 carr_freq, code_rate);
  foreach (regs[r]) regs[r] = '0;
  regs[3] = code_rate;
  regs[5] = carr_freq;
  trk_commit(channel, TRK_KIND_RATE, regs, block);
endtask

task automatic trk_service(input longint unsigned until_slot);
  longint unsigned report_slot;
  report_slot = trk_time() + TRK_REPORT_SLOTS;
  while (trk_time() < until_slot) begin
    trk_ring_poll();
    core_cycles(TRK_POLL_CYCLES);
    if (trk_time() >= report_slot) begin
      $display("[%0t] trk: receiver time %0d ms, %0d records", $time, trk_time() / 16368, trk_records.size());
      $fflush();
      report_slot += TRK_REPORT_SLOTS;
    end
  end
endtask

task automatic trk_enable_measurements();
  int              fd;
  longint unsigned write_start;
  longint unsigned write_end;
  trk_service(trk_settings["meas_write"]);
  write_start = trk_time();
  reg_write(TRK_MEAS_CTRL, {16'(trk_settings["period_ms"]), 15'h0, 1'b1});
  write_end = trk_time();
  fd = $fopen({trk_dir, "/meas.log"}, "w");
  $fdisplay(fd, "%0d %0d", write_start, write_end);
  $fclose(fd);
endtask

// Drain the ring, check that nothing was dropped, and hand the run to the model.
task automatic trk_finish();
  int          fd;
  int unsigned headers;
  logic [31:0] value;
  trk_ring_poll();
  reg_read(TRK_MRING_DROPS, value);
  check_eq(value, 0, "MRING_DROPS");
  reg_read(TRK_MRING_STATUS, value);
  check_eq(value[4:1], 0, "MRING_STATUS error and drop flags");

  // The epoch whose records are still on their way may be counted already
  headers = 0;
  foreach (trk_records[i]) headers += (trk_records[i][0][7:0] == 8'h03);
  reg_read(TRK_MEAS_COUNT, value);
  check(value >= headers && value <= headers + 1, $sformatf("MEAS_COUNT %0d with %0d MEAS_HDR records in the ring",
                                                            value, headers));
  check(trk_probe_count > 0, "no tracking sample compared with the model stream");
  check(trk_probe_errors == 0, $sformatf("%0d of %0d tracking samples differ from the model stream",
                                         trk_probe_errors, trk_probe_count));
  $fclose(trk_commit_log);
  fd = $fopen({trk_dir, "/ring.hex"}, "w");
  foreach (trk_records[i]) begin
    $fdisplay(fd, "%08h %08h %08h %08h %08h %08h %08h %08h", trk_records[i][0], trk_records[i][1],
              trk_records[i][2], trk_records[i][3], trk_records[i][4], trk_records[i][5], trk_records[i][6],
              trk_records[i][7]);
  end
  $fclose(fd);
  $display("trk: %0d records from the measurement ring, %0d tracking samples compared", trk_records.size(),
           trk_probe_count);
  trk_model({"top-check --dir ", trk_dir}, "comparison with the model");
endtask

// ---------------------------------------------------------------------------
// Measurements of 24 channels against the model
// ---------------------------------------------------------------------------
task automatic test_top_trk_meas24();
  trk_prepare("top_trk_meas24");
  trk_start_sky();
  trk_program_channels(1'b1);
  trk_enable_measurements();
  trk_service(trk_settings["end_slot"]);
  trk_finish();
endtask

// ---------------------------------------------------------------------------
// Acquisition by the firmware
// ---------------------------------------------------------------------------
typedef struct {
  int unsigned     tag;
  int unsigned     phase;
  int unsigned     bin;
  int unsigned     snapshot;
  real             doppler_hz;
  real             chip_rate_hz;
  longint unsigned t0;
} trk_acquired_t;

trk_acquired_t trk_acquired[int];

function automatic int unsigned trk_acq_bins();
  return trk_settings.exists("acq_bins") ? int'(trk_settings["acq_bins"]) : TRK_ACQ_BINS;
endfunction

function automatic longint trk_acq_step_word();
  return longint'($floor(TRK_ACQ_STEP_HZ * TRK_TWO_32 / TRK_SNAP_RATE_HZ + 0.5));
endfunction

// ACQ records of the jobs, collected from the ring
task automatic trk_wait_acq_records(input int count, output bit complete);
  longint unsigned started;
  int              found;
  started = cycle;
  do begin
    trk_ring_poll();
    found = 0;
    foreach (trk_records[i]) found += (trk_records[i][0][7:0] == 8'h05);
    if (found < count) core_cycles(TRK_ACQ_POLL);
  end while (found < count && cycle - started < TRK_ACQ_LIMIT);
  check(found == count, $sformatf("%0d ACQ records within %0d cycles, %0d seen", count, TRK_ACQ_LIMIT, found));
  complete = (found == count);
endtask

// One exhaustive job per satellite on a snapshot captured now, with four
// noncoherent 1 ms segments in 250 Hz bins and detection at 1.5 times the
// fifth peak. The weakest satellite (44 dB-Hz) then stands clear of the
// noise peaks of 84,000 cells. The ACQ domain is powered only while the
// jobs run, which PWR_STATUS shows.
task automatic trk_acquire();
  logic [31:0]     value;
  logic [31:0]     job[TRK_ACQ_WORDS];
  logic [31:0]     t0_low;
  logic [31:0]     t0_high;
  longint unsigned t0;
  bit              complete;
  reg_read(TRK_PWR_CTRL, value);
  check(value[0] && !value[1], $sformatf("PWR_CTRL 0x%08h has GATE_EN set and ACQ_KEEP clear", value));
  reg_read(TRK_PWR_STATUS, value);
  check_eq(value[1:0], 2'b00, "ACQ domain off before the search");

  reg_write(TRK_SNAP_CTRL, 32'h1);
  foreach (trk_channel_order[i]) begin
    int channel;
    channel = trk_channel_order[i];
    job[0] = {8'h0, 8'(i), 6'h0, trk_programs[channel][trk_intended[channel]][0][9:0]};
    job[1] = 32'h0;
    job[2] = 32'(trk_acq_step_word());
    job[3] = 32'(trk_acq_bins());
    job[4] = {8'h0, 8'(TRK_ACQ_SEGMENTS), 1'b0, 15'(TRK_ACQ_SEGMENT)};
    job[5] = 32'h0;
    job[6] = {16'h0200, 16'(TRK_ACQ_COARSE)};
    for (int w = 0; w < TRK_ACQ_WORDS; w++) reg_write(TRK_JOB_PRN + 12'(4 * w), job[w]);
    reg_write(TRK_JOB_PUSH, 32'h1);
  end
  reg_read(TRK_PWR_STATUS, value);
  check_eq(value[0], 1'b1, "ACQ power requested while jobs are queued");

  trk_wait_acq_records(trk_channel_order.size(), complete);
  reg_read(TRK_SNAP_T0_LO, t0_low);
  reg_read(TRK_SNAP_T0_HI, t0_high);
  t0 = {t0_high[15:0], t0_low};
  core_cycles(TRK_ACQ_POLL);
  reg_read(TRK_PWR_STATUS, value);
  check_eq(value[1:0], 2'b00, "ACQ domain off after the search");
  if (!complete) return;

  // Snapshot time from the EVENT CAPTURE record of the snapshot searched
  foreach (trk_records[i]) begin
    record_words_t words;
    words = trk_records[i];
    if (words[0][7:0] == 8'h05) begin
      trk_acquired_t result;
      int            status;
      real           doppler_word;
      status               = words[0][15:13];
      result.tag           = words[0][23:16];
      result.phase         = words[1][10:0];
      result.bin           = words[1][18:11];
      result.snapshot      = words[2][7:0];
      result.t0            = '1;
      doppler_word         = real'(longint'(result.bin) - longint'(trk_acq_bins() / 2)) * real'(trk_acq_step_word());
      result.doppler_hz    = doppler_word * TRK_SNAP_RATE_HZ / TRK_TWO_32;
      result.chip_rate_hz  = TRK_CHIP_RATE_HZ * (1.0 + result.doppler_hz / TRK_L1_HZ);
      foreach (trk_records[j]) begin
        if (trk_records[j][0][7:0] == 8'h06 && trk_records[j][1][7:0] == 8'h02 &&
            trk_records[j][4][7:0] == result.snapshot) begin
          result.t0 = {trk_records[j][3][15:0], trk_records[j][2]};
        end
      end
      check(status == 0, $sformatf("job %0d status %0d, detected expected", result.tag, status));
      check(result.t0 != '1, $sformatf("EVENT CAPTURE of snapshot %0d in the ring", result.snapshot));
      check_eq(result.t0, t0, "snapshot time in EVENT CAPTURE against SNAP_T0");
      check(!trk_acquired.exists(result.tag), $sformatf("one ACQ record for job %0d", result.tag));
      trk_acquired[result.tag] = result;
    end
  end
endtask

// Channel program at the centre of sample 64 x block. The snapshot sample
// m sums slots t0 + 8m to t0 + 8m + 7, and code phase tau aligns half chip
// m + tau with it, so the code is at tau / 2 chips at slot t0.
function automatic trk_program_t trk_acq_program(input int channel, input trk_acquired_t result,
                                                 input longint unsigned block);
  trk_program_t regs;
  real          slot;
  real          chips;
  real          chip;
  slot  = real'(block) * real'(TRK_BLOCK_SLOTS) + 1.5;
  chips = real'(result.phase) / 2.0 + (slot - real'(result.t0)) * result.chip_rate_hz / TRK_SLOT_RATE_HZ;
  chips = chips - TRK_CODE_CHIPS * $floor(chips / TRK_CODE_CHIPS);
  chip  = $floor(chips);
  regs  = trk_programs[channel][trk_intended[channel]];
  regs[1] = 32'(longint'(chip));
  regs[2] = 32'(longint'($floor((chips - chip) * TRK_TWO_32)));
  regs[3] = fw_word(result.chip_rate_hz);
  regs[4] = 32'h0;
  regs[5] = fw_word(result.doppler_hz);
  return regs;
endfunction

// The acquired code and Doppler against the truth at the intended block
task automatic trk_check_acquired(input int channel, input trk_acquired_t result);
  trk_program_t    mine;
  trk_program_t    truth;
  real             code_error;
  real             freq_error;
  longint unsigned block;
  block      = trk_intended[channel];
  mine       = trk_acq_program(channel, result, block);
  truth      = trk_programs[channel][block];
  code_error = (real'(mine[1]) + real'(mine[2]) / TRK_TWO_32) - (real'(truth[1]) + real'(truth[2]) / TRK_TWO_32);
  code_error = code_error - TRK_CODE_CHIPS * $floor(code_error / TRK_CODE_CHIPS + 0.5);
  freq_error = result.doppler_hz - real'($signed(truth[5])) * TRK_SAMPLE_RATE_HZ / TRK_TWO_32;
  $display("figure: channel %0d acquired at phase %0d, bin %0d: code error %.3f chip, Doppler error %.1f Hz", channel,
           result.phase, result.bin, code_error, freq_error);
  check((code_error < 0 ? -code_error : code_error) <= TRK_ACQ_CODE_LIMIT,
        $sformatf("channel %0d: acquired code error %.3f chip, limit %.2f", channel, code_error, TRK_ACQ_CODE_LIMIT));
  check((freq_error < 0 ? -freq_error : freq_error) <= TRK_ACQ_FREQ_LIMIT,
        $sformatf("channel %0d: acquired Doppler error %.1f Hz, limit %.0f", channel, freq_error, TRK_ACQ_FREQ_LIMIT));
endtask

// FULL commits from the ACQ records, each for the block being filled, and
// repeated for a later block if it lands elsewhere. The start frequency of
// each firmware loop goes to the model.
task automatic trk_program_acquired();
  int fd;
  fd = $fopen({trk_dir, "/loop_start.txt"}, "w");
  check(fd != 0, "loop start file opened");
  foreach (trk_channel_order[i]) begin
    int              channel;
    longint unsigned target;
    longint unsigned block;
    channel = trk_channel_order[i];
    if (!trk_acquired.exists(i)) continue;
    trk_check_acquired(channel, trk_acquired[i]);
    target = trk_time() / TRK_BLOCK_SLOTS + 1;
    for (int attempt = 0; attempt < 2; attempt++) begin
      if (trk_time() + 8 > target * TRK_BLOCK_SLOTS) target = trk_time() / TRK_BLOCK_SLOTS + 1;
      while (trk_time() < target * TRK_BLOCK_SLOTS + 8) begin
        trk_ring_poll();
        core_cycles(50);
      end
      trk_commit(channel, TRK_KIND_FULL, trk_acq_program(channel, trk_acquired[i], target), block);
      if (block == target) break;
      $display("[%0t] channel %0d: FULL commit for block %0d took effect at block %0d", $time, channel, target,
               block);
      target = block + 2;
    end
    fw_loop_start(channel, trk_acquired[i].doppler_hz);
    $fdisplay(fd, "%0d %0d", channel, $realtobits(trk_acquired[i].doppler_hz));
  end
  $fclose(fd);
  $fflush();
endtask

// ---------------------------------------------------------------------------
// Four satellites acquired and tracked by the firmware loops
// ---------------------------------------------------------------------------
task automatic test_top_trk_track4();
  trk_prepare("top_trk_track4");
  trk_start_sky();
  trk_acquire();
  trk_program_acquired();
  trk_enable_measurements();
  trk_service(trk_settings["end_slot"]);
  trk_finish();
endtask

// ---------------------------------------------------------------------------
// Engine clock-enable fraction
// ---------------------------------------------------------------------------
task automatic trk_enable_fraction(input string name, input int channels, input bit limit);
  logic [31:0]     cycles;
  logic [31:0]     on[NUM_ENGINES];
  longint unsigned seen_cycles;
  longint unsigned seen_on[NUM_ENGINES];
  longint unsigned base_cycles;
  longint unsigned base_on[NUM_ENGINES];
  longint unsigned window;
  logic [31:0]     enabled;
  logic [31:0]     value;
  real             fraction[NUM_ENGINES];
  trk_prepare(name);
  trk_start_sky();
  trk_program_channels(1'b0);
  reg_read(TRK_CH_ENABLED, enabled);
  check_eq($countones(enabled), channels, "channels enabled");

  // A RATE commit to a disabled channel is refused and changes nothing
  if (channels < NUM_CHANNELS) begin
    bit refused;
    int idle;
    idle = 0;
    while (enabled[idle]) idle++;
    apb_write(TRK_CH_COMMIT, {22'h0, 2'(TRK_KIND_RATE), 3'h0, 5'(idle)}, refused);
    check(refused, $sformatf("RATE commit to disabled channel %0d accepted", idle));
    reg_read(TRK_CH_ENABLED, value);
    check_eq(value, enabled, "CH_ENABLED after a refused commit");
  end
  trk_wait_slot(trk_time() + 2 * TRK_BLOCK_SLOTS);

  window = trk_settings["end_slot"] - trk_time();
  reg_write(TRK_COUNT_CLEAR, 32'h1);
  base_cycles = trk_gate_cycles;
  foreach (base_on[e]) base_on[e] = trk_gate_on[e];
  trk_wait_slot(trk_settings["end_slot"]);

  seen_cycles = trk_gate_cycles - base_cycles;
  reg_read(TRK_CYCLE_COUNT, cycles);
  for (int e = 0; e < NUM_ENGINES; e++) begin
    seen_on[e] = trk_gate_on[e] - base_on[e];
    reg_read(TRK_ENG0_ON + 12'(4 * e), on[e]);
  end
  check(cycles + 8 >= seen_cycles && cycles <= seen_cycles + 8,
        $sformatf("CYCLE_COUNT %0d, %0d cycles seen", cycles, seen_cycles));
  for (int e = 0; e < NUM_ENGINES; e++) begin
    check(on[e] + 16 >= seen_on[e] && on[e] <= seen_on[e] + 16,
          $sformatf("ENG%0d_ON %0d, gate enabled in %0d cycles", e, on[e], seen_on[e]));
    fraction[e] = 100.0 * on[e] / cycles;
  end
  $display("figure: %s ENG0_ON %.1f %% and ENG1_ON %.1f %% of CYCLE_COUNT (%0d cycles) with %0d channels", name,
           fraction[0], fraction[1], cycles, channels);

  // Channels are dealt alternately, so the engines differ by one channel at most.
  check((fraction[0] > fraction[1] ? fraction[0] - fraction[1] : fraction[1] - fraction[0]) <= 100.0 * 64 / 1280,
        "engine loads differ by more than one channel");
  for (int e = 0; e < NUM_ENGINES; e++) begin
    check(fraction[e] >= 100.0 * 64 * (channels / 2) / 1280, $sformatf("engine %0d enabled %.1f %%, below its work",
                                                                      e, fraction[e]));
    if (limit) begin
      check(fraction[e] <= TRK_ENABLE_TARGET, $sformatf("engine %0d enabled %.1f %% of cycles, target %.0f %%", e,
                                                        fraction[e], TRK_ENABLE_TARGET));
    end
  end
  check(trk_probe_errors == 0, $sformatf("%0d tracking samples differ from the model stream", trk_probe_errors));
  $fclose(trk_commit_log);
endtask

task automatic run_trk_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "top_trk_meas24":   test_top_trk_meas24();
    "top_trk_track4":   test_top_trk_track4();
    "top_trk_enable8":  trk_enable_fraction(name, 8, 1'b1);
    "top_trk_enable24": trk_enable_fraction(name, 24, 1'b0);
    default: known = 1'b0;
  endcase
endtask
