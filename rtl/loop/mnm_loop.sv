// =============================================================================
// mnm_loop.sv : dump store, discriminators and loop filters
// =============================================================================

module mnm_loop
  import mnm_pkg::*;
  import mnm_loop_pkg::*;
(
    input  logic              core_clk,
    input  logic              loop_clk,
    input  logic              core_rst_n,
    input  dump_t             trk_loop_dump         [NUM_ENGINES],
    input  block_mask_t       trk_loop_mask,
    output loop_update_t      loop_trk_update,
    input  loop_cfg_t         host_loop_cfg,
    output loop_result_t      loop_post_result,
    input  bit_state_t        post_loop_bits,
    output loop_status_t      loop_status,
    output logic              loop_pwr_busy,
    output record_req_t       loop_host_record,
    input  logic              host_loop_record_ready,
    input  prop_req_t         trk_loop_prop,
    output prop_rsp_t         loop_trk_prop,
    output prop_post_t        loop_post_prop,
    input  logic              post_loop_prop_done,
    input  logic              post_loop_idle,
    input  logic              post_loop_partial_done,
    input  sleep_trk_status_t trk_pwr_sleep,
    output logic              loop_post_drained,
    output logic              loop_pwr_idle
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

  logic                                     capture_busy;
  logic                                     seq_busy;
  logic                                     prop_busy;
  logic                                     seq_pwr_busy;
  logic                                     prop_clock_request;
  logic         [         NUM_CHANNELS-1:0] state_valid;
  logic                                     prop_state_read;
  logic         [         STATE_ADDR_W-1:0] prop_state_addr;
  logic         [                     31:0] prop_state_rdata;
  logic                                     dump_strobe;
  logic                                     idle_q;
  logic                                     dumps_done;
  logic                                     post_idle;
  logic                                     drained_q;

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
      .queue_channel(capture_channel),
      .busy         (capture_busy)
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
      .loop_pwr_busy         (seq_pwr_busy),
      .host_loop_cfg         (host_loop_cfg),
      .post_loop_bits        (post_loop_bits),
      .loop_trk_update       (loop_trk_update),
      .result                (loop_post_result),
      .loop_post_prop        (loop_post_prop),
      .busy                  (seq_busy),
      .state_valid           (state_valid),
      .loop_host_record      (loop_host_record),
      .host_loop_record_ready(host_loop_record_ready)
  );

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  mnm_loop_datapath u_datapath (
      .core_clk        (core_clk),
      .core_rst_n      (core_rst_n),
      .loop_clk        (loop_clk),
      .dp_ctrl         (dp_ctrl),
      .dp_operands     (dp_operands),
      .dp_results      (dp_results),
      .prop_state_read (prop_state_read),
      .prop_state_addr (prop_state_addr),
      .prop_state_rdata(prop_state_rdata)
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

  // ---------------------------------------------------------------------------
  // Propagation
  // ---------------------------------------------------------------------------
  mnm_loop_prop u_prop (
      .core_clk           (core_clk),
      .core_rst_n         (core_rst_n),
      .trk_loop_prop      (trk_loop_prop),
      .loop_trk_prop      (loop_trk_prop),
      .loop_post_prop     (loop_post_prop),
      .post_loop_prop_done(post_loop_prop_done),
      .code_aid           (host_loop_cfg.code_aid),
      .state_valid        (state_valid),
      .state_read         (prop_state_read),
      .state_addr         (prop_state_addr),
      .state_rdata        (prop_state_rdata),
      .clock_request      (prop_clock_request),
      .busy               (prop_busy)
  );

  assign loop_pwr_busy = seq_pwr_busy || prop_clock_request;

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------
  // A dump strobe clears idle in the next cycle, before it reaches the store
  always_comb begin
    dump_strobe = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      dump_strobe = dump_strobe || trk_loop_dump[e].valid;
    end
  end

  // No dump is left for the bit and lock stage once drained is high
  assign dumps_done = !dump_strobe && !capture_busy && !queue_valid && !seq_busy &&
      !loop_trk_update.valid && !loop_post_result.valid;

  // The partial records of a stop are due from the cycle held rises
  assign post_idle = post_loop_idle && (!trk_pwr_sleep.held || post_loop_partial_done);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      idle_q    <= 1'b0;
      drained_q <= 1'b0;
    end else begin
      idle_q    <= dumps_done && !prop_busy && !trk_loop_prop.valid && post_idle;
      drained_q <= dumps_done;
    end
  end

  assign loop_pwr_idle     = idle_q;
  assign loop_post_drained = drained_q;

  // Only held is needed
  logic unused_sleep;
  assign unused_sleep = ^{trk_pwr_sleep.stop_block, trk_pwr_sleep.done};

endmodule
