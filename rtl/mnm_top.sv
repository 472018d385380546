// =============================================================================
// mnm_top.sv : Menominee-GNSS baseband subsystem top level
// =============================================================================

module mnm_top
  import mnm_pkg::*;
(
  // Clocks and resets
  input  logic                  core_clk,
  input  logic                  core_rst_n,
  input  logic                  fe_clk,
  input  logic                  fe_rst_n,
  input  logic                  aon_clk,
  input  logic                  aon_rst_n,

  // Front end
  input  logic                  fe_i_sign,
  input  logic                  fe_i_mag,
  input  logic                  fe_q_sign,
  input  logic                  fe_q_mag,
  input  logic                  fe_valid,
  output logic                  fe_enable,

  // APB slave
  input  logic                  psel,
  input  logic                  penable,
  input  logic                  pwrite,
  input  logic [APB_ADDR_W-1:0] paddr,
  input  logic [31:0]           pwdata,
  output logic [31:0]           prdata,
  output logic                  pready,
  output logic                  pslverr,

  // AXI4 write master
  output logic [AXI_ID_W-1:0]   awid,
  output logic [AXI_ADDR_W-1:0] awaddr,
  output logic [7:0]            awlen,
  output logic [2:0]            awsize,
  output logic [1:0]            awburst,
  output logic                  awlock,
  output logic [3:0]            awcache,
  output logic [2:0]            awprot,
  output logic                  awvalid,
  input  logic                  awready,
  output logic [AXI_DATA_W-1:0] wdata,
  output logic [3:0]            wstrb,
  output logic                  wlast,
  output logic                  wvalid,
  input  logic                  wready,
  input  logic [AXI_ID_W-1:0]   bid,
  input  logic [1:0]            bresp,
  input  logic                  bvalid,
  output logic                  bready,

  output logic                  irq,

  // Timing
  output logic                  pps,
  input  logic                  timemark,

  // Power
  output logic                  acq_pwr_req,
  input  logic                  acq_pwr_ack,
  output logic                  acq_iso_en,
  output logic                  snap_pwr_req,
  input  logic                  snap_pwr_ack,
  output logic                  snap_iso_en,
  output logic                  core_clk_req,
  input  logic                  core_clk_ack,
  input  logic                  aon_wake_req,

  // Test
  input  logic                  scan_en,
  input  logic                  cg_test_en
);

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  logic core_rst_sync_n;
  logic fe_rst_sync_n;
  logic aon_rst_sync_n;
  logic fe_side_rst_n;

  // The FIFO write side also follows the core reset.
  assign fe_side_rst_n = fe_rst_n & core_rst_n;

  mnm_rst_sync u_core_rst_sync (
    .clk      (core_clk),
    .rst_n_in (core_rst_n),
    .scan_en  (scan_en),
    .rst_n_out(core_rst_sync_n)
  );

  mnm_rst_sync u_fe_rst_sync (
    .clk      (fe_clk),
    .rst_n_in (fe_side_rst_n),
    .scan_en  (scan_en),
    .rst_n_out(fe_rst_sync_n)
  );

  mnm_rst_sync u_aon_rst_sync (
    .clk      (aon_clk),
    .rst_n_in (aon_rst_n),
    .scan_en  (scan_en),
    .rst_n_out(aon_rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Unit interconnect
  // ---------------------------------------------------------------------------
  fe_cfg_t                   host_fe_cfg;
  fe_status_t                fe_host_status;
  sample_strobe_t            fe_trk_sample;
  logic [RXTIME_W-3:0]       fe_trk_index;
  sample_strobe_t            fe_snap_sample;
  logic [RXTIME_W-4:0]       fe_snap_index;

  tbase_cfg_t                host_tbase_cfg;
  tbase_status_t             tbase_host_status;
  logic                      tbase_slot;
  rxtime_t                   tbase_rxtime;
  latch_t                    tbase_trk_latch;

  pwr_cfg_t                  host_pwr_cfg;
  pwr_status_t               pwr_host_status;
  logic [NUM_ENGINES-1:0]    trk_pwr_eng_busy;
  logic [NUM_ENGINES-1:0]    pwr_eng_clk_en;
  logic                      loop_pwr_busy;
  logic                      pwr_loop_clk_en;
  logic                      acqctl_pwr_acq_want;
  logic                      pwr_acq_ready;
  logic                      pwr_acq_clk_en;
  logic                      pwr_acq_rst_n;
  logic                      snap_pwr_want;
  logic                      pwr_snap_ready;
  logic                      pwr_acq_stop;
  logic                      acqctl_pwr_idle;
  sleep_trk_ctrl_t           pwr_trk_sleep;
  sleep_tbase_ctrl_t         pwr_tbase_sleep;
  logic                      pwr_fe_disable;
  logic                      pwr_host_drain;
  logic                      host_pwr_drained;
  logic                      tbase_pwr_idle;
  logic                      loop_pwr_idle;
  sleep_trk_status_t         trk_pwr_sleep;
  prop_req_t                 trk_loop_prop;
  prop_rsp_t                 loop_trk_prop;
  prop_report_t              trk_tbase_prop;

  acq_job_t                  host_acq_job;
  logic                      host_acq_push;
  logic                      acq_host_full;
  logic                      host_acq_abort;
  logic                      host_acq_flush;
  logic                      host_acq_capture_abort;
  logic                      host_acq_capture;
  snap_cfg_t                 host_snap_cfg;
  logic                      acq_host_capture_refuse;
  acq_status_t               acq_host_status;

  capture_req_t              acqctl_snap_capture;
  logic                      acqctl_snap_abort;
  snap_status_t              snap_acqctl_status;
  replay_req_t               acqctl_snap_replay;
  logic                      snap_acqctl_replay_ready;
  logic                      acqctl_snap_flush;
  logic                      acqctl_snap_hold;
  replay_sample_t            snap_acqcorr_sample;
  logic                      acqcorr_snap_ready;
  logic                      acqcorr_snap_ready_raw;

  acq_pass_t                 acqctl_acqcorr_pass;
  logic                      acqcorr_acqctl_pass_ready;
  logic                      acqcorr_acqctl_pass_ready_raw;
  logic                      acqctl_acqcorr_abort;
  logic [15:0]               acqctl_acqcorr_abort_mask;
  acq_drain_t                acqcorr_acqctl_drain;
  acq_drain_t                acqcorr_acqctl_drain_raw;
  logic                      acqcorr_acqctl_idle;
  logic                      acqcorr_acqctl_idle_raw;

  commit_req_t               host_trk_commit;
  trk_status_t               trk_host_status;
  dump_t                     trk_loop_dump     [NUM_ENGINES];
  loop_update_t              loop_trk_update;
  loop_cfg_t                 host_loop_cfg;
  loop_result_t              loop_post_result;
  bit_state_t                post_loop_bits;
  loop_status_t              loop_status;
  block_report_t             trk_tbase_report  [NUM_ENGINES];
  block_mask_t               trk_tbase_mask;

  channel_mask_t             post_tbase_sync;
  post_cfg_t                 host_post_cfg;
  post_status_t              post_host_status;
  acq_job_req_t              post_acq_job;
  logic                      acq_post_job_ready;


  logic                      post_loop_prop_done;
  prop_post_t                loop_post_prop;
  logic                      post_loop_idle;
  logic                      post_loop_partial_done;
  logic                      loop_post_drained;

  mnm_trk_pkg::codegen_ctrl_t trkeng_codegen_ctrl[NUM_ENGINES];
  mnm_trk_pkg::codegen_out_t  codegen_trkeng_out [NUM_ENGINES];

  record_req_t               loop_host_record;
  logic                      host_loop_record_ready;
  record_req_t               tbase_host_record;
  logic                      host_tbase_record_ready;
  record_req_t               acq_host_record;
  logic                      host_acq_record_ready;
  record_req_t               snap_host_record;
  logic                      host_snap_record_ready;
  record_req_t               post_host_record;
  logic                      host_post_record_ready;

  // ---------------------------------------------------------------------------
  // Clock gates
  // ---------------------------------------------------------------------------
  logic eng0_clk;
  logic eng1_clk;
  logic acq_clk;
  logic loop_clk;

  mnm_clk_gate u_eng0_clk_gate (
    .clk      (core_clk),
    .clk_en   (pwr_eng_clk_en[0]),
    .test_en  (cg_test_en),
    .clk_gated(eng0_clk)
  );

  mnm_clk_gate u_eng1_clk_gate (
    .clk      (core_clk),
    .clk_en   (pwr_eng_clk_en[1]),
    .test_en  (cg_test_en),
    .clk_gated(eng1_clk)
  );

  mnm_clk_gate u_acq_clk_gate (
    .clk      (core_clk),
    .clk_en   (pwr_acq_clk_en),
    .test_en  (cg_test_en),
    .clk_gated(acq_clk)
  );

  mnm_clk_gate u_loop_clk_gate (
    .clk      (core_clk),
    .clk_en   (pwr_loop_clk_en),
    .test_en  (cg_test_en),
    .clk_gated(loop_clk)
  );

  // ---------------------------------------------------------------------------
  // Sample path
  // ---------------------------------------------------------------------------
  mnm_fe u_fe (
    .fe_clk        (fe_clk),
    .fe_rst_n      (fe_rst_sync_n),
    .core_clk      (core_clk),
    .core_rst_n    (core_rst_sync_n),
    .fe_i_sign     (fe_i_sign),
    .fe_i_mag      (fe_i_mag),
    .fe_q_sign     (fe_q_sign),
    .fe_q_mag      (fe_q_mag),
    .fe_valid      (fe_valid),
    .fe_enable     (fe_enable),
    .pwr_fe_disable(pwr_fe_disable),
    .tbase_slot    (tbase_slot),
    .tbase_rxtime  (tbase_rxtime),
    .host_fe_cfg   (host_fe_cfg),
    .fe_host_status(fe_host_status),
    .fe_trk_sample (fe_trk_sample),
    .fe_trk_index  (fe_trk_index),
    .fe_snap_sample(fe_snap_sample),
    .fe_snap_index (fe_snap_index),
    .scan_en       (scan_en)
  );

  // ---------------------------------------------------------------------------
  // Receiver time
  // ---------------------------------------------------------------------------
  mnm_tbase u_tbase (
    .core_clk               (core_clk),
    .core_rst_n             (core_rst_sync_n),
    .timemark               (timemark),
    .pps                    (pps),
    .host_tbase_cfg         (host_tbase_cfg),
    .tbase_host_status      (tbase_host_status),
    .tbase_slot             (tbase_slot),
    .tbase_rxtime           (tbase_rxtime),
    .tbase_trk_latch        (tbase_trk_latch),
    .trk_tbase_report       (trk_tbase_report),
    .loop_status            (loop_status),
    .post_tbase_sync        (post_tbase_sync),
    .trk_tbase_mask         (trk_tbase_mask),
    .tbase_host_record      (tbase_host_record),
    .host_tbase_record_ready(host_tbase_record_ready),
    .pwr_tbase_sleep        (pwr_tbase_sleep),
    .tbase_pwr_idle         (tbase_pwr_idle),
    .trk_tbase_prop         (trk_tbase_prop)
  );


  // ---------------------------------------------------------------------------
  // Power
  // ---------------------------------------------------------------------------
  mnm_pwr u_pwr (
    .core_clk           (core_clk),
    .core_rst_n         (core_rst_sync_n),
    .aon_clk            (aon_clk),
    .aon_rst_n          (aon_rst_sync_n),
    .scan_en            (scan_en),
    .host_pwr_cfg       (host_pwr_cfg),
    .pwr_host_status    (pwr_host_status),
    .trk_pwr_eng_busy   (trk_pwr_eng_busy),
    .pwr_eng_clk_en     (pwr_eng_clk_en),
    .loop_pwr_busy      (loop_pwr_busy),
    .pwr_loop_clk_en    (pwr_loop_clk_en),
    .acqctl_pwr_acq_want(acqctl_pwr_acq_want),
    .pwr_acq_ready      (pwr_acq_ready),
    .pwr_acq_clk_en     (pwr_acq_clk_en),
    .pwr_acq_rst_n      (pwr_acq_rst_n),
    .snap_pwr_want      (snap_pwr_want),
    .pwr_snap_ready     (pwr_snap_ready),
    .acq_pwr_req        (acq_pwr_req),
    .acq_pwr_ack        (acq_pwr_ack),
    .acq_iso_en         (acq_iso_en),
    .snap_pwr_req       (snap_pwr_req),
    .snap_pwr_ack       (snap_pwr_ack),
    .snap_iso_en        (snap_iso_en),
    .core_clk_req       (core_clk_req),
    .core_clk_ack       (core_clk_ack),
    .aon_wake_req       (aon_wake_req),
    .tbase_slot         (tbase_slot),
    .tbase_rxtime       (tbase_rxtime),
    .acqctl_pwr_idle    (acqctl_pwr_idle),
    .pwr_acq_stop       (pwr_acq_stop),
    .pwr_trk_sleep      (pwr_trk_sleep),
    .trk_pwr_sleep      (trk_pwr_sleep),
    .loop_pwr_idle      (loop_pwr_idle),
    .pwr_tbase_sleep    (pwr_tbase_sleep),
    .tbase_pwr_idle     (tbase_pwr_idle),
    .pwr_fe_disable     (pwr_fe_disable),
    .pwr_host_drain     (pwr_host_drain),
    .host_pwr_drained   (host_pwr_drained)
  );

  // ---------------------------------------------------------------------------
  // Acquisition
  // ---------------------------------------------------------------------------
  mnm_snap u_snap (
    .core_clk                (core_clk),
    .core_rst_n              (core_rst_sync_n),
    .fe_snap_sample          (fe_snap_sample),
    .fe_snap_index           (fe_snap_index),
    .tbase_rxtime            (tbase_rxtime),
    .acqctl_snap_capture     (acqctl_snap_capture),
    .acqctl_snap_abort       (acqctl_snap_abort),
    .snap_acqctl_status      (snap_acqctl_status),
    .acqctl_snap_replay      (acqctl_snap_replay),
    .snap_acqctl_replay_ready(snap_acqctl_replay_ready),
    .acqctl_snap_flush       (acqctl_snap_flush),
    .acqctl_snap_hold        (acqctl_snap_hold),
    .host_snap_cfg           (host_snap_cfg),
    .snap_acqcorr_sample     (snap_acqcorr_sample),
    .acqcorr_snap_ready      (acqcorr_snap_ready),
    .snap_pwr_want           (snap_pwr_want),
    .pwr_snap_ready          (pwr_snap_ready),
    .snap_host_record        (snap_host_record),
    .host_snap_record_ready  (host_snap_record_ready)
  );

  mnm_acqcorr u_acqcorr (
    .acq_clk                  (acq_clk),
    .acq_rst_n                (pwr_acq_rst_n),
    .acqctl_acqcorr_pass      (acqctl_acqcorr_pass),
    .acqcorr_acqctl_pass_ready(acqcorr_acqctl_pass_ready_raw),
    .acqctl_acqcorr_abort     (acqctl_acqcorr_abort),
    .acqctl_acqcorr_abort_mask(acqctl_acqcorr_abort_mask),
    .snap_acqcorr_sample      (snap_acqcorr_sample),
    .acqcorr_snap_ready       (acqcorr_snap_ready_raw),
    .acqcorr_acqctl_drain     (acqcorr_acqctl_drain_raw),
    .acqcorr_acqctl_idle      (acqcorr_acqctl_idle_raw)
  );

  // ACQ domain outputs
  mnm_iso_clamp #(
    .WIDTH      ($bits(acq_drain_t)),
    .CLAMP_VALUE('0)
  ) u_acq_drain_iso (
    .iso_en(acq_iso_en),
    .iso_d (acqcorr_acqctl_drain_raw),
    .iso_q (acqcorr_acqctl_drain)
  );

  mnm_iso_clamp #(
    .WIDTH      (2),
    .CLAMP_VALUE(2'b00)
  ) u_acq_ready_iso (
    .iso_en(acq_iso_en),
    .iso_d ({acqcorr_acqctl_pass_ready_raw, acqcorr_snap_ready_raw}),
    .iso_q ({acqcorr_acqctl_pass_ready, acqcorr_snap_ready})
  );

  mnm_iso_clamp #(
    .WIDTH      (1),
    .CLAMP_VALUE(1'b1)
  ) u_acq_idle_iso (
    .iso_en(acq_iso_en),
    .iso_d (acqcorr_acqctl_idle_raw),
    .iso_q (acqcorr_acqctl_idle)
  );

  mnm_acqctl u_acqctl (
    .core_clk                 (core_clk),
    .core_rst_n               (core_rst_sync_n),
    .host_acq_job             (host_acq_job),
    .host_acq_push            (host_acq_push),
    .acq_host_full            (acq_host_full),
    .post_acq_job             (post_acq_job),
    .acq_post_job_ready       (acq_post_job_ready),
    .host_acq_abort           (host_acq_abort),
    .host_acq_flush           (host_acq_flush),
    .host_acq_capture_abort   (host_acq_capture_abort),
    .host_acq_capture         (host_acq_capture),
    .host_snap_cfg            (host_snap_cfg),
    .acq_host_capture_refuse  (acq_host_capture_refuse),
    .acq_host_status          (acq_host_status),
    .acqctl_acqcorr_pass      (acqctl_acqcorr_pass),
    .acqcorr_acqctl_pass_ready(acqcorr_acqctl_pass_ready),
    .acqctl_acqcorr_abort     (acqctl_acqcorr_abort),
    .acqctl_acqcorr_abort_mask(acqctl_acqcorr_abort_mask),
    .acqcorr_acqctl_drain     (acqcorr_acqctl_drain),
    .acqcorr_acqctl_idle      (acqcorr_acqctl_idle),
    .acqctl_snap_capture      (acqctl_snap_capture),
    .acqctl_snap_abort        (acqctl_snap_abort),
    .snap_acqctl_status       (snap_acqctl_status),
    .acqctl_snap_replay       (acqctl_snap_replay),
    .snap_acqctl_replay_ready (snap_acqctl_replay_ready),
    .acqctl_snap_flush        (acqctl_snap_flush),
    .acqctl_snap_hold         (acqctl_snap_hold),
    .acqctl_pwr_acq_want      (acqctl_pwr_acq_want),
    .pwr_acq_ready            (pwr_acq_ready),
    .pwr_acq_stop             (pwr_acq_stop),
    .acqctl_pwr_idle          (acqctl_pwr_idle),
    .acq_host_record          (acq_host_record),
    .host_acq_record_ready    (host_acq_record_ready)
  );

  // ---------------------------------------------------------------------------
  // Tracking
  // ---------------------------------------------------------------------------
  mnm_codegen u_codegen0 (
    .eng_clk            (eng0_clk),
    .rst_n              (core_rst_sync_n),
    .trkeng_codegen_ctrl(trkeng_codegen_ctrl[0]),
    .codegen_trkeng_out (codegen_trkeng_out[0])
  );

  mnm_codegen u_codegen1 (
    .eng_clk            (eng1_clk),
    .rst_n              (core_rst_sync_n),
    .trkeng_codegen_ctrl(trkeng_codegen_ctrl[1]),
    .codegen_trkeng_out (codegen_trkeng_out[1])
  );

  mnm_trkeng u_trkeng (
    .core_clk           (core_clk),
    .eng0_clk           (eng0_clk),
    .eng1_clk           (eng1_clk),
    .core_rst_n         (core_rst_sync_n),
    .fe_trk_sample      (fe_trk_sample),
    .fe_trk_index       (fe_trk_index),
    .tbase_rxtime       (tbase_rxtime),
    .tbase_trk_latch    (tbase_trk_latch),
    .host_trk_commit    (host_trk_commit),
    .trk_host_status    (trk_host_status),
    .trk_loop_dump      (trk_loop_dump),
    .loop_trk_update    (loop_trk_update),
    .trk_tbase_report   (trk_tbase_report),
    .trk_tbase_mask     (trk_tbase_mask),
    .trk_pwr_eng_busy   (trk_pwr_eng_busy),
    .pwr_trk_sleep      (pwr_trk_sleep),
    .trk_pwr_sleep      (trk_pwr_sleep),
    .trk_loop_prop      (trk_loop_prop),
    .loop_trk_prop      (loop_trk_prop),
    .trk_tbase_prop     (trk_tbase_prop),
    .trkeng_codegen_ctrl(trkeng_codegen_ctrl),
    .codegen_trkeng_out (codegen_trkeng_out)
  );

  // ---------------------------------------------------------------------------
  // Loops
  // ---------------------------------------------------------------------------
  mnm_loop u_loop (
    .core_clk              (core_clk),
    .loop_clk              (loop_clk),
    .core_rst_n            (core_rst_sync_n),
    .trk_loop_dump         (trk_loop_dump),
    .trk_loop_mask         (trk_tbase_mask),
    .loop_trk_update       (loop_trk_update),
    .host_loop_cfg         (host_loop_cfg),
    .loop_post_result      (loop_post_result),
    .post_loop_bits        (post_loop_bits),
    .loop_status           (loop_status),
    .loop_pwr_busy         (loop_pwr_busy),
    .loop_host_record      (loop_host_record),
    .host_loop_record_ready(host_loop_record_ready),
    .trk_loop_prop         (trk_loop_prop),
    .loop_trk_prop         (loop_trk_prop),
    .loop_post_prop        (loop_post_prop),
    .post_loop_prop_done   (post_loop_prop_done),
    .post_loop_idle        (post_loop_idle),
    .post_loop_partial_done(post_loop_partial_done),
    .trk_pwr_sleep         (trk_pwr_sleep),
    .loop_post_drained     (loop_post_drained),
    .loop_pwr_idle         (loop_pwr_idle)
  );

  mnm_loop_post u_loop_post (
    .core_clk              (core_clk),
    .core_rst_n            (core_rst_sync_n),
    .loop_post_result      (loop_post_result),
    .post_loop_bits        (post_loop_bits),
    .trk_post_mask         (trk_tbase_mask),
    .post_tbase_sync       (post_tbase_sync),
    .host_trk_commit       (host_trk_commit),
    .host_post_cfg         (host_post_cfg),
    .post_host_status      (post_host_status),
    .post_host_record      (post_host_record),
    .host_post_record_ready(host_post_record_ready),
    .post_acq_job          (post_acq_job),
    .acq_post_job_ready    (acq_post_job_ready),
    .loop_post_prop        (loop_post_prop),
    .post_loop_prop_done   (post_loop_prop_done),
    .trk_pwr_sleep         (trk_pwr_sleep),
    .loop_post_drained     (loop_post_drained),
    .post_loop_idle        (post_loop_idle),
    .post_loop_partial_done(post_loop_partial_done)
  );

  // ---------------------------------------------------------------------------
  // Host interface
  // ---------------------------------------------------------------------------
  mnm_host u_host (
    .core_clk               (core_clk),
    .core_rst_n             (core_rst_sync_n),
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
    .bid                    (bid),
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
    .loop_host_record       (loop_host_record),
    .host_loop_record_ready (host_loop_record_ready),
    .tbase_host_record      (tbase_host_record),
    .host_tbase_record_ready(host_tbase_record_ready),
    .acq_host_record        (acq_host_record),
    .host_acq_record_ready  (host_acq_record_ready),
    .snap_host_record       (snap_host_record),
    .host_snap_record_ready (host_snap_record_ready),
    .post_host_record       (post_host_record),
    .host_post_record_ready (host_post_record_ready)
  );

endmodule
