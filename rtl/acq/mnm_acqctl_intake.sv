// =============================================================================
// mnm_acqctl_intake.sv : acquisition job queue intake and head checks
// =============================================================================

module mnm_acqctl_intake
  import mnm_pkg::*;
  import mnm_acqctl_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = ACQ_QUEUE_DEPTH
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  acq_job_t                         host_acq_job,
    input  logic                             host_acq_push,
    output logic                             acq_host_full,
    input  acq_job_req_t                     post_acq_job,
    output logic                             acq_post_job_ready,
    input  logic                             host_acq_capture,
    input  logic                             host_acq_flush,
    input  logic                             host_capture_q,
    input  logic                             capture_abort,
    input  logic                             flush_strobe_q,
    input  logic                             flush_active,
    input  logic                             snap_at_time,
    input  rxtime_t                          snap_time,
    input  logic                             snap_capturing,
    input  logic                             snap_valid,
    input  logic                             pwr_acq_stop,
    output capture_req_t                     capture,
    output logic                             capture_sent,
    output logic                             current_exists,
    output snapshot_id_t                     current_id,
    input  logic                             queue_blocked,
    input  logic                             next_valid_q,
    input  logic                             queue_pop,
    input  logic                             job_capture,
    output logic                             reacq_push,
    output logic                             host_valid,
    output logic                             reacq_valid,
    output logic                             queue_valid,
    output queued_job_t                      queue_head,
    output logic         [QUEUE_LEVEL_W-1:0] queue_level,
    output logic         [QUEUE_LEVEL_W-1:0] jobs_waiting,
    output logic                             head_stable,
    output logic                             head_eval_valid,
    output logic                             head_static_ok,
    output logic                             head_captured,
    output logic                             head_snapshot_ok,
    output logic                             queue_uses_current,
    output context_t                         head_context
);

  localparam int unsigned HALF_BINS_W = ACQ_BIN_W - 1;
  // A queue of fewer than five places never holds more than QUEUE_DEPTH - 1
  // reacquisition jobs
  localparam int unsigned REACQ_DEPTH = QUEUE_DEPTH < 5 ? QUEUE_DEPTH - 1 : 4;
  localparam int unsigned REACQ_LEVEL_W = $clog2(REACQ_DEPTH + 1);
  localparam int unsigned STAMP_W = REACQ_LEVEL_W + 1;

  // Queue entry with the count of reacquisition jobs pushed before it, to
  // keep fresh captures in push order. A push count would wrap while host
  // jobs overtake a waiting reacquisition job, but this count differs by at
  // most REACQ_DEPTH between the two heads.
  typedef struct packed {
    logic [STAMP_W-1:0] stamp;
    queued_job_t        entry;
  } stamped_job_t;

  // Snapshots
  snapshot_id_t                       newest_id_q;
  snapshot_id_t                       newest_base;
  snapshot_id_t                       host_base;
  snapshot_id_t                       current_id_q;
  logic                               current_exists_q;
  logic                               capture_sent_q;
  capture_req_t                       capture_q;

  // Queue
  logic                               queue_push;
  queued_job_t                        queue_in;
  logic                               queue_ready;
  snapshot_id_t                       host_newest_q;
  logic         [        STAMP_W-1:0] stamp_q;
  stamped_job_t                       host_in;
  stamped_job_t                       host_head;
  logic                               host_ready;
  logic                               host_pop;
  logic         [  QUEUE_LEVEL_W-1:0] host_level;
  stamped_job_t                       reacq_in;
  stamped_job_t                       reacq_head;
  logic                               reacq_ready;
  logic                               reacq_pop;
  logic         [  REACQ_LEVEL_W-1:0] reacq_level;
  logic                               host_uses_current;
  logic                               host_older;
  logic                               select_q;
  logic                               select_next;

  // Head of queue
  logic         [DWELL_PRODUCT_W-1:0] head_product;
  logic         [    HALF_BINS_W-1:0] head_half_bins;
  logic                               head_eval_valid_q;
  logic                               head_static_ok_q;
  logic                               head_mode_ok;
  logic         [          NCO_W-1:0] head_doppler_first_q;
  logic         [        DWELL_W-1:0] head_dwell_q;
  logic                               head_captured_q;

  // ---------------------------------------------------------------------------
  // Snapshot numbers
  // ---------------------------------------------------------------------------
  // A job is tagged at push with the snapshot it searches. A flush drops every
  // queued job, so captures asked for by queued jobs are forgotten. A job
  // pushed as the flush acts is kept, so it is tagged as if after the flush.
  assign newest_base = flush_strobe_q ? current_id_q : newest_id_q;
  assign host_base   = flush_strobe_q ? current_id_q : host_newest_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_id_q      <= '0;
      current_id_q     <= '0;
      current_exists_q <= 1'b0;
    end else begin
      if (host_capture_q) begin
        newest_id_q <= newest_id_q + 1'b1;
      end else begin
        newest_id_q <= newest_base + snapshot_id_t'(queue_push && host_acq_job.fresh_capture)
            + snapshot_id_t'(reacq_push);
      end

      if (host_capture_q) begin
        current_id_q     <= newest_id_q + 1'b1;
        current_exists_q <= 1'b1;
      end else if (job_capture) begin
        current_id_q     <= queue_head.snapshot_id;
        current_exists_q <= 1'b1;
      end
    end
  end

  // Host jobs without a fresh capture name the newest snapshot that the host
  // asked for or that has started. A reacquisition capture counts only once
  // it starts, and only if the host has asked for nothing newer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_newest_q <= '0;
    end else if (host_capture_q) begin
      host_newest_q <= newest_id_q + 1'b1;
    end else if (queue_push && host_acq_job.fresh_capture) begin
      host_newest_q <= newest_base + 1'b1;
    end else if (flush_strobe_q) begin
      host_newest_q <= current_id_q;
    end else if (job_capture && select_q && host_newest_q == current_id_q) begin
      host_newest_q <= queue_head.snapshot_id;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q      <= '0;
      capture_sent_q <= 1'b0;
    end else begin
      if (host_capture_q) begin
        capture_q <= '{
            valid: 1'b1,
            at_time: snap_at_time,
            capture_time: snap_time,
            snapshot_id: newest_id_q + 1'b1
        };
      end else if (job_capture) begin
        capture_q <= '{
            valid: 1'b1,
            at_time: 1'b0,
            capture_time: '0,
            snapshot_id: queue_head.snapshot_id
        };
      end else begin
        capture_q.valid <= 1'b0;
      end

      if (host_capture_q || job_capture) begin
        capture_sent_q <= 1'b1;
      end else if (capture_abort || (!capture_q.valid && snap_capturing)) begin
        capture_sent_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------
  // Host jobs and reacquisition jobs wait in two FIFOs that share the eight
  // places. In a cycle with both, the host job is pushed first.
  assign queue_push = host_acq_push;
  assign queue_in = '{
          job: host_acq_job,
          snapshot_id: host_acq_job.fresh_capture ? newest_base + 1'b1 : host_base
      };
  assign host_in = '{stamp: stamp_q, entry: queue_in};

  // A reacquisition job leaves two places free, so a host push checked
  // against the old level still finds room. It waits out a host capture,
  // whose snapshot number it would otherwise take, and a flush from the
  // cycle of its strobe, so that every job taken after the ACQ_ABORT write
  // is kept.
  assign acq_post_job_ready = reacq_ready && !queue_blocked && !host_acq_flush && !host_acq_capture && !host_capture_q
      && !pwr_acq_stop
      && jobs_waiting + QUEUE_LEVEL_W'(host_acq_push) <= QUEUE_LEVEL_W'(QUEUE_DEPTH - 2);
  assign reacq_push = post_acq_job.valid && acq_post_job_ready;
  assign reacq_in = '{
          stamp: stamp_q,
          entry: '{
              job: post_acq_job.job,
              snapshot_id:
              newest_base
              + 1'b1 +
              snapshot_id_t
              '(
              queue_push && host_acq_job.fresh_capture
              )
          }
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q <= '0;
    end else if (reacq_push) begin
      stamp_q <= stamp_q + 1'b1;
    end
  end

  mnm_sync_fifo #(
      .WIDTH($bits(stamped_job_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(queue_push),
      .wr_ready(host_ready),
      .wr_data (host_in),
      .rd_valid(host_valid),
      .rd_ready(host_pop),
      .rd_data (host_head),
      .level   (host_level)
  );

  mnm_sync_fifo #(
      .WIDTH($bits(stamped_job_t)),
      .DEPTH(REACQ_DEPTH)
  ) u_reacq_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(reacq_push),
      .wr_ready(reacq_ready),
      .wr_data (reacq_in),
      .rd_valid(reacq_valid),
      .rd_ready(reacq_pop),
      .rd_data (reacq_head),
      .level   (reacq_level)
  );

  // A reacquisition job is overtaken by host jobs of the current snapshot,
  // and otherwise the older job goes first. The choice holds once a capture
  // has started for the head. While a flush drops jobs no job overtakes,
  // because a host job pushed after the flush would be dropped in the place
  // of a flushed one.
  assign host_uses_current = !host_head.entry.job.fresh_capture && current_exists_q
      && host_head.entry.snapshot_id == current_id_q && !flush_active;
  assign host_older = reacq_head.stamp - host_head.stamp < STAMP_W'(1 << (STAMP_W - 1));
  assign select_next = head_captured_q ? select_q :
      reacq_valid && !(host_valid && (host_uses_current || host_older));
  assign head_stable = select_next == select_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= 1'b0;
    end else begin
      select_q <= select_next;
    end
  end

  assign queue_valid = select_q ? reacq_valid : host_valid;
  assign queue_head  = select_q ? reacq_head.entry : host_head.entry;
  assign queue_level = host_level + QUEUE_LEVEL_W'(reacq_level);
  assign queue_ready = host_ready;
  assign host_pop    = queue_pop && !select_q;
  assign reacq_pop   = queue_pop && select_q;

  // The next job counts as waiting until the running one ends. The queue is
  // also full in reset and in the cycle after it.
  assign jobs_waiting   = queue_level + QUEUE_LEVEL_W'(next_valid_q);
  assign acq_host_full  = jobs_waiting >= QUEUE_LEVEL_W'(QUEUE_DEPTH) || !queue_ready;

  // ---------------------------------------------------------------------------
  // Head of queue
  // ---------------------------------------------------------------------------
  // The checks and derived values of the head are registered. They are
  // valid from the second cycle after the head changes.
  assign head_product   = queue_head.job.segment_length * queue_head.job.segment_count;
  assign head_half_bins = queue_head.job.bin_count[ACQ_BIN_W-1:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_eval_valid_q <= 1'b0;
    end else begin
      head_eval_valid_q <= queue_valid && !queue_pop && head_stable;
    end
  end

  // Two-step jobs need every coarse dwell within the snapshot and every
  // reported bin offset within 8 bits. Fold jobs need a ratio of 2 or 4.
  always_comb begin
    unique case (queue_head.job.mode)
      ACQ_MODE_EXHAUSTIVE: head_mode_ok = 1'b1;
      ACQ_MODE_TWO_STEP: begin
        head_mode_ok = head_product <= TWO_STEP_DWELL_MAX && queue_head.job.bin_count <= TWO_STEP_BINS_MAX;
      end
      ACQ_MODE_FOLD:
      head_mode_ok = queue_head.job.fold_ratio == 3'd2 || queue_head.job.fold_ratio == 3'd4;
      default: head_mode_ok = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    head_static_ok_q <= queue_head.job.segment_length >= SEGMENT_MIN && queue_head.job.segment_length <= SEGMENT_MAX
        && queue_head.job.segment_count != '0 && queue_head.job.bin_count != '0 && head_product <= DWELL_MAX
        && queue_head.job.g2_init != '0 && head_mode_ok;
    head_doppler_first_q <= queue_head.job.doppler_centre - NCO_W'(head_half_bins * queue_head.job.doppler_step);
    head_dwell_q <= DWELL_W'(head_product);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_captured_q <= 1'b0;
    end else if (queue_pop) begin
      head_captured_q <= 1'b0;
    end else if (job_capture) begin
      head_captured_q <= 1'b1;
    end
  end

  // The snapshot a job names is still valid if it is the current one and is
  // requested, being captured, or captured and not yet released.
  assign head_snapshot_ok = current_exists_q && queue_head.snapshot_id == current_id_q
      && (capture_sent_q || snap_capturing || snap_valid);

  // Snapshot numbers never decrease along either FIFO outside a flush, so a
  // queued job uses the current snapshot only if one of the two heads does.
  // Both heads are read because the selected one lags a pop by a cycle.
  assign queue_uses_current = current_exists_q
      && ((host_valid && host_head.entry.snapshot_id == current_id_q)
          || (reacq_valid && reacq_head.entry.snapshot_id == current_id_q));

  assign head_context = '{
          entry: queue_head,
          doppler_first: head_doppler_first_q,
          dwell: head_dwell_q
      };

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign capture = capture_q;
  assign capture_sent = capture_sent_q;
  assign current_exists = current_exists_q;
  assign current_id = current_id_q;
  assign head_eval_valid = head_eval_valid_q;
  assign head_static_ok = head_static_ok_q;
  assign head_captured = head_captured_q;

endmodule
