// =============================================================================
// mnm_trkeng.sv : two time-shared tracking engines
// =============================================================================

module mnm_trkeng
  import mnm_pkg::*;
  import mnm_trk_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input  logic                                core_clk,
    input  logic                                eng0_clk,
    input  logic                                eng1_clk,
    input  logic                                core_rst_n,
    input  sample_strobe_t                      fe_trk_sample,
    input  logic              [   RXTIME_W-3:0] fe_trk_index,
    input  rxtime_t                             tbase_rxtime,
    input  latch_t                              tbase_trk_latch,
    input  commit_req_t                         host_trk_commit,
    output trk_status_t                         trk_host_status,
    output dump_t                               trk_loop_dump      [NUM_ENGINES],
    input  loop_update_t                        loop_trk_update,
    output block_report_t                       trk_tbase_report   [NUM_ENGINES],
    output block_mask_t                         trk_tbase_mask,
    output logic              [NUM_ENGINES-1:0] trk_pwr_eng_busy,
    input  sleep_trk_ctrl_t                     pwr_trk_sleep,
    output sleep_trk_status_t                   trk_pwr_sleep,
    output prop_req_t                           trk_loop_prop,
    input  prop_rsp_t                           loop_trk_prop,
    output prop_report_t                        trk_tbase_prop,
    output codegen_ctrl_t                       trkeng_codegen_ctrl[NUM_ENGINES],
    input  codegen_out_t                        codegen_trkeng_out [NUM_ENGINES]
);

  logic                                  eng_clk                 [NUM_ENGINES];

  // Schedule and commits
  logic                                  sched_ctl_start;
  block_t                                sched_ctl_block;
  logic            [       CHANNELS-1:0] sched_ctl_mask          [NUM_ENGINES];
  logic                                  sched_ctl_take          [NUM_ENGINES];
  commit_kind_e                          sched_ctl_kind;
  channel_shadow_t                       sched_ctl_shadow;
  fetch_info_t                           sched_ctl_info;
  /* verilator lint_off UNUSEDSIGNAL */
  // Protocol flags, read only by the bound checker
  logic                                  sched_update_late;
  logic                                  sched_update_overwrite;
  logic                                  sched_commit_dropped;
  /* verilator lint_on UNUSEDSIGNAL */

  // Context RAM
  logic                                  ctl_arb_rd_req          [NUM_ENGINES];
  ctx_addr_t                             ctl_arb_rd_addr         [NUM_ENGINES];
  logic                                  arb_ctl_rd_grant        [NUM_ENGINES];
  logic            [         WORD_W-1:0] arb_ctl_rd_data;
  logic                                  ctl_arb_wr_req          [NUM_ENGINES];
  ctx_addr_t                             ctl_arb_wr_addr         [NUM_ENGINES];
  logic            [         WORD_W-1:0] ctl_arb_wr_data         [NUM_ENGINES];
  logic                                  arb_ctl_wr_grant        [NUM_ENGINES];
  logic                                  arb_sched_fetch_start;
  logic                                  arb_sched_fetch_engine;
  channel_t                              arb_sched_fetch_channel;

  // Stop and propagation
  logic                                  prop_sched_skip;
  logic                                  prop_sched_lookup;
  channel_t                              prop_sched_channel;
  logic            [UPDATE_TARGET_W-1:0] prop_sched_stop_block;
  logic                                  sched_prop_boundary;
  block_t                                sched_prop_block;
  logic            [       CHANNELS-1:0] sched_prop_enabled;
  fetch_info_t                           sched_prop_info;
  logic            [    NUM_ENGINES-1:0] ctl_prop_idle;
  logic                                  prop_arb_rd_req;
  ctx_addr_t                             prop_arb_rd_addr;
  logic                                  arb_prop_rd_grant;
  logic                                  prop_arb_wr_req;
  ctx_addr_t                             prop_arb_wr_addr;
  logic            [         WORD_W-1:0] prop_arb_wr_data;
  logic                                  arb_prop_wr_grant;

  // Block store and datapaths
  logic                                  ctl_store_buffer        [NUM_ENGINES];
  logic            [    BLOCK_POS_W-1:0] ctl_store_position      [NUM_ENGINES];
  sample_t                               store_ctl_sample        [NUM_ENGINES];
  dp_ctrl_t                              ctl_dp_ctrl             [NUM_ENGINES];
  dp_out_t                               dp_ctl_out              [NUM_ENGINES];

  assign eng_clk[0] = eng0_clk;
  assign eng_clk[1] = eng1_clk;

  // ---------------------------------------------------------------------------
  // Block store
  // ---------------------------------------------------------------------------
  mnm_trkeng_store u_store (
      .core_clk          (core_clk),
      .fe_trk_sample     (fe_trk_sample),
      .fe_trk_buffer     (fe_trk_index[BLOCK_POS_W]),
      .fe_trk_position   (fe_trk_index[BLOCK_POS_W-1:0]),
      .ctl_store_buffer  (ctl_store_buffer),
      .ctl_store_position(ctl_store_position),
      .store_ctl_sample  (store_ctl_sample)
  );

  // ---------------------------------------------------------------------------
  // Scheduler, commits and loop updates
  // ---------------------------------------------------------------------------
  mnm_trkeng_sched #(
      .CHANNELS(CHANNELS)
  ) u_sched (
      .core_clk               (core_clk),
      .core_rst_n             (core_rst_n),
      .fe_trk_valid           (fe_trk_sample.valid),
      .fe_trk_index           (fe_trk_index),
      .host_trk_commit        (host_trk_commit),
      .trk_host_status        (trk_host_status),
      .loop_trk_update        (loop_trk_update),
      .trk_tbase_mask         (trk_tbase_mask),
      .sched_ctl_start        (sched_ctl_start),
      .sched_ctl_block        (sched_ctl_block),
      .sched_ctl_mask         (sched_ctl_mask),
      .arb_sched_fetch_start  (arb_sched_fetch_start),
      .arb_sched_fetch_engine (arb_sched_fetch_engine),
      .arb_sched_fetch_channel(arb_sched_fetch_channel),
      .sched_ctl_take         (sched_ctl_take),
      .sched_ctl_kind         (sched_ctl_kind),
      .sched_ctl_shadow       (sched_ctl_shadow),
      .sched_ctl_info         (sched_ctl_info),
      .sched_update_late      (sched_update_late),
      .sched_update_overwrite (sched_update_overwrite),
      .sched_commit_dropped   (sched_commit_dropped),
      .prop_sched_skip        (prop_sched_skip),
      .prop_sched_lookup      (prop_sched_lookup),
      .prop_sched_channel     (prop_sched_channel),
      .prop_sched_stop_block  (prop_sched_stop_block),
      .sched_prop_boundary    (sched_prop_boundary),
      .sched_prop_block       (sched_prop_block),
      .sched_prop_enabled     (sched_prop_enabled),
      .sched_prop_info        (sched_prop_info)
  );

  // ---------------------------------------------------------------------------
  // Stop, propagation and resume
  // ---------------------------------------------------------------------------
  mnm_trkeng_prop #(
      .CHANNELS(CHANNELS)
  ) u_prop (
      .core_clk             (core_clk),
      .core_rst_n           (core_rst_n),
      .pwr_trk_sleep        (pwr_trk_sleep),
      .trk_pwr_sleep        (trk_pwr_sleep),
      .sched_prop_block     (sched_prop_block),
      .sched_prop_enabled   (sched_prop_enabled),
      .sched_prop_info      (sched_prop_info),
      .prop_sched_skip      (prop_sched_skip),
      .prop_sched_lookup    (prop_sched_lookup),
      .prop_sched_channel   (prop_sched_channel),
      .prop_sched_stop_block(prop_sched_stop_block),
      .sched_prop_boundary  (sched_prop_boundary),
      .ctl_prop_idle        (ctl_prop_idle),
      .prop_arb_rd_req      (prop_arb_rd_req),
      .prop_arb_rd_addr     (prop_arb_rd_addr),
      .arb_prop_rd_grant    (arb_prop_rd_grant),
      .arb_prop_rd_data     (arb_ctl_rd_data),
      .prop_arb_wr_req      (prop_arb_wr_req),
      .prop_arb_wr_addr     (prop_arb_wr_addr),
      .prop_arb_wr_data     (prop_arb_wr_data),
      .arb_prop_wr_grant    (arb_prop_wr_grant),
      .trk_loop_prop        (trk_loop_prop),
      .loop_trk_prop        (loop_trk_prop),
      .trk_tbase_prop       (trk_tbase_prop)
  );

  // ---------------------------------------------------------------------------
  // Context RAM
  // ---------------------------------------------------------------------------
  mnm_trkeng_ctxarb u_ctxarb (
      .core_clk               (core_clk),
      .core_rst_n             (core_rst_n),
      .ctl_arb_rd_req         (ctl_arb_rd_req),
      .ctl_arb_rd_addr        (ctl_arb_rd_addr),
      .arb_ctl_rd_grant       (arb_ctl_rd_grant),
      .arb_ctl_rd_data        (arb_ctl_rd_data),
      .ctl_arb_wr_req         (ctl_arb_wr_req),
      .ctl_arb_wr_addr        (ctl_arb_wr_addr),
      .ctl_arb_wr_data        (ctl_arb_wr_data),
      .arb_ctl_wr_grant       (arb_ctl_wr_grant),
      .prop_arb_rd_req        (prop_arb_rd_req),
      .prop_arb_rd_addr       (prop_arb_rd_addr),
      .arb_prop_rd_grant      (arb_prop_rd_grant),
      .prop_arb_wr_req        (prop_arb_wr_req),
      .prop_arb_wr_addr       (prop_arb_wr_addr),
      .prop_arb_wr_data       (prop_arb_wr_data),
      .arb_prop_wr_grant      (arb_prop_wr_grant),
      .arb_sched_fetch_start  (arb_sched_fetch_start),
      .arb_sched_fetch_engine (arb_sched_fetch_engine),
      .arb_sched_fetch_channel(arb_sched_fetch_channel)
  );

  // ---------------------------------------------------------------------------
  // Engines
  // ---------------------------------------------------------------------------
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    mnm_trkeng_ctl #(
        .CHANNELS(CHANNELS)
    ) u_ctl (
        .core_clk           (core_clk),
        .core_rst_n         (core_rst_n),
        .sched_ctl_start    (sched_ctl_start),
        .sched_ctl_block    (sched_ctl_block),
        .sched_ctl_mask     (sched_ctl_mask[engine]),
        .tbase_trk_latch    (tbase_trk_latch),
        .sched_ctl_take     (sched_ctl_take[engine]),
        .sched_ctl_kind     (sched_ctl_kind),
        .sched_ctl_shadow   (sched_ctl_shadow),
        .sched_ctl_info     (sched_ctl_info),
        .ctl_arb_rd_req     (ctl_arb_rd_req[engine]),
        .ctl_arb_rd_addr    (ctl_arb_rd_addr[engine]),
        .arb_ctl_rd_grant   (arb_ctl_rd_grant[engine]),
        .arb_ctl_rd_data    (arb_ctl_rd_data),
        .ctl_arb_wr_req     (ctl_arb_wr_req[engine]),
        .ctl_arb_wr_addr    (ctl_arb_wr_addr[engine]),
        .ctl_arb_wr_data    (ctl_arb_wr_data[engine]),
        .arb_ctl_wr_grant   (arb_ctl_wr_grant[engine]),
        .ctl_store_buffer   (ctl_store_buffer[engine]),
        .ctl_store_position (ctl_store_position[engine]),
        .store_ctl_sample   (store_ctl_sample[engine]),
        .ctl_dp_ctrl        (ctl_dp_ctrl[engine]),
        .dp_ctl_out         (dp_ctl_out[engine]),
        .trkeng_codegen_ctrl(trkeng_codegen_ctrl[engine]),
        .codegen_trkeng_out (codegen_trkeng_out[engine]),
        .trk_loop_dump      (trk_loop_dump[engine]),
        .trk_tbase_report   (trk_tbase_report[engine]),
        .trk_pwr_eng_busy   (trk_pwr_eng_busy[engine]),
        .ctl_prop_idle      (ctl_prop_idle[engine])
    );

    mnm_trkeng_dp u_dp (
        .eng_clk    (eng_clk[engine]),
        .ctl_dp_ctrl(ctl_dp_ctrl[engine]),
        .dp_ctl_out (dp_ctl_out[engine])
    );
  end

  // Receiver time is unused, blocks follow the sample index
  logic unused_rxtime;
  assign unused_rxtime = ^tbase_rxtime;

endmodule
