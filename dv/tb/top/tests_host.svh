// =============================================================================
// tests_host.svh : top-level tests of the host interface and resets
// =============================================================================

// ---------------------------------------------------------------------------
// Register map
// ---------------------------------------------------------------------------
localparam logic [11:0] HOST_ID              = 12'h000;
localparam logic [11:0] HOST_CTRL            = 12'h004;
localparam logic [11:0] HOST_STATUS          = 12'h008;
localparam logic [11:0] HOST_IRQ_STATUS      = 12'h00C;
localparam logic [11:0] HOST_IRQ_ENABLE      = 12'h010;
localparam logic [11:0] HOST_IRQ_COAL        = 12'h014;
localparam logic [11:0] HOST_FE_CTRL         = 12'h040;
localparam logic [11:0] HOST_AGC_WINDOW      = 12'h048;
localparam logic [11:0] HOST_FE_GAPS         = 12'h05C;
localparam logic [11:0] HOST_FE_OVERFLOWS    = 12'h060;
localparam logic [11:0] HOST_FE_START_LO     = 12'h068;
localparam logic [11:0] HOST_RXTIME_LO       = 12'h080;
localparam logic [11:0] HOST_RXTIME_HI       = 12'h084;
localparam logic [11:0] HOST_MEAS_CTRL       = 12'h088;
localparam logic [11:0] HOST_MEAS_COUNT      = 12'h08C;
localparam logic [11:0] HOST_PPS_TIME_LO     = 12'h090;
localparam logic [11:0] HOST_PPS_TIME_HI     = 12'h094;
localparam logic [11:0] HOST_PPS_PERIOD      = 12'h098;
localparam logic [11:0] HOST_PPS_CTRL        = 12'h09C;
localparam logic [11:0] HOST_TMARK_LO        = 12'h0A0;
localparam logic [11:0] HOST_TMARK_HI        = 12'h0A4;
localparam logic [11:0] HOST_TMARK_LOST      = 12'h0A8;
localparam logic [11:0] HOST_PWR_CTRL        = 12'h0C0;
localparam logic [11:0] HOST_PWR_STATUS      = 12'h0C4;
localparam logic [11:0] HOST_TICK_COUNT      = 12'h0C8;
localparam logic [11:0] HOST_CAL_VALUE       = 12'h0CC;
localparam logic [11:0] HOST_CYCLE_COUNT     = 12'h0D0;
localparam logic [11:0] HOST_ENG0_ON         = 12'h0D4;
localparam logic [11:0] HOST_ENG1_ON         = 12'h0D8;
localparam logic [11:0] HOST_COUNT_CLEAR     = 12'h0DC;
localparam logic [11:0] HOST_SLEEP_REQ       = 12'h0E4;
localparam logic [11:0] HOST_SLEEP_TICKS     = 12'h0E8;
localparam logic [11:0] HOST_WAKE_MS         = 12'h0EC;
localparam logic [11:0] HOST_SLEEP_STATUS    = 12'h0F0;
localparam logic [11:0] HOST_SLEEP_COUNT     = 12'h0F4;
localparam logic [11:0] HOST_JOB_PRN         = 12'h100;
localparam logic [11:0] HOST_JOB_DOPPLER     = 12'h104;
localparam logic [11:0] HOST_JOB_STEP        = 12'h108;
localparam logic [11:0] HOST_JOB_BINS        = 12'h10C;
localparam logic [11:0] HOST_JOB_SEGMENT     = 12'h110;
localparam logic [11:0] HOST_JOB_CONTROL     = 12'h114;
localparam logic [11:0] HOST_JOB_THRESHOLD   = 12'h118;
localparam logic [11:0] HOST_JOB_PUSH        = 12'h11C;
localparam logic [11:0] HOST_ACQ_STATUS      = 12'h120;
localparam logic [11:0] HOST_ACQ_ABORT       = 12'h124;
localparam logic [11:0] HOST_SNAP_CTRL       = 12'h128;
localparam logic [11:0] HOST_SNAP_TIME_LO    = 12'h12C;
localparam logic [11:0] HOST_CH_PRN          = 12'h200;
localparam logic [11:0] HOST_CH_CODE_CHIP    = 12'h204;
localparam logic [11:0] HOST_CH_CODE_FRAC    = 12'h208;
localparam logic [11:0] HOST_CH_CODE_RATE    = 12'h20C;
localparam logic [11:0] HOST_CH_CARR_PHASE   = 12'h210;
localparam logic [11:0] HOST_CH_CARR_FREQ    = 12'h214;
localparam logic [11:0] HOST_CH_MODE         = 12'h21C;
localparam logic [11:0] HOST_CH_COMMIT       = 12'h220;
localparam logic [11:0] HOST_CH_STATUS       = 12'h224;
localparam logic [11:0] HOST_CH_ENABLED      = 12'h228;
localparam logic [11:0] HOST_CH_COMMIT_BLOCK = 12'h22C;
localparam logic [11:0] HOST_LOOP_CTRL       = 12'h400;
localparam logic [11:0] HOST_PLOCK_THR       = 12'h424;
localparam logic [11:0] HOST_CLOCK_THR       = 12'h428;

// Ring registers, relative to RING_MEAS or RING_BITS
localparam logic [11:0] HOST_RING_BASE   = 12'h00;
localparam logic [11:0] HOST_RING_SIZE   = 12'h04;
localparam logic [11:0] HOST_RING_RPTR   = 12'h08;
localparam logic [11:0] HOST_RING_WPTR   = 12'h0C;
localparam logic [11:0] HOST_RING_CTRL   = 12'h10;
localparam logic [11:0] HOST_RING_STATUS = 12'h14;
localparam logic [11:0] HOST_RING_DROPS  = 12'h18;

// Interrupt causes
localparam int HOST_IRQ_MRING      = 0;
localparam int HOST_IRQ_MRING_ERR  = 2;
localparam int HOST_IRQ_MRING_DROP = 4;
localparam int HOST_IRQ_ACQ_DONE   = 6;
localparam int HOST_IRQ_AGC        = 8;
localparam int HOST_IRQ_TIMEMARK   = 9;

// Ring status bits
localparam int HOST_RUN       = 0;
localparam int HOST_ERROR     = 1;
localparam int HOST_FULL_DROP = 2;
localparam int HOST_STOP_DROP = 3;
localparam int HOST_FIFO_DROP = 4;

// Commit kinds
localparam logic [1:0] HOST_FULL    = 2'd0;
localparam logic [1:0] HOST_RATE    = 2'd1;
localparam logic [1:0] HOST_DISABLE = 2'd2;

// ---------------------------------------------------------------------------
// Constants
// ---------------------------------------------------------------------------
localparam logic [31:0] HOST_ID_VALUE      = 32'h4D4E4D01;
localparam longint      HOST_CORE_PERIOD   = 2 * CORE_HALF_PS;
localparam longint      HOST_AON_PERIOD    = 2 * longint'(AON_HALF_PS);
localparam longint      HOST_SLOTS_PER_MS  = 16368;
localparam longint      HOST_CYCLES_PER_MS = 81840;
localparam longint      HOST_MEAS_GUARD    = 512;
localparam longint      HOST_BLOCK_SLOTS   = 256;
localparam int unsigned HOST_MARK_DELAY    = 3;
localparam int unsigned HOST_MARK_LOW      = 48;
localparam int unsigned HOST_MARK_SPACING  = 1200;
localparam int unsigned HOST_FIFO_RECORDS  = 128;
localparam int unsigned HOST_PEAK_RECORDS  = 121;
localparam int unsigned HOST_LOST_RECORDS  = 8;
localparam logic [31:0] HOST_MEAS_BASE     = 32'h2000_0000;
localparam logic [31:0] HOST_BITS_BASE     = 32'h2800_0000;
localparam logic [31:0] HOST_CODE_RATE     = 32'h4000_0000;
localparam logic [9:0]  HOST_G2_INIT       = 10'h155;

// Core cycles per aon tick is 2497.35, so a two-tick window counts 4994 or 4995
localparam int unsigned HOST_CAL_LOW  = 4993;
localparam int unsigned HOST_CAL_HIGH = 4996;

// ---------------------------------------------------------------------------
// Cycle index and receiver time
// ---------------------------------------------------------------------------
// Cycle k runs from posedge k of core_clk to posedge k + 1.
function automatic longint host_cycle_now();
  return longint'(($time - CORE_HALF_PS) / HOST_CORE_PERIOD);
endfunction

// Cycle of the slot 0 strobe, found by watching tbase_slot after every core
// reset, then every later cycle is checked against it.
longint      host_anchor = -1;
int unsigned host_rxtime_errors = 0;

function automatic void host_rxtime_error(string message);
  host_rxtime_errors++;
  if (host_rxtime_errors <= 5) $display("[%0t] ERROR receiver time: %s", $time, message);
endfunction

