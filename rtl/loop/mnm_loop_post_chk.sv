// =============================================================================
// mnm_loop_post_chk.sv : result spacing, record and job port checks
// =============================================================================

module mnm_loop_post_chk
  import mnm_pkg::*;
(
    input logic          core_clk,
    input logic          core_rst_n,
    input loop_result_t  loop_post_result,
    input bit_state_t    post_loop_bits,
    input record_req_t   post_host_record,
    input logic          host_post_record_ready,
    input acq_job_req_t  post_acq_job,
    input logic          acq_post_job_ready,
    input logic          idle,
    input logic          apply,
    input logic          ram_rd_en,
    input logic          ram_wr_en,
    input prop_post_t    loop_post_prop,
    input logic          post_loop_prop_done,
    input logic          post_loop_idle,
    input logic          post_loop_partial_done,
    input logic          held,
    input channel_mask_t filling,
    input logic          apply_partial,
    input logic          partial_due,
    input logic          loop_post_drained,
    input commit_req_t   host_trk_commit,
    input channel_mask_t synced_status,
    input logic          record_made,
    input logic          job_made,
    input channel_t      made_channel,

    // Cover points
    input logic record_drop,
    input logic job_refused,
    input logic job_cancel,
    input logic bits_due,
    input logic event_due,
    input logic count_clear,
    input logic disable_filling,
    input logic dump_ignored
);

  localparam int unsigned RESULT_SPACING = 32;
  localparam int unsigned GPS_PERIOD = 20;
  localparam int unsigned PROP_CYCLE_LIMIT = 64;

  int unsigned result_age_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      result_age_q <= RESULT_SPACING;
    end else if (loop_post_result.valid) begin
      result_age_q <= 1;
    end else if (result_age_q < RESULT_SPACING) begin
      result_age_q <= result_age_q + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  a_result_spacing :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      loop_post_result.valid |-> result_age_q >= RESULT_SPACING)
  else $error("%m: results %0d cycles apart", result_age_q);

  a_result_idle :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) loop_post_result.valid |-> idle)
  else $error("%m: result while the previous one is processed");

  a_apply_once :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) apply |=> !apply)
  else $error("%m: row applied twice");

  a_row_ports :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !(ram_rd_en && ram_wr_en))
  else $error("%m: row read and write in one cycle");

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_bits
    a_phase_range :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        32'(post_loop_bits.phase[channel]) < GPS_PERIOD)
    else $error("%m: bit index %0d of channel %0d", post_loop_bits.phase[channel], channel);

    a_phase_unsynced :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        !post_loop_bits.synced[channel] |-> post_loop_bits.phase[channel] == '0)
    else $error("%m: channel %0d has a bit index without sync", channel);
  end

  // ---------------------------------------------------------------------------
  // Record port
  // ---------------------------------------------------------------------------
  a_record_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      post_host_record.valid && !host_post_record_ready |=> post_host_record.valid)
  else $error("%m: record withdrawn before ready");

  a_record_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      post_host_record.valid && !host_post_record_ready |=> $stable(
      post_host_record.record
  ) && $stable(
      post_host_record.ring
  ))
  else $error("%m: record changed before ready");

  a_record_type :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      post_host_record.valid |->
      (post_host_record.ring == RING_BITS && post_host_record.record[7:0] == REC_BITS) ||
      (post_host_record.ring == RING_MEAS && post_host_record.record[7:0] == REC_EVENT))
  else $error("%m: record type %0h on the wrong ring", post_host_record.record[7:0]);

  // ---------------------------------------------------------------------------
  // Job port
  // ---------------------------------------------------------------------------
  a_job_single :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      post_acq_job.valid |=> !post_acq_job.valid)
  else $error("%m: job offered in two cycles");

  a_job_fresh :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      post_acq_job.valid |-> post_acq_job.job.fresh_capture &&
      post_acq_job.job.mode == ACQ_MODE_EXHAUSTIVE && post_acq_job.job.tag[7])
  else $error("%m: reacquisition job without a fresh capture or channel tag");

  // ---------------------------------------------------------------------------
  // Propagation
  // ---------------------------------------------------------------------------
  logic        prop_pending_q;
  int unsigned prop_cycles_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      prop_pending_q <= 1'b0;
      prop_cycles_q  <= 0;
    end else if (loop_post_prop.valid) begin
      prop_pending_q <= 1'b1;
      prop_cycles_q  <= 1;
    end else if (post_loop_prop_done) begin
      prop_pending_q <= 1'b0;
    end else if (prop_pending_q) begin
      prop_cycles_q <= prop_cycles_q + 1;
    end
  end

  a_prop_idle :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      loop_post_prop.valid |-> idle && post_loop_idle && !prop_pending_q && !loop_post_result.valid)
  else $error("%m: propagation of channel %0d while the stage is busy", loop_post_prop.channel);

  a_prop_no_result :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      prop_pending_q |-> !loop_post_result.valid)
  else $error("%m: result during propagation");

  a_prop_done :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      post_loop_prop_done |-> prop_pending_q)
  else $error("%m: propagation done without a request");

  a_prop_latency :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      prop_pending_q |-> prop_cycles_q <= PROP_CYCLE_LIMIT)
  else $error("%m: propagation past %0d cycles", PROP_CYCLE_LIMIT);

  // ---------------------------------------------------------------------------
  // Partial records at entry
  // ---------------------------------------------------------------------------
  a_partial_stop :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      apply_partial |-> partial_due && loop_post_drained)
  else $error("%m: partial record without a fixed stop and a drained loop");

  a_partial_done :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      held && filling != '0 |-> !post_loop_partial_done)
  else $error("%m: partial records done with a record still filling");

  a_partial_no_result :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      partial_due && loop_post_drained |-> !loop_post_result.valid)
  else $error("%m: result after the loop was drained at entry");

  // ---------------------------------------------------------------------------
  // Disabled channels
  // ---------------------------------------------------------------------------
  // From a DISABLE up to the next FULL commit of the channel, no record or
  // job of the channel may be made, counting the cycle of the DISABLE
  // itself, and its sync flags stay low from the cycle after it
  channel_mask_t disabled_q;
  logic          disabled_now;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      disabled_q <= '0;
    end else if (host_trk_commit.valid && host_trk_commit.kind == COMMIT_DISABLE) begin
      disabled_q[host_trk_commit.channel] <= 1'b1;
    end else if (host_trk_commit.valid && host_trk_commit.kind == COMMIT_FULL) begin
      disabled_q[host_trk_commit.channel] <= 1'b0;
    end
  end

  assign disabled_now = disabled_q[made_channel] || (host_trk_commit.valid &&
      host_trk_commit.kind == COMMIT_DISABLE && host_trk_commit.channel == made_channel);

  a_disabled_no_record :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) record_made |-> !disabled_now)
  else $error("%m: record made for disabled channel %0d", made_channel);

  a_disabled_no_job :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) job_made |-> !disabled_now)
  else $error("%m: job offered for disabled channel %0d", made_channel);

  // A dump handled in the commit cycle of a FULL commit is of an old generation
  a_full_no_job :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      job_made |-> !(host_trk_commit.valid && host_trk_commit.kind == COMMIT_FULL &&
      host_trk_commit.channel == made_channel))
  else $error("%m: job offered for channel %0d in its FULL commit cycle", made_channel);

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_disabled
    a_disabled_unsynced :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        disabled_q[channel] |-> !post_loop_bits.synced[channel] && !synced_status[channel])
    else $error("%m: disabled channel %0d still synchronized", channel);
  end

  a_idle_known :
  assert property (@(posedge core_clk) core_rst_n |-> !$isunknown(post_loop_idle))
  else $error("%m: idle unknown");

  logic unused_inputs;
  assign unused_inputs = ^{
    acq_post_job_ready, loop_post_result, loop_post_prop, host_trk_commit.shadow
  };

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_record_drop :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) record_drop);

  c_reacq_refused :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) job_refused);

  c_reacq_cancelled :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) job_cancel);

  c_bits_with_loss :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) bits_due && event_due);

  c_clear_against_count :
  cover property (@(posedge core_clk) disable iff (!core_rst_n)
      count_clear && (record_drop || job_refused || job_cancel));

  c_disable_filling :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) disable_filling);

  c_disable_dump_ignored :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) dump_ignored);

