// =============================================================================
// mnm_tbase_epoch.sv : measurement epoch schedule and latch broadcast
// =============================================================================

module mnm_tbase_epoch
  import mnm_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  rxtime_t              rxtime,
    input  logic                 meas_enable,
    input  logic          [15:0] period_ms,
    input  block_mask_t          mask,
    input  block_report_t        report        [NUM_ENGINES],
    input  logic                 asleep,
    input  logic                 move,
    input  rxtime_t              move_limit,
    output logic                 move_done,
    output logic          [15:0] move_skipped,
    output logic                 waiting,
    output latch_t               latch,
    output logic                 epoch_done,
    output rxtime_t              epoch_time,
    output channel_mask_t        epoch_channels
);

  localparam int unsigned LEAD_SLOTS = 512;
  localparam int unsigned PERIOD_W = 30;
  localparam int unsigned SKIP_BITS = 13;
  localparam int unsigned DIV_STEPS = RXTIME_W - SKIP_BITS;
  localparam int unsigned STEP_W = $clog2(DIV_STEPS + 1);
  localparam int unsigned BLOCK_SLOTS_LOG2 = 8;
  localparam int unsigned LATE_BLOCKS = 3;
  localparam int unsigned SKIP_W = 16;

  typedef enum logic [2:0] {
    IDLE,
    SETUP,
    DIVIDE,
    FINISH,
    ROUND,
    NEXT,
    ARMED,
    MOVE
  } state_e;

  state_e                          state_q;
  rxtime_t                         first_slot_q;
  rxtime_t                         base_q;
  logic                            moving_q;
  logic                            move_pending_q;
  logic                            move_start;
  logic                            move_go;
  logic                            move_keep;
  logic                            move_done_q;
  logic          [     SKIP_W-1:0] move_skipped_q;
  logic          [  DIV_STEPS-1:0] quotient_steps;
  logic          [           15:0] period_ms_q;
  logic          [   PERIOD_W-1:0] period_slots_q;
  logic          [   PERIOD_W-1:0] remainder_q;
  logic          [     PERIOD_W:0] trial;
  logic          [  DIV_STEPS-1:0] dividend_q;
  logic          [     STEP_W-1:0] steps_left_q;
  logic                            round_up_q;
  rxtime_t                         epoch_q;
  rxtime_t                         epoch_step;
  block_t                          block_ahead;
  block_t                          late_block_q;
  logic                            latch_valid_q;
  rxtime_t                         lead_slot;
  rxtime_t                         start_slot;

  logic                            mask_seen_q;
  channel_mask_t                   scheduled_q;
  channel_mask_t                   reported_q;
  channel_mask_t                   reported_next;
  block_t                          latch_block;
  logic                            mask_hit;
  logic                            mask_later;
  logic          [NUM_ENGINES-1:0] report_hit;
  channel_mask_t                   report_channel   [NUM_ENGINES];
  logic                            all_in_mask;
  logic                            all_in_scheduled;
  logic                            all_in;
  logic                            late;
  logic                            late_allowed;
  logic                            complete;
  logic                            closed_all_in;

  assign latch_block = epoch_q[RXTIME_W-1:BLOCK_SLOTS_LOG2];

  // ---------------------------------------------------------------------------
  // First epoch
  // ---------------------------------------------------------------------------
  // The first epoch is the smallest multiple of the period at or after
  // rxtime + 512, found from the remainder of a serial restoring division.
  // The period is at least 16368 slots, so the top 13 dividend bits never
  // reach it and the division starts with them as the remainder.
  assign trial = {remainder_q, dividend_q[DIV_STEPS-1]};

  // ---------------------------------------------------------------------------
  // Move past the resume block
  // ---------------------------------------------------------------------------
  // An epoch not taken before a sleep is a multiple of the period, so the
  // remainder of (limit - epoch) is that of the limit and the same division
  // gives the new epoch and, from its quotient, the count of skipped ones.
  assign move_start = state_q == ARMED && move_pending_q && !mask_seen_q && !mask_hit;
  // With a move pending and the latch block not started, only a mask of a
  // later block can close the epoch, so the move tests that compare alone
  // and stays off the rest of the completion test
  assign move_go    = move_start && !mask_later;
  // The limit is held by the caller from the move strobe to the next one
  assign move_keep = move_limit <= epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_pending_q <= 1'b0;
    end else if (move) begin
      move_pending_q <= meas_enable && period_ms != '0;
    end else if (!meas_enable || move_go) begin
      move_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= IDLE;
      steps_left_q <= '0;
      moving_q     <= 1'b0;
    end else if (!meas_enable) begin
      state_q  <= IDLE;
      moving_q <= 1'b0;
    end else begin
      unique case (state_q)
        IDLE: begin
          if (period_ms != '0) begin
            state_q <= SETUP;
          end
        end
        SETUP: begin
          state_q      <= DIVIDE;
          steps_left_q <= STEP_W'(DIV_STEPS);
        end
        DIVIDE: begin
          steps_left_q <= steps_left_q - 1'b1;
          if (steps_left_q == STEP_W'(1)) begin
            state_q <= FINISH;
          end
        end
        FINISH:  state_q <= ROUND;
        ROUND: begin
          state_q  <= NEXT;
          moving_q <= 1'b0;
        end
        NEXT:    state_q <= ARMED;
        ARMED: begin
          if (move_go && !move_keep) begin
            state_q  <= MOVE;
            moving_q <= 1'b1;
          end else if (complete) begin
            state_q <= NEXT;
          end
        end
        MOVE:    state_q <= SETUP;
        default: state_q <= IDLE;
      endcase
    end
  end

  // An epoch before the resume block of the last sleep is never processed,
  // so a MEAS_EN set after the set of a sleep starts there at the earliest.
  // Before the first sleep the limit is 0.
  assign lead_slot  = rxtime + RXTIME_W'(LEAD_SLOTS);
  assign start_slot = lead_slot < move_limit ? move_limit : lead_slot;

  always_ff @(posedge clk) begin
    unique case (state_q)
      IDLE: begin
        first_slot_q <= start_slot;
        base_q       <= start_slot;
        period_ms_q  <= period_ms;
      end
      MOVE: begin
        first_slot_q <= move_limit - epoch_q;
        base_q       <= move_limit;
      end
      SETUP: begin
        remainder_q <= PERIOD_W'(first_slot_q[RXTIME_W-1:DIV_STEPS]);
        dividend_q  <= first_slot_q[DIV_STEPS-1:0];
        // A move keeps the period of the first epoch
        if (!moving_q) begin
          period_slots_q <= (PERIOD_W'(period_ms_q) << 14) - (PERIOD_W'(period_ms_q) << 4);
        end
      end
      DIVIDE: begin
        remainder_q <= trial >= {1'b0, period_slots_q} ? PERIOD_W'(trial - {1'b0, period_slots_q}) :
            PERIOD_W'(trial);
        dividend_q <= {dividend_q[DIV_STEPS-2:0], trial >= {1'b0, period_slots_q}};
      end
      FINISH: begin
        round_up_q <= remainder_q != '0;
      end
      NEXT: begin
        late_block_q <= block_ahead + BLOCK_W'(LATE_BLOCKS);
      end
      default: ;
    endcase
  end

  // A closed epoch advances in NEXT, where epoch_done marks the way in from
  // ARMED, rather than with the completion test. The latch is not valid in
  // that cycle, and the test then reaches no wide register.
  assign epoch_step  = epoch_q + RXTIME_W'(period_slots_q);
  assign block_ahead = epoch_done ? epoch_step[RXTIME_W-1:BLOCK_SLOTS_LOG2] : latch_block;

  // The epoch drives the latch outputs and is reset to keep them known
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else if (state_q == FINISH) begin
      epoch_q <= base_q - RXTIME_W'(remainder_q);
    end else if ((state_q == ROUND && round_up_q) || (state_q == NEXT && epoch_done)) begin
      epoch_q <= epoch_step;
    end
  end

  // ---------------------------------------------------------------------------
  // Latch block completion
  // ---------------------------------------------------------------------------
  // The epoch is complete once every channel of the latch block mask has
  // reported. A mask of a later block, or receiver time three blocks past
  // the latch block, also closes it with the channels that did report. A
  // missing report then cannot stall the measurements.
  always_comb begin
    reported_next = reported_q;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      report_hit[engine]     = report[engine].valid && report[engine].block == latch_block;
      report_channel[engine] = channel_mask_t'(1) << report[engine].channel;
      if (report_hit[engine]) begin
        reported_next |= report_channel[engine];
      end
    end
  end

  assign mask_hit     = mask.valid && mask.block == latch_block;
  assign mask_later   = mask.valid && mask.block > latch_block;
  assign late         = rxtime[RXTIME_W-1:BLOCK_SLOTS_LOG2] >= late_block_q;

  // A latch block that never started processing cannot close while asleep,
  // nor while a move is pending, because receiver time may have jumped
  // past it at the set
  assign late_allowed = !(asleep || move_pending_q) || mask_seen_q;

  // The test is taken for every combination of the two report hits and
  // the hits then pick one. The 40-bit block compares of the inputs run
  // beside the channel reductions, not ahead of them.
  function automatic logic covered(channel_mask_t owed, logic [NUM_ENGINES-1:0] hit,
                                   channel_mask_t channel[NUM_ENGINES]);
    channel_mask_t left;
    left = owed;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (hit[engine]) begin
        left &= ~channel[engine];
      end
    end
    return left == '0;
  endfunction

  logic [2**NUM_ENGINES-1:0] covered_mask;
  logic [2**NUM_ENGINES-1:0] covered_scheduled;

  always_comb begin
    for (int hits = 0; hits < 2 ** NUM_ENGINES; hits++) begin
      covered_mask[hits] = covered(mask.channels & ~reported_q, NUM_ENGINES'(hits), report_channel);
      covered_scheduled[hits] =
          covered(scheduled_q & ~reported_q, NUM_ENGINES'(hits), report_channel);
    end
  end

  assign all_in_mask      = covered_mask[report_hit];
  assign all_in_scheduled = covered_scheduled[report_hit];
  assign all_in           = mask_hit ? all_in_mask : mask_seen_q && all_in_scheduled;

  assign complete         = state_q == ARMED && (all_in || mask_later || (late && late_allowed));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_seen_q <= 1'b0;
      scheduled_q <= '0;
      reported_q  <= '0;
    end else if (state_q != ARMED) begin
      mask_seen_q <= 1'b0;
      scheduled_q <= '0;
      reported_q  <= '0;
    end else begin
      reported_q <= reported_next;
      if (mask_hit) begin
        mask_seen_q <= 1'b1;
        scheduled_q <= mask.channels;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latch_valid_q <= 1'b0;
    end else begin
      latch_valid_q <= meas_enable && (state_q == NEXT || (state_q == ARMED && !complete));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_done <= 1'b0;
    end else begin
      epoch_done <= meas_enable && complete;
    end
  end

  // The record takes the closed epoch in NEXT, from registers that still
  // hold it. The epoch advances only at the end of that cycle, and the
  // channel sets are cleared then, so the completion test drives neither.
  assign closed_all_in  = mask_seen_q && (scheduled_q & ~reported_q) == '0;
  assign epoch_time     = epoch_q;
  assign epoch_channels = closed_all_in ? scheduled_q : reported_q;

  // The quotient counts whole periods from the old epoch, and a remainder
  // adds the one that rounding up passes
  assign quotient_steps = dividend_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_done_q    <= 1'b0;
      move_skipped_q <= '0;
    end else begin
      move_done_q <= 1'b0;
      if (move && !(meas_enable && period_ms != '0)) begin
        move_done_q    <= 1'b1;
        move_skipped_q <= '0;
      end else if ((move_pending_q || moving_q) && !meas_enable) begin
        move_done_q    <= 1'b1;
        move_skipped_q <= '0;
      end else if (move_start && move_keep) begin
        move_done_q    <= 1'b1;
        move_skipped_q <= '0;
      end else if (state_q == ROUND && moving_q) begin
        move_done_q <= 1'b1;
        if (quotient_steps >= DIV_STEPS'(2 ** SKIP_W - 1)) begin
          move_skipped_q <= '1;
        end else begin
          move_skipped_q <= SKIP_W'(quotient_steps) + SKIP_W'(round_up_q);
        end
      end
    end
  end

  assign move_done    = move_done_q;
  assign move_skipped = move_skipped_q;

  // An epoch waits once its latch block has started, until it closes
  assign waiting = state_q == ARMED && (mask_seen_q || mask_hit) || epoch_done;

  assign latch.valid    = latch_valid_q;
  assign latch.block    = latch_block;
  assign latch.position = epoch_q[BLOCK_SLOTS_LOG2-1:2];

endmodule
