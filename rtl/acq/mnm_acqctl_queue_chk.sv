// =============================================================================
// mnm_acqctl_queue_chk.sv : job queue order and record scoreboard
// =============================================================================

`ifndef SYNTHESIS

module mnm_acqctl_queue_chk
  import mnm_pkg::*;
  import mnm_acqctl_pkg::*;
#(
    parameter int unsigned HEAD_WAIT = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        host_acq_push,
    input acq_job_t                    host_acq_job,
    input logic                        reacq_push,
    input acq_job_t                    reacq_job,
    input logic                        queue_pop,
    // Only the job of the head and the tag of the record are read
    /* verilator lint_off UNUSEDSIGNAL */
    input queued_job_t                 queue_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        head_reacq,
    input logic                        job_capture,
    input logic                        dispatch_accept,
    input logic                        prefetch,
    input logic                        promote,
    input logic                        run_end,
    input logic                        cancel_exec,
    input logic                        pop_end,
    input logic                        flush_strobe,
    input logic                        capture_abort,
    input logic                        drop_exec,
    input logic                        record_push,
    input logic        [JOB_TAG_W-1:0] record_tag,
    input acq_status_e                 record_status,
    input logic                        record_empty,
    /* verilator lint_off UNUSEDSIGNAL */
    input record_req_t                 acq_host_record,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        host_acq_record_ready,
    input logic                        run_valid,
    input logic                        test_busy,
    input logic                        test_decide,
    input logic                        job_end,
    input logic                        pwr_acq_stop,
    input logic                        acqctl_pwr_idle
);

  // A queued job as the scoreboard sees it. fresh_seen counts the host jobs
  // with FRESH = 1 pushed up to this one, which tells whether a later host
  // job names the current snapshot or a newer one. flushed marks a job that
  // was queued when a flush acted.
  typedef struct packed {
    acq_job_t    job;
    logic        reacq;
    logic        captured;
    logic        flushed;
    logic [31:0] fresh_seen;
  } entry_t;

  entry_t                   queued_q       [$];
  logic     [JOB_TAG_W-1:0] records_q      [$];
  // The scoreboard compares whole jobs but reads only a few fields
  /* verilator lint_off UNUSEDSIGNAL */
  acq_job_t                 run_job_q;
  acq_job_t                 next_job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     run_full_q;
  logic                     next_full_q;
  logic                     run_flushed_q;
  logic                     next_flushed_q;
  logic                     next_lost_q;
  logic     [         31:0] fresh_seen_q;
  logic     [         31:0] head_wait_q;
  logic                     head_found;
  int                       head_index;
  logic                     end_expected;
  logic     [JOB_TAG_W-1:0] end_tag;
  logic                     end_flushed;
  logic                     record_take;

  // A later host job of the current snapshot may pass a reacquisition job
  // whose capture has not started, but no job passes another while flushed
  // jobs are being ended. Entries are passed whole, so some fields go unread.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic may_pass(input entry_t later, input entry_t earlier,
                                    input logic flushing);
    return earlier.reacq && !earlier.captured && !later.reacq && !later.job.fresh_capture
        && later.fresh_seen == earlier.fresh_seen && !flushing;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Expected head and end
  // ---------------------------------------------------------------------------
  always_comb begin
    logic allowed;
    logic flushing;
    flushing = flush_strobe;
    foreach (queued_q[index]) begin
      flushing |= queued_q[index].flushed;
    end
    head_found = 1'b0;
    head_index = 0;
    for (int i = 0; i < queued_q.size(); i++) begin
      allowed = 1'b1;
      for (int j = 0; j < i; j++) begin
        if (!may_pass(queued_q[i], queued_q[j], flushing)) begin
          allowed = 1'b0;
        end
      end
      if (!head_found && allowed && queued_q[i].job == queue_head.job && queued_q[i].reacq == head_reacq) begin
        head_found = 1'b1;
        head_index = i;
      end
    end
  end

  // A job still waiting or taken for the next search counts as flushed
  // already in the cycle in which the flush acts
  always_comb begin
    end_expected = 1'b0;
    end_tag      = '0;
    end_flushed  = 1'b0;
    if (run_end) begin
      end_expected = run_full_q;
      end_tag      = run_job_q.tag;
      end_flushed  = run_flushed_q;
    end else if (cancel_exec) begin
      end_expected = next_full_q;
      end_tag      = next_job_q.tag;
      end_flushed  = next_flushed_q || flush_strobe;
    end else if (pop_end) begin
      end_expected = head_found;
      end_tag      = queue_head.job.tag;
      end_flushed  = head_found && (queued_q[head_index].flushed || flush_strobe);
    end
  end

  assign record_take = acq_host_record.valid && host_acq_record_ready;

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  // The model moves with blocking assignments, so jobs leave before the
  // pushes of the same cycle join
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q.delete();
      records_q.delete();
      run_full_q     = 1'b0;
      next_full_q    = 1'b0;
      run_flushed_q  = 1'b0;
      next_flushed_q = 1'b0;
      next_lost_q    = 1'b0;
      fresh_seen_q   = '0;
    end else begin
      // Jobs pushed in the cycle of a flush are kept
      if (flush_strobe) begin
        foreach (queued_q[index]) begin
          queued_q[index].flushed = 1'b1;
        end
        next_flushed_q = next_full_q;
      end

      // A capture abort ends the job taken for the next search, which names
      // the aborted snapshot
      if (capture_abort && next_full_q && !promote) begin
        next_lost_q = 1'b1;
      end

      if (queue_pop && head_found) begin
        if (dispatch_accept) begin
          run_job_q     = queued_q[head_index].job;
          run_flushed_q = queued_q[head_index].flushed;
        end
        if (prefetch) begin
          next_job_q     = queued_q[head_index].job;
          next_flushed_q = queued_q[head_index].flushed;
        end
        queued_q.delete(head_index);
      end else if (job_capture && head_found) begin
        queued_q[head_index].captured = 1'b1;
      end

      if (dispatch_accept) begin
        run_full_q = 1'b1;
      end else if (promote) begin
        run_job_q     = next_job_q;
        run_flushed_q = next_flushed_q;
      end else if (run_end) begin
        run_full_q = 1'b0;
      end

      if (prefetch) begin
        next_full_q = 1'b1;
        next_lost_q = 1'b0;
      end else if (promote || cancel_exec) begin
        next_full_q = 1'b0;
      end

      // The host job of a cycle with both is the older
      if (host_acq_push) begin
        fresh_seen_q = fresh_seen_q + 32'(host_acq_job.fresh_capture);
        queued_q.push_back('{job: host_acq_job, reacq: 1'b0, captured: 1'b0, flushed: 1'b0,
                           fresh_seen: fresh_seen_q});
      end
      if (reacq_push) begin
        queued_q.push_back('{job: reacq_job, reacq: 1'b1, captured: 1'b0, flushed: 1'b0,
                           fresh_seen: fresh_seen_q});
      end

      if (record_take && records_q.size() != 0) begin
        void'(records_q.pop_front());
      end
      if (record_push) begin
        records_q.push_back(record_tag);
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // A waiting job leaves within HEAD_WAIT cycles once no job is searched and
  // the record queue is empty
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait_q <= '0;
    end else if (queue_pop || queued_q.size() == 0 || run_full_q || next_full_q || !record_empty) begin
      head_wait_q <= '0;
    end else begin
      head_wait_q <= head_wait_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_push_order :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop || job_capture |-> head_found)
  else
    $error(
        "%m: job tag 0x%02h leaves the queue or starts a capture out of push order",
        queue_head.job.tag
    );

  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) record_push |-> end_expected && record_tag == end_tag)
  else $error("%m: record of tag 0x%02h for no job that was due to end", record_tag);

  a_end_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_take |-> records_q.size() != 0 && acq_host_record.record[23:16] == records_q[0])
  else $error("%m: ACQ record of tag 0x%02h out of end order", acq_host_record.record[23:16]);

  a_flush_aborts :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_push && end_expected && end_flushed |-> record_status == ACQ_ABORTED)
  else
    $error("%m: job tag 0x%02h queued at a flush ends with status %0d", record_tag, record_status);

  a_flush_keeps :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_exec || (cancel_exec && !next_lost_q) |-> end_flushed)
  else $error("%m: job tag 0x%02h pushed after a flush is dropped by it", end_tag);

  a_lost_aborts :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_exec && next_lost_q |-> record_push && record_status == ACQ_ABORTED)
  else $error("%m: job taken next on an aborted capture ends with status %0d", record_status);

  a_stop_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_acq_stop && acqctl_pwr_idle |-> queued_q.size() == 0 && !run_full_q && !next_full_q
      && records_q.size() == 0)
  else $error("%m: ACQ_STOP ends with jobs or records left");

  // The formal proof of the queue cuts the search out and relies on these
  a_test_owner :
  assert property (@(posedge clk) disable iff (!rst_n) test_busy |-> run_valid)
  else $error("%m: test busy with no job running");

  a_decide_busy :
  assert property (@(posedge clk) disable iff (!rst_n) test_decide |-> test_busy)
  else $error("%m: decision stage outside a test");

  a_end_from_decide :
  assert property (@(posedge clk) disable iff (!rst_n) job_end |-> run_valid && test_decide)
  else $error("%m: job end outside the decision stage of a running job");

  a_head_wait :
  assert property (@(posedge clk) disable iff (!rst_n) head_wait_q <= 32'(HEAD_WAIT))
  else $error("%m: job waiting %0d cycles with no search running", head_wait_q);

endmodule

bind mnm_acqctl mnm_acqctl_queue_chk u_acqctl_queue_chk (
    .clk                  (core_clk),
    .rst_n                (core_rst_n),
    .host_acq_push        (host_acq_push),
    .host_acq_job         (host_acq_job),
    .reacq_push           (reacq_push),
    .reacq_job            (post_acq_job.job),
    .queue_pop            (queue_pop),
    .queue_head           (queue_head),
    .head_reacq           (u_intake.select_q),
    .job_capture          (job_capture),
    .dispatch_accept      (dispatch_accept),
    .prefetch             (prefetch),
    .promote              (promote),
    .run_end              (run_end),
    .cancel_exec          (cancel_exec),
    .pop_end              (drop_exec || dispatch_reject),
    .flush_strobe         (flush_strobe_q),
    .capture_abort        (capture_abort),
    .drop_exec            (drop_exec),
    .record_push          (record_push),
    .record_tag           (push_result.tag),
    .record_status        (push_result.status),
    .record_empty         (record_level == '0),
    .acq_host_record      (acq_host_record),
    .host_acq_record_ready(host_acq_record_ready),
    .run_valid            (run_valid_q),
    .test_busy            (run_ending),
    .test_decide          (test_decide),
    .job_end              (job_end),
    .pwr_acq_stop         (pwr_acq_stop),
    .acqctl_pwr_idle      (acqctl_pwr_idle)
);

`endif
