// =============================================================================
// mnm_tbase_pps.sv : pulse per second generator
// =============================================================================

module mnm_tbase_pps
  import mnm_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           enable,
    input  rxtime_t        first_time,
    input  logic    [31:0] period,
    input  logic    [23:0] width,
    input  logic    [ 2:0] offset,
    input  logic    [ 2:0] phase,
    input  rxtime_t        rxtime,
    input  rxtime_t        rxtime_next,
    input  logic           note,
    input  logic           hold,
    input  logic           move,
    input  rxtime_t        move_limit,
    output logic           move_done,
    output logic    [15:0] move_skipped,
    output logic           pps
);

  localparam logic [2:0] LAST_PHASE = 3'd4;
  localparam int unsigned PERIOD_W = 32;
  localparam int unsigned STEP_W = $clog2(RXTIME_W + 1);
  localparam int unsigned SKIP_W = 16;

  logic                   tick;
  logic    [         2:0] tick_phase;
  logic                   tick_next;
  rxtime_t                target_q;
  rxtime_t                target_last_q;
  logic    [PERIOD_W-1:0] period_q;
  rxtime_t                target_next;
  logic                   last_pulse;
  logic                   armed_q;
  logic                   due_now_q;
  logic                   passed_now_q;
  logic                   due_next_q;
  logic                   passed_next_q;
  logic                   due;
  logic                   passed;
  logic    [        23:0] width_left_q;
  logic                   pps_q;

  logic                   moving_q;
  logic                   finish_q;
  logic                   settle_q;
  logic    [  STEP_W-1:0] steps_left_q;
  logic    [PERIOD_W-1:0] remainder_q;
  logic    [PERIOD_W-1:0] divisor_q;
  logic    [  PERIOD_W:0] trial;
  logic                   trial_fits;
  rxtime_t                quotient_q;
  logic                   move_needed;
  logic                   move_single;
  logic                   move_done_q;
  logic    [  SKIP_W-1:0] move_skipped_q;
  logic                   paused;

  // ---------------------------------------------------------------------------
  // Offset tick
  // ---------------------------------------------------------------------------
  // The pulse edges fall OFFSET cycles after a slot strobe and the register
  // is loaded one cycle earlier. With OFFSET 0 that is the last cycle of the
  // slot before, whose successor is rxtime_next.
  assign tick_phase = offset == '0 ? LAST_PHASE : offset - 1'b1;
  assign tick       = phase == tick_phase;

  // The slot of the coming tick is known one cycle ahead, which lets the
  // wide compares be registered. Both candidate slots are compared and the
  // offset of the tick cycle picks one, so an OFFSET write between the
  // compare and the tick cannot make a due pulse look passed. The next
  // target and the last pulse flag both take the period of the cycle
  // before the tick, so a PPS_PERIOD write never splits them.
  assign tick_next  = offset <= 3'd1;

  always_ff @(posedge clk) begin
    due_now_q     <= rxtime == target_q;
    passed_now_q  <= rxtime > target_q;
    due_next_q    <= rxtime_next == target_q;
    passed_next_q <= rxtime_next > target_q;
    target_last_q <= target_q;
    period_q      <= period;
  end

  // The next target is summed in the tick cycle from copies of the target
  // and the period of the cycle before. The period input then reaches only
  // a flop, and the hold cells that its short paths need stay off the
  // 48-bit adder.
  assign target_next = target_last_q + RXTIME_W'(period_q);
  assign last_pulse  = period_q == '0;

  assign due         = tick_next ? due_next_q : due_now_q;
  assign passed      = tick_next ? passed_next_q : passed_now_q;

  // ---------------------------------------------------------------------------
  // Move past the resume block
  // ---------------------------------------------------------------------------
  // A serial restoring division of (limit - target) by the period gives the
  // skipped count and, from the remainder, the first pulse at or after the
  // limit. Pulses stay paused from the note until the move is done. The
  // caller holds the limit from the move strobe to the next one. The period
  // of the move strobe is kept as the divisor, so a PPS_PERIOD write during
  // the division sets only the distance after the moved pulse. An EN clear
  // during the move ends it at once with nothing skipped.
  assign move_needed = enable && armed_q && target_q < move_limit;
  assign move_single = period == '0;
  assign trial       = {remainder_q, quotient_q[RXTIME_W-1]};
  assign trial_fits  = trial >= {1'b0, divisor_q};
  // The due and passed compares see the moved target one cycle late
  assign paused      = hold || moving_q || finish_q || settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moving_q     <= 1'b0;
      finish_q     <= 1'b0;
      settle_q     <= 1'b0;
      steps_left_q <= '0;
    end else begin
      finish_q <= 1'b0;
      settle_q <= finish_q;
      if (!enable) begin
        moving_q <= 1'b0;
      end else if (move && move_needed && !move_single) begin
        moving_q     <= 1'b1;
        steps_left_q <= STEP_W'(RXTIME_W);
      end else if (moving_q) begin
        steps_left_q <= steps_left_q - 1'b1;
        if (steps_left_q == STEP_W'(1)) begin
          moving_q <= 1'b0;
          finish_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      remainder_q <= '0;
      quotient_q  <= move_limit - target_q;
      divisor_q   <= period;
    end else if (moving_q) begin
      remainder_q <= trial_fits ? PERIOD_W'(trial - {1'b0, divisor_q}) : PERIOD_W'(trial);
      quotient_q  <= {quotient_q[RXTIME_W-2:0], trial_fits};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_done_q    <= 1'b0;
      move_skipped_q <= '0;
    end else begin
      move_done_q <= 1'b0;
      if (move && !(move_needed && !move_single)) begin
        move_done_q    <= 1'b1;
        move_skipped_q <= SKIP_W'(move_needed);
      end else if ((moving_q || finish_q) && !enable) begin
        move_done_q    <= 1'b1;
        move_skipped_q <= '0;
      end else if (finish_q) begin
        move_done_q <= 1'b1;
        if (quotient_q >= RXTIME_W'(2 ** SKIP_W - 1)) begin
          move_skipped_q <= '1;
        end else begin
          move_skipped_q <= SKIP_W'(quotient_q) + SKIP_W'(remainder_q != '0);
        end
      end
    end
  end

  assign move_done    = move_done_q;
  assign move_skipped = move_skipped_q;

  // ---------------------------------------------------------------------------
  // Pulse
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q     <= '0;
      armed_q      <= 1'b0;
      width_left_q <= '0;
      pps_q        <= 1'b0;
    end else if (!enable) begin
      target_q     <= first_time;
      armed_q      <= 1'b1;
      width_left_q <= '0;
      pps_q        <= 1'b0;
    end else if (note) begin
      width_left_q <= '0;
      pps_q        <= 1'b0;
    end else if (move && move_needed && move_single) begin
      armed_q <= 1'b0;
    end else if (finish_q) begin
      target_q <= move_limit + (remainder_q == '0 ? '0 : RXTIME_W'(divisor_q - remainder_q));
    end else if (paused) begin
      width_left_q <= '0;
      pps_q        <= 1'b0;
    end else if (tick) begin
      if (pps_q) begin
        width_left_q <= width_left_q - 1'b1;
        if (width_left_q == 24'd1) begin
          pps_q <= 1'b0;
        end
      end

      if (armed_q && (due || passed)) begin
        if (due) begin
          pps_q        <= 1'b1;
          width_left_q <= width == '0 ? 24'd1 : width;
        end
        if (last_pulse) begin
          armed_q <= 1'b0;
        end else begin
          target_q <= target_next;
        end
      end
    end
  end

  assign pps = pps_q;

endmodule
