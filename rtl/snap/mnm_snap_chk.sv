// =============================================================================
// mnm_snap_chk.sv : snapshot capture, replay and power assertions
// =============================================================================

`ifndef SYNTHESIS

module mnm_snap_chk
  import mnm_pkg::*;
  import mnm_snap_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           capture_request,
    input logic           capture_abort,
    input logic           capture_idle,
    input logic           status_capturing,
    input logic           status_valid,
    input replay_req_t    acqctl_snap_replay,
    input logic           snap_acqctl_replay_ready,
    input logic           acqctl_snap_flush,
    input logic           acqctl_snap_hold,
    input logic           retain,
    input replay_sample_t snap_acqcorr_sample,
    input logic           acqcorr_snap_ready,
    input logic           snap_pwr_want,
    input logic           pwr_snap_ready,
    input record_req_t    snap_host_record,
    input logic           host_snap_record_ready,
    input logic           capture_run,
    input logic           capture_take,
    input logic           capture_start,
    input rxtime_t        sample_slot,
    input logic           write_pending,
    input logic           banks_open,
    input word_count_t    words_written,
    input logic           read_valid,
    input word_index_t    read_word
);

  localparam logic [SNAP_INDEX_W-1:0] SNAPSHOT_END = SNAP_INDEX_W'(SNAP_SAMPLES);

  rxtime_t last_slot_q;
  logic    aborted_q;

  always_ff @(posedge clk) begin
    if (capture_start || capture_take) begin
      last_slot_q <= sample_slot;
    end
  end

  // From an abort until the next request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q <= 1'b0;
    end else if (capture_abort) begin
      aborted_q <= 1'b1;
    end else if (capture_request) begin
      aborted_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Record port
  // ---------------------------------------------------------------------------
  mnm_chk_handshake #(
      .WIDTH($bits(record_t) + 1)
  ) u_record_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(snap_host_record.valid),
      .ready(host_snap_record_ready),
      .data ({snap_host_record.ring, snap_host_record.record})
  );

  // ---------------------------------------------------------------------------
  // Replay requests and samples
  // ---------------------------------------------------------------------------
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      acqctl_snap_replay.valid && !snap_acqctl_replay_ready && !acqctl_snap_flush
      |=> acqctl_snap_flush || (acqctl_snap_replay.valid && $stable(
      acqctl_snap_replay
  )))
  else $error("%m: replay request dropped or changed before ready");

  a_request_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      acqctl_snap_replay.valid |-> acqctl_snap_replay.count != '0
      && 17'(acqctl_snap_replay.start) + 17'(acqctl_snap_replay.count) <= 17'(SNAPSHOT_END))
  else $error("%m: replay request outside the snapshot");

  a_request_flush :
  assert property (@(posedge clk) disable iff (!rst_n) acqctl_snap_flush |=> !snap_acqctl_replay_ready)
  else $error("%m: replay ready in the cycle after a flush");

  a_sample_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_acqcorr_sample.valid && !acqcorr_snap_ready && !acqctl_snap_flush
      |=> acqctl_snap_flush || (snap_acqcorr_sample.valid && $stable(
      snap_acqcorr_sample.sample
  )))
  else $error("%m: replay sample dropped or changed before ready");

  a_sample_flush :
  assert property (@(posedge clk) disable iff (!rst_n) acqctl_snap_flush |=> !snap_acqcorr_sample.valid)
  else $error("%m: replay sample offered after a flush");

  a_sample_known :
  assert property (@(posedge clk) disable iff (!rst_n) snap_acqcorr_sample.valid |-> !$isunknown(
      snap_acqcorr_sample.sample
  ))
  else $error("%m: replay sample unknown");

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> read_word < words_written)
  else $error("%m: replay read of word %0d with %0d written", read_word, words_written);

  a_read_powered :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> pwr_snap_ready && banks_open)
  else $error("%m: bank read while SNAP power is not ready");

  a_write_powered :
  assert property (@(posedge clk) disable iff (!rst_n) write_pending |-> banks_open)
  else $error("%m: capture write while SNAP power is not ready");

  a_written_bound :
  assert property (@(posedge clk) disable iff (!rst_n) words_written <= WORD_INDEX_W'(SNAP_WORDS))
  else $error("%m: more words written than the snapshot holds");

  a_written_steps :
  assert property (@(posedge clk) disable iff (!rst_n) words_written != $past(
      words_written
  ) |-> words_written == '0 || words_written == $past(
      words_written
  ) + 1'b1)
  else $error("%m: written count jumped");

  // ---------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------
  a_samples_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_take |-> sample_slot == last_slot_q + RXTIME_W'(8))
  else $error("%m: capture sample index not consecutive");

  a_capture_powered :
  assert property (@(posedge clk) disable iff (!rst_n) capture_run |-> snap_pwr_want && pwr_snap_ready)
  else $error("%m: capture running without SNAP power");

  a_capture_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_request && !capture_abort |=> status_capturing && !status_valid)
  else $error("%m: capture request not reflected in the status");

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  a_abort_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_abort |-> capture_request || !capture_idle || write_pending)
  else $error("%m: capture abort with no capture requested or running");

  a_abort_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_abort |=> !status_capturing && !status_valid && words_written == '0)
  else $error("%m: capture status not cleared by the abort");

  a_abort_no_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_abort || aborted_q |-> !capture_start && !capture_take && (!write_pending || capture_abort))
  else $error("%m: sample stored after a capture abort");

  a_abort_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      aborted_q && banks_open && !acqctl_snap_hold && !retain && !capture_request |=> !snap_pwr_want)
  else $error("%m: SNAP power kept after an abort with nothing holding it");

  // ---------------------------------------------------------------------------
  // Power
  // ---------------------------------------------------------------------------
  a_valid_powered :
  assert property (@(posedge clk) disable iff (!rst_n) status_valid |-> snap_pwr_want)
  else $error("%m: snapshot valid without SNAP power requested");

  a_release_rule :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      snap_pwr_want
  ) |-> $past(
      !acqctl_snap_hold && !retain && !status_capturing
  ))
  else $error("%m: SNAP power released while the snapshot is needed");

  a_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) banks_open |=> pwr_snap_ready || !snap_pwr_want)
  else $error("%m: SNAP power ready fell while requested");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_replay_behind_capture :
  cover property (@(posedge clk) disable iff (!rst_n) read_valid && status_capturing);

  c_abort_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) capture_abort && !status_valid);

  c_abort_running :
  cover property (@(posedge clk) disable iff (!rst_n) capture_abort && capture_run);

endmodule

bind mnm_snap mnm_snap_chk u_snap_chk (
    .clk                     (core_clk),
    .rst_n                   (core_rst_n),
    .capture_request         (acqctl_snap_capture.valid),
    .capture_abort           (acqctl_snap_abort),
    .capture_idle            (capture_state_q == CAPTURE_IDLE),
    .status_capturing        (snap_acqctl_status.capturing),
    .status_valid            (snap_acqctl_status.valid),
    .acqctl_snap_replay      (acqctl_snap_replay),
    .snap_acqctl_replay_ready(snap_acqctl_replay_ready),
    .acqctl_snap_flush       (acqctl_snap_flush),
    .acqctl_snap_hold        (acqctl_snap_hold),
    .retain                  (host_snap_cfg.retain),
    .snap_acqcorr_sample     (snap_acqcorr_sample),
    .acqcorr_snap_ready      (acqcorr_snap_ready),
    .snap_pwr_want           (snap_pwr_want),
    .pwr_snap_ready          (pwr_snap_ready),
    .snap_host_record        (snap_host_record),
    .host_snap_record_ready  (host_snap_record_ready),
    .capture_run             (capture_state_q == CAPTURE_RUN),
    .capture_take            (capture_take),
    .capture_start           (capture_start),
    .sample_slot             (sample_slot_q),
    .write_pending           (write_pending_q),
    .banks_open              (banks_open),
    .words_written           (words_written_q),
    .read_valid              (read_valid),
    .read_word               (read_word)
);

`endif
