// =============================================================================
// mnm_loop_chk.sv : dump store, queue, record and clock checks
// =============================================================================

module mnm_loop_chk
  import mnm_pkg::*;
  import mnm_loop_pkg::*;
(
    input logic                            core_clk,
    input logic                            core_rst_n,
    input dump_t                           trk_loop_dump         [NUM_ENGINES],
    input block_mask_t                     trk_loop_mask,
    input loop_update_t                    loop_trk_update,
    input loop_result_t                    loop_post_result,
    input logic                            loop_pwr_busy,
    input record_req_t                     loop_host_record,
    input logic                            host_loop_record_ready,
    input logic                            store_wr_en,
    input logic         [STORE_ADDR_W-1:0] store_wr_addr,
    input logic                            store_rd_en,
    input logic         [STORE_ADDR_W-1:0] store_rd_addr,
    input logic                            capture_push,
    input channel_t                        capture_channel,
    input logic                            queue_wr_ready,
    input logic                            queue_pop,
    input channel_t                        queue_channel,
    input dp_ctrl_t                        dp_ctrl,
    input prop_req_t                       trk_loop_prop,
    input prop_rsp_t                       loop_trk_prop,
    input prop_post_t                      loop_post_prop,
    input logic                            post_loop_prop_done,
    input logic                            loop_pwr_idle,
    input logic                            loop_post_drained,
    input logic                            prop_state_read
);

  localparam int unsigned DUMP_SPACING = BLOCK_SAMPLES;
  localparam int unsigned DUMP_CYCLE_LIMIT = 320;
  localparam logic [STORE_WORD_W-1:0] LAST_WORD = STORE_WORD_W'(SLOT_USED_WORDS - 1);
  localparam int unsigned PROP_CYCLE_LIMIT = 160;

  logic        [NUM_CHANNELS-1:0] slot_pending_q;
  logic        [NUM_CHANNELS-1:0] queued_q;
  logic        [NUM_CHANNELS-1:0] disc_due_q;
  logic        [       GEN_W-1:0] disc_gen_q      [NUM_CHANNELS];
  int unsigned                    dump_age_q      [ NUM_ENGINES];

  channel_t                       write_channel;
  channel_t                       read_channel;
  logic                           slot_start;
  logic                           slot_done;
  logic                           record_taken;
  logic        [             7:0] record_type;
  channel_t                       record_channel;
  logic        [       GEN_W-1:0] record_gen;
  logic                           datapath_active;

  assign write_channel = store_wr_addr[STORE_ADDR_W-1-:CHANNEL_W];
  assign read_channel = store_rd_addr[STORE_ADDR_W-1-:CHANNEL_W];
  assign slot_start = store_wr_en && store_wr_addr[STORE_WORD_W-1:0] == '0;
  assign slot_done = store_rd_en && store_rd_addr[STORE_WORD_W-1:0] == LAST_WORD;
  assign record_taken = loop_host_record.valid && host_loop_record_ready;
  assign record_type = loop_host_record.record[7:0];
  assign record_channel = loop_host_record.record[SLOT_CHANNEL_LSB+:CHANNEL_W];
  assign record_gen = loop_host_record.record[SLOT_GEN_LSB+:GEN_W];

  assign datapath_active = dp_ctrl.state_read || dp_ctrl.state_write || dp_ctrl.state_capture
      || dp_ctrl.fll_check || dp_ctrl.mac_issue || dp_ctrl.mac_multiply || dp_ctrl.mac_accumulate
      || dp_ctrl.norm_find || dp_ctrl.norm_shift || dp_ctrl.cordic_load || dp_ctrl.cordic_step
      || dp_ctrl.cordic_save != SAVE_NONE || dp_ctrl.div_setup || dp_ctrl.div_step
      || dp_ctrl.div_finish || dp_ctrl.filter_issue;

  logic processing_valid_q;
  block_t processing_block_q;
  int unsigned dump_cycles_q;

  logic unused_inputs;
  assign unused_inputs = ^{
    loop_trk_update, dp_ctrl, trk_loop_mask.channels, loop_post_result, trk_loop_prop, loop_post_prop
  };

  // Cycles since the loop took its current dump from the queue
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      dump_cycles_q <= 0;
    end else if (queue_pop) begin
      dump_cycles_q <= 1;
    end else begin
      dump_cycles_q <= dump_cycles_q + 1;
    end
  end

  // Block whose processing the engines have started last
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      processing_valid_q <= 1'b0;
      processing_block_q <= '0;
    end else if (trk_loop_mask.valid) begin
      processing_valid_q <= 1'b1;
      processing_block_q <= trk_loop_mask.block;
    end
  end

  // ---------------------------------------------------------------------------
  // Tracking state
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      slot_pending_q <= '0;
      queued_q       <= '0;
      disc_due_q     <= '0;
    end else begin
      if (slot_done) begin
        slot_pending_q[read_channel] <= 1'b0;
      end
      if (slot_start) begin
        slot_pending_q[write_channel] <= 1'b1;
      end
      if (queue_pop) begin
        queued_q[queue_channel] <= 1'b0;
      end
      if (capture_push) begin
        queued_q[capture_channel] <= 1'b1;
      end
      if (record_taken && record_type == REC_DUMP) begin
        disc_due_q[record_channel] <= 1'b1;
        disc_gen_q[record_channel] <= record_gen;
      end
      if (record_taken && record_type == REC_DISC) begin
        disc_due_q[record_channel] <= 1'b0;
      end
    end
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        dump_age_q[e] <= DUMP_SPACING;
      end else if (trk_loop_dump[e].valid) begin
        dump_age_q[e] <= 1;
      end else if (dump_age_q[e] < DUMP_SPACING) begin
        dump_age_q[e] <= dump_age_q[e] + 1;
      end
    end

    a_engine_rate :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        trk_loop_dump[e].valid |-> dump_age_q[e] >= DUMP_SPACING)
    else $error("%m: engine %0d dumped twice within %0d cycles", e, DUMP_SPACING);
  end

  // ---------------------------------------------------------------------------
  // Dump store and queue
  // ---------------------------------------------------------------------------
  a_slot_not_overwritten :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      slot_start |-> !slot_pending_q[write_channel])
  else $error("%m: slot of channel %0d overwritten before it was read", write_channel);

  a_slot_read_pending :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      store_rd_en |-> slot_pending_q[read_channel])
  else $error("%m: slot of channel %0d read without a dump", read_channel);

  a_queue_not_full :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) capture_push |-> queue_wr_ready)
  else $error("%m: channel queue overflow");

  a_queue_unique :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      capture_push |-> !queued_q[capture_channel])
  else $error("%m: channel %0d queued twice", capture_channel);

  a_pop_queued :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      queue_pop |-> queued_q[queue_channel])
  else $error("%m: popped channel %0d was not queued", queue_channel);

  // ---------------------------------------------------------------------------
  // Record port
  // ---------------------------------------------------------------------------
  a_record_valid_known :
  assert property (@(posedge core_clk) core_rst_n |-> !$isunknown(loop_host_record.valid))
  else $error("%m: record valid unknown");

  a_record_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      loop_host_record.valid && !host_loop_record_ready |=> loop_host_record.valid)
  else $error("%m: record valid dropped before ready");

  a_record_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      loop_host_record.valid && !host_loop_record_ready |=> $stable(
      loop_host_record.record
  ))
  else $error("%m: record changed while waiting for ready");

  a_record_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      loop_host_record.valid |-> !$isunknown(
      loop_host_record.record
  ))
  else $error("%m: record data unknown");

  a_record_ring :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      loop_host_record.valid |-> loop_host_record.ring == RING_MEAS)
  else $error("%m: loop record not for the measurement ring");

  a_record_type :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      loop_host_record.valid |-> record_type == REC_DUMP || record_type == REC_DISC)
  else $error("%m: record type 0x%0h", record_type);

  a_dump_before_disc :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      record_taken && record_type == REC_DISC |->
      disc_due_q[record_channel] && disc_gen_q[record_channel] == record_gen)
  else $error("%m: DISC of channel %0d without its DUMP", record_channel);

  a_disc_after_dump :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      record_taken && record_type == REC_DUMP |-> !disc_due_q[record_channel])
  else $error("%m: DUMP of channel %0d before the DISC of the previous one", record_channel);

  // ---------------------------------------------------------------------------
  // Clock enable and updates
  // ---------------------------------------------------------------------------
  a_busy_known :
  assert property (@(posedge core_clk) core_rst_n |-> !$isunknown(loop_pwr_busy))
  else $error("%m: busy unknown");

  a_datapath_clocked :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) datapath_active |-> $past(
      loop_pwr_busy
  ))
  else $error("%m: datapath enabled without a loop clock request");

  // The update must reach the engines before the fetch for its target block
  a_update_deadline :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      loop_trk_update.valid && processing_valid_q |->
      loop_trk_update.target_block > processing_block_q)
  else
    $error(
        "%m: update of channel %0d for block %0d issued during block %0d",
        loop_trk_update.channel,
        loop_trk_update.target_block,
        processing_block_q
    );

  // A hardware-loop dump waits on no record, so its time is the microprogram
  // alone, which the update delay was chosen for
  a_dump_cycles :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      loop_post_result.valid && !loop_post_result.host_loop |-> dump_cycles_q <= DUMP_CYCLE_LIMIT)
  else $error("%m: dump of channel %0d took %0d cycles", loop_post_result.channel, dump_cycles_q);

  a_update_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      loop_trk_update.valid |-> !$isunknown(
      loop_trk_update
  ))
  else $error("%m: update data unknown");

  // ---------------------------------------------------------------------------
  // Propagation
  // ---------------------------------------------------------------------------
  logic        prop_pending_q;
  channel_t    prop_channel_q;
  int unsigned prop_cycles_q;
  logic        post_pending_q;
  logic        dump_strobe;

  always_comb begin
    dump_strobe = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      dump_strobe = dump_strobe || trk_loop_dump[e].valid;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      prop_pending_q <= 1'b0;
      prop_cycles_q  <= 0;
      post_pending_q <= 1'b0;
    end else begin
      if (trk_loop_prop.valid) begin
        prop_pending_q <= 1'b1;
        prop_cycles_q  <= 1;
      end else if (loop_trk_prop.valid) begin
        prop_pending_q <= 1'b0;
      end else if (prop_pending_q) begin
        prop_cycles_q <= prop_cycles_q + 1;
      end
      if (loop_post_prop.valid) begin
        post_pending_q <= 1'b1;
      end else if (post_loop_prop_done) begin
        post_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (trk_loop_prop.valid) begin
      prop_channel_q <= trk_loop_prop.channel;
    end
  end

  a_idle_known :
  assert property (@(posedge core_clk) core_rst_n |-> !$isunknown(loop_pwr_idle))
  else $error("%m: idle unknown");

  a_idle_drained :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) loop_pwr_idle |-> loop_post_drained)
  else $error("%m: loop idle with a dump still on its way to the bit stage");

  a_prop_known :
  assert property (@(posedge core_clk) core_rst_n |-> !$isunknown(
      trk_loop_prop.valid
  ) && !$isunknown(
      loop_trk_prop.valid
  ))
  else $error("%m: propagation strobe unknown");

  a_prop_single :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      trk_loop_prop.valid |-> !prop_pending_q)
  else $error("%m: propagation request before the answer to the last one");

  a_prop_idle :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      trk_loop_prop.valid |-> loop_pwr_idle)
  else $error("%m: propagation request while the loop is busy");

  a_prop_answer :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      loop_trk_prop.valid |-> prop_pending_q && loop_trk_prop.channel == prop_channel_q)
  else $error("%m: propagation answer for channel %0d without its request", loop_trk_prop.channel);

  a_prop_answer_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      loop_trk_prop.valid |-> !$isunknown(
      loop_trk_prop
  ))
  else $error("%m: propagation answer unknown");

  a_prop_latency :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      prop_pending_q |-> prop_cycles_q <= PROP_CYCLE_LIMIT)
  else $error("%m: propagation of channel %0d past %0d cycles", prop_channel_q, PROP_CYCLE_LIMIT);

  // Tracking is stopped from the stop block to the resume block
  a_prop_no_dump :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      prop_pending_q || trk_loop_prop.valid |-> !dump_strobe)
  else $error("%m: dump during propagation");

  // The propagation unit borrows the state RAM port of the microprogram
  a_prop_state_port :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      prop_state_read |-> !dp_ctrl.state_read && !dp_ctrl.state_write && !dp_ctrl.filter_issue)
  else $error("%m: propagation read of the state RAM while the microprogram uses it");

  a_prop_state_clocked :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) prop_state_read |-> $past(
      loop_pwr_busy
  ))
  else $error("%m: propagation read without a loop clock request");

  a_prop_post_done :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      post_loop_prop_done |-> post_pending_q)
  else $error("%m: bit stage finished a propagation it was not given");

  a_prop_post_channel :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      loop_post_prop.valid |-> prop_pending_q && loop_post_prop.channel == prop_channel_q)
  else $error("%m: bit stage given channel %0d out of turn", loop_post_prop.channel);

