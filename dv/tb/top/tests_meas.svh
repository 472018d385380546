// =============================================================================
// tests_meas.svh : top-level tests, MEAS_EN cleared around epochs
// =============================================================================

// ---------------------------------------------------------------------------
// Registers and settings
// ---------------------------------------------------------------------------
localparam logic [11:0]     MEAS_RXTIME_LO      = 12'h080;
localparam longint          MEAS_SLOT_CYCLES    = 5;
localparam longint          MEAS_BLOCK_SLOTS    = 256;
localparam longint          MEAS_SAMPLE_SLOTS   = 4;
localparam longint          MEAS_BLOCK_SAMPLES  = 64;
localparam int unsigned     MEAS_ANCHOR_EPOCH   = 0;
localparam int unsigned     MEAS_ANCHOR_LAST    = 1;
localparam int unsigned     MEAS_ANCHOR_HEADER  = 2;
localparam longint          MEAS_SERVICE_MARGIN = 1000;
localparam longint          MEAS_HEADER_FROM    = 60;
localparam longint          MEAS_HEADER_WAIT    = 2000;
localparam longint          MEAS_SETTLE_BLOCKS  = 4;
localparam int unsigned     MEAS_STROBE_READS   = 10;

typedef struct {
  longint      epoch_slot;
  int unsigned anchor;
  longint      offset;
  longint      set_after;
} meas_clear_t;

meas_clear_t meas_clears[$];
longint      meas_slot_zero;
longint      meas_write_lead = -1;
int          meas_log;
bit          meas_w_first = 1'b1;

// First beat of a burst on W
always @(posedge core_clk) begin
  if (wvalid === 1'b1 && wready === 1'b1) meas_w_first <= wlast;
end

// ---------------------------------------------------------------------------
// Receiver time and placed writes
// ---------------------------------------------------------------------------
// A read returns the receiver time of its access cycle, so each read puts
// the slot 0 strobe within five cycles. Reads three cycles apart meet every
// phase of a slot within five reads.
task automatic meas_find_slot_zero();
  logic [31:0] value;
  longint      low;
  longint      high;
  longint      zero;
  low  = 0;
  high = longint'(cycle);
  for (int read = 0; read < MEAS_STROBE_READS && low != high; read++) begin
    reg_read(MEAS_RXTIME_LO, value);
    zero = longint'(apb_access_cycle) - MEAS_SLOT_CYCLES * longint'(value);
    if (zero - (MEAS_SLOT_CYCLES - 1) > low) low = zero - (MEAS_SLOT_CYCLES - 1);
    if (zero < high) high = zero;
  end
  check(low == high, $sformatf("slot 0 strobe between cycles %0d and %0d after %0d reads", low, high,
                               MEAS_STROBE_READS));
  meas_slot_zero = high;
endtask

function automatic longint meas_strobe(input longint slot);
  return meas_slot_zero + MEAS_SLOT_CYCLES * slot;
endfunction

function automatic longint meas_latch_block(input longint epoch_slot);
  return epoch_slot / MEAS_SAMPLE_SLOTS / MEAS_BLOCK_SAMPLES;
endfunction

