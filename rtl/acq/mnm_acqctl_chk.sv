// =============================================================================
// mnm_acqctl_chk.sv : acquisition control queue, pass and result assertions
// =============================================================================

`ifndef SYNTHESIS

module mnm_acqctl_chk
  import mnm_pkg::*;
  import mnm_acqctl_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           host_acq_push,
    input logic                           reacq_push,
    input logic                           acq_host_full,
    input logic        [             3:0] queue_level,
    input acq_pass_t                      acqctl_acqcorr_pass,
    input logic                           acqcorr_acqctl_pass_ready,
    input logic                           acqctl_acqcorr_abort,
    input logic        [            15:0] acqctl_acqcorr_abort_mask,
    input logic                           capture_request,
    input replay_req_t                    acqctl_snap_replay,
    input logic                           snap_acqctl_replay_ready,
    input logic                           acqctl_snap_flush,
    input logic                           pwr_acq_ready,
    input record_req_t                    acq_host_record,
    input logic                           host_acq_record_ready,
    input logic                           run_valid,
    input logic                           next_valid,
    input logic                           final_stage,
    input logic                           decide_stage,
    input logic                           record_push,
    input logic        [             4:0] record_sources,
    input logic        [             1:0] record_level,
    input logic                           cell_take,
    input logic                           present,
    input pass_tag_t                      next_tag,
    input tag_mask_t                      live,
    input logic                           drain_take,
    input logic        [CODE_BLOCK_W-1:0] drain_block,
    input logic        [      LANE_W-1:0] drain_lane,
    input peak_list_t                     peaks,
    input logic                           step_load,
    input logic                           step_flush,
    input logic                           pass_busy,
    input logic                           coarse_next,
    input logic                           setup_waiting,
    input logic                           abort_pending,

    // Capture abort
    input logic                 capture_abort,
    input logic                 capture_pending,
    input logic                 pwr_acq_stop,
    input logic [SNAP_ID_W-1:0] current_id,
    input logic [SNAP_ID_W-1:0] run_snapshot,
    input logic [SNAP_ID_W-1:0] next_snapshot,
    input logic [SNAP_ID_W-1:0] head_snapshot,
    input logic                 next_cancel,
    input logic                 dispatch_accept,
    input logic                 dispatch_reject,
    input logic                 prefetch,

    // Extension of a passed coarse step
    input logic                       extend,
    input logic                       enter_extension,
    input logic                       enter_fine,
    input logic                       decide,
    input logic                       test,
    input logic                       job_end,
    input peak_list_t                 test_peaks,
    input logic       [ACQ_BIN_W-1:0] newest_bin,
    input logic       [ACQ_BIN_W-1:0] coarse_bins,
    input logic       [ACQ_SEG_W-1:0] coarse_segment,
    input logic       [          7:0] coarse_segments,
    input logic       [          7:0] cell_segments,

    // Cover points
    input logic                    run_ending,
    input logic                    abort_exec,
    input step_e                   step,
    input logic                    peak_cell_valid,
    input logic  [ACQ_PHASE_W-1:0] peak_cell_phase,
    input logic  [  ACQ_BIN_W-1:0] peak_cell_bin,
    input logic  [  ACQ_PEAKS-1:0] peak_neighbour
);

  localparam int unsigned ABORT_LIMIT = 64;

  // Jobs pushed and jobs ended, for the one-record-per-job count
  logic [31:0] pushes_q;
  logic [31:0] ends_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushes_q <= '0;
      ends_q   <= '0;
    end else begin
      pushes_q <= pushes_q + 32'(host_acq_push) + 32'(reacq_push);
      ends_q   <= ends_q + 32'(record_push);
    end
  end

  function automatic logic peaks_sorted(input peak_list_t list);
    logic sorted;
    sorted = 1'b1;
    for (int unsigned rank = 1; rank < ACQ_PEAKS; rank++) begin
      if (list[rank].valid && (!list[rank-1].valid || list[rank].energy > list[rank-1].energy)) begin
        sorted = 1'b0;
      end
    end
    return sorted;
  endfunction

  // ---------------------------------------------------------------------------
  // Queue and results
  // ---------------------------------------------------------------------------
  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) host_acq_push |-> !acq_host_full)
  else $error("%m: job pushed into a full queue");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_level <= 4'(ACQ_QUEUE_DEPTH))
  else $error("%m: queue level %0d above the queue depth", queue_level);

  a_one_record_per_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      pushes_q == ends_q + 32'(queue_level) + 32'(run_valid))
  else
    $error(
        "%m: %0d jobs pushed, %0d ended, %0d waiting, %0d running",
        pushes_q,
        ends_q,
        queue_level,
        run_valid
    );

  a_one_end_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(record_sources))
  else $error("%m: two jobs ended in one cycle");

  a_record_space :
  assert property (@(posedge clk) disable iff (!rst_n) record_push |-> record_level < 2'(RECORD_DEPTH))
  else $error("%m: record made into a full record queue");

  mnm_chk_handshake #(
      .WIDTH($bits(record_t) + 1)
  ) u_record_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(acq_host_record.valid),
      .ready(host_acq_record_ready),
      .data ({acq_host_record.ring, acq_host_record.record})
  );

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------
  a_pass_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      acqctl_acqcorr_pass.valid && !acqcorr_acqctl_pass_ready && !acqctl_acqcorr_abort
      |=> acqctl_acqcorr_abort || (acqctl_acqcorr_pass.valid && $stable(
      acqctl_acqcorr_pass
  )))
  else $error("%m: pass descriptor dropped or changed before ready");

  a_replay_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      acqctl_snap_replay.valid && !snap_acqctl_replay_ready && !acqctl_snap_flush
      |=> acqctl_snap_flush || (acqctl_snap_replay.valid && $stable(
      acqctl_snap_replay
  )))
  else $error("%m: replay request dropped or changed before ready");

  a_pass_powered :
  assert property (@(posedge clk) disable iff (!rst_n)
      acqctl_acqcorr_pass.valid && acqcorr_acqctl_pass_ready |-> pwr_acq_ready)
  else $error("%m: pass issued while the ACQ domain is not ready");

  a_abort_with_flush :
  assert property (@(posedge clk) disable iff (!rst_n) acqctl_acqcorr_abort == acqctl_snap_flush)
  else $error("%m: correlator abort and snapshot flush apart");

  a_abort_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      acqctl_acqcorr_abort |=> !acqctl_acqcorr_pass.valid && !acqctl_snap_replay.valid)
  else $error("%m: pass still offered after an abort");

  a_abort_mask_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      acqctl_acqcorr_abort |-> acqctl_acqcorr_abort_mask
      == (live | (acqctl_acqcorr_pass.valid ? 16'(1) << acqctl_acqcorr_pass.pass_tag : 16'h0000)))
  else $error("%m: abort mask differs from the passes in flight and on offer");

  a_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) present |-> !live[next_tag])
  else $error("%m: pass tag %0d reused while in flight", next_tag);

  a_drain_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_take && drain_block == LAST_BLOCK |-> drain_lane <= LAST_LANE_OF_LAST_BLOCK)
  else $error("%m: drain entry for a masked lane");

  a_cell_owner :
  assert property (@(posedge clk) disable iff (!rst_n) cell_take |-> run_valid && !final_stage && !decide_stage)
  else $error("%m: cell with no search to take it");

  // An abort takes effect, or finds its job ended, within the stated bound
  logic [7:0] abort_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_wait_q <= '0;
    end else begin
      abort_wait_q <= abort_pending ? abort_wait_q + 1'b1 : '0;
    end
  end

  a_abort_bound :
  assert property (@(posedge clk) disable iff (!rst_n) abort_wait_q < 8'(ABORT_LIMIT))
  else $error("%m: abort pending for %0d cycles", abort_wait_q);

  // ---------------------------------------------------------------------------
  // Capture abort
  // ---------------------------------------------------------------------------
  // The aborted snapshot stays marked until the next capture request
  logic                 lost_q;
  logic [SNAP_ID_W-1:0] lost_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= 1'b0;
    end else if (capture_abort) begin
      lost_q <= 1'b1;
    end else if (capture_request) begin
      lost_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_abort) begin
      lost_id_q <= current_id;
    end
  end

  a_capture_abort_pending :
  assert property (@(posedge clk) disable iff (!rst_n) capture_abort |-> capture_pending)
  else $error("%m: capture abort with no capture requested or running");

  a_capture_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_abort |-> !dispatch_accept && !dispatch_reject && !prefetch)
  else $error("%m: job dispatched or taken in the action cycle of a capture abort");

  a_capture_abort_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      lost_q && run_valid && run_snapshot == lost_id_q |-> abort_pending)
  else $error("%m: running job left waiting on aborted snapshot %0d", lost_id_q);

  a_capture_abort_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      lost_q && next_valid && next_snapshot == lost_id_q |-> next_cancel)
  else $error("%m: job taken next left waiting on aborted snapshot %0d", lost_id_q);

  a_capture_abort_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      lost_q && (dispatch_accept || prefetch) |-> head_snapshot != lost_id_q)
  else $error("%m: job started on aborted snapshot %0d", lost_id_q);

  // A step follows only a step whose passes have all been issued, except
  // after a coarse test that passes, which flushes them
  a_step_after_passes :
  assert property (@(posedge clk) disable iff (!rst_n) step_load && !step_flush |-> !pass_busy)
  else $error("%m: step loaded while passes of the last one remain");

  a_coarse_setup_ready :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_next |-> !setup_waiting)
  else $error("%m: next coarse factor entered before its setup ended");

  a_peaks_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) peaks_sorted(peaks))
  else $error("%m: peak list out of order");

  // ---------------------------------------------------------------------------
  // Coarse extension
  // ---------------------------------------------------------------------------
  logic peak_in_newest;

  assign peak_in_newest = test_peaks[0].valid && test_peaks[0].bin == newest_bin
      && 9'(newest_bin) + 9'd1 < 9'(coarse_bins);

  a_extension_start :
  assert property (@(posedge clk) disable iff (!rst_n) enter_extension |-> peak_in_newest && !extend)
  else
    $error(
        "%m: extension started with the first peak in bin %0d, newest %0d of %0d",
        test_peaks[0].bin,
        newest_bin,
        coarse_bins
    );

  a_extension_decide :
  assert property (@(posedge clk) disable iff (!rst_n) decide && extend |-> enter_fine == !peak_in_newest)
  else
    $error(
        "%m: extension ended or went on against the first peak in bin %0d, newest %0d",
        test_peaks[0].bin,
        newest_bin
    );

  a_extension_untested :
  assert property (@(posedge clk) disable iff (!rst_n) decide && extend |-> !job_end && !coarse_next)
  else $error("%m: test of an extension bin ended the step");

  a_extension_segments_kept :
  assert property (@(posedge clk) disable iff (!rst_n) test && extend |=> $stable(coarse_segments))
  else $error("%m: extension bin counted as a tested checkpoint");

  a_extension_restore :
  assert property (@(posedge clk) disable iff (!rst_n) enter_extension |=> peaks == $past(
      test_peaks
  ))
  else $error("%m: coarse list at the extension differs from the list tested");

  a_extension_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      acqctl_acqcorr_pass.valid && acqcorr_acqctl_pass_ready && !acqctl_acqcorr_abort && extend
      |-> acqctl_acqcorr_pass.segment_count == coarse_segments
      && acqctl_acqcorr_pass.segment_length == coarse_segment)
  else
    $error(
        "%m: extension pass of %0d x %0d, tested %0d segments of %0d",
        acqctl_acqcorr_pass.segment_count,
        acqctl_acqcorr_pass.segment_length,
        coarse_segments,
        coarse_segment
    );

  a_extension_last_segment :
  assert property (@(posedge clk) disable iff (!rst_n) cell_take && extend |-> cell_segments == coarse_segments)
  else
    $error(
        "%m: extension cell of %0d segments entered, passes have %0d",
        cell_segments,
        coarse_segments
    );

  // ---------------------------------------------------------------------------
  // Snapshot
  // ---------------------------------------------------------------------------
  a_capture_no_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) capture_request |-> !run_valid && !next_valid)
  else $error("%m: capture started while a job is running");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic merge_bins;
  logic merge_wrap;

  always_comb begin
    merge_bins = 1'b0;
    merge_wrap = 1'b0;
    for (int unsigned rank = 0; rank < ACQ_PEAKS; rank++) begin
      if (peak_cell_valid && peak_neighbour[rank]) begin
        merge_bins = merge_bins || peak_cell_bin != peaks[rank].bin;
        merge_wrap = merge_wrap ||
            (32'(peak_cell_phase) < 2 && 32'(peaks[rank].phase) >= ACQ_PHASES - 2) ||
            (32'(peak_cell_phase) >= ACQ_PHASES - 2 && 32'(peaks[rank].phase) < 2);
      end
    end
  end

  c_peak_merge_bins :
  cover property (@(posedge clk) disable iff (!rst_n) merge_bins);

  c_peak_merge_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) merge_wrap);

  c_host_and_reacq_push :
  cover property (@(posedge clk) disable iff (!rst_n) host_acq_push && reacq_push);

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) acq_host_full);

  c_abort_no_job :
  cover property (@(posedge clk) disable iff (!rst_n) abort_pending && !run_valid);

  c_abort_at_job_end :
  cover property (@(posedge clk) disable iff (!rst_n) abort_pending && run_ending);

  c_abort_first_step :
  cover property (@(posedge clk) disable iff (!rst_n) abort_exec && step == STEP_FIRST);

  c_abort_second_step :
  cover property (@(posedge clk) disable iff (!rst_n) abort_exec && step == STEP_SECOND);

  c_coarse_pass_flush :
  cover property (@(posedge clk) disable iff (!rst_n) step_flush && pass_busy);

  c_coarse_extension :
  cover property (@(posedge clk) disable iff (!rst_n) enter_extension);

  c_extension_second_bin :
  cover property (@(posedge clk) disable iff (!rst_n) decide && extend && !enter_fine);

  c_capture_abort_run :
  cover property (@(posedge clk) disable iff (!rst_n) capture_abort && run_valid);

  c_capture_abort_next :
  cover property (@(posedge clk) disable iff (!rst_n) capture_abort && next_valid);

  c_capture_abort_reject :
  cover property (@(posedge clk) disable iff (!rst_n) lost_q && dispatch_reject && head_snapshot == lost_id_q);

  c_capture_abort_stop :
  cover property (@(posedge clk) disable iff (!rst_n) capture_abort && pwr_acq_stop);

endmodule

bind mnm_acqctl mnm_acqctl_chk u_acqctl_chk (
    .clk                      (core_clk),
    .rst_n                    (core_rst_n),
    .host_acq_push            (host_acq_push),
    .reacq_push               (reacq_push),
    .acq_host_full            (acq_host_full),
    .queue_level              (acq_host_status.queue_level),
    .acqctl_acqcorr_pass      (acqctl_acqcorr_pass),
    .acqcorr_acqctl_pass_ready(acqcorr_acqctl_pass_ready),
    .acqctl_acqcorr_abort     (acqctl_acqcorr_abort),
    .acqctl_acqcorr_abort_mask(acqctl_acqcorr_abort_mask),
    .capture_request          (acqctl_snap_capture.valid),
    .acqctl_snap_replay       (acqctl_snap_replay),
    .snap_acqctl_replay_ready (snap_acqctl_replay_ready),
    .acqctl_snap_flush        (acqctl_snap_flush),
    .pwr_acq_ready            (pwr_acq_ready),
    .acq_host_record          (acq_host_record),
    .host_acq_record_ready    (host_acq_record_ready),
    .run_valid                (run_valid_q),
    .next_valid               (next_valid_q),
    .final_stage              (u_step.test_q && u_step.test_last_q),
    .decide_stage             (u_step.decide_q && u_step.decide_last_q),
    .record_push              (record_push),
    .record_sources           ({job_end, abort_exec, cancel_exec, drop_exec, dispatch_reject}),
    .record_level             (record_level),
    .cell_take                (cell_take),
    .present                  (u_pass.present),
    .next_tag                 (u_pass.next_tag_q),
    .live                     (u_pass.live_q),
    .drain_take               (u_pass.drain_take),
    .drain_block              (u_pass.drain_entry.block),
    .drain_lane               (u_pass.drain_lane_q),
    .peaks                    (peaks),
    .step_load                (step_load),
    .step_flush               (step_flush),
    .pass_busy                (pass_busy),
    .coarse_next              (u_step.enter_coarse_next),
    .setup_waiting            (u_step.setup_wait_q != '0),
    .abort_pending            (abort_pending_q),

    // Capture abort
    .capture_abort  (capture_abort),
    .capture_pending(capture_pending),
    .pwr_acq_stop   (pwr_acq_stop),
    .current_id     (u_intake.current_id_q),
    .run_snapshot   (context_q[run_slot_q].entry.snapshot_id),
    .next_snapshot  (next_context.entry.snapshot_id),
    .head_snapshot  (queue_head.snapshot_id),
    .next_cancel    (next_cancel_q),
    .dispatch_accept(dispatch_accept),
    .dispatch_reject(dispatch_reject),
    .prefetch       (prefetch),

    // Extension of a passed coarse step
    .extend         (u_step.extend_q),
    .enter_extension(u_step.enter_extension),
    .enter_fine     (u_step.enter_fine),
    .decide         (u_step.decide_q),
    .test           (u_step.test_q),
    .job_end        (job_end),
    .test_peaks     (u_step.test_peaks_q),
    .newest_bin     (u_step.cell_bin_q),
    .coarse_bins    (u_step.coarse_bins_q),
    .coarse_segment (u_step.coarse_segment_q),
    .coarse_segments(u_step.coarse_segments_q),
    .cell_segments  (cell_segments),

    // Cover points
    .run_ending     (run_ending),
    .abort_exec     (abort_exec),
    .step           (u_step.step_q),
    .peak_cell_valid(u_peak.cell_valid),
    .peak_cell_phase(u_peak.cell_data.phase),
    .peak_cell_bin  (u_peak.cell_data.bin),
    .peak_neighbour (u_peak.neighbour)
);

`endif
