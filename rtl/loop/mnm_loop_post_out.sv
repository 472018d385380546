// =============================================================================
// mnm_loop_post_out.sv : bit stage records, reacquisition offer and counts
// =============================================================================

module mnm_loop_post_out
  import mnm_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,
    input logic count_clear,

    // Row update
    input logic     apply,
    input logic     bits_due,
    input record_t  bits_record,
    input logic     event_due,
    input record_t  event_record,
    input logic     offer,
    input acq_job_t job,
    input channel_t channel,
    input logic     cancel,

    // Host and job queue
    output record_req_t  post_host_record,
    input  logic         host_post_record_ready,
    output acq_job_req_t post_acq_job,
    input  logic         acq_post_job_ready,

    // Status
    output logic            job_taken,
    output channel_t        job_channel,
    output logic     [31:0] reacq_pushed,
    output logic     [31:0] reacq_refused,
    output logic     [31:0] reacq_cancelled,
    output logic     [31:0] record_drops,
    output logic            loss_event,
    output logic            idle
);

  localparam int unsigned OUTBOX_DEPTH = 4;
  localparam int unsigned OUTBOX_W = $bits(ring_e) + RECORD_W;
  localparam int unsigned COUNT_W = 32;

  typedef logic [COUNT_W-1:0] count_t;

  logic                                  bits_due_q;
  logic                                  event_due_q;
  record_t                               bits_record_q;
  record_t                               event_record_q;
  logic                                  outbox_push;
  logic                                  outbox_ready;
  logic     [              OUTBOX_W-1:0] outbox_in;
  logic     [              OUTBOX_W-1:0] outbox_out;
  logic                                  outbox_valid;
  logic     [$clog2(OUTBOX_DEPTH+1)-1:0] outbox_level;
  logic                                  drop;
  logic                                  job_valid_q;
  acq_job_t                              job_q;
  channel_t                              job_channel_q;
  logic                                  job_refused;
  logic                                  loss_event_q;
  count_t                                pushed_q;
  count_t                                refused_q;
  count_t                                cancelled_q;
  count_t                                drops_q;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  // A dump that completes a BITS record and declares loss of lock pushes the
  // BITS record first and the EVENT record in the next cycle
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      bits_due_q  <= 1'b0;
      event_due_q <= 1'b0;
    end else if (apply) begin
      bits_due_q  <= bits_due;
      event_due_q <= event_due;
    end else if (bits_due_q) begin
      bits_due_q <= 1'b0;
    end else begin
      event_due_q <= 1'b0;
    end
  end

  always_ff @(posedge core_clk) begin
    if (apply) begin
      bits_record_q  <= bits_record;
      event_record_q <= event_record;
    end
  end

  assign outbox_push = bits_due_q || event_due_q;
  assign outbox_in = bits_due_q ? {RING_BITS, bits_record_q} : {RING_MEAS, event_record_q};
  assign drop = outbox_push && !outbox_ready;

  mnm_sync_fifo #(
      .WIDTH(OUTBOX_W),
      .DEPTH(OUTBOX_DEPTH)
  ) u_outbox (
      .clk     (core_clk),
      .rst_n   (core_rst_n),
      .wr_valid(outbox_push),
      .wr_ready(outbox_ready),
      .wr_data (outbox_in),
      .rd_valid(outbox_valid),
      .rd_ready(host_post_record_ready),
      .rd_data (outbox_out),
      .level   (outbox_level)
  );

  logic unused_level;
  assign unused_level = ^outbox_level;

  assign post_host_record.valid = outbox_valid;
  assign post_host_record.ring = ring_e'(outbox_out[RECORD_W]);
  assign post_host_record.record = outbox_out[RECORD_W-1:0];

  // ---------------------------------------------------------------------------
  // Reacquisition job
  // ---------------------------------------------------------------------------
  // The offer is held for one cycle only. The queue answers in that cycle,
  // and a refusal leaves the job pending for the channel's next dump.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      job_valid_q <= 1'b0;
    end else begin
      job_valid_q <= apply && offer;
    end
  end

  always_ff @(posedge core_clk) begin
    if (apply) begin
      job_channel_q <= channel;
      job_q         <= job;
    end
  end

  assign post_acq_job.valid = job_valid_q;
  assign post_acq_job.job = job_q;
  assign job_taken = job_valid_q && acq_post_job_ready;
  assign job_refused = job_valid_q && !acq_post_job_ready;
  assign job_channel = job_channel_q;

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  function automatic count_t count_step(count_t value, logic step, logic clear);
    if (clear) begin
      return '0;
    end
    if (step && value != '1) begin
      return value + COUNT_W'(1);
    end
    return value;
  endfunction

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      loss_event_q <= 1'b0;
      pushed_q     <= '0;
      refused_q    <= '0;
      cancelled_q  <= '0;
      drops_q      <= '0;
    end else begin
      loss_event_q <= apply && event_due;
      pushed_q     <= count_step(pushed_q, job_taken, count_clear);
      refused_q    <= count_step(refused_q, job_refused, count_clear);
      cancelled_q  <= count_step(cancelled_q, apply && cancel, count_clear);
      drops_q      <= count_step(drops_q, drop, count_clear);
    end
  end

  assign reacq_pushed    = pushed_q;
  assign reacq_refused   = refused_q;
  assign reacq_cancelled = cancelled_q;
  assign record_drops    = drops_q;
  assign loss_event      = loss_event_q;

  assign idle            = !bits_due_q && !event_due_q && !outbox_valid && !job_valid_q;

endmodule
