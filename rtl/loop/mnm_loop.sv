// =============================================================================
// mnm_loop.sv : dump store, discriminators and loop filters
// =============================================================================

module mnm_loop
  import mnm_pkg::*;
  import mnm_loop_pkg::*;
(
    input  logic         core_clk,
    input  logic         loop_clk,
    input  logic         core_rst_n,
    input  dump_t        trk_loop_dump         [NUM_ENGINES],
    input  block_mask_t  trk_loop_mask,
    output loop_update_t loop_trk_update,
    input  loop_cfg_t    host_loop_cfg,
    output loop_result_t loop_post_result,
    input  bit_state_t   post_loop_bits,
    output loop_status_t loop_status,
    output logic         loop_pwr_busy,
    output record_req_t  loop_host_record,
    input  logic         host_loop_record_ready
);

  logic                                     store_wr_en;
  logic         [         STORE_ADDR_W-1:0] store_wr_addr;
  logic         [                     31:0] store_wr_data;
  logic                                     store_rd_en;
  logic         [         STORE_ADDR_W-1:0] store_rd_addr;
  logic         [                     31:0] store_rd_data;

  logic                                     capture_push;
  channel_t                                 capture_channel;
  logic                                     queue_push;
  logic                                     queue_wr_ready;
  logic                                     queue_valid;
  logic                                     queue_pop;
  channel_t                                 queue_channel;
  logic         [$clog2(QUEUE_DEPTH+1)-1:0] unused_queue_level;

  dp_ctrl_t                                 dp_ctrl;
  dp_operands_t                             dp_operands;
  dp_results_t                              dp_results;

  // ---------------------------------------------------------------------------
  // Dump store
  // ---------------------------------------------------------------------------
  mnm_loop_capture u_capture (
      .core_clk     (core_clk),
      .core_rst_n   (core_rst_n),
      .trk_loop_dump(trk_loop_dump),
      .store_wr_en  (store_wr_en),
      .store_wr_addr(store_wr_addr),
      .store_wr_data(store_wr_data),
      .queue_push   (capture_push),
      .queue_channel(capture_channel)
  );

  mnm_ram_2p #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(32)
  ) u_store (
      .clk    (core_clk),
      .rd_en  (store_rd_en),
      .rd_addr(store_rd_addr),
      .rd_data(store_rd_data),
      .wr_en  (store_wr_en),
      .wr_addr(store_wr_addr),
      .wr_data(store_wr_data)
  );

  // One entry per channel at most, so the queue cannot fill
  assign queue_push = capture_push && queue_wr_ready;

  mnm_sync_fifo #(
      .WIDTH(CHANNEL_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk     (core_clk),
      .rst_n   (core_rst_n),
      .wr_valid(queue_push),
      .wr_ready(queue_wr_ready),
      .wr_data (capture_channel),
      .rd_valid(queue_valid),
      .rd_ready(queue_pop),
      .rd_data (queue_channel),
      .level   (unused_queue_level)
  );

  // ---------------------------------------------------------------------------
  // Sequencer and records
  // ---------------------------------------------------------------------------
  mnm_loop_seq u_seq (
      .core_clk              (core_clk),
      .core_rst_n            (core_rst_n),
      .queue_valid           (queue_valid),
      .queue_channel         (queue_channel),
      .queue_pop             (queue_pop),
      .store_rd_en           (store_rd_en),
      .store_rd_addr         (store_rd_addr),
      .store_rd_data         (store_rd_data),
      .dp_ctrl               (dp_ctrl),
      .dp_operands           (dp_operands),
      .dp_results            (dp_results),
      .loop_pwr_busy         (loop_pwr_busy),
      .host_loop_cfg         (host_loop_cfg),
      .post_loop_bits        (post_loop_bits),
      .loop_trk_update       (loop_trk_update),
      .result                (loop_post_result),
      .loop_host_record      (loop_host_record),
      .host_loop_record_ready(host_loop_record_ready)
  );

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  mnm_loop_datapath u_datapath (
      .core_clk   (core_clk),
      .core_rst_n (core_rst_n),
      .loop_clk   (loop_clk),
      .dp_ctrl    (dp_ctrl),
      .dp_operands(dp_operands),
      .dp_results (dp_results)
  );

  // ---------------------------------------------------------------------------
  // Channel status
  // ---------------------------------------------------------------------------
  mnm_loop_status u_status (
      .core_clk     (core_clk),
      .core_rst_n   (core_rst_n),
      .result       (loop_post_result),
      .trk_loop_mask(trk_loop_mask),
      .loop_status  (loop_status)
  );

endmodule
