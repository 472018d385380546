// =============================================================================
// mnm_pwr.sv : clock enables, power domains and always-on counter
// =============================================================================

module mnm_pwr
  import mnm_pkg::*;
(
    input  logic                                core_clk,
    input  logic                                core_rst_n,
    input  logic                                aon_clk,
    input  logic                                aon_rst_n,
    input  logic                                scan_en,
    input  pwr_cfg_t                            host_pwr_cfg,
    output pwr_status_t                         pwr_host_status,
    input  logic              [NUM_ENGINES-1:0] trk_pwr_eng_busy,
    output logic              [NUM_ENGINES-1:0] pwr_eng_clk_en,
    input  logic                                loop_pwr_busy,
    output logic                                pwr_loop_clk_en,
    input  logic                                acqctl_pwr_acq_want,
    output logic                                pwr_acq_ready,
    output logic                                pwr_acq_clk_en,
    output logic                                pwr_acq_rst_n,
    input  logic                                snap_pwr_want,
    output logic                                pwr_snap_ready,
    output logic                                acq_pwr_req,
    input  logic                                acq_pwr_ack,
    output logic                                acq_iso_en,
    output logic                                snap_pwr_req,
    input  logic                                snap_pwr_ack,
    output logic                                snap_iso_en,
    output logic                                core_clk_req,
    input  logic                                core_clk_ack,
    input  logic                                aon_wake_req,
    input  logic                                tbase_slot,
    input  rxtime_t                             tbase_rxtime,
    input  logic                                acqctl_pwr_idle,
    output logic                                pwr_acq_stop,
    output sleep_trk_ctrl_t                     pwr_trk_sleep,
    input  sleep_trk_status_t                   trk_pwr_sleep,
    input  logic                                loop_pwr_idle,
    output sleep_tbase_ctrl_t                   pwr_tbase_sleep,
    input  logic                                tbase_pwr_idle,
    output logic                                pwr_fe_disable,
    output logic                                pwr_host_drain,
    input  logic                                host_pwr_drained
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
  logic acq_release;
  logic acq_want;
  logic acq_settled;

  assign acq_want = (acqctl_pwr_acq_want || host_pwr_cfg.acq_keep) && !acq_release;
  assign acq_settled = acq_want ? pwr_acq_ready : !acq_pwr_req && !acq_ack_sync;

  // The ACQ clock enable follows the power sequence whatever GATE_EN says,
  // because a running clock would drive the domain before its acknowledge.
  mnm_pwr_domain #(
      .HAS_RESET   (1'b1),
      .RESET_CYCLES(4)
  ) u_acq_domain (
      .clk          (core_clk),
      .rst_n        (core_rst_n),
      .want         (acq_want),
      .pwr_req      (acq_pwr_req),
      .pwr_ack      (acq_pwr_ack),
      .ack_sync     (acq_ack_sync),
      .iso_en       (acq_iso_en),
      .domain_rst_n (acq_domain_rst_n),
      .domain_clk_en(pwr_acq_clk_en),
      .ready        (pwr_acq_ready)
  );

  // Scan shifts need the domain reset under tester control. In use the
  // domain reset comes straight from its flop, which the core reset clears
  // asynchronously, so the domain is in reset from the first instant of a
  // core reset without a path from core_rst_n to the port.
  assign pwr_acq_rst_n = scan_en ? core_rst_n : acq_domain_rst_n;

  // ---------------------------------------------------------------------------
  // SNAP domain
  // ---------------------------------------------------------------------------
  logic snap_ack_sync;
  logic snap_settled;

  assign snap_settled = snap_pwr_want ? pwr_snap_ready : !snap_pwr_req && !snap_ack_sync;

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
  logic [       TICK_W-1:0] aon_tick_gray;
  logic                     aon_up;
  logic                     aon_sleep_ack;
  logic                     aon_sleep_woke;
  logic                     aon_sleep_armed;
  logic                     aon_sleep_lost;
  logic                     core_sleep_req;
  logic                     core_sleep_arm;
  logic [SLEEP_TICKS_W-1:0] core_sleep_ticks;
  logic                     tick_step;
  logic                     cal_restart;
  logic [              4:0] cal_shift;

  mnm_pwr_aon #(
      .TICK_W(TICK_W)
  ) u_aon (
      .aon_clk         (aon_clk),
      .aon_rst_n       (aon_rst_n),
      .tick_gray       (aon_tick_gray),
      .aon_up          (aon_up),
      .core_clk_req    (core_clk_req),
      .core_clk_ack    (core_clk_ack),
      .aon_wake_req    (aon_wake_req),
      .core_sleep_req  (core_sleep_req),
      .core_sleep_arm  (core_sleep_arm),
      .core_sleep_ticks(core_sleep_ticks),
      .aon_sleep_ack   (aon_sleep_ack),
      .aon_sleep_woke  (aon_sleep_woke),
      .aon_sleep_armed (aon_sleep_armed),
      .aon_sleep_lost  (aon_sleep_lost)
  );

  mnm_pwr_cal #(
      .TICK_W(TICK_W)
  ) u_cal (
      .clk          (core_clk),
      .rst_n        (core_rst_n),
      .aon_tick_gray(aon_tick_gray),
      .aon_up       (aon_up),
      .cal_enable   (host_pwr_cfg.cal_enable),
      .cal_restart  (cal_restart),
      .cal_k        (host_pwr_cfg.cal_k),
      .cal_avg_log2 (host_pwr_cfg.cal_avg_log2),
      .tick_count   (pwr_host_status.tick_count),
      .tick_step    (tick_step),
      .cal_valid    (pwr_host_status.cal_valid),
      .cal_value    (pwr_host_status.cal_value),
      .cal_shift    (cal_shift)
  );

  // ---------------------------------------------------------------------------
  // Sleep and wake
  // ---------------------------------------------------------------------------
  mnm_pwr_sleep #(
      .TICK_W(TICK_W)
  ) u_sleep (
      .clk               (core_clk),
      .rst_n             (core_rst_n),
      .sleep_request     (host_pwr_cfg.sleep_request),
      .duty_enable       (host_pwr_cfg.duty_enable),
      .acq_retain        (host_pwr_cfg.acq_retain),
      .sleep_ticks       (host_pwr_cfg.sleep_ticks),
      .wake_ms           (host_pwr_cfg.wake_ms),
      .time_unknown_clear(host_pwr_cfg.time_unknown_clear),
      .tbase_slot        (tbase_slot),
      .tbase_rxtime      (tbase_rxtime),
      .tick_count        (pwr_host_status.tick_count),
      .tick_step         (tick_step),
      .cal_valid         (pwr_host_status.cal_valid),
      .cal_value         (pwr_host_status.cal_value),
      .cal_shift         (cal_shift),
      .acqctl_pwr_idle   (acqctl_pwr_idle),
      .trk_pwr_sleep     (trk_pwr_sleep),
      .loop_pwr_idle     (loop_pwr_idle),
      .tbase_pwr_idle    (tbase_pwr_idle),
      .host_pwr_drained  (host_pwr_drained),
      .acq_settled       (acq_settled),
      .snap_settled      (snap_settled),
      .pwr_acq_stop      (pwr_acq_stop),
      .pwr_trk_sleep     (pwr_trk_sleep),
      .pwr_tbase_sleep   (pwr_tbase_sleep),
      .pwr_fe_disable    (pwr_fe_disable),
      .pwr_host_drain    (pwr_host_drain),
      .acq_release       (acq_release),
      .cal_restart       (cal_restart),
      .aon_sleep_ack     (aon_sleep_ack),
      .aon_sleep_woke    (aon_sleep_woke),
      .aon_sleep_armed   (aon_sleep_armed),
      .aon_sleep_lost    (aon_sleep_lost),
      .core_sleep_req    (core_sleep_req),
      .core_sleep_arm    (core_sleep_arm),
      .core_sleep_ticks  (core_sleep_ticks),
      .sleep_state       (pwr_host_status.sleep_state),
      .time_unknown      (pwr_host_status.time_unknown),
      .nominal           (pwr_host_status.nominal),
      .sleep_count       (pwr_host_status.sleep_count),
      .sleep_elapsed     (pwr_host_status.sleep_elapsed),
      .sleep_resume      (pwr_host_status.sleep_resume),
      .wake_event        (pwr_host_status.wake_event)
  );

  assign pwr_host_status.acq_stop      = pwr_acq_stop;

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

  // Wake request as seen at the pin
  mnm_sync2 u_wake_sync (
      .clk   (core_clk),
      .rst_n (core_rst_n),
      .sync_d(aon_wake_req),
      .sync_q(pwr_host_status.wake_req)
  );

endmodule
