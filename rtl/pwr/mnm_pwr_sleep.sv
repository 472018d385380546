// =============================================================================
// mnm_pwr_sleep.sv : sleep entry, wake and duty cycle sequencer
// =============================================================================

module mnm_pwr_sleep
  import mnm_pkg::*;
#(
    parameter int unsigned TICK_W = 32
) (
    input logic clk,
    input logic rst_n,

    // Registers
    input logic                     sleep_request,
    input logic                     duty_enable,
    input logic                     acq_retain,
    input logic [SLEEP_TICKS_W-1:0] sleep_ticks,
    input logic [    WAKE_MS_W-1:0] wake_ms,
    input logic                     time_unknown_clear,

    // Receiver time and ticks
    input logic                 tbase_slot,
    input rxtime_t              tbase_rxtime,
    input logic    [TICK_W-1:0] tick_count,
    input logic                 tick_step,
    input logic                 cal_valid,
    input logic    [      31:0] cal_value,
    input logic    [       4:0] cal_shift,

    // Units
    input  logic              acqctl_pwr_idle,
    input  sleep_trk_status_t trk_pwr_sleep,
    input  logic              loop_pwr_idle,
    input  logic              tbase_pwr_idle,
    input  logic              host_pwr_drained,
    input  logic              acq_settled,
    input  logic              snap_settled,
    output logic              pwr_acq_stop,
    output sleep_trk_ctrl_t   pwr_trk_sleep,
    output sleep_tbase_ctrl_t pwr_tbase_sleep,
    output logic              pwr_fe_disable,
    output logic              pwr_host_drain,
    output logic              acq_release,
    output logic              cal_restart,

    // Always-on domain
    input  logic                     aon_sleep_ack,
    input  logic                     aon_sleep_woke,
    input  logic                     aon_sleep_armed,
    input  logic                     aon_sleep_lost,
    output logic                     core_sleep_req,
    output logic                     core_sleep_arm,
    output logic [SLEEP_TICKS_W-1:0] core_sleep_ticks,

    // Status
    output logic [SLEEP_STATE_W-1:0] sleep_state,
    output logic                     time_unknown,
    output logic                     nominal,
    output logic [             31:0] sleep_count,
    output logic [             31:0] sleep_elapsed,
    output logic [             31:0] sleep_resume,
    output logic                     wake_event
);

  localparam int unsigned BLOCK_SLOT_SHIFT = 8;
  localparam block_t RESUME_OFFSET = BLOCK_W'(RESUME_BLOCKS);
  localparam logic [31:0] NOMINAL_CAL = 32'd639375;
  localparam logic [4:0] NOMINAL_SHIFT = 5'd8;

  typedef enum logic [SLEEP_STATE_W-1:0] {
    AWAKE     = 4'd0,
    ACQ_STOP  = 4'd1,
    TRK_STOP  = 4'd2,
    TIME_STOP = 4'd3,
    DRAIN     = 4'd4,
    NOTE      = 4'd5,
    ASLEEP    = 4'd6,
    WAKE_TIME = 4'd7,
    PROPAGATE = 4'd8,
    RESUME    = 4'd9
  } state_e;

  state_e                      state_q;
  state_e                      state_next;
  logic                        state_new_q;
  logic                        held_seen_q;

  logic                        ack_sync;
  logic                        woke_sync;
  logic                        armed_sync;
  logic                        arm_done_q;
  logic                        lost_sync;
  logic                        lost_q;
  logic                        lost_now;

  logic                        note;
  logic                        set;
  rxtime_t                     t0_q;
  logic    [       TICK_W-1:0] tick0_q;
  logic                        sleep_req_q;
  logic                        sleep_arm_q;
  logic    [SLEEP_TICKS_W-1:0] sleep_ticks_q;

  logic                        edge_seen_q;
  logic    [       TICK_W-1:0] tick_expect_q;
  logic    [       TICK_W-1:0] ticks_q;
  logic                        calc_start;
  logic                        calc_busy;
  logic                        calc_done;
  rxtime_t                     calc_slots;
  logic                        calc_lost_q;
  logic                        calc_nominal_q;
  logic                        calc_ready_q;
  rxtime_t                     resume_time;
  logic                        start_q;
  logic                        calc_ready;
  rxtime_t                     elapsed_q;
  rxtime_t                     t1_q;
  block_t                      resume_q;

  logic                        duty_enable_q;
  logic                        duty_start;
  logic                        duty_restart;
  logic                        duty_add_q;
  logic    [    WAKE_MS_W-1:0] duty_wake_ms_q;
  logic                        duty_due;
  rxtime_t                     duty_period;
  rxtime_t                     duty_end_q;

  logic                        fe_disable_q;

  logic                        time_unknown_q;
  logic                        nominal_q;
  logic    [             31:0] sleep_count_q;
  logic    [             31:0] sleep_elapsed_q;
  logic    [             31:0] sleep_resume_q;
  logic                        wake_event_q;

  // ---------------------------------------------------------------------------
  // Crossings from the AON domain
  // ---------------------------------------------------------------------------
  mnm_sync2 #(
      .WIDTH      (4),
      .RESET_VALUE(4'b0000)
  ) u_aon_sync (
      .clk   (clk),
      .rst_n (rst_n),
      .sync_d({aon_sleep_lost, aon_sleep_armed, aon_sleep_woke, aon_sleep_ack}),
      .sync_q({lost_sync, armed_sync, woke_sync, ack_sync})
  );

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  assign note = state_q == NOTE && !state_new_q && tick_step;
  assign lost_now = lost_q || lost_sync;

  // Receiver time is set only at the tick after the one the arithmetic was
  // started for, and only if the tick count moved by exactly one between
  // them, because the first change seen after the clock restarts may be the
  // stale count catching up.
  assign set = state_q == WAKE_TIME && !state_new_q && tick_step && edge_seen_q && calc_ready
      && tick_count == tick_expect_q && calc_lost_q == lost_now;

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      AWAKE: begin
        if (sleep_request || duty_due) begin
          state_next = ACQ_STOP;
        end
      end
      ACQ_STOP: begin
        if (!state_new_q && acqctl_pwr_idle) begin
          state_next = TRK_STOP;
        end
      end
      TRK_STOP: begin
        if (!state_new_q && held_seen_q && trk_pwr_sleep.held && loop_pwr_idle) begin
          state_next = TIME_STOP;
        end
      end
      TIME_STOP: begin
        if (!state_new_q && tbase_pwr_idle) begin
          state_next = DRAIN;
        end
      end
      DRAIN: begin
        if (!state_new_q && host_pwr_drained && acq_settled && snap_settled && arm_done_q) begin
          state_next = NOTE;
        end
      end
      NOTE: begin
        if (note) begin
          state_next = ASLEEP;
        end
      end
      ASLEEP: begin
        if (!state_new_q && (woke_sync || lost_sync)) begin
          state_next = WAKE_TIME;
        end
      end
      WAKE_TIME: begin
        if (set) begin
          state_next = PROPAGATE;
        end
      end
      PROPAGATE: begin
        if (trk_pwr_sleep.done) begin
          state_next = RESUME;
        end
      end
      RESUME: begin
        if (!state_new_q && !ack_sync && !woke_sync) begin
          state_next = AWAKE;
        end
      end
      default: state_next = AWAKE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= AWAKE;
      state_new_q <= 1'b0;
    end else begin
      state_q     <= state_next;
      state_new_q <= state_next != state_q;
    end
  end

  // The bit stage lowers loop idle only once it sees held, for its partial
  // records, so idle is taken from the cycle after held rises
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_seen_q <= 1'b0;
    end else begin
      held_seen_q <= trk_pwr_sleep.held;
    end
  end

  // ---------------------------------------------------------------------------
  // Request to the AON domain
  // ---------------------------------------------------------------------------
  // The request flop has the core reset, so a core reset while the clock is
  // stopped withdraws the request at once and the AON domain wakes the core.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sleep_arm_q   <= 1'b0;
      arm_done_q    <= 1'b0;
      sleep_req_q   <= 1'b0;
      sleep_ticks_q <= '0;
      t0_q          <= '0;
      tick0_q       <= '0;
    end else begin
      // Arm handshake with the AON reset flag
      if (state_q == AWAKE && state_next == ACQ_STOP) begin
        sleep_arm_q <= 1'b1;
        arm_done_q  <= 1'b0;
      end else if (sleep_arm_q && armed_sync) begin
        sleep_arm_q <= 1'b0;
      end else if (!sleep_arm_q && !armed_sync && state_q != AWAKE) begin
        arm_done_q <= 1'b1;
      end

      if (note) begin
        sleep_req_q   <= 1'b1;
        sleep_ticks_q <= sleep_ticks;
        t0_q          <= tbase_rxtime;
        tick0_q       <= tick_count;
      end else if (state_next == RESUME) begin
        sleep_req_q <= 1'b0;
      end
    end
  end

  // An AON reset at any point of the sleep is remembered until the next one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= 1'b0;
    end else if (state_q == AWAKE) begin
      lost_q <= 1'b0;
    end else if (state_q inside {ASLEEP, WAKE_TIME} && lost_sync) begin
      lost_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Elapsed time
  // ---------------------------------------------------------------------------
  assign calc_start = state_q == WAKE_TIME && !state_new_q && tick_step && !set && !calc_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_seen_q    <= 1'b0;
      tick_expect_q  <= '0;
      ticks_q        <= '0;
      calc_lost_q    <= 1'b0;
      calc_nominal_q <= 1'b0;
    end else if (state_q != WAKE_TIME) begin
      edge_seen_q <= 1'b0;
    end else if (tick_step && !set) begin
      edge_seen_q <= calc_start;
      if (calc_start) begin
        tick_expect_q  <= tick_count + 1'b1;
        ticks_q        <= lost_now ? '0 : tick_count + 1'b1 - tick0_q;
        calc_lost_q    <= lost_now;
        calc_nominal_q <= !cal_valid;
      end
    end
  end

  mnm_pwr_elapsed #(
      .TICK_W(TICK_W)
  ) u_elapsed (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (calc_start),
      .ticks    (lost_now ? '0 : tick_count + 1'b1 - tick0_q),
      .cal_value(cal_valid ? cal_value : NOMINAL_CAL),
      .cal_shift(cal_valid ? cal_shift : NOMINAL_SHIFT),
      .busy     (calc_busy),
      .done     (calc_done),
      .slots    (calc_slots)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_ready_q <= 1'b0;
      elapsed_q    <= '0;
      t1_q         <= '0;
    end else if (calc_start) begin
      calc_ready_q <= 1'b0;
    end else if (calc_done) begin
      calc_ready_q <= 1'b1;
      elapsed_q    <= calc_slots;
      t1_q         <= t0_q + calc_slots;
    end
  end

  assign calc_ready  = calc_ready_q;

  // t1 is behind receiver time only when the clock did not stop or the AON
  // domain was reset. Receiver time then jumps back to t1, so the resume
  // block is taken from the running time to keep it ahead of the jump.
  assign resume_time = t1_q > tbase_rxtime ? t1_q : tbase_rxtime;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_q <= '0;
      start_q  <= 1'b0;
    end else begin
      start_q <= state_q == PROPAGATE && state_new_q;
      if (state_q == PROPAGATE && state_new_q) begin
        resume_q <= BLOCK_W'(resume_time >> BLOCK_SLOT_SHIFT) + RESUME_OFFSET;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Duty cycle
  // ---------------------------------------------------------------------------
  // The end of the wake period is loaded with its start and WAKE_MS of the
  // same cycle, and the period is added in the next cycle, so that neither
  // the register inputs nor receiver time feed the multiply. No sleep is due
  // in the add cycle.
  assign duty_start = duty_enable && !duty_enable_q;
  assign duty_restart = state_q == PROPAGATE && state_next == RESUME;
  assign duty_period = RXTIME_W'(duty_wake_ms_q) * RXTIME_W'(SLOTS_PER_MS);
  assign duty_due = duty_enable_q && duty_enable && !duty_add_q && tbase_slot
      && tbase_rxtime >= duty_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      duty_enable_q  <= 1'b0;
      duty_add_q     <= 1'b0;
      duty_wake_ms_q <= '0;
      duty_end_q     <= '0;
    end else begin
      duty_enable_q <= duty_enable;
      duty_add_q    <= duty_start || duty_restart;
      if (duty_start || duty_restart) begin
        duty_wake_ms_q <= wake_ms;
      end
      if (duty_start) begin
        duty_end_q <= tbase_rxtime;
      end else if (duty_restart) begin
        duty_end_q <= {resume_q, BLOCK_SLOT_SHIFT'(0)};
      end else if (duty_add_q) begin
        duty_end_q <= duty_end_q + duty_period;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  // A set of TIME_UNKNOWN wins over a software clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_unknown_q  <= 1'b1;
      nominal_q       <= 1'b0;
      sleep_count_q   <= '0;
      sleep_elapsed_q <= '0;
      sleep_resume_q  <= '0;
      wake_event_q    <= 1'b0;
    end else begin
      wake_event_q <= 1'b0;
      if (set && calc_lost_q) begin
        time_unknown_q <= 1'b1;
      end else if (time_unknown_clear) begin
        time_unknown_q <= 1'b0;
      end
      if (set) begin
        nominal_q <= calc_nominal_q;
      end
      if (state_q == RESUME && state_next == AWAKE) begin
        sleep_count_q   <= sleep_count_q + 1'b1;
        sleep_elapsed_q <= ticks_q;
        sleep_resume_q  <= resume_q[31:0];
        wake_event_q    <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Front-end disable
  // ---------------------------------------------------------------------------
  // The front end synchronizes the disable to fe_clk, so it comes from a flop
  // that is high in every cycle of ASLEEP and never from the state decode.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_disable_q <= 1'b0;
    end else begin
      fe_disable_q <= state_next == ASLEEP;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign pwr_acq_stop = state_q inside {ACQ_STOP, TRK_STOP, TIME_STOP, DRAIN, NOTE, ASLEEP, WAKE_TIME,
                                        PROPAGATE};
  assign pwr_host_drain = state_q inside {DRAIN, NOTE, ASLEEP, WAKE_TIME, PROPAGATE};
  assign pwr_fe_disable = fe_disable_q;
  assign acq_release = pwr_host_drain && !acq_retain;

  // Calibration restarts only after the set, because the first change of the
  // tick count after the clock restarts can look like a step.
  assign cal_restart = state_q inside {ASLEEP, WAKE_TIME};

  assign pwr_trk_sleep.hold = state_q inside {TRK_STOP, TIME_STOP, DRAIN, NOTE, ASLEEP, WAKE_TIME,
                                              PROPAGATE};
  assign pwr_trk_sleep.start = start_q;
  assign pwr_trk_sleep.resume_block = resume_q;

  assign pwr_tbase_sleep.asleep = state_q inside {TIME_STOP, DRAIN, NOTE, ASLEEP, WAKE_TIME, PROPAGATE};
  assign pwr_tbase_sleep.note = note;
  assign pwr_tbase_sleep.set = set;
  assign pwr_tbase_sleep.elapsed = elapsed_q;
  assign pwr_tbase_sleep.resume = state_q == RESUME && state_new_q;
  assign pwr_tbase_sleep.resume_block = resume_q;

  assign core_sleep_req = sleep_req_q;
  assign core_sleep_arm = sleep_arm_q;
  assign core_sleep_ticks = sleep_ticks_q;

  assign sleep_state = state_q;
  assign time_unknown = time_unknown_q;
  assign nominal = nominal_q;
  assign sleep_count = sleep_count_q;
  assign sleep_elapsed = sleep_elapsed_q;
  assign sleep_resume = sleep_resume_q;
  assign wake_event = wake_event_q;

  // The stop block is the engines' own business
  logic unused_inputs;
  assign unused_inputs = ^{trk_pwr_sleep.stop_block, resume_time[BLOCK_SLOT_SHIFT-1:0]};

endmodule
