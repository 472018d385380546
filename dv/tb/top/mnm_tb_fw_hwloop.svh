// =============================================================================
// mnm_tb_fw_hwloop.svh : host firmware for hardware-loop channels
// =============================================================================

// ---------------------------------------------------------------------------
// Registers and fields
// ---------------------------------------------------------------------------
localparam logic [11:0] HW_IRQ_STATUS     = 12'h00C;
localparam logic [11:0] HW_IRQ_ENABLE     = 12'h010;
localparam logic [11:0] HW_BRING_WPTR     = 12'h32C;
localparam logic [11:0] HW_BRING_STATUS   = 12'h334;
localparam logic [11:0] HW_BRING_DROPS    = 12'h338;
localparam logic [11:0] HW_BSYNC_STATUS   = 12'h460;
localparam logic [11:0] HW_LOST_STATUS    = 12'h464;
localparam logic [11:0] HW_REACQ_PENDING  = 12'h468;
localparam logic [11:0] HW_REACQ_PUSHED   = 12'h46C;
localparam logic [11:0] HW_REACQ_REFUSED  = 12'h470;
localparam logic [11:0] HW_REACQ_CANCELED = 12'h474;
localparam logic [11:0] HW_POST_DROPS     = 12'h478;

localparam int unsigned     HW_IRQ_LOSS_LOCK = 7;
localparam logic [31:0]     HW_BIT_RING_BASE = 32'h2100_0000;
localparam int unsigned     HW_SCRIPT_POLLS  = 8;
localparam string           HW_SCRIPT        = "dv/tb/top/hwloop_case.py";

// ---------------------------------------------------------------------------
// Firmware state
// ---------------------------------------------------------------------------
record_words_t   hw_bit_records[$];
int unsigned     hw_bit_rptr;
int unsigned     hw_bit_ring_size;
int unsigned     hw_polls;
bit              hw_model_started;
int              hw_irq_count;
longint unsigned hw_irq_time;
logic [31:0]     hw_lost_seen;

// ---------------------------------------------------------------------------
// Dump interface, loop updates and reacquisition offers
// ---------------------------------------------------------------------------
// Every dump on the engine-to-loop interface and every loop update is logged
// for the model, because a hardware-loop channel writes no DUMP record.
int     hw_log_dumps = 0;
int     hw_log_updates = 0;
int     hw_log_jobs = 0;
block_t hw_block_processed = '0;
bit     hw_block_seen = 1'b0;

