// =============================================================================
// mnm_loop_post_chk.sv : result spacing, record and job port checks
// =============================================================================

module mnm_loop_post_chk
  import mnm_pkg::*;
(
    input logic         core_clk,
    input logic         core_rst_n,
    input loop_result_t loop_post_result,
    input bit_state_t   post_loop_bits,
    input record_req_t  post_host_record,
    input logic         host_post_record_ready,
    input acq_job_req_t post_acq_job,
    input logic         acq_post_job_ready,
    input logic         idle,
    input logic         apply,
    input logic         ram_rd_en,
    input logic         ram_wr_en,
    input prop_post_t   loop_post_prop,
    input logic         post_loop_prop_done,
    input logic         post_loop_idle,
    input logic         apply_partial,
    input logic         partial_due,
    input logic         loop_post_drained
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

  a_partial_idle :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) partial_due |-> !post_loop_idle)
  else $error("%m: stage idle with partial records still to make");

  a_partial_no_result :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      partial_due && loop_post_drained |-> !loop_post_result.valid)
  else $error("%m: result after the loop was drained at entry");

  a_idle_known :
  assert property (@(posedge core_clk) core_rst_n |-> !$isunknown(post_loop_idle))
  else $error("%m: idle unknown");

  logic unused_inputs;
  assign unused_inputs = ^{acq_post_job_ready, loop_post_result, loop_post_prop};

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
    .apply_partial         (apply_partial),
    .partial_due           (partial_due),
    .loop_post_drained     (loop_post_drained)
);