// The first call has no target and measures the lead from the call to the
// access cycle, which places every later write on its target cycle.
task automatic meas_write_at(input longint target, input bit enable, input bit complete);
  longint call;
  longint access;
  @(posedge core_clk);
  if (meas_write_lead >= 0) begin
    check(longint'(cycle) + meas_write_lead <= target,
          $sformatf("MEAS_CTRL write for cycle %0d placed at cycle %0d", target, longint'(cycle) + meas_write_lead));
    while (longint'(cycle) + meas_write_lead < target) @(posedge core_clk);
  end
  call = longint'(cycle);
  reg_write(TRK_MEAS_CTRL, {16'(trk_settings["period_ms"]), 15'h0, enable});
  access = longint'(apb_access_cycle);
  if (meas_write_lead < 0) meas_write_lead = access - call;
  else check_eq(access, target, "access cycle of the MEAS_CTRL write");
  $fdisplay(meas_log, "%0d %0d %0d", enable, access - meas_slot_zero, complete);
endtask

task automatic meas_service_until(input longint target);
  longint slot;
  slot = (target - MEAS_SERVICE_MARGIN - meas_slot_zero) / MEAS_SLOT_CYCLES;
  if (slot > 0) trk_service(longint'(slot));
endtask

// ---------------------------------------------------------------------------
// Clears against one epoch
// ---------------------------------------------------------------------------
task automatic meas_read_clears();
  int          fd;
  meas_clear_t clear;
  fd = $fopen({trk_dir, "/clears.txt"}, "r");
  check(fd != 0, "clears.txt written by the model");
  if (fd == 0) return;
  while ($fscanf(fd, "%d %d %d %d\n", clear.epoch_slot, clear.anchor, clear.offset, clear.set_after) == 4)
    meas_clears.push_back(clear);
  $fclose(fd);
  check(meas_clears.size() > 0, "no MEAS_EN clear in the case");
endtask

// W is held off from before the earliest report, so the clear lands while
// the epoch's records wait behind the offered MEAS_HDR.
task automatic meas_clear_at_header(input longint last_strobe);
  longint limit;
  bit     found;
  meas_service_until(last_strobe);
  while (longint'(cycle) < last_strobe + MEAS_HEADER_FROM) @(posedge core_clk);
  axi_mem.w_ready_percent = 0;
  limit = last_strobe + MEAS_HEADER_WAIT;
  found = 1'b0;
  while (!found && longint'(cycle) < limit) begin
    @(posedge core_clk);
    found = wvalid === 1'b1 && meas_w_first && wdata[7:0] == 8'h03;
  end
  check(found, $sformatf("MEAS_HDR offered within %0d cycles of the latch block's last slot", MEAS_HEADER_WAIT));
  meas_write_at(longint'(cycle) + meas_write_lead + 1, 1'b0, found);
  $display("[%0t] meas: MEAS_EN cleared %0d cycles after the strobe of the latch block's last slot, MEAS_HDR offered",
           $time, longint'(apb_access_cycle) - last_strobe);
  axi_mem.w_ready_percent = 100;
endtask

task automatic meas_clear(input meas_clear_t clear);
  longint block;
  longint last_slot;
  longint last_strobe;
  longint target;
  block       = meas_latch_block(clear.epoch_slot);
  last_slot   = block * MEAS_BLOCK_SLOTS + MEAS_BLOCK_SLOTS - 1;
  last_strobe = meas_strobe(last_slot);
  if (clear.anchor == MEAS_ANCHOR_HEADER) begin
    meas_clear_at_header(last_strobe);
  end else begin
    target = (clear.anchor == MEAS_ANCHOR_EPOCH ? meas_strobe(clear.epoch_slot) : last_strobe) + clear.offset;
    meas_service_until(target);
    meas_write_at(target, 1'b0, 1'b0);
    $display("[%0t] meas: MEAS_EN cleared %0d cycles from the strobe of slot %0d (epoch %0d, latch block %0d)",
             $time, clear.offset, clear.anchor == MEAS_ANCHOR_EPOCH ? clear.epoch_slot : last_slot, clear.epoch_slot,
             block);
  end
  meas_write_at(longint'(apb_access_cycle) + clear.set_after, 1'b1, 1'b0);
endtask

// MEAS_COUNT against the MEAS_HDR records once the epoch has settled
task automatic meas_check_count(input longint epoch_slot);
  logic [31:0] count;
  int unsigned headers;
  int unsigned mine;
  trk_service(longint'((meas_latch_block(epoch_slot) + MEAS_SETTLE_BLOCKS) * MEAS_BLOCK_SLOTS));
  trk_ring_poll();
  reg_read(TRK_MEAS_COUNT, count);
  headers = 0;
  mine    = 0;
  foreach (trk_records[i]) begin
    if (trk_records[i][0][7:0] == 8'h03) begin
      headers++;
      if ({trk_records[i][2][15:0], trk_records[i][1]} == 48'(epoch_slot)) mine++;
    end
  end
  check_eq(count, headers, $sformatf("MEAS_COUNT after the epoch at slot %0d", epoch_slot));
  check(mine <= 1, $sformatf("%0d MEAS_HDR records for the epoch at slot %0d", mine, epoch_slot));
  $display("[%0t] meas: epoch at slot %0d %s, MEAS_COUNT %0d", $time, epoch_slot,
           mine != 0 ? "written" : "not written", count);
endtask

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------
task automatic test_meas_clear(input string name);
  trk_prepare(name);
  meas_read_clears();
  meas_log = $fopen({trk_dir, "/meas_ctrl.log"}, "w");
  check(meas_log != 0, "MEAS_CTRL log opened");
  trk_start_sky();
  trk_program_channels(1'b1);
  meas_find_slot_zero();

  trk_service(trk_settings["meas_write"]);
  meas_write_at(0, 1'b1, 1'b0);
  foreach (meas_clears[i]) begin
    meas_clear(meas_clears[i]);
    if (i + 1 == meas_clears.size() || meas_clears[i + 1].epoch_slot != meas_clears[i].epoch_slot)
      meas_check_count(meas_clears[i].epoch_slot);
  end

  trk_service(trk_settings["end_slot"]);
  $fclose(meas_log);
  trk_finish();
endtask

task automatic run_meas_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "top_meas_clear_latch": test_meas_clear(name);
    "top_meas_clear_early": test_meas_clear(name);
    "top_meas_clear_late":  test_meas_clear(name);
    default: known = 1'b0;
  endcase
endtask
