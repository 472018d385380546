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
    "top_sbas_bits":   test_top_sbas_bits();
    default: known = 1'b0;
  endcase
endtask
