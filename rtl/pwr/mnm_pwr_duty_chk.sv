// =============================================================================
// mnm_pwr_duty_chk.sv : duty-cycle sleep start at its slot
// =============================================================================

module mnm_pwr_duty_chk
  import mnm_pkg::*;
(
    input logic                        core_clk,
    input logic                        core_rst_n,
    input logic                        sleep_request,
    input logic                        duty_enable,
    input logic    [    WAKE_MS_W-1:0] wake_ms,
    input logic    [SLEEP_STATE_W-1:0] sleep_state,
    input logic                        tbase_slot,
    input rxtime_t                     tbase_rxtime,
    input logic                        resume,
    input block_t                      resume_block
);

  localparam int unsigned BLOCK_SLOTS_LOG2 = 8;

  localparam logic [SLEEP_STATE_W-1:0] STATE_AWAKE = SLEEP_STATE_W'(0);
  localparam logic [SLEEP_STATE_W-1:0] STATE_ACQ_STOP = SLEEP_STATE_W'(1);
  localparam logic [SLEEP_STATE_W-1:0] STATE_PROPAGATE = SLEEP_STATE_W'(8);

  // ---------------------------------------------------------------------------
  // End of the wake period
  // ---------------------------------------------------------------------------
  logic                        duty_enable_q;
  logic                        set_after_propagate_q;
  logic    [    WAKE_MS_W-1:0] propagate_wake_ms_q;
  rxtime_t                     period_end_q;
  logic    [SLEEP_STATE_W-1:0] sleep_state_q;
  logic                        sleep_request_q;
  logic                        duty_due_q;
  logic                        duty_set;
  logic                        wake_restart;
  rxtime_t                     set_end;
  rxtime_t                     wake_end;
  rxtime_t                     period_end;
  rxtime_t                     period_left;
  logic                        duty_due;

  assign duty_set = duty_enable && !duty_enable_q;
  assign set_end = tbase_rxtime + rxtime_t'(wake_ms) * rxtime_t'(SLOTS_PER_MS);
  assign wake_end = (rxtime_t'(resume_block) << BLOCK_SLOTS_LOG2)
      + rxtime_t'(propagate_wake_ms_q) * rxtime_t'(SLOTS_PER_MS);

  // A DUTY_EN rise in the last PROPAGATE cycle or later keeps its own period,
  // so the resume strobe restarts the period only for an older rise
  assign wake_restart = resume && !duty_set && !set_after_propagate_q;

  // The period of a rise holds from the rise cycle itself
  assign period_end = duty_set ? set_end : period_end_q;
  assign period_left = period_end - tbase_rxtime;
  assign duty_due = duty_enable && tbase_slot && sleep_state == STATE_AWAKE
      && (period_left == '0 || period_left[RXTIME_W-1]);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      set_after_propagate_q <= 1'b0;
      propagate_wake_ms_q   <= '0;
      period_end_q          <= '0;
    end else begin
      if (duty_set) begin
        set_after_propagate_q <= 1'b1;
      end else if (sleep_state == STATE_PROPAGATE) begin
        set_after_propagate_q <= 1'b0;
      end
      if (sleep_state == STATE_PROPAGATE) begin
        propagate_wake_ms_q <= wake_ms;
      end
      if (wake_restart) begin
        period_end_q <= wake_end;
      end else begin
        period_end_q <= period_end;
      end
    end
  end

  // Previous cycle
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      duty_enable_q   <= 1'b0;
      sleep_state_q   <= STATE_AWAKE;
      sleep_request_q <= 1'b0;
      duty_due_q      <= 1'b0;
    end else begin
      duty_enable_q   <= duty_enable;
      sleep_state_q   <= sleep_state;
      sleep_request_q <= sleep_request;
      duty_due_q      <= duty_due;
    end
  end

  // ---------------------------------------------------------------------------
  // Sleep start
  // ---------------------------------------------------------------------------
  a_duty_sleep_on_time :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      duty_due_q |-> sleep_state == STATE_ACQ_STOP)
  else
    $error(
        "%m: wake period ended at slot %0d, state %0d instead of ACQ_STOP",
        period_end_q,
        sleep_state
    );

  a_sleep_start_requested :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      sleep_state_q == STATE_AWAKE && sleep_state != STATE_AWAKE |-> sleep_request_q || duty_due_q)
  else
    $error(
        "%m: sleep started at slot %0d without SLEEP_REQ or the end of a wake period (slot %0d)",
        tbase_rxtime,
        period_end_q
    );

endmodule

`ifndef SYNTHESIS
bind mnm_pwr mnm_pwr_duty_chk u_pwr_duty_chk (
    .core_clk     (core_clk),
    .core_rst_n   (core_rst_n),
    .sleep_request(host_pwr_cfg.sleep_request),
    .duty_enable  (host_pwr_cfg.duty_enable),
    .wake_ms      (host_pwr_cfg.wake_ms),
    .sleep_state  (pwr_host_status.sleep_state),
    .tbase_slot   (tbase_slot),
    .tbase_rxtime (tbase_rxtime),
    .resume       (pwr_tbase_sleep.resume),
    .resume_block (pwr_tbase_sleep.resume_block)
);
`endif
