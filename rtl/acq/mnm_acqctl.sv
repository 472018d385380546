// =============================================================================
// mnm_acqctl.sv : acquisition job queue, dispatch, decision and results
// =============================================================================

module mnm_acqctl
  import mnm_pkg::*;
  import mnm_acqctl_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = ACQ_QUEUE_DEPTH
) (
    input  logic                core_clk,
    input  logic                core_rst_n,
    input  acq_job_t            host_acq_job,
    input  logic                host_acq_push,
    output logic                acq_host_full,
    input  acq_job_req_t        post_acq_job,
    output logic                acq_post_job_ready,
    input  logic                host_acq_abort,
    input  logic                host_acq_flush,
    input  logic                host_acq_capture,
    input  logic                host_acq_capture_abort,
    input  snap_cfg_t           host_snap_cfg,
    output logic                acq_host_capture_refuse,
    output acq_status_t         acq_host_status,
    output acq_pass_t           acqctl_acqcorr_pass,
    input  logic                acqcorr_acqctl_pass_ready,
    output logic                acqctl_acqcorr_abort,
    output logic         [15:0] acqctl_acqcorr_abort_mask,
    input  acq_drain_t          acqcorr_acqctl_drain,
    input  logic                acqcorr_acqctl_idle,
    output capture_req_t        acqctl_snap_capture,
    output logic                acqctl_snap_abort,
    input  snap_status_t        snap_acqctl_status,
    output replay_req_t         acqctl_snap_replay,
    input  logic                snap_acqctl_replay_ready,
    output logic                acqctl_snap_flush,
    output logic                acqctl_snap_hold,
    output logic                acqctl_pwr_acq_want,
    input  logic                pwr_acq_ready,
    input  logic                pwr_acq_stop,
    output logic                acqctl_pwr_idle,
    output record_req_t         acq_host_record,
    input  logic                host_acq_record_ready
);

  localparam int unsigned RECORD_LEVEL_W = $clog2(RECORD_DEPTH + 1);

  // Host requests
  logic                              abort_pending_q;
  logic                              abort_exec;
  logic                              abort_clear;
  logic                              flush_strobe_q;
  logic                              queue_flushing;
  logic                              stop_abort;
  logic                              stop_flush;
  logic                              host_capture_q;
  logic                              capture_pending;
  logic                              capture_waiting;
  logic                              capture_abort;

  // Snapshots and queue
  capture_req_t                      capture;
  logic                              capture_sent;
  logic                              current_exists;
  snapshot_id_t                      current_id;
  logic                              job_capture;
  logic                              reacq_push;
  logic                              host_valid;
  logic                              reacq_valid;
  logic                              queue_valid;
  logic                              queue_pop;
  queued_job_t                       queue_head;
  logic         [ QUEUE_LEVEL_W-1:0] queue_level;
  logic         [ QUEUE_LEVEL_W-1:0] jobs_waiting;
  logic         [ QUEUE_LEVEL_W-1:0] flush_remaining_q;
  logic                              head_stable;
  logic                              head_eval_valid;
  logic                              head_static_ok;
  logic                              head_captured;
  logic                              head_snapshot_ok;
  logic                              queue_uses_current;
  context_t                          head_context;

  // Running and next job
  context_t                          context_q           [SLOTS];
  cycles_t                           cycles_q            [SLOTS];
  logic                              run_valid_q;
  logic                              run_slot_q;
  logic                              next_valid_q;
  logic                              next_cancel_q;
  logic                              next_cancel;
  context_t                          next_context;
  logic                              run_ending;
  logic                              run_end;
  logic                              promote;

  // Dispatch
  logic                              queue_blocked;
  logic                              dispatch_free;
  logic                              head_ready;
  logic                              dispatch_accept;
  logic                              dispatch_reject;
  logic                              prefetch;
  logic                              cancel_exec;
  logic                              drop_exec;
  logic                              head_exhaustive;
  logic                              run_exhaustive;
  logic                              job_start;

  // Passes
  logic                              pass_load;
  context_t                          pass_load_context;
  pass_job_t                         pass_load_job;
  logic                              pass_stop;
  logic                              flush_pulse;
  logic                              pass_busy;
  logic                              pass_pending;
  tag_mask_t                         pass_live;
  logic                              cell_valid;
  logic                              cell_take;
  cell_t                             cell_data;
  logic                              cell_checkpoint_end;
  logic                              cell_bin_end;
  logic         [               7:0] cell_segments;
  logic                              cell_final;

  // Peaks and steps
  peak_list_t                        peaks;
  logic                              peak_clear;
  logic                              step_load;
  pass_job_t                         step_load_job;
  logic         [         NCO_W-1:0] step_load_doppler;
  logic                              step_flush;
  logic                              step_clear;
  logic                              step_restore;
  peak_list_t                        step_restore_peaks;
  logic                              test_busy;
  logic                              test_decide;
  logic                              job_end;
  acq_status_e                       job_end_status;
  peak_list_t                        job_end_peaks;
  step_e                             result_step;
  logic         [               2:0] result_factor;
  logic         [               7:0] result_segments;
  logic         [     ACQ_BIN_W-1:0] result_bin;
  logic         [     ACQ_BIN_W-1:0] abort_bin;

  // Records
  logic                              record_push;
  result_t                           push_result;
  logic                              record_free;
  logic                              record_valid;
  record_t                           record_head;
  logic         [RECORD_LEVEL_W-1:0] record_level;
  logic                              unused_record_ready;
  logic                              unused_snap_written;

  // Power
  logic                              acqcorr_busy_q;
  logic                              snap_capturing_q;

  // ---------------------------------------------------------------------------
  // Host requests
  // ---------------------------------------------------------------------------
  // A host capture is acted on one cycle after its strobe, so the SNAP_CTRL
  // fields are read after the write has updated them.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      flush_strobe_q <= 1'b0;
      host_capture_q <= 1'b0;
    end else begin
      flush_strobe_q <= host_acq_flush || stop_flush;
      host_capture_q <= host_acq_capture;
    end
  end

  // An abort waits while the record queue is busy or a list is tested, and
  // is dropped if the running job ends first or no job is running. A capture
  // abort also aborts the running job, which can only be waiting on it.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      abort_pending_q <= 1'b0;
    end else if (host_acq_abort || stop_abort || (capture_abort && run_valid_q)) begin
      abort_pending_q <= 1'b1;
    end else if (abort_clear) begin
      abort_pending_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------
  mnm_acqctl_intake #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_intake (
      .clk               (core_clk),
      .rst_n             (core_rst_n),
      .host_acq_job      (host_acq_job),
      .host_acq_push     (host_acq_push),
      .acq_host_full     (acq_host_full),
      .post_acq_job      (post_acq_job),
      .acq_post_job_ready(acq_post_job_ready),
      .host_acq_capture  (host_acq_capture),
      .host_acq_flush    (host_acq_flush),
      .host_capture_q    (host_capture_q),
      .capture_abort     (capture_abort),
      .flush_strobe_q    (flush_strobe_q),
      .flush_active      (queue_flushing),
      .snap_at_time      (host_snap_cfg.capture_at_time),
      .snap_time         (host_snap_cfg.capture_time),
      .snap_capturing    (snap_acqctl_status.capturing),
      .snap_valid        (snap_acqctl_status.valid),
      .pwr_acq_stop      (pwr_acq_stop),
      .capture           (capture),
      .capture_sent      (capture_sent),
      .current_exists    (current_exists),
      .current_id        (current_id),
      .queue_blocked     (queue_blocked),
      .next_valid_q      (next_valid_q),
      .queue_pop         (queue_pop),
      .job_capture       (job_capture),
      .reacq_push        (reacq_push),
      .host_valid        (host_valid),
      .reacq_valid       (reacq_valid),
      .queue_valid       (queue_valid),
      .queue_head        (queue_head),
      .queue_level       (queue_level),
      .jobs_waiting      (jobs_waiting),
      .head_stable       (head_stable),
      .head_eval_valid   (head_eval_valid),
      .head_static_ok    (head_static_ok),
      .head_captured     (head_captured),
      .head_snapshot_ok  (head_snapshot_ok),
      .queue_uses_current(queue_uses_current),
      .head_context      (head_context)
  );

  assign acqctl_snap_capture = capture;

  // ---------------------------------------------------------------------------
  // Capture abort
  // ---------------------------------------------------------------------------
  // A capture waits until its first sample sets the snapshot valid. Sleep
  // entry drops only a waiting capture, so a running one can be retained.
  assign capture_pending = capture_sent || snap_acqctl_status.capturing;
  assign capture_waiting = capture_sent || (snap_acqctl_status.capturing && !snap_acqctl_status.valid);
  assign capture_abort = (host_acq_capture_abort && capture_pending) || (pwr_acq_stop && capture_waiting);
  assign acqctl_snap_abort = capture_abort;

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  assign next_context = context_q[!run_slot_q];
  assign run_ending = test_busy;
  assign record_free = record_level == '0 && !test_decide;
  assign next_cancel = next_valid_q && (next_cancel_q || flush_strobe_q);
  assign queue_flushing = flush_strobe_q || flush_remaining_q != '0;
  assign queue_blocked = queue_flushing || next_cancel;

  assign abort_exec = abort_pending_q && run_valid_q && !run_ending && record_free;
  assign abort_clear = abort_pending_q && (!run_valid_q || job_end || abort_exec);
  assign run_end = job_end || abort_exec;
  assign promote = run_end && next_valid_q && !next_cancel;

  // Records of flushed jobs follow the running job's own record when it is
  // already ending or has an abort waiting, to keep them in order.
  assign cancel_exec = next_cancel && !run_valid_q && record_free;
  assign drop_exec = flush_remaining_q != '0 && queue_valid && head_stable && !next_cancel && !run_ending
      && !(abort_pending_q && run_valid_q) && record_free;

  // A job that asks for a fresh capture reaches the head only when every
  // job of the current snapshot has ended, and its capture starts there.
  assign dispatch_free = !run_valid_q && !next_valid_q && !queue_blocked && head_eval_valid && head_stable
      && !host_capture_q
      && !capture.valid
      && !capture_abort;
  assign job_capture = dispatch_free && queue_head.job.fresh_capture && !head_captured;
  assign head_ready = dispatch_free && (!queue_head.job.fresh_capture || head_captured);
  assign dispatch_accept = head_ready && head_static_ok && head_snapshot_ok;
  assign dispatch_reject = head_ready && !(head_static_ok && head_snapshot_ok) && record_free;

  // The next job is taken while the running one drains so that passes
  // continue without a gap. It must search the same snapshot. Only
  // exhaustive jobs overlap, because the other modes decide their next
  // passes from their own results.
  assign head_exhaustive = queue_head.job.mode == ACQ_MODE_EXHAUSTIVE;
  assign run_exhaustive = context_q[run_slot_q].entry.job.mode == ACQ_MODE_EXHAUSTIVE;
  assign job_start = dispatch_accept && !head_exhaustive;

  assign prefetch = run_valid_q && !next_valid_q && head_exhaustive && run_exhaustive && !pass_busy && !queue_blocked && head_eval_valid && head_stable
      && !queue_head.job.fresh_capture && head_static_ok && queue_head.snapshot_id == context_q[run_slot_q].entry.snapshot_id
      && !run_ending && !abort_pending_q && !capture_abort;

  assign queue_pop = dispatch_accept || dispatch_reject || prefetch || drop_exec;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      run_valid_q   <= 1'b0;
      run_slot_q    <= 1'b0;
      next_valid_q  <= 1'b0;
      next_cancel_q <= 1'b0;
    end else begin
      if (dispatch_accept) begin
        run_valid_q <= 1'b1;
      end else if (run_end && !promote) begin
        run_valid_q <= 1'b0;
      end

      if (promote) begin
        run_slot_q <= !run_slot_q;
      end

      if (prefetch) begin
        next_valid_q <= 1'b1;
      end else if (promote || cancel_exec) begin
        next_valid_q <= 1'b0;
      end

      // A job taken next names the aborted snapshot as well, so it ends
      // instead of starting again, unless it is promoted in this cycle
      if (prefetch || cancel_exec) begin
        next_cancel_q <= 1'b0;
      end else if (next_cancel || (capture_abort && next_valid_q && !promote)) begin
        next_cancel_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      flush_remaining_q <= '0;
    end else if (flush_strobe_q) begin
      flush_remaining_q <= queue_level - QUEUE_LEVEL_W'(drop_exec);
    end else if (drop_exec) begin
      flush_remaining_q <= flush_remaining_q - 1'b1;
    end
  end

  // Job contexts and cycles used
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic load;
    logic held;

    assign load = (dispatch_accept && run_slot_q == 1'(slot)) || (prefetch && run_slot_q != 1'(slot));
    assign held = (run_valid_q && run_slot_q == 1'(slot)) || (next_valid_q && run_slot_q != 1'(slot));

    always_ff @(posedge core_clk) begin
      if (load) begin
        context_q[slot] <= head_context;
      end
    end

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        cycles_q[slot] <= '0;
      end else if (load) begin
        cycles_q[slot] <= '0;
      end else if (held && cycles_q[slot] != '1) begin
        cycles_q[slot] <= cycles_q[slot] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------
  // An abort flushes every pass in flight. If the next job had started its
  // passes, it starts them again from the first.
  assign flush_pulse = abort_exec || (job_end && next_cancel) || step_flush;
  assign pass_load = (dispatch_accept && head_exhaustive) || prefetch || (abort_exec && promote) || step_load;
  assign pass_load_context = (dispatch_accept || prefetch) ? head_context : next_context;
  assign pass_load_job = step_load ? step_load_job : '{
          g2_init: pass_load_context.entry.job.g2_init,
          doppler_step: pass_load_context.entry.job.doppler_step,
          bin_first: '0,
          bin_count: pass_load_context.entry.job.bin_count,
          segment_length: pass_load_context.entry.job.segment_length,
          segment_count: pass_load_context.entry.job.segment_count,
          checkpoint_spacing: pass_load_context.entry.job.checkpoint_spacing,
          energy_shift: pass_load_context.entry.job.energy_shift,
          dwell: pass_load_context.dwell,
          centred: 1'b0,
          code_centre: '0,
          every_checkpoint: 1'b0,
          fold_ratio: 3'd1,
          fold_bins: '0,
          fold_step: '0,
          same_code: 1'b0
      };
  assign pass_stop = flush_strobe_q && next_valid_q;

  mnm_acqctl_pass u_pass (
      .clk                      (core_clk),
      .rst_n                    (core_rst_n),
      .pass_load                (pass_load),
      .pass_load_job            (pass_load_job),
      .pass_load_doppler        (step_load ? step_load_doppler : pass_load_context.doppler_first),
      .pass_stop                (pass_stop),
      .pass_flush               (flush_pulse),
      .pwr_acq_ready            (pwr_acq_ready),
      .pass_busy                (pass_busy),
      .pass_pending             (pass_pending),
      .pass_live                (pass_live),
      .acqctl_acqcorr_pass      (acqctl_acqcorr_pass),
      .acqcorr_acqctl_pass_ready(acqcorr_acqctl_pass_ready),
      .acqctl_snap_replay       (acqctl_snap_replay),
      .snap_acqctl_replay_ready (snap_acqctl_replay_ready),
      .acqcorr_acqctl_drain     (acqcorr_acqctl_drain),
      .cell_valid               (cell_valid),
      .cell_data                (cell_data),
      .cell_checkpoint_end      (cell_checkpoint_end),
      .cell_bin_end             (cell_bin_end),
      .cell_segments            (cell_segments),
      .cell_final               (cell_final)
  );

  assign acqctl_acqcorr_abort = flush_pulse;
  assign acqctl_acqcorr_abort_mask = pass_live
      | (acqctl_acqcorr_pass.valid ? tag_mask_t'(1) << acqctl_acqcorr_pass.pass_tag : '0);
  assign acqctl_snap_flush = flush_pulse;

  // ---------------------------------------------------------------------------
  // Peak list and steps
  // ---------------------------------------------------------------------------
  // Cells still in the drain pipeline when passes are flushed are dropped
  assign cell_take = cell_valid && !flush_pulse;
  assign peak_clear = step_clear || abort_exec;

  mnm_acqctl_peak u_peak (
      .clk              (core_clk),
      .rst_n            (core_rst_n),
      .peak_clear       (peak_clear),
      .peak_restore     (step_restore),
      .peak_restore_list(step_restore_peaks),
      .cell_valid       (cell_take),
      .cell_data        (cell_data),
      .peaks            (peaks)
  );

  mnm_acqctl_step u_step (
      .clk                (core_clk),
      .rst_n              (core_rst_n),
      .start_mode         (queue_head.job.mode),
      .start_fold_ratio   (queue_head.job.fold_ratio),
      .run_job            (context_q[run_slot_q].entry.job),
      .run_doppler_first  (context_q[run_slot_q].doppler_first),
      .run_dwell          (context_q[run_slot_q].dwell),
      .job_start          (job_start),
      .job_stop           (abort_exec),
      .cell_valid         (cell_valid),
      .cell_take          (cell_take),
      .cell_checkpoint_end(cell_checkpoint_end),
      .cell_bin_end       (cell_bin_end),
      .cell_bin           (cell_data.bin),
      .cell_segments      (cell_segments),
      .cell_final         (cell_final),
      .peaks              (peaks),
      .step_load          (step_load),
      .step_load_job      (step_load_job),
      .step_load_doppler  (step_load_doppler),
      .step_flush         (step_flush),
      .step_clear         (step_clear),
      .step_restore       (step_restore),
      .step_restore_peaks (step_restore_peaks),
      .test_busy          (test_busy),
      .test_decide        (test_decide),
      .job_end            (job_end),
      .job_end_status     (job_end_status),
      .job_end_peaks      (job_end_peaks),
      .result_step        (result_step),
      .result_factor      (result_factor),
      .result_segments    (result_segments),
      .result_bin         (result_bin),
      .abort_bin          (abort_bin)
  );

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  // At most one job ends per cycle. Only the end of the running search cannot
  // wait, so every other record is made only into an empty queue.
  always_comb begin
    push_result = '0;
    if (job_end) begin
      push_result.status      = job_end_status;
      push_result.tag         = context_q[run_slot_q].entry.job.tag;
      push_result.snapshot_id = context_q[run_slot_q].entry.snapshot_id;
      push_result.cycles      = cycles_q[run_slot_q];
      push_result.segments    = result_segments;
      push_result.step        = result_step;
      push_result.factor      = result_factor;
      push_result.bin         = result_bin;
      push_result.peaks       = job_end_peaks;
    end else if (abort_exec) begin
      push_result.status      = ACQ_ABORTED;
      push_result.tag         = context_q[run_slot_q].entry.job.tag;
      push_result.snapshot_id = context_q[run_slot_q].entry.snapshot_id;
      push_result.cycles      = cycles_q[run_slot_q];
      push_result.segments    = run_exhaustive ? '0 : result_segments;
      push_result.step        = result_step;
      push_result.factor      = result_factor;
      push_result.bin         = abort_bin;
      push_result.peaks       = peaks;
    end else if (cancel_exec) begin
      push_result.status      = ACQ_ABORTED;
      push_result.tag         = next_context.entry.job.tag;
      push_result.snapshot_id = next_context.entry.snapshot_id;
      push_result.cycles      = cycles_q[!run_slot_q];
    end else if (drop_exec) begin
      push_result.status      = ACQ_ABORTED;
      push_result.tag         = queue_head.job.tag;
      push_result.snapshot_id = queue_head.snapshot_id;
    end else begin
      push_result.status      = ACQ_REJECTED;
      push_result.tag         = queue_head.job.tag;
      push_result.snapshot_id = queue_head.snapshot_id;
    end
  end

  assign record_push = job_end || abort_exec || cancel_exec || drop_exec || dispatch_reject;

  mnm_sync_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(RECORD_DEPTH)
  ) u_records (
      .clk     (core_clk),
      .rst_n   (core_rst_n),
      .wr_valid(record_push),
      .wr_ready(unused_record_ready),
      .wr_data (acq_record(push_result)),
      .rd_valid(record_valid),
      .rd_ready(host_acq_record_ready),
      .rd_data (record_head),
      .level   (record_level)
  );

  assign acq_host_record = '{valid: record_valid, ring: RING_MEAS, record: record_head};

  // ---------------------------------------------------------------------------
  // Status, snapshot hold and power
  // ---------------------------------------------------------------------------
  // A flush leaves kept jobs of the current snapshot behind flushed jobs of
  // newer ones, so the snapshot is held until the flushed jobs have ended.
  always_comb begin
    logic taken_current;
    taken_current = current_exists
        && ((run_valid_q && context_q[run_slot_q].entry.snapshot_id == current_id)
            || (next_valid_q && next_context.entry.snapshot_id == current_id));
    acqctl_snap_hold = taken_current || queue_uses_current || queue_flushing || pass_live != '0 || pass_pending;
  end

  // The correlator and snapshot states are taken a cycle late, so that want
  // and idle come from flops. The correlator leaves idle only by taking a
  // pass, which is live from the next cycle, and a capture is counted in
  // capture_sent until the snapshot reports it, so neither term is late
  // where it starts.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      acqcorr_busy_q   <= 1'b0;
      snap_capturing_q <= 1'b0;
    end else begin
      acqcorr_busy_q   <= !acqcorr_acqctl_idle;
      snap_capturing_q <= snap_acqctl_status.capturing;
    end
  end

  assign acqctl_pwr_acq_want = run_valid_q || next_valid_q || host_valid || reacq_valid || pass_live != '0
      || pass_pending
      || acqcorr_busy_q;

  // ---------------------------------------------------------------------------
  // Sleep entry
  // ---------------------------------------------------------------------------
  // The stop acts as an abort with flush for as long as it is high, so a job
  // that slips into the queue as it rises is also ended with a record.
  assign stop_abort = pwr_acq_stop && run_valid_q;
  assign stop_flush = pwr_acq_stop && jobs_waiting != '0 && !queue_blocked;
  assign acqctl_pwr_idle = !acqctl_pwr_acq_want && record_level == '0 && !queue_blocked
      && !abort_pending_q && !capture_sent && !host_capture_q && !snap_capturing_q;

  // A push strobe never meets a SNAP_CTRL access, which comes two cycles
  // after the push access at the earliest
  assign acq_host_capture_refuse = host_valid || reacq_valid || run_valid_q || next_valid_q || reacq_push
      || host_capture_q
      || capture_sent || snap_acqctl_status.capturing;

  assign acq_host_status = '{
          queue_level: jobs_waiting,
          busy: run_valid_q,
          capturing: snap_acqctl_status.capturing || capture_sent || host_capture_q,
          snapshot_valid: snap_acqctl_status.valid,
          snapshot_id: snap_acqctl_status.snapshot_id,
          snapshot_time: snap_acqctl_status.snapshot_time
      };

  assign unused_snap_written = ^{snap_acqctl_status.written, host_snap_cfg.capture_now, host_snap_cfg.retain};

endmodule
