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
// A host capture and nine host jobs fill the queue before the loss of lock:
// the first runs long, the other eight wait. Once the configured number of
// offers has been refused, the running job is aborted and the short jobs
// drain the queue, so the next offer is taken.
localparam int unsigned HW_JOB_WORDS    = 7;
localparam int unsigned HW_QUEUE_PLACES = 8;

task automatic hw_push_host_jobs();
  int          fd;
  int          count;
  logic [31:0] words[HW_JOB_WORDS];
  logic [31:0] value;
  bit          error;
  int unsigned waited;

  reg_write(TRK_SNAP_CTRL, 32'h1);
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
endtask

task automatic test_top_reacq_refused();
  int          lost;
  int unsigned refusals;
  logic [31:0] value;
  logic [31:0] refused;
  hw_prepare("top_reacq_refused");
  lost     = int'(trk_settings["loss_channel"]);
  refusals = trk_settings["reacq_refusals"];
  trk_start_sky();
  hw_setup();
  trk_program_channels(1'b1);
  trk_enable_measurements();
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

  // free the queue
  reg_write(ACQ_ABORT, 32'h1);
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

task automatic run_hwloop_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "top_trk_hwloop4": test_top_trk_hwloop4();
    "top_loss_lock":   test_top_loss_lock();
    "top_reacq_refused": test_top_reacq_refused();
    "top_sbas_bits":   test_top_sbas_bits();
    default: known = 1'b0;
  endcase
endtask
