// =============================================================================
// mnm_trkeng_fv_dut.svh : tracking engines and jump engines for the proofs
// =============================================================================

// Included in the body of both proof wrappers, whose ports it connects

  // ===========================================================================
  // Design under test
  // ===========================================================================
  trk_status_t                         trk_host_status;
  dump_t                               trk_loop_dump      [NUM_ENGINES];
  block_report_t                       trk_tbase_report   [NUM_ENGINES];
  block_mask_t                         trk_tbase_mask;
  sleep_trk_status_t                   trk_pwr_sleep;
  prop_req_t                           trk_loop_prop;
  prop_report_t                        trk_tbase_prop;
  codegen_ctrl_t                       trkeng_codegen_ctrl[NUM_ENGINES];
  codegen_out_t                        codegen_trkeng_out [NUM_ENGINES];
  logic              [NUM_ENGINES-1:0] busy;

  // Both engine clocks run ungated, so the clock gate is left out
  mnm_trkeng #(
      .CHANNELS(CHANNELS)
  ) u_trkeng (
      .core_clk           (clk),
      .eng0_clk           (clk),
      .eng1_clk           (clk),
      .core_rst_n         (rst_n),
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
      .trk_pwr_eng_busy   (busy),
      .pwr_trk_sleep      (pwr_trk_sleep),
      .trk_pwr_sleep      (trk_pwr_sleep),
      .trk_loop_prop      (trk_loop_prop),
      .loop_trk_prop      (loop_trk_prop),
      .trk_tbase_prop     (trk_tbase_prop),
      .trkeng_codegen_ctrl(trkeng_codegen_ctrl),
      .codegen_trkeng_out (codegen_trkeng_out)
  );

  // The code NCO answers with free values, which covers every epoch timing,
  // and the shipped jump engine gives the jump its own duration.
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_codegen
    logic                  jump_busy;
    lfsr_t                 jump_g1;
    lfsr_t                 jump_g2;
    logic  [HISTORY_W-1:0] jump_history;

    mnm_codegen_jump u_jump (
        .eng_clk     (clk),
        .rst_n       (rst_n),
        .jump_start  (trkeng_codegen_ctrl[engine].jump_start),
        .jump_chip   (trkeng_codegen_ctrl[engine].jump_chip),
        .jump_g2_init(trkeng_codegen_ctrl[engine].jump_g2_init),
        .jump_busy   (jump_busy),
        .jump_g1     (jump_g1),
        .jump_g2     (jump_g2),
        .jump_history(jump_history)
    );

    always_comb begin
      codegen_trkeng_out[engine]              = env_codegen_out[engine];
      codegen_trkeng_out[engine].jump_busy    = jump_busy;
      codegen_trkeng_out[engine].jump_g1      = jump_g1;
      codegen_trkeng_out[engine].jump_g2      = jump_g2;
      codegen_trkeng_out[engine].jump_history = jump_history;
    end
  end
