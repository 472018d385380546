// =============================================================================
// tb_top.sv : top-level testbench for mnm_top
// =============================================================================


module tb_top;
  import mnm_pkg::*;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  // core_clk is 81.84 MHz rounded to 12,220 ps, and fe_clk is exactly a fifth
  // of it with an arbitrary phase offset set by +FE_PHASE_PS.
  localparam int unsigned CORE_HALF_PS = 6110;
  localparam int unsigned AON_HALF_PS  = 15258789;

  logic core_clk = 1'b0;
  logic fe_clk = 1'b0;
  logic aon_clk = 1'b0;
  logic core_rst_n = 1'b1;
  logic fe_rst_n = 1'b1;
  logic aon_rst_n = 1'b1;
  logic core_clk_running = 1'b1;
  int unsigned fe_phase_ps = 0;
  bit fe_clk_follows_enable = 1'b0;

  // A stopped clock waits for its restart instead of ticking low, so a long
  // sleep costs no simulation time per core cycle.
  always begin
    #(CORE_HALF_PS) core_clk = ~core_clk & core_clk_running;
    if (!core_clk_running && !core_clk) wait (core_clk_running);
  end
  always #(AON_HALF_PS) aon_clk = ~aon_clk;

  // The SoC stops core_clk once it acknowledges a stop request.
  always @(core_clk_ack) core_clk_running = (core_clk_ack !== 1'b0);

  // With fe_clk_follows_enable set the front end stops its clock while
  // fe_enable is low and restarts it on its own time grid.
  initial begin
    longint unsigned grid_start;
    longint unsigned period;
    if (!$value$plusargs("FE_PHASE_PS=%d", fe_phase_ps)) fe_phase_ps = 0;
    fe_phase_ps = fe_phase_ps % (10 * CORE_HALF_PS);
    period = 10 * CORE_HALF_PS;
    #(fe_phase_ps + 1);
    grid_start = $time;
    forever begin
      fe_clk = 1'b1;
      #(5 * CORE_HALF_PS);
      fe_clk = 1'b0;
      #(5 * CORE_HALF_PS);
      if (fe_clk_follows_enable && fe_enable === 1'b0) begin
        wait (fe_enable !== 1'b0 || !fe_clk_follows_enable);
        if (($time - grid_start) % period != 0) #(period - ($time - grid_start) % period);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic        fe_i_sign, fe_i_mag, fe_q_sign, fe_q_mag, fe_valid, fe_enable;
  logic        psel = 1'b0, penable = 1'b0, pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic        pready, pslverr;
  logic [3:0]  awid;
  logic [31:0] awaddr;
  logic [7:0]  awlen;
  logic [2:0]  awsize;
  logic [1:0]  awburst;
  logic        awlock;
  logic [3:0]  awcache;
  logic [2:0]  awprot;
  logic        awvalid, awready;
  logic [31:0] wdata;
  logic [3:0]  wstrb;
  logic        wlast, wvalid, wready;
  logic [3:0]  bid;
  logic [1:0]  bresp;
  logic        bvalid, bready;
  logic        irq, pps;
  logic        timemark = 1'b0;
  logic        acq_pwr_req, acq_pwr_ack, acq_iso_en;
  logic        snap_pwr_req, snap_pwr_ack, snap_iso_en;
  logic        core_clk_req, core_clk_ack;
  logic        aon_wake_req = 1'b0;
  logic        scan_en = 1'b1;

  mnm_top dut (
    .core_clk    (core_clk),
    .core_rst_n  (core_rst_n),
    .fe_clk      (fe_clk),
    .fe_rst_n    (fe_rst_n),
    .aon_clk     (aon_clk),
    .aon_rst_n   (aon_rst_n),
    .fe_i_sign   (fe_i_sign),
    .fe_i_mag    (fe_i_mag),
    .fe_q_sign   (fe_q_sign),
    .fe_q_mag    (fe_q_mag),
    .fe_valid    (fe_valid),
    .fe_enable   (fe_enable),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .prdata      (prdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .awid        (awid),
    .awaddr      (awaddr),
    .awlen       (awlen),
    .awsize      (awsize),
    .awburst     (awburst),
    .awlock      (awlock),
    .awcache     (awcache),
    .awprot      (awprot),
    .awvalid     (awvalid),
    .awready     (awready),
    .wdata       (wdata),
    .wstrb       (wstrb),
    .wlast       (wlast),
    .wvalid      (wvalid),
    .wready      (wready),
    .bid         (bid),
    .bresp       (bresp),
    .bvalid      (bvalid),
    .bready      (bready),
    .irq         (irq),
    .pps         (pps),
    .timemark    (timemark),
    .acq_pwr_req (acq_pwr_req),
    .acq_pwr_ack (acq_pwr_ack),
    .acq_iso_en  (acq_iso_en),
    .snap_pwr_req(snap_pwr_req),
    .snap_pwr_ack(snap_pwr_ack),
    .snap_iso_en (snap_iso_en),
    .core_clk_req(core_clk_req),
    .core_clk_ack(core_clk_ack),
    .aon_wake_req(aon_wake_req),
    .scan_en     (scan_en),
    .cg_test_en  (1'b0)
  );

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------
  logic tb_rst_n = 1'b1;

  mnm_tb_fe_player fe_player (
    .fe_clk   (fe_clk),
    .fe_rst_n (tb_rst_n),
    .fe_i_sign(fe_i_sign),
    .fe_i_mag (fe_i_mag),
    .fe_q_sign(fe_q_sign),
    .fe_q_mag (fe_q_mag),
    .fe_valid (fe_valid)
  );

  mnm_tb_axi_mem axi_mem (
    .clk    (core_clk),
    .rst_n  (tb_rst_n),
    .awid   (awid),
    .awaddr (awaddr),
    .awlen  (awlen),
    .awsize (awsize),
    .awburst(awburst),
    .awvalid(awvalid),
    .awready(awready),
    .wdata  (wdata),
    .wstrb  (wstrb),
    .wlast  (wlast),
    .wvalid (wvalid),
    .wready (wready),
    .bid    (bid),
    .bresp  (bresp),
    .bvalid (bvalid),
    .bready (bready)
  );

  mnm_tb_pwr_ctrl #(.NAME("acq")) acq_pwr (
    .clk  (core_clk),
    .rst_n(tb_rst_n),
    .req  (acq_pwr_req),
    .ack  (acq_pwr_ack)
  );

  mnm_tb_pwr_ctrl #(.NAME("snap")) snap_pwr (
    .clk  (core_clk),
    .rst_n(tb_rst_n),
    .req  (snap_pwr_req),
    .ack  (snap_pwr_ack)
  );

  // The SoC starts and stops core_clk on request, acknowledged on aon_clk.
  // A test may hold each restart back by tb_restart_delay after that edge.
  longint unsigned tb_restart_delay = 0;

  always @(posedge aon_clk or negedge tb_rst_n) begin
    if (!tb_rst_n) core_clk_ack <= 1'b1;
    else if (core_clk_req === 1'b1 && core_clk_ack === 1'b0 && tb_restart_delay != 0)
      core_clk_ack <= #(tb_restart_delay) 1'b1;
    else core_clk_ack <= core_clk_req;
  end

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  string       test_name;
  int unsigned error_count = 0;
  int unsigned check_count = 0;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 2_000_000;

  always @(posedge core_clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $display("TEST FAILED %s: cycle watchdog at %0d cycles", test_name, cycle);
      $finish;
    end
  end

  localparam logic [11:0] RING_MEAS = 12'h300;
  localparam logic [11:0] RING_BITS = 12'h320;

  typedef logic [31:0] record_words_t[8];

  // ---------------------------------------------------------------------------
  // Bench operations
  // ---------------------------------------------------------------------------
  // The bench tasks below only call into this class, whose methods Verilator
  // compiles once and out of line. Inlined at every call, their bodies made
  // one coroutine of over 160,000 lines that the C++ compiler worked on for
  // most of half an hour.
  class tb_bench_ops;

    function void check(bit condition, string message);
      check_count++;
      if (!condition) begin
        error_count++;
        $display("[%0t] ERROR %s", $time, message);
      end
    endfunction

    function void check_eq(longint unsigned seen, longint unsigned expected, string what);
      check(seen == expected, $sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
    endfunction

    task cycles(int unsigned count);
      repeat (count) @(posedge core_clk);
    endtask

    // Signals change one time unit after the clock edge, by blocking
    // assignment. Verilator 5.052 drops the second of two same-time
    // nonblocking assignments to psel when back-to-back accesses are made
    // from a loop.
    task apb_access(input bit write, input logic [11:0] address, input logic [31:0] data,
                    output logic [31:0] read_data, output bit error);
      #1;
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = write;
      paddr   = address;
      pwdata  = data;
      @(posedge core_clk);
      #1 penable = 1'b1;
      do @(posedge core_clk); while (pready !== 1'b1);
      read_data = prdata;
      error     = pslverr;
      #1;
      psel    = 1'b0;
      penable = 1'b0;
    endtask

    task reg_write(input logic [11:0] address, input logic [31:0] data);
      logic [31:0] unused;
      bit          error;
      apb_access(1'b1, address, data, unused, error);
      check(!error, $sformatf("write 0x%03h = 0x%08h refused", address, data));
    endtask

    task reg_read(input logic [11:0] address, output logic [31:0] data);
      bit error;
      apb_access(1'b0, address, 32'h0, data, error);
      check(!error, $sformatf("read 0x%03h refused", address));
    endtask

    // RPTR is cleared before the SIZE write, which is refused at or below
    // RPTR. An RPTR write is refused while SIZE still holds its reset value
    // of 0, and RPTR is then 0 already. The host area's AXI monitor checks
    // every burst against the rings it knows, so it takes the new ring once
    // the old one issues no more bursts.
    task ring_setup(input logic [11:0] ring, input logic [31:0] base, input int unsigned size);
      logic [31:0] size_now;
      reg_write(ring + 12'h10, 32'h0);
      tb_top.host_ring_base_addr[ring == RING_BITS] = base;
      tb_top.host_ring_size[ring == RING_BITS]      = size;
      tb_top.host_ring_rptr[ring == RING_BITS]      = 0;
      reg_write(ring + 12'h00, base);
      reg_read(ring + 12'h04, size_now);
      if (size_now != 0) reg_write(ring + 12'h08, 32'h0);
      reg_write(ring + 12'h04, size);
      reg_write(ring + 12'h10, 32'h1);
    endtask

    task ring_drain(input logic [11:0] ring, ref record_words_t records[$]);
      logic [31:0] base, size, rptr, wptr;
      reg_read(ring + 12'h00, base);
      reg_read(ring + 12'h04, size);
      reg_read(ring + 12'h08, rptr);
      reg_read(ring + 12'h0C, wptr);
      while (rptr != wptr) begin
        record_words_t words;
        for (int w = 0; w < 8; w++) words[w] = axi_mem.read_word(base + 32 * rptr + 4 * w);
        records.push_back(words);
        rptr = (rptr + 1 == size) ? 0 : rptr + 1;
      end
      reg_write(ring + 12'h08, rptr);
    endtask

  endclass

  tb_bench_ops bench = new();

  function automatic void check(bit condition, string message);
    bench.check(condition, message);
  endfunction

  function automatic void check_eq(longint unsigned seen, longint unsigned expected, string what);
    bench.check_eq(seen, expected, what);
  endfunction

  task automatic core_cycles(int unsigned count);
    bench.cycles(count);
  endtask

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  // The resets start high and fall after one time unit, because a reset that
  // is low from time 0 gives no edge. The synchronized reset nets are passed
  // through from the inputs by scan_en until then, so each of them falls too
  // whatever the random start state of its synchronizer. A force on those
  // nets would do the same, but a forced net costs simulation time in every
  // evaluation for the whole run.
  task automatic reset_all();
    #1;
    core_rst_n = 1'b0;
    fe_rst_n   = 1'b0;
    aon_rst_n  = 1'b0;
    tb_rst_n   = 1'b0;
    repeat (4) @(posedge aon_clk);
    scan_en = 1'b0;
    @(posedge core_clk);
    tb_rst_n   = 1'b1;
    aon_rst_n  = 1'b1;
    fe_rst_n   = 1'b1;
    core_rst_n = 1'b1;
    wait_core_ready();
  endtask

  // bready rises at the first edge after the synchronized release, which
  // starts the first cycle in which an access may have its setup phase. The
  // first access starts one cycle later.
  task automatic wait_core_ready();
    do @(posedge core_clk); while (bready !== 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // APB monitor
  // ---------------------------------------------------------------------------
  // The access cycle is the first cycle of an access phase. None comes
  // before the first cycle after the synchronized core reset is released,
  // that of the slot 0 strobe, and an access phase held through the reset
  // has its access cycle there. pready must be high in the cycle after each
  // access cycle and low in every other. The state is written with
  // nonblocking assignments, so other monitors can call apb_access_now() at
  // the same edge.
  bit              apb_released_q = 1'b0;
  bit              apb_setup_q = 1'b0;
  bit              apb_open_q = 1'b0;
  bit              apb_access_q = 1'b0;
  longint unsigned apb_access_count = 0;
  longint unsigned apb_access_cycle = 0;
  int unsigned     apb_errors = 0;

  function automatic bit apb_in_reset();
    return core_rst_n !== 1'b1 || dut.core_rst_sync_n !== 1'b1;
  endfunction

  // Called at a clock edge, for the cycle that the edge ends
  function automatic bit apb_access_now();
    return !apb_in_reset() && apb_released_q && psel === 1'b1 && penable === 1'b1 &&
           (apb_setup_q || apb_open_q);
  endfunction

  function automatic void apb_error(string message);
    apb_errors++;
    error_count++;
    if (apb_errors <= 5) $display("[%0t] ERROR APB: %s", $time, message);
  endfunction

  always @(posedge core_clk) begin
    bit access;
    access = apb_access_now();
    if (apb_in_reset()) begin
      if (pready !== 1'b0) apb_error($sformatf("pready %b during the core reset", pready));
      apb_released_q <= 1'b0;
      apb_open_q     <= psel === 1'b1;
      apb_access_q   <= 1'b0;
    end else begin
      if (pready !== apb_access_q)
        apb_error($sformatf("pready %b in cycle %0d, %s", pready, cycle,
                            apb_access_q ? "the ready cycle" : "not a ready cycle"));
      apb_released_q <= 1'b1;
      apb_open_q     <= psel === 1'b1 && penable === 1'b1 && !access && (apb_setup_q || apb_open_q);
      apb_access_q   <= access;
      if (access) begin
        apb_access_count <= apb_access_count + 1;
        apb_access_cycle <= cycle;
      end
    end
    apb_setup_q <= psel === 1'b1 && penable !== 1'b1;
  end

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] data,
                            output logic [31:0] read_data, output bit error);
    bench.apb_access(write, address, data, read_data, error);
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data, output bit error);
    logic [31:0] unused;
    bench.apb_access(1'b1, address, data, unused, error);
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data, output bit error);
    bench.apb_access(1'b0, address, 32'h0, data, error);
  endtask

  // Write that must be accepted
  task automatic reg_write(input logic [11:0] address, input logic [31:0] data);
    bench.reg_write(address, data);
  endtask

  task automatic reg_read(input logic [11:0] address, output logic [31:0] data);
    bench.reg_read(address, data);
  endtask

  // ---------------------------------------------------------------------------
  // Rings
  // ---------------------------------------------------------------------------
  task automatic ring_setup(input logic [11:0] ring, input logic [31:0] base, input int unsigned size);
    bench.ring_setup(ring, base, size);
  endtask

  // Read every valid record of a ring from memory and hand it back.
  task automatic ring_drain(input logic [11:0] ring, ref record_words_t records[$]);
    bench.ring_drain(ring, records);
  endtask

  // Set by tests in which the core clock stops and receiver time is set at
  // wake, so that checks of a free-running receiver time stand aside.
  bit tb_clock_may_stop = 1'b0;

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  `include "tb_top_tests.svh"

  initial begin
    bit known;
    if (!$value$plusargs("test=%s", test_name)) test_name = "none";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    reset_all();
    known = 1'b0;
    run_test(test_name, known);
    if (!known) begin
      $display("TEST FAILED %s: unknown test", test_name);
    end else if (error_count != 0 || check_count == 0) begin
      $display("TEST FAILED %s: %0d errors in %0d checks", test_name, error_count, check_count);
    end else begin
      $display("checks: %0d", check_count);
      $display("TEST PASSED %s", test_name);
    end
    $finish;
  end

endmodule
