// =============================================================================
// tb_mnm_host.sv : unit testbench of the host interface
// =============================================================================

module tb_mnm_host;
  import mnm_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map, as given by the interface specification
  // ---------------------------------------------------------------------------
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] STATUS = 12'h008;
  localparam logic [11:0] IRQ_STATUS = 12'h00C;
  localparam logic [11:0] IRQ_ENABLE = 12'h010;
  localparam logic [11:0] IRQ_COAL = 12'h014;
  localparam logic [11:0] AGC_WINDOW = 12'h048;
  localparam logic [11:0] FE_GAPS = 12'h05C;
  localparam logic [11:0] FE_START_HI = 12'h06C;
  localparam logic [11:0] RXTIME_LO = 12'h080;
  localparam logic [11:0] RXTIME_HI = 12'h084;
  localparam logic [11:0] MEAS_CTRL = 12'h088;
  localparam logic [11:0] PPS_CTRL = 12'h09C;
  localparam logic [11:0] TMARK_LO = 12'h0A0;
  localparam logic [11:0] TMARK_HI = 12'h0A4;
  localparam logic [11:0] PWR_CTRL = 12'h0C0;
  localparam logic [11:0] PWR_STATUS = 12'h0C4;
  localparam logic [11:0] COUNT_CLEAR = 12'h0DC;
  localparam logic [11:0] SLEEP_CTRL = 12'h0E0;
  localparam logic [11:0] SLEEP_REQ = 12'h0E4;
  localparam logic [11:0] SLEEP_TICKS = 12'h0E8;
  localparam logic [11:0] WAKE_MS = 12'h0EC;
  localparam logic [11:0] SLEEP_STATUS = 12'h0F0;
  localparam logic [11:0] SLEEP_COUNT = 12'h0F4;
  localparam logic [11:0] SLEEP_ELAPSED = 12'h0F8;
  localparam logic [11:0] SLEEP_RESUME = 12'h0FC;
  localparam logic [11:0] JOB_PRN = 12'h100;
  localparam logic [11:0] JOB_DOPPLER = 12'h104;
  localparam logic [11:0] JOB_PUSH = 12'h11C;
  localparam logic [11:0] ACQ_STATUS = 12'h120;
  localparam logic [11:0] ACQ_ABORT = 12'h124;
  localparam logic [11:0] SNAP_CTRL = 12'h128;
  localparam logic [11:0] SNAP_T0_HI = 12'h138;
  localparam logic [11:0] CH_PRN = 12'h200;
  localparam logic [11:0] CH_CODE_CHIP = 12'h204;
  localparam logic [11:0] CH_CARR_FREQ = 12'h214;
  localparam logic [11:0] CH_MODE = 12'h21C;
  localparam logic [11:0] CH_COMMIT = 12'h220;
  localparam logic [11:0] CH_STATUS = 12'h224;
  localparam logic [11:0] CH_ENABLED = 12'h228;
  localparam logic [11:0] PLOCK_THR = 12'h424;
  localparam logic [11:0] CLOCK_THR = 12'h428;

  // Ring registers, measurement ring at 0x300 and bit ring at 0x320
  localparam logic [11:0] RING_BASE = 12'h300;
  localparam logic [11:0] RING_SIZE = 12'h304;
  localparam logic [11:0] RING_RPTR = 12'h308;
  localparam logic [11:0] RING_WPTR = 12'h30C;
  localparam logic [11:0] RING_CTRL = 12'h310;
  localparam logic [11:0] RING_STATUS = 12'h314;
  localparam logic [11:0] RING_DROPS = 12'h318;

  localparam int MEAS = 0;
  localparam int BITS = 1;
  localparam int SOURCES = 5;
  localparam int FIFO_RECORDS[2] = '{128, 16};

  // Reset values of every mapped register
  typedef struct {
    logic [11:0] offset;
    logic [31:0] value;
  } reg_value_t;

  reg_value_t reset_table[] = '{
      '{12'h000, 32'h4D4E4D01},
      '{12'h004, 0},
      '{12'h008, 0},
      '{12'h00C, 0},
      '{12'h010, 0},
      '{12'h014, 32'h00000001},
      '{12'h040, 32'h000A0601},
      '{12'h044, 0},
      '{12'h048, 0},
      '{12'h04C, 0},
      '{12'h050, 0},
      '{12'h054, 0},
      '{12'h058, 0},
      '{12'h05C, 0},
      '{12'h060, 0},
      '{12'h064, 0},
      '{12'h068, 0},
      '{12'h06C, 0},
      '{12'h080, 0},
      '{12'h084, 0},
      '{12'h088, 32'h00010000},
      '{12'h08C, 0},
      '{12'h090, 0},
      '{12'h094, 0},
      '{12'h098, 32'h00F9C180},
      '{12'h09C, 32'h003FF000},
      '{12'h0A0, 0},
      '{12'h0A4, 0},
      '{12'h0C0, 32'h0000B001},
      '{12'h0C4, 0},
      '{12'h0C8, 0},
      '{12'h0CC, 0},
      '{12'h0D0, 0},
      '{12'h0D4, 0},
      '{12'h0D8, 0},
      '{12'h0DC, 0},
      '{12'h0E0, 0},
      '{12'h0E4, 0},
      '{12'h0E8, 32'h00008000},
      '{12'h0EC, 32'h00000064},
      '{12'h0F0, 32'h00000100},
      '{12'h0F4, 0},
      '{12'h0F8, 0},
      '{12'h0FC, 0},
      '{12'h100, 0},
      '{12'h104, 0},
      '{12'h108, 0},
      '{12'h10C, 32'h00000029},
      '{12'h110, 32'h000107FE},
      '{12'h114, 0},
      '{12'h118, 32'h02800220},
      '{12'h11C, 0},
      '{12'h120, 0},
      '{12'h124, 0},
      '{12'h128, 0},
      '{12'h12C, 0},
      '{12'h130, 0},
      '{12'h134, 0},
      '{12'h138, 0},
      '{12'h200, 0},
      '{12'h204, 0},
      '{12'h208, 0},
      '{12'h20C, 32'h40000000},
      '{12'h210, 0},
      '{12'h214, 0},
      '{12'h218, 32'h01000080},
      '{12'h21C, 32'h00000001},
      '{12'h220, 0},
      '{12'h224, 0},
      '{12'h228, 0},
      '{12'h22C, 0},
      '{12'h300, 0},
      '{12'h304, 0},
      '{12'h308, 0},
      '{12'h30C, 0},
      '{12'h310, 0},
      '{12'h314, 0},
      '{12'h318, 0},
      '{12'h320, 0},
      '{12'h324, 0},
      '{12'h328, 0},
      '{12'h32C, 0},
      '{12'h330, 0},
      '{12'h334, 0},
      '{12'h338, 0},
      '{12'h400, 32'h00060501},
      '{12'h404, 32'h000DC3E1},
      '{12'h408, 32'h0006AA09},
      '{12'h40C, 32'h0000939A},
      '{12'h410, 32'h0007BAD4},
      '{12'h414, 32'h0001DACE},
      '{12'h418, 32'h00038333},
      '{12'h41C, 32'h000EEF24},
      '{12'h420, 32'h000AAA39},
      '{12'h424, 32'h004D0080},
      '{12'h428, 32'h019A0300},
      '{12'h42C, 32'h0012E828},
      '{12'h430, 32'h00099724},
      '{12'h434, 32'h0002C4CD},
      '{12'h438, 32'h000CEF24},
      '{12'h43C, 32'h0003AF0B},
      '{12'h440, 32'h00000408},
      '{12'h444, 32'h00641900},
      '{12'h448, 32'h00100400},
      '{12'h44C, 32'h00000005},
      '{12'h450, 32'h000107FE},
      '{12'h454, 0},
      '{12'h458, 32'h02000200},
      '{12'h460, 0},
      '{12'h464, 0},
      '{12'h468, 0},
      '{12'h46C, 0},
      '{12'h470, 0},
      '{12'h474, 0},
      '{12'h478, 0},
      '{12'h47C, 0}
  };

  logic [11:0] unmapped[] = '{
      12'h018,
      12'h03C,
      12'h0BC,
      12'h13C,
      12'h230,
      12'h31C,
      12'h33C,
      12'h340,
      12'h45C,
      12'h480,
      12'hFFC
  };

  // Writable fields of the plain read-write registers
  reg_value_t rw_masks[] = '{
      '{12'h004, 32'h00000001},
      '{12'h010, 32'h000007FF},
      '{12'h014, 32'hFFFF00FF},
      '{12'h040, 32'h001F0F0F},
      '{12'h044, 32'hFFFF3F1F},
      '{12'h048, 32'h00FFFFFF},
      '{12'h090, 32'hFFFFFFFF},
      '{12'h094, 32'h0000FFFF},
      '{12'h098, 32'hFFFFFFFF},
      '{12'h0C0, 32'h0007F103},
      '{12'h0E0, 32'h00000003},
      '{12'h0E8, 32'h00FFFFFF},
      '{12'h0EC, 32'h0000FFFF},
      '{12'h100, 32'h00FF03FF},
      '{12'h104, 32'hFFFFFFFF},
      '{12'h108, 32'hFFFFFFFF},
      '{12'h10C, 32'h000000FF},
      '{12'h110, 32'h00FF7FFF},
      '{12'h114, 32'h00FF0F07},
      '{12'h118, 32'hFFFFFFFF},
      '{12'h12C, 32'hFFFFFFFF},
      '{12'h130, 32'h0000FFFF},
      '{12'h200, 32'h000003FF},
      '{12'h208, 32'hFFFFFFFF},
      '{12'h20C, 32'hFFFFFFFF},
      '{12'h210, 32'hFFFFFFFF},
      '{12'h214, 32'hFFFFFFFF},
      '{12'h218, 32'h01FF00FF},
      '{12'h21C, 32'h00000007},
      '{12'h300, 32'hFFFFFFE0},
      '{12'h320, 32'hFFFFFFE0},
      '{12'h404, 32'h001FFFFF},
      '{12'h408, 32'h001FFFFF},
      '{12'h40C, 32'h001FFFFF},
      '{12'h410, 32'h001FFFFF},
      '{12'h414, 32'h001FFFFF},
      '{12'h418, 32'h001FFFFF},
      '{12'h41C, 32'h001FFFFF},
      '{12'h420, 32'h001FFFFF},
      '{12'h424, 32'h00FF00FF},
      '{12'h428, 32'h0FFF0FFF},
      '{12'h42C, 32'h001FFFFF},
      '{12'h430, 32'h001FFFFF},
      '{12'h434, 32'h001FFFFF},
      '{12'h438, 32'h001FFFFF},
      '{12'h43C, 32'h001FFFFF},
      '{12'h440, 32'h00013F3F},
      '{12'h444, 32'hFFFFFFFF},
      '{12'h448, 32'hFFFFFFFF},
      '{12'h44C, 32'h000000FF},
      '{12'h450, 32'h00FF7FFF},
      '{12'h454, 32'h00FF0F00},
      '{12'h458, 32'hFFFFFFFF}
  };

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = !clk;

  // A falling edge resets the flops whatever their initial state
  initial #1 rst_n = 1'b0;

  logic                           psel = 1'b0;
  logic                           penable = 1'b0;
  logic                           pwrite = 1'b0;
  logic          [APB_ADDR_W-1:0] paddr = '0;
  logic          [          31:0] pwdata = '0;
  logic          [          31:0] prdata;
  logic                           pready;
  logic                           pslverr;

  logic          [  AXI_ID_W-1:0] awid;
  logic          [AXI_ADDR_W-1:0] awaddr;
  logic          [           7:0] awlen;
  logic          [           2:0] awsize;
  logic          [           1:0] awburst;
  logic                           awlock;
  logic          [           3:0] awcache;
  logic          [           2:0] awprot;
  logic                           awvalid;
  logic                           awready = 1'b0;
  logic          [AXI_DATA_W-1:0] wdata;
  logic          [           3:0] wstrb;
  logic                           wlast;
  logic                           wvalid;
  logic                           wready = 1'b0;
  logic          [           1:0] bresp = '0;
  logic                           bvalid = 1'b0;
  logic                           bready;
  logic                           irq;

  fe_cfg_t                        host_fe_cfg;
  fe_status_t                     fe_host_status = '0;
  tbase_cfg_t                     host_tbase_cfg;
  tbase_status_t                  tbase_host_status = '0;
  rxtime_t                        tbase_rxtime = '0;
  pwr_cfg_t                       host_pwr_cfg;
  pwr_status_t                    pwr_host_status = '0;
  acq_job_t                       host_acq_job;
  logic                           host_acq_push;
  logic                           acq_host_full = 1'b0;
  logic                           host_acq_abort;
  logic                           host_acq_flush;
  logic                           host_acq_capture_abort;
  logic                           host_acq_capture;
  snap_cfg_t                      host_snap_cfg;
  logic                           acq_host_capture_refuse = 1'b0;
  acq_status_t                    acq_host_status = '0;
  commit_req_t                    host_trk_commit;
  trk_status_t                    trk_host_status = '0;
  loop_cfg_t                      host_loop_cfg;
  post_cfg_t                      host_post_cfg;
  post_status_t                   post_host_status = '0;

  logic                           pwr_host_drain = 1'b0;
  logic                           host_pwr_drained;

  record_req_t                    source_record                  [SOURCES];
  logic                           source_ready                   [SOURCES];

  mnm_host u_dut (
      .core_clk               (clk),
      .core_rst_n             (rst_n),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .pwdata                 (pwdata),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
      .awid                   (awid),
      .awaddr                 (awaddr),
      .awlen                  (awlen),
      .awsize                 (awsize),
      .awburst                (awburst),
      .awlock                 (awlock),
      .awcache                (awcache),
      .awprot                 (awprot),
      .awvalid                (awvalid),
      .awready                (awready),
      .wdata                  (wdata),
      .wstrb                  (wstrb),
      .wlast                  (wlast),
      .wvalid                 (wvalid),
      .wready                 (wready),
      .bid                    ('0),
      .bresp                  (bresp),
      .bvalid                 (bvalid),
      .bready                 (bready),
      .irq                    (irq),
      .host_fe_cfg            (host_fe_cfg),
      .fe_host_status         (fe_host_status),
      .host_tbase_cfg         (host_tbase_cfg),
      .tbase_host_status      (tbase_host_status),
      .tbase_rxtime           (tbase_rxtime),
      .host_pwr_cfg           (host_pwr_cfg),
      .pwr_host_status        (pwr_host_status),
      .host_acq_job           (host_acq_job),
      .host_acq_push          (host_acq_push),
      .acq_host_full          (acq_host_full),
      .host_acq_abort         (host_acq_abort),
      .host_acq_flush         (host_acq_flush),
      .host_acq_capture_abort (host_acq_capture_abort),
      .host_acq_capture       (host_acq_capture),
      .host_snap_cfg          (host_snap_cfg),
      .acq_host_capture_refuse(acq_host_capture_refuse),
      .acq_host_status        (acq_host_status),
      .host_trk_commit        (host_trk_commit),
      .trk_host_status        (trk_host_status),
      .host_loop_cfg          (host_loop_cfg),
      .host_post_cfg          (host_post_cfg),
      .post_host_status       (post_host_status),
      .pwr_host_drain         (pwr_host_drain),
      .host_pwr_drained       (host_pwr_drained),
      .loop_host_record       (source_record[0]),
      .host_loop_record_ready (source_ready[0]),
      .tbase_host_record      (source_record[1]),
      .host_tbase_record_ready(source_ready[1]),
      .acq_host_record        (source_record[2]),
      .host_acq_record_ready  (source_ready[2]),
      .snap_host_record       (source_record[3]),
      .host_snap_record_ready (source_ready[3]),
      .post_host_record       (source_record[4]),
      .host_post_record_ready (source_ready[4])
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int    failures = 0;
  int    checks = 0;
  string test_name = "";
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic expect_eq(input string what, input logic [31:0] actual,
                           input logic [31:0] expected);
    checks++;
    if (actual !== expected) begin
      failures++;
      $display("[%0d] ERROR %s: %s is 0x%08h, expected 0x%08h", cycle, test_name, what, actual,
               expected);
    end
  endtask

  // ---------------------------------------------------------------------------
  // APB driver
  // ---------------------------------------------------------------------------
  // Requests change on the falling edge and the response is sampled before
  // the rising edge that ends the access. Every access has one wait state,
  // and an access phase held through reset waits for the second cycle
  // after the release.
  int apb_waits = 1;

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output logic error);
    int waits;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    #2;
    while (!pready) begin
      waits++;
      @(negedge clk);
      #2;
    end
    expect_eq($sformatf("wait states of 0x%03h", addr), 32'(waits), 32'(apb_waits));
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic expect_error = 1'b0);
    logic [31:0] rdata;
    logic        error;
    apb(1'b1, addr, data, rdata, error);
    expect_eq($sformatf("pslverr of write 0x%03h", addr), 32'(error), 32'(expect_error));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data,
                          input logic expect_error = 1'b0);
    logic error;
    apb(1'b0, addr, '0, data, error);
    expect_eq($sformatf("pslverr of read 0x%03h", addr), 32'(error), 32'(expect_error));
  endtask

  task automatic reg_check(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    reg_read(addr, data);
    expect_eq($sformatf("register 0x%03h", addr), data, expected);
  endtask

  function automatic logic [11:0] ring_reg(input int ring, input logic [11:0] offset);
    return offset + 12'(ring * 32);
  endfunction

  // ---------------------------------------------------------------------------
  // Unit models
  // ---------------------------------------------------------------------------
  // Strobe counters
  int push_count = 0;
  int abort_count = 0;
  int flush_count = 0;
  int capture_abort_count = 0;
  int capture_count = 0;
  int agc_restart_count = 0;
  int count_clear_count = 0;
  int commit_count = 0;
  acq_job_t    last_job;
  commit_req_t last_commit;

  always @(posedge clk) begin
    if (host_acq_push) begin
      push_count++;
      last_job = host_acq_job;
    end
    if (host_acq_abort) abort_count++;
    if (host_acq_flush) flush_count++;
    if (host_acq_capture_abort) capture_abort_count++;
    if (host_acq_capture) capture_count++;
    if (host_fe_cfg.agc_restart) agc_restart_count++;
    if (host_pwr_cfg.count_clear) count_clear_count++;
    if (host_trk_commit.valid) begin
      commit_count++;
      last_commit = host_trk_commit;
    end
  end

  // Tracking engines: a commit stays pending for a while, then takes effect
  int pending_cycles = 0;
  int commit_delay = 40;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_cycles = 0;
      trk_host_status <= '0;
    end else if (host_trk_commit.valid) begin
      pending_cycles = commit_delay;
      trk_host_status.pending <= 1'b1;
    end else if (pending_cycles > 0) begin
      pending_cycles--;
      if (pending_cycles == 0) begin
        trk_host_status.pending <= 1'b0;
        if (last_commit.kind == COMMIT_FULL) begin
          trk_host_status.enabled[last_commit.channel] <= 1'b1;
        end else if (last_commit.kind == COMMIT_DISABLE) begin
          trk_host_status.enabled[last_commit.channel] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI memory
  // ---------------------------------------------------------------------------
  int          aw_ready_percent = 100;
  int          w_ready_percent = 100;
  int          b_delay_max = 0;
  bit          stall_aw = 1'b0;
  bit          stall_w = 1'b0;
  bit          hold_b = 1'b0;
  int          error_bursts           [$];
  int          burst_count = 0;

  logic [31:0] memory                 [logic [31:0]];
  logic [31:0] aw_queue               [$];
  logic [31:0] aw_log                 [$];
  logic [31:0] w_beats                [$];
  logic [31:0] w_bursts               [$]            [$];
  int          aw_total = 0;
  int          b_total = 0;

  typedef struct {
    logic [1:0] resp;
    longint     due;
  } response_t;
  response_t responses[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      aw_queue.delete();
      w_beats.delete();
      w_bursts.delete();
      responses.delete();
      aw_total = 0;
      b_total  = 0;
    end else begin
      awready <= !stall_aw && $urandom_range(99) < aw_ready_percent;
      wready  <= !stall_w && $urandom_range(99) < w_ready_percent;

      if (awvalid && awready) begin
        aw_queue.push_back(awaddr);
        aw_log.push_back(awaddr);
        aw_total++;
      end
      if (wvalid && wready) begin
        w_beats.push_back(wdata);
        if (wlast) begin
          w_bursts.push_back(w_beats);
          w_beats.delete();
        end
      end

      // A burst completes once its address and all its data have arrived
      while (aw_queue.size() != 0 && w_bursts.size() != 0) begin
        logic [31:0] address;
        logic [31:0] beats[$];
        response_t response;
        address = aw_queue.pop_front();
        beats = w_bursts.pop_front();
        response.resp = 2'b00;
        foreach (error_bursts[index]) begin
          if (error_bursts[index] == burst_count) begin
            response.resp = 2'b10;
          end
        end
        if (response.resp == 2'b00) begin
          foreach (beats[beat]) begin
            memory[address+32'(4*beat)] = beats[beat];
          end
        end
        response.due = cycle + longint'($urandom_range(b_delay_max));
        responses.push_back(response);
        burst_count++;
      end

      if (bvalid && bready) begin
        void'(responses.pop_front());
        b_total++;
      end
      if (responses.size() != 0 && !(bvalid && !bready)) begin
        // The head moves on after a handshake, so look one entry further
        int next;
        next = bvalid && bready ? 1 : 0;
        if (responses.size() > next && responses[next].due <= cycle && !hold_b) begin
          bvalid <= 1'b1;
          bresp  <= responses[next].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end else if (responses.size() == 0) begin
        bvalid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record sources
  // ---------------------------------------------------------------------------
  typedef struct {
    int      ring;
    record_t record;
  } send_t;

  typedef struct {
    int      source;
    int      ring;
    record_t record;
    longint  cycle;
  } accepted_t;

  send_t     send_queue         [SOURCES]                 [$];
  accepted_t accepted           [      $];
  int        serial = 0;
  int        source_gap_max = 0;
  int        gap_left           [SOURCES] = '{default: 0};

  initial begin
    foreach (source_record[source]) source_record[source] = '0;
  end

  always @(posedge clk) begin
    for (int source = 0; source < SOURCES; source++) begin
      if (!rst_n) begin
        source_record[source] <= '0;
        send_queue[source].delete();
      end else begin
        if (source_record[source].valid && source_ready[source]) begin
          accepted.push_back('{source, int'(source_record[source].ring),
                             source_record[source].record, cycle});
          void'(send_queue[source].pop_front());
          gap_left[source] = $urandom_range(source_gap_max);
        end
        if (source_record[source].valid && !source_ready[source]) begin
          // Held until ready
        end else if (send_queue[source].size() != 0 && gap_left[source] == 0) begin
          source_record[source].valid  <= 1'b1;
          source_record[source].ring   <= ring_e'(send_queue[source][0].ring);
          source_record[source].record <= send_queue[source][0].record;
        end else begin
          source_record[source].valid <= 1'b0;
          if (gap_left[source] > 0) gap_left[source]--;
        end
      end
    end
  end

  // Word 0 carries junk in the SEQ field, which the host must overwrite
  function automatic record_t make_record(input int source, input int type_code, input int id);
    record_t record;
    record[31:0]  = {8'hA5, 8'(id), 3'd0, 5'(source), 8'(type_code)};
    record[63:32] = {8'(source), 24'(id)};
    for (int word = 2; word < RECORD_WORDS; word++) begin
      record[word*32+:32] = $urandom();
    end
    return record;
  endfunction

  task automatic send(input int source, input int ring, input int type_code = 1);
    send_queue[source].push_back('{ring, make_record(source, type_code, serial)});
    serial++;
  endtask

  // Idle means every record handed over and every burst answered
  task automatic wait_idle(input int quiet = 40);
    int calm;
    calm = 0;
    while (calm < quiet) begin
      @(posedge clk);
      if (send_queue[0].size() + send_queue[1].size() + send_queue[2].size()
          + send_queue[3].size() == 0 && !awvalid && !wvalid && responses.size() == 0
          && aw_total == b_total) begin
        calm++;
      end else begin
        calm = 0;
      end
    end
  endtask

  function automatic record_t memory_record(input logic [31:0] address);
    record_t record;
    for (int word = 0; word < RECORD_WORDS; word++) begin
      record[word*32+:32] = memory.exists(address + 32'(4 * word)) ? memory[address+32'(4*word)] :
          32'hDEAD_BEEF;
    end
    return record;
  endfunction

  function automatic record_t stamp(input record_t record, input int seq);
    record[31:24] = 8'(seq);
    return record;
  endfunction

  task automatic expect_record(input string what, input logic [31:0] address,
                               input record_t expected);
    record_t actual;
    actual = memory_record(address);
    for (int word = 0; word < RECORD_WORDS; word++) begin
      expect_eq($sformatf("%s word %0d at 0x%08h", what, word, address), actual[word*32+:32],
                expected[word*32+:32]);
    end
  endtask

  // The first records taken, in order from the ring base
  task automatic expect_ring_records(input logic [31:0] base, input int count);
    for (int index = 0; index < count; index++) begin
      expect_record($sformatf("record %0d", index), base + 32'(32 * index), stamp(
                    accepted[index].record, index));
    end
  endtask

  // Ring setup from a disabled state. RPTR goes to 0 first, because a SIZE
  // at or below the old RPTR is refused, and a ring that was never sized
  // refuses every RPTR.
  task automatic ring_setup(input int ring, input logic [31:0] base, input int size,
                            input int rptr = 0);
    logic [31:0] old_size;
    reg_write(ring_reg(ring, RING_CTRL), 0);
    reg_write(ring_reg(ring, RING_BASE), base);
    reg_read(ring_reg(ring, RING_SIZE), old_size);
    if (old_size != 0) reg_write(ring_reg(ring, RING_RPTR), 0);
    reg_write(ring_reg(ring, RING_SIZE), size);
    reg_write(ring_reg(ring, RING_RPTR), rptr);
    reg_write(ring_reg(ring, RING_STATUS), 32'h1E);
    reg_write(ring_reg(ring, RING_CTRL), 1);
  endtask

  task automatic reset_dut();
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    accepted.delete();
    memory.delete();
    error_bursts.delete();
    burst_count = 0;
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    logic [31:0] data;
    test_name = "reset values";
    pwr_host_status.time_unknown <= 1'b1;
    @(posedge clk);

    // No unit strobe may pulse in or just after reset, before any write
    expect_eq("pushes after reset", push_count, 0);
    expect_eq("aborts after reset", abort_count, 0);
    expect_eq("flushes after reset", flush_count, 0);
    expect_eq("capture aborts after reset", capture_abort_count, 0);
    expect_eq("captures after reset", capture_count, 0);
    expect_eq("commits after reset", commit_count, 0);
    foreach (reset_table[index]) begin
      reg_check(reset_table[index].offset, reset_table[index].value);
    end
    // The byte lanes of the address are ignored
    reg_check(ID | 12'h003, 32'h4D4E4D01);
    reg_read(12'h018, data, 1'b1);
    expect_eq("unmapped read data", data, 0);
  endtask

  // Field refusals of the plain read-write registers
  function automatic bit write_refused(input logic [11:0] offset, input logic [31:0] value);
    unique case (offset)
      PWR_CTRL:  return int'(value[15:12]) + int'(value[18:16]) > 20;
      PLOCK_THR: return value[23:16] > value[7:0];
      CLOCK_THR: return value[27:16] > value[11:0];
      default:   return 1'b0;
    endcase
  endfunction

  task automatic test_read_write();
    logic [31:0] value;
    logic [31:0] stored;
    bit          refused;
    test_name = "read and write";
    foreach (rw_masks[index]) begin
      for (int pass = 0; pass < 3; pass++) begin
        value   = pass < 2 ? $urandom() : '1;
        refused = write_refused(rw_masks[index].offset, value);
        reg_read(rw_masks[index].offset, stored);
        reg_write(rw_masks[index].offset, value, refused);
        reg_check(rw_masks[index].offset, refused ? stored : value & rw_masks[index].value);
      end
    end
    reg_write(MEAS_CTRL, 32'h1234_0000);
    reg_check(MEAS_CTRL, 32'h1234_0000);
    reg_write(PPS_CTRL, 32'hABCD_EF41);
    reg_check(PPS_CTRL, 32'hABCD_EF41);
    reg_write(CH_CODE_CHIP, 32'hFFFF_F3FE);
    reg_check(CH_CODE_CHIP, 32'h0000_03FE);
    reg_write(SNAP_CTRL, 32'h6);
    reg_check(SNAP_CTRL, 32'h6);
    for (int ring = 0; ring < 2; ring++) begin
      reg_write(ring_reg(ring, RING_SIZE), 32'hFFFF_0123);
      reg_check(ring_reg(ring, RING_SIZE), 32'h0123);
      reg_write(ring_reg(ring, RING_RPTR), 32'h0122);
      reg_check(ring_reg(ring, RING_RPTR), 32'h0122);
      reg_write(ring_reg(ring, RING_CTRL), 32'hFFFF_FFFF);
      reg_check(ring_reg(ring, RING_CTRL), 32'h1);
      reg_write(ring_reg(ring, RING_CTRL), 0);
    end
  endtask

  task automatic test_status_mapping();
    test_name = "status mapping";
    fe_host_status.gap_count <= 32'h1357_9BDF;
    fe_host_status.start_time <= 48'hBEEF_0000_0001;
    fe_host_status.running <= 1'b1;
    pwr_host_status.snap_ack <= 1'b1;
    pwr_host_status.cal_valid <= 1'b1;
    pwr_host_status.wake_req <= 1'b1;
    acq_host_status <= '{
        queue_level: 4'd5,
        busy: 1'b1,
        capturing: 1'b0,
        snapshot_valid: 1'b1,
        snapshot_id: 8'h9C,
        snapshot_time: 48'h1234_0000_0000
    };
    @(posedge clk);
    reg_check(FE_GAPS, 32'h1357_9BDF);
    reg_check(FE_START_HI, 32'h0000_BEEF);
    reg_check(PWR_STATUS, 32'h0000_0310);
    reg_check(ACQ_STATUS, 32'h0000_9C55);
    reg_check(SNAP_T0_HI, 32'h9C00_1234);
    reg_check(STATUS, 32'h0000_0007);
    fe_host_status  <= '0;
    pwr_host_status <= '0;
    acq_host_status <= '0;
    @(posedge clk);
  endtask

  // Loop page: status fields, the clear strobe, the loss cause and the
  // configuration fields as the loop units see them
  task automatic test_loop_page();
    logic [31:0] data;
    test_name = "loop page";
    post_host_status <= '{
        synced: 24'h80_0001,
        lost: 24'h00_0300,
        reacq_pending: 24'h40_0000,
        reacq_pushed: 32'd7,
        reacq_refused: 32'd9,
        reacq_cancelled: 32'd2,
        record_drops: 32'hFFFF_FFFF,
        loss_event: 1'b0
    };
    @(posedge clk);
    reg_check(12'h460, 32'h0080_0001);
    reg_check(12'h464, 32'h0000_0300);
    reg_check(12'h468, 32'h0040_0000);
    reg_check(12'h46C, 32'd7);
    reg_check(12'h470, 32'd9);
    reg_check(12'h474, 32'd2);
    reg_check(12'h478, 32'hFFFF_FFFF);
    for (logic [11:0] offset = 12'h460; offset <= 12'h478; offset += 12'h4) begin
      reg_write(offset, 0, 1'b1);
    end

    // POST_CLEAR pulses count_clear for one cycle
    fork
      reg_write(12'h47C, 32'h1);
      begin
        int pulses = 0;
        repeat (8) begin
          @(posedge clk);
          pulses += int'(host_post_cfg.count_clear);
        end
        expect_eq("POST_CLEAR strobes", 32'(pulses), 1);
      end
    join
    reg_check(12'h47C, 0);

    // A loss of lock sets IRQ bit 7 at once
    reg_write(IRQ_ENABLE, 32'h80);
    post_host_status.loss_event <= 1'b1;
    @(posedge clk);
    post_host_status.loss_event <= 1'b0;
    @(posedge clk);
    reg_read(IRQ_STATUS, data);
    expect_eq("loss of lock cause", data, 32'h80);
    expect_eq("loss of lock irq", 32'(irq), 1);
    reg_write(IRQ_STATUS, 32'h80);
    reg_check(IRQ_STATUS, 0);
    reg_write(IRQ_ENABLE, 0);
    post_host_status <= '0;

    // Fields reach the configuration structures
    reg_write(12'h440, 32'h0001_0A05);
    expect_eq("BSYNC_CFG.COUNT", 32'(host_post_cfg.bsync_count), 5);
    expect_eq("BSYNC_CFG.MARGIN", 32'(host_post_cfg.bsync_margin), 10);
    expect_eq("BSYNC_CFG.PLOCK_REQ", 32'(host_post_cfg.bsync_plock_req), 1);
    reg_write(12'h444, 32'h0032_1C00);
    expect_eq("LOSS_CFG.CN0_MIN", 32'(host_post_cfg.loss_cn0_min), 32'h1C00);
    expect_eq("LOSS_CFG.COUNT", 32'(host_post_cfg.loss_count), 50);
    reg_write(12'h450, 32'h0002_0400);
    expect_eq("REACQ_SEGMENT.LENGTH", 32'(host_post_cfg.reacq_segment_length), 32'h400);
    expect_eq("REACQ_SEGMENT.COUNT", 32'(host_post_cfg.reacq_segment_count), 2);
    reg_write(12'h454, 32'h0003_0500);
    expect_eq("REACQ_CONTROL.ENERGY_SHIFT", 32'(host_post_cfg.reacq_energy_shift), 5);
    expect_eq("REACQ_CONTROL.CHECKPOINT", 32'(host_post_cfg.reacq_checkpoint), 3);
    reg_write(12'h400, 32'h0008_0706);
    expect_eq("LOOP_CTRL.FLL_EN", 32'(host_loop_cfg.fll_enable), 0);
    expect_eq("LOOP_CTRL.DLL_ORDER2", 32'(host_loop_cfg.dll_order2), 1);
    expect_eq("LOOP_CTRL.BIT_UPDATE", 32'(host_loop_cfg.bit_update), 1);
    expect_eq("LOOP_CTRL.LOCK_SHIFT", 32'(host_loop_cfg.lock_shift), 7);
    expect_eq("LOOP_CTRL.CN0_LOG", 32'(host_loop_cfg.cn0_log), 8);
    reg_write(12'h400, 32'h0009_0501, 1'b1);
    reg_check(12'h400, 32'h0008_0706);
    reg_write(12'h404, 32'hFFE1_2345);
    expect_eq("PLL_K1.S", 32'(host_loop_cfg.pll_k1.shift), 1);
    expect_eq("PLL_K1.M", 32'(host_loop_cfg.pll_k1.mantissa), 32'h2345);
    reg_write(12'h42C, 32'h0013_0101);
    expect_eq("PLL_BIT_K1.S", 32'(host_loop_cfg.pll_bit_k1.shift), 32'h13);
    expect_eq("PLL_BIT_K1.M", 32'(host_loop_cfg.pll_bit_k1.mantissa), 32'h0101);
    expect_eq("PLL_K1.M beside PLL_BIT_K1", 32'(host_loop_cfg.pll_k1.mantissa), 32'h2345);
    reg_write(12'h414, 32'h0002_1234);
    reg_write(12'h43C, 32'h0004_BEEF);
    expect_eq("FLL_BIT_K2.S", 32'(host_loop_cfg.fll_bit_k2.shift), 4);
    expect_eq("FLL_BIT_K2.M", 32'(host_loop_cfg.fll_bit_k2.mantissa), 32'hBEEF);
    expect_eq("FLL_K2.M beside FLL_BIT_K2", 32'(host_loop_cfg.fll_k2.mantissa), 32'h1234);
    reg_write(12'h428, 32'h0123_0456);
    expect_eq("CLOCK_THR.ON", 32'(host_loop_cfg.code_lock_on), 32'h456);
    expect_eq("CLOCK_THR.OFF", 32'(host_loop_cfg.code_lock_off), 32'h123);
  endtask

  task automatic test_refusals();
    logic [31:0] data;
    test_name = "refusals";
    // Read-only registers
    reg_write(ID, 0, 1'b1);
    reg_write(RXTIME_LO, 0, 1'b1);
    reg_write(ring_reg(MEAS, RING_WPTR), 0, 1'b1);
    reg_write(ring_reg(BITS, RING_DROPS), 0, 1'b1);
    // Unmapped offsets
    foreach (unmapped[index]) begin
      reg_write(unmapped[index], 32'h1, 1'b1);
      reg_read(unmapped[index], data, 1'b1);
      expect_eq("unmapped read data", data, 0);
    end
    // Field checks
    reg_write(MEAS_CTRL, 32'h0000_0001, 1'b1);
    reg_write(MEAS_CTRL, 32'h0005_0001);
    reg_write(MEAS_CTRL, 32'h0006_0001, 1'b1);
    reg_check(MEAS_CTRL, 32'h0005_0001);
    reg_write(MEAS_CTRL, 32'h0006_0000);
    reg_check(MEAS_CTRL, 32'h0006_0000);
    reg_write(PPS_CTRL, 32'h0000_0051, 1'b1);
    reg_check(PPS_CTRL, 32'hABCD_EF41);
    reg_write(CH_CODE_CHIP, 32'h3FF, 1'b1);
    reg_check(CH_CODE_CHIP, 32'h3FE);

    // Lock thresholds with OFF equal to ON and one above
    reg_write(PLOCK_THR, 32'h0040_0040);
    reg_check(PLOCK_THR, 32'h0040_0040);
    reg_write(PLOCK_THR, 32'h0041_0040, 1'b1);
    reg_write(PLOCK_THR, 32'hFF01_FF00, 1'b1);
    reg_check(PLOCK_THR, 32'h0040_0040);
    expect_eq("PLOCK_THR.ON after refusal", 32'(host_loop_cfg.phase_lock_on), 32'h40);
    expect_eq("PLOCK_THR.OFF after refusal", 32'(host_loop_cfg.phase_lock_off), 32'h40);
    reg_write(CLOCK_THR, 32'h0FFF_0FFF);
    reg_write(CLOCK_THR, 32'h0234_0234);
    reg_check(CLOCK_THR, 32'h0234_0234);
    reg_write(CLOCK_THR, 32'h0235_0234, 1'b1);
    reg_write(CLOCK_THR, 32'hF001_F000, 1'b1);
    reg_check(CLOCK_THR, 32'h0234_0234);
    expect_eq("CLOCK_THR.ON after refusal", 32'(host_loop_cfg.code_lock_on), 32'h234);
    expect_eq("CLOCK_THR.OFF after refusal", 32'(host_loop_cfg.code_lock_off), 32'h234);
    reg_write(PLOCK_THR, 32'h004D_0080);
    reg_write(CLOCK_THR, 32'h019A_0300);

    // Calibration windows of 2^20 and 2^21 ticks, with and without CAL_EN
    reg_write(PWR_CTRL, 32'h0005_F101);
    reg_check(PWR_CTRL, 32'h0005_F101);
    reg_write(PWR_CTRL, 32'h0007_E101, 1'b1);
    reg_write(PWR_CTRL, 32'h0006_F000, 1'b1);
    reg_check(PWR_CTRL, 32'h0005_F101);
    expect_eq("CAL_K after refusal", 32'(host_pwr_cfg.cal_k), 15);
    expect_eq("CAL_AVG after refusal", 32'(host_pwr_cfg.cal_avg_log2), 5);
    reg_write(PWR_CTRL, 32'h0007_D001);
    reg_check(PWR_CTRL, 32'h0007_D001);
    reg_write(PWR_CTRL, 32'h0000_B001);

    // RPTR is 0x122 from the read and write test
    for (int ring = 0; ring < 2; ring++) begin
      reg_write(ring_reg(ring, RING_SIZE), 1, 1'b1);
      reg_write(ring_reg(ring, RING_SIZE), 32'h122, 1'b1);
      reg_write(ring_reg(ring, RING_SIZE), 32'hFFFF_0121, 1'b1);
      reg_check(ring_reg(ring, RING_SIZE), 32'h123);
      reg_write(ring_reg(ring, RING_RPTR), 7);
      reg_write(ring_reg(ring, RING_SIZE), 7, 1'b1);
      reg_write(ring_reg(ring, RING_SIZE), 8);
      reg_write(ring_reg(ring, RING_RPTR), 8, 1'b1);
      reg_write(ring_reg(ring, RING_RPTR), 7);
      reg_write(ring_reg(ring, RING_CTRL), 1);
      reg_write(ring_reg(ring, RING_BASE), 32'h100, 1'b1);
      reg_write(ring_reg(ring, RING_SIZE), 16, 1'b1);
      reg_check(ring_reg(ring, RING_SIZE), 8);
      reg_write(ring_reg(ring, RING_CTRL), 0);
    end
  endtask

  // Strobes are registered, so their effect is seen two edges after the access
  task automatic settle();
    repeat (2) @(posedge clk);
  endtask

  task automatic test_strobes();
    int pushes;
    int aborts;
    int flushes;
    int captures;
    int capture_aborts;
    int restarts;
    int clears;
    test_name = "strobes";
    pushes = push_count;
    aborts = abort_count;
    flushes = flush_count;
    captures = capture_count;
    restarts = agc_restart_count;
    clears = count_clear_count;
    reg_write(JOB_PRN, 32'h0042_0155);
    reg_write(JOB_DOPPLER, 32'hFFFF_F000);
    reg_write(JOB_PUSH, 0);
    settle();
    expect_eq("job pushes", push_count - pushes, 1);
    expect_eq("job G2_INIT", 32'(last_job.g2_init), 32'h155);
    expect_eq("job tag", 32'(last_job.tag), 32'h42);
    expect_eq("job Doppler", last_job.doppler_centre, 32'hFFFF_F000);
    acq_host_full <= 1'b1;
    reg_write(JOB_PUSH, 0, 1'b1);
    acq_host_full <= 1'b0;
    settle();
    expect_eq("job pushes after a full queue", push_count - pushes, 1);

    capture_aborts = capture_abort_count;
    reg_write(ACQ_ABORT, 32'h1);
    reg_write(ACQ_ABORT, 32'h3);
    reg_write(ACQ_ABORT, 32'h0);
    reg_write(ACQ_ABORT, 32'h4);
    reg_write(ACQ_ABORT, 32'h7);
    reg_check(ACQ_ABORT, 0);
    settle();
    expect_eq("aborts", abort_count - aborts, 3);
    expect_eq("flushes", flush_count - flushes, 2);
    expect_eq("capture aborts", capture_abort_count - capture_aborts, 2);

    acq_host_capture_refuse <= 1'b1;
    reg_write(SNAP_CTRL, 32'h5, 1'b1);
    reg_write(SNAP_CTRL, 32'h4);
    acq_host_capture_refuse <= 1'b0;
    reg_write(SNAP_CTRL, 32'h1);
    settle();
    expect_eq("captures", capture_count - captures, 1);
    expect_eq("capture now", 32'(host_snap_cfg.capture_now), 1);

    reg_write(AGC_WINDOW, 32'd1000);
    reg_write(COUNT_CLEAR, 32'd0);
    settle();
    expect_eq("AGC restarts", agc_restart_count - restarts, 1);
    expect_eq("count clears", count_clear_count - clears, 1);
    expect_eq("AGC window", 32'(host_fe_cfg.agc_window), 32'd1000);
  endtask

  // The engines raise pending two edges after the access and drop it later
  task automatic wait_commit();
    repeat (3) @(posedge clk);
    while (trk_host_status.pending) @(posedge clk);
  endtask

  task automatic test_commits();
    test_name = "commits";
    commit_count = 0;
    reg_write(CH_PRN, 32'h2AB);
    reg_write(CH_CARR_FREQ, 32'h1234_5678);
    reg_write(CH_MODE, 32'h2);
    reg_write(CH_COMMIT, 32'h0000_0105, 1'b1);
    reg_write(CH_COMMIT, 32'h0000_0018, 1'b1);
    reg_write(CH_COMMIT, 32'h0000_0305, 1'b1);
    reg_write(CH_COMMIT, 32'h0000_0005);
    settle();
    expect_eq("commit strobes", commit_count, 1);
    expect_eq("commit channel", 32'(last_commit.channel), 5);
    expect_eq("commit kind", 32'(last_commit.kind), 32'(COMMIT_FULL));
    expect_eq("commit G2_INIT", 32'(last_commit.shadow.g2_init), 32'h2AB);
    expect_eq("commit frequency", last_commit.shadow.carr_freq, 32'h1234_5678);
    expect_eq("commit SBAS", 32'(last_commit.shadow.sbas), 1);
    reg_check(CH_STATUS, 32'h0000_0501);
    reg_check(STATUS, 32'h0000_0010);

    // Pending refuses shadow writes and a second commit
    reg_write(CH_PRN, 32'h111, 1'b1);
    reg_write(CH_COMMIT, 32'h0000_0006, 1'b1);
    reg_check(CH_PRN, 32'h2AB);
    wait_commit();
    reg_check(CH_STATUS, 32'h0000_0500);
    reg_check(CH_ENABLED, 32'h0000_0020);
    reg_write(CH_COMMIT, 32'h0000_0105);
    wait_commit();
    reg_write(CH_COMMIT, 32'h0000_0205);
    wait_commit();
    reg_check(CH_ENABLED, 0);
    reg_write(CH_COMMIT, 32'h0000_0105, 1'b1);
    settle();
    expect_eq("commit strobes", commit_count, 3);
    expect_eq("last commit kind", 32'(last_commit.kind), 32'(COMMIT_DISABLE));
  endtask

  task automatic test_time_registers();
    logic [31:0] data;
    test_name = "time registers";
    tbase_rxtime <= 48'h0001_FFFF_FFFE;
    @(posedge clk);
    reg_read(RXTIME_LO, data);
    expect_eq("RXTIME_LO", data, 32'hFFFF_FFFE);
    tbase_rxtime <= 48'h0002_0000_0005;
    reg_check(RXTIME_HI, 32'h0001);
    reg_read(RXTIME_LO, data);
    reg_check(RXTIME_HI, 32'h0002);

    tbase_host_status.timemark_time  <= 48'h0003_1234_5678;
    tbase_host_status.timemark_phase <= 3'd3;
    @(posedge clk);
    tbase_host_status.timemark_event <= 1'b1;
    @(posedge clk);
    tbase_host_status.timemark_event <= 1'b0;
    reg_check(TMARK_LO, 32'h1234_5678);
    reg_check(TMARK_HI, 32'h8003_0003);
    reg_check(TMARK_HI, 32'h0003_0003);
    reg_read(IRQ_STATUS, data);
    expect_eq("timemark cause", data & 32'h200, 32'h200);
    reg_write(IRQ_STATUS, 32'h200);
    reg_check(IRQ_STATUS, 0);
  endtask

  // Returns at the edge that ends the access cycle
  task automatic end_of_access_cycle();
    do begin
      @(negedge clk);
      #1;
    end while (!(psel && penable));
    @(posedge clk);
  endtask

  // A read takes its value and a write its refusal in the access cycle, so
  // inputs that change at the edge that ends it are not seen
  task automatic test_access_cycle();
    logic [31:0] data;
    int          pushes;
    test_name = "access cycle";
    fe_host_status.gap_count <= 32'h1111_0001;
    fork
      reg_read(FE_GAPS, data);
      begin
        end_of_access_cycle();
        fe_host_status.gap_count <= 32'h2222_0002;
      end
    join
    expect_eq("FE_GAPS of the access cycle", data, 32'h1111_0001);
    reg_check(FE_GAPS, 32'h2222_0002);
    fe_host_status.gap_count <= '0;

    pushes = push_count;
    fork
      reg_write(JOB_PUSH, 0);
      begin
        end_of_access_cycle();
        acq_host_full <= 1'b1;
      end
    join
    fork
      reg_write(JOB_PUSH, 0, 1'b1);
      begin
        end_of_access_cycle();
        acq_host_full <= 1'b0;
      end
    join
    settle();
    expect_eq("pushes decided in the access cycle", 32'(push_count - pushes), 1);
  endtask

  // Records written in handshake order, one ring, no drops
  task automatic test_ring_basic();
    logic [31:0] base;
    int          first;
    int          seq   [2];
    test_name = "ring basic";
    base = 32'h8000_0000;
    ring_setup(MEAS, base, 64);
    ring_setup(BITS, base + 32'h4000, 32);
    aw_ready_percent = 60;
    w_ready_percent = 70;
    b_delay_max = 6;
    source_gap_max = 10;
    first = accepted.size();
    for (int index = 0; index < 40; index++) begin
      send($urandom_range(SOURCES - 1), $urandom_range(1));
    end
    wait_idle();
    seq = '{0, 0};
    begin
      for (int index = first; index < accepted.size(); index++) begin
        int          ring;
        logic [31:0] ring_base;
        ring = accepted[index].ring;
        ring_base = ring == MEAS ? base : base + 32'h4000;
        expect_record($sformatf("record %0d", index), ring_base + 32'(32 * seq[ring]), stamp(
                      accepted[index].record, seq[ring]));
        seq[ring]++;
      end
      reg_check(ring_reg(MEAS, RING_WPTR), seq[MEAS]);
      reg_check(ring_reg(BITS, RING_WPTR), seq[BITS]);
      reg_check(ring_reg(MEAS, RING_DROPS), 0);
      reg_check(ring_reg(BITS, RING_DROPS), 0);
      reg_check(STATUS, 32'h0000_0060);
    end

    // A BASE write needs EN = 0 and restarts WPTR
    reg_write(ring_reg(MEAS, RING_CTRL), 0);
    reg_check(STATUS, 32'h0000_0040);
    reg_write(ring_reg(MEAS, RING_BASE), base + 32'h0001_0000);
    reg_check(ring_reg(MEAS, RING_WPTR), 0);
    reg_check(ring_reg(MEAS, RING_BASE), base + 32'h0001_0000);
    reg_write(ring_reg(MEAS, RING_CTRL), 1);
    first = accepted.size();
    send(3, MEAS);
    wait_idle();
    expect_record("record after BASE write", base + 32'h0001_0000, stamp(
                  accepted[first].record, seq[MEAS]));
    seq[MEAS]++;

    // A refused SIZE keeps SIZE and WPTR. With SIZE = RPTR + 1 the ring
    // fills when the next burst would reach RPTR.
    reg_write(ring_reg(MEAS, RING_CTRL), 0);
    reg_write(ring_reg(MEAS, RING_RPTR), 5);
    reg_write(ring_reg(MEAS, RING_SIZE), 5, 1'b1);
    reg_write(ring_reg(MEAS, RING_SIZE), 3, 1'b1);
    reg_check(ring_reg(MEAS, RING_SIZE), 64);
    reg_check(ring_reg(MEAS, RING_WPTR), 1);
    reg_write(ring_reg(MEAS, RING_SIZE), 6);
    reg_check(ring_reg(MEAS, RING_WPTR), 0);
    reg_write(ring_reg(MEAS, RING_CTRL), 1);
    first = accepted.size();
    for (int index = 0; index < 6; index++) begin
      send(index % SOURCES, MEAS);
    end
    wait_idle();
    reg_check(ring_reg(MEAS, RING_WPTR), 4);
    reg_check(ring_reg(MEAS, RING_DROPS), 2);
    reg_check(ring_reg(MEAS, RING_STATUS), 32'h5);
    for (int index = 0; index < 4; index++) begin
      expect_record($sformatf("record %0d of the resized ring", index),
                    base + 32'h0001_0000 + 32'(32 * index), stamp(
                    accepted[first+index].record, seq[MEAS] + index));
    end
  endtask

  // Software consumes batches of at most SIZE - 1 records, so the ring wraps
  // several times without ever being full
  task automatic test_ring_wrap();
    logic [31:0] base;
    logic [31:0] wptr;
    int          rptr;
    int          seq;
    int          total;
    test_name = "ring wrap";
    reset_dut();
    base = 32'h0010_0FE0;
    ring_setup(BITS, base, 5);
    aw_ready_percent = 50;
    w_ready_percent = 50;
    b_delay_max = 10;
    source_gap_max = 4;
    rptr = 0;
    seq = 0;
    total = 0;
    for (int round = 0; round < 7; round++) begin
      for (int index = 0; index <= round % 4; index++) begin
        send($urandom_range(SOURCES - 1), BITS);
        total++;
      end
      wait_idle();
      reg_read(ring_reg(BITS, RING_WPTR), wptr);
      expect_eq("WPTR", wptr, 32'(total % 5));
      while (rptr != int'(wptr)) begin
        expect_record($sformatf("record %0d", seq), base + 32'(32 * rptr), stamp(
                      accepted[seq].record, seq));
        seq++;
        rptr = (rptr + 1) % 5;
      end
      reg_write(ring_reg(BITS, RING_RPTR), rptr);
    end
    reg_check(ring_reg(BITS, RING_DROPS), 0);
    expect_eq("records", seq, total);
    expect_eq("bursts", aw_total, total);
  endtask

  task automatic test_full_drop();
    logic [31:0] base;
    test_name = "full drop";
    reset_dut();
    base = 32'h2000_0000;
    ring_setup(MEAS, base, 4);
    aw_ready_percent = 100;
    w_ready_percent = 100;
    b_delay_max = 0;
    source_gap_max = 0;
    reg_write(IRQ_ENABLE, 32'h10);
    for (int index = 0; index < 5; index++) begin
      send(1, MEAS);
      wait_idle();
    end
    reg_check(ring_reg(MEAS, RING_WPTR), 3);
    reg_check(ring_reg(MEAS, RING_DROPS), 2);
    reg_check(ring_reg(MEAS, RING_STATUS), 32'h5);
    reg_check(IRQ_STATUS, 32'h11);
    expect_eq("irq on drop", 32'(irq), 1);
    expect_ring_records(base, 3);
    reg_write(ring_reg(MEAS, RING_STATUS), 32'h4);
    reg_check(ring_reg(MEAS, RING_STATUS), 32'h1);
    reg_write(IRQ_STATUS, 32'h10);
    // Dropped records took SEQ 3 and 4 in the FIFO
    reg_write(ring_reg(MEAS, RING_RPTR), 2);
    send(2, MEAS);
    wait_idle();
    reg_check(ring_reg(MEAS, RING_WPTR), 0);
    expect_record("record after drops", base + 32'd96, stamp(accepted[5].record, 5));
    @(posedge clk);
    expect_eq("irq after clear", 32'(irq), 0);
  endtask

  task automatic test_error_stop();
    logic [31:0] base;
    int          seq_base;
    test_name = "error stop";
    reset_dut();
    base = 32'h3000_0100;
    ring_setup(BITS, base, 8);
    aw_ready_percent = 100;
    w_ready_percent = 100;
    b_delay_max = 0;
    reg_write(IRQ_ENABLE, 32'h08);
    error_bursts.push_back(2);
    for (int index = 0; index < 4; index++) begin
      send(0, BITS);
      wait_idle();
    end
    // The failed record is lost and the next one finds the ring stopped
    reg_check(ring_reg(BITS, RING_WPTR), 2);
    reg_check(ring_reg(BITS, RING_STATUS), 32'h0A);
    reg_check(ring_reg(BITS, RING_DROPS), 2);
    reg_check(ring_reg(BITS, RING_CTRL), 1);
    reg_check(IRQ_STATUS, 32'h2A);
    expect_eq("irq on error", 32'(irq), 1);
    expect_eq("bursts", burst_count, 3);

    // Resume writes over the failed slot
    reg_write(ring_reg(BITS, RING_CTRL), 1);
    reg_check(ring_reg(BITS, RING_STATUS), 32'h0B);
    send(3, BITS);
    wait_idle();
    reg_check(ring_reg(BITS, RING_WPTR), 3);
    expect_record("record after resume", base + 32'd64, stamp(accepted[4].record, 3));

    // Each sticky flag clears on its own bit
    reg_write(ring_reg(BITS, RING_STATUS), 32'h3);
    reg_check(ring_reg(BITS, RING_STATUS), 32'h09);
    reg_write(ring_reg(BITS, RING_STATUS), 32'h8);
    reg_check(ring_reg(BITS, RING_STATUS), 32'h01);
    reg_write(IRQ_STATUS, 32'h08);
    reg_check(IRQ_STATUS, 32'h22);

    // An error with later bursts in flight discards their responses
    test_name = "error with bursts in flight";
    reg_write(ring_reg(BITS, RING_STATUS), 32'h1E);
    b_delay_max = 0;
    stall_w = 1'b1;
    error_bursts.push_back(burst_count);
    seq_base = accepted.size();
    for (int index = 0; index < 4; index++) begin
      send(index, BITS);
    end
    repeat (80) @(posedge clk);
    stall_w = 1'b0;
    wait_idle();
    // All four bursts were issued behind the stalled W channel, so the
    // failed one and the three discarded ones are lost
    reg_check(ring_reg(BITS, RING_WPTR), 3);
    reg_check(ring_reg(BITS, RING_STATUS), 32'h02);
    reg_check(ring_reg(BITS, RING_DROPS), 6);
    reg_write(ring_reg(BITS, RING_CTRL), 1);
    send(1, BITS);
    wait_idle();
    reg_check(ring_reg(BITS, RING_WPTR), 4);
    expect_record("record after second resume", base + 32'd96, stamp(accepted[seq_base+4].record, 8
                  ));
  endtask

  // Responses held until the access cycle of a BASE write all arrive after
  // it, the first in the cycle after it, so all three are lost
  task automatic test_rebase_response();
    logic [31:0] base;
    test_name = "responses after a BASE write";
    reset_dut();
    base = 32'h5000_0000;
    ring_setup(MEAS, base, 8);
    aw_ready_percent = 100;
    w_ready_percent = 100;
    b_delay_max = 0;
    reg_write(IRQ_COAL, 32'h1);
    hold_b = 1'b1;
    for (int index = 0; index < 3; index++) begin
      send(index, MEAS);
    end
    repeat (200) @(posedge clk);
    expect_eq("bursts held", 32'(responses.size()), 3);
    reg_write(ring_reg(MEAS, RING_CTRL), 0);
    reg_write(IRQ_STATUS, 32'h7FF);

    fork
      reg_write(ring_reg(MEAS, RING_BASE), base + 32'h1000);
      begin
        do begin
          @(negedge clk);
          #1;
        end while (!(psel && penable));
        hold_b = 1'b0;
      end
    join
    wait_idle();
    reg_check(ring_reg(MEAS, RING_WPTR), 0);
    reg_check(ring_reg(MEAS, RING_DROPS), 3);
    reg_check(ring_reg(MEAS, RING_STATUS), 32'h00);
    reg_check(IRQ_STATUS, 32'h10);
  endtask

  // The AXI side is stalled, so the FIFO keeps every record it accepts
  task automatic test_fifo_drop(input int ring, input logic [31:0] base);
    int extra;
    int slots;
    test_name = ring == MEAS ? "FIFO drop, measurement ring" : "FIFO drop, bit ring";
    reset_dut();
    slots = FIFO_RECORDS[ring];
    extra = 4;
    ring_setup(ring, base, 256);
    aw_ready_percent = 100;
    w_ready_percent = 100;
    b_delay_max = 0;
    source_gap_max = 0;
    stall_aw = 1'b1;
    stall_w = 1'b1;
    for (int index = 0; index < slots + extra; index++) begin
      send(index % SOURCES, ring);
    end
    repeat (10 * (slots + extra) + 100) @(posedge clk);
    expect_eq("records handed over while stalled", accepted.size(), slots + extra);
    reg_check(ring_reg(ring, RING_DROPS), extra);
    reg_check(ring_reg(ring, RING_STATUS), 32'h11);
    stall_aw = 1'b0;
    stall_w  = 1'b0;
    wait_idle();
    reg_check(ring_reg(ring, RING_WPTR), slots);
    expect_ring_records(base, slots);
  endtask

  task automatic test_stop_drop();
    test_name = "stop drop";
    reset_dut();
    send(0, MEAS);
    send(1, BITS);
    wait_idle();
    reg_check(ring_reg(MEAS, RING_DROPS), 1);
    reg_check(ring_reg(BITS, RING_DROPS), 1);
    reg_check(ring_reg(MEAS, RING_STATUS), 32'h08);
    reg_check(IRQ_STATUS, 32'h30);
    expect_eq("bursts", aw_total, 0);
  endtask

  // Every source kept busy: grants rotate and no source waits past 48 cycles
  task automatic test_round_robin();
    test_name = "round robin";
    reset_dut();
    ring_setup(MEAS, 32'h5000_0000, 200);
    ring_setup(BITS, 32'h6000_0000, 100);
    aw_ready_percent = 80;
    w_ready_percent = 70;
    b_delay_max = 20;
    source_gap_max = 0;
    for (int index = 0; index < 12; index++) begin
      for (int source = 0; source < SOURCES; source++) begin
        send(source, (index + source) % 2);
      end
    end
    wait_idle();
    expect_eq("records", accepted.size(), 12 * SOURCES);
    for (int index = SOURCES; index < accepted.size(); index++) begin
      expect_eq($sformatf("grant %0d repeats grant %0d", index, index - SOURCES),
                32'(accepted[index].source), 32'(accepted[index-SOURCES].source));
      for (int other = 1; other < SOURCES; other++) begin
        if (accepted[index].source == accepted[index-other].source) begin
          failures++;
          $display("[%0d] ERROR %s: source %0d granted twice within %0d grants", cycle, test_name,
                   accepted[index].source, SOURCES);
        end
      end
    end
    reg_check(ring_reg(MEAS, RING_DROPS), 0);
    reg_check(ring_reg(BITS, RING_DROPS), 0);
  endtask

  // With both rings backed up, bursts alternate between them
  task automatic test_ring_alternation();
    int ring_of_burst[$];
    test_name = "ring alternation";
    reset_dut();
    ring_setup(MEAS, 32'hA000_0000, 64);
    ring_setup(BITS, 32'hB000_0000, 64);
    aw_ready_percent = 100;
    w_ready_percent = 100;
    b_delay_max = 0;
    source_gap_max = 0;
    stall_aw = 1'b1;
    stall_w = 1'b1;
    aw_log.delete();
    for (int index = 0; index < 6; index++) begin
      send(index % SOURCES, MEAS);
      send((index + 1) % SOURCES, BITS);
    end
    repeat (200) @(posedge clk);
    stall_aw = 1'b0;
    stall_w  = 1'b0;
    wait_idle();
    expect_eq("bursts", aw_log.size(), 12);
    foreach (aw_log[index]) begin
      ring_of_burst.push_back(aw_log[index][28] ? BITS : MEAS);
    end
    for (int index = 1; index < ring_of_burst.size(); index++) begin
      expect_eq($sformatf("ring of burst %0d", index), 32'(ring_of_burst[index]),
                32'(1 - ring_of_burst[index-1]));
    end
  endtask

  task automatic test_coalescing();
    longint response_cycle;
    logic [31:0] data;
    test_name = "coalescing";
    reset_dut();
    ring_setup(MEAS, 32'h7000_0000, 32);
    aw_ready_percent = 100;
    w_ready_percent = 100;
    b_delay_max = 0;
    reg_write(IRQ_ENABLE, 32'h41);
    reg_write(IRQ_COAL, 32'h0000_0003);
    for (int index = 0; index < 2; index++) begin
      send(0, MEAS);
      wait_idle();
    end
    reg_check(IRQ_STATUS, 0);
    expect_eq("irq below count", 32'(irq), 0);
    send(0, MEAS);
    wait_idle();
    reg_check(IRQ_STATUS, 32'h1);
    expect_eq("irq at count", 32'(irq), 1);
    reg_write(IRQ_STATUS, 32'h1);
    send(0, MEAS);
    wait_idle();
    reg_check(IRQ_STATUS, 0);

    // COUNT 0 is taken as 1
    reg_write(IRQ_COAL, 32'h0000_0000);
    send(0, MEAS);
    wait_idle();
    reg_check(IRQ_STATUS, 32'h1);
    reg_write(IRQ_STATUS, 32'h1);

    // Timeout of 2 x 1024 cycles from the first counted record
    reg_write(IRQ_COAL, 32'h0002_0064);
    send(0, MEAS);
    while (!(bvalid && bready)) @(posedge clk);
    response_cycle = cycle;
    while (cycle < response_cycle + 2048 - 40) @(posedge clk);
    reg_read(IRQ_STATUS, data);
    expect_eq("cause before timeout", data, 0);
    while (cycle < response_cycle + 2048 + 8) @(posedge clk);
    reg_read(IRQ_STATUS, data);
    expect_eq("cause after timeout", data, 32'h1);
    reg_write(IRQ_STATUS, 32'h1);

    // ACQ_DONE follows the OKAY of an ACQ record only
    test_name = "ACQ done";
    reg_write(IRQ_COAL, 32'h0000_00FF);
    send(2, MEAS, 5);
    wait_idle();
    reg_check(IRQ_STATUS, 32'h40);
    reg_write(IRQ_STATUS, 32'h40);
    // The failed record is lost, so the drop cause rises with the error
    error_bursts.push_back(burst_count);
    send(2, MEAS, 5);
    wait_idle();
    reg_check(IRQ_STATUS, 32'h14);
  endtask

  // ---------------------------------------------------------------------------
  // Sleep registers and record drain
  // ---------------------------------------------------------------------------
  int sleep_request_count = 0;
  int time_clear_count = 0;

  always @(posedge clk) begin
    if (host_pwr_cfg.sleep_request) sleep_request_count++;
    if (host_pwr_cfg.time_unknown_clear) time_clear_count++;
  end

  task automatic test_sleep_registers();
    logic [31:0] data;
    int          requests;
    int          clears;
    int          pushes;
    int          captures;
    test_name = "sleep registers";

    // Status as the power unit reports it
    pwr_host_status.sleep_state   <= 4'd7;
    pwr_host_status.time_unknown  <= 1'b1;
    pwr_host_status.nominal       <= 1'b1;
    pwr_host_status.sleep_count   <= 32'd12;
    pwr_host_status.sleep_elapsed <= 32'h0001_2345;
    pwr_host_status.sleep_resume  <= 32'hCAFE_0008;
    @(posedge clk);
    reg_check(SLEEP_STATUS, 32'h0000_0307);
    reg_check(SLEEP_COUNT, 32'd12);
    reg_check(SLEEP_ELAPSED, 32'h0001_2345);
    reg_check(SLEEP_RESUME, 32'hCAFE_0008);
    reg_write(SLEEP_COUNT, 0, 1'b1);
    reg_write(SLEEP_ELAPSED, 0, 1'b1);
    reg_write(SLEEP_RESUME, 0, 1'b1);

    // SLEEP_REQ is refused while a sleep is in progress
    requests = sleep_request_count;
    reg_write(SLEEP_REQ, 32'h1, 1'b1);
    settle();
    expect_eq("sleep request while asleep", 32'(sleep_request_count - requests), 0);
    pwr_host_status.sleep_state <= 4'd0;
    @(posedge clk);
    reg_write(SLEEP_REQ, 32'h0);
    settle();
    expect_eq("sleep request strobes", 32'(sleep_request_count - requests), 1);
    reg_check(SLEEP_REQ, 0);

    // TIME_UNKNOWN clears by writing 1, other bits are ignored
    clears = time_clear_count;
    reg_write(SLEEP_STATUS, 32'hFFFF_FEFF);
    settle();
    expect_eq("clear strobes without bit 8", 32'(time_clear_count - clears), 0);
    reg_write(SLEEP_STATUS, 32'h0000_0100);
    settle();
    expect_eq("clear strobes", 32'(time_clear_count - clears), 1);

    // Zero lengths are refused and leave the old value
    reg_write(SLEEP_TICKS, 32'h0000_0123);
    reg_write(SLEEP_TICKS, 32'hFF00_0000, 1'b1);
    reg_check(SLEEP_TICKS, 32'h0000_0123);
    reg_write(WAKE_MS, 32'h0000_0200);
    reg_write(WAKE_MS, 32'hFFFF_0000, 1'b1);
    reg_check(WAKE_MS, 32'h0000_0200);
    reg_write(SLEEP_CTRL, 32'h3);
    settle();
    expect_eq("DUTY_EN and ACQ_RETAIN", 32'({host_pwr_cfg.acq_retain, host_pwr_cfg.duty_enable}),
              3);
    expect_eq("sleep ticks", 32'(host_pwr_cfg.sleep_ticks), 32'h123);
    expect_eq("wake period", 32'(host_pwr_cfg.wake_ms), 32'h200);
    reg_write(SLEEP_CTRL, 32'h0);

    // Acquisition requests are refused from the stop of sleep entry
    pushes   = push_count;
    captures = capture_count;
    pwr_host_status.acq_stop <= 1'b1;
    @(posedge clk);
    reg_write(JOB_PUSH, 0, 1'b1);
    reg_write(SNAP_CTRL, 32'h1, 1'b1);
    reg_write(SNAP_CTRL, 32'h4);
    settle();
    expect_eq("pushes while stopped", 32'(push_count - pushes), 0);
    expect_eq("captures while stopped", 32'(capture_count - captures), 0);
    pwr_host_status.acq_stop <= 1'b0;
    @(posedge clk);
    reg_write(JOB_PUSH, 0);
    settle();
    expect_eq("push after the stop", 32'(push_count - pushes), 1);
    reg_write(SNAP_CTRL, 32'h0);

    // The wake cause
    reg_write(IRQ_STATUS, '1);
    reg_write(IRQ_ENABLE, 32'h400);
    @(posedge clk);
    pwr_host_status.wake_event <= 1'b1;
    @(posedge clk);
    pwr_host_status.wake_event <= 1'b0;
    settle();
    reg_check(IRQ_STATUS, 32'h400);
    expect_eq("irq from the wake cause", 32'(irq), 1);
    reg_write(IRQ_STATUS, 32'h400);
    settle();
    reg_check(IRQ_STATUS, 0);
    expect_eq("irq after clear", 32'(irq), 0);
    reg_write(IRQ_ENABLE, 0);
    pwr_host_status <= '0;
    @(posedge clk);
  endtask

  // Drained must never be reported with a burst or a record still owed. A
  // record can still be taken in the first cycle of the drain request. A
  // ring enabled after the drain is done keeps its records until the
  // request falls.
  int   drained_checks = 0;
  logic drain_q = 1'b0;
  logic drain_done_q = 1'b0;

  always @(posedge clk) begin
    drain_q <= pwr_host_drain;
    drain_done_q <= rst_n && pwr_host_drain && (drain_done_q || host_pwr_drained);
    if (rst_n && host_pwr_drained) begin
      drained_checks++;
      if (aw_total != b_total || awvalid || wvalid || responses.size() != 0) begin
        failures++;
        $display("[%0d] ERROR %s: drained with %0d bursts unanswered", cycle, test_name,
                 aw_total - b_total);
      end
      if (u_dut.head_valid[MEAS] && u_dut.ring_run[MEAS] && !drain_done_q) begin
        failures++;
        $display("[%0d] ERROR %s: drained with records in a running ring", cycle, test_name);
      end
    end
    if (rst_n && pwr_host_drain && drain_q) begin
      for (int source = 0; source < SOURCES; source++) begin
        if (source_ready[source]) begin
          failures++;
          $display("[%0d] ERROR %s: record taken from source %0d while blocked", cycle, test_name,
                   source);
        end
      end
    end
  end

  // Sleep requested with responses outstanding and W beats in flight. The
  // records offered while blocked wait and are all written afterwards.
  task automatic test_sleep_drain();
    int          total;
    int          waited;
    logic [31:0] data;
    test_name = "sleep drain";
    reset_dut();
    ring_setup(MEAS, 32'h5000_0000, 64);
    for (int round = 0; round < 3; round++) begin
      b_delay_max     = round == 0 ? 400 : 60;
      w_ready_percent = round == 1 ? 20 : 100;
      total           = 0;
      for (int index = 0; index < 12; index++) begin
        send(index % SOURCES, MEAS);
        total++;
      end
      repeat ($urandom_range(40, 10)) @(posedge clk);
      if (round == 2) stall_w = 1'b1;
      pwr_host_drain <= 1'b1;
      @(posedge clk);
      for (int index = 0; index < 6; index++) begin
        send(index % SOURCES, MEAS);
        total++;
      end
      if (round == 2) begin
        repeat (300) @(posedge clk);
        expect_eq("drained with W stalled", 32'(host_pwr_drained), 0);
        stall_w = 1'b0;
      end
      waited = 0;
      while (!host_pwr_drained && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      expect_eq("drained in time", 32'(waited < 20000), 1);
      repeat (200) @(posedge clk);
      expect_eq("still drained while blocked", 32'(host_pwr_drained), 1);
      pwr_host_drain <= 1'b0;
      wait_idle();
      reg_read(ring_reg(MEAS, RING_WPTR), data);
      reg_write(ring_reg(MEAS, RING_RPTR), data);
      reg_check(ring_reg(MEAS, RING_DROPS), 0);
    end
    expect_eq("records written", 32'(accepted.size()), 32'(54));
    for (int index = 0; index < accepted.size(); index++) begin
      expect_record($sformatf("record %0d", index), 32'h5000_0000 + 32'(32 * index), stamp(
                    accepted[index].record, index));
    end
    b_delay_max     = 0;
    w_ready_percent = 100;
    reg_write(ring_reg(MEAS, RING_CTRL), 0);
    expect_eq("drained checks", 32'(drained_checks > 100), 1);
  endtask

  task automatic test_reset_in_traffic();
    test_name = "reset in traffic";
    reset_dut();
    ring_setup(MEAS, 32'h9000_0000, 64);
    aw_ready_percent = 50;
    w_ready_percent = 50;
    b_delay_max = 8;
    for (int index = 0; index < 30; index++) begin
      send(index % SOURCES, MEAS);
    end
    repeat (60) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    expect_eq("pready in reset", 32'(pready), 0);
    expect_eq("awvalid in reset", 32'(awvalid), 0);
    expect_eq("wvalid in reset", 32'(wvalid), 0);
    rst_n <= 1'b1;
    accepted.delete();
    memory.delete();
    burst_count = 0;
    // Earliest access cycle allowed after reset
    reg_check(ring_reg(MEAS, RING_CTRL), 0);
    reg_check(ring_reg(MEAS, RING_WPTR), 0);
    reg_check(IRQ_COAL, 32'h1);
    ring_setup(MEAS, 32'h9000_0000, 64);
    for (int index = 0; index < 8; index++) begin
      send(index % SOURCES, MEAS);
    end
    wait_idle();
    reg_check(ring_reg(MEAS, RING_WPTR), 8);
    for (int index = 0; index < 8; index++) begin
      expect_record($sformatf("record %0d", index), 32'h9000_0000 + 32'(32 * index), stamp(
                    accepted[index].record, index));
    end
  endtask

  // Each write is the first access after a reset, and its access cycle is
  // the earliest allowed, the cycle after the one in which rst_n rises. Its
  // access phase starts either in reset or in the cycle in which rst_n rises.
  // The refused values are the first past each limit from the reset state,
  // and the taken ones are the limits themselves.
  typedef struct {
    logic [11:0] offset;
    logic [31:0] value;
    logic        refused;
    logic [31:0] stored;
  } first_write_t;

  first_write_t first_writes[] = '{
      '{PLOCK_THR, 32'h0081_0080, 1'b1, 32'h004D_0080},
      '{PLOCK_THR, 32'h0080_0080, 1'b0, 32'h0080_0080},
      '{CLOCK_THR, 32'h0301_0300, 1'b1, 32'h019A_0300},
      '{CLOCK_THR, 32'h0300_0300, 1'b0, 32'h0300_0300},
      '{PWR_CTRL, 32'h0006_F101, 1'b1, 32'h0000_B001},
      '{PWR_CTRL, 32'h0005_F101, 1'b0, 32'h0005_F101},
      '{RING_SIZE, 32'h0000_0001, 1'b1, 32'h0000_0000},
      '{RING_SIZE, 32'h0000_0002, 1'b0, 32'h0000_0002},
      '{RING_SIZE + 12'h020, 32'h0000_0000, 1'b1, 32'h0000_0000},
      '{RING_RPTR, 32'h0000_0000, 1'b1, 32'h0000_0000},
      '{RING_RPTR + 12'h020, 32'h0001_0000, 1'b1, 32'h0000_0000},
      '{12'h400, 32'h0009_0501, 1'b1, 32'h0006_0501},
      '{12'h400, 32'h0008_0501, 1'b0, 32'h0008_0501},
      '{MEAS_CTRL, 32'h0000_0000, 1'b1, 32'h0001_0000},
      '{PPS_CTRL, 32'h003F_F050, 1'b1, 32'h003F_F000},
      '{PPS_CTRL, 32'h003F_F040, 1'b0, 32'h003F_F040},
      '{CH_CODE_CHIP, 32'h0000_03FF, 1'b1, 32'h0000_0000},
      '{CH_CODE_CHIP, 32'h0000_03FE, 1'b0, 32'h0000_03FE},
      '{SLEEP_TICKS, 32'hFF00_0000, 1'b1, 32'h0000_8000},
      '{WAKE_MS, 32'hFFFF_0000, 1'b1, 32'h0000_0064}
  };

  task automatic write_after_reset(input logic [11:0] addr, input logic [31:0] data,
                                   input logic expect_error, input bit access_in_reset = 1'b1);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    apb_waits = access_in_reset ? 3 : 2;
    fork
      reg_write(addr, data, expect_error);
      begin
        if (access_in_reset) begin
          @(posedge penable);
        end else begin
          @(posedge psel);
        end
        @(posedge clk);
        rst_n <= 1'b1;
      end
    join
    apb_waits = 1;
  endtask

  task automatic test_refusals_after_reset();
    int commits;
    test_name = "refusals after reset";
    foreach (first_writes[index]) begin
      write_after_reset(first_writes[index].offset, first_writes[index].value,
                        first_writes[index].refused, index % 3 != 0);
      reg_check(first_writes[index].offset, first_writes[index].stored);
    end

    // A commit to channel 24 makes no commit
    commits = commit_count;
    write_after_reset(CH_COMMIT, 32'd24, 1'b1);
    settle();
    expect_eq("commits after a refused first write", 32'(commit_count - commits), 0);
    reg_check(CH_STATUS, 0);
    accepted.delete();
    memory.delete();
    error_bursts.delete();
    burst_count = 0;
  endtask

  // ---------------------------------------------------------------------------
  // RPTR written back with bursts in flight
  // ---------------------------------------------------------------------------
  // A ring of 8 shrunk to 4 as software does it: EN = 0, RPTR = 0, SIZE.
  // The bursts to records 5 to 7 were issued against RPTR 5 and answer
  // after the RPTR write, so WPTR wraps onto the new RPTR.
  task automatic test_rptr_shrink(input bit stalled_aw);
    logic [31:0] base;
    int          written;
    int          late;
    test_name = stalled_aw ? "RPTR written back before a stalled AW" :
        "RPTR written back before the responses";
    reset_dut();
    base = 32'h6000_0000;
    written = stalled_aw ? 7 : 5;
    late = 8 - written;
    ring_setup(MEAS, base, 8);
    aw_ready_percent = 100;
    w_ready_percent = 100;
    b_delay_max = 0;
    for (int index = 0; index < written; index++) begin
      send(0, MEAS);
    end
    wait_idle();
    reg_check(ring_reg(MEAS, RING_WPTR), written);
    reg_write(ring_reg(MEAS, RING_RPTR), written);

    if (stalled_aw) stall_aw = 1'b1;
    else hold_b = 1'b1;
    for (int index = 0; index < late; index++) begin
      send(0, MEAS);
    end
    repeat (100) @(posedge clk);
    if (stalled_aw) expect_eq("AW waiting at the RPTR write", 32'(awvalid), 1);
    else expect_eq("responses held at the RPTR write", 32'(responses.size()), 32'(late));

    reg_write(ring_reg(MEAS, RING_CTRL), 0);
    reg_write(ring_reg(MEAS, RING_RPTR), 0);
    stall_aw = 1'b0;
    hold_b = 1'b0;
    wait_idle();

    // Records issued before the write are written and counted
    reg_check(ring_reg(MEAS, RING_WPTR), 0);
    reg_check(ring_reg(MEAS, RING_RPTR), 0);
    reg_check(ring_reg(MEAS, RING_DROPS), 0);
    reg_check(ring_reg(MEAS, RING_STATUS), 0);
    expect_ring_records(base, 8);

    // The ring of 4 takes the next records from index 0
    reg_write(ring_reg(MEAS, RING_SIZE), 4);
    reg_check(ring_reg(MEAS, RING_SIZE), 4);
    reg_check(ring_reg(MEAS, RING_WPTR), 0);
    reg_write(ring_reg(MEAS, RING_CTRL), 1);
    for (int index = 0; index < 2; index++) begin
      send(0, MEAS);
    end
    wait_idle();
    reg_check(ring_reg(MEAS, RING_WPTR), 2);
    reg_check(ring_reg(MEAS, RING_DROPS), 0);
    for (int index = 0; index < 2; index++) begin
      expect_record($sformatf("record %0d of the ring of 4", index), base + 32'(32 * index), stamp(
                    accepted[8+index].record, 8 + index));
    end
    reg_write(ring_reg(MEAS, RING_CTRL), 0);
  endtask

  // ---------------------------------------------------------------------------
  // Ring enabled after the drain is done
  // ---------------------------------------------------------------------------
  // Records 1 to 3 wait behind a stalled AW when EN = 0 is written, so the
  // ring stops with them in its FIFO and the drain completes. EN = 1 under
  // the drain level must not issue them before the level falls.
  task automatic test_drain_resume();
    logic [31:0] base;
    int          waited;
    int          aw_cycles;
    int          undrained;
    int          first_aw;
    test_name = "ring enabled after the drain is done";
    reset_dut();
    base = 32'h6800_0000;
    ring_setup(MEAS, base, 16);
    aw_ready_percent = 100;
    w_ready_percent = 100;
    b_delay_max = 0;
    stall_aw = 1'b1;
    for (int index = 0; index < 4; index++) begin
      send(0, MEAS);
    end
    repeat (100) @(posedge clk);
    expect_eq("AW waiting", 32'(awvalid), 1);
    reg_write(ring_reg(MEAS, RING_CTRL), 0);
    stall_aw = 1'b0;
    wait_idle();
    reg_check(ring_reg(MEAS, RING_WPTR), 1);
    reg_check(ring_reg(MEAS, RING_STATUS), 0);

    // A ring that is not running does not hold up the drain
    pwr_host_drain <= 1'b1;
    waited = 0;
    while (!host_pwr_drained && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    expect_eq("drained with the stopped ring's records kept", 32'(host_pwr_drained), 1);
    @(posedge clk);

    // EN = 1 and one more record offered under the drain level
    first_aw  = aw_log.size();
    aw_cycles = 0;
    undrained = 0;
    fork
      begin
        reg_write(ring_reg(MEAS, RING_CTRL), 1);
        send(1, MEAS);
      end
      repeat (400) begin
        @(posedge clk);
        if (awvalid) aw_cycles++;
        if (!host_pwr_drained) undrained++;
      end
    join
    expect_eq("AW cycles under the drain level", 32'(aw_cycles), 0);
    expect_eq("cycles not drained under the drain level", 32'(undrained), 0);
    expect_eq("records taken under the drain level", 32'(accepted.size()), 4);
    reg_check(ring_reg(MEAS, RING_WPTR), 1);
    reg_check(ring_reg(MEAS, RING_DROPS), 0);

    // After the drain the kept records go first, in order
    pwr_host_drain <= 1'b0;
    wait_idle();
    expect_eq("records taken", 32'(accepted.size()), 5);
    expect_eq("bursts after the drain", 32'(aw_log.size() - first_aw), 4);
    for (int index = 0; index < 4 && first_aw + index < aw_log.size(); index++) begin
      expect_eq($sformatf("address of burst %0d after the drain", index), aw_log[first_aw+index],
                base + 32'(32 * (index + 1)));
    end
    expect_ring_records(base, 5);
    reg_check(ring_reg(MEAS, RING_WPTR), 5);
    reg_check(ring_reg(MEAS, RING_DROPS), 0);
    reg_write(ring_reg(MEAS, RING_CTRL), 0);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // One record for the measurement ring offered so that the host takes it in
  // the access cycle of an MRING_CTRL write (lead 0) or in the cycle before
  // it (lead 1)
  task automatic take_against_ctrl(input bit enable, input int lead);
    longint access_cycle;
    int     taken;
    taken = accepted.size();
    @(negedge clk);
    send(0, MEAS);
    repeat (lead) @(negedge clk);
    fork
      reg_write(ring_reg(MEAS, RING_CTRL), 32'(enable));
      begin
        end_of_access_cycle();
        access_cycle = cycle;
      end
    join
    repeat (4) @(posedge clk);
    expect_eq("records taken", accepted.size(), taken + 1);
    if (accepted.size() == taken + 1) begin
      expect_eq("cycles from the take to the access cycle",
                32'(access_cycle - accepted[taken].cycle), 32'(lead));
    end
  endtask

  task automatic test_ring_ctrl_take();
    logic [31:0] base;
    test_name = "record taken against an xRING_CTRL write";
    reset_dut();
    base = 32'h0006_0000;
    ring_setup(MEAS, base, 64);
    aw_ready_percent = 100;
    w_ready_percent = 100;
    b_delay_max = 0;
    source_gap_max = 0;

    // Taken in the access cycle of the clear: dropped, the ring has stopped
    take_against_ctrl(1'b0, 0);
    wait_idle();
    reg_check(ring_reg(MEAS, RING_DROPS), 1);
    reg_check(ring_reg(MEAS, RING_STATUS), 32'h08);
    expect_eq("bursts after the clear", aw_total, 0);

    // Taken in the access cycle of the set: kept and written at the base
    take_against_ctrl(1'b1, 0);
    wait_idle();
    reg_check(ring_reg(MEAS, RING_DROPS), 1);
    reg_check(ring_reg(MEAS, RING_WPTR), 1);
    expect_record("record taken with the set", base, stamp(accepted[1].record, 0));

    // Taken in the cycle before the clear: kept in the FIFO until EN is set
    take_against_ctrl(1'b0, 1);
    wait_idle();
    reg_check(ring_reg(MEAS, RING_DROPS), 1);
    expect_eq("bursts while the ring is stopped", aw_total, 1);
    reg_write(ring_reg(MEAS, RING_CTRL), 1);
    wait_idle();
    reg_check(ring_reg(MEAS, RING_WPTR), 2);
    expect_record("record taken before the clear", base + 32, stamp(accepted[2].record, 1));

    // Taken in the cycle before the set: dropped
    reg_write(ring_reg(MEAS, RING_CTRL), 0);
    reg_write(ring_reg(MEAS, RING_STATUS), 32'h1E);
    take_against_ctrl(1'b1, 1);
    wait_idle();
    reg_check(ring_reg(MEAS, RING_DROPS), 2);
    reg_check(ring_reg(MEAS, RING_STATUS), 32'h09);
    reg_check(ring_reg(MEAS, RING_WPTR), 2);
    expect_eq("bursts in all", aw_total, 2);
  endtask

  task automatic run_all();
    test_reset_values();
    test_read_write();
    test_status_mapping();
    test_loop_page();
    test_refusals();
    test_strobes();
    test_commits();
    test_time_registers();
    test_access_cycle();
    test_ring_basic();
    test_ring_wrap();
    test_full_drop();
    test_error_stop();
    test_rebase_response();
    test_fifo_drop(BITS, 32'h4000_0000);
    test_fifo_drop(MEAS, 32'h4800_0000);
    test_stop_drop();
    test_round_robin();
    test_ring_alternation();
    test_coalescing();
    test_sleep_registers();
    test_sleep_drain();
    test_reset_in_traffic();
    test_refusals_after_reset();
  endtask

  // The runner names the test and gives its cycle budget
  string  run_name = "tb_host";
  longint max_cycles = 400_000;

  initial begin
    void'($value$plusargs("test=%s", run_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // A plusarg runs one case alone
    if ($test$plusargs("rptr_shrink")) begin
      test_rptr_shrink(1'b0);
    end else if ($test$plusargs("rptr_stalled_aw")) begin
      test_rptr_shrink(1'b1);
    end else if ($test$plusargs("drain_resume")) begin
      test_drain_resume();
    end else if ($test$plusargs("ring_ctrl_take")) begin
      test_ring_ctrl_take();
    end else begin
      run_all();
    end

    $display("%s: %0d checks, %0d failures in %0d cycles", run_name, checks, failures, cycle);
    if (failures != 0) begin
      $display("TEST FAILED %s: %0d failures", run_name, failures);
      $fatal(1, "%s failed", run_name);
    end
    $display("TEST PASSED %s", run_name);
    $finish;
  end

  always @(posedge clk) begin
    if (cycle == max_cycles) begin
      $display("TEST FAILED %s: time-out in test '%s'", run_name, test_name);
      $fatal(1, "time-out");
    end
  end

  // Progress
  string last_test = "";
  always @(posedge clk) begin
    if (test_name != last_test) begin
      $display("[%0d] %s", cycle, test_name);
      last_test = test_name;
    end
  end

endmodule
