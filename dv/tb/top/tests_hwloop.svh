// =============================================================================
// tests_hwloop.svh : top-level tests, hardware loops
// =============================================================================

`include "mnm_tb_fw_hwloop.svh"

// ---------------------------------------------------------------------------
// Four satellites acquired and tracked by the hardware loops
// ---------------------------------------------------------------------------
// After the FULL commits the firmware only reads the rings.
task automatic test_top_trk_hwloop4();
  logic [31:0] value;
  logic [31:0] channels;
  hw_prepare("top_trk_hwloop4");
  trk_start_sky();
  hw_setup();
  trk_acquire();
  trk_program_acquired();
  trk_enable_measurements();
  hw_service(trk_settings["end_slot"]);

  channels = '0;
  foreach (trk_channel_order[i]) channels[trk_channel_order[i]] = 1'b1;
  reg_read(HW_BSYNC_STATUS, value);
  check_eq(value, channels, "BSYNC_STATUS at the end of the run");
  hw_finish(32'h0, 0);
endtask

// ---------------------------------------------------------------------------
// One satellite ends while three continue
// ---------------------------------------------------------------------------
// Channels start from the truth. The lost channel's reacquisition job runs on
// a fresh capture, whose ACQ record arrives in the measurement ring.
task automatic test_top_loss_lock();
  int          lost;
  logic [31:0] value;
  hw_prepare("top_loss_lock");
  lost = int'(trk_settings["loss_channel"]);
  trk_start_sky();
  hw_setup();
  trk_program_channels(1'b1);
  trk_enable_measurements();
  hw_service(trk_settings["end_slot"]);

  check(hw_irq_time != 0, "no loss-of-lock interrupt");
  reg_read(TRK_PWR_STATUS, value);
  check_eq(value[1:0], 2'b00, "ACQ domain off after the reacquisition job");
  hw_finish(32'(1) << lost, 1);
endtask

// ---------------------------------------------------------------------------
// Reacquisition refused by a full queue, then retried
// ---------------------------------------------------------------------------
// A host capture with RETAIN is taken early and kept powered. Just before the
// loss of lock nine host jobs on it fill the queue: the first runs long, the
// other eight wait. Once the configured number of offers has been refused,
// the running job is aborted and the short jobs drain the queue, so the next
// offer is taken. Pushing late keeps the ACQ domain, and with it the array
// clock, off for most of the run.
localparam int unsigned HW_JOB_WORDS    = 7;
localparam int unsigned HW_QUEUE_PLACES = 8;
localparam logic [31:0] HW_SNAP_RETAIN  = 32'h4;

task automatic hw_push_host_jobs();
  int          fd;
  int          count;
  logic [31:0] words[HW_JOB_WORDS];
  logic [31:0] value;
  bit          error;
  int unsigned waited;

  // retained snapshot complete, ACQ domain still off
  reg_read(ACQ_STATUS, value);
  check_eq(value[15:0], 16'h0140, "ACQ_STATUS with snapshot 1 retained and no job");
  reg_read(TRK_PWR_STATUS, value);
  check_eq(value[5:0], 6'b011100, "PWR_STATUS with the SNAP domain held by RETAIN");
  reg_read(HW_REACQ_PENDING, value);
  check(hw_irq_time == 0 && value == 0, "no loss of lock before the host jobs");

  fd = $fopen({trk_dir, "/host_jobs.txt"}, "r");
  check(fd != 0, "host_jobs.txt written by the model");
  if (fd == 0) return;
  count = 0;
  while ($fscanf(fd, "%d %d %d %d %d %d %d\n", words[0], words[1], words[2], words[3], words[4], words[5],
                 words[6]) == HW_JOB_WORDS) begin
    for (int w = 0; w < HW_JOB_WORDS; w++) reg_write(TRK_JOB_PRN + 12'(4 * w), words[w]);
    reg_write(TRK_JOB_PUSH, 32'h1);
    count++;

    // the first job leaves the queue when it starts
    if (count == 1) begin
      waited = 0;
      do begin
        reg_read(ACQ_STATUS, value);
        waited++;
      end while (!(value[4] && value[3:0] == 0) && waited < 200);
      check(value[4] && value[3:0] == 0, $sformatf("first host job running, ACQ_STATUS 0x%08h", value));
    end
  end
  $fclose(fd);
  check_eq(count, trk_settings["host_jobs"], "host jobs pushed");

  reg_read(ACQ_STATUS, value);
  check_eq(value[3:0], HW_QUEUE_PLACES, "QUEUE_LEVEL with the queue full");
  apb_write(TRK_JOB_PUSH, 32'h1, error);
  check(error, "JOB_PUSH refused with eight jobs queued");
  reg_read(HW_REACQ_PENDING, value);
  check(hw_irq_time == 0 && value == 0, "no loss of lock before the queue was full");

  // the queued jobs now hold the snapshot
  reg_write(TRK_SNAP_CTRL, 32'h0);
endtask

task automatic test_top_reacq_refused();
  int          lost;
  int unsigned refusals;
  logic [31:0] value;
  logic [31:0] refused;
  logic [31:0] pushed;
  hw_prepare("top_reacq_refused");
  lost     = int'(trk_settings["loss_channel"]);
  refusals = trk_settings["reacq_refusals"];
  trk_start_sky();
  hw_setup();
  trk_program_channels(1'b1);
  trk_enable_measurements();
  reg_write(TRK_SNAP_CTRL, HW_SNAP_RETAIN | 32'h1);
  hw_service(trk_settings["jobs_slot"]);
  hw_push_host_jobs();

  // offers refused while the queue stays full
  do begin
    hw_service(trk_time() + 64);
    reg_read(HW_REACQ_REFUSED, refused);
  end while (refused < refusals && trk_time() < trk_settings["end_slot"]);
  check_eq(refused, refusals, "REACQ_REFUSED with the queue full");
  reg_read(HW_REACQ_PENDING, value);
  check_eq(value, 32'(1) << lost, "REACQ_PENDING while the offers are refused");
  reg_read(HW_REACQ_PUSHED, value);
  check_eq(value, 0, "REACQ_PUSHED while the offers are refused");
  reg_read(HW_POST_DROPS, value);
  check_eq(value, 0, "POST_DROPS while the offers are refused");
  reg_read(ACQ_STATUS, value);
  check_eq(value[3:0], HW_QUEUE_PLACES, "QUEUE_LEVEL at the last refusal");
  check(hw_irq_time != 0, "loss-of-lock interrupt before the refusals");

  // free the queue and wait for the reacquisition job to end
  reg_write(ACQ_ABORT, 32'h1);
  do begin
    hw_service(trk_time() + 64);
    reg_read(HW_REACQ_PUSHED, pushed);
    reg_read(ACQ_STATUS, value);
  end while (!(pushed == 1 && value[4:0] == 0) && trk_time() < trk_settings["end_slot"]);
  check(pushed == 1 && value[4:0] == 0, "reacquisition job ended before the end of the run");
  $display("[%0t] hwloop: reacquisition job ended by receiver time %0d", $time, trk_time());
  hw_service(trk_settings["end_slot"]);

  reg_read(ACQ_STATUS, value);
  check_eq(value[4:0], 0, "queue empty and idle at the end");
  reg_read(TRK_PWR_STATUS, value);
  check_eq(value[1:0], 2'b00, "ACQ domain off after the reacquisition job");
  hw_finish(32'(1) << lost, 1, refusals);
endtask

// ---------------------------------------------------------------------------
// SBAS channels in hardware-loop mode
// ---------------------------------------------------------------------------
// Channels start from the truth, find the symbol edges of the 2 ms SBAS
// symbols and write BITS records that the check compares with the sky.
task automatic test_top_sbas_bits();
  logic [31:0] value;
  logic [31:0] channels;
  hw_prepare("top_sbas_bits");
  trk_start_sky();
  hw_setup();
  trk_program_channels(1'b1);
  trk_enable_measurements();
  hw_service(trk_settings["end_slot"]);

  channels = '0;
  foreach (trk_channel_order[i]) channels[trk_channel_order[i]] = 1'b1;
  reg_read(HW_BSYNC_STATUS, value);
  check_eq(value, channels, "BSYNC_STATUS at the end of the run");
  hw_finish(32'h0, 0);
endtask

// ---------------------------------------------------------------------------
// DISABLE commits at every cycle offset of a block
// ---------------------------------------------------------------------------
localparam longint unsigned HW_BLOCK_CYCLES  = 1280;
localparam longint          HW_CODE_UNITS    = 64'd1023 << 32;
localparam int unsigned     HW_KIND_DISABLE  = 2;
localparam int unsigned     HW_LATE_OFFSET   = 1200;
localparam int unsigned     HW_EARLY_OFFSET  = 30;
localparam int unsigned     HW_SWEEP_LIMIT   = 1400;

int              hw_log_writes = 0;
longint unsigned hw_slot_seen = 0;
longint unsigned hw_slot_cycle = 0;
longint unsigned hw_commit_cycle = 0;
bit              hw_commit_next = 1'b0;

// Commit cycle of the last CH_COMMIT write, the cycle after its access
// cycle, counted from the strobe of slot 0 at five cycles per slot
always @(posedge core_clk) begin
  if (core_rst_n === 1'b1) begin
    if (longint'(dut.tbase_rxtime) != hw_slot_seen) begin
      hw_slot_seen  = longint'(dut.tbase_rxtime);
      hw_slot_cycle = cycle;
    end
    if (hw_commit_next) hw_commit_cycle = 5 * hw_slot_seen + (cycle - hw_slot_cycle);
    hw_commit_next = apb_access_now() && pwrite && paddr == TRK_CH_COMMIT;
  end
end

function automatic longint unsigned hw_cycle_now();
  return 5 * hw_slot_seen + (cycle - hw_slot_cycle);
endfunction

// Block of the first dump after a FULL commit at the channel's intended
// block, from its program: the second epoch, as no loop update comes first
function automatic longint unsigned hw_first_dump_block(input int channel);
  trk_program_t    regs;
  longint unsigned origin;
  longint          position;
  longint          samples;
  origin   = trk_intended[channel];
  regs     = trk_programs[channel][origin];
  position = (longint'(regs[1]) << 32) + longint'(regs[2]);
  samples  = (2 * HW_CODE_UNITS - position + longint'(regs[3]) - 1) / longint'(regs[3]);
  return origin + longint'(samples) / 64;
endfunction

task automatic hw_full_at(input int channel, input longint unsigned block, input trk_program_t regs);
  longint unsigned effect;
  trk_wait_slot(block * TRK_BLOCK_SLOTS + 8);
  trk_commit(channel, TRK_KIND_FULL, regs, effect);
  check(effect == block, $sformatf("FULL commit of channel %0d for block %0d took effect at block %0d", channel,
                                   block, effect));
endtask

// A DISABLE aimed at a commit cycle offset cycles after the strobe of slot
// 0 of block. lead, the cycles from the call of reg_write to the commit
// cycle, is corrected by the cycle that each write hits.
task automatic hw_disable_at(input int channel, input longint unsigned block, input longint unsigned offset,
                             inout longint unsigned lead, output longint unsigned hit);
  logic [31:0]     status;
  longint unsigned target;
  longint unsigned started;
  target = block * HW_BLOCK_CYCLES + offset;
  trk_wait_no_pending();
  check(hw_cycle_now() + lead < target, $sformatf("DISABLE of channel %0d for cycle %0d aimed too late", channel,
                                                  target));
  while (hw_cycle_now() + lead < target) @(posedge core_clk);
  started = cycle;
  reg_write(TRK_CH_COMMIT, {22'h0, 2'(HW_KIND_DISABLE), 3'h0, 5'(channel)});
  do reg_read(TRK_CH_STATUS, status); while (status[0] && cycle < started + 2 * TRK_COMMIT_LIMIT);
  check(!status[0], $sformatf("DISABLE of channel %0d still pending", channel));
  hit  = hw_commit_cycle;
  lead = lead + hit - target;
  reg_read(TRK_CH_COMMIT_BLOCK, status);
  $fdisplay(trk_commit_log, "%0d %0d %0d 0 0 0 0 0 0 0 0 %0d", status, channel, HW_KIND_DISABLE, hit / 5);
  $fdisplay(hw_log_writes, "%0d %0d %0d", status, channel, hit);
endtask

// Two channels on an absent PRN declare loss of lock at their first dump.
// The first is disabled late in the next block, after the bit and lock
// stage has handled that dump, and the second early in it, before the dump
// leaves the engines. A third channel is then enabled and disabled again
// until its DISABLE has had its commit cycle at every offset of a block.
task automatic test_top_disable_sweep();
  int              late;
  int              early;
  int              sweep;
  longint unsigned block;
  longint unsigned lead;
  longint unsigned hit;
  longint unsigned offset;
  bit              covered[HW_BLOCK_CYCLES];
  int unsigned     count;
  hw_prepare("top_disable_sweep");
  hw_log_writes = $fopen({trk_dir, "/writes.log"}, "w");
  check(hw_log_writes != 0, "write log opened");
  late  = trk_channel_order[0];
  early = trk_channel_order[1];
  sweep = trk_channel_order[2];
  trk_start_sky();
  hw_setup();
  lead = 3;

  // Dumps fixed on either side of the commit cycle
  hw_full_at(late, trk_intended[late], trk_programs[late][trk_intended[late]]);
  trk_enable_measurements();
  hw_disable_at(late, hw_first_dump_block(late) + 1, HW_LATE_OFFSET, lead, hit);
  hw_full_at(early, trk_intended[early], trk_programs[early][trk_intended[early]]);
  hw_disable_at(early, hw_first_dump_block(early) + 1, HW_EARLY_OFFSET, lead, hit);

  // Every offset, highest first, in pairs four blocks long
  foreach (covered[i]) covered[i] = 1'b0;
  offset = HW_BLOCK_CYCLES - 1;
  count  = 0;
  block  = trk_time() / TRK_BLOCK_SLOTS + 2;
  while (count < HW_SWEEP_LIMIT) begin
    while (offset < HW_BLOCK_CYCLES && covered[offset]) offset--;
    if (offset >= HW_BLOCK_CYCLES) break;
    hw_full_at(sweep, block, slc_program_at(sweep, block));
    hw_disable_at(sweep, block + 2, offset, lead, hit);
    covered[hit % HW_BLOCK_CYCLES] = 1'b1;
    block += 4;
    count++;
  end
  check(offset >= HW_BLOCK_CYCLES, $sformatf("DISABLE offsets from 0 to %0d not reached in %0d pairs", offset,
                                             count));
  $display("[%0t] hwloop: %0d DISABLE commits swept the offsets of a block", $time, count);
  $fclose(hw_log_writes);
  hw_service(trk_settings["end_slot"]);
  hw_finish(32'(1) << late, 0);
endtask

task automatic run_hwloop_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "top_trk_hwloop4": test_top_trk_hwloop4();
    "top_loss_lock":   test_top_loss_lock();
    "top_reacq_refused": test_top_reacq_refused();
    "top_sbas_bits":   test_top_sbas_bits();
    "top_disable_sweep": test_top_disable_sweep();
    default: known = 1'b0;
  endcase
endtask
