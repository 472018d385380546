// =============================================================================
// mnm_gl_tb.v : gate-level reset, register and ring test of mnm_top
// =============================================================================

`timescale 1ns / 1ps

module mnm_gl_tb;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  // The always-on clock runs at 32 core periods instead of 2,497, so that its
  // reset synchronizer and clock request settle within a short run. The two
  // domains are asynchronous, so only the wait times change.
  localparam real CORE_HALF = 6.1095;
  localparam real FE_HALF = 5.0 * CORE_HALF;
  localparam real AON_HALF = 32.0 * CORE_HALF;

  localparam integer RESET_CYCLES = 40;
  localparam integer SETTLE_CYCLES = 20;
  localparam integer MARK_HIGH_CYCLES = 6;
  localparam integer RECORD_WAIT_CYCLES = 2000;

  reg core_clk = 1'b0;
  reg fe_clk = 1'b0;
  reg aon_clk = 1'b0;

  always #(CORE_HALF) core_clk = ~core_clk;
  always #(FE_HALF) fe_clk = ~fe_clk;
  always #(AON_HALF) aon_clk = ~aon_clk;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  reg         core_rst_n = 1'b0;
  reg         fe_rst_n = 1'b0;
  reg         aon_rst_n = 1'b0;

  reg         psel = 1'b0;
  reg         penable = 1'b0;
  reg         pwrite = 1'b0;
  reg  [11:0] paddr = 12'h000;
  reg  [31:0] pwdata = 32'h0;
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;

  wire [ 3:0] awid;
  wire [31:0] awaddr;
  wire [ 7:0] awlen;
  wire [ 2:0] awsize;
  wire [ 1:0] awburst;
  wire        awlock;
  wire [ 3:0] awcache;
  wire [ 2:0] awprot;
  wire        awvalid;
  reg         awready = 1'b0;
  wire [31:0] wdata;
  wire [ 3:0] wstrb;
  wire        wlast;
  wire        wvalid;
  reg         wready = 1'b0;
  reg  [ 3:0] bid = 4'h0;
  reg  [ 1:0] bresp = 2'b00;
  reg         bvalid = 1'b0;
  wire        bready;

  wire        irq;
  wire        pps;
  reg         timemark = 1'b0;
  wire        fe_enable;

  wire        acq_pwr_req;
  reg         acq_pwr_ack = 1'b0;
  wire        acq_iso_en;
  wire        snap_pwr_req;
  reg         snap_pwr_ack = 1'b0;
  wire        snap_iso_en;
  wire        core_clk_req;
  reg         core_clk_ack = 1'b0;

  mnm_top dut (
      .core_clk    (core_clk),
      .core_rst_n  (core_rst_n),
      .fe_clk      (fe_clk),
      .fe_rst_n    (fe_rst_n),
      .aon_clk     (aon_clk),
      .aon_rst_n   (aon_rst_n),
      .fe_i_sign   (1'b0),
      .fe_i_mag    (1'b0),
      .fe_q_sign   (1'b0),
      .fe_q_mag    (1'b0),
      .fe_valid    (1'b0),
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
      .aon_wake_req(1'b0),
      .scan_en     (1'b0),
      .cg_test_en  (1'b0)
  );

  // ---------------------------------------------------------------------------
  // Cycle count and budget
  // ---------------------------------------------------------------------------
  integer cycle = 0;
  integer budget = 0;
  integer errors = 0;

  always @(posedge core_clk) begin
    cycle <= cycle + 1;
    if (budget != 0 && cycle >= budget) begin
      $display("ERROR: cycle budget of %0d core cycles exceeded", budget);
      $display("GL FAIL");
      $finish_and_return(1);
    end
  end

  task check;
    input condition;
    input [8*80-1:0] message;
    begin
      if (condition !== 1'b1) begin
        errors = errors + 1;
        $display("ERROR at cycle %0d: %0s", cycle, message);
      end
    end
  endtask

  task check_word;
    input [31:0] actual;
    input [31:0] expected;
    input [8*80-1:0] message;
    begin
      if (actual !== expected) begin
        errors = errors + 1;
        $display("ERROR at cycle %0d: %0s is %h, expected %h", cycle, message, actual, expected);
      end
    end
  endtask

  task wait_cycles;
    input integer count;
    begin
      repeat (count) @(negedge core_clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // SoC models
  // ---------------------------------------------------------------------------
  // Every acknowledge follows its request three core cycles later and is never
  // unknown, so an unknown request shows up in the output check only.
  reg [2:0] acq_ack_delay = 3'b000;
  reg [2:0] snap_ack_delay = 3'b000;
  reg [2:0] clk_ack_delay = 3'b000;

  always @(posedge core_clk) begin
    acq_ack_delay <= {acq_ack_delay[1:0], acq_pwr_req === 1'b1};
    snap_ack_delay <= {snap_ack_delay[1:0], snap_pwr_req === 1'b1};
    clk_ack_delay <= {clk_ack_delay[1:0], core_clk_req === 1'b1};
    acq_pwr_ack <= acq_ack_delay[2];
    snap_pwr_ack <= snap_ack_delay[2];
    core_clk_ack <= clk_ack_delay[2];
  end

  // ---------------------------------------------------------------------------
  // AXI memory
  // ---------------------------------------------------------------------------
  // Takes one burst at a time and answers OKAY one cycle after its last beat
  reg [31:0] burst_addr;
  reg [31:0] burst_control;
  reg [31:0] burst_words [0:7];
  integer    beat = 0;
  integer    bursts = 0;
  integer    aw_count = 0;

  always @(posedge core_clk) begin
    if (awvalid === 1'b1 && awready) begin
      burst_addr <= awaddr;
      burst_control <= {awid, awlen, awsize, awburst, awlock, awcache, awprot, 7'h0};
      aw_count <= aw_count + 1;
    end
    if (wvalid === 1'b1 && wready) begin
      if (beat < 8) burst_words[beat] <= wdata;
      if (wstrb !== 4'hF) begin
        errors = errors + 1;
        $display("ERROR at cycle %0d: wstrb %b", cycle, wstrb);
      end
      if (wlast !== (beat == 7)) begin
        errors = errors + 1;
        $display("ERROR at cycle %0d: wlast %b on beat %0d", cycle, wlast, beat);
      end
      beat <= (beat == 7) ? 0 : beat + 1;
      if (beat == 7) bvalid <= 1'b1;
    end
    if (bvalid && bready === 1'b1) begin
      bvalid <= 1'b0;
      bursts <= bursts + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  // The inputs change and pready is sampled at falling edges, away from the
  // flop updates of the netlist. pready must be low in the access cycle and
  // high in the ready cycle that follows it.
  reg [31:0] apb_data;
  reg        apb_error;

  task apb;
    input write;
    input [11:0] address;
    input [31:0] data;
    integer waited;
    begin
      @(negedge core_clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = address;
      pwdata = data;
      @(negedge core_clk);
      penable = 1'b1;
      check(pready === 1'b0, "pready low in the access cycle");
      waited = 0;
      @(negedge core_clk);
      while (pready !== 1'b1 && waited < 16) begin
        waited = waited + 1;
        @(negedge core_clk);
      end
      check(pready === 1'b1 && waited == 0, "pready in the ready cycle");
      apb_data = prdata;
      apb_error = pslverr;
      @(negedge core_clk);
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
    end
  endtask

  task expect_read;
    input [11:0] address;
    input [31:0] expected;
    input [8*24-1:0] name;
    begin
      apb(1'b0, address, 32'h0);
      check_word(apb_data, expected, name);
      check(apb_error === 1'b0, "no pslverr on a read");
    end
  endtask

  task write_ok;
    input [11:0] address;
    input [31:0] data;
    begin
      apb(1'b1, address, data);
      check(apb_error === 1'b0, "no pslverr on a write");
    end
  endtask

  task expect_error;
    input write;
    input [11:0] address;
    input [31:0] data;
    begin
      apb(write, address, data);
      check(apb_error === 1'b1, "pslverr on a refused access");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  task check_known;
    begin
      check(^{pready, pslverr} !== 1'bx, "pready and pslverr known");
      check(^prdata !== 1'bx, "prdata known");
      check(^{awvalid, wvalid, bready} !== 1'bx, "AXI valid and ready known");
      check(^{irq, pps, fe_enable} !== 1'bx, "irq, pps and fe_enable known");
      check(^{acq_pwr_req, acq_iso_en, snap_pwr_req, snap_iso_en} !== 1'bx, "power requests known");
      check(^core_clk_req !== 1'bx, "core_clk_req known");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  integer release_cycle;
  integer mark_cycle;
  integer stored;
  integer waited;
  reg [47:0] mark_time;
  reg [ 2:0] mark_phase;
  reg [31:0] tmark_lo;
  reg [31:0] tmark_hi;
  integer    index;

  initial begin
    if (!$value$plusargs("cycles=%d", budget)) budget = 0;
    check(budget > 0, "a cycle budget given with +cycles");

    // Reset from X
    wait_cycles(RESET_CYCLES);
    aon_rst_n = 1'b1;
    wait_cycles(4 * 64);
    fe_rst_n = 1'b1;
    core_rst_n = 1'b1;
    release_cycle = cycle;
    wait_cycles(SETTLE_CYCLES);

    check_known;
    check(pready === 1'b0, "pready low outside an access");
    check(awvalid === 1'b0 && wvalid === 1'b0, "no AXI transfer after reset");
    check(irq === 1'b0 && pps === 1'b0, "irq and pps low after reset");
    check(fe_enable === 1'b0, "front end disabled after reset");
    check(acq_pwr_req === 1'b0 && snap_pwr_req === 1'b0, "power requests low after reset");
    check(acq_iso_en === 1'b1 && snap_iso_en === 1'b1, "isolation on after reset");
    check(core_clk_req === 1'b1, "core clock requested after reset");

    // Reset values
    expect_read(12'h000, 32'h4D4E4D01, "ID");
    expect_read(12'h004, 32'h00000000, "CTRL");
    expect_read(12'h008, 32'h00000000, "STATUS");
    expect_read(12'h00C, 32'h00000000, "IRQ_STATUS");
    expect_read(12'h010, 32'h00000000, "IRQ_ENABLE");
    expect_read(12'h014, 32'h00000001, "IRQ_COAL");
    expect_read(12'h040, 32'h000A0601, "FE_CTRL");
    expect_read(12'h088, 32'h00010000, "MEAS_CTRL");
    expect_read(12'h098, 32'h00F9C180, "PPS_PERIOD");
    expect_read(12'h09C, 32'h003FF000, "PPS_CTRL");
    expect_read(12'h0C0, 32'h0000B001, "PWR_CTRL");
    expect_read(12'h0C4, 32'h00000024, "PWR_STATUS");
    expect_read(12'h0E8, 32'h00008000, "SLEEP_TICKS");
    expect_read(12'h0EC, 32'h00000064, "WAKE_MS");
    expect_read(12'h10C, 32'h00000029, "JOB_BINS");
    expect_read(12'h110, 32'h000107FE, "JOB_SEGMENT");
    expect_read(12'h118, 32'h02800220, "JOB_THRESHOLD");
    expect_read(12'h140, 32'h00000002, "JOB_FOLD");
    expect_read(12'h20C, 32'h40000000, "CH_CODE_RATE");
    expect_read(12'h218, 32'h01000080, "CH_SPACING");
    expect_read(12'h21C, 32'h00000001, "CH_MODE");
    expect_read(12'h228, 32'h00000000, "CH_ENABLED");
    expect_read(12'h30C, 32'h00000000, "MRING_WPTR");
    expect_read(12'h400, 32'h00060501, "LOOP_CTRL");
    expect_read(12'h404, 32'h000DC3E1, "PLL_K1");
    expect_read(12'h42C, 32'h0012E828, "PLL_BIT_K1");
    expect_read(12'h424, 32'h004D0080, "PLOCK_THR");
    expect_read(12'h440, 32'h00000408, "BSYNC_CFG");
    expect_read(12'h444, 32'h00641900, "LOSS_CFG");

    // Write and read back
    write_ok(12'h010, 32'h000007FF);
    expect_read(12'h010, 32'h000007FF, "IRQ_ENABLE");
    write_ok(12'h014, 32'hABCD0012);
    expect_read(12'h014, 32'hABCD0012, "IRQ_COAL");
    write_ok(12'h090, 32'hDEADBEEF);
    expect_read(12'h090, 32'hDEADBEEF, "PPS_TIME_LO");
    write_ok(12'h104, 32'h89ABCDEF);
    expect_read(12'h104, 32'h89ABCDEF, "JOB_DOPPLER");
    write_ok(12'h300, 32'h12345678);
    expect_read(12'h300, 32'h12345660, "MRING_BASE");

    // Refusals
    expect_error(1'b0, 12'h03C, 32'h0);
    expect_error(1'b1, 12'h000, 32'h0);
    expect_read(12'h000, 32'h4D4E4D01, "ID after a write");
    expect_error(1'b1, 12'h304, 32'h00000001);
    expect_error(1'b1, 12'h204, 32'd1023);
    check_known;

    // Measurement ring
    write_ok(12'h014, 32'h00000001);
    write_ok(12'h010, 32'h00000200);
    write_ok(12'h300, 32'h00001000);
    write_ok(12'h304, 32'h00000004);
    write_ok(12'h310, 32'h00000001);
    expect_read(12'h314, 32'h00000001, "MRING_STATUS");
    awready = 1'b1;
    wready = 1'b1;

    // Timemark, driven between clock edges
    @(negedge core_clk);
    timemark = 1'b1;
    mark_cycle = cycle;
    wait_cycles(MARK_HIGH_CYCLES);
    timemark = 1'b0;

    waited = 0;
    while (bursts == 0 && waited < RECORD_WAIT_CYCLES) begin
      waited = waited + 1;
      @(negedge core_clk);
    end
    check(bursts == 1, "one EVENT record written");
    check(aw_count == 1, "one AW for the record");
    check_word(burst_addr, 32'h00001000, "record address");
    check_word(burst_control, {4'h0, 8'd7, 3'd2, 2'd1, 1'b0, 4'b0011, 3'b000, 7'h0}, "AW attributes");
    check_word(burst_words[0], 32'h00000006, "EVENT word 0");
    check_word(burst_words[1], 32'h00000001, "EVENT word 1");
    for (index = 4; index < 8; index = index + 1) begin
      check_word(burst_words[index], 32'h0, "EVENT words 4 to 7");
    end

    // The stored cycle lies two to three cycles after the edge, and slot 0
    // starts with the first cycle after the two-flop reset synchronizer
    mark_time = {burst_words[3][15:0], burst_words[2]};
    mark_phase = burst_words[3][18:16];
    check(burst_words[3][31:19] === 13'h0, "EVENT word 3 upper bits zero");
    check(mark_phase < 3'd5, "timemark phase below 5");
    stored = mark_cycle + 3 - (release_cycle + 2);
    check(5 * mark_time + mark_phase >= stored - 1 && 5 * mark_time + mark_phase <= stored + 1,
          "timemark time and phase against the cycle of the edge");

    apb(1'b0, 12'h0A0, 32'h0);
    tmark_lo = apb_data;
    apb(1'b0, 12'h0A4, 32'h0);
    tmark_hi = apb_data;
    check_word(tmark_lo, burst_words[2], "TMARK_LO");
    check_word(tmark_hi, {1'b1, 12'h0, mark_phase, burst_words[3][15:0]}, "TMARK_HI");
    expect_read(12'h30C, 32'h00000001, "MRING_WPTR after the record");
    check(irq === 1'b1, "irq raised by the ring and timemark causes");
    expect_read(12'h00C, 32'h00000201, "IRQ_STATUS");
    check_known;

    $display("%0d core cycles, %0d errors", cycle, errors);
    if (errors == 0) begin
      $display("GL PASS");
      $finish;
    end
    $display("GL FAIL");
    $finish_and_return(1);
  end

endmodule
