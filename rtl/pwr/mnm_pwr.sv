// =============================================================================
// mnm_pwr.sv : clock enables, power domains and always-on counter
// =============================================================================

module mnm_pwr
  import mnm_pkg::*;
(
    input  logic                          core_clk,
    input  logic                          core_rst_n,
    input  logic                          aon_clk,
    input  logic                          aon_rst_n,
    input  logic                          scan_en,
    input  pwr_cfg_t                      host_pwr_cfg,
    output pwr_status_t                   pwr_host_status,
    input  logic        [NUM_ENGINES-1:0] trk_pwr_eng_busy,
    output logic        [NUM_ENGINES-1:0] pwr_eng_clk_en,
    input  logic                          loop_pwr_busy,
    output logic                          pwr_loop_clk_en,
    input  logic                          acqctl_pwr_acq_want,
    output logic                          pwr_acq_ready,
    output logic                          pwr_acq_clk_en,
    output logic                          pwr_acq_rst_n,
    input  logic                          snap_pwr_want,
    output logic                          pwr_snap_ready,
    output logic                          acq_pwr_req,
    input  logic                          acq_pwr_ack,
    output logic                          acq_iso_en,
    output logic                          snap_pwr_req,
    input  logic                          snap_pwr_ack,
    output logic                          snap_iso_en,
    output logic                          core_clk_req,
    input  logic                          core_clk_ack,
    input  logic                          aon_wake_req
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned TICK_W = 32;

  // ---------------------------------------------------------------------------
  // Clock enables
  // ---------------------------------------------------------------------------
  logic [NUM_ENGINES-1:0] eng_clk_en_q;
  logic                   loop_clk_en_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      eng_clk_en_q  <= '0;
      loop_clk_en_q <= 1'b0;
    end else begin
      eng_clk_en_q  <= trk_pwr_eng_busy | {NUM_ENGINES{!host_pwr_cfg.gate_enable}};
      loop_clk_en_q <= loop_pwr_busy || !host_pwr_cfg.gate_enable;
    end
  end

  assign pwr_eng_clk_en  = eng_clk_en_q;
  assign pwr_loop_clk_en = loop_clk_en_q;

  // ---------------------------------------------------------------------------
  // Activity counters
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] cycle_count_q;
  logic [COUNT_W-1:0] eng_on_q[NUM_ENGINES];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cycle_count_q <= '0;
    end else if (host_pwr_cfg.count_clear) begin
      cycle_count_q <= '0;
    end else if (cycle_count_q != '1) begin
      cycle_count_q <= cycle_count_q + 1'b1;
    end
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_eng_on
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        eng_on_q[engine] <= '0;
      end else if (host_pwr_cfg.count_clear) begin
        eng_on_q[engine] <= '0;
      end else if (eng_clk_en_q[engine] && eng_on_q[engine] != '1) begin
        eng_on_q[engine] <= eng_on_q[engine] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ACQ domain
  // ---------------------------------------------------------------------------
  logic acq_ack_sync;
  logic acq_domain_rst_n;

  // The ACQ clock enable follows the power sequence whatever GATE_EN says,
  // because a running clock would drive the domain before its acknowledge.
  mnm_pwr_domain #(
      .HAS_RESET   (1'b1),
      .RESET_CYCLES(4)
  ) u_acq_domain (
      .clk          (core_clk),
      .rst_n        (core_rst_n),
      .want         (acqctl_pwr_acq_want || host_pwr_cfg.acq_keep),
      .pwr_req      (acq_pwr_req),
      .pwr_ack      (acq_pwr_ack),
      .ack_sync     (acq_ack_sync),
      .iso_en       (acq_iso_en),
      .domain_rst_n (acq_domain_rst_n),
      .domain_clk_en(pwr_acq_clk_en),
      .ready        (pwr_acq_ready)
  );

  // Scan shifts need the domain reset under tester control. Otherwise the
  // core reset also holds the domain reset directly, so the domain is in
  // reset from the first instant of a core reset, before any clock edge.
  assign pwr_acq_rst_n = scan_en ? core_rst_n : acq_domain_rst_n && core_rst_n;

  // ---------------------------------------------------------------------------
  // SNAP domain
  // ---------------------------------------------------------------------------
  logic snap_ack_sync;

  mnm_pwr_domain #(
      .HAS_RESET(1'b0)
  ) u_snap_domain (
      .clk          (core_clk),
      .rst_n        (core_rst_n),
      .want         (snap_pwr_want),
      .pwr_req      (snap_pwr_req),
      .pwr_ack      (snap_pwr_ack),
      .ack_sync     (snap_ack_sync),
      .iso_en       (snap_iso_en),
      /* verilator lint_off PINCONNECTEMPTY */
      // The snapshot banks have no reset or clock of their own
      .domain_rst_n (),
      .domain_clk_en(),
      /* verilator lint_on PINCONNECTEMPTY */
      .ready        (pwr_snap_ready)
  );

  // ---------------------------------------------------------------------------
  // Always-on domain
  // ---------------------------------------------------------------------------
  logic [TICK_W-1:0] aon_tick_gray;
  logic              aon_up;

  mnm_pwr_aon #(
      .TICK_W(TICK_W)
  ) u_aon (
      .aon_clk     (aon_clk),
      .aon_rst_n   (aon_rst_n),
      .tick_gray   (aon_tick_gray),
      .aon_up      (aon_up),
      .core_clk_req(core_clk_req),
      .core_clk_ack(core_clk_ack)
  );

  mnm_pwr_cal #(
      .TICK_W(TICK_W)
  ) u_cal (
      .clk          (core_clk),
      .rst_n        (core_rst_n),
      .aon_tick_gray(aon_tick_gray),
      .aon_up       (aon_up),
      .cal_enable   (host_pwr_cfg.cal_enable),
      .cal_k        (host_pwr_cfg.cal_k),
      .cal_avg_log2 (host_pwr_cfg.cal_avg_log2),
      .tick_count   (pwr_host_status.tick_count),
      .cal_valid    (pwr_host_status.cal_valid),
      .cal_value    (pwr_host_status.cal_value)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign pwr_host_status.acq_req       = acq_pwr_req;
  assign pwr_host_status.acq_ack       = acq_ack_sync;
  assign pwr_host_status.acq_iso       = acq_iso_en;
  assign pwr_host_status.snap_req      = snap_pwr_req;
  assign pwr_host_status.snap_ack      = snap_ack_sync;
  assign pwr_host_status.snap_iso      = snap_iso_en;
  assign pwr_host_status.cycle_count   = cycle_count_q;
  assign pwr_host_status.eng0_on_count = eng_on_q[0];
  assign pwr_host_status.eng1_on_count = eng_on_q[1];

  // Wake request, observed only
  mnm_sync2 u_wake_sync (
      .clk   (core_clk),
      .rst_n (core_rst_n),
      .sync_d(aon_wake_req),
      .sync_q(pwr_host_status.wake_req)
  );

endmodule