endmodule

bind mnm_loop_post mnm_loop_post_chk u_loop_post_chk (
    .core_clk              (core_clk),
    .core_rst_n            (core_rst_n),
    .loop_post_result      (loop_post_result),
    .post_loop_bits        (post_loop_bits),
    .post_host_record      (post_host_record),
    .host_post_record_ready(host_post_record_ready),
    .post_acq_job          (post_acq_job),
    .acq_post_job_ready    (acq_post_job_ready),
    .idle                  (idle),
    .apply                 (apply),
    .ram_rd_en             (ram_rd_en),
    .ram_wr_en             (ram_wr_en),
    .loop_post_prop        (loop_post_prop),
    .post_loop_prop_done   (post_loop_prop_done),
    .post_loop_idle        (post_loop_idle),
    .post_loop_partial_done(post_loop_partial_done),
    .held                  (trk_pwr_sleep.held),
    .filling               (filling_q),
    .apply_partial         (apply_partial),
    .partial_due           (partial_due),
    .loop_post_drained     (loop_post_drained),
    .host_trk_commit       (host_trk_commit),
    .synced_status         (post_host_status.synced),
    .record_made           (u_out.apply && (u_out.bits_due || u_out.event_due)),
    .job_made              (u_out.apply && u_out.offer),
    .made_channel          (u_out.channel),

    // Cover points
    .record_drop(u_out.drop),
    .job_refused(u_out.job_refused),
    .job_cancel (u_out.apply && u_out.cancel),
    .bits_due   (u_out.bits_due_q),
    .event_due  (u_out.event_due_q),
    .count_clear(host_post_cfg.count_clear),
    .disable_filling(disable_accept && filling_q[host_trk_commit.channel]),
    .dump_ignored(apply_dump && shut)
);