always @(posedge core_clk or negedge core_rst_n) begin
  if (!core_rst_n) begin
    host_anchor = -1;
  end else if (dut.core_rst_sync_n === 1'b1 && !tb_clock_may_stop) begin
    longint seen_cycle;
    longint offset;
    seen_cycle = host_cycle_now() - 1;
    if (host_anchor < 0) begin
      if (dut.tbase_slot === 1'b1) begin
        host_anchor = seen_cycle;
        if (dut.tbase_rxtime !== '0)
          host_rxtime_error($sformatf("first strobe after reset carries slot %0d", dut.tbase_rxtime));
      end
    end else begin
      offset = seen_cycle - host_anchor;
      if (dut.tbase_slot !== (offset % 5 == 0))
        host_rxtime_error($sformatf("slot strobe %b at cycle %0d after slot 0", dut.tbase_slot, offset));
      if (dut.tbase_rxtime !== rxtime_t'(offset / 5))
        host_rxtime_error($sformatf("receiver time %0d at cycle %0d after slot 0, expected %0d",
                                    dut.tbase_rxtime, offset, offset / 5));
    end
  end
end

function automatic longint host_rx_at(longint at_cycle);
  return (at_cycle - host_anchor) / 5;
endfunction

// ---------------------------------------------------------------------------
// Port monitors
// ---------------------------------------------------------------------------
int unsigned     host_axi_errors = 0;
longint unsigned host_aw_count = 0;
longint unsigned host_b_count = 0;
int unsigned     host_outstanding = 0;
longint unsigned host_tbase_taken = 0;
longint unsigned host_tbase_taken_at_error = 0;
longint unsigned host_aw_count_at_error = 0;
longint          host_b_cycle = 0;
longint unsigned host_aw_presented = 0;
longint unsigned host_w_started = 0;
bit              host_aw_pending = 1'b0;
bit              host_w_in_burst = 1'b0;
logic [31:0]     host_ring_base_addr[2] = '{32'h0, 32'h0};
int unsigned     host_ring_size[2] = '{0, 0};
int unsigned     host_ring_rptr[2] = '{0, 0};
int unsigned     host_clk_req_errors = 0;
bit              host_started = 1'b0;
bit              host_trace = 1'b0;
int unsigned     host_pwr_errors_allowed = 0;

initial host_trace = $test$plusargs("host_trace");

function automatic void host_axi_error(string message);
  host_axi_errors++;
  if (host_axi_errors <= 5) $display("[%0t] ERROR AXI: %s", $time, message);
endfunction

function automatic bit host_in_ring(logic [31:0] address);
  for (int ring = 0; ring < 2; ring++) begin
    if (host_ring_size[ring] != 0 && address >= host_ring_base_addr[ring] &&
        longint'(address) < longint'(host_ring_base_addr[ring]) + 32 * longint'(host_ring_size[ring]))
      return 1'b1;
  end
  return 1'b0;
endfunction

always @(irq) if (host_trace) $display("[%0t] irq %b", $time, irq);

int unsigned host_pps_rises = 0;

always @(posedge pps) host_pps_rises++;

always @(posedge core_clk) begin
  if (host_trace && dut.tbase_host_record.valid && dut.host_tbase_record_ready)
    $display("[%0t] tbase record type %0d word1 0x%08h word2 0x%08h", $time, dut.tbase_host_record.record[7:0],
             dut.tbase_host_record.record[63:32], dut.tbase_host_record.record[95:64]);
end

// Cycle in which irq last rose. It changes just after a clock edge, so that
// edge starts the cycle.
longint host_irq_rise_cycle = -1;

always @(posedge irq) host_irq_rise_cycle = host_cycle_now();

always @(posedge core_clk) begin
  if (core_rst_n !== 1'b1 || dut.core_rst_sync_n !== 1'b1) begin
    host_aw_pending   = 1'b0;
    host_w_in_burst   = 1'b0;
    host_aw_presented = 0;
    host_w_started    = 0;
    host_outstanding  = 0;
  end else begin
    // address
    if (awvalid && !host_aw_pending) host_aw_presented++;
    host_aw_pending = awvalid && !awready;
    if (awvalid && awready) begin
      host_aw_count++;
      host_outstanding++;
      if (host_trace) $display("[%0t] AW 0x%08h", $time, awaddr);
      if (awid !== 4'd0 || awlen !== 8'd7 || awsize !== 3'd2 || awburst !== 2'd1 ||
          awlock !== 1'b0 || awcache !== 4'b0011 || awprot !== 3'b000)
        host_axi_error($sformatf("burst fields id %0d len %0d size %0d burst %0d lock %0b cache %b prot %b",
                                 awid, awlen, awsize, awburst, awlock, awcache, awprot));
      if (awaddr[4:0] !== 5'd0 || !host_in_ring(awaddr))
        host_axi_error($sformatf("burst address 0x%08h outside the rings", awaddr));
    end

    // data
    if (wvalid && !host_w_in_burst) begin
      host_w_started++;
      host_w_in_burst = 1'b1;
      if (host_w_started > host_aw_presented)
        host_axi_error("first data beat presented before its address");
    end
    if (wvalid && wready) begin
      if (wstrb !== 4'hF) host_axi_error($sformatf("wstrb %b", wstrb));
      if (wlast) host_w_in_burst = 1'b0;
    end

    // records taken from the receiver time unit
    if (dut.tbase_host_record.valid && dut.host_tbase_record_ready) host_tbase_taken++;

    // response
    if (bvalid && bready) begin
      host_b_count++;
      host_outstanding--;
      if (bresp != 2'b00) begin
        host_tbase_taken_at_error = host_tbase_taken;
        host_aw_count_at_error    = host_aw_count;
      end
      if (host_trace) $display("[%0t] B %0d", $time, bresp);
      host_b_cycle = host_cycle_now() - 1;
    end
  end

  if (host_started && core_clk_req !== 1'b1) begin
    host_clk_req_errors++;
    if (host_clk_req_errors <= 3) $display("[%0t] ERROR core_clk_req is %b", $time, core_clk_req);
  end
end

// ---------------------------------------------------------------------------
// APB
// ---------------------------------------------------------------------------
semaphore    host_apb_lock = new(1);
int unsigned host_ready_errors = 0;
longint      host_access_cycle = 0;

// ---------------------------------------------------------------------------
// Expected records
// ---------------------------------------------------------------------------
typedef struct {
  longint unsigned slot;
  int unsigned     phase;
} host_mark_t;

typedef struct {
  int unsigned tag;
  int unsigned status;
} host_acq_t;

host_mark_t      host_marks[$];
host_mark_t      host_last_mark;
host_acq_t       host_acqs[$];
longint unsigned host_meas_next = 0;
longint unsigned host_meas_period = 0;
int unsigned     host_meas_count = 0;
int unsigned     host_meas_seen = 0;
logic [23:0]     host_meas_pending = '0;
int              host_meas_last_channel = -1;
logic [23:0]     host_trk_mask = '0;
int              host_seq_last = -1;
int unsigned     host_seq_skip = 0;
int unsigned     host_captures_seen = 0;
int unsigned     host_capture_id = 0;
int unsigned     host_dumps[24];
logic [31:0]     host_dump_where[24];
bit              host_disc_due[24];

// Timemarks that may be lost: per lost timemark the number of TIMEMARK
// records ahead of it, and per TIMEMARK record its LOST_COUNT
bit              host_marks_lossy = 1'b0;
int unsigned     host_lossy_records = 0;
int unsigned     host_lossy_floor = 0;
int unsigned     host_lossy_ahead[$];
int unsigned     host_lossy_counts[$];

// ---------------------------------------------------------------------------
// Register table
// ---------------------------------------------------------------------------
typedef enum int {
  HOST_RO,
  HOST_RW,
  HOST_W1C,
  HOST_WO
} host_access_e;

typedef struct {
  logic [11:0]  offset;
  string        name;
  host_access_e access;
  logic [31:0]  reset;
  logic [31:0]  mask;    // writable bits, or clearable bits of a W1C register
  logic [31:0]  care;    // bits whose reset value is fixed
  bit           live;    // changes on its own
} host_reg_t;

host_reg_t   host_regs[$];
logic [31:0] host_value[int];

// ---------------------------------------------------------------------------
// Reset tests
// ---------------------------------------------------------------------------
process      host_firmware_process;
process      host_mark_process;
bit          host_marks_hold = 1'b0;
bit          host_marks_idle = 1'b0;
bit          host_firmware_pause = 1'b0;
bit          host_firmware_idle = 1'b0;
logic [31:0] host_irq_enable_value = 32'h0;
int unsigned host_port_errors = 0;
bit          host_axi_reset = 1'b0;

// The memory model stands for an interconnect that is reset with the core,
// so no response arrives for a burst that the reset discarded.
always @(host_axi_reset) begin
  if (host_axi_reset) force axi_mem.rst_n = 1'b0;
  else release axi_mem.rst_n;
end

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------
// The tests are class methods because Verilator compiles those out of line.
// Inlined into the initial block they make one coroutine that the C++
// compiler spends over half an hour on.
class host_tests;

  // -------------------------------------------------------------------------
  // Port monitors
  // -------------------------------------------------------------------------
  // Wait until no burst is open and the write channels have been idle a while.
  task host_settle(input int unsigned idle_cycles = 200);
    int unsigned idle;
    int unsigned waited;
    idle   = 0;
    waited = 0;
    while (idle < idle_cycles && waited < 200_000) begin
      @(posedge core_clk);
      waited++;
      if (awvalid || wvalid || bvalid || host_outstanding != 0) idle = 0;
      else idle++;
    end
    check(idle >= idle_cycles, "AXI write channels settle");
  endtask

  task host_backpressure(input bit on);
    axi_mem.aw_ready_percent = on ? 40 : 100;
    axi_mem.w_ready_percent  = on ? 55 : 100;
    axi_mem.b_delay_max      = on ? 24 : 0;
  endtask

  // -------------------------------------------------------------------------
  // APB
  // -------------------------------------------------------------------------
  // One wait state, so pready must be low in the access cycle and high in
  // the ready cycle after it. Signals change one time unit after the edge,
  // as in the testbench's own APB task.
  task host_apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                output logic [31:0] read_data, output bit error);
    int unsigned waited;
    bit          early;
    host_apb_lock.get(1);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    @(posedge core_clk);
    #1 penable = 1'b1;
    host_access_cycle = host_cycle_now();
    @(posedge core_clk);
    early  = pready === 1'b1;
    waited = 0;
    if (!early) begin
      @(posedge core_clk);
      while (pready !== 1'b1 && waited < 64) begin
        waited++;
        @(posedge core_clk);
      end
    end
    if (early || waited != 0) begin
      host_ready_errors++;
      check(1'b0, $sformatf("APB %s 0x%03h had %0d wait states, expected 1", write ? "write" : "read", address,
                            early ? 0 : waited + 1));
    end
    read_data = prdata;
    error     = pslverr;
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    host_apb_lock.put(1);
  endtask

  task host_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    bit          error;
    host_apb(1'b1, address, data, unused, error);
    check(!error, $sformatf("write 0x%03h = 0x%08h accepted", address, data));
  endtask

  task host_read(input logic [11:0] address, output logic [31:0] data);
    bit error;
    host_apb(1'b0, address, 32'h0, data, error);
    check(!error, $sformatf("read 0x%03h accepted", address));
  endtask

  task host_expect(input logic [11:0] address, input logic [31:0] expected, input string what);
    logic [31:0] value;
    host_read(address, value);
    check_eq(value, expected, what);
  endtask

  task host_refused(input logic [11:0] address, input logic [31:0] data, input string what);
    logic [31:0] unused;
    bit          error;
    host_apb(1'b1, address, data, unused, error);
    check(error, $sformatf("%s: write 0x%03h = 0x%08h refused", what, address, data));
  endtask

  task host_read_time(output longint unsigned value);
    logic [31:0] low, high;
    host_read(HOST_RXTIME_LO, low);
    host_read(HOST_RXTIME_HI, high);
    value = {high[15:0], low};
  endtask

  // Poll a register until (value & mask) == want, for at most limit cycles.
  task host_poll(input logic [11:0] address, input logic [31:0] mask, input logic [31:0] want,
                 input int unsigned limit, input string what);
    logic [31:0] value;
    longint      start;
    start = host_cycle_now();
    do begin
      host_read(address, value);
      if ((value & mask) == want) break;
      core_cycles(8);
    end while (host_cycle_now() - start < limit);
    check((value & mask) == want,
          $sformatf("%s: 0x%03h & 0x%08h reached 0x%08h (last 0x%08h)", what, address, mask, want, value));
  endtask

  function logic [11:0] host_ring_reg(input int ring, input logic [11:0] offset);
    return (ring == 0 ? RING_MEAS : RING_BITS) + offset;
  endfunction

  // -------------------------------------------------------------------------
  // Expected records
  // -------------------------------------------------------------------------
  task host_expect_clear();
    host_marks.delete();
    host_acqs.delete();
    host_meas_period       = 0;
    host_meas_pending      = '0;
    host_meas_last_channel = -1;
    host_trk_mask          = '0;
    host_seq_last          = -1;
    host_seq_skip          = 0;
    for (int channel = 0; channel < 24; channel++) begin
      host_dumps[channel]    = 0;
      host_disc_due[channel] = 1'b0;
    end
  endtask

  function void host_check_zero(record_words_t words, int first, string what);
    for (int word = first; word < 8; word++) check_eq(words[word], 0, $sformatf("%s word %0d", what, word));
  endfunction

  function void host_check_event(record_words_t words);
    host_mark_t mark;
    longint     seen_cycle;
    longint     expected_cycle;
    check_eq(words[0][12:8], 0, "EVENT channel");
    case (words[1][7:0])
      8'd1: begin
        if (host_marks_lossy) begin
          host_check_lossy_mark(words);
          return;
        end
        if (host_marks.size() == 0) begin
          check(1'b0, $sformatf("TIMEMARK record at %0d with none expected", {words[3][15:0], words[2]}));
          return;
        end
        mark = host_marks.pop_front();
        seen_cycle     = 5 * longint'({words[3][15:0], words[2]}) + longint'(words[3][18:16]);
        expected_cycle = 5 * longint'(mark.slot) + longint'(mark.phase);
        if (host_trace)
          $display("[%0t] TIMEMARK %0d.%0d, expected %0d.%0d", $time, {words[3][15:0], words[2]},
                   words[3][18:16], mark.slot, mark.phase);
        check(seen_cycle == expected_cycle,
              $sformatf("TIMEMARK stored %0d cycles after slot 0, expected %0d (%0d cycles early)", seen_cycle,
                        expected_cycle, expected_cycle - seen_cycle));
        check_eq(words[1][8], 1'b0, "TIMEMARK LOST with no timemark lost");
        check_eq(words[1][23:16], 0, "TIMEMARK LOST_COUNT with no timemark lost");
        host_check_zero(words, 5, "TIMEMARK");
      end
      8'd2: begin
        host_captures_seen++;
        host_capture_id = words[4][7:0];
        check_eq(words[2][2:0], 0, "CAPTURE time on a snapshot sample");
        host_check_zero(words, 5, "CAPTURE");
      end
      default: check(1'b0, $sformatf("EVENT code %0d", words[1][7:0]));
    endcase
  endfunction

  // The record belongs to the oldest expected timemark at its time, and the
  // timemarks ahead of that one were lost.
  function void host_check_lossy_mark(record_words_t words);
    longint seen_cycle;
    seen_cycle = 5 * longint'({words[3][15:0], words[2]}) + longint'(words[3][18:16]);
    while (host_marks.size() != 0 && 5 * longint'(host_marks[0].slot) + longint'(host_marks[0].phase) < seen_cycle)
    begin
      void'(host_marks.pop_front());
      host_lossy_lost();
    end
    if (host_marks.size() == 0 || 5 * longint'(host_marks[0].slot) + longint'(host_marks[0].phase) != seen_cycle) begin
      check(1'b0, $sformatf("TIMEMARK record at %0d.%0d matches no timemark", {words[3][15:0], words[2]},
                            words[3][18:16]));
      return;
    end
    void'(host_marks.pop_front());
    host_lossy_records++;
    check_eq(words[1][8], words[1][23:16] != 0, $sformatf("TIMEMARK LOST flag with LOST_COUNT %0d", words[1][23:16]));
    host_lossy_counts.push_back(words[1][23:16]);
    host_check_zero(words, 5, "TIMEMARK");
  endfunction

  // Only a timemark that finds four records waiting is lost.
  function void host_lossy_lost();
    check(host_lossy_records >= host_lossy_floor + 4,
          $sformatf("timemark lost with %0d of its burst recorded ahead of it", host_lossy_records - host_lossy_floor));
    host_lossy_ahead.push_back(host_lossy_records);
  endfunction

  function void host_check_acq(record_words_t words);
    host_acq_t job;
    if (host_acqs.size() == 0) begin
      check(1'b0, $sformatf("ACQ record with tag %0d and none expected", words[0][23:16]));
      return;
    end
    job = host_acqs.pop_front();
    check_eq(words[0][12:8], 0, "ACQ channel");
    check_eq(words[0][23:16], job.tag, "ACQ tag");
    check_eq(words[0][15:13], job.status, $sformatf("ACQ status of tag %0d", job.tag));

    // Host jobs here are exhaustive, so STEP and FACTOR are 0 whatever the status.
    check_eq(words[1][31:27], 0, $sformatf("ACQ STEP and FACTOR of exhaustive tag %0d", job.tag));
    if (job.status == 3) begin
      check_eq(words[1], 0, $sformatf("ACQ word 1 of rejected tag %0d", job.tag));
      check_eq(words[2][31:8], 0, $sformatf("ACQ cycles of rejected tag %0d", job.tag));
      host_check_zero(words, 3, "rejected ACQ");
    end
  endfunction

  function void host_check_meas_hdr(record_words_t words);
    if (host_meas_period == 0) begin
      check(1'b0, $sformatf("MEAS_HDR for slot %0d with measurements off", {words[2][15:0], words[1]}));
      return;
    end
    check_eq(host_meas_pending, 0, "MEAS records of the previous epoch");
    check_eq({words[2][15:0], words[1]}, host_meas_next, "MEAS_HDR latch slot");
    check_eq(words[2][31:16], host_meas_count[15:0], "MEAS_HDR epoch count");
    check_eq(words[3][23:0] & ~host_trk_mask, 0, "MEAS_HDR channels");
    check_eq(words[0][12:8], 0, "MEAS_HDR channel");
    host_check_zero(words, 4, "MEAS_HDR");
    host_meas_pending      = words[3][23:0];
    host_meas_last_channel = -1;
    host_meas_next         = host_meas_next + host_meas_period;
    host_meas_count++;
    host_meas_seen++;
  endfunction

  function void host_check_meas(record_words_t words);
    int channel;
    channel = words[0][12:8];
    check(channel < 24 && host_meas_pending[channel], $sformatf("MEAS for channel %0d is listed", channel));
    check(channel > host_meas_last_channel, $sformatf("MEAS for channel %0d in ascending order", channel));
    check_eq(words[7][15:0], 16'(host_meas_count - 1), "MEAS epoch count");
    if (channel < 24) host_meas_pending[channel] = 1'b0;
    host_meas_last_channel = channel;
  endfunction

  // Dump and discriminator contents need the tracking model, so only their
  // pairing and spacing are checked here.
  function void host_check_dump(record_words_t words);
    int          channel;
    logic [15:0] step;
    channel = words[0][12:8];
    if (channel >= 24 || !host_trk_mask[channel]) begin
      check(1'b0, $sformatf("record type %0d for channel %0d", words[0][7:0], channel));
      return;
    end
    if (words[0][7:0] == 8'h01) begin
      check(!host_disc_due[channel], $sformatf("DISC before the next DUMP of channel %0d", channel));
      if (host_dumps[channel] != 0) begin
        step = words[1][15:0] - host_dump_where[channel][15:0];
        check(step == 63 || step == 64, $sformatf("dump of channel %0d %0d blocks after the last", channel, step));
      end
      host_dump_where[channel] = words[1];
      host_disc_due[channel]   = 1'b1;
      host_dumps[channel]++;
    end else begin
      check(host_disc_due[channel], $sformatf("DISC of channel %0d follows a DUMP", channel));
      check_eq(words[1], host_dump_where[channel], $sformatf("DISC location of channel %0d", channel));
      host_disc_due[channel] = 1'b0;
    end
  endfunction

  function void host_check_record(record_words_t words);
    int unsigned seq;
    seq = words[0][31:24];
    if (host_seq_last >= 0) check_eq(seq, (host_seq_last + 1 + host_seq_skip) % 256, "record SEQ");
    host_seq_last = seq;
    host_seq_skip = 0;
    if (host_trace)
      $display("[%0t] record type %0d channel %0d seq %0d word1 0x%08h word2 0x%08h", $time, words[0][7:0],
               words[0][12:8], seq, words[1], words[2]);
    case (words[0][7:0])
      8'h01, 8'h02: host_check_dump(words);
      8'h03:        host_check_meas_hdr(words);
      8'h04:        host_check_meas(words);
      8'h05:        host_check_acq(words);
      8'h06:        host_check_event(words);
      default:      check(1'b0, $sformatf("record type 0x%02h", words[0][7:0]));
    endcase
  endfunction

  // -------------------------------------------------------------------------
  // Rings
  // -------------------------------------------------------------------------
  // RPTR is cleared before the SIZE write, which is refused at or below it.
  task host_ring_setup(input int ring, input logic [31:0] base, input int unsigned size);
    logic [31:0] size_now;
    host_write(host_ring_reg(ring, HOST_RING_CTRL), 32'h0);
    host_write(host_ring_reg(ring, HOST_RING_BASE), base);
    host_read(host_ring_reg(ring, HOST_RING_SIZE), size_now);
    if (size_now != 0) host_write(host_ring_reg(ring, HOST_RING_RPTR), 32'h0);
    host_write(host_ring_reg(ring, HOST_RING_SIZE), size);
    host_write(host_ring_reg(ring, HOST_RING_RPTR), 32'h0);
    host_ring_base_addr[ring] = base;
    host_ring_size[ring]      = size;
    host_ring_rptr[ring]      = 0;
    host_write(host_ring_reg(ring, HOST_RING_CTRL), 32'h1);
  endtask

  task host_unread(input int ring, output int unsigned count);
    logic [31:0] wptr;
    host_read(host_ring_reg(ring, HOST_RING_WPTR), wptr);
    count = (wptr + host_ring_size[ring] - host_ring_rptr[ring]) % host_ring_size[ring];
  endtask

  // Read and check every new record, then hand the slots back.
  task host_drain(input int ring, output int unsigned count);
    logic [31:0] wptr;
    int unsigned rptr;
    count = 0;
    if (host_ring_size[ring] == 0) return;
    host_read(host_ring_reg(ring, HOST_RING_WPTR), wptr);
    rptr = host_ring_rptr[ring];
    while (rptr != wptr && count < host_ring_size[ring]) begin
      record_words_t words;
      for (int word = 0; word < 8; word++)
        words[word] = axi_mem.read_word(host_ring_base_addr[ring] + 32 * rptr + 4 * word);
      host_check_record(words);
      rptr = (rptr + 1 == host_ring_size[ring]) ? 0 : rptr + 1;
      count++;
    end
    host_ring_rptr[ring] = rptr;
    if (count != 0) host_write(host_ring_reg(ring, HOST_RING_RPTR), rptr);
  endtask

  task host_wait_unread(input int ring, input int unsigned want, input int unsigned limit);
    int unsigned count;
    longint      start;
    start = host_cycle_now();
    do begin
      host_unread(ring, count);
      if (count >= want) break;
      core_cycles(16);
    end while (host_cycle_now() - start < limit);
    check(count >= want, $sformatf("%0d records landed within %0d cycles (seen %0d)", want, limit, count));
  endtask

  // -------------------------------------------------------------------------
  // Record sources
  // -------------------------------------------------------------------------
  // The edge is driven mid-cycle, so the only cycle that starts two to three
  // cycles after it is the third one (HOST_MARK_DELAY).
  task host_timemark(input bit recorded = 1'b1, input int unsigned low_cycles = HOST_MARK_LOW);
    longint stored;
    @(negedge core_clk);
    timemark = 1'b1;
    check(host_anchor >= 0, "receiver time known at a timemark");
    stored = host_cycle_now() + HOST_MARK_DELAY - host_anchor;
    host_last_mark = '{slot: longint'(stored / 5), phase: int'(stored % 5)};
    if (recorded) host_marks.push_back(host_last_mark);
    repeat ($urandom_range(4, 6)) @(negedge core_clk);
    timemark = 1'b0;
    repeat (low_cycles) @(negedge core_clk);
  endtask

  // Jobs with a 100-sample segment are rejected without a search.
  task host_reject_setup();
    host_write(HOST_JOB_BINS, 32'd1);
    host_write(HOST_JOB_SEGMENT, 32'h0001_0064);
    host_write(HOST_JOB_CONTROL, 32'h0);
  endtask

  task host_push_reject(input int unsigned tag);
    logic [31:0] unused;
    bit          error;
    host_write(HOST_JOB_PRN, {8'h0, 8'(tag), 6'h0, HOST_G2_INIT});
    for (int attempt = 0; attempt < 50; attempt++) begin
      host_apb(1'b1, HOST_JOB_PUSH, 32'h1, unused, error);
      if (!error) break;
      core_cycles(40);
    end
    check(!error, $sformatf("push of rejected job %0d accepted", tag));
    if (!error) host_acqs.push_back('{tag: tag % 256, status: 3});
  endtask

  task host_meas_start(input int unsigned period_ms);
    longint unsigned period;
    longint unsigned time_before, time_after;
    longint unsigned first_before, first_after;
    logic [31:0]     count;
    period = period_ms * HOST_SLOTS_PER_MS;

    // keep the first epoch away from the write so that it is known exactly
    do begin
      host_read_time(time_before);
      if ((time_before + HOST_MEAS_GUARD) % period != 0 && period - (time_before + HOST_MEAS_GUARD) % period > 64) break;
      core_cycles(100);
    end while (1);
    host_read(HOST_MEAS_COUNT, count);
    host_read_time(time_before);
    host_write(HOST_MEAS_CTRL, {16'(period_ms), 15'h0, 1'b1});
    host_read_time(time_after);
    first_before = (time_before + HOST_MEAS_GUARD + period - 1) / period * period;
    first_after  = (time_after + HOST_MEAS_GUARD + period - 1) / period * period;
    check_eq(first_after, first_before, "first epoch known at the MEAS_EN write");
    host_meas_next   = first_before;
    host_meas_period = period;
    host_meas_count  = count;
  endtask

  // Stop well clear of an epoch, after every earlier one has been delivered.
  task host_meas_stop(input int ring);
    longint unsigned now;
    longint          start;
    int unsigned     count;
    start = host_cycle_now();
    do begin
      host_drain(ring, count);
      host_read_time(now);
      if (host_meas_next >= now + 1024) break;
      core_cycles(100);
    end while (host_cycle_now() - start < 4 * HOST_CYCLES_PER_MS);
    check(host_meas_next >= now + 1024, $sformatf("MEAS_HDR for slot %0d delivered", host_meas_next));
    host_write(HOST_MEAS_CTRL, 32'h0001_0000);
    host_meas_period = 0;
  endtask

  // Program channels so that all their code epochs fall in one block.
  task host_channels_start(input int unsigned count);
    longint unsigned now;
    longint unsigned target;
    longint unsigned block;
    longint unsigned chips;
    logic [31:0]     value;

    host_write(HOST_CH_CODE_FRAC, 32'h0);
    host_write(HOST_CH_CODE_RATE, HOST_CODE_RATE);
    host_write(HOST_CH_CARR_PHASE, 32'h0);
    host_write(HOST_CH_CARR_FREQ, 32'h0);
    host_write(HOST_CH_MODE, 32'h1);
    host_read_time(now);
    target = 64 * (now / HOST_BLOCK_SLOTS + 4 * count + 16) + 32;

    for (int channel = 0; channel < int'(count); channel++) begin
      // The channel is processed from the block being filled at the commit.
      host_early_in_block(now);
      block = now / HOST_BLOCK_SLOTS;
      chips = ((target - 64 * block) / 4) % 1023;
      host_write(HOST_CH_PRN, 32'(10'h3FF - 10'(channel)));
      host_write(HOST_CH_CODE_CHIP, 32'((1023 - chips) % 1023));
      host_write(HOST_CH_COMMIT, {22'h0, HOST_FULL, 3'h0, 5'(channel)});
      host_poll(HOST_CH_STATUS, 32'h1, 32'h0, 3000, $sformatf("commit of channel %0d done", channel));
      host_read(HOST_CH_COMMIT_BLOCK, value);
      check_eq(value, 32'(block), $sformatf("channel %0d joins with the block being filled", channel));
      host_trk_mask[channel] = 1'b1;
    end
    host_expect(HOST_CH_ENABLED, 32'(host_trk_mask), "enabled channels");
  endtask

  // -------------------------------------------------------------------------
  // Test frame
  // -------------------------------------------------------------------------
  task host_begin();
    int unsigned waited;
    waited = 0;
    while (host_anchor < 0 && waited < 1000) begin
      @(posedge core_clk);
      waited++;
    end
    check(host_anchor >= 0, "slot 0 strobe seen after reset");
    host_expect_clear();
    host_backpressure(1'b0);
    host_started = 1'b1;
  endtask

  task host_end();
    check_eq(host_rxtime_errors, 0, "receiver time monitor errors");
    check_eq(host_axi_errors, 0, "AXI monitor errors");
    check_eq(host_clk_req_errors, 0, "cycles with core_clk_req low");
    check_eq(axi_mem.protocol_errors, 0, "AXI memory protocol errors");
    check_eq(acq_pwr.protocol_errors + snap_pwr.protocol_errors - host_pwr_errors_allowed, 0,
             "power handshake errors");
    check_eq(host_marks.size(), 0, "timemark records missing");
    check_eq(host_acqs.size(), 0, "ACQ records missing");
    $display("cycles: %0d", cycle);
  endtask

  // -------------------------------------------------------------------------
  // Register table
  // -------------------------------------------------------------------------
  function void host_reg(logic [11:0] offset, string name, host_access_e access, logic [31:0] reset,
                         logic [31:0] mask, logic [31:0] care = 32'hFFFF_FFFF, bit live = 1'b0);
    host_regs.push_back('{offset: offset, name: name, access: access, reset: reset, mask: mask, care: care,
                          live: live});
  endfunction

  function void host_reg_map();
    host_regs.delete();
    host_reg(12'h000, "ID",              HOST_RO,  32'h4D4E4D01, 32'h0000_0000);
    host_reg(12'h004, "CTRL",            HOST_RW,  32'h0000_0000, 32'h0000_0001);
    host_reg(12'h008, "STATUS",          HOST_RO,  32'h0000_0000, 32'h0000_0000, 32'hFFFF_FFFE, 1'b1);
    host_reg(12'h00C, "IRQ_STATUS",      HOST_W1C, 32'h0000_0000, 32'h0000_07FF);
    host_reg(12'h010, "IRQ_ENABLE",      HOST_RW,  32'h0000_0000, 32'h0000_07FF);
    host_reg(12'h014, "IRQ_COAL",        HOST_RW,  32'h0000_0001, 32'hFFFF_00FF);
    host_reg(12'h040, "FE_CTRL",         HOST_RW,  32'h000A_0601, 32'h001F_0F0F);
    host_reg(12'h044, "BLANK_CFG",       HOST_RW,  32'h0000_0000, 32'hFFFF_3F1F);
    host_reg(12'h048, "AGC_WINDOW",      HOST_RW,  32'h0000_0000, 32'h00FF_FFFF);
    host_reg(12'h04C, "AGC_I_MAG",       HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h050, "AGC_I_POS",       HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h054, "AGC_Q_MAG",       HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h058, "AGC_Q_POS",       HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h05C, "FE_GAPS",         HOST_RO,  32'h0000_0000, 32'h0000_0000, 32'h0, 1'b1);
    host_reg(12'h060, "FE_OVERFLOWS",    HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h064, "FE_BLANKED",      HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h068, "FE_START_LO",     HOST_RO,  32'h0000_0000, 32'h0000_0000, 32'h0, 1'b1);
    host_reg(12'h06C, "FE_START_HI",     HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h080, "RXTIME_LO",       HOST_RO,  32'h0000_0000, 32'h0000_0000, 32'h0, 1'b1);
    host_reg(12'h084, "RXTIME_HI",       HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h088, "MEAS_CTRL",       HOST_RW,  32'h0001_0000, 32'hFFFF_0001);
    host_reg(12'h08C, "MEAS_COUNT",      HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h090, "PPS_TIME_LO",     HOST_RW,  32'h0000_0000, 32'hFFFF_FFFF);
    host_reg(12'h094, "PPS_TIME_HI",     HOST_RW,  32'h0000_0000, 32'h0000_FFFF);
    host_reg(12'h098, "PPS_PERIOD",      HOST_RW,  32'h00F9_C180, 32'hFFFF_FFFF);
    host_reg(12'h09C, "PPS_CTRL",        HOST_RW,  32'h003F_F000, 32'hFFFF_FF71);
    host_reg(12'h0A0, "TMARK_LO",        HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h0A4, "TMARK_HI",        HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h0A8, "TMARK_LOST",      HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h0AC, "SKIP_COUNT",      HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h0B0, "WAKE_T1_LO",      HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h0B4, "WAKE_T1_HI",      HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h0C0, "PWR_CTRL",        HOST_RW,  32'h0000_B001, 32'h0007_F103);
    // ACQ_ISO and SNAP_ISO read 1 from reset, because both domains start off and clamped.
    host_reg(12'h0C4, "PWR_STATUS",      HOST_RO,  32'h0000_0024, 32'h0000_0000);
    host_reg(12'h0C8, "TICK_COUNT",      HOST_RO,  32'h0000_0000, 32'h0000_0000, 32'h0, 1'b1);
    host_reg(12'h0CC, "CAL_VALUE",       HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h0D0, "CYCLE_COUNT",     HOST_RO,  32'h0000_0000, 32'h0000_0000, 32'h0, 1'b1);
    host_reg(12'h0D4, "ENG0_ON",         HOST_RO,  32'h0000_0000, 32'h0000_0000, 32'hFFFF_FFFF, 1'b1);
    host_reg(12'h0D8, "ENG1_ON",         HOST_RO,  32'h0000_0000, 32'h0000_0000, 32'hFFFF_FFFF, 1'b1);
    host_reg(12'h0DC, "COUNT_CLEAR",     HOST_WO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h0E0, "SLEEP_CTRL",      HOST_RW,  32'h0000_0000, 32'h0000_0003);
    host_reg(12'h0E4, "SLEEP_REQ",       HOST_WO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h0E8, "SLEEP_TICKS",     HOST_RW,  32'h0000_8000, 32'h00FF_FFFF);
    host_reg(12'h0EC, "WAKE_MS",         HOST_RW,  32'h0000_0064, 32'h0000_FFFF);
    host_reg(12'h0F0, "SLEEP_STATUS",    HOST_W1C, 32'h0000_0100, 32'h0000_0100);
    host_reg(12'h0F4, "SLEEP_COUNT",     HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h0F8, "SLEEP_ELAPSED",   HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h0FC, "SLEEP_RESUME",    HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h100, "JOB_PRN",         HOST_RW,  32'h0000_0000, 32'h00FF_03FF);
    host_reg(12'h104, "JOB_DOPPLER",     HOST_RW,  32'h0000_0000, 32'hFFFF_FFFF);
    host_reg(12'h108, "JOB_STEP",        HOST_RW,  32'h0000_0000, 32'hFFFF_FFFF);
    host_reg(12'h10C, "JOB_BINS",        HOST_RW,  32'h0000_0029, 32'h0000_00FF);
    host_reg(12'h110, "JOB_SEGMENT",     HOST_RW,  32'h0001_07FE, 32'h00FF_7FFF);
    host_reg(12'h114, "JOB_CONTROL",     HOST_RW,  32'h0000_0000, 32'h00FF_0F07);
    host_reg(12'h118, "JOB_THRESHOLD",   HOST_RW,  32'h0280_0220, 32'hFFFF_FFFF);
    host_reg(12'h11C, "JOB_PUSH",        HOST_WO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h120, "ACQ_STATUS",      HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h124, "ACQ_ABORT",       HOST_WO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h128, "SNAP_CTRL",       HOST_RW,  32'h0000_0000, 32'h0000_0007);
    host_reg(12'h12C, "SNAP_TIME_LO",    HOST_RW,  32'h0000_0000, 32'hFFFF_FFFF);
    host_reg(12'h130, "SNAP_TIME_HI",    HOST_RW,  32'h0000_0000, 32'h0000_FFFF);
    host_reg(12'h134, "SNAP_T0_LO",      HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h138, "SNAP_T0_HI",      HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h140, "JOB_FOLD",        HOST_RW,  32'h0000_0002, 32'h0000_0007);
    host_reg(12'h200, "CH_PRN",          HOST_RW,  32'h0000_0000, 32'h0000_03FF);
    host_reg(12'h204, "CH_CODE_CHIP",    HOST_RW,  32'h0000_0000, 32'h0000_03FF);
    host_reg(12'h208, "CH_CODE_FRAC",    HOST_RW,  32'h0000_0000, 32'hFFFF_FFFF);
    host_reg(12'h20C, "CH_CODE_RATE",    HOST_RW,  32'h4000_0000, 32'hFFFF_FFFF);
    host_reg(12'h210, "CH_CARR_PHASE",   HOST_RW,  32'h0000_0000, 32'hFFFF_FFFF);
    host_reg(12'h214, "CH_CARR_FREQ",    HOST_RW,  32'h0000_0000, 32'hFFFF_FFFF);
    host_reg(12'h218, "CH_SPACING",      HOST_RW,  32'h0100_0080, 32'h01FF_00FF);
    host_reg(12'h21C, "CH_MODE",         HOST_RW,  32'h0000_0001, 32'h0000_0007);
    host_reg(12'h220, "CH_COMMIT",       HOST_WO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h224, "CH_STATUS",       HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h228, "CH_ENABLED",      HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h22C, "CH_COMMIT_BLOCK", HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h400, "LOOP_CTRL",       HOST_RW,  32'h0006_0501, 32'h000F_0F07);
    host_reg(12'h404, "PLL_K1",          HOST_RW,  32'h000D_C3E1, 32'h001F_FFFF);
    host_reg(12'h408, "PLL_K2",          HOST_RW,  32'h0006_AA09, 32'h001F_FFFF);
    host_reg(12'h40C, "PLL_K3",          HOST_RW,  32'h0000_939A, 32'h001F_FFFF);
    host_reg(12'h410, "FLL_K1",          HOST_RW,  32'h0007_BAD4, 32'h001F_FFFF);
    host_reg(12'h414, "FLL_K2",          HOST_RW,  32'h0001_DACE, 32'h001F_FFFF);
    host_reg(12'h418, "DLL_K1",          HOST_RW,  32'h0003_8333, 32'h001F_FFFF);
    host_reg(12'h41C, "DLL_K2",          HOST_RW,  32'h000E_EF24, 32'h001F_FFFF);
    host_reg(12'h420, "CODE_AID",        HOST_RW,  32'h000A_AA39, 32'h001F_FFFF);
    host_reg(12'h424, "PLOCK_THR",       HOST_RW,  32'h004D_0080, 32'h00FF_00FF);
    host_reg(12'h428, "CLOCK_THR",       HOST_RW,  32'h019A_0300, 32'h0FFF_0FFF);
    host_reg(12'h42C, "PLL_BIT_K1",      HOST_RW,  32'h0012_E828, 32'h001F_FFFF);
    host_reg(12'h430, "PLL_BIT_K2",      HOST_RW,  32'h0009_9724, 32'h001F_FFFF);
    host_reg(12'h434, "PLL_BIT_K3",      HOST_RW,  32'h0002_C4CD, 32'h001F_FFFF);
    host_reg(12'h438, "FLL_BIT_K1",      HOST_RW,  32'h000C_EF24, 32'h001F_FFFF);
    host_reg(12'h43C, "FLL_BIT_K2",      HOST_RW,  32'h0003_AF0B, 32'h001F_FFFF);
    host_reg(12'h440, "BSYNC_CFG",       HOST_RW,  32'h0000_0408, 32'h0001_3F3F);
    host_reg(12'h444, "LOSS_CFG",        HOST_RW,  32'h0064_1900, 32'hFFFF_FFFF);
    host_reg(12'h448, "REACQ_STEP",      HOST_RW,  32'h0010_0400, 32'hFFFF_FFFF);
    host_reg(12'h44C, "REACQ_BINS",      HOST_RW,  32'h0000_0005, 32'h0000_00FF);
    host_reg(12'h450, "REACQ_SEGMENT",   HOST_RW,  32'h0001_07FE, 32'h00FF_7FFF);
    host_reg(12'h454, "REACQ_CONTROL",   HOST_RW,  32'h0000_0000, 32'h00FF_0F00);
    host_reg(12'h458, "REACQ_THRESHOLD", HOST_RW,  32'h0200_0200, 32'hFFFF_FFFF);
    host_reg(12'h460, "BSYNC_STATUS",    HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h464, "LOST_STATUS",     HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h468, "REACQ_PENDING",   HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h46C, "REACQ_PUSHED",    HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h470, "REACQ_REFUSED",   HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h474, "REACQ_CANCELLED", HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h478, "POST_DROPS",      HOST_RO,  32'h0000_0000, 32'h0000_0000);
    host_reg(12'h47C, "POST_CLEAR",      HOST_WO,  32'h0000_0000, 32'h0000_0000);
    for (int ring = 0; ring < 2; ring++) begin
      string prefix;
      prefix = ring == 0 ? "MRING_" : "BRING_";
      host_reg(host_ring_reg(ring, HOST_RING_BASE),   {prefix, "BASE"},   HOST_RW,  32'h0, 32'hFFFF_FFE0);
      host_reg(host_ring_reg(ring, HOST_RING_SIZE),   {prefix, "SIZE"},   HOST_RW,  32'h0, 32'h0000_FFFF);
      host_reg(host_ring_reg(ring, HOST_RING_RPTR),   {prefix, "RPTR"},   HOST_RW,  32'h0, 32'h0000_FFFF);
      host_reg(host_ring_reg(ring, HOST_RING_WPTR),   {prefix, "WPTR"},   HOST_RO,  32'h0, 32'h0000_0000);
      host_reg(host_ring_reg(ring, HOST_RING_CTRL),   {prefix, "CTRL"},   HOST_RW,  32'h0, 32'h0000_0001);
      host_reg(host_ring_reg(ring, HOST_RING_STATUS), {prefix, "STATUS"}, HOST_W1C, 32'h0, 32'h0000_001E);
      host_reg(host_ring_reg(ring, HOST_RING_DROPS),  {prefix, "DROPS"},  HOST_RO,  32'h0, 32'h0000_0000);
    end
  endfunction

  function int host_find(logic [11:0] offset);
    foreach (host_regs[index]) if (host_regs[index].offset == {offset[11:2], 2'b00}) return index;
    return -1;
  endfunction

  // Adjust a pattern so that the write is accepted and starts nothing.
  function logic [31:0] host_legal(logic [11:0] offset, logic [31:0] value, bit quiet);
    case (offset)
      HOST_MEAS_CTRL: begin
        value[0] = 1'b0;
        if (value[31:16] == 0) value[16] = 1'b1;
      end
      HOST_PPS_CTRL: begin
        value[0] = 1'b0;
        if (value[6:4] > 4) value[6] = 1'b0;
      end
      HOST_SNAP_CTRL: value[0] = 1'b0;
      12'h0E0: value[0] = 1'b0;
      12'h0E8: if (value[23:0] == 0) value[0] = 1'b1;
      12'h0EC: if (value[15:0] == 0) value[0] = 1'b1;
      12'h400: if (value[19:16] > 4'd8) value[19] = 1'b0;
      HOST_CH_CODE_CHIP: if (value[9:0] == 10'h3FF) value[0] = 1'b0;
      HOST_AGC_WINDOW: if (value != 0) value[23] = 1'b1;
      HOST_PWR_CTRL: begin
        if (value[8]) value[15:12] = 4'hF;
        if (value[15:12] + value[18:16] > 20) value[18:16] = 3'(20 - value[15:12]);
        if (quiet) begin
          value[1] = 1'b0;
          value[8] = 1'b0;
        end
      end
      HOST_PLOCK_THR: if (value[23:16] > value[7:0]) {value[23:16], value[7:0]} = {value[7:0], value[23:16]};
      HOST_CLOCK_THR: if (value[27:16] > value[11:0]) {value[27:16], value[11:0]} = {value[11:0], value[27:16]};
      default: ;
    endcase
    for (int ring = 0; ring < 2; ring++) begin
      if (offset == host_ring_reg(ring, HOST_RING_SIZE)) begin
        if (value[15:0] < 2) value[1] = 1'b1;
        if (value[15:0] <= host_value[int'(host_ring_reg(ring, HOST_RING_RPTR))][15:0])
          value[15:0] = host_value[int'(host_ring_reg(ring, HOST_RING_RPTR))][15:0] + 16'd1;
      end
      if (offset == host_ring_reg(ring, HOST_RING_RPTR))
        value[15:0] = value[15:0] % host_value[int'(host_ring_reg(ring, HOST_RING_SIZE))][15:0];
      if (offset == host_ring_reg(ring, HOST_RING_CTRL)) value[0] = 1'b0;
    end
    return value;
  endfunction

  // Every static register against the values written so far
  task host_check_all(input string when);
    logic [31:0] value;
    foreach (host_regs[index]) begin
      host_reg_t entry;
      entry = host_regs[index];
      if (entry.live) continue;
      host_read(entry.offset, value);
      if (entry.access == HOST_WO) check_eq(value, 0, $sformatf("%s reads 0 %s", entry.name, when));
      else check_eq(value, host_value[int'(entry.offset)], $sformatf("%s %s", entry.name, when));
    end
  endtask

  // -------------------------------------------------------------------------
  // top_regs
  // -------------------------------------------------------------------------
  task host_regs_reset_values();
    logic [31:0] value;
    longint      rx_low;
    longint      rx_high;
    foreach (host_regs[index]) begin
      host_reg_t entry;
      entry = host_regs[index];
      host_value[int'(entry.offset)] = entry.access == HOST_WO ? 32'h0 : entry.reset;
      host_read(entry.offset, value);
      check_eq(value & entry.care, entry.reset & entry.care, $sformatf("%s reset value", entry.name));
    end

    // counters that run from reset
    host_read(HOST_RXTIME_LO, value);
    rx_low  = host_rx_at(host_access_cycle - 1);
    rx_high = host_rx_at(host_access_cycle);
    check(value >= rx_low && value <= rx_high,
          $sformatf("RXTIME_LO %0d within slots %0d to %0d since reset", value, rx_low, rx_high));
    host_read(HOST_CYCLE_COUNT, value);
    check(longint'(value) + 4 >= host_access_cycle - host_anchor && longint'(value) <= host_access_cycle - host_anchor + 4,
          $sformatf("CYCLE_COUNT %0d against %0d cycles since slot 0", value, host_access_cycle - host_anchor));

    // every slot so far is a gap, because the front-end model sends invalid entries
    host_read(HOST_FE_GAPS, value);
    rx_high = host_rx_at(host_access_cycle);
    check(value + 2 >= rx_high && value <= rx_high + 1, $sformatf("FE_GAPS %0d after %0d slots", value, rx_high));
    host_read(HOST_FE_START_LO, value);
    check(value >= 1 && value <= 32, $sformatf("FE_START %0d is the first slot after the refill", value));
    host_read(HOST_TICK_COUNT, value);
    check(longint'(value) <= longint'($time) / HOST_AON_PERIOD + 1, $sformatf("TICK_COUNT %0d since reset", value));
  endtask

  task host_regs_read_write();
    logic [31:0] patterns[4];
    logic [31:0] value;
    foreach (host_regs[index]) begin
      host_reg_t   entry;
      logic [31:0] written;
      entry = host_regs[index];
      if (entry.access != HOST_RW) continue;
      patterns = '{32'hFFFF_FFFF, 32'h0000_0000, $urandom(), $urandom()};
      foreach (patterns[pattern]) begin
        written = host_legal(entry.offset, patterns[pattern], 1'b0);
        host_write(entry.offset, written);
        host_expect(entry.offset, written & entry.mask, $sformatf("%s after writing 0x%08h", entry.name, written));
        if (entry.offset == HOST_CTRL) check_eq(fe_enable, written[0], "fe_enable follows CTRL.FE_EN");
        host_value[int'(entry.offset)] = written & entry.mask;
      end

      // ring sizes stay large so that any read pointer fits
      if (entry.offset == RING_MEAS + HOST_RING_SIZE || entry.offset == RING_BITS + HOST_RING_SIZE)
        written = 32'h0000_FFFF;
      else written = host_legal(entry.offset, entry.reset, 1'b0);
      host_write(entry.offset, written);
      host_value[int'(entry.offset)] = written & entry.mask;
    end

    // ring enable and run state
    for (int ring = 0; ring < 2; ring++) begin
      host_write(host_ring_reg(ring, HOST_RING_CTRL), 32'h1);
      host_expect(host_ring_reg(ring, HOST_RING_CTRL), 32'h1, "ring CTRL.EN set");
      host_expect(host_ring_reg(ring, HOST_RING_STATUS), 32'h1, "ring STATUS.RUN with EN");
      host_read(HOST_STATUS, value);
      check_eq(value & 32'hFFFF_FFFE, ring == 0 ? 32'h20 : 32'h40, "STATUS ring run bit");
      host_write(host_ring_reg(ring, HOST_RING_CTRL), 32'h0);
      host_poll(host_ring_reg(ring, HOST_RING_STATUS), 32'h1, 32'h0, 200, "ring stops without bursts");
    end

    // the all-ones PWR_CTRL pattern powered the array up
    host_poll(HOST_PWR_STATUS, 32'hFFFF_FFFF, 32'h24, 4000, "ACQ domain released");
  endtask

  task host_regs_aliasing();
    foreach (host_regs[index]) begin
      host_reg_t   entry;
      logic [31:0] written;
      entry = host_regs[index];
      if (entry.access != HOST_RW) continue;
      written = host_legal(entry.offset, $urandom(), 1'b1);
      host_write(entry.offset, written);
      host_value[int'(entry.offset)] = written & entry.mask;
    end
    host_check_all("after writing every register");
  endtask

  task host_regs_read_only();
    logic [31:0] value_before;
    logic [31:0] value_after;
    foreach (host_regs[index]) begin
      host_reg_t entry;
      entry = host_regs[index];
      if (entry.access != HOST_RO) continue;
      host_read(entry.offset, value_before);
      host_refused(entry.offset, ~value_before, entry.name);
      host_read(entry.offset, value_after);
      if (entry.live) check(value_after != ~value_before, $sformatf("%s not loaded by a refused write", entry.name));
      else check_eq(value_after, value_before, $sformatf("%s unchanged by a refused write", entry.name));
    end
    foreach (host_regs[index]) begin
      if (host_regs[index].access == HOST_WO)
        host_expect(host_regs[index].offset, 32'h0, $sformatf("%s reads 0", host_regs[index].name));
    end
  endtask

  task host_regs_unmapped();
    logic [31:0] value;
    bit          error;
    int unsigned gaps;
    gaps = 0;
    for (int word = 0; word < 1024; word++) begin
      logic [11:0] offset;
      bit          mapped;
      offset = 12'(4 * word);
      mapped = host_find(offset) >= 0;
      host_apb(1'b0, offset, 32'h0, value, error);
      check(error == !mapped, $sformatf("read of 0x%03h %s", offset, mapped ? "accepted" : "refused"));
      if (!mapped) begin
        gaps++;
        host_apb(1'b1, offset, $urandom(), value, error);
        check(error, $sformatf("write to unmapped 0x%03h refused", offset));
      end
    end
    check_eq(gaps, 1024 - host_regs.size(), "unmapped offsets");
    host_check_all("after writes to unmapped offsets");

    // paddr[1:0] are ignored
    for (int lane = 1; lane < 4; lane++) begin
      host_expect(HOST_ID + 12'(lane), HOST_ID_VALUE, $sformatf("ID at byte %0d", lane));
      host_write(HOST_JOB_DOPPLER + 12'(lane), 32'h1234_5600 + lane);
      host_expect(HOST_JOB_DOPPLER, 32'h1234_5600 + lane, $sformatf("JOB_DOPPLER written at byte %0d", lane));
    end
    host_write(HOST_JOB_DOPPLER, host_value[int'(HOST_JOB_DOPPLER)]);
  endtask

  task host_regs_counters();
    logic [31:0] value;
    logic [31:0] ticks;
    longint      cleared;

    host_write(HOST_PWR_CTRL, 32'h0000_B001);
    host_value[int'(HOST_PWR_CTRL)] = 32'h0000_B001;
    host_write(HOST_COUNT_CLEAR, 32'h1);
    cleared = host_access_cycle;
    core_cycles(100);
    host_read(HOST_CYCLE_COUNT, value);
    check(longint'(value) + 4 >= host_access_cycle - cleared && longint'(value) <= host_access_cycle - cleared + 4,
          $sformatf("CYCLE_COUNT %0d, %0d cycles after COUNT_CLEAR", value, host_access_cycle - cleared));
    host_expect(HOST_ENG0_ON, 32'h0, "ENG0_ON with no channel");
    host_expect(HOST_ENG1_ON, 32'h0, "ENG1_ON with no channel");

    host_read(HOST_TICK_COUNT, ticks);
    #(3 * HOST_AON_PERIOD);
    @(posedge core_clk);
    host_read(HOST_TICK_COUNT, value);
    check(value >= ticks + 2 && value <= ticks + 4, $sformatf("TICK_COUNT from %0d to %0d over three ticks", ticks, value));
    host_expect(HOST_RXTIME_HI, 32'h0, "RXTIME_HI");
  endtask

  // Raise causes one by one, then clear them with W1C writes.
  task host_regs_w1c();
    logic [31:0] causes;
    logic [31:0] status;
    logic [31:0] value;
    int unsigned count;

    host_write(HOST_IRQ_STATUS, 32'h3FF);
    host_write(HOST_IRQ_COAL, 32'h1);
    host_write(HOST_IRQ_ENABLE, 32'h0);
    host_write(HOST_AGC_WINDOW, 32'h0);
    host_write(HOST_MEAS_CTRL, 32'h0001_0000);
    host_write(HOST_PPS_CTRL, 32'h003F_F000);
    host_write(HOST_PWR_CTRL, 32'h0000_B001);
    host_write(host_ring_reg(1, HOST_RING_CTRL), 32'h0);
    host_expect(HOST_IRQ_STATUS, 32'h0, "IRQ_STATUS clear");
    host_ring_setup(0, HOST_MEAS_BASE, 4);
    causes = 32'h0;

    // timemark and ring count
    host_timemark();
    host_wait_unread(0, 1, 4000);
    host_drain(0, count);
    core_cycles(20);
    causes |= (1 << HOST_IRQ_MRING) | (1 << HOST_IRQ_TIMEMARK);
    host_expect(HOST_IRQ_STATUS, causes, "causes after a timemark record");
    host_expect(HOST_TMARK_LO, host_last_mark.slot[31:0], "TMARK_LO");
    host_expect(HOST_TMARK_HI, {1'b1, 12'h0, 3'(host_last_mark.phase), host_last_mark.slot[47:32]}, "TMARK_HI");

    // drop on a stopped ring
    host_write(RING_MEAS + HOST_RING_CTRL, 32'h0);
    host_poll(RING_MEAS + HOST_RING_STATUS, 32'h1, 32'h0, 500, "measurement ring stopped");
    host_timemark(1'b0);
    core_cycles(100);
    causes |= (1 << HOST_IRQ_MRING_DROP) | (1 << HOST_IRQ_TIMEMARK);
    host_expect(HOST_IRQ_STATUS, causes, "causes after a stopped-ring drop");
    host_expect(RING_MEAS + HOST_RING_STATUS, 1 << HOST_STOP_DROP, "STOP_DROP");
    host_expect(RING_MEAS + HOST_RING_DROPS, 32'd1, "DROPS after a stopped-ring drop");

    // AGC window
    host_write(HOST_AGC_WINDOW, 32'd64);
    core_cycles(64 * 5 + 100);
    host_write(HOST_AGC_WINDOW, 32'd0);
    causes |= 1 << HOST_IRQ_AGC;
    host_expect(HOST_IRQ_STATUS, causes, "causes after an AGC window");

    // acquisition result
    host_write(RING_MEAS + HOST_RING_CTRL, 32'h1);
    host_reject_setup();
    host_push_reject(8'hA5);
    host_wait_unread(0, 1, 4000);
    host_drain(0, count);
    core_cycles(20);
    causes |= (1 << HOST_IRQ_ACQ_DONE) | (1 << HOST_IRQ_MRING);
    host_expect(HOST_IRQ_STATUS, causes, "causes after an ACQ record");

    // error response
    host_read(RING_MEAS + HOST_RING_WPTR, value);
    axi_mem.error_burst = axi_mem.burst_count + 1;
    host_timemark(1'b0);
    host_poll(RING_MEAS + HOST_RING_STATUS, 1 << HOST_ERROR, 1 << HOST_ERROR, 4000, "ERROR after SLVERR");
    axi_mem.error_burst = 0;
    host_expect(RING_MEAS + HOST_RING_WPTR, value, "WPTR held at the failed record");
    core_cycles(20);
    causes |= (1 << HOST_IRQ_MRING_ERR) | (1 << HOST_IRQ_TIMEMARK);
    host_expect(HOST_IRQ_STATUS, causes, "causes after an error response");

    // full ring of two slots
    host_write(RING_MEAS + HOST_RING_CTRL, 32'h0);
    host_poll(RING_MEAS + HOST_RING_STATUS, 32'h1, 32'h0, 500, "measurement ring stopped");
    host_expect(RING_MEAS + HOST_RING_WPTR, 32'h2, "WPTR before a BASE write");
    host_write(RING_MEAS + HOST_RING_BASE, HOST_MEAS_BASE);
    host_expect(RING_MEAS + HOST_RING_WPTR, 32'h0, "WPTR cleared by a BASE write");
    host_write(RING_MEAS + HOST_RING_RPTR, 32'd0);
    host_write(RING_MEAS + HOST_RING_SIZE, 32'd2);
    host_ring_size[0] = 2;
    host_ring_rptr[0] = 0;
    host_write(RING_MEAS + HOST_RING_CTRL, 32'h1);
    host_seq_skip = 1;
    host_timemark();
    host_wait_unread(0, 1, 4000);
    host_timemark(1'b0);
    core_cycles(200);
    host_expect(RING_MEAS + HOST_RING_WPTR, 32'h1, "WPTR of a full ring");
    status = (1 << HOST_RUN) | (1 << HOST_ERROR) | (1 << HOST_FULL_DROP) | (1 << HOST_STOP_DROP);
    host_expect(RING_MEAS + HOST_RING_STATUS, status, "ring status after error and drops");
    host_expect(RING_MEAS + HOST_RING_DROPS, 32'd3, "DROPS after a lost and a full-ring drop");
    host_drain(0, count);

    // interrupt line against the enables
    host_expect(HOST_IRQ_STATUS, causes, "causes before clearing");
    check_eq(irq, 1'b0, "irq low with no cause enabled");
    for (int cause = 0; cause < 10; cause++) begin
      host_write(HOST_IRQ_ENABLE, 1 << cause);
      host_irq_level(causes[cause], $sformatf("irq with only cause %0d enabled", cause));
    end
    host_write(HOST_IRQ_ENABLE, 32'h3FF);

    // IRQ_STATUS clears only the bits written as 1
    host_write(HOST_IRQ_STATUS, 32'h0);
    host_expect(HOST_IRQ_STATUS, causes, "IRQ_STATUS after writing 0");
    for (int cause = 0; cause < 10; cause++) begin
      if (!causes[cause]) continue;
      host_write(HOST_IRQ_STATUS, 1 << cause);
      causes[cause] = 1'b0;
      host_expect(HOST_IRQ_STATUS, causes, $sformatf("IRQ_STATUS after clearing cause %0d", cause));
      host_irq_level(causes != 0, $sformatf("irq after clearing cause %0d", cause));
    end

    // ring status clears only the bits written as 1, and RUN is read-only
    host_write(RING_MEAS + HOST_RING_STATUS, 32'h0);
    host_expect(RING_MEAS + HOST_RING_STATUS, status, "ring status after writing 0");
    host_write(RING_MEAS + HOST_RING_STATUS, 1 << HOST_RUN);
    host_expect(RING_MEAS + HOST_RING_STATUS, status, "RUN unchanged by a W1C write");
    for (int bit_index = 1; bit_index < 5; bit_index++) begin
      if (!status[bit_index]) continue;
      host_write(RING_MEAS + HOST_RING_STATUS, 1 << bit_index);
      status[bit_index] = 1'b0;
      host_expect(RING_MEAS + HOST_RING_STATUS, status, $sformatf("ring status after clearing bit %0d", bit_index));
    end
    host_expect(RING_MEAS + HOST_RING_DROPS, 32'd3, "DROPS kept by status clears");
    host_write(RING_BITS + HOST_RING_STATUS, 32'h1F);
    host_expect(RING_BITS + HOST_RING_STATUS, 32'h0, "bit ring status");

    host_write(HOST_IRQ_ENABLE, 32'h0);
  endtask

  // A SIZE write below WPTR must clear WPTR with the new size.
  task host_regs_shrink();
    int unsigned count;
    host_seq_skip = 1;
    host_ring_setup(0, HOST_MEAS_BASE, 8);
    repeat (3) host_timemark();
    host_wait_unread(0, 3, 4000);
    host_drain(0, count);
    host_write(RING_MEAS + HOST_RING_CTRL, 32'h0);
    host_poll(RING_MEAS + HOST_RING_STATUS, 32'h1, 32'h0, 500, "measurement ring stopped");
    host_expect(RING_MEAS + HOST_RING_WPTR, 32'h3, "WPTR before a SIZE write");
    host_write(RING_MEAS + HOST_RING_RPTR, 32'd0);
    host_write(RING_MEAS + HOST_RING_SIZE, 32'd2);
    host_expect(RING_MEAS + HOST_RING_WPTR, 32'h0, "WPTR cleared by a SIZE write");
    host_ring_size[0] = 2;
    host_ring_rptr[0] = 0;
    host_write(RING_MEAS + HOST_RING_CTRL, 32'h1);
    host_timemark();
    host_wait_unread(0, 1, 4000);
    host_drain(0, count);
    host_expect(RING_MEAS + HOST_RING_WPTR, 32'h1, "record written at slot 0 of the smaller ring");
  endtask

  task test_top_regs();
    host_begin();
    host_reg_map();
    host_regs_reset_values();
    host_regs_read_write();
    host_regs_aliasing();
    host_regs_read_only();
    host_regs_unmapped();
    host_regs_counters();
    host_regs_w1c();
    host_regs_shrink();
    host_end();
  endtask

  // -------------------------------------------------------------------------
  // top_pslverr
  // -------------------------------------------------------------------------
  // Wait for an early slot of a block, so that a commit written next stays
  // pending for most of the block.
  task host_early_in_block(output longint unsigned now);
    do begin
      host_read_time(now);
      if (now % HOST_BLOCK_SLOTS >= 8 && now % HOST_BLOCK_SLOTS < 64) break;
      core_cycles(40);
    end while (1);
  endtask

  task host_pslverr_commits();
    logic [31:0] shadow[8];
    logic [31:0] value;
    longint unsigned now;
    longint unsigned block;

    shadow = '{32'h0000_0155, 32'd100, 32'h1234_5678, HOST_CODE_RATE, 32'h0BAD_F00D, 32'h0001_0000, 32'h0100_0080,
               32'h1};
    for (int index = 0; index < 8; index++) host_write(HOST_CH_PRN + 12'(4 * index), shadow[index]);

    // refused commits to a disabled channel
    for (int channel = 24; channel < 32; channel++)
      host_refused(HOST_CH_COMMIT, {22'h0, HOST_FULL, 3'h0, 5'(channel)}, $sformatf("commit to channel %0d", channel));
    host_refused(HOST_CH_COMMIT, {22'h0, 2'd3, 3'h0, 5'd3}, "commit of kind 3");
    host_refused(HOST_CH_COMMIT, {22'h0, HOST_RATE, 3'h0, 5'd3}, "RATE commit to a disabled channel");
    host_expect(HOST_CH_STATUS, 32'h0, "no commit pending after refusals");
    host_expect(HOST_CH_ENABLED, 32'h0, "no channel enabled after refusals");
    host_write(HOST_CH_COMMIT, {22'h0, HOST_DISABLE, 3'h0, 5'd3});
    host_read(HOST_CH_STATUS, value);
    check_eq(value[0], 1'b0, "DISABLE of a disabled channel completes at once");

    // chip index above 1022
    host_refused(HOST_CH_CODE_CHIP, 32'd1023, "CH_CODE_CHIP 1023");
    host_expect(HOST_CH_CODE_CHIP, shadow[1], "CH_CODE_CHIP unchanged");
    host_write(HOST_CH_CODE_CHIP, 32'd1022);
    host_expect(HOST_CH_CODE_CHIP, 32'd1022, "CH_CODE_CHIP 1022");
    host_write(HOST_CH_CODE_CHIP, shadow[1]);

    // FULL commit to a disabled channel
    host_early_in_block(now);
    block = now / HOST_BLOCK_SLOTS;
    host_write(HOST_CH_COMMIT, {22'h0, HOST_FULL, 3'h0, 5'd3});
    host_expect(HOST_CH_STATUS, 32'h0000_0301, "FULL commit of channel 3 pending");
    for (int index = 0; index < 8; index++) begin
      host_expect(HOST_CH_STATUS, 32'h0000_0301, "commit still pending");
      host_refused(HOST_CH_PRN + 12'(4 * index), ~shadow[index] & (index == 1 ? 32'h1FF : 32'hFFFF_FFFF),
                   "shadow write while pending");
    end
    host_expect(HOST_CH_STATUS, 32'h0000_0301, "commit still pending");
    host_refused(HOST_CH_COMMIT, {22'h0, HOST_FULL, 3'h0, 5'd7}, "second commit while pending");
    host_refused(HOST_CH_COMMIT, {22'h0, HOST_DISABLE, 3'h0, 5'd3}, "DISABLE while pending");
    host_expect(HOST_CH_STATUS, 32'h0000_0301, "commit still pending after the refusals");
    host_poll(HOST_CH_STATUS, 32'h1, 32'h0, 2 * 1280, "FULL commit done");
    host_expect(HOST_CH_ENABLED, 32'h0000_0008, "only channel 3 enabled");
    host_expect(HOST_CH_COMMIT_BLOCK, 32'(block), "FULL commit from the block being filled");
    for (int index = 0; index < 8; index++)
      host_expect(HOST_CH_PRN + 12'(4 * index), shadow[index], "shadow register unchanged by refused writes");
    host_trk_mask[3] = 1'b1;

    // RATE commit to the enabled channel
    host_write(HOST_CH_CODE_RATE, HOST_CODE_RATE + 32'd4096);
    host_early_in_block(now);
    host_write(HOST_CH_COMMIT, {22'h0, HOST_RATE, 3'h0, 5'd3});
    host_expect(HOST_CH_STATUS, 32'h0000_0301, "RATE commit of channel 3 pending");
    host_refused(HOST_CH_CARR_FREQ, 32'h0000_0100, "shadow write while a RATE commit is pending");
    host_expect(HOST_CH_CARR_FREQ, shadow[5], "CH_CARR_FREQ unchanged");
    host_poll(HOST_CH_STATUS, 32'h1, 32'h0, 2 * 1280, "RATE commit done");
    host_write(HOST_CH_COMMIT, {22'h0, HOST_DISABLE, 3'h0, 5'd3});
    host_poll(HOST_CH_STATUS, 32'h1, 32'h0, 2 * 1280, "DISABLE commit done");
    host_expect(HOST_CH_ENABLED, 32'h0, "channel 3 disabled");
  endtask

  task host_pslverr_meas_pps();
    longint unsigned now;
    int unsigned     pulses;

    host_write(HOST_MEAS_CTRL, 32'h0001_0001);
    host_refused(HOST_MEAS_CTRL, 32'h0002_0001, "MEAS_EN set while set");
    host_refused(HOST_MEAS_CTRL, 32'h0001_0001, "same MEAS_CTRL while set");
    host_expect(HOST_MEAS_CTRL, 32'h0001_0001, "MEAS_CTRL unchanged");
    host_write(HOST_MEAS_CTRL, 32'h0001_0000);
    host_refused(HOST_MEAS_CTRL, 32'h0000_0001, "MEAS_CTRL with PERIOD_MS 0");
    host_expect(HOST_MEAS_CTRL, 32'h0001_0000, "MEAS_CTRL unchanged");

    // offsets 5 to 7, with EN set, must leave the pin idle
    host_read_time(now);
    host_write(HOST_PPS_TIME_LO, 32'(now + 100));
    host_write(HOST_PPS_TIME_HI, 32'((now + 100) >> 32));
    host_write(HOST_PPS_PERIOD, 32'h0);
    for (int offset = 5; offset < 8; offset++)
      host_refused(HOST_PPS_CTRL, {24'h4, 1'b0, 3'(offset), 4'h1}, $sformatf("PPS_CTRL OFFSET %0d", offset));
    host_expect(HOST_PPS_CTRL, 32'h003F_F000, "PPS_CTRL unchanged");
    pulses = 0;
    repeat (1200) begin
      @(posedge core_clk);
      if (pps) pulses++;
    end
    check_eq(pulses, 0, "no pulse after refused PPS_CTRL writes");

    // the same pulse with OFFSET 4 is accepted and seen
    host_read_time(now);
    host_write(HOST_PPS_TIME_LO, 32'(now + 100));
    host_write(HOST_PPS_CTRL, {24'h4, 1'b0, 3'd4, 4'h1});
    repeat (1200) begin
      @(posedge core_clk);
      if (pps) pulses++;
    end
    check_eq(pulses, 4 * 5, "pulse of four slots after an accepted PPS_CTRL write");
    host_write(HOST_PPS_CTRL, 32'h003F_F000);
  endtask

  task host_pslverr_rings();
    int unsigned count;
    for (int ring = 0; ring < 2; ring++) begin
      logic [31:0] base;
      logic [31:0] wptr;
      base = ring == 0 ? HOST_MEAS_BASE : HOST_BITS_BASE;
      host_ring_setup(ring, base, 8);
      if (ring == 0) begin
        host_timemark();
        host_wait_unread(0, 1, 4000);
      end
      host_read(host_ring_reg(ring, HOST_RING_WPTR), wptr);
      host_refused(host_ring_reg(ring, HOST_RING_BASE), base + 32'h1000, "BASE while enabled");
      host_refused(host_ring_reg(ring, HOST_RING_SIZE), 32'd16, "SIZE while enabled");
      host_expect(host_ring_reg(ring, HOST_RING_BASE), base, "BASE unchanged");
      host_expect(host_ring_reg(ring, HOST_RING_SIZE), 32'd8, "SIZE unchanged");
      host_expect(host_ring_reg(ring, HOST_RING_WPTR), wptr, "WPTR unchanged");
      host_refused(host_ring_reg(ring, HOST_RING_RPTR), 32'd8, "RPTR equal to SIZE");
      host_refused(host_ring_reg(ring, HOST_RING_RPTR), 32'hFFFF, "RPTR above SIZE");
      host_expect(host_ring_reg(ring, HOST_RING_RPTR), 32'd0, "RPTR unchanged");
      host_write(host_ring_reg(ring, HOST_RING_CTRL), 32'h0);
      host_poll(host_ring_reg(ring, HOST_RING_STATUS), 32'h1, 32'h0, 500, "ring stopped");
      host_refused(host_ring_reg(ring, HOST_RING_SIZE), 32'd1, "SIZE 1");
      host_refused(host_ring_reg(ring, HOST_RING_SIZE), 32'd0, "SIZE 0");
      host_expect(host_ring_reg(ring, HOST_RING_SIZE), 32'd8, "SIZE unchanged");
      host_expect(host_ring_reg(ring, HOST_RING_WPTR), wptr, "WPTR unchanged");
      host_write(host_ring_reg(ring, HOST_RING_RPTR), 32'd7);
      host_expect(host_ring_reg(ring, HOST_RING_RPTR), 32'd7, "RPTR of SIZE - 1");
      host_write(host_ring_reg(ring, HOST_RING_RPTR), wptr);
      host_ring_rptr[ring] = wptr;
    end
    host_ring_rptr[0] = 0;
    host_write(RING_MEAS + HOST_RING_RPTR, 32'd0);
    host_write(RING_MEAS + HOST_RING_CTRL, 32'h1);
    host_drain(0, count);
  endtask

  // A capture keeps eight full-size jobs queued for far longer than the pushes.
  task host_pslverr_jobs();
    logic [31:0] value;
    logic [31:0] unused;
    bit          error;
    int unsigned accepted;
    int unsigned refused;
    int unsigned count;

    host_ring_setup(0, HOST_MEAS_BASE, 64);
    host_write(HOST_JOB_BINS, 32'd41);
    host_write(HOST_JOB_STEP, 32'd1049600);
    host_write(HOST_JOB_SEGMENT, 32'h0001_07FE);
    host_write(HOST_JOB_CONTROL, 32'h0);
    host_write(HOST_SNAP_CTRL, 32'h1);
    host_refused(HOST_SNAP_CTRL, 32'h1, "capture while a capture runs");

    accepted = 0;
    refused  = 0;
    for (int attempt = 0; attempt < 10 && refused == 0; attempt++) begin
      logic [31:0] level;
      host_read(HOST_ACQ_STATUS, level);
      host_write(HOST_JOB_PRN, {8'h0, 8'(8'h40 + attempt), 6'h0, HOST_G2_INIT});
      host_apb(1'b1, HOST_JOB_PUSH, 32'h1, unused, error);
      if (error) begin
        refused++;
        check_eq(level[3:0], 8, "JOB_PUSH refused only with eight queued");
        host_read(HOST_ACQ_STATUS, value);
        check_eq(value[3:0], 8, "QUEUE_LEVEL unchanged by the refused push");
      end else begin
        accepted++;
        check(level[3:0] < 8, $sformatf("JOB_PUSH accepted with %0d queued", level[3:0]));
        host_acqs.push_back('{tag: 8'h40 + attempt, status: 2});
      end
    end
    check_eq(refused, 1, "one push refused with the queue full");
    host_refused(HOST_SNAP_CTRL, 32'h1, "capture while jobs are queued");

    host_write(HOST_ACQ_ABORT, 32'h3);
    host_wait_unread(0, accepted + 1, 20000);
    host_drain(0, count);
    check_eq(host_captures_seen, 1, "one CAPTURE event");
    host_read(HOST_ACQ_STATUS, value);
    check_eq(value[3:0], 0, "queue empty after the flush");
    check_eq(value[15:8], host_capture_id, "snapshot number of the only capture");
  endtask

  task test_top_pslverr();
    host_begin();
    host_pslverr_commits();
    host_pslverr_meas_pps();
    host_pslverr_rings();
    host_pslverr_jobs();
    host_end();
  endtask

  // -------------------------------------------------------------------------
  // top_refusal_limits
  // -------------------------------------------------------------------------
  // Every static register as the reference for host_check_all. The read of
  // TMARK_HI clears its VALID bit, so the reference holds it at 0.
  task host_snapshot();
    logic [31:0] value;
    foreach (host_regs[index]) begin
      if (host_regs[index].live) continue;
      host_read(host_regs[index].offset, value);
      if (host_regs[index].offset == HOST_TMARK_HI) value[31] = 1'b0;
      host_value[int'(host_regs[index].offset)] = value;
    end
  endtask

  // One write at a limit, then every static register against the map
  // The strings are chosen with if, because a conditional operator on strings
  // passed to a task frees its temporary twice in the Verilator build.
  task host_try(input logic [11:0] offset, input logic [31:0] data, input bit accepted, input string what);
    logic [31:0] unused;
    bit          error;
    int          index;
    string       outcome;
    string       when;
    if (accepted) begin
      outcome = "accepted";
      when    = $sformatf("after %s", what);
    end else begin
      outcome = "refused with pslverr";
      when    = $sformatf("after the refused %s", what);
    end
    host_apb(1'b1, offset, data, unused, error);
    check(error == !accepted, $sformatf("%s: write 0x%03h = 0x%08h %s", what, offset, data, outcome));
    index = host_find(offset);
    if (accepted && host_regs[index].access == HOST_RW) begin
      host_value[int'(offset)] = data & host_regs[index].mask;
      for (int ring = 0; ring < 2; ring++) begin
        if (offset == host_ring_reg(ring, HOST_RING_BASE) || offset == host_ring_reg(ring, HOST_RING_SIZE))
          host_value[int'(host_ring_reg(ring, HOST_RING_WPTR))] = 32'h0;
      end
    end
    core_cycles(64);
    host_check_all(when);
  endtask

  // Unlisted bits are set in some writes, because each limit applies to the
  // fields alone.
  task host_limits_fields();
    int unsigned pps_before;
    pps_before = host_pps_rises;
    host_snapshot();

    // lock thresholds
    host_try(HOST_PLOCK_THR, 32'h0081_0080, 1'b0, "PLOCK_THR with OFF one above ON");
    host_try(HOST_PLOCK_THR, 32'h0080_0080, 1'b1, "PLOCK_THR with OFF equal to ON");
    host_try(HOST_PLOCK_THR, 32'h0080_FF7F, 1'b0, "PLOCK_THR with OFF above ON and unlisted bits set");
    host_try(HOST_PLOCK_THR, 32'hFF7F_FF80, 1'b1, "PLOCK_THR with OFF below ON and unlisted bits set");
    host_try(HOST_PLOCK_THR, 32'h00FF_00FE, 1'b0, "PLOCK_THR with OFF 255 and ON 254");
    host_try(HOST_PLOCK_THR, 32'h00FF_00FF, 1'b1, "PLOCK_THR with OFF and ON 255");
    host_try(HOST_PLOCK_THR, 32'h0001_0000, 1'b0, "PLOCK_THR with OFF 1 and ON 0");
    host_try(HOST_PLOCK_THR, 32'h0000_0000, 1'b1, "PLOCK_THR with OFF and ON 0");
    host_try(HOST_PLOCK_THR, 32'h004D_0080, 1'b1, "PLOCK_THR reset value");
    host_try(HOST_CLOCK_THR, 32'h0301_0300, 1'b0, "CLOCK_THR with OFF one above ON");
    host_try(HOST_CLOCK_THR, 32'h0300_0300, 1'b1, "CLOCK_THR with OFF equal to ON");
    host_try(HOST_CLOCK_THR, 32'h0300_F2FF, 1'b0, "CLOCK_THR with OFF above ON and unlisted bits set");
    host_try(HOST_CLOCK_THR, 32'hF2FF_F300, 1'b1, "CLOCK_THR with OFF below ON and unlisted bits set");
    host_try(HOST_CLOCK_THR, 32'h0FFF_0FFE, 1'b0, "CLOCK_THR with OFF 4095 and ON 4094");
    host_try(HOST_CLOCK_THR, 32'h0FFF_0FFF, 1'b1, "CLOCK_THR with OFF and ON 4095");
    host_try(HOST_CLOCK_THR, 32'h0001_0000, 1'b0, "CLOCK_THR with OFF 1 and ON 0");
    host_try(HOST_CLOCK_THR, 32'h0000_0000, 1'b1, "CLOCK_THR with OFF and ON 0");
    host_try(HOST_CLOCK_THR, 32'h019A_0300, 1'b1, "CLOCK_THR reset value");

    // calibration window, with ACQ_KEEP set in refused writes to show no effect
    host_try(HOST_PWR_CTRL, 32'h0007_E001, 1'b0, "PWR_CTRL with CAL_K 14 and CAL_AVG 7");
    host_try(HOST_PWR_CTRL, 32'h0007_D001, 1'b1, "PWR_CTRL with CAL_K 13 and CAL_AVG 7");
    host_try(HOST_PWR_CTRL, 32'h0006_F001, 1'b0, "PWR_CTRL with CAL_K 15 and CAL_AVG 6");
    host_try(HOST_PWR_CTRL, 32'h0005_F001, 1'b1, "PWR_CTRL with CAL_K 15 and CAL_AVG 5");
    host_try(HOST_PWR_CTRL, 32'h0007_F103, 1'b0, "PWR_CTRL with every field set");
    host_try(HOST_PWR_CTRL, 32'h0007_E103, 1'b0, "PWR_CTRL with a sum of 21, CAL_EN and ACQ_KEEP");
    host_try(HOST_PWR_CTRL, 32'hFFFF_DEFD, 1'b1, "PWR_CTRL with a sum of 20 and unlisted bits set");
    host_try(HOST_PWR_CTRL, 32'h0007_D101, 1'b1, "PWR_CTRL with a sum of 20 and CAL_EN");
    host_try(HOST_PWR_CTRL, 32'h0007_E101, 1'b0, "PWR_CTRL with a sum of 21 while CAL_EN is 1");
    host_try(HOST_PWR_CTRL, 32'h0000_B001, 1'b1, "PWR_CTRL reset value");

    // C/N0 window
    host_try(HOST_LOOP_CTRL, 32'h0009_0501, 1'b0, "LOOP_CTRL with CN0_LOG 9");
    host_try(HOST_LOOP_CTRL, 32'h0008_0501, 1'b1, "LOOP_CTRL with CN0_LOG 8");
    host_try(HOST_LOOP_CTRL, 32'h000F_0501, 1'b0, "LOOP_CTRL with CN0_LOG 15");
    host_try(HOST_LOOP_CTRL, 32'hFFF9_F5F8, 1'b0, "LOOP_CTRL with CN0_LOG 9 and unlisted bits set");
    host_try(HOST_LOOP_CTRL, 32'hFFF8_F5F8, 1'b1, "LOOP_CTRL with CN0_LOG 8 and unlisted bits set");
    host_try(HOST_LOOP_CTRL, 32'h0006_0501, 1'b1, "LOOP_CTRL reset value");

    // PPS offset, with EN set in refused writes
    host_try(HOST_PPS_CTRL, 32'h0000_0451, 1'b0, "PPS_CTRL with OFFSET 5 and EN");
    host_try(HOST_PPS_CTRL, 32'h0000_0461, 1'b0, "PPS_CTRL with OFFSET 6 and EN");
    host_try(HOST_PPS_CTRL, 32'h0000_0471, 1'b0, "PPS_CTRL with OFFSET 7 and EN");
    host_try(HOST_PPS_CTRL, 32'h0000_0450, 1'b0, "PPS_CTRL with OFFSET 5");
    host_try(HOST_PPS_CTRL, 32'h0000_04CE, 1'b1, "PPS_CTRL with OFFSET 4 and unlisted bits set");
    host_try(HOST_PPS_CTRL, 32'h003F_F000, 1'b1, "PPS_CTRL reset value");
    check_eq(host_pps_rises - pps_before, 0, "pulses on pps with EN never accepted");

    // measurement period and enable, with epochs over a minute apart
    host_try(HOST_MEAS_CTRL, 32'h0000_0000, 1'b0, "MEAS_CTRL with PERIOD_MS 0");
    host_try(HOST_MEAS_CTRL, 32'h0000_FFFE, 1'b0, "MEAS_CTRL with PERIOD_MS 0 and unlisted bits set");
    host_try(HOST_MEAS_CTRL, 32'h0000_0001, 1'b0, "MEAS_CTRL with MEAS_EN and PERIOD_MS 0");
    host_try(HOST_MEAS_CTRL, 32'h0001_0000, 1'b1, "MEAS_CTRL with PERIOD_MS 1");
    host_try(HOST_MEAS_CTRL, 32'hFFFF_0001, 1'b1, "MEAS_CTRL with MEAS_EN while MEAS_EN is 0");
    host_try(HOST_MEAS_CTRL, 32'hFFFF_0001, 1'b0, "MEAS_CTRL with MEAS_EN while MEAS_EN is 1");
    host_try(HOST_MEAS_CTRL, 32'h0001_0001, 1'b0, "MEAS_CTRL with MEAS_EN and a new period while MEAS_EN is 1");
    host_try(HOST_MEAS_CTRL, 32'h0000_0000, 1'b0, "MEAS_CTRL with PERIOD_MS 0 while MEAS_EN is 1");
    host_try(HOST_MEAS_CTRL, 32'h0001_0000, 1'b1, "MEAS_CTRL clearing MEAS_EN");

    // chip index
    host_try(HOST_CH_CODE_CHIP, 32'h0000_03FF, 1'b0, "CH_CODE_CHIP 1023");
    host_try(HOST_CH_CODE_CHIP, 32'h0000_03FE, 1'b1, "CH_CODE_CHIP 1022");
    host_try(HOST_CH_CODE_CHIP, 32'hFFFF_FFFF, 1'b0, "CH_CODE_CHIP 1023 with unlisted bits set");
    host_try(HOST_CH_CODE_CHIP, 32'hFFFF_FBFE, 1'b1, "CH_CODE_CHIP 1022 with unlisted bits set");
    host_try(HOST_CH_CODE_CHIP, 32'h0000_0000, 1'b1, "CH_CODE_CHIP 0");

    // sleep lengths
    host_try(HOST_SLEEP_TICKS, 32'h0000_0000, 1'b0, "SLEEP_TICKS 0");
    host_try(HOST_SLEEP_TICKS, 32'hFF00_0000, 1'b0, "SLEEP_TICKS 0 with unlisted bits set");
    host_try(HOST_SLEEP_TICKS, 32'hFF00_0001, 1'b1, "SLEEP_TICKS 1 with unlisted bits set");
    host_try(HOST_SLEEP_TICKS, 32'h0000_8000, 1'b1, "SLEEP_TICKS reset value");
    host_try(HOST_WAKE_MS, 32'h0000_0000, 1'b0, "WAKE_MS 0");
    host_try(HOST_WAKE_MS, 32'hFFFF_0000, 1'b0, "WAKE_MS 0 with unlisted bits set");
    host_try(HOST_WAKE_MS, 32'hFFFF_0001, 1'b1, "WAKE_MS 1 with unlisted bits set");
    host_try(HOST_WAKE_MS, 32'h0000_0064, 1'b1, "WAKE_MS reset value");
  endtask

  // SIZE and RPTR limits of one stopped ring, then BASE and SIZE with EN set
  task host_limits_ring_registers(input int ring);
    logic [11:0] base;
    logic [11:0] size;
    logic [11:0] rptr;
    logic [11:0] control;
    string       name;
    base    = host_ring_reg(ring, HOST_RING_BASE);
    size    = host_ring_reg(ring, HOST_RING_SIZE);
    rptr    = host_ring_reg(ring, HOST_RING_RPTR);
    control = host_ring_reg(ring, HOST_RING_CTRL);
    name    = ring == 0 ? "MRING" : "BRING";
    host_snapshot();

    // size below 2
    host_try(size, 32'd1, 1'b0, {name, "_SIZE 1"});
    host_try(size, 32'd0, 1'b0, {name, "_SIZE 0"});
    host_try(size, 32'hFFFF_0001, 1'b0, {name, "_SIZE 1 with unlisted bits set"});
    host_try(size, 32'd2, 1'b1, {name, "_SIZE 2"});

    // read index against the size
    host_try(rptr, 32'd2, 1'b0, {name, "_RPTR equal to SIZE 2"});
    host_try(rptr, 32'd1, 1'b1, {name, "_RPTR 1 below SIZE 2"});
    host_try(size, 32'd1, 1'b0, {name, "_SIZE 1 with RPTR 1"});
    host_try(size, 32'd8, 1'b1, {name, "_SIZE 8 with RPTR 1"});
    host_try(rptr, 32'd8, 1'b0, {name, "_RPTR equal to SIZE 8"});
    host_try(rptr, 32'h0000_FFFF, 1'b0, {name, "_RPTR 65535 with SIZE 8"});
    host_try(rptr, 32'hFFFF_0007, 1'b1, {name, "_RPTR 7 with unlisted bits set"});

    // size against the read index
    host_try(size, 32'd7, 1'b0, {name, "_SIZE equal to RPTR 7"});
    host_try(size, 32'hFFFF_0007, 1'b0, {name, "_SIZE equal to RPTR 7 with unlisted bits set"});
    host_try(size, 32'd6, 1'b0, {name, "_SIZE 6 below RPTR 7"});
    host_try(size, 32'hFFFF_0008, 1'b1, {name, "_SIZE 8 one above RPTR 7 with unlisted bits set"});
    host_try(rptr, 32'd0, 1'b1, {name, "_RPTR 0"});
    host_try(base, 32'h3000_101F + 32'(ring) * 32'h1000, 1'b1, {name, "_BASE with EN 0"});

    // BASE and SIZE with EN set
    host_write(control, 32'h1);
    host_snapshot();
    host_try(base, 32'h3000_8000, 1'b0, {name, "_BASE with EN 1"});
    host_try(size, 32'd16, 1'b0, {name, "_SIZE with EN 1"});
    host_try(rptr, 32'd7, 1'b1, {name, "_RPTR 7 with EN 1"});
    host_try(rptr, 32'd8, 1'b0, {name, "_RPTR equal to SIZE with EN 1"});
    host_write(control, 32'h0);
    host_poll(host_ring_reg(ring, HOST_RING_STATUS), 32'h1, 32'h0, 200, {name, " stops without bursts"});
    host_snapshot();
    host_try(base, 32'h0000_0000, 1'b1, {name, "_BASE at once after EN is cleared"});
    host_try(rptr, 32'd0, 1'b1, {name, "_RPTR 0 after EN is cleared"});
    host_try(size, 32'd0, 1'b0, {name, "_SIZE 0 after EN is cleared"});
  endtask

  // Refused SIZE writes on a stopped ring with WPTR and RPTR at 5 must leave
  // the ring of 8, so records then stop one slot short of RPTR.
  task host_limits_ring_full();
    int unsigned count;
    host_ring_setup(0, HOST_MEAS_BASE, 8);
    repeat (5) host_timemark();
    host_wait_unread(0, 5, 4000);
    host_drain(0, count);
    check_eq(count, 5, "records before the SIZE writes");
    host_write(RING_MEAS + HOST_RING_CTRL, 32'h0);
    host_poll(RING_MEAS + HOST_RING_STATUS, 32'h1, 32'h0, 500, "measurement ring stopped");
    host_snapshot();
    check_eq(host_value[int'(RING_MEAS + HOST_RING_WPTR)], 5, "WPTR before the SIZE writes");
    host_try(RING_MEAS + HOST_RING_SIZE, 32'd5, 1'b0, "MRING_SIZE equal to RPTR 5 with WPTR 5");
    host_try(RING_MEAS + HOST_RING_SIZE, 32'd4, 1'b0, "MRING_SIZE 4 below RPTR 5 with WPTR 5");
    host_try(RING_MEAS + HOST_RING_SIZE, 32'd1, 1'b0, "MRING_SIZE 1 with WPTR 5");

    // slots 5 to 7 and 0 to 3 take seven records, and the eighth is dropped
    host_write(RING_MEAS + HOST_RING_CTRL, 32'h1);
    repeat (7) host_timemark();
    host_wait_unread(0, 7, 8000);
    host_timemark(1'b0);
    core_cycles(200);
    host_expect(RING_MEAS + HOST_RING_WPTR, 32'd4, "WPTR of the full ring of 8");
    host_expect(RING_MEAS + HOST_RING_STATUS, (1 << HOST_RUN) | (1 << HOST_FULL_DROP),
                "ring status after the full-ring drop");
    host_expect(RING_MEAS + HOST_RING_DROPS, 32'd1, "DROPS after the full-ring drop");
    host_drain(0, count);
    check_eq(count, 7, "records in the ring of 8 read from slot 5");
    host_seq_skip = 1;

    // the size just above RPTR is accepted on the stopped ring
    host_write(RING_MEAS + HOST_RING_CTRL, 32'h0);
    host_poll(RING_MEAS + HOST_RING_STATUS, 32'h1, 32'h0, 500, "measurement ring stopped");
    host_snapshot();
    host_try(RING_MEAS + HOST_RING_SIZE, 32'd4, 1'b0, "MRING_SIZE equal to RPTR 4 with WPTR 4");
    host_try(RING_MEAS + HOST_RING_SIZE, 32'd5, 1'b1, "MRING_SIZE one above RPTR 4 with WPTR 4");
    host_ring_size[0] = 5;
  endtask

  task host_limits_commits();
    logic [31:0]     shadow[8];
    logic [31:0]     value;
    longint unsigned now;

    shadow = '{32'h0000_0155, 32'd1022, 32'h1234_5678, HOST_CODE_RATE, 32'h0BAD_F00D, 32'h0001_0000, 32'h0100_0080,
               32'h1};
    for (int index = 0; index < 8; index++) host_write(HOST_CH_PRN + 12'(4 * index), shadow[index]);
    host_snapshot();

    // no commit pending, no channel enabled
    host_try(HOST_CH_COMMIT, 32'h0000_0018, 1'b0, "FULL commit to channel 24");
    host_try(HOST_CH_COMMIT, 32'h0000_001F, 1'b0, "FULL commit to channel 31");
    host_try(HOST_CH_COMMIT, 32'h0000_0300, 1'b0, "commit of KIND 3 to channel 0");
    host_try(HOST_CH_COMMIT, 32'h0000_0117, 1'b0, "RATE commit to disabled channel 23");
    host_write(HOST_CH_COMMIT, 32'h0000_0216);
    host_expect(HOST_CH_STATUS, 32'h0000_1600, "DISABLE of disabled channel 22 done at once");

    // FULL commit to channel 23 with unlisted bits set, then writes while it is pending
    host_early_in_block(now);
    host_write(HOST_CH_COMMIT, 32'hFFFF_FCF7);
    host_expect(HOST_CH_STATUS, 32'h0000_1701, "FULL commit of channel 23 pending");
    for (int index = 0; index < 8; index++)
      host_refused(HOST_CH_PRN + 12'(4 * index), index == 1 ? 32'd5 : ~shadow[index], "shadow write while pending");
    host_refused(HOST_CH_COMMIT, 32'h0000_0017, "second FULL commit of channel 23 while pending");
    host_refused(HOST_CH_COMMIT, 32'h0000_0217, "DISABLE of channel 23 while pending");
    host_refused(HOST_CH_COMMIT, 32'h0000_0000, "FULL commit of channel 0 while pending");
    host_expect(HOST_CH_STATUS, 32'h0000_1701, "commit of channel 23 pending after the refusals");
    host_expect(HOST_CH_ENABLED, 32'h0, "no channel enabled while the commit is pending");

    // the first write after PENDING reads 0 is accepted
    for (int poll = 0; poll < 1500; poll++) begin
      host_read(HOST_CH_STATUS, value);
      if (!value[0]) break;
    end
    check_eq(value, 32'h0000_1700, "FULL commit of channel 23 done");
    host_write(HOST_CH_CARR_PHASE, 32'h0000_0100);
    shadow[4] = 32'h0000_0100;
    host_expect(HOST_CH_ENABLED, 32'h0080_0000, "channel 23 enabled by the FULL commit");
    for (int index = 0; index < 8; index++)
      host_expect(HOST_CH_PRN + 12'(4 * index), shadow[index], "shadow register after the refused writes");

    // channel 23 enabled
    host_refused(HOST_CH_COMMIT, 32'h0000_0317, "commit of KIND 3 to enabled channel 23");
    host_refused(HOST_CH_COMMIT, 32'h0000_0118, "RATE commit to channel 24");
    host_expect(HOST_CH_STATUS, 32'h0000_1700, "CH_STATUS after refused commits");
    host_write(HOST_CH_COMMIT, 32'h0000_0117);
    host_poll(HOST_CH_STATUS, 32'h1, 32'h0, 2 * 1280, "RATE commit of enabled channel 23 done");
    host_write(HOST_CH_COMMIT, 32'h0000_0217);
    host_poll(HOST_CH_STATUS, 32'h1, 32'h0, 2 * 1280, "DISABLE commit of channel 23 done");
    host_expect(HOST_CH_ENABLED, 32'h0, "channel 23 disabled");

    // channel 23 disabled again
    host_snapshot();
    host_try(HOST_CH_COMMIT, 32'h0000_0117, 1'b0, "RATE commit to channel 23 after its DISABLE");
    host_try(HOST_CH_COMMIT, 32'h0000_0317, 1'b0, "commit of KIND 3 to disabled channel 23");
  endtask

  // The acquisition is stopped from the first cycle of ACQ_STOP to the end of
  // PROPAGATE. The measurement ring is stopped, so the SKIPPED record of the
  // wake is its only drop.
  task host_limits_sleep();
    logic [31:0] value;
    logic [31:0] drops;
    int unsigned waited;

    host_read(RING_MEAS + HOST_RING_DROPS, drops);
    host_write(HOST_SLEEP_TICKS, 32'd1);
    tb_clock_may_stop = 1'b1;
    host_started      = 1'b0;
    host_write(HOST_SLEEP_REQ, 32'h1);
    for (int poll = 0; poll < 8; poll++) begin
      host_read(HOST_SLEEP_STATUS, value);
      if (value[3:0] != 4'd0) break;
    end
    check(value[3:0] != 4'd0, $sformatf("SLEEP_STATUS 0x%08h out of AWAKE after the request", value));
    host_refused(HOST_SLEEP_REQ, 32'h1, "SLEEP_REQ while the sleep is entered");
    host_refused(HOST_JOB_PUSH, 32'h1, "JOB_PUSH while the acquisition is stopped");
    host_refused(HOST_SNAP_CTRL, 32'h1, "capture while the acquisition is stopped");
    host_expect(HOST_ACQ_STATUS, 32'h0, "no job queued and no capture after the refusals");
    host_expect(HOST_SNAP_CTRL, 32'h0, "SNAP_CTRL unchanged by the refused capture");

    // No access is made while the clock is stopped.
    waited = 0;
    while (core_clk_running !== 1'b0 && waited < 400) begin
      #(HOST_AON_PERIOD / 10);
      waited++;
    end
    check(core_clk_running === 1'b0, "core clock stopped for the sleep");
    waited = 0;
    while (core_clk_running !== 1'b1 && waited < 400) begin
      #(HOST_AON_PERIOD / 10);
      waited++;
    end
    check(core_clk_running === 1'b1, "core clock restarted after the sleep");
    host_started = 1'b1;
    host_poll(HOST_SLEEP_STATUS, 32'hF, 32'h0, 100_000, "SLEEP_STATUS back in AWAKE");
    core_cycles(400);
    host_expect(HOST_SLEEP_COUNT, 32'd1, "one sleep completed");
    host_expect(RING_MEAS + HOST_RING_DROPS, drops + 1, "the SKIPPED record is the only record dropped");
    host_expect(HOST_ACQ_STATUS, 32'h0, "no job queued and no capture after the sleep");
  endtask

  // A job on the snapshot being captured starts at once and waits for its
  // samples, so it runs through the pushes and eight more jobs fill the queue.
  task host_limits_jobs();
    logic [31:0] value;
    int unsigned count;

    host_ring_setup(0, HOST_MEAS_BASE, 64);
    host_write(HOST_JOB_BINS, 32'd41);
    host_write(HOST_JOB_STEP, 32'd1049600);
    host_write(HOST_JOB_SEGMENT, 32'h0001_07FE);
    host_write(HOST_JOB_CONTROL, 32'h0);

    // capture requested and running
    host_write(HOST_SNAP_CTRL, 32'h1);
    host_refused(HOST_SNAP_CTRL, 32'h7, "capture while a capture is requested or running");
    host_expect(HOST_SNAP_CTRL, 32'h1, "SNAP_CTRL unchanged by the refused capture");
    host_write(HOST_SNAP_CTRL, 32'hFFFF_FFFA);
    host_expect(HOST_SNAP_CTRL, 32'h2, "SNAP_CTRL written with CAPTURE 0 while a capture runs");
    host_write(HOST_SNAP_CTRL, 32'h0);

    // one job running
    host_write(HOST_JOB_PRN, {8'h0, 8'h60, 6'h0, HOST_G2_INIT});
    host_write(HOST_JOB_PUSH, 32'h1);
    host_acqs.push_back('{tag: 8'h60, status: 2});
    host_poll(HOST_ACQ_STATUS, 32'h3F, 32'h30, 4000, "first job running on the capture");

    // eight queued behind it
    for (int job = 1; job <= 8; job++) begin
      host_read(HOST_ACQ_STATUS, value);
      check_eq(value[5:0], {2'b11, 4'(job - 1)}, $sformatf("BUSY, CAPTURING and QUEUE_LEVEL before push %0d", job));
      host_write(HOST_JOB_PRN, {8'h0, 8'(8'h60 + job), 6'h0, HOST_G2_INIT});
      host_write(HOST_JOB_PUSH, 32'h1);
      host_acqs.push_back('{tag: 8'h60 + job, status: 2});
    end
    host_write(HOST_JOB_PRN, {8'h0, 8'h6F, 6'h0, HOST_G2_INIT});
    host_refused(HOST_JOB_PUSH, 32'h1, "JOB_PUSH with eight jobs queued");
    host_read(HOST_ACQ_STATUS, value);
    check_eq(value[5:0], 6'h38, "BUSY, CAPTURING and QUEUE_LEVEL 8 after the refused push");
    host_refused(HOST_SNAP_CTRL, 32'h1, "capture while jobs are queued");

    // the running and the eight queued jobs end aborted, the refused one makes no record
    host_write(HOST_ACQ_ABORT, 32'h3);
    host_wait_unread(0, 10, 20000);
    host_drain(0, count);
    core_cycles(2000);
    host_drain(0, count);
    check_eq(count, 0, "records after the flushed jobs");
    check_eq(host_captures_seen, 1, "one CAPTURE event");
    host_read(HOST_ACQ_STATUS, value);
    check_eq(value[4:0], 0, "queue empty and no job running after the flush");
  endtask

  task test_top_refusal_limits();
    host_begin();
    host_reg_map();
    host_limits_fields();
    host_limits_ring_registers(0);
    host_limits_ring_registers(1);
    host_limits_ring_full();
    host_limits_commits();
    host_limits_sleep();
    host_limits_jobs();
    host_end();
  endtask

  // -------------------------------------------------------------------------
  // top_ring_wrap
  // -------------------------------------------------------------------------
  task host_random_record(input int unsigned tag);
    if ($urandom_range(3) == 0) host_push_reject(tag);
    else host_timemark(1'b1, $urandom_range(HOST_MARK_LOW, 3 * HOST_MARK_LOW));
  endtask

  task test_top_ring_wrap(input bit backpressure);
    int unsigned batch;
    int unsigned count;
    int unsigned total;
    int unsigned tag;
    logic [31:0] value;

    host_begin();
    host_backpressure(backpressure);
    host_ring_setup(0, HOST_MEAS_BASE, 5);
    host_reject_setup();
    host_meas_start(1);
    total = 0;
    tag   = 0;

    // at most three new records and one epoch header fit in four free slots
    while (host_meas_seen < 3 || total < 150) begin
      batch = $urandom_range(1, 3);
      for (int index = 0; index < int'(batch); index++) host_random_record(tag++);
      host_wait_unread(0, batch, 8000);
      host_drain(0, count);
      total += count;
      core_cycles($urandom_range(0, 400));
      if (host_cycle_now() > 6 * HOST_CYCLES_PER_MS) break;
    end
    host_meas_stop(0);
    host_settle();
    host_drain(0, count);
    total += count;

    check(total >= 150 && host_meas_seen >= 3, $sformatf("%0d records and %0d epochs read", total, host_meas_seen));
    host_expect(RING_MEAS + HOST_RING_DROPS, 32'h0, "no drops");
    host_expect(RING_MEAS + HOST_RING_STATUS, 32'h1, "ring running without flags");
    host_read(HOST_MEAS_COUNT, value);
    check_eq(value, host_meas_count, "MEAS_COUNT after the last epoch");
    host_end();
  endtask

  // -------------------------------------------------------------------------
  // top_ring_full
  // -------------------------------------------------------------------------
  task test_top_ring_full(input bit backpressure);
    int unsigned     count;
    longint unsigned aw_before;
    int unsigned landed;
    logic [31:0] value;

    host_begin();
    host_backpressure(backpressure);
    host_write(HOST_IRQ_STATUS, 32'h3FF);

    // a ring left at SIZE 0 drops everything as full
    aw_before = host_aw_count;
    host_write(RING_MEAS + HOST_RING_CTRL, 32'h1);
    host_timemark(1'b0);
    core_cycles(100);
    host_expect(RING_MEAS + HOST_RING_STATUS, (1 << HOST_RUN) | (1 << HOST_FULL_DROP), "FULL_DROP with SIZE 0");
    host_expect(RING_MEAS + HOST_RING_DROPS, 32'd1, "DROPS with SIZE 0");
    check_eq(host_aw_count, aw_before, "no burst with SIZE 0");
    host_write(RING_MEAS + HOST_RING_STATUS, 32'h1E);
    host_ring_setup(0, HOST_MEAS_BASE, 8);
    host_seq_skip = 1;

    // firmware stops reading
    repeat (20) host_timemark(1'b1, $urandom_range(HOST_MARK_LOW, 2 * HOST_MARK_LOW));
    host_settle();
    host_expect(RING_MEAS + HOST_RING_WPTR, 32'd7, "WPTR of a full ring of eight");
    host_expect(RING_MEAS + HOST_RING_DROPS, 32'd14, "DROPS of a full ring");
    host_expect(RING_MEAS + HOST_RING_STATUS, (1 << HOST_RUN) | (1 << HOST_FULL_DROP), "FULL_DROP");
    host_read(HOST_IRQ_STATUS, value);
    check(value[HOST_IRQ_MRING_DROP], "MRING_DROP cause");

    // the oldest seven landed, the rest were dropped
    host_drain(0, count);
    check_eq(count, 7, "records in the full ring");
    check_eq(host_marks.size(), 13, "dropped timemarks");
    host_marks.delete();

    // Every dropped record was accepted into the FIFO and took a SEQ.
    host_seq_skip = 13;
    host_write(RING_MEAS + HOST_RING_STATUS, 1 << HOST_FULL_DROP);
    host_expect(RING_MEAS + HOST_RING_STATUS, 1 << HOST_RUN, "FULL_DROP cleared");
    for (int round = 0; round < 3; round++) begin
      repeat (5) host_timemark();
      host_wait_unread(0, 5, 4000);
      host_drain(0, count);
      check_eq(count, 5, "records after resuming");
    end
    host_expect(RING_MEAS + HOST_RING_DROPS, 32'd14, "no drops after resuming");

    // FIFO overflow during a stall of all channels
    host_settle();
    host_ring_setup(0, HOST_MEAS_BASE, 256);
    axi_mem.stall_cycles <= 200 * (HOST_MARK_LOW + 6);
    repeat (160) host_timemark(1'b1, HOST_MARK_LOW);
    host_settle();
    host_read(RING_MEAS + HOST_RING_WPTR, value);
    landed = value;
    check(landed >= HOST_FIFO_RECORDS && landed <= HOST_FIFO_RECORDS + 8,
          $sformatf("%0d of 160 records kept by a FIFO of %0d", landed, HOST_FIFO_RECORDS));
    host_expect(RING_MEAS + HOST_RING_DROPS, 14 + 160 - landed, "DROPS after a FIFO overflow");
    host_expect(RING_MEAS + HOST_RING_STATUS, (1 << HOST_RUN) | (1 << HOST_FIFO_DROP), "FIFO_DROP");

    // the newest records were dropped before they took a SEQ
    host_drain(0, count);
    check_eq(count, landed, "records after the stall");
    check_eq(host_marks.size(), 160 - landed, "timemarks dropped by the FIFO");
    host_marks.delete();
    host_write(RING_MEAS + HOST_RING_STATUS, 1 << HOST_FIFO_DROP);
    host_expect(RING_MEAS + HOST_RING_STATUS, 1 << HOST_RUN, "FIFO_DROP cleared");
    repeat (4) host_timemark();
    host_wait_unread(0, 4, 4000);
    host_drain(0, count);
    host_end();
  endtask

  // -------------------------------------------------------------------------
  // top_ring_resize
  // -------------------------------------------------------------------------
  // The ring of 16 is set up again at 6 records with RPTR at 11. A SIZE
  // write ahead of RPTR is refused, and the set-up that clears RPTR first
  // moves every later record into the new ring.
  task test_top_ring_resize();
    int unsigned count;
    logic [31:0] value;

    host_begin();
    host_reg_map();
    host_write(HOST_IRQ_STATUS, 32'h7FF);
    ring_setup(RING_MEAS, HOST_MEAS_BASE, 16);
    host_expect(RING_MEAS + HOST_RING_SIZE, 32'd16, "MRING_SIZE after the first set-up");
    host_expect(RING_MEAS + HOST_RING_RPTR, 32'd0, "MRING_RPTR after the first set-up");
    host_expect(RING_MEAS + HOST_RING_WPTR, 32'd0, "MRING_WPTR after the first set-up");

    // eleven records through the ring of 16
    repeat (11) host_timemark();
    host_wait_unread(0, 11, 8000);
    host_drain(0, count);
    check_eq(count, 11, "records in the ring of 16");
    host_expect(RING_MEAS + HOST_RING_RPTR, 32'd11, "MRING_RPTR after reading");

    // SIZE ahead of RPTR
    host_write(RING_MEAS + HOST_RING_CTRL, 32'h0);
    host_poll(RING_MEAS + HOST_RING_STATUS, 32'h1, 32'h0, 500, "measurement ring stopped");
    host_snapshot();
    host_try(RING_MEAS + HOST_RING_SIZE, 32'd6, 1'b0, "MRING_SIZE 6 below RPTR 11");
    host_try(RING_MEAS + HOST_RING_SIZE, 32'd11, 1'b0, "MRING_SIZE 11 equal to RPTR 11");
    host_expect(RING_MEAS + HOST_RING_SIZE, 32'd16, "MRING_SIZE after the refused writes");
    host_expect(RING_MEAS + HOST_RING_RPTR, 32'd11, "MRING_RPTR after the refused writes");
    host_expect(RING_MEAS + HOST_RING_WPTR, 32'd11, "MRING_WPTR kept by the refused writes");
    host_expect(RING_MEAS + HOST_RING_STATUS, 32'h0, "MRING_STATUS after the refused writes");
    host_read(HOST_IRQ_STATUS, value);
    check_eq(value[HOST_IRQ_MRING_DROP:HOST_IRQ_MRING_ERR], 0, "ring error and drop causes after the refused writes");

    // set-up again, RPTR first
    ring_setup(RING_MEAS, HOST_MEAS_BASE + 32'h1000, 6);
    host_expect(RING_MEAS + HOST_RING_BASE, HOST_MEAS_BASE + 32'h1000, "MRING_BASE after the second set-up");
    host_expect(RING_MEAS + HOST_RING_SIZE, 32'd6, "MRING_SIZE after the second set-up");
    host_expect(RING_MEAS + HOST_RING_RPTR, 32'd0, "MRING_RPTR after the second set-up");
    host_expect(RING_MEAS + HOST_RING_WPTR, 32'd0, "MRING_WPTR after the second set-up");

    // slots 0 to 4 fill the ring of 6, and the next record is dropped as full
    for (int index = 0; index < 5; index++) begin
      host_timemark();
      host_wait_unread(0, index + 1, 4000);
    end
    host_timemark(1'b0);
    host_poll(RING_MEAS + HOST_RING_DROPS, 32'hFFFF_FFFF, 32'd1, 4000, "full-ring drop in the ring of 6");
    host_expect(RING_MEAS + HOST_RING_WPTR, 32'd5, "MRING_WPTR of the full ring of 6");
    host_expect(RING_MEAS + HOST_RING_STATUS, (1 << HOST_RUN) | (1 << HOST_FULL_DROP), "FULL_DROP in the ring of 6");
    host_drain(0, count);
    check_eq(count, 5, "records read from slots 0 to 4 of the new base");

    // the next three wrap at the new size
    host_seq_skip = 1;
    host_write(RING_MEAS + HOST_RING_STATUS, 1 << HOST_FULL_DROP);
    repeat (3) host_timemark();
    host_wait_unread(0, 3, 4000);
    host_expect(RING_MEAS + HOST_RING_WPTR, 32'd2, "MRING_WPTR after the wrap at SIZE 6");
    host_drain(0, count);
    check_eq(count, 3, "records read from slots 5, 0 and 1");
    host_expect(RING_MEAS + HOST_RING_DROPS, 32'd1, "MRING_DROPS after the wrap");
    host_expect(RING_MEAS + HOST_RING_STATUS, 1 << HOST_RUN, "MRING_STATUS after the wrap");
    host_end();
  endtask

  // -------------------------------------------------------------------------
  // top_records_lost
  // -------------------------------------------------------------------------
  // Seven ACQ and TIMEMARK records fill a ring of eight, and five more are
  // dropped as full. Each dropped record has taken its SEQ number.
  task host_lost_full_ring();
    int unsigned count;
    logic [31:0] value;

    ring_setup(RING_MEAS, HOST_MEAS_BASE, 8);
    host_reject_setup();
    for (int index = 0; index < 7; index++) begin
      if (index % 2 == 0) host_push_reject(8'h40 + index);
      else host_timemark();
      host_wait_unread(0, index + 1, 8000);
    end
    for (int index = 0; index < 5; index++) begin
      if (index % 2 == 0) begin
        host_push_reject(8'h50 + index);
        void'(host_acqs.pop_back());
      end else begin
        host_timemark(1'b0);
      end
      host_poll(RING_MEAS + HOST_RING_DROPS, 32'hFFFF_FFFF, 32'(index + 1), 8000, "full-ring drop");
    end
    host_expect(RING_MEAS + HOST_RING_WPTR, 32'd7, "MRING_WPTR of the full ring of eight");
    host_expect(RING_MEAS + HOST_RING_STATUS, (1 << HOST_RUN) | (1 << HOST_FULL_DROP), "FULL_DROP");
    host_read(HOST_IRQ_STATUS, value);
    check(value[HOST_IRQ_MRING_DROP], "MRING_DROP cause after the full-ring drops");
    host_drain(0, count);
    check_eq(count, 7, "ACQ and TIMEMARK records in the full ring");

    host_seq_skip = 5;
    host_write(RING_MEAS + HOST_RING_STATUS, 1 << HOST_FULL_DROP);
    host_push_reject(8'h5F);
    host_wait_unread(0, 1, 8000);
    host_timemark();
    host_wait_unread(0, 2, 8000);
    host_drain(0, count);
    host_expect(RING_MEAS + HOST_RING_DROPS, 32'd5, "MRING_DROPS once the ring was read");
    host_expect(RING_MEAS + HOST_RING_STATUS, 1 << HOST_RUN, "MRING_STATUS once the ring was read");
  endtask

  // Timemarks 10 to 12 cycles apart from the latch slot of a 1 ms epoch to
  // three blocks after it, while the channels report the epoch. The burst
  // starts with every earlier record read, so none is waiting.
  task host_mark_burst(inout int unsigned fired);
    longint unsigned now;
    longint unsigned epoch;
    longint          stop;
    int unsigned     count;

    host_settle();
    do host_drain(0, count); while (count != 0);
    while (host_marks.size() != 0) begin
      void'(host_marks.pop_front());
      host_lossy_lost();
    end
    host_lossy_floor = host_lossy_records;

    host_read_time(now);
    epoch = (now / HOST_SLOTS_PER_MS + 1) * HOST_SLOTS_PER_MS;
    if (epoch - now < 64) epoch += HOST_SLOTS_PER_MS;
    core_cycles(5 * (epoch - now) - 16);
    stop = host_cycle_now() + 3 * 5 * HOST_BLOCK_SLOTS;
    while (host_cycle_now() < stop) begin
      host_timemark(1'b1, 6);
      fired++;
    end
  endtask

  task test_top_records_lost();
    int unsigned count;
    int unsigned fired;
    int unsigned reported;
    int unsigned low_bound;
    int unsigned high_bound;
    logic [31:0] lost_before;
    logic [31:0] value;
    logic [31:0] low;
    logic [31:0] high;

    host_begin();
    host_write(HOST_IRQ_STATUS, 32'h7FF);
    host_lost_full_ring();

    // 24 channels and 1 ms epochs
    ring_setup(RING_MEAS, HOST_MEAS_BASE + 32'h1000, 1024);
    host_channels_start(24);
    host_meas_start(1);
    host_read(HOST_TMARK_LOST, lost_before);
    host_marks_lossy   = 1'b1;
    host_lossy_records = 0;
    host_lossy_ahead.delete();
    host_lossy_counts.delete();
    fired = 0;
    repeat (3) host_mark_burst(fired);
    host_meas_stop(0);
    host_settle();
    host_drain(0, count);
    while (host_marks.size() != 0) begin
      void'(host_marks.pop_front());
      host_lossy_lost();
    end
    host_marks_lossy = 1'b0;
    $display("timemarks: %0d fired, %0d recorded, %0d lost", fired, host_lossy_records, host_lossy_ahead.size());
    check_eq(host_lossy_records + host_lossy_ahead.size(), fired, "timemarks recorded or lost");
    check(host_lossy_ahead.size() != 0, "timemarks lost behind four waiting records");

    // A loss is reported by the next record formed, which is one of the four
    // that were waiting: the first of them, or the second when the first was
    // formed in the cycle of the loss.
    reported = 0;
    foreach (host_lossy_counts[index]) begin
      reported += host_lossy_counts[index];
      low_bound  = 0;
      high_bound = 0;
      foreach (host_lossy_ahead[lost]) begin
        if (host_lossy_ahead[lost] <= index + 3) low_bound++;
        if (host_lossy_ahead[lost] <= index + 4) high_bound++;
      end
      check(reported >= low_bound && reported <= high_bound,
            $sformatf("LOST_COUNT total %0d up to TIMEMARK record %0d, expected %0d to %0d", reported, index + 1,
                      low_bound, high_bound));
    end
    check_eq(reported, host_lossy_ahead.size(), "LOST_COUNT total against the timemarks without a record");
    host_read(HOST_TMARK_LOST, value);
    check_eq(value - lost_before, host_lossy_ahead.size(), "TMARK_LOST against the timemarks without a record");

    // the last timemark is stored whether or not it was recorded
    host_read(HOST_TMARK_LO, low);
    host_read(HOST_TMARK_HI, high);
    check_eq({high[15:0], low}, host_last_mark.slot, "TMARK time of the last timemark");
    check_eq(high[18:16], host_last_mark.phase, "TMARK phase of the last timemark");
    host_read(HOST_IRQ_STATUS, value);
    check(value[HOST_IRQ_TIMEMARK], "TIMEMARK cause");
    host_expect(RING_MEAS + HOST_RING_DROPS, 32'd5, "MRING_DROPS after the bursts");
    host_expect(RING_MEAS + HOST_RING_STATUS, 1 << HOST_RUN, "MRING_STATUS after the bursts");

    // every loss has been reported, so the next record carries none
    host_timemark();
    host_settle();
    host_drain(0, count);
    host_end();
  endtask

  // -------------------------------------------------------------------------
  // top_axi_error
  // -------------------------------------------------------------------------
  task test_top_axi_error(input bit backpressure);
    int unsigned count;
    int unsigned     failing;
    int unsigned     lost;
    int unsigned     queued;
    int unsigned     kept;
    longint unsigned taken;
    logic [31:0] value;
    logic [31:0] wptr;
    logic [31:0] drops;

    host_begin();
    host_backpressure(backpressure);
    host_write(HOST_IRQ_STATUS, 32'h3FF);
    host_ring_setup(0, HOST_MEAS_BASE, 16);

    // one burst in flight when the error comes
    repeat (5) begin
      host_timemark();
      host_wait_unread(0, 1, 4000);
      host_drain(0, count);
    end
    axi_mem.error_burst = axi_mem.burst_count + 1;
    host_timemark(1'b0);
    host_poll(RING_MEAS + HOST_RING_STATUS, 1 << HOST_ERROR, 1 << HOST_ERROR, 4000, "ERROR after SLVERR");
    axi_mem.error_burst = 0;
    host_expect(RING_MEAS + HOST_RING_WPTR, 32'd5, "WPTR at the failed record");
    host_expect(RING_MEAS + HOST_RING_STATUS, 1 << HOST_ERROR, "ring stopped with ERROR");
    host_read(HOST_STATUS, value);
    check_eq(value[5], 1'b0, "STATUS.MRING_RUN low after the error");
    host_read(HOST_IRQ_STATUS, value);
    check(value[HOST_IRQ_MRING_ERR], "MRING_ERR cause");

    // later records are dropped until EN is written again
    repeat (3) host_timemark(1'b0);
    core_cycles(100);
    host_expect(RING_MEAS + HOST_RING_DROPS, 32'd4, "failed record and STOP_DROP count");
    host_expect(RING_MEAS + HOST_RING_STATUS, (1 << HOST_ERROR) | (1 << HOST_STOP_DROP), "STOP_DROP");
    host_read(HOST_IRQ_STATUS, value);
    check(value[HOST_IRQ_MRING_DROP], "MRING_DROP cause");
    host_expect(RING_MEAS + HOST_RING_WPTR, 32'd5, "WPTR held while stopped");
    host_write(RING_MEAS + HOST_RING_STATUS, 32'h1E);
    host_write(RING_MEAS + HOST_RING_CTRL, 32'h1);
    host_expect(RING_MEAS + HOST_RING_STATUS, 1 << HOST_RUN, "ring running again");
    host_seq_skip = 1;
    host_timemark();
    host_wait_unread(0, 1, 4000);
    host_expect(RING_MEAS + HOST_RING_WPTR, 32'd6, "next record at the failed slot");
    host_drain(0, count);

    // Several bursts in flight, and the second answers EXOKAY. Records issued
    // after it are lost with their responses, those already in the FIFO are
    // written after the ring resumes, and later ones are dropped as stopped.
    axi_mem.b_delay_max = 200;
    axi_mem.error_resp  = 2'b01;
    host_read(RING_MEAS + HOST_RING_WPTR, wptr);
    host_read(RING_MEAS + HOST_RING_DROPS, drops);
    taken = host_tbase_taken;
    failing = axi_mem.burst_count + 2;
    axi_mem.error_burst = failing;
    repeat (4) host_timemark(1'b1, 8);
    host_poll(RING_MEAS + HOST_RING_STATUS, 1 << HOST_ERROR, 1 << HOST_ERROR, 8000, "ERROR on the second burst");
    host_settle();
    axi_mem.error_burst = 0;
    axi_mem.error_resp  = 2'b10;
    lost    = axi_mem.burst_count - failing;
    queued  = host_tbase_taken_at_error - taken;
    check(queued >= 2 + lost && queued <= 4, $sformatf("%0d records taken and %0d issued after the failed one",
                                                       queued, lost));
    kept    = queued - 2 - lost;
    host_expect(RING_MEAS + HOST_RING_WPTR, wptr + 1, "WPTR at the second of four records");
    host_expect(RING_MEAS + HOST_RING_DROPS, drops + 1 + lost + 4 - queued, "records lost and dropped after the stop");
    repeat (1 + lost) host_marks.delete(1);
    repeat (4 - queued) void'(host_marks.pop_back());
    host_drain(0, count);
    check_eq(count, 1, "records before the failed one");
    host_seq_skip = 1 + lost;
    host_backpressure(backpressure);
    host_write(RING_MEAS + HOST_RING_STATUS, 32'h1E);
    host_write(RING_MEAS + HOST_RING_CTRL, 32'h1);
    repeat (3) host_timemark();
    host_wait_unread(0, kept + 3, 4000);
    host_expect(RING_MEAS + HOST_RING_WPTR, wptr + 1 + kept + 3, "kept and new records after resuming");
    host_drain(0, count);
    host_end();
  endtask

  // -------------------------------------------------------------------------
  // top_axi_error_lost
  // -------------------------------------------------------------------------
  // The memory holds every response until the test releases it, so four
  // bursts are outstanding when the error comes.
  task host_hold_four(input longint unsigned aw_start, input string what);
    int unsigned waited;
    waited = 0;
    while (host_aw_count < aw_start + 4 && waited < 4000) begin
      @(posedge core_clk);
      waited++;
    end
    core_cycles(50);
    check_eq(host_aw_count - aw_start, 4, $sformatf("%s: bursts outstanding with the responses held", what));
  endtask

  task host_release_one(input string what);
    longint unsigned taken;
    int unsigned     waited;
    taken = host_b_count;
    axi_mem.b_credits = axi_mem.b_credits + 1;
    waited = 0;
    while (host_b_count == taken && waited < 4000) begin
      @(posedge core_clk);
      waited++;
    end
    check_eq(host_b_count, taken + 1, $sformatf("%s: held response taken", what));
    core_cycles(8);
  endtask

  function int unsigned host_ring_index(input longint value);
    return 32'(value % host_ring_size[0]);
  endfunction

  task host_error_round(input int unsigned position, input logic [1:0] response);
    string           what;
    logic [31:0]     wptr_start;
    logic [31:0]     drops_start;
    logic [31:0]     value;
    longint unsigned aw_start;
    int unsigned     lost;
    int unsigned     kept;
    int unsigned     count;

    what = $sformatf("%s on outstanding burst %0d", response == 2'b01 ? "EXOKAY" : "SLVERR", position);
    host_settle();
    host_drain(0, count);
    host_read(RING_MEAS + HOST_RING_WPTR, wptr_start);
    host_read(RING_MEAS + HOST_RING_DROPS, drops_start);
    host_write(HOST_IRQ_STATUS, 32'h7FF);
    host_irq_level(1'b0, $sformatf("%s: irq low before the round", what));

    // eight records, four bursts held
    aw_start = host_aw_count;
    axi_mem.b_credits   = 0;
    axi_mem.b_gate      = 1'b1;
    axi_mem.error_resp  = response;
    axi_mem.error_burst = axi_mem.burst_count + position;
    repeat (HOST_LOST_RECORDS) host_timemark(1'b1, HOST_MARK_LOW);
    host_hold_four(aw_start, what);

    // responses ahead of the failed burst
    for (int unsigned index = 1; index < position; index++) begin
      host_release_one(what);
      host_expect(RING_MEAS + HOST_RING_WPTR, host_ring_index(wptr_start + index),
                  $sformatf("%s: WPTR after OKAY %0d", what, index));
      host_expect(RING_MEAS + HOST_RING_DROPS, drops_start, $sformatf("%s: DROPS after OKAY %0d", what, index));
    end

    // the failed burst
    host_release_one(what);
    lost = 32'(host_aw_count_at_error - (aw_start + position) + 1);
    check(lost >= 1 && lost <= 4, $sformatf("%s: %0d records lost at the error", what, lost));
    host_expect(RING_MEAS + HOST_RING_WPTR, host_ring_index(wptr_start + position - 1),
                $sformatf("%s: WPTR at the failed record", what));
    host_read(RING_MEAS + HOST_RING_STATUS, value);
    check_eq(value[1:0], 2'b10, $sformatf("%s: ERROR set and RUN low", what));
    host_expect(RING_MEAS + HOST_RING_DROPS, drops_start + 1, $sformatf("%s: failed record in DROPS", what));
    host_read(HOST_STATUS, value);
    check_eq(value[5], 1'b0, $sformatf("%s: STATUS.MRING_RUN low", what));
    host_read(HOST_IRQ_STATUS, value);
    check(value[HOST_IRQ_MRING_ERR], $sformatf("%s: MRING_ERR cause", what));
    host_irq_level(1'b1, $sformatf("%s: irq high after the error", what));

    // each discarded response counts its record as it arrives
    for (int unsigned index = 1; index < lost; index++) begin
      host_release_one(what);
      host_expect(RING_MEAS + HOST_RING_DROPS, drops_start + 1 + index,
                  $sformatf("%s: DROPS after discarded response %0d", what, index));
      host_expect(RING_MEAS + HOST_RING_WPTR, host_ring_index(wptr_start + position - 1),
                  $sformatf("%s: WPTR after discarded response %0d", what, index));
    end
    core_cycles(200);
    check_eq(host_outstanding, 0, $sformatf("%s: no burst left outstanding", what));
    check_eq(host_aw_count, host_aw_count_at_error, $sformatf("%s: no burst issued after the error", what));
    axi_mem.b_gate      = 1'b0;
    axi_mem.error_burst = 0;
    axi_mem.error_resp  = 2'b10;

    // stopped: new records are dropped without a SEQ number
    repeat (2) host_timemark(1'b0);
    core_cycles(100);
    host_expect(RING_MEAS + HOST_RING_DROPS, drops_start + lost + 2, $sformatf("%s: DROPS with STOP_DROP", what));
    host_read(RING_MEAS + HOST_RING_STATUS, value);
    check_eq(value[3:0], (1 << HOST_ERROR) | (1 << HOST_STOP_DROP), $sformatf("%s: ERROR and STOP_DROP", what));
    host_read(HOST_IRQ_STATUS, value);
    check(value[HOST_IRQ_MRING_DROP], $sformatf("%s: MRING_DROP cause", what));
    host_expect(RING_MEAS + HOST_RING_WPTR, host_ring_index(wptr_start + position - 1),
                $sformatf("%s: WPTR held while stopped", what));

    // records ahead of the failed one are valid, the lost ones took SEQ numbers
    host_drain(0, count);
    check_eq(count, position - 1, $sformatf("%s: records written before the error", what));
    repeat (lost) host_marks.delete(0);
    host_seq_skip = lost;

    // resume at WPTR with the records kept in the FIFO
    kept = HOST_LOST_RECORDS - (position - 1) - lost;
    host_write(RING_MEAS + HOST_RING_STATUS, 32'h1E);
    host_write(HOST_IRQ_STATUS, 32'h7FF);
    host_write(RING_MEAS + HOST_RING_CTRL, 32'h1);
    host_wait_unread(0, kept, 8000);
    host_settle();
    host_expect(RING_MEAS + HOST_RING_WPTR, host_ring_index(wptr_start + position - 1 + kept),
                $sformatf("%s: WPTR after the kept records", what));
    host_drain(0, count);
    check_eq(count, kept, $sformatf("%s: kept records written from the failed slot", what));
    check_eq(host_marks.size(), 0, $sformatf("%s: every kept record read", what));
    host_expect(RING_MEAS + HOST_RING_DROPS, drops_start + lost + 2, $sformatf("%s: no drop after resuming", what));
    host_expect(RING_MEAS + HOST_RING_STATUS, 1 << HOST_RUN, $sformatf("%s: ring running", what));
    host_irq_level(1'b0, $sformatf("%s: irq low after resuming", what));
  endtask

  // BASE or SIZE written with four bursts outstanding
  task host_rebase_round(input bit size_write);
    string           what;
    logic [31:0]     wptr_start;
    logic [31:0]     drops_start;
    logic [31:0]     value;
    longint unsigned aw_start;
    int unsigned     count;

    what = size_write ? "SIZE written with bursts outstanding" : "BASE written with bursts outstanding";
    host_settle();
    host_drain(0, count);
    host_read(RING_MEAS + HOST_RING_WPTR, wptr_start);
    host_read(RING_MEAS + HOST_RING_DROPS, drops_start);
    aw_start = host_aw_count;
    axi_mem.b_credits = 0;
    axi_mem.b_gate    = 1'b1;
    repeat (HOST_LOST_RECORDS) host_timemark(1'b1, HOST_MARK_LOW);
    host_hold_four(aw_start, what);

    // one OKAY, and its slot is refilled from the FIFO
    host_release_one(what);
    host_expect(RING_MEAS + HOST_RING_WPTR, host_ring_index(wptr_start + 1), $sformatf("%s: WPTR after OKAY", what));
    core_cycles(50);
    check_eq(host_aw_count - aw_start, 5, $sformatf("%s: bursts issued", what));
    host_drain(0, count);
    check_eq(count, 1, $sformatf("%s: record before the write", what));

    host_write(RING_MEAS + HOST_RING_CTRL, 32'h0);
    if (size_write) begin
      host_write(RING_MEAS + HOST_RING_RPTR, 32'h0);
      host_write(RING_MEAS + HOST_RING_SIZE, 32'd12);
      host_ring_size[0] = 12;
    end else begin
      host_write(RING_MEAS + HOST_RING_BASE, HOST_MEAS_BASE + 32'h1000);
      host_ring_base_addr[0] = HOST_MEAS_BASE + 32'h1000;
    end
    host_expect(RING_MEAS + HOST_RING_WPTR, 32'h0, $sformatf("%s: WPTR set to 0", what));
    host_write(RING_MEAS + HOST_RING_RPTR, 32'h0);
    host_ring_rptr[0] = 0;

    // the four responses are discarded and their records counted
    for (int unsigned index = 1; index <= 4; index++) begin
      host_release_one(what);
      host_expect(RING_MEAS + HOST_RING_DROPS, drops_start + index,
                  $sformatf("%s: DROPS after discarded response %0d", what, index));
      host_expect(RING_MEAS + HOST_RING_WPTR, 32'h0, $sformatf("%s: WPTR after discarded response %0d", what, index));
    end
    core_cycles(200);
    check_eq(host_outstanding, 0, $sformatf("%s: no burst left outstanding", what));
    check_eq(host_aw_count - aw_start, 5, $sformatf("%s: no burst issued while EN is 0", what));
    host_read(RING_MEAS + HOST_RING_STATUS, value);
    check_eq(value[1:0], 2'b00, $sformatf("%s: RUN and ERROR low", what));
    axi_mem.b_gate = 1'b0;

    // the kept records go to the new ring from slot 0
    repeat (4) host_marks.delete(0);
    host_seq_skip = 4;
    host_write(RING_MEAS + HOST_RING_STATUS, 32'h1E);
    host_write(RING_MEAS + HOST_RING_CTRL, 32'h1);
    host_wait_unread(0, HOST_LOST_RECORDS - 5, 8000);
    host_settle();
    host_expect(RING_MEAS + HOST_RING_WPTR, HOST_LOST_RECORDS - 5, $sformatf("%s: WPTR after the kept records", what));
    host_drain(0, count);
    check_eq(count, HOST_LOST_RECORDS - 5, $sformatf("%s: kept records written from slot 0", what));
    check_eq(host_marks.size(), 0, $sformatf("%s: every kept record read", what));
    host_expect(RING_MEAS + HOST_RING_DROPS, drops_start + 4, $sformatf("%s: no drop after resuming", what));
  endtask

  task test_top_axi_error_lost();
    int unsigned count;
    host_begin();
    host_write(HOST_IRQ_STATUS, 32'h7FF);
    host_write(HOST_IRQ_ENABLE, (1 << HOST_IRQ_MRING_ERR) | (1 << HOST_IRQ_MRING_DROP));
    host_ring_setup(0, HOST_MEAS_BASE, 16);

    // a few records to start the SEQ check
    repeat (3) host_timemark();
    host_wait_unread(0, 3, 4000);
    host_drain(0, count);

    for (int unsigned position = 1; position <= 4; position++) host_error_round(position, 2'b10);
    host_error_round(2, 2'b01);
    host_rebase_round(1'b0);
    host_rebase_round(1'b1);
    host_write(HOST_IRQ_ENABLE, 32'h0);
    host_end();
  endtask

  // -------------------------------------------------------------------------
  // top_axi_stall
  // -------------------------------------------------------------------------
  // 24 host-loop channels put 48 records in one block every millisecond, the
  // epoch adds 25, and timemarks and rejected jobs make up the peak of 121.
  task test_top_axi_stall(input bit backpressure);
    int unsigned     count;
    int unsigned     total;
    longint unsigned aw_before;
    longint          stall_start;

    host_begin();
    host_backpressure(backpressure);
    host_ring_setup(0, HOST_MEAS_BASE, 1024);
    host_channels_start(24);
    host_reject_setup();
    host_meas_start(1);

    // a few epochs of steady traffic
    repeat (3) begin
      core_cycles(HOST_CYCLES_PER_MS / 2);
      host_drain(0, count);
    end

    // Start the stall with the FIFO empty, so that it holds one millisecond of
    // records at most.
    host_drain(0, count);
    host_settle(50);
    aw_before = host_aw_count;
    axi_mem.stall_cycles <= HOST_CYCLES_PER_MS;
    stall_start = host_cycle_now();
    for (int tag = 0; tag < 8; tag++) host_push_reject(tag);
    repeat (HOST_PEAK_RECORDS - 73 - 8) host_timemark(1'b1, HOST_MARK_SPACING);
    while (host_cycle_now() < stall_start + HOST_CYCLES_PER_MS - 10) @(posedge core_clk);
    check_eq(host_aw_count, aw_before, "no address accepted during the stall");
    host_settle(50);

    total = 0;
    do begin
      host_drain(0, count);
      total += count;
    end while (count != 0);
    check(total >= HOST_PEAK_RECORDS, $sformatf("%0d records across the stall", total));
    host_expect(RING_MEAS + HOST_RING_DROPS, 32'h0, "nothing dropped across the stall");
    host_expect(RING_MEAS + HOST_RING_STATUS, 32'h1, "ring status after the stall");

    // every channel kept its dumps
    core_cycles(HOST_CYCLES_PER_MS);
    host_meas_stop(0);
    host_settle();
    host_drain(0, count);
    for (int channel = 0; channel < 24; channel++)
      check(host_dumps[channel] >= 3 && host_dumps[channel] + 1 >= host_dumps[0] && host_dumps[channel] <= host_dumps[0] + 1,
            $sformatf("channel %0d dumps %0d against channel 0 %0d", channel, host_dumps[channel], host_dumps[0]));
    host_expect(RING_MEAS + HOST_RING_DROPS, 32'h0, "no drops");
    host_end();
  endtask

  // -------------------------------------------------------------------------
  // top_irq_coal
  // -------------------------------------------------------------------------
  // Wait for irq to rise and return the cycle in which it was first high.
  // Wait for irq to be high and return the cycle in which it rose, which may
  // lie before the call.
  task host_irq_rise(input int unsigned limit, output longint rise);
    rise = -1;
    repeat (limit) begin
      @(posedge core_clk);
      if (irq === 1'b1) begin
        rise = host_irq_rise_cycle;
        break;
      end
    end
  endtask

  // irq is registered, so it may follow a register write by a few cycles.
  task host_irq_level(input bit expected, input string what);
    int unsigned waited;
    waited = 0;
    while (irq !== expected && waited < 4) begin
      @(posedge core_clk);
      waited++;
    end
    check_eq(irq, expected, what);
  endtask

  task host_irq_window(input string what, input longint from, input longint earliest, input longint latest);
    longint rise;
    host_irq_rise(int'(from + latest - host_cycle_now()) + 200, rise);
    check(rise >= from + earliest && rise <= from + latest,
          $sformatf("%s: irq rose %0d cycles after the origin, expected %0d to %0d", what, rise - from,
                    earliest, latest));
  endtask

  task test_top_irq_coal(input bit backpressure);
    int unsigned     count;
    logic [31:0]     value;
    longint          origin;
    longint          rise;
    longint unsigned responses;

    host_begin();
    host_backpressure(backpressure);
    host_ring_setup(0, HOST_MEAS_BASE, 64);
    host_write(HOST_IRQ_ENABLE, 1 << HOST_IRQ_MRING);

    // by count
    host_write(HOST_IRQ_COAL, 32'd4);
    host_write(HOST_IRQ_STATUS, 32'h3FF);
    for (int round = 0; round < 2; round++) begin
      repeat (3) host_timemark();
      host_wait_unread(0, 3, 4000);
      core_cycles(100);
      check_eq(irq, 1'b0, "no ring cause after three of four records");
      responses = host_b_count;
      host_timemark();
      while (host_b_count == responses) @(posedge core_clk);
      host_irq_window("ring cause at the fourth response", host_b_cycle, 0, 8);
      host_drain(0, count);
      host_write(HOST_IRQ_STATUS, 1 << HOST_IRQ_MRING);
      host_irq_level(1'b0, "irq low after clearing the ring cause");
    end

    // COUNT 0 is taken as 1
    host_write(HOST_IRQ_COAL, 32'd0);
    responses = host_b_count;
    host_timemark();
    while (host_b_count == responses) @(posedge core_clk);
    host_irq_window("ring cause with COUNT 0", host_b_cycle, 0, 8);
    host_drain(0, count);
    host_write(HOST_IRQ_STATUS, 1 << HOST_IRQ_MRING);

    // by timeout, counted from the first record
    host_write(HOST_IRQ_COAL, {16'd3, 8'h0, 8'd200});
    for (int records = 1; records < 3; records++) begin
      responses = host_b_count;
      host_timemark();
      while (host_b_count == responses) @(posedge core_clk);
      origin = host_b_cycle;
      if (records == 2) begin
        core_cycles(1000);
        host_timemark();
      end
      host_irq_window($sformatf("ring cause by timeout after %0d records", records), origin, 3 * 1024 - 1,
                      3 * 1024 + 8);
      host_drain(0, count);
      host_write(HOST_IRQ_STATUS, 1 << HOST_IRQ_MRING);
    end

    // no timeout with TIMEOUT 0
    host_write(HOST_IRQ_COAL, 32'd200);
    host_timemark();
    host_irq_rise(5000, rise);
    check_eq(rise, -1, "no ring cause without a timeout");
    host_drain(0, count);

    // immediate causes
    host_write(HOST_IRQ_STATUS, 32'h3FF);
    host_write(HOST_IRQ_ENABLE, 1 << HOST_IRQ_TIMEMARK);
    fork
      host_timemark();
    join_none
    @(negedge core_clk);
    origin = host_cycle_now();
    host_irq_window("TIMEMARK cause", origin, 3, 6);
    wait fork;
    host_wait_unread(0, 1, 4000);
    host_drain(0, count);
    host_write(HOST_IRQ_STATUS, 32'h3FF);

    host_write(HOST_IRQ_ENABLE, 1 << HOST_IRQ_ACQ_DONE);
    host_reject_setup();
    axi_mem.b_delay_max = 300;
    responses = host_b_count;
    host_push_reject(8'h77);
    while (host_b_count == responses) @(posedge core_clk);
    host_irq_window("ACQ_DONE cause at the record's response", host_b_cycle, 0, 8);
    host_drain(0, count);
    host_backpressure(backpressure);
    host_write(HOST_IRQ_STATUS, 32'h3FF);

    host_write(HOST_IRQ_ENABLE, 1 << HOST_IRQ_AGC);
    host_write(HOST_AGC_WINDOW, 32'd200);
    origin = host_access_cycle;
    host_irq_window("AGC cause at the end of a window", origin, 5 * 200, 5 * 200 + 40);
    host_write(HOST_AGC_WINDOW, 32'd0);
    host_write(HOST_IRQ_STATUS, 32'h3FF);

    host_write(HOST_IRQ_ENABLE, 1 << HOST_IRQ_MRING_ERR);
    axi_mem.error_burst = axi_mem.burst_count + 1;
    responses = host_b_count;
    host_timemark(1'b0);
    while (host_b_count == responses) @(posedge core_clk);
    host_irq_window("MRING_ERR cause at the error response", host_b_cycle, 0, 8);
    axi_mem.error_burst = 0;
    host_write(HOST_IRQ_STATUS, 32'h3FF);

    host_write(HOST_IRQ_ENABLE, 1 << HOST_IRQ_MRING_DROP);
    fork
      host_timemark(1'b0);
    join_none
    @(negedge core_clk);
    origin = host_cycle_now();
    host_irq_window("MRING_DROP cause on a stopped ring", origin, 3, 3 + 64);
    wait fork;
    host_write(HOST_IRQ_STATUS, 32'h3FF);
    host_read(HOST_IRQ_STATUS, value);
    check_eq(value, 32'h0, "all causes cleared");
    host_write(HOST_IRQ_ENABLE, 32'h0);
    host_end();
  endtask

  // -------------------------------------------------------------------------
  // Reset tests
  // -------------------------------------------------------------------------
  // Service the measurement ring and check a few registers, over and over.
  task host_firmware();
    int unsigned count;
    logic [31:0] scratch;
    forever begin
      if (host_firmware_pause) begin
        host_firmware_idle = 1'b1;
        while (host_firmware_pause) @(posedge core_clk);
        host_firmware_idle = 1'b0;
      end
      host_drain(0, count);
      host_expect(HOST_ID, HOST_ID_VALUE, "ID under traffic");
      scratch = $urandom();
      host_write(HOST_JOB_DOPPLER, scratch);
      host_expect(HOST_JOB_DOPPLER, scratch, "JOB_DOPPLER under traffic");
      host_expect(HOST_IRQ_ENABLE, host_irq_enable_value, "IRQ_ENABLE under traffic");
      core_cycles($urandom_range(4, 40));
    end
  endtask

  task host_marks_run();
    forever begin
      if (host_marks_hold) begin
        host_marks_idle = 1'b1;
        while (host_marks_hold) @(posedge core_clk);
        host_marks_idle = 1'b0;
      end
      host_timemark(1'b1, $urandom_range(HOST_MARK_LOW, 3 * HOST_MARK_LOW));
    end
  endtask

  task host_traffic_start();
    fork
      begin
        host_firmware_process = process::self();
        host_firmware();
      end
      begin
        host_mark_process = process::self();
        host_marks_run();
      end
    join_none
    #1;
  endtask

  task host_firmware_hold();
    host_firmware_pause = 1'b1;
    while (!host_firmware_idle) @(posedge core_clk);
  endtask

  task host_firmware_resume();
    host_firmware_pause = 1'b0;
    while (host_firmware_idle) @(posedge core_clk);
  endtask

  // Registers with values other than their reset values
  task host_program();
    host_irq_enable_value = 32'h0000_0355;
    host_write(HOST_CTRL, 32'h1);
    host_write(HOST_IRQ_ENABLE, host_irq_enable_value);
    host_write(HOST_IRQ_COAL, 32'h0010_0004);
    host_write(HOST_FE_CTRL, 32'h0008_0401);
    host_write(HOST_PPS_PERIOD, 32'd12345);
    host_write(HOST_CH_CODE_RATE, HOST_CODE_RATE);
    host_write(HOST_JOB_THRESHOLD, 32'h0123_0456);
    host_write(HOST_SNAP_TIME_LO, 32'h00AB_CDEF);
  endtask

  task host_check_programmed(input string when);
    host_expect(HOST_CTRL, 32'h1, {"CTRL ", when});
    host_expect(HOST_IRQ_ENABLE, host_irq_enable_value, {"IRQ_ENABLE ", when});
    host_expect(HOST_IRQ_COAL, 32'h0010_0004, {"IRQ_COAL ", when});
    host_expect(HOST_FE_CTRL, 32'h0008_0401, {"FE_CTRL ", when});
    host_expect(HOST_PPS_PERIOD, 32'd12345, {"PPS_PERIOD ", when});
    host_expect(HOST_JOB_THRESHOLD, 32'h0123_0456, {"JOB_THRESHOLD ", when});
    host_expect(HOST_SNAP_TIME_LO, 32'h00AB_CDEF, {"SNAP_TIME_LO ", when});
    host_expect(RING_MEAS + HOST_RING_BASE, host_ring_base_addr[0], {"MRING_BASE ", when});
    host_expect(RING_MEAS + HOST_RING_SIZE, host_ring_size[0], {"MRING_SIZE ", when});
    host_expect(RING_MEAS + HOST_RING_CTRL, 32'h1, {"MRING_CTRL ", when});
  endtask

  // Wait for bursts in flight with data on the bus, then stop the firmware
  // in the middle of whatever access it is making.
  task host_wait_mid_traffic();
    int unsigned waited;
    waited = 0;
    do begin
      @(posedge core_clk);
      waited++;
    end while (!(host_outstanding != 0 && wvalid && psel) && waited < 200_000);
    check(waited < 200_000, "bursts outstanding and an APB access at the reset");
    repeat ($urandom_range(0, 2)) @(posedge core_clk);
  endtask

  task host_ports_in_reset(input string what);
    if (pready !== 1'b0 || awvalid !== 1'b0 || wvalid !== 1'b0) begin
      host_port_errors++;
      if (host_port_errors <= 5)
        $display("[%0t] ERROR %s: pready %b awvalid %b wvalid %b", $time, what, pready, awvalid, wvalid);
    end
  endtask

  // Back-to-back accesses from the given cycle, each with one wait state.
  task host_first_accesses(input string what);
    longint      setup;
    int unsigned errors;
    errors = host_ready_errors;
    setup  = host_cycle_now();
    host_write(HOST_IRQ_ENABLE, 32'h0000_02AA);
    check_eq(host_access_cycle, setup + 1, {what, ": access cycle after the setup cycle"});
    host_expect(HOST_IRQ_ENABLE, 32'h0000_02AA, {what, ": first write took effect"});
    host_expect(HOST_ID, HOST_ID_VALUE, {what, ": ID"});
    check_eq(host_ready_errors, errors, {what, ": pready in the ready cycle of the first accesses"});
    host_write(HOST_IRQ_ENABLE, host_irq_enable_value);
  endtask

  task test_top_reset_core();
    int unsigned     pwr_errors;
    logic [31:0]     ticks;
    logic [31:0]     value;
    longint unsigned aw_before;
    longint          release_cycle;
    int unsigned     count;

    host_begin();
    host_reg_map();
    host_backpressure(1'b1);
    axi_mem.b_delay_max = 60;
    host_ring_setup(0, HOST_MEAS_BASE, 64);
    host_program();

    // a channel, a capture with jobs waiting on it, epochs and timemarks
    host_channels_start(1);
    host_write(HOST_JOB_CONTROL, 32'h0000_0004);
    host_write(HOST_JOB_PRN, {16'h0011, 6'h0, HOST_G2_INIT});
    host_write(HOST_JOB_PUSH, 32'h1);
    host_write(HOST_JOB_PRN, {16'h0012, 6'h0, HOST_G2_INIT});
    host_write(HOST_JOB_PUSH, 32'h1);
    host_meas_start(1);
    host_traffic_start();
    core_cycles(HOST_CYCLES_PER_MS + 20000);
    host_firmware_hold();
    host_read(HOST_TICK_COUNT, ticks);
    host_read(HOST_ACQ_STATUS, value);
    check(value[3:0] != 0 || value[4], "jobs queued before the reset");
    host_firmware_resume();

    // Reset in the middle of a burst and an APB access. A timemark pulse cut
    // short by the reset is lost with the rest of the core state.
    host_wait_mid_traffic();
    host_firmware_process.kill();
    host_mark_process.kill();
    @(negedge core_clk);
    pwr_errors = acq_pwr.protocol_errors + snap_pwr.protocol_errors;
    timemark   = 1'b0;
    core_rst_n = 1'b0;
    host_axi_reset = 1'b1;
    psel    = 1'b0;
    penable = 1'b0;
    host_apb_lock = new(1);
    host_expect_clear();
    repeat ($urandom_range(8, 40)) begin
      @(posedge core_clk);
      host_ports_in_reset("core reset asserted");
    end
    @(negedge core_clk);
    core_rst_n = 1'b1;
    host_axi_reset = 1'b0;
    release_cycle = host_cycle_now();

    // The synchronizer holds the core for two more edges, and the first
    // access has its setup phase in the cycle after the release.
    repeat (3) begin
      @(posedge core_clk);
      if (awvalid !== 1'b0 || wvalid !== 1'b0) host_ports_in_reset("core reset synchronizer");
    end
    check_eq(host_cycle_now(), release_cycle + 3, "first setup phase in the first cycle after the release");
    host_first_accesses("after core reset");
    check_eq(host_port_errors, 0, "ports idle during the core reset");

    // A core reset may lower a power request before its acknowledge.
    core_cycles(50);
    host_pwr_errors_allowed = acq_pwr.protocol_errors + snap_pwr.protocol_errors - pwr_errors;

    // The synchronized reset rises at the edge that starts cycle r + 2. Slot 0
    // is strobed in the first cycle after that edge has clocked the core, r + 3,
    // which is also the setup cycle of the first access above.
    check_eq(host_anchor, release_cycle + 3, "slot 0 strobe in the first cycle after the synchronized release");

    // what the core reset clears
    foreach (host_regs[index]) host_value[int'(host_regs[index].offset)] = host_regs[index].reset;
    host_value[int'(HOST_IRQ_ENABLE)] = host_irq_enable_value;
    host_check_all("after core reset");
    host_read(HOST_RXTIME_LO, value);
    check(value <= host_rx_at(host_access_cycle), $sformatf("receiver time restarted, %0d", value));
    host_read(HOST_TICK_COUNT, value);
    check(value >= ticks, $sformatf("TICK_COUNT kept counting through the core reset (%0d, then %0d)", ticks, value));
    aw_before = host_aw_presented;
    core_cycles(2000);
    check_eq(host_aw_presented, aw_before, "no burst after the reset with the rings cleared");

    // traffic works again from the new slot 0
    host_ring_setup(0, HOST_MEAS_BASE, 64);
    host_meas_start(1);
    check_eq(host_meas_count, 0, "MEAS_COUNT restarted");
    repeat (20) host_timemark();
    while (host_meas_seen == 0 && host_cycle_now() - release_cycle < 3 * HOST_CYCLES_PER_MS) begin
      core_cycles(2000);
      host_drain(0, count);
    end
    host_meas_stop(0);
    host_settle();
    host_drain(0, count);
    check(host_meas_seen >= 1, "epoch header after the core reset");
    host_end();
  endtask

  // Valid random samples, played in a loop, so that every gap is the reset's.
  task host_fe_samples();
    fe_player.samples = new[8192];
    foreach (fe_player.samples[slot]) fe_player.samples[slot] = 8'h10 | 8'($urandom_range(0, 15));
    fe_player.start(1'b1);
  endtask


  task test_top_reset_fe();
    logic [31:0]     gaps_before;
    logic [31:0]     gaps_after;
    logic [31:0]     start_after;
    longint          assert_cycle;
    longint          release_cycle;
    longint          held_slots;
    int unsigned     count;

    host_begin();
    host_backpressure(1'b1);
    host_ring_setup(0, HOST_MEAS_BASE, 64);
    host_program();
    host_fe_samples();
    core_cycles(200);
    host_read(HOST_FE_GAPS, gaps_before);
    core_cycles(2000);
    host_expect(HOST_FE_GAPS, gaps_before, "no gaps while samples play");
    host_meas_start(1);
    host_traffic_start();
    core_cycles(HOST_CYCLES_PER_MS / 2);

    // reset the front end alone, with APB traffic running through it
    host_wait_mid_traffic();
    @(negedge core_clk);
    fe_rst_n = 1'b0;
    assert_cycle = host_cycle_now();
    repeat ($urandom_range(100, 300)) @(posedge core_clk);
    host_firmware_hold();
    @(negedge core_clk);
    fe_rst_n = 1'b1;
    release_cycle = host_cycle_now();
    held_slots = (release_cycle - assert_cycle) / 5;
    @(posedge core_clk);
    host_first_accesses("after front-end reset");
    host_firmware_resume();
    core_cycles(HOST_CYCLES_PER_MS);

    // gaps for the reset and the refill, then steady again
    host_firmware_hold();
    host_read(HOST_FE_GAPS, gaps_after);
    check(gaps_after - gaps_before >= held_slots && gaps_after - gaps_before <= held_slots + 16,
          $sformatf("%0d gap slots for a reset of %0d slots", gaps_after - gaps_before, held_slots));
    host_read(HOST_FE_START_LO, start_after);
    check(start_after > host_rx_at(release_cycle) && start_after <= host_rx_at(release_cycle) + 16,
          $sformatf("FE_START %0d after a release at slot %0d", start_after, host_rx_at(release_cycle)));
    host_expect(HOST_FE_OVERFLOWS, 32'h0, "no overflow");
    core_cycles(2000);
    host_expect(HOST_FE_GAPS, gaps_after, "no gaps after the refill");
    host_check_programmed("after front-end reset");
    host_firmware_resume();

    // records kept flowing and receiver time never restarted
    host_marks_hold = 1'b1;
    while (!host_marks_idle) @(posedge core_clk);
    host_firmware_hold();
    host_firmware_process.kill();
    host_meas_stop(0);
    host_settle();
    host_drain(0, count);
    host_expect(RING_MEAS + HOST_RING_DROPS, 32'h0, "no drops through the front-end reset");
    check(host_meas_seen >= 1, "epoch headers through the front-end reset");
    host_mark_process.kill();
    host_marks_hold = 1'b0;
    host_end();
  endtask

  task test_top_reset_aon();
    logic [31:0]     ticks;
    logic [31:0]     value;
    longint          release_time;
    int unsigned     count;

    host_begin();
    host_backpressure(1'b1);
    host_ring_setup(0, HOST_MEAS_BASE, 64);
    host_program();
    host_write(HOST_PWR_CTRL, 32'h0000_1101);
    host_meas_start(1);
    host_traffic_start();
    #(8 * HOST_AON_PERIOD);
    @(posedge core_clk);
    host_firmware_hold();
    host_read(HOST_TICK_COUNT, ticks);
    check(ticks >= 4, $sformatf("TICK_COUNT %0d before the reset", ticks));
    host_poll(HOST_PWR_STATUS, 32'h100, 32'h100, 20000, "CAL_VALID");
    host_read(HOST_CAL_VALUE, value);
    check(value >= HOST_CAL_LOW && value <= HOST_CAL_HIGH, $sformatf("CAL_VALUE %0d for two ticks", value));
    host_firmware_resume();

    // reset the always-on domain alone, mid-window
    host_wait_mid_traffic();
    @(negedge core_clk);
    aon_rst_n = 1'b0;
    #(3 * HOST_AON_PERIOD + HOST_AON_PERIOD / 3);
    @(posedge core_clk);
    host_firmware_hold();
    @(negedge core_clk);
    aon_rst_n = 1'b1;
    release_time = $time;
    @(posedge core_clk);
    host_first_accesses("after always-on reset");
    host_read(HOST_TICK_COUNT, value);
    check(value <= 1, $sformatf("TICK_COUNT %0d restarted by the always-on reset", value));
    host_check_programmed("after always-on reset");
    host_firmware_resume();

    // every calibration value stays right, so the cut window was dropped
    while ($time < release_time + 12 * HOST_AON_PERIOD) begin
      host_read(HOST_CAL_VALUE, value);
      check(value >= HOST_CAL_LOW && value <= HOST_CAL_HIGH, $sformatf("CAL_VALUE %0d after the reset", value));
      core_cycles(1500);
    end
    host_read(HOST_TICK_COUNT, value);
    check(longint'(value) + 2 >= ($time - release_time) / HOST_AON_PERIOD &&
          longint'(value) <= ($time - release_time) / HOST_AON_PERIOD + 1,
          $sformatf("TICK_COUNT %0d counts from the release", value));

    // records kept flowing and receiver time never restarted
    core_cycles(HOST_CYCLES_PER_MS);
    host_marks_hold = 1'b1;
    while (!host_marks_idle) @(posedge core_clk);
    host_firmware_hold();
    host_firmware_process.kill();
    host_meas_stop(0);
    host_settle();
    host_drain(0, count);
    host_expect(RING_MEAS + HOST_RING_DROPS, 32'h0, "no drops through the always-on reset");
    check(host_meas_seen >= 1, "epoch headers through the always-on reset");
    host_mark_process.kill();
    host_marks_hold = 1'b0;
    host_end();
  endtask

  // -------------------------------------------------------------------------
  // Smoke
  // -------------------------------------------------------------------------
  task test_top_smoke();
    logic [31:0] value;
    reg_read(12'h000, value);
    check_eq(value, 32'h4D4E4D01, "ID");
    reg_read(12'h040, value);
    check_eq(value, 32'h000A0601, "FE_CTRL reset");
    reg_read(12'h10C, value);
    check_eq(value, 32'h00000029, "JOB_BINS reset");
  endtask

endclass

// ---------------------------------------------------------------------------
// Dispatch
// ---------------------------------------------------------------------------
task automatic run_host_test(input string name, output bit known);
  host_tests tests;
  tests = new();
  known = 1'b1;
  case (name)
    "top_smoke":         tests.test_top_smoke();
    "top_regs":          tests.test_top_regs();
    "top_pslverr":       tests.test_top_pslverr();
    "top_refusal_limits": tests.test_top_refusal_limits();
    "top_ring_wrap":     tests.test_top_ring_wrap(1'b0);
    "top_ring_wrap_bp":  tests.test_top_ring_wrap(1'b1);
    "top_ring_full":     tests.test_top_ring_full(1'b0);
    "top_ring_full_bp":  tests.test_top_ring_full(1'b1);
    "top_ring_resize":   tests.test_top_ring_resize();
    "top_records_lost":  tests.test_top_records_lost();
    "top_axi_error":     tests.test_top_axi_error(1'b0);
    "top_axi_error_bp":  tests.test_top_axi_error(1'b1);
    "top_axi_error_lost": tests.test_top_axi_error_lost();
    "top_axi_stall":     tests.test_top_axi_stall(1'b0);
    "top_axi_stall_bp":  tests.test_top_axi_stall(1'b1);
    "top_irq_coal":      tests.test_top_irq_coal(1'b0);
    "top_irq_coal_bp":   tests.test_top_irq_coal(1'b1);
    "top_reset_core":    tests.test_top_reset_core();
    "top_reset_fe":      tests.test_top_reset_fe();
    "top_reset_aon":     tests.test_top_reset_aon();
    default:             known = 1'b0;
  endcase
endtask