function automatic longint hw_signed(input logic [31:0] value, input int width);
  longint extended;
  extended = longint'(value) & ((64'd1 << width) - 1);
  if (extended >= (64'd1 << (width - 1))) extended -= (64'd1 << width);
  return extended;
endfunction

always @(posedge core_clk) begin
  if (hw_log_dumps != 0) begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      dump_t d;
      d = dut.trk_loop_dump[e];
      if (d.valid) begin
        $fdisplay(hw_log_dumps, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                  e, d.channel, d.generation, d.block, d.position, d.host_loop, d.sbas, d.reacq_enable, d.carr_freq,
                  d.code_rate, hw_signed(32'(d.p_i), ACC_W), hw_signed(32'(d.p_q), ACC_W),
                  hw_signed(32'(d.e_i), ACC_W), hw_signed(32'(d.e_q), ACC_W), hw_signed(32'(d.l_i), ACC_W),
                  hw_signed(32'(d.l_q), ACC_W), hw_signed(32'(d.ve_i), ACC_W), hw_signed(32'(d.ve_q), ACC_W),
                  hw_signed(32'(d.vl_i), ACC_W), hw_signed(32'(d.vl_q), ACC_W), cycle);
      end
    end

    // The block being processed when the update arrives
    if (dut.loop_trk_update.valid) begin
      $fdisplay(hw_log_updates, "%0d %0d %0d %0d %0d %0d %0d", dut.loop_trk_update.channel,
                dut.loop_trk_update.generation, dut.loop_trk_update.target_block, dut.loop_trk_update.carr_freq,
                dut.loop_trk_update.code_rate, hw_block_seen ? longint'(hw_block_processed) : -1, cycle);
    end
    if (dut.trk_tbase_mask.valid) begin
      hw_block_seen      = 1'b1;
      hw_block_processed = dut.trk_tbase_mask.block;
    end

    if (dut.post_acq_job.valid) begin
      acq_job_t job;
      job = dut.post_acq_job.job;
      $fdisplay(hw_log_jobs, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", job.bin_count,
                job.checkpoint_spacing, job.doppler_centre, job.doppler_step, job.energy_shift, job.fresh_capture,
                job.g2_init, job.mode, job.segment_count, job.segment_length, job.tag, job.threshold_coarse,
                job.threshold_fine, dut.acq_post_job_ready, cycle);
    end
  end
end

// ---------------------------------------------------------------------------
// Setup
// ---------------------------------------------------------------------------
task automatic hw_prepare(input string name);
  trk_prepare(name, HW_SCRIPT);
  void'($system({"rm -f ", trk_dir, "/bits.hex ", trk_dir, "/closed.pkl ", trk_dir, "/closed.running"}));
  hw_model_started = 1'b0;
  hw_log_dumps   = $fopen({trk_dir, "/dumps.log"}, "w");
  hw_log_updates = $fopen({trk_dir, "/updates.log"}, "w");
  hw_log_jobs    = $fopen({trk_dir, "/jobs.log"}, "w");
  check(hw_log_dumps != 0 && hw_log_updates != 0 && hw_log_jobs != 0, "dump, update and job logs opened");
  hw_irq_count = 0;
  hw_irq_time  = 0;
  hw_lost_seen = '0;
endtask

// Loop registers from the case, the bit ring and the loss-of-lock interrupt.
// The registers are written while no channel is enabled.
task automatic hw_setup();
  int          fd;
  int unsigned offset;
  logic [31:0] value;
  logic [31:0] enabled;
  reg_read(TRK_CH_ENABLED, enabled);
  check_eq(enabled, 0, "no channel enabled while the loop registers are written");
  fd = $fopen({trk_dir, "/loop_regs.txt"}, "r");
  check(fd != 0, "loop_regs.txt written by the model");
  if (fd != 0) begin
    while ($fscanf(fd, "%d %d\n", offset, value) == 2) begin
      logic [31:0] back;
      reg_write(12'(offset), value);
      reg_read(12'(offset), back);
      check_eq(back, value, $sformatf("loop register 0x%03h read back", offset));
    end
    $fclose(fd);
  end

  hw_bit_ring_size = trk_settings["bit_ring_size"];
  hw_bit_rptr      = 0;
  ring_setup(RING_BITS, HW_BIT_RING_BASE, hw_bit_ring_size);
  reg_write(HW_IRQ_ENABLE, 32'(1) << HW_IRQ_LOSS_LOCK);
endtask

// ---------------------------------------------------------------------------
// Service: rings and the interrupt
// ---------------------------------------------------------------------------
task automatic hw_bit_poll();
  logic [31:0] wptr;
  bit          moved = 1'b0;
  reg_read(HW_BRING_WPTR, wptr);
  while (hw_bit_rptr != wptr) begin
    record_words_t words;
    for (int w = 0; w < 8; w++) words[w] = axi_mem.read_word(HW_BIT_RING_BASE + 32 * hw_bit_rptr + 4 * w);
    hw_bit_records.push_back(words);
    hw_bit_rptr = (hw_bit_rptr + 1 == hw_bit_ring_size) ? 0 : hw_bit_rptr + 1;
    moved       = 1'b1;
  end
  if (moved) reg_write(RING_BITS + 12'h08, hw_bit_rptr);
endtask

// A loss-of-lock interrupt is answered as firmware would: read the cause and
// the lost channels, then clear the cause.
task automatic hw_irq_service();
  logic [31:0] status;
  logic [31:0] lost;
  reg_read(HW_IRQ_STATUS, status);
  check(status[HW_IRQ_LOSS_LOCK], $sformatf("irq high with IRQ_STATUS 0x%08h", status));
  reg_read(HW_LOST_STATUS, lost);
  hw_lost_seen |= lost;
  hw_irq_count++;
  if (hw_irq_time == 0) hw_irq_time = trk_time();
  $display("[%0t] hwloop: loss-of-lock interrupt at receiver time %0d, LOST_STATUS 0x%06h", $time, trk_time(),
           lost);
  reg_write(HW_IRQ_STATUS, status);
  core_cycles(4);
  check(!irq, "irq still high after the cause was cleared");
endtask

// The model's closed-loop run needs only the commits and the MEAS_EN write,
// so it starts in the background as the firmware goes over to service and
// runs beside the simulation. The check at the end uses it only if those
// inputs did not change afterwards.
task automatic hw_start_model();
  int status;
  $fflush(trk_commit_log);
  status = $system({"touch ", trk_dir, "/closed.running && (python3 ", HW_SCRIPT, " top-model --dir ", trk_dir,
                    " > ", trk_dir, "/model.log 2>&1; rm -f ", trk_dir, "/closed.running) &"});
  check(status == 0, "closed-loop model started in the background");
  hw_model_started = 1'b1;
endtask

task automatic hw_service(input longint unsigned until_slot);
  longint unsigned report_slot;
  if (!hw_model_started) hw_start_model();
  report_slot = trk_time() + TRK_REPORT_SLOTS;
  while (trk_time() < until_slot) begin
    trk_ring_poll();
    if (hw_polls++ % HW_SCRIPT_POLLS == 0) hw_bit_poll();
    if (irq) hw_irq_service();
    core_cycles(TRK_POLL_CYCLES);
    if (trk_time() >= report_slot) begin
      $display("[%0t] hwloop: receiver time %0d ms, %0d measurement and %0d bit records", $time,
               trk_time() / 16368, trk_records.size(), hw_bit_records.size());
      $fflush();
      report_slot += TRK_REPORT_SLOTS;
    end
  end
endtask

// ---------------------------------------------------------------------------
// End of run
// ---------------------------------------------------------------------------
task automatic hw_write_ring(input string file, ref record_words_t records[$]);
  int fd;
  fd = $fopen(file, "w");
  foreach (records[i]) begin
    $fdisplay(fd, "%08h %08h %08h %08h %08h %08h %08h %08h", records[i][0], records[i][1], records[i][2],
              records[i][3], records[i][4], records[i][5], records[i][6], records[i][7]);
  end
  $fclose(fd);
endtask

// Drain both rings, check the counters of the bit and lock stage, and hand
// the run to the model.
task automatic hw_finish(input logic [31:0] lost_mask, input int unsigned pushed,
                         input int unsigned refused = 0);
  logic [31:0] value;
  int unsigned headers;
  trk_ring_poll();
  hw_bit_poll();
  reg_read(TRK_MRING_DROPS, value);
  check_eq(value, 0, "MRING_DROPS");
  reg_read(TRK_MRING_STATUS, value);
  check_eq(value[4:1], 0, "MRING_STATUS error and drop flags");
  reg_read(HW_BRING_DROPS, value);
  check_eq(value, 0, "BRING_DROPS");
  reg_read(HW_BRING_STATUS, value);
  check_eq(value[4:1], 0, "BRING_STATUS error and drop flags");
  reg_read(HW_POST_DROPS, value);
  check_eq(value, 0, "POST_DROPS");
  reg_read(HW_LOST_STATUS, value);
  check_eq(value, lost_mask, "LOST_STATUS");
  reg_read(HW_REACQ_PENDING, value);
  check_eq(value, 0, "REACQ_PENDING");
  reg_read(HW_REACQ_PUSHED, value);
  check_eq(value, pushed, "REACQ_PUSHED");
  reg_read(HW_REACQ_REFUSED, value);
  check_eq(value, refused, "REACQ_REFUSED");
  reg_read(HW_REACQ_CANCELED, value);
  check_eq(value, 0, "REACQ_CANCELLED");
  check_eq(hw_lost_seen, lost_mask, "LOST_STATUS read at the loss-of-lock interrupts");
  check_eq(hw_irq_count, lost_mask != 0, "loss-of-lock interrupts");

  headers = 0;
  foreach (trk_records[i]) headers += (trk_records[i][0][7:0] == 8'h03);
  reg_read(TRK_MEAS_COUNT, value);
  check(value >= headers && value <= headers + 1, $sformatf("MEAS_COUNT %0d with %0d MEAS_HDR records in the ring",
                                                            value, headers));
  check(trk_probe_count > 0, "no tracking sample compared with the model stream");
  check(trk_probe_errors == 0, $sformatf("%0d of %0d tracking samples differ from the model stream",
                                         trk_probe_errors, trk_probe_count));

  $fclose(trk_commit_log);
  $fclose(hw_log_dumps);
  $fclose(hw_log_updates);
  $fclose(hw_log_jobs);
  hw_log_dumps = 0;
  hw_write_ring({trk_dir, "/ring.hex"}, trk_records);
  hw_write_ring({trk_dir, "/bits.hex"}, hw_bit_records);
  $display("hwloop: %0d measurement and %0d bit records, %0d tracking samples compared", trk_records.size(),
           hw_bit_records.size(), trk_probe_count);
  trk_model({"top-check --dir ", trk_dir}, "comparison with the model", HW_SCRIPT);
endtask