endmodule

bind mnm_loop mnm_loop_chk u_loop_chk (
    .core_clk              (core_clk),
    .core_rst_n            (core_rst_n),
    .trk_loop_dump         (trk_loop_dump),
    .trk_loop_mask         (trk_loop_mask),
    .loop_trk_update       (loop_trk_update),
    .loop_post_result      (loop_post_result),
    .loop_pwr_busy         (loop_pwr_busy),
    .loop_host_record      (loop_host_record),
    .host_loop_record_ready(host_loop_record_ready),
    .store_wr_en           (store_wr_en),
    .store_wr_addr         (store_wr_addr),
    .store_rd_en           (store_rd_en),
    .store_rd_addr         (store_rd_addr),
    .capture_push          (capture_push),
    .capture_channel       (capture_channel),
    .queue_wr_ready        (queue_wr_ready),
    .queue_pop             (queue_pop),
    .queue_channel         (queue_channel),
    .dp_ctrl               (dp_ctrl),
    .trk_loop_prop         (trk_loop_prop),
    .loop_trk_prop         (loop_trk_prop),
    .loop_post_prop        (loop_post_prop),
    .post_loop_prop_done   (post_loop_prop_done),
    .loop_pwr_idle         (loop_pwr_idle),
    .loop_post_drained     (loop_post_drained),
    .prop_state_read       (prop_state_read)
);
