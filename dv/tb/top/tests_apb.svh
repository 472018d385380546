// =============================================================================
// tests_apb.svh : top-level tests of the APB wait state
// =============================================================================

localparam logic [11:0] APB_UNMAPPED_LOW  = 12'h03C;
localparam logic [11:0] APB_UNMAPPED_HIGH = 12'hFFC;
localparam int unsigned APB_READY_LIMIT   = 16;
localparam int unsigned APB_RESET_CYCLES  = 12;

// Outcome of one access as the bench saw it
typedef struct {
  longint unsigned access_cycle;
  logic [31:0]     read_data;
  bit              error;
  bit              ready_in_time;
  bit              outcome_steady;
} apb_result_t;

// ---------------------------------------------------------------------------
// Slot 0 and irq edges
// ---------------------------------------------------------------------------
// bready rises with the slot 0 strobe, so its first high cycle after each
// core reset anchors receiver time at the ports. An irq edge is noted in the
// first cycle with the new level.
longint unsigned apb_slot0_cycle = 0;
bit              apb_slot0_seen = 1'b0;
logic            apb_irq_q = 1'b0;
longint unsigned apb_irq_rise_cycle = 0;
longint unsigned apb_irq_fall_cycle = 0;

always @(posedge core_clk) begin
  if (core_rst_n !== 1'b1) begin
    apb_slot0_seen = 1'b0;
  end else if (!apb_slot0_seen && bready === 1'b1) begin
    apb_slot0_seen  = 1'b1;
    apb_slot0_cycle = cycle;
  end
  if (irq === 1'b1 && apb_irq_q !== 1'b1) apb_irq_rise_cycle = cycle;
  if (irq === 1'b0 && apb_irq_q === 1'b1) apb_irq_fall_cycle = cycle;
  apb_irq_q = irq;
end

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------
// Class methods, so that Verilator compiles them out of line
class apb_tests;

  // -------------------------------------------------------------------------
  // Cycle-exact access
  // -------------------------------------------------------------------------
  // Called one time unit after an edge, with the setup phase in the current
  // cycle. pready is sampled at the end of the access cycle, where it must
  // be low, and at the end of the next cycle, where it must be high. prdata
  // and pslverr are sampled in the middle of the ready cycle and at its end,
  // and must not change between the two. The task returns one time unit
  // after the ready cycle, so a call that follows at once is back to back.
  task access(input bit write, input logic [11:0] address, input logic [31:0] data, output apb_result_t result);
    logic [31:0] middle_data;
    logic        middle_error;
    bit          early;
    int unsigned waited;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    @(posedge core_clk);
    #1 penable = 1'b1;
    result.access_cycle = cycle;
    @(posedge core_clk);
    early = pready !== 1'b0;
    @(negedge core_clk);
    middle_data  = prdata;
    middle_error = pslverr;
    @(posedge core_clk);
    waited = 0;
    while (pready !== 1'b1 && waited < APB_READY_LIMIT) begin
      @(posedge core_clk);
      waited++;
    end
    result.ready_in_time  = !early && waited == 0;
    result.read_data      = prdata;
    result.error          = pslverr;
    result.outcome_steady = middle_data === prdata && middle_error === pslverr;
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // The access, its timing, and the outcome that the specification gives
  task expect_access(input bit write, input logic [11:0] address, input logic [31:0] data, input bit error,
                     input bit check_data, input logic [31:0] read_data, input string what,
                     output apb_result_t result);
    access(write, address, data, result);
    check(result.ready_in_time, {what, ": pready low in the access cycle and high in the ready cycle"});
    check(result.outcome_steady, {what, ": prdata and pslverr steady through the ready cycle"});
    check_eq(result.error, error, {what, ": pslverr"});
    if (check_data) check_eq(result.read_data, read_data, {what, ": prdata"});
  endtask

  // Wait until the current cycle is the given one, one time unit after its
  // starting edge.
  task align(input longint unsigned target, input string what);
    check(cycle <= target, $sformatf("%s: cycle %0d already passed at %0d", what, target, cycle));
    while (cycle < target) begin
      @(posedge core_clk);
      #1;
    end
  endtask

  task finish(input longint unsigned accesses_before, input int unsigned accesses, input string what);
    check_eq(apb_access_count - accesses_before, accesses, {what, ": access cycles seen by the monitor"});
    check_eq(apb_errors, 0, {what, ": pready errors seen by the monitor"});
  endtask

  // Core reset alone, released in the cycle that is returned. The memory
  // model is reset with it, as the interconnect would be.
  task core_reset_pulse(input int unsigned cycles, output longint unsigned release_cycle);
    @(negedge core_clk);
    core_rst_n     = 1'b0;
    host_axi_reset = 1'b1;
    repeat (cycles) @(posedge core_clk);
    @(negedge core_clk);
    core_rst_n     = 1'b1;
    host_axi_reset = 1'b0;
    release_cycle  = cycle;
  endtask

  // -------------------------------------------------------------------------
  // top_apb_ready
  // -------------------------------------------------------------------------
  // Random reads, accepted and refused writes and unmapped addresses, back
  // to back or with idle cycles between, each checked for its ready cycle
  // and outcome, and each access cycle checked against the monitor.
  task test_top_apb_ready();
    logic [11:0]     scratch[3] = '{HOST_JOB_DOPPLER, HOST_JOB_STEP, HOST_PPS_TIME_LO};
    logic [31:0]     value[3] = '{32'h0, 32'h0, 32'h0};
    int unsigned     kinds[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    longint unsigned start_count;
    apb_result_t     result;

    start_count = apb_access_count;
    @(posedge core_clk);
    #1;
    for (int index = 0; index < 400; index++) begin
      int unsigned kind;
      int unsigned which;
      logic [31:0] data;
      string       what;
      kind  = $urandom_range(0, 7);
      which = $urandom_range(0, 2);
      data  = $urandom();
      what  = $sformatf("access %0d", index);
      kinds[kind]++;
      case (kind)
        0: expect_access(1'b0, HOST_ID, 32'h0, 1'b0, 1'b1, HOST_ID_VALUE, {what, ", read of ID"}, result);
        1: expect_access(1'b0, scratch[which], 32'h0, 1'b0, 1'b1, value[which], {what, ", read back"}, result);
        2: begin
          expect_access(1'b1, scratch[which], data, 1'b0, 1'b0, 32'h0, {what, ", accepted write"}, result);
          value[which] = data;
        end
        3: expect_access(1'b1, HOST_ID, data, 1'b1, 1'b0, 32'h0, {what, ", write of RO ID"}, result);
        4: expect_access(1'b0, APB_UNMAPPED_LOW, 32'h0, 1'b1, 1'b0, 32'h0, {what, ", unmapped read"}, result);
        5: expect_access(1'b1, APB_UNMAPPED_HIGH, data, 1'b1, 1'b0, 32'h0, {what, ", unmapped write"}, result);
        6: expect_access(1'b0, HOST_COUNT_CLEAR, 32'h0, 1'b0, 1'b1, 32'h0, {what, ", read of WO COUNT_CLEAR"},
                         result);
        default: expect_access(1'b1, HOST_CH_CODE_CHIP, 32'd1023, 1'b1, 1'b0, 32'h0,
                               {what, ", CH_CODE_CHIP above 1022"}, result);
      endcase
      check_eq(apb_access_cycle, result.access_cycle, {what, ": access cycle of the monitor"});
      repeat ($urandom_range(0, 1) * $urandom_range(0, 3)) begin
        @(posedge core_clk);
        #1;
      end
    end
    foreach (kinds[kind]) check(kinds[kind] != 0, $sformatf("access kind %0d made", kind));
    finish(start_count, 400, "top_apb_ready");
  endtask

  // -------------------------------------------------------------------------
  // top_apb_outcome
  // -------------------------------------------------------------------------
  // Each kind of outcome follows one of another kind, back to back and then
  // with an idle cycle between, so that an outcome left over from the access
  // before is seen.
  task outcome_sequence(input bit idle, input logic [31:0] doppler);
    apb_result_t result;
    string       suffix;
    suffix = idle ? " after an idle cycle" : " back to back";
    expect_access(1'b0, HOST_ID, 32'h0, 1'b0, 1'b1, HOST_ID_VALUE, {"read of ID", suffix}, result);
    if (idle) core_cycles(1);
    #1;
    expect_access(1'b1, HOST_ID, 32'h0, 1'b1, 1'b0, 32'h0, {"write of RO ID", suffix}, result);
    if (idle) core_cycles(1);
    #1;
    expect_access(1'b0, HOST_JOB_BINS, 32'h0, 1'b0, 1'b1, 32'h29, {"read of JOB_BINS", suffix}, result);
    if (idle) core_cycles(1);
    #1;
    expect_access(1'b0, APB_UNMAPPED_LOW, 32'h0, 1'b1, 1'b0, 32'h0, {"unmapped read", suffix}, result);
    if (idle) core_cycles(1);
    #1;
    expect_access(1'b1, HOST_JOB_DOPPLER, doppler, 1'b0, 1'b0, 32'h0, {"write of JOB_DOPPLER", suffix}, result);
    if (idle) core_cycles(1);
    #1;
    expect_access(1'b1, APB_UNMAPPED_HIGH, 32'hFFFF_FFFF, 1'b1, 1'b0, 32'h0, {"unmapped write", suffix}, result);
    if (idle) core_cycles(1);
    #1;
    expect_access(1'b0, HOST_JOB_DOPPLER, 32'h0, 1'b0, 1'b1, doppler, {"read of JOB_DOPPLER", suffix}, result);
    if (idle) core_cycles(1);
    #1;
    expect_access(1'b0, HOST_COUNT_CLEAR, 32'h0, 1'b0, 1'b1, 32'h0, {"read of WO COUNT_CLEAR", suffix}, result);
    if (idle) core_cycles(1);
    #1;
    expect_access(1'b1, HOST_CH_CODE_CHIP, 32'd1023, 1'b1, 1'b0, 32'h0, {"CH_CODE_CHIP of 1023", suffix}, result);
    if (idle) core_cycles(1);
    #1;
    expect_access(1'b0, HOST_CH_CODE_CHIP, 32'h0, 1'b0, 1'b1, 32'h0, {"CH_CODE_CHIP kept", suffix}, result);
    if (idle) core_cycles(1);
    #1;
    expect_access(1'b0, APB_UNMAPPED_HIGH, 32'h0, 1'b1, 1'b0, 32'h0, {"unmapped read at 0xFFC", suffix}, result);
    if (idle) core_cycles(1);
    #1;
    expect_access(1'b0, HOST_ID, 32'h0, 1'b0, 1'b1, HOST_ID_VALUE, {"read of ID after a refusal", suffix}, result);
  endtask

  task test_top_apb_outcome();
    longint unsigned start_count;
    start_count = apb_access_count;
    @(posedge core_clk);
    #1;
    outcome_sequence(1'b0, 32'h1234_5678);
    core_cycles(3);
    #1;
    outcome_sequence(1'b1, 32'hFEDC_BA98);
    finish(start_count, 24, "top_apb_outcome");
  endtask

  // -------------------------------------------------------------------------
  // top_apb_back_to_back
  // -------------------------------------------------------------------------
  // Every setup phase follows the ready cycle before it, so the access cycles
  // are three cycles apart, and each read sees the writes before it.
  task test_top_apb_back_to_back();
    logic [31:0]     doppler;
    logic [31:0]     step;
    longint unsigned start_count;
    longint unsigned last_cycle;
    apb_result_t     result;
    int unsigned     count;

    start_count = apb_access_count;
    @(posedge core_clk);
    #1;
    doppler = $urandom();
    step    = $urandom();
    expect_access(1'b1, HOST_JOB_DOPPLER, doppler, 1'b0, 1'b0, 32'h0, "first write", result);
    last_cycle = result.access_cycle;
    count      = 1;
    for (int round = 0; round < 64; round++) begin
      string what;
      what = $sformatf("round %0d", round);
      case (round % 4)
        0: begin
          expect_access(1'b0, HOST_JOB_DOPPLER, 32'h0, 1'b0, 1'b1, doppler, {what, ", read after the write"}, result);
        end
        1: begin
          step = $urandom();
          expect_access(1'b1, HOST_JOB_STEP, step, 1'b0, 1'b0, 32'h0, {what, ", write of JOB_STEP"}, result);
          check_eq(result.access_cycle, last_cycle + 3, {what, ": access cycle three after the last"});
          last_cycle = result.access_cycle;
          doppler = $urandom();
          expect_access(1'b1, HOST_JOB_DOPPLER, doppler, 1'b0, 1'b0, 32'h0, {what, ", write of JOB_DOPPLER"}, result);
          count++;
        end
        2: begin
          expect_access(1'b1, HOST_PPS_CTRL, 32'h0000_0050, 1'b1, 1'b0, 32'h0, {what, ", PPS_CTRL with OFFSET 5"},
                        result);
          check_eq(result.access_cycle, last_cycle + 3, {what, ": access cycle three after the last"});
          last_cycle = result.access_cycle;
          expect_access(1'b0, HOST_PPS_CTRL, 32'h0, 1'b0, 1'b1, 32'h003F_F000, {what, ", PPS_CTRL kept"}, result);
          count++;
        end
        default: begin
          expect_access(1'b0, HOST_JOB_STEP, 32'h0, 1'b0, 1'b1, step, {what, ", read of JOB_STEP"}, result);
          check_eq(result.access_cycle, last_cycle + 3, {what, ": access cycle three after the last"});
          last_cycle = result.access_cycle;
          doppler = ~doppler;
          expect_access(1'b1, HOST_JOB_DOPPLER, doppler, 1'b0, 1'b0, 32'h0, {what, ", write of JOB_DOPPLER"}, result);
          count++;
        end
      endcase
      check_eq(result.access_cycle, last_cycle + 3, {what, ": access cycle three after the last"});
      last_cycle = result.access_cycle;
      count++;
    end
    finish(start_count, count, "top_apb_back_to_back");
  endtask

  // -------------------------------------------------------------------------
  // top_apb_reset_held
  // -------------------------------------------------------------------------
  // An access is cut by a core reset in its setup cycle, access cycle or
  // ready cycle, and the bench holds it through the reset. An access phase
  // held through the reset has its access cycle in the first cycle after
  // the synchronized release, r + 3 for a release in cycle r, where bready
  // first rises with the slot 0 strobe. pready must rise in r + 4 and
  // nowhere before, and the access must take effect in r + 3.
  task held_access(input int unsigned cut, input bit write, input logic [11:0] address, input logic [31:0] data,
                   input bit error, input bit check_data, input logic [31:0] read_data, input string what);
    longint unsigned release_cycle;
    longint unsigned ready_cycle;
    int unsigned     waited;
    bit              ready_seen;
    bit              error_seen;
    logic [31:0]     data_seen;

    @(posedge core_clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    if (cut >= 1) begin
      @(posedge core_clk);
      #1 penable = 1'b1;
    end
    if (cut >= 2) @(posedge core_clk);

    // Reset in the middle of the chosen cycle. An access cut in its setup
    // cycle moves to its access phase while the reset is asserted.
    @(negedge core_clk);
    core_rst_n     = 1'b0;
    host_axi_reset = 1'b1;
    @(posedge core_clk);
    #1 penable = 1'b1;
    repeat (APB_RESET_CYCLES) @(posedge core_clk);
    @(negedge core_clk);
    core_rst_n     = 1'b1;
    host_axi_reset = 1'b0;
    release_cycle  = cycle;

    waited = 0;
    do begin
      @(posedge core_clk);
      waited++;
    end while (pready !== 1'b1 && waited < 2 * APB_READY_LIMIT);
    ready_seen = pready === 1'b1;
    error_seen = pslverr;
    data_seen  = prdata;
    #1;
    psel        = 1'b0;
    penable     = 1'b0;
    ready_cycle = cycle - 1;
    check(ready_seen, {what, ": pready after the reset"});
    check_eq(ready_cycle, release_cycle + 4, {what, ": ready cycle the second cycle after the release"});
    check_eq(apb_access_cycle, release_cycle + 3, {what, ": access cycle of the monitor"});
    check(apb_slot0_seen && apb_slot0_cycle == release_cycle + 3, {what, ": access cycle that of the slot 0 strobe"});
    check_eq(error_seen, error, {what, ": pslverr"});
    if (check_data) check_eq(data_seen, read_data, {what, ": prdata"});
  endtask

  task test_top_apb_reset_held();
    logic [31:0] value;
    logic [31:0] doppler;
    string       cuts[3] = '{"setup cycle", "access cycle", "ready cycle"};

    for (int cut = 0; cut < 3; cut++) begin
      string what;
      what    = $sformatf("reset in the %s", cuts[cut]);
      doppler = $urandom();
      held_access(cut, 1'b1, HOST_JOB_DOPPLER, doppler, 1'b0, 1'b0, 32'h0, {what, ", write of JOB_DOPPLER"});
      reg_read(HOST_JOB_DOPPLER, value);
      check_eq(value, doppler, {what, ": JOB_DOPPLER written after the reset"});

      held_access(cut, 1'b0, HOST_JOB_BINS, 32'h0, 1'b0, 1'b1, 32'h29, {what, ", read of JOB_BINS"});
      held_access(cut, 1'b1, HOST_ID, 32'h0, 1'b1, 1'b0, 32'h0, {what, ", write of RO ID"});
      held_access(cut, 1'b0, HOST_RXTIME_LO, 32'h0, 1'b0, 1'b1, 32'h0, {what, ", read of RXTIME_LO in slot 0"});

      // A write of JOB_BINS before the reset is undone by it
      reg_write(HOST_JOB_BINS, 32'h7);
      held_access(cut, 1'b0, HOST_JOB_BINS, 32'h0, 1'b0, 1'b1, 32'h29, {what, ", JOB_BINS back to its reset value"});
    end
    check_eq(apb_errors, 0, "pready errors seen by the monitor");
  endtask

  // -------------------------------------------------------------------------
  // top_apb_reset_first
  // -------------------------------------------------------------------------
  // The first access has its setup phase in the first cycle after the
  // synchronized release, r + 3, the cycle in which bready rises and slot 0
  // is strobed. Its access cycle is r + 4. Receiver time reads 0 in it and
  // in the access after it, and 1 in the third, whose access cycle is the
  // strobe of slot 1.
  task test_top_apb_reset_first();
    longint unsigned release_cycle;
    longint unsigned start_count;
    apb_result_t     result;
    logic [31:0]     doppler;

    for (int round = 0; round < 6; round++) begin
      string what;
      what = $sformatf("reset %0d", round);
      core_reset_pulse($urandom_range(2, 40), release_cycle);
      start_count = apb_access_count;
      repeat (3) begin
        @(posedge core_clk);
        check(bready === 1'b0, {what, ": bready low up to the first cycle after the release"});
      end
      #1;
      check_eq(cycle, release_cycle + 3, {what, ": setup in the first cycle after the release"});
      expect_access(1'b0, HOST_RXTIME_LO, 32'h0, 1'b0, 1'b1, 32'h0, {what, ", first access"}, result);
      check_eq(result.access_cycle, release_cycle + 4, {what, ": first access cycle"});
      check(apb_slot0_seen && apb_slot0_cycle == release_cycle + 3, {what, ": bready rises with the slot 0 strobe"});
      doppler = $urandom();
      case (round % 3)
        0: begin
          expect_access(1'b0, HOST_RXTIME_LO, 32'h0, 1'b0, 1'b1, 32'h0, {what, ", second access in slot 0"}, result);
          expect_access(1'b0, HOST_RXTIME_LO, 32'h0, 1'b0, 1'b1, 32'h1, {what, ", third access in slot 1"}, result);
        end
        1: begin
          expect_access(1'b1, HOST_JOB_DOPPLER, doppler, 1'b0, 1'b0, 32'h0, {what, ", write"}, result);
          expect_access(1'b0, HOST_JOB_DOPPLER, 32'h0, 1'b0, 1'b1, doppler, {what, ", read back"}, result);
        end
        default: begin
          expect_access(1'b1, HOST_ID, 32'h0, 1'b1, 1'b0, 32'h0, {what, ", refused write"}, result);
          expect_access(1'b0, APB_UNMAPPED_LOW, 32'h0, 1'b1, 1'b0, 32'h0, {what, ", unmapped read"}, result);
        end
      endcase
      check_eq(result.access_cycle, release_cycle + 10, {what, ": third access cycle"});
      finish(start_count, 3, what);
    end
  endtask

  // -------------------------------------------------------------------------
  // top_apb_rxtime
  // -------------------------------------------------------------------------
  // RXTIME_LO is read with its access cycle at every phase of a slot, from
  // the strobe cycle to the cycle before the next strobe, where the ready
  // cycle is that strobe. The read returns the slot of its access cycle.
  task test_top_apb_rxtime();
    apb_result_t     result;
    longint unsigned target;
    longint unsigned slot;
    logic [31:0]     high;
    bit              phases[5] = '{0, 0, 0, 0, 0};

    @(posedge core_clk);
    #1;
    check(apb_slot0_seen, "bready seen rising after the reset");
    for (int read = 0; read < 100; read++) begin
      int unsigned phase;
      string       what;
      phase  = read % 5;
      target = cycle + 4 + $urandom_range(0, 40);
      target = target - (target - apb_slot0_cycle) % 5 + 5 + phase;
      slot   = (target - apb_slot0_cycle) / 5;
      what   = $sformatf("RXTIME_LO with its access cycle in phase %0d of slot %0d", phase, slot);
      align(target - 1, what);
      expect_access(1'b0, HOST_RXTIME_LO, 32'h0, 1'b0, 1'b1, slot[31:0], what, result);
      check_eq(result.access_cycle, target, {what, ": access cycle"});
      phases[phase] = 1'b1;
      if (read % 10 == 0) begin
        reg_read(HOST_RXTIME_HI, high);
        check_eq(high, slot[47:32], {what, ": RXTIME_HI"});
      end
    end
    foreach (phases[phase]) check(phases[phase], $sformatf("access cycle in phase %0d", phase));
    check_eq(apb_errors, 0, "pready errors seen by the monitor");
  endtask

  // -------------------------------------------------------------------------
  // top_apb_write_effect
  // -------------------------------------------------------------------------
  // A write updates its register at the end of its access cycle A. With the
  // TIMEMARK cause pending, an IRQ_ENABLE write therefore moves irq in
  // A + 2, and the IRQ_STATUS clear of the last enabled cause drops it in
  // A + 3. A COUNT_CLEAR acts in A + 1 and wins over the increment there,
  // so CYCLE_COUNT is 0 in A + 2 and a read in cycle B returns B - A - 2.
  task pulse_timemark();
    logic [31:0] status;
    @(negedge core_clk);
    timemark = 1'b1;
    repeat (6) @(negedge core_clk);
    timemark = 1'b0;
    repeat (8) @(negedge core_clk);
    reg_read(HOST_IRQ_STATUS, status);
    check(status[HOST_IRQ_TIMEMARK], "TIMEMARK cause set by a timemark");
  endtask

  task test_top_apb_write_effect();
    apb_result_t     result;
    longint unsigned clear_cycle;

    reg_write(HOST_IRQ_ENABLE, 32'h0);
    for (int round = 0; round < 8; round++) begin
      string what;
      what = $sformatf("round %0d", round);
      pulse_timemark();
      core_cycles($urandom_range(0, 7));
      #1;
      check(irq === 1'b0, {what, ": irq low with the causes disabled"});

      expect_access(1'b1, HOST_IRQ_ENABLE, 32'h1 << HOST_IRQ_TIMEMARK, 1'b0, 1'b0, 32'h0, {what, ", enable"},
                    result);
      core_cycles(4);
      check_eq(apb_irq_rise_cycle, result.access_cycle + 2, {what, ": irq rises two cycles after the enable"});

      core_cycles($urandom_range(0, 5));
      #1;
      expect_access(1'b1, HOST_IRQ_ENABLE, 32'h0, 1'b0, 1'b0, 32'h0, {what, ", disable"}, result);
      core_cycles(4);
      check_eq(apb_irq_fall_cycle, result.access_cycle + 2, {what, ": irq falls two cycles after the disable"});

      core_cycles($urandom_range(0, 5));
      #1;
      expect_access(1'b1, HOST_IRQ_ENABLE, 32'h1 << HOST_IRQ_TIMEMARK, 1'b0, 1'b0, 32'h0, {what, ", enable again"},
                    result);
      core_cycles($urandom_range(2, 6));
      #1;
      check(irq === 1'b1, {what, ": irq high before the clear"});
      expect_access(1'b1, HOST_IRQ_STATUS, 32'h1 << HOST_IRQ_TIMEMARK, 1'b0, 1'b0, 32'h0, {what, ", clear"}, result);
      expect_access(1'b0, HOST_IRQ_STATUS, 32'h0, 1'b0, 1'b0, 32'h0, {what, ", status after the clear"}, result);
      check_eq(result.read_data[HOST_IRQ_TIMEMARK], 1'b0, {what, ": TIMEMARK cleared for the next access"});
      check_eq(apb_irq_fall_cycle, result.access_cycle, {what, ": irq falls three cycles after the clear"});
      reg_write(HOST_IRQ_ENABLE, 32'h0);

      core_cycles($urandom_range(0, 5));
      #1;
      expect_access(1'b1, HOST_COUNT_CLEAR, 32'h1, 1'b0, 1'b0, 32'h0, {what, ", COUNT_CLEAR"}, result);
      clear_cycle = result.access_cycle;
      core_cycles(round % 4);
      #1;
      access(1'b0, HOST_CYCLE_COUNT, 32'h0, result);
      check_eq(result.read_data, result.access_cycle - clear_cycle - 2,
               $sformatf("%s: CYCLE_COUNT read %0d cycles after COUNT_CLEAR", what, result.access_cycle - clear_cycle));
    end
    check_eq(apb_errors, 0, "pready errors seen by the monitor");
  endtask

endclass

// ---------------------------------------------------------------------------
// Dispatch
// ---------------------------------------------------------------------------
task automatic run_apb_test(input string name, output bit known);
  apb_tests tests;
  tests = new();
  known = 1'b1;
  case (name)
    "top_apb_ready":        tests.test_top_apb_ready();
    "top_apb_outcome":      tests.test_top_apb_outcome();
    "top_apb_back_to_back": tests.test_top_apb_back_to_back();
    "top_apb_reset_held":   tests.test_top_apb_reset_held();
    "top_apb_reset_first":  tests.test_top_apb_reset_first();
    "top_apb_rxtime":       tests.test_top_apb_rxtime();
    "top_apb_write_effect": tests.test_top_apb_write_effect();
    default: known = 1'b0;
  endcase
endtask
