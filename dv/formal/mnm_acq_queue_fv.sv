// =============================================================================
// mnm_acq_queue_fv.sv : acquisition job queue against free jobs and searches
// =============================================================================

module mnm_acq_queue_fv
  import mnm_pkg::*;
  import mnm_acqctl_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 3,
    parameter int unsigned SEARCH_MIN  = 4,
    parameter int unsigned SEARCH_MAX  = 6,
    parameter int unsigned RECORD_WAIT = 1,
    parameter int unsigned POP_GAP     = 18
) (
    input logic clk,
    input logic rst_n,

    // Accepted APB writes
    input logic       env_write,
    input logic [1:0] env_register,
    input logic       env_abort,
    input logic       env_flush,
    input logic       env_capture,
    input logic [1:0] env_mode,
    input logic       env_fresh,
    input logic [1:0] env_host_watch,

    // Reacquisition offers
    input logic       env_reacq_valid,
    input logic [1:0] env_reacq_watch,

    // Host records, sleep stop, snapshot unit and correlator
    input logic env_record_ready,
    input logic env_stop,
    input logic env_snap_capturing,
    input logic env_snap_valid,
    input logic env_pass_ready,
    input logic env_replay_ready,
    input logic env_acq_ready,
    input logic env_acq_idle
);

  localparam logic [1:0] WRITE_PUSH = 2'd0;
  localparam logic [1:0] WRITE_ABORT = 2'd1;
  localparam logic [1:0] WRITE_CAPTURE = 2'd2;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned AGE_W = 5;
  localparam int unsigned RECORD_LEVEL_W = $clog2(RECORD_DEPTH + 1);
  localparam logic [7:0] REACQ_TAG = 8'h80;
  localparam int unsigned REACQ_DEPTH = QUEUE_DEPTH < 5 ? QUEUE_DEPTH - 1 : 4;
  localparam int unsigned STAMP_W = $clog2(REACQ_DEPTH + 1) + 1;

  // Stages of a watched job
  typedef enum logic [2:0] {
    WATCH_NONE   = 3'd0,
    WATCH_QUEUED = 3'd1,
    WATCH_TAKEN  = 3'd2,
    WATCH_ENDED  = 3'd3,
    WATCH_DONE   = 3'd4
  } watch_e;

  // ===========================================================================
  // Host strobes
  // ===========================================================================
  // Each strobe follows its accepted write by one cycle, as the register
  // block makes it. JOB_PUSH and a capture are refused as the
  // specification states, against the values of the write cycle.
  logic               write_q;
  logic               host_acq_push;
  logic               host_acq_abort;
  logic               host_acq_flush;
  logic               host_acq_capture;
  logic               host_acq_capture_abort;
  logic         [1:0] host_mode_q;
  logic               host_fresh_q;
  logic         [1:0] host_watch_q;
  acq_job_t           host_acq_job;
  acq_job_req_t       post_acq_job;
  logic               acq_host_full;
  logic               acq_post_job_ready;
  logic               acq_host_capture_refuse;
  logic               acqctl_pwr_idle;
  record_req_t        acq_host_record;
  snap_status_t       snap_acqctl_status;
  acq_drain_t         acqcorr_acqctl_drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q                <= 1'b0;
      host_acq_push          <= 1'b0;
      host_acq_abort         <= 1'b0;
      host_acq_flush         <= 1'b0;
      host_acq_capture       <= 1'b0;
      host_acq_capture_abort <= 1'b0;
    end else begin
      write_q <= env_write;
      host_acq_push <= env_write && env_register == WRITE_PUSH && !acq_host_full && !env_stop;
      host_acq_abort <= env_write && env_register == WRITE_ABORT && env_abort;
      host_acq_flush <= env_write && env_register == WRITE_ABORT && env_flush;
      host_acq_capture <= env_write && env_register == WRITE_CAPTURE && !acq_host_capture_refuse && !env_stop;
      host_acq_capture_abort <= env_write && env_register == WRITE_ABORT && env_capture;
    end
  end

  always_ff @(posedge clk) begin
    if (env_write && env_register == WRITE_PUSH) begin
      host_mode_q  <= env_mode;
      host_fresh_q <= env_fresh;
      host_watch_q <= env_host_watch;
    end
  end

  // Only the mode, FRESH and two tag bits vary. The other fields pass the
  // checks of Section 8.2, so mode 3 is the rejected job.
  always_comb begin
    host_acq_job                    = '0;
    host_acq_job.g2_init            = CHIP_W'(1);
    host_acq_job.tag                = JOB_TAG_W'(host_watch_q);
    host_acq_job.bin_count          = ACQ_BIN_W'(1);
    host_acq_job.segment_length     = ACQ_SEG_W'(ACQ_SEG_MIN);
    host_acq_job.segment_count      = 8'd1;
    host_acq_job.mode               = acq_mode_e'(host_mode_q);
    host_acq_job.fresh_capture      = host_fresh_q;
    host_acq_job.fold_ratio         = 3'd2;

    post_acq_job                    = '0;
    post_acq_job.valid              = env_reacq_valid;
    post_acq_job.job.g2_init        = CHIP_W'(1);
    post_acq_job.job.tag            = REACQ_TAG | JOB_TAG_W'(env_reacq_watch);
    post_acq_job.job.bin_count      = ACQ_BIN_W'(1);
    post_acq_job.job.segment_length = ACQ_SEG_W'(ACQ_SEG_MIN);
    post_acq_job.job.segment_count  = 8'd1;
    post_acq_job.job.mode           = ACQ_MODE_EXHAUSTIVE;
    post_acq_job.job.fresh_capture  = 1'b1;

    snap_acqctl_status              = '0;
    snap_acqctl_status.capturing    = env_snap_capturing;
    snap_acqctl_status.valid        = env_snap_valid;
    acqcorr_acqctl_drain            = '0;
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  // The search behind the queue (step, pass and peak list) is cut from the
  // proof in the .sby script, so its outputs are free and only the rules
  // assumed below bind them.
  acq_status_t         acq_host_status;
  acq_pass_t           acqctl_acqcorr_pass;
  logic                acqctl_acqcorr_abort;
  logic         [15:0] acqctl_acqcorr_abort_mask;
  capture_req_t        acqctl_snap_capture;
  logic                acqctl_snap_abort;
  replay_req_t         acqctl_snap_replay;
  logic                acqctl_snap_flush;
  logic                acqctl_snap_hold;
  logic                acqctl_pwr_acq_want;

  mnm_acqctl #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_acqctl (
      .core_clk                 (clk),
      .core_rst_n               (rst_n),
      .host_acq_job             (host_acq_job),
      .host_acq_push            (host_acq_push),
      .acq_host_full            (acq_host_full),
      .post_acq_job             (post_acq_job),
      .acq_post_job_ready       (acq_post_job_ready),
      .host_acq_abort           (host_acq_abort),
      .host_acq_flush           (host_acq_flush),
      .host_acq_capture         (host_acq_capture),
      .host_acq_capture_abort   (host_acq_capture_abort),
      .host_snap_cfg            ('0),
      .acq_host_capture_refuse  (acq_host_capture_refuse),
      .acq_host_status          (acq_host_status),
      .acqctl_acqcorr_pass      (acqctl_acqcorr_pass),
      .acqcorr_acqctl_pass_ready(env_pass_ready),
      .acqctl_acqcorr_abort     (acqctl_acqcorr_abort),
      .acqctl_acqcorr_abort_mask(acqctl_acqcorr_abort_mask),
      .acqcorr_acqctl_drain     (acqcorr_acqctl_drain),
      .acqcorr_acqctl_idle      (env_acq_idle),
      .acqctl_snap_capture      (acqctl_snap_capture),
      .acqctl_snap_abort        (acqctl_snap_abort),
      .snap_acqctl_status       (snap_acqctl_status),
      .acqctl_snap_replay       (acqctl_snap_replay),
      .snap_acqctl_replay_ready (env_replay_ready),
      .acqctl_snap_flush        (acqctl_snap_flush),
      .acqctl_snap_hold         (acqctl_snap_hold),
      .acqctl_pwr_acq_want      (acqctl_pwr_acq_want),
      .pwr_acq_ready            (env_acq_ready),
      .pwr_acq_stop             (env_stop),
      .acqctl_pwr_idle          (acqctl_pwr_idle),
      .acq_host_record          (acq_host_record),
      .host_acq_record_ready    (env_record_ready)
  );

  // Queue and search signals inside mnm_acqctl
  logic                             queue_pop;
  queued_job_t                      queue_head;
  logic                             job_capture;
  logic                             record_push;
  result_t                          push_result;
  logic        [RECORD_LEVEL_W-1:0] record_level;
  logic        [ QUEUE_LEVEL_W-1:0] jobs_waiting;
  logic        [ QUEUE_LEVEL_W-1:0] queue_level;
  logic                             run_valid;
  logic                             run_start;
  logic                             job_end;
  logic                             test_busy;
  logic                             test_decide;

  assign queue_pop    = u_acqctl.queue_pop;
  assign queue_head   = u_acqctl.queue_head;
  assign job_capture  = u_acqctl.job_capture;
  assign record_push  = u_acqctl.record_push;
  assign push_result  = u_acqctl.push_result;
  assign record_level = u_acqctl.record_level;
  assign jobs_waiting = u_acqctl.jobs_waiting;
  assign queue_level  = u_acqctl.queue_level;
  assign run_valid    = u_acqctl.run_valid_q;
  assign run_start    = u_acqctl.dispatch_accept || u_acqctl.promote;
  assign job_end      = u_acqctl.job_end;
  assign test_busy    = u_acqctl.test_busy;
  assign test_decide  = u_acqctl.test_decide;

  // ===========================================================================
  // Reference state
  // ===========================================================================
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  logic                 host_push;
  logic                 reacq_push;
  logic                 record_take;
  logic   [        1:0] push_watch;
  logic   [        1:0] pop_watch;
  logic   [        1:0] end_watch;
  logic   [        1:0] take_watch;
  logic   [COUNT_W-1:0] jobs_q;
  logic   [COUNT_W-1:0] records_q;
  watch_e               stage_q       [2];
  logic   [        1:0] watch_fresh_q;
  logic   [        1:0] watch_reacq_q;
  logic   [        1:0] position_q    [2];
  logic                 captured_q;
  logic   [        1:0] flushed_q;
  logic   [        1:0] cancelled_q;
  logic   [        1:0] watch_next;
  logic   [  AGE_W-1:0] gap_q;
  logic   [  AGE_W-1:0] run_age_q;
  logic   [        1:0] busy_run_q;
  logic   [        1:0] record_wait_q;
  logic                 stop_q;
  logic                 idle_seen_q;
  logic                 may_overtake;

  assign host_push   = host_acq_push;
  assign reacq_push  = env_reacq_valid && acq_post_job_ready;
  assign record_take = acq_host_record.valid && env_record_ready;

  for (genvar k = 0; k < 2; k++) begin : g_watch_events
    assign push_watch[k] = (host_push && host_watch_q[k]) || (reacq_push && env_reacq_watch[k]);
    assign pop_watch[k] = queue_pop && queue_head.job.tag[k];
    assign end_watch[k] = record_push && push_result.tag[k];
    assign take_watch[k] = record_take && acq_host_record.record[16+k];
    assign watch_next[k] = stage_q[k] == WATCH_TAKEN
        && !(run_valid && u_acqctl.context_q[u_acqctl.run_slot_q].entry.job.tag[k]);
  end

  // The second watched job may pass the first only if the first is a
  // reacquisition job whose capture has not started and the second a host
  // job with FRESH = 0. a_overtake_current adds that it names the current
  // snapshot.
  assign may_overtake = watch_reacq_q[0] && !captured_q && !watch_fresh_q[1] && !watch_reacq_q[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_q        <= '0;
      records_q     <= '0;
      stage_q[0]    <= WATCH_NONE;
      stage_q[1]    <= WATCH_NONE;
      watch_fresh_q <= '0;
      watch_reacq_q <= '0;
      position_q[0] <= '0;
      position_q[1] <= '0;
      captured_q    <= 1'b0;
      flushed_q     <= '0;
      cancelled_q   <= '0;
      gap_q         <= '0;
      run_age_q     <= '0;
      busy_run_q    <= '0;
      record_wait_q <= '0;
      stop_q        <= 1'b0;
      idle_seen_q   <= 1'b0;
    end else begin
      jobs_q    <= jobs_q + COUNT_W'(host_push) + COUNT_W'(reacq_push) - COUNT_W'(record_push);
      records_q <= records_q + COUNT_W'(record_push) - COUNT_W'(record_take);

      for (int k = 0; k < 2; k++) begin
        unique case (stage_q[k])
          WATCH_NONE: begin
            if (push_watch[k]) begin
              stage_q[k]       <= WATCH_QUEUED;
              watch_fresh_q[k] <= host_push && host_watch_q[k] ? host_fresh_q : 1'b1;
              watch_reacq_q[k] <= !(host_push && host_watch_q[k]);
            end
          end
          WATCH_QUEUED: begin
            if (end_watch[k]) begin
              stage_q[k] <= WATCH_ENDED;
            end else if (pop_watch[k]) begin
              stage_q[k] <= WATCH_TAKEN;
            end
          end
          WATCH_TAKEN: begin
            if (end_watch[k]) begin
              stage_q[k] <= WATCH_ENDED;
            end
          end
          WATCH_ENDED: begin
            if (record_take && position_q[k] == '0) begin
              stage_q[k] <= WATCH_DONE;
            end
          end
          default: ;
        endcase

        // Records ahead of the watched one in the record queue
        if (end_watch[k]) begin
          position_q[k] <= 2'(records_q - COUNT_W'(record_take));
        end else if (record_take && position_q[k] != '0) begin
          position_q[k] <= position_q[k] - 1'b1;
        end
      end

      // Jobs queued or taken for the next search when a flush acts, and jobs
      // taken for the next search when a capture abort acts
      for (int k = 0; k < 2; k++) begin
        if (u_acqctl.flush_strobe_q && (stage_q[k] == WATCH_QUEUED || watch_next[k])) begin
          flushed_q[k] <= 1'b1;
        end
        if (u_acqctl.capture_abort && watch_next[k] && !u_acqctl.promote) begin
          cancelled_q[k] <= 1'b1;
        end
      end

      if (job_capture && queue_head.job.tag[0]) begin
        captured_q <= 1'b1;
      end

      // Cycles since the last job left the queue, while one waits
      if (queue_pop || queue_level == '0) begin
        gap_q <= '0;
      end else if (gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end

      if (run_start) begin
        run_age_q <= '0;
      end else if (run_valid && run_age_q != '1) begin
        run_age_q <= run_age_q + 1'b1;
      end

      busy_run_q    <= test_busy ? busy_run_q + 1'b1 : '0;
      record_wait_q <= acq_host_record.valid && !env_record_ready ? record_wait_q + 1'b1 : '0;

      stop_q <= env_stop;
      if (!env_stop) begin
        idle_seen_q <= 1'b0;
      end else if (acqctl_pwr_idle) begin
        idle_seen_q <= 1'b1;
      end
    end
  end

`ifdef FV_ORDER
  `define FV_QUEUE_STATE
`endif
`ifdef FV_CURRENT
  `define FV_QUEUE_STATE
`endif
`ifdef FV_BOUND
`ifndef FV_COVER
  `define FV_QUEUE_STATE
`endif
`endif

`ifdef FORMAL
  // ===========================================================================
  // Environment
  // ===========================================================================
  always_comb begin
    assume (rst_n == !init_q);
  end

  // APB needs a setup cycle before every access
  always_comb begin
    if (write_q) begin
      assume (!env_write);
    end
  end

`ifndef FV_BOUND
  // Each watch bit marks one job. The second watched job is pushed after the
  // first, or as the reacquisition job beside a host push of the first.
  always_comb begin
    if (host_push) begin
      assume (!(&host_watch_q));
    end
    if (reacq_push) begin
      assume (!(&env_reacq_watch));
    end
    for (int k = 0; k < 2; k++) begin
      if (push_watch[k]) begin
        assume (stage_q[k] == WATCH_NONE);
        assume (!(host_push && host_watch_q[k] && reacq_push && env_reacq_watch[k]));
      end
    end
    if (push_watch[1]) begin
      assume (stage_q[0] != WATCH_NONE || (host_push && host_watch_q[0] && reacq_push && env_reacq_watch[1]));
    end
  end
`endif

  // The stop stays high until the queue has been seen idle
  always_comb begin
    if (stop_q && !idle_seen_q) begin
      assume (env_stop);
    end
  end

  // Search abstraction. A test is made only while a job runs, and a job
  // ends from the decision stage of its test.
  always_comb begin
    if (test_busy) begin
      assume (run_valid);
    end
    if (test_decide) begin
      assume (test_busy);
    end
    if (job_end) begin
      assume (run_valid && test_decide);
    end
  end

`ifdef FV_BOUND
  // The host writes no capture abort here, because PDR did not close the
  // bound with it within 40 minutes
  always_comb begin
    assume (!env_capture);
  end

  // A search runs SEARCH_MIN to SEARCH_MAX cycles and a test holds an abort
  // for at most three. The host takes an ACQ record within RECORD_WAIT cycles
  // until the sleep drain.
  always_comb begin
    if (job_end) begin
      assume (run_age_q >= AGE_W'(SEARCH_MIN));
    end
    if (run_valid) begin
      assume (run_age_q <= AGE_W'(SEARCH_MAX));
    end
    if (busy_run_q == 2'd3) begin
      assume (!test_busy);
    end
    if (!idle_seen_q) begin
      assume (record_wait_q <= 2'(RECORD_WAIT));
    end
  end
`else
  // A search lasts far longer than the host takes to accept a record, so it
  // never ends into a full record queue (a_record_space in simulation)
  always_comb begin
    if (job_end) begin
      assume (record_level < RECORD_LEVEL_W'(RECORD_DEPTH));
    end
  end
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================
`ifdef FV_RECORDS
  // Every job pushed is waiting, running or ended, and the record queue
  // holds exactly the records not yet taken
  a_jobs_held :
  assert property (@(posedge clk) !rst_n || jobs_q == COUNT_W'(jobs_waiting) + COUNT_W'(run_valid));

  a_records_held :
  assert property (@(posedge clk) !rst_n || records_q == COUNT_W'(record_level));

  a_record_space :
  assert property (@(posedge clk) !rst_n || !record_push || record_level < RECORD_LEVEL_W'(RECORD_DEPTH));

  // A watched job leaves the queue once, ends once and gives one record,
  // which the host takes in end order
  for (genvar k = 0; k < 2; k++) begin : g_records
    a_pop_once :
    assert property (@(posedge clk) !rst_n || !pop_watch[k] || stage_q[k] == WATCH_QUEUED);

    a_end_once :
    assert property (@(posedge clk) !rst_n || !end_watch[k] || stage_q[k] == WATCH_TAKEN
                     || (stage_q[k] == WATCH_QUEUED && pop_watch[k]));

    a_take_order :
    assert property (@(posedge clk) !rst_n || !record_take
                     || take_watch[k] == (stage_q[k] == WATCH_ENDED && position_q[k] == '0));
  end

  // The sleep stop ends every job before ACQ_STOP ends
  a_stop_empty :
  assert property (@(posedge clk) !rst_n || !env_stop || !acqctl_pwr_idle
                   || (jobs_q == '0 && records_q == '0));

  // The two heads' order stamps never differ by more than the reacquisition
  // places, so their comparison cannot wrap
  logic [STAMP_W-1:0] stamp_gap;

  assign stamp_gap = u_acqctl.u_intake.host_head.stamp - u_acqctl.u_intake.reacq_head.stamp;

  a_stamp_window :
  assert property (@(posedge clk) !rst_n || !u_acqctl.u_intake.host_valid || !u_acqctl.u_intake.reacq_valid
                   || stamp_gap <= STAMP_W'(REACQ_DEPTH));
`endif

`ifdef FV_FLUSH
  // A job queued or taken for the next search when a flush acts ends aborted,
  // and a job pushed later is never dropped or cancelled by it. A capture
  // abort also cancels the job taken for the next search.
  logic [1:0] flushed_now;

  for (genvar k = 0; k < 2; k++) begin : g_flush
    assign flushed_now[k] = flushed_q[k]
        || (u_acqctl.flush_strobe_q && (stage_q[k] == WATCH_QUEUED || watch_next[k]));

    a_flush_aborts :
    assert property (@(posedge clk) !rst_n || !end_watch[k] || !flushed_q[k]
                     || push_result.status == ACQ_ABORTED);

    a_flush_keeps :
    assert property (@(posedge clk) !rst_n || !end_watch[k] || flushed_now[k]
                     || !(u_acqctl.drop_exec || (u_acqctl.cancel_exec && !cancelled_q[k])));
  end

  // No job leaves the queue ahead of an earlier flushed job
  a_flush_order :
  assert property (@(posedge clk) !rst_n || !pop_watch[1] || stage_q[0] != WATCH_QUEUED || !flushed_now[0]);
`endif

`ifdef FV_ORDER
  // Jobs leave the queue in push order, but for the specified overtaking
  a_push_order :
  assert property (@(posedge clk) !rst_n || !pop_watch[1] || stage_q[0] != WATCH_QUEUED || may_overtake);
`endif

`ifdef FV_CURRENT
  // A host job that passes a waiting reacquisition job names the current
  // snapshot
  a_overtake_current :
  assert property (@(posedge clk) !rst_n || !pop_watch[1] || stage_q[0] != WATCH_QUEUED
                   || (u_acqctl.current_exists && queue_head.snapshot_id == u_acqctl.current_id));
`endif

`ifdef FV_QUEUE_STATE
  // ===========================================================================
  // Queue invariants
  // ===========================================================================
  // The order and bound proofs close only with the queue state that their
  // properties rest on. FIFO pointers, the order stamps of both FIFOs, where
  // each watched job is and which head a started capture holds are asserted
  // with them.
  localparam int unsigned HOST_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned HOST_LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned REACQ_PTR_W = REACQ_DEPTH > 1 ? $clog2(REACQ_DEPTH) : 1;
  localparam int unsigned REACQ_LEVEL_W = $clog2(REACQ_DEPTH + 1);

  typedef struct packed {
    logic [STAMP_W-1:0] stamp;
    queued_job_t        entry;
  } stamped_job_t;

  // Pointer sums wrap in a few bits rather than through a remainder, to keep
  // the solver's arithmetic small
  localparam int unsigned SUM_W = 5;

  function automatic logic [SUM_W-1:0] wrap(input logic [SUM_W-1:0] sum,
                                            input logic [SUM_W-1:0] depth);
    return sum >= depth ? sum - depth : sum;
  endfunction

  logic         [   HOST_PTR_W-1:0] host_read;
  logic         [   HOST_PTR_W-1:0] host_write;
  logic         [ HOST_LEVEL_W-1:0] host_level;
  logic         [  REACQ_PTR_W-1:0] reacq_read;
  logic         [  REACQ_PTR_W-1:0] reacq_write;
  logic         [REACQ_LEVEL_W-1:0] reacq_level;
  logic         [      STAMP_W-1:0] stamp_next;
  logic         [        SUM_W-1:0] host_end;
  logic         [        SUM_W-1:0] reacq_end;
  stamped_job_t                     host_slot   [QUEUE_DEPTH];
  logic         [   HOST_PTR_W-1:0] host_rank   [QUEUE_DEPTH];
  logic         [  QUEUE_DEPTH-1:0] host_live;
  logic         [      STAMP_W-1:0] host_age    [QUEUE_DEPTH];
  stamped_job_t                     reacq_slot  [REACQ_DEPTH];
  logic         [  REACQ_PTR_W-1:0] reacq_rank  [REACQ_DEPTH];
  logic         [  REACQ_DEPTH-1:0] reacq_live;
  logic         [      STAMP_W-1:0] reacq_age   [REACQ_DEPTH];
  logic         [      STAMP_W-1:0] reacq_older [REACQ_DEPTH];

  assign host_read   = u_acqctl.u_intake.u_queue.rd_ptr_q;
  assign host_write  = u_acqctl.u_intake.u_queue.wr_ptr_q;
  assign host_level  = u_acqctl.u_intake.u_queue.level_q;
  assign reacq_read  = u_acqctl.u_intake.u_reacq_queue.rd_ptr_q;
  assign reacq_write = u_acqctl.u_intake.u_reacq_queue.wr_ptr_q;
  assign reacq_level = u_acqctl.u_intake.u_reacq_queue.level_q;
  assign stamp_next  = u_acqctl.u_intake.stamp_q;
  assign host_end    = wrap(SUM_W'(host_read) + SUM_W'(host_level), SUM_W'(QUEUE_DEPTH));
  assign reacq_end   = wrap(SUM_W'(reacq_read) + SUM_W'(reacq_level), SUM_W'(REACQ_DEPTH));

  // Rank is the place from the FIFO head, and age the reacquisition pushes
  // since the entry was pushed
  for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_host_slot
    assign host_slot[slot] = u_acqctl.u_intake.u_queue.mem_q[slot];
    assign host_rank[slot] = HOST_PTR_W'(slot) >= host_read ? HOST_PTR_W'(slot) - host_read
        : HOST_PTR_W'(slot + QUEUE_DEPTH) - host_read;
    assign host_live[slot] = HOST_LEVEL_W'(host_rank[slot]) < host_level;
    assign host_age[slot] = stamp_next - host_slot[slot].stamp;
  end

  for (genvar slot = 0; slot < REACQ_DEPTH; slot++) begin : g_reacq_slot
    assign reacq_slot[slot] = u_acqctl.u_intake.u_reacq_queue.mem_q[slot];
    assign reacq_rank[slot] = REACQ_PTR_W'(slot) >= reacq_read ? REACQ_PTR_W'(slot) - reacq_read
        : REACQ_PTR_W'(slot + REACQ_DEPTH) - reacq_read;
    assign reacq_live[slot] = REACQ_LEVEL_W'(reacq_rank[slot]) < reacq_level;
    assign reacq_age[slot] = stamp_next - reacq_slot[slot].stamp;
    assign reacq_older[slot] = STAMP_W'(reacq_level) - STAMP_W'(reacq_rank[slot]);
  end

  // FIFO pointers and flags follow the level. Ready is also low for one
  // cycle after reset, when the FIFO is empty.
  a_host_fifo :
  assert property (@(posedge clk) !rst_n || (host_level <= HOST_LEVEL_W'(QUEUE_DEPTH)
                   && SUM_W'(host_read) < SUM_W'(QUEUE_DEPTH) && SUM_W'(host_write) == host_end
                   && (u_acqctl.u_intake.u_queue.wr_ready_q ? host_level != HOST_LEVEL_W'(QUEUE_DEPTH)
                   : host_level == HOST_LEVEL_W'(QUEUE_DEPTH) || host_level == '0)
                   && u_acqctl.u_intake.u_queue.rd_valid_q == (host_level != '0)));

  a_reacq_fifo :
  assert property (@(posedge clk) !rst_n || (reacq_level <= REACQ_LEVEL_W'(REACQ_DEPTH)
                   && SUM_W'(reacq_read) < SUM_W'(REACQ_DEPTH) && SUM_W'(reacq_write) == reacq_end
                   && (u_acqctl.u_intake.u_reacq_queue.wr_ready_q ? reacq_level != REACQ_LEVEL_W'(REACQ_DEPTH)
                   : reacq_level == REACQ_LEVEL_W'(REACQ_DEPTH) || reacq_level == '0)
                   && u_acqctl.u_intake.u_reacq_queue.rd_valid_q == (reacq_level != '0)));

  // Reacquisition stamps run on from the head without a gap, and host stamps
  // never fall behind the reacquisition head or decrease along the FIFO
  for (genvar slot = 0; slot < REACQ_DEPTH; slot++) begin : g_reacq_stamp
    a_reacq_stamp :
    assert property (@(posedge clk) !rst_n || !reacq_live[slot] || reacq_age[slot] == reacq_older[slot]);
  end

  for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_host_stamp
    a_host_stamp :
    assert property (@(posedge clk) !rst_n || !host_live[slot] || host_age[slot] <= STAMP_W'(reacq_level));

    for (genvar later = 0; later < QUEUE_DEPTH; later++) begin : g_later
      a_host_stamp_order :
      assert property (@(posedge clk) !rst_n || !(host_live[slot] && host_live[later])
                       || host_rank[slot] >= host_rank[later] || host_age[slot] >= host_age[later]);
    end
  end

  // A head checked or captured is still there, and a captured head was the
  // older of the two heads unless it came from the host with no older
  // reacquisition job waiting
  a_eval_valid :
  assert property (@(posedge clk) !rst_n || !u_acqctl.u_intake.head_eval_valid_q || u_acqctl.queue_valid);

  a_captured_valid :
  assert property (@(posedge clk) !rst_n || !u_acqctl.u_intake.head_captured_q || u_acqctl.queue_valid);

  a_captured_host :
  assert property (@(posedge clk) !rst_n || !u_acqctl.u_intake.head_captured_q || u_acqctl.u_intake.select_q
                   || host_age[host_read] >= STAMP_W'(reacq_level));

  for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_captured_reacq
    a_captured_reacq :
    assert property (@(posedge clk) !rst_n || !u_acqctl.u_intake.head_captured_q || !u_acqctl.u_intake.select_q
                     || !host_live[slot] || host_age[slot] < STAMP_W'(reacq_level));
  end

`ifndef FV_BOUND
  // Places holding each watched job
  logic [1:0] host_watched [2];
  logic [1:0] reacq_watched[2];
  logic [1:0] run_watched;
  logic [1:0] next_watched;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      host_watched[k]  = '0;
      reacq_watched[k] = '0;
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        host_watched[k] += 2'(host_live[slot] && host_slot[slot].entry.job.tag[k]);
      end
      for (int slot = 0; slot < REACQ_DEPTH; slot++) begin
        reacq_watched[k] += 2'(reacq_live[slot] && reacq_slot[slot].entry.job.tag[k]);
      end
      run_watched[k] = run_valid && u_acqctl.context_q[u_acqctl.run_slot_q].entry.job.tag[k];
      next_watched[k] = u_acqctl.next_valid_q && u_acqctl.context_q[!u_acqctl.run_slot_q].entry.job.tag[k];
    end
  end

  // The second watched job is never pushed ahead of the first, and each is
  // in the one place that its stage names
  a_watch_sequence :
  assert property (@(posedge clk) !rst_n || stage_q[0] != WATCH_NONE || stage_q[1] == WATCH_NONE);

  for (genvar k = 0; k < 2; k++) begin : g_place
    a_watch_place :
    assert property (@(posedge clk) !rst_n
                     || (stage_q[k] == WATCH_QUEUED ? host_watched[k] == 2'(!watch_reacq_q[k])
                     && reacq_watched[k] == 2'(watch_reacq_q[k]) && !run_watched[k] && !next_watched[k]
                     : stage_q[k] == WATCH_TAKEN ? host_watched[k] == '0 && reacq_watched[k] == '0
                     && run_watched[k] != next_watched[k]
                     : stage_q[k] <= WATCH_DONE && host_watched[k] == '0 && reacq_watched[k] == '0
                     && !run_watched[k] && !next_watched[k]));

    for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_fresh
      a_watch_fresh :
      assert property (@(posedge clk) !rst_n || !host_live[slot] || !host_slot[slot].entry.job.tag[k]
                       || host_slot[slot].entry.job.fresh_capture == watch_fresh_q[k]);
    end
  end

  // The first watched job is ahead of the second in its FIFO, and across the
  // FIFOs the stamps order them as pushed
  for (genvar first = 0; first < QUEUE_DEPTH; first++) begin : g_order_host
    for (genvar second = 0; second < QUEUE_DEPTH; second++) begin : g_host
      a_order_host :
      assert property (@(posedge clk) !rst_n || !host_live[first] || !host_slot[first].entry.job.tag[0]
                       || !host_live[second] || !host_slot[second].entry.job.tag[1]
                       || host_rank[first] < host_rank[second]);
    end
    for (genvar second = 0; second < REACQ_DEPTH; second++) begin : g_reacq
      a_order_host_reacq :
      assert property (@(posedge clk) !rst_n || !host_live[first] || !host_slot[first].entry.job.tag[0]
                       || !reacq_live[second] || !reacq_slot[second].entry.job.tag[1]
                       || host_age[first] >= reacq_older[second]);

      a_order_reacq_host :
      assert property (@(posedge clk) !rst_n || !reacq_live[second] || !reacq_slot[second].entry.job.tag[0]
                       || !host_live[first] || !host_slot[first].entry.job.tag[1]
                       || host_age[first] < reacq_older[second]);
    end
  end

  for (genvar first = 0; first < REACQ_DEPTH; first++) begin : g_order_reacq
    for (genvar second = 0; second < REACQ_DEPTH; second++) begin : g_reacq
      a_order_reacq :
      assert property (@(posedge clk) !rst_n || !reacq_live[first] || !reacq_slot[first].entry.job.tag[0]
                       || !reacq_live[second] || !reacq_slot[second].entry.job.tag[1]
                       || reacq_rank[first] < reacq_rank[second]);
    end
  end

  // A capture started for the first watched job holds it at the head
  a_captured_watch :
  assert property (@(posedge clk) !rst_n || !captured_q || stage_q[0] != WATCH_NONE);

  a_captured_head :
  assert property (@(posedge clk) !rst_n || !captured_q || stage_q[0] != WATCH_QUEUED
                   || (u_acqctl.u_intake.head_captured_q && queue_head.job.tag[0]));
`endif
`endif

`ifdef FV_BOUND
`ifndef FV_COVER
  // ===========================================================================
  // Bound invariants
  // ===========================================================================
  // A pending host push always finds a place, a flush never counts more jobs
  // than are queued, and the next job outlives the running one only when it
  // is cancelled
  a_jobs_room :
  assert property (@(posedge clk) !rst_n || (jobs_waiting <= QUEUE_LEVEL_W'(QUEUE_DEPTH)
                   && (!host_acq_push || jobs_waiting < QUEUE_LEVEL_W'(QUEUE_DEPTH))));

  a_flush_count :
  assert property (@(posedge clk) !rst_n || u_acqctl.flush_remaining_q <= queue_level);

  a_next_cancel :
  assert property (@(posedge clk) !rst_n || !u_acqctl.next_valid_q || run_valid || u_acqctl.next_cancel_q);

  // The record FIFO follows its level like the job FIFOs. Once the sleep stop
  // has seen the queue idle, only a host push of a write before the stop can
  // add a job, and that job ends by a drop.
  localparam int unsigned RECORD_PTR_W = RECORD_DEPTH > 1 ? $clog2(RECORD_DEPTH) : 1;

  logic [RECORD_PTR_W-1:0] record_read;
  logic [RECORD_PTR_W-1:0] record_write;
  logic [       SUM_W-1:0] record_end;

  assign record_read  = u_acqctl.u_records.rd_ptr_q;
  assign record_write = u_acqctl.u_records.wr_ptr_q;
  assign record_end   = wrap(SUM_W'(record_read) + SUM_W'(record_level), SUM_W'(RECORD_DEPTH));

  a_record_fifo :
  assert property (@(posedge clk) !rst_n || (record_level <= RECORD_LEVEL_W'(RECORD_DEPTH)
                   && SUM_W'(record_read) < SUM_W'(RECORD_DEPTH) && SUM_W'(record_write) == record_end
                   && acq_host_record.valid == (record_level != '0)));

  a_idle_seen :
  assert property (@(posedge clk) !rst_n || !idle_seen_q || (stop_q && !run_valid && !u_acqctl.next_valid_q
                   && SUM_W'(queue_level) + SUM_W'(record_level) <= SUM_W'(1)));
`endif

  // While a job waits, one leaves the queue at least every POP_GAP cycles
  a_pop_gap :
  assert property (@(posedge clk) !rst_n || gap_q < AGE_W'(POP_GAP));

  a_record_space :
  assert property (@(posedge clk) !rst_n || !record_push || record_level < RECORD_LEVEL_W'(RECORD_DEPTH));
`endif

`ifdef FV_COVER
  c_overtake :
  cover property (@(posedge clk) rst_n && pop_watch[1] && stage_q[0] == WATCH_QUEUED);

  c_same_cycle :
  cover property (@(posedge clk) rst_n && host_push && reacq_push && push_watch == 2'b11);

  c_flushed_in_order :
  cover property (@(posedge clk) rst_n && take_watch[1] && stage_q[0] == WATCH_DONE
                  && watch_reacq_q[1] && !watch_reacq_q[0]);

  c_stop_with_jobs :
  cover property (@(posedge clk) rst_n && env_stop && !stop_q && stage_q[0] == WATCH_QUEUED
                  && stage_q[1] == WATCH_QUEUED);

  c_full :
  cover property (@(posedge clk) rst_n && jobs_waiting == QUEUE_LEVEL_W'(QUEUE_DEPTH));

`ifdef FV_BOUND
  // A wait of two cycles under the bound, the longest found, is reached
  // within the depth of this cover run
  c_long_wait :
  cover property (@(posedge clk) rst_n && gap_q == AGE_W'(POP_GAP - 2));
`endif
`endif
`endif

endmodule
