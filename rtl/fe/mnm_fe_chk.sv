// =============================================================================
// mnm_fe_chk.sv : assertions for the sample path
// =============================================================================

module mnm_fe_chk
  import mnm_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          tbase_slot,
    input rxtime_t                       tbase_rxtime,
    input logic                          refill_q,
    input logic                          discard_q,
    input logic                          slot_jump,
    input logic                          pwr_fe_disable,
    input logic                          fifo_rd_valid,
    input logic                          fifo_rd_ready,
    input logic           [         3:0] fifo_rd_level,
    input logic           [        31:0] gap_count,
    input logic           [        31:0] overflow_count,
    input logic           [        31:0] blank_count,
    input sample_strobe_t                fe_trk_sample,
    input logic           [RXTIME_W-3:0] fe_trk_index,
    input sample_strobe_t                fe_snap_sample,
    input logic           [RXTIME_W-4:0] fe_snap_index,
    input logic                          fe_enable_cfg,
    input logic                          fe_enable,

    // Slot accounting
    input logic           fe_clk,
    input logic           fe_rst_n,
    input logic           fifo_push,
    input sample_strobe_t fifo_rd_data,
    input logic           mode_2bit,
    input logic           s1_gap,
    input sample_t        s1_sample,

    // Run start, decimator input and overflows
    input rxtime_t           start_time,
    input mix_e              mix,
    input logic              s1_jump,
    input rxtime_t           s1_time,
    input logic              s2_blank,
    input logic              s3_valid,
    input logic signed [2:0] s3_i,
    input logic signed [2:0] s3_q,
    input logic              fifo_wr_valid,
    input logic              fifo_wr_ready,
    input logic              fifo_wr_rst_n,

    // Cover points
    input logic fifo_rd_entry_valid
);

  // ---------------------------------------------------------------------------
  // FIFO pops
  // ---------------------------------------------------------------------------
  a_pop_at_slot :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_rd_ready && !discard_q |-> tbase_slot)
  else $error("%m: FIFO popped outside a slot strobe");

  a_no_pop_refilling :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_rd_ready && !discard_q |-> !refill_q)
  else $error("%m: FIFO popped while refilling");

  // ---------------------------------------------------------------------------
  // Receiver time jump
  // ---------------------------------------------------------------------------
  a_jump_discards :
  assert property (@(posedge clk) disable iff (!rst_n) slot_jump |=> discard_q && refill_q)
  else $error("%m: a receiver time jump did not start a discard and refill");

  a_discard_refilling :
  assert property (@(posedge clk) disable iff (!rst_n) discard_q |-> refill_q)
  else $error("%m: discarding while the FIFO is in use");

  a_discard_ends_empty :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      discard_q
  ) && !$past(
      slot_jump
  ) |-> !$past(
      fifo_rd_valid
  ))
  else $error("%m: discard ended before the FIFO was seen empty");

  // A jump that comes while an earlier discard is still going on continues it
  a_jump_no_pop :
  assert property (@(posedge clk) disable iff (!rst_n) slot_jump && !discard_q |-> !fifo_rd_ready)
  else $error("%m: the jump slot popped an entry");

  a_pop_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_rd_ready |-> fifo_rd_valid)
  else $error("%m: FIFO popped while empty");

  a_refill_on_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbase_slot && !refill_q && !fifo_rd_valid |=> refill_q)
  else $error("%m: empty FIFO at a slot did not start a refill");

  a_refill_ends_at_four :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      refill_q
  ) |-> $past(
      fifo_rd_level
  ) >= 4)
  else $error("%m: refill ended below four entries");

  // ---------------------------------------------------------------------------
  // Slot accounting
  // ---------------------------------------------------------------------------
  // The properties of the formal proof of the sample path. A reference
  // counts the entries held, finds jumps and discards from receiver time
  // and records each slot's outcome for the next cycle.
  localparam int unsigned HELD_W = 5;
  localparam int unsigned REFILL_LEVEL = 4;

  logic                 flush_n;
  logic                 pop;
  logic    [HELD_W-1:0] push_count_q;
  logic    [HELD_W-1:0] pop_count_q;
  logic    [HELD_W-1:0] held;
  rxtime_t              expected_q;
  logic                 time_known_q;
  logic                 jump;
  logic                 model_discard_q;
  logic                 deliver;
  logic                 running;
  logic                 flush_seen_q;
  logic                 last_slot_q;
  logic                 last_deliver_q;
  logic                 last_pop_q;
  logic                 last_running_q;
  logic                 last_mode_2bit_q;
  sample_t              last_sample_q;
  logic    [      31:0] last_gaps_q;
  logic    [      31:0] gaps_expected;

  // The reference starts at random values in simulation, so the checks
  // wait until both clocks have seen a reset at an edge
  logic                 core_reset_seen_q;
  logic                 fe_reset_seen_q;
  logic                 reference_off;

  initial core_reset_seen_q = 1'b0;
  initial fe_reset_seen_q = 1'b0;

  always @(posedge clk) if (!rst_n) core_reset_seen_q <= 1'b1;
  always @(posedge fe_clk) if (!flush_n) fe_reset_seen_q <= 1'b1;

  assign reference_off = !rst_n || !core_reset_seen_q || !fe_reset_seen_q;
  assign flush_n = fe_rst_n && rst_n;
  assign pop = fifo_rd_valid && fifo_rd_ready;
  assign held = push_count_q - pop_count_q;
  assign jump = tbase_slot && time_known_q && tbase_rxtime != expected_q;
  assign deliver = tbase_slot && pop && !model_discard_q && fifo_rd_data.valid;
  assign running = !refill_q;
  assign gaps_expected = last_slot_q && !last_deliver_q && last_gaps_q != '1 ?
      last_gaps_q + 1'b1 : last_gaps_q;

  always_ff @(posedge fe_clk or negedge flush_n) begin
    if (!flush_n) begin
      push_count_q <= '0;
    end else if (fifo_push) begin
      push_count_q <= push_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge flush_n) begin
    if (!flush_n) begin
      pop_count_q  <= '0;
      flush_seen_q <= 1'b1;
    end else begin
      pop_count_q  <= pop_count_q + HELD_W'(pop);
      flush_seen_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q       <= '0;
      time_known_q     <= 1'b0;
      model_discard_q  <= 1'b0;
      last_slot_q      <= 1'b0;
      last_deliver_q   <= 1'b0;
      last_pop_q       <= 1'b0;
      last_running_q   <= 1'b0;
      last_mode_2bit_q <= 1'b0;
      last_sample_q    <= '0;
      last_gaps_q      <= '0;
    end else begin
      if (tbase_slot) begin
        expected_q   <= tbase_rxtime + 1'b1;
        time_known_q <= 1'b1;
      end
      if (jump) begin
        model_discard_q <= 1'b1;
      end else if (!fifo_rd_valid) begin
        model_discard_q <= 1'b0;
      end
      last_slot_q      <= tbase_slot;
      last_deliver_q   <= deliver;
      last_pop_q       <= pop;
      last_running_q   <= running;
      last_mode_2bit_q <= mode_2bit;
      last_sample_q    <= fifo_rd_data.sample;
      last_gaps_q      <= gap_count;
    end
  end

  // Entries leave only at slots or in a discard, which takes one per cycle
  a_pop_slot_or_discard :
  assert property (@(posedge clk) disable iff (reference_off) pop |-> tbase_slot || model_discard_q)
  else $error("%m: entry popped outside a slot and a discard");

  a_discard_drains :
  assert property (@(posedge clk) disable iff (reference_off)
      model_discard_q && fifo_rd_valid |-> pop)
  else $error("%m: discard skipped a cycle with an entry present");

  a_jump_gap :
  assert property (@(posedge clk) disable iff (reference_off) jump && !model_discard_q |-> !pop)
  else $error("%m: a jump slot took an entry");

  // Each slot adds one to FE_GAPS unless it delivers, and nothing else does
  a_gap_counted :
  assert property (@(posedge clk) disable iff (reference_off) gap_count == gaps_expected)
  else $error("%m: FE_GAPS %0d, expected %0d", gap_count, gaps_expected);

  // The slot stage holds the delivered entry unchanged, or a gap
  a_slot_sample :
  assert property (@(posedge clk) disable iff (reference_off) last_slot_q |->
      s1_gap == !last_deliver_q && (!last_deliver_q
      || (s1_sample.i_sign == last_sample_q.i_sign && s1_sample.q_sign == last_sample_q.q_sign
      && s1_sample.i_mag == (last_sample_q.i_mag && last_mode_2bit_q)
      && s1_sample.q_mag == (last_sample_q.q_mag && last_mode_2bit_q))))
  else $error("%m: slot sample differs from the entry popped");

  // Popping starts with four entries held unless a reset has flushed them
  // since, and a running slot that pops nothing starts a refill
  a_run_starts_full :
  assert property (@(posedge clk) disable iff (reference_off)
      !last_running_q && running && !flush_seen_q |-> held >= HELD_W'(REFILL_LEVEL))
  else $error("%m: popping started with %0d entries held", held);

  a_run_no_skip :
  assert property (@(posedge clk) disable iff (reference_off)
      last_slot_q && last_running_q && !last_pop_q |-> !running)
  else $error("%m: a running slot popped nothing and no refill started");

  // ---------------------------------------------------------------------------
  // Run start
  // ---------------------------------------------------------------------------
  // FE_START takes the time of the first slot that pops after a refill, and
  // each later running slot pops the entry of the next slot time
  logic    run_pop;
  logic    start_pending_q;
  rxtime_t start_expected_q;
  rxtime_t run_index_q;

  assign run_pop = tbase_slot && pop && running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pending_q  <= 1'b1;
      start_expected_q <= '0;
      run_index_q      <= '0;
    end else if (!running) begin
      start_pending_q <= 1'b1;
    end else if (run_pop) begin
      start_pending_q <= 1'b0;
      if (start_pending_q) begin
        start_expected_q <= tbase_rxtime;
        run_index_q      <= RXTIME_W'(1);
      end else begin
        run_index_q <= run_index_q + 1'b1;
      end
    end
  end

  a_start_time :
  assert property (@(posedge clk) disable iff (reference_off) start_time == start_expected_q)
  else $error("%m: FE_START %0d, expected %0d", start_time, start_expected_q);

  a_run_time :
  assert property (@(posedge clk) disable iff (reference_off)
      run_pop && !start_pending_q |-> tbase_rxtime == start_expected_q + run_index_q)
  else
    $error(
        "%m: slot %0d pops entry %0d of the run from %0d",
        tbase_rxtime,
        run_index_q,
        start_expected_q
    );

  // ---------------------------------------------------------------------------
  // Decimator input
  // ---------------------------------------------------------------------------
  // Each slot reaches the decimators three cycles later, mixed by its time
  // and zeroed when the blanking unit blanks it
  typedef logic signed [2:0] value_t;

  function automatic value_t entry_value(input logic sign, input logic mag, input logic gap);
    if (gap) begin
      return 3'sd0;
    end
    return sign ? (mag ? -3'sd3 : -3'sd1) : (mag ? 3'sd3 : 3'sd1);
  endfunction

  logic    [2:0] slot_history_q;
  rxtime_t       slot_time_q;
  logic          slot_jump_q;
  value_t        entry_i;
  value_t        entry_q;
  value_t        mixed_i;
  value_t        mixed_q;
  value_t        s2_i_q;
  value_t        s2_q_q;
  rxtime_t       s2_time_q;
  logic          s2_jump_q;
  value_t        s3_i_q;
  value_t        s3_q_q;
  rxtime_t       s3_time_q;
  logic          s3_jump_q;

  assign entry_i = entry_value(
      last_sample_q.i_sign, last_sample_q.i_mag && last_mode_2bit_q, !last_deliver_q
  );
  assign entry_q = entry_value(
      last_sample_q.q_sign, last_sample_q.q_mag && last_mode_2bit_q, !last_deliver_q
  );

  // Rotation by j^s for MIX_UP and by (-j)^s for MIX_DOWN
  always_comb begin
    mixed_i = entry_i;
    mixed_q = entry_q;
    if (mix == MIX_UP || mix == MIX_DOWN) begin
      case (slot_time_q[1:0])
        2'd1: begin
          mixed_i = mix == MIX_UP ? -entry_q : entry_q;
          mixed_q = mix == MIX_UP ? entry_i : -entry_i;
        end
        2'd2: begin
          mixed_i = -entry_i;
          mixed_q = -entry_q;
        end
        2'd3: begin
          mixed_i = mix == MIX_UP ? entry_q : -entry_q;
          mixed_q = mix == MIX_UP ? -entry_i : entry_i;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_history_q <= '0;
      slot_time_q    <= '0;
      slot_jump_q    <= 1'b0;
      s2_i_q         <= '0;
      s2_q_q         <= '0;
      s2_time_q      <= '0;
      s2_jump_q      <= 1'b0;
      s3_i_q         <= '0;
      s3_q_q         <= '0;
      s3_time_q      <= '0;
      s3_jump_q      <= 1'b0;
    end else begin
      slot_history_q <= {slot_history_q[1:0], tbase_slot};
      if (tbase_slot) begin
        slot_time_q <= tbase_rxtime;
        slot_jump_q <= jump;
      end
      if (slot_history_q[0]) begin
        s2_i_q    <= mixed_i;
        s2_q_q    <= mixed_q;
        s2_time_q <= slot_time_q;
        s2_jump_q <= slot_jump_q;
      end
      if (slot_history_q[1]) begin
        s3_i_q    <= s2_blank ? 3'sd0 : s2_i_q;
        s3_q_q    <= s2_blank ? 3'sd0 : s2_q_q;
        s3_time_q <= s2_time_q;
        s3_jump_q <= s2_jump_q;
      end
    end
  end

  a_decim_strobe :
  assert property (@(posedge clk) disable iff (reference_off) s3_valid == slot_history_q[2])
  else $error("%m: decimator input strobe does not follow the slot by three cycles");

  a_decim_value :
  assert property (@(posedge clk) disable iff (reference_off) slot_history_q[2] |->
      s3_i == s3_i_q && s3_q == s3_q_q && s1_time == s3_time_q && s1_jump == s3_jump_q)
  else $error("%m: decimator input (%0d, %0d), expected (%0d, %0d)", s3_i, s3_q, s3_i_q, s3_q_q);

  // ---------------------------------------------------------------------------
  // Overflows
  // ---------------------------------------------------------------------------
  // A sample is lost when the write side offers it and a FIFO out of reset
  // refuses it. Each loss must reach FE_OVERFLOWS once, within five core
  // edges. An fe reset in those edges loses the count, so the check stops
  // until the next core reset once that has happened.
  localparam int unsigned OVERFLOW_LAG = 5;

  logic        fifo_live_q;
  logic        lost;
  logic [31:0] lost_count_q;
  logic [31:0] lost_seen_q    [OVERFLOW_LAG];
  logic        count_broken_q;

  assign lost = fifo_wr_valid && !fifo_wr_ready && fifo_live_q;

  always_ff @(posedge fe_clk or negedge fifo_wr_rst_n) begin
    if (!fifo_wr_rst_n) begin
      fifo_live_q <= 1'b0;
    end else begin
      fifo_live_q <= 1'b1;
    end
  end

  always_ff @(posedge fe_clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_count_q <= '0;
    end else if (lost && lost_count_q != '1) begin
      lost_count_q <= lost_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < OVERFLOW_LAG; stage++) begin
        lost_seen_q[stage] <= '0;
      end
      count_broken_q <= 1'b0;
    end else begin
      lost_seen_q[0] <= lost_count_q;
      for (int stage = 1; stage < OVERFLOW_LAG; stage++) begin
        lost_seen_q[stage] <= lost_seen_q[stage-1];
      end
      if (!fe_rst_n && lost_count_q != lost_seen_q[OVERFLOW_LAG-1]) begin
        count_broken_q <= 1'b1;
      end
    end
  end

  a_overflow_once :
  assert property (@(posedge clk) disable iff (reference_off) overflow_count <= lost_count_q)
  else $error("%m: FE_OVERFLOWS %0d above the %0d samples lost", overflow_count, lost_count_q);

  a_overflow_counted :
  assert property (@(posedge clk) disable iff (reference_off || count_broken_q)
      overflow_count >= lost_seen_q[OVERFLOW_LAG-1])
  else
    $error(
        "%m: FE_OVERFLOWS %0d below the %0d samples lost",
        overflow_count,
        lost_seen_q[OVERFLOW_LAG-1]
    );

  // ---------------------------------------------------------------------------
  // Decimated streams
  // ---------------------------------------------------------------------------
  // The first sample after a receiver time jump may follow the last one
  // before it closely, because the sums restart at the jump. It comes at
  // most seven slots and the pipeline delay after the jump.
  localparam int unsigned SINCE_W = 7;
  localparam int unsigned JUMP_QUIET = 48;

  // Deadlines are tracked by shift registers rather than delay ranges, which
  // the simulator evaluates as a state machine of one stage per cycle. Each
  // assertion reads the value before the edge, so it sees the pending
  // deadlines by age.
  localparam int unsigned LATE_CYCLES = 8;

  logic [    SINCE_W-1:0] since_trk_q;
  logic [    SINCE_W-1:0] since_snap_q;
  logic [    SINCE_W-1:0] since_jump_q;
  logic [LATE_CYCLES-1:0] trk_due_q;
  logic [LATE_CYCLES-1:0] snap_due_q;
  logic                   trk_slot;
  logic                   snap_slot;

  assign trk_slot  = tbase_slot && tbase_rxtime[1:0] == 2'd3;
  assign snap_slot = tbase_slot && tbase_rxtime[2:0] == 3'd7;

  function automatic logic [SINCE_W-1:0] count_up(input logic [SINCE_W-1:0] value);
    return value == '1 ? value : value + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_trk_q  <= '1;
      since_snap_q <= '1;
      since_jump_q <= '1;
      trk_due_q    <= '0;
      snap_due_q   <= '0;
    end else begin
      since_trk_q <= fe_trk_sample.valid ? '0 : count_up(since_trk_q);
      since_snap_q <= fe_snap_sample.valid ? '0 : count_up(since_snap_q);
      since_jump_q <= slot_jump ? '0 : count_up(since_jump_q);
      trk_due_q <= {
        trk_due_q[LATE_CYCLES-2:0] & {(LATE_CYCLES - 1) {!fe_trk_sample.valid}}, trk_slot
      };
      snap_due_q <= {
        snap_due_q[LATE_CYCLES-2:0] & {(LATE_CYCLES - 1) {!fe_snap_sample.valid}}, snap_slot
      };
    end
  end

  a_trk_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_trk_sample.valid && since_jump_q >= SINCE_W'(JUMP_QUIET) |-> since_trk_q >= SINCE_W'(19))
  else $error("%m: two tracking samples within 20 cycles");

  a_snap_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_snap_sample.valid && since_jump_q >= SINCE_W'(JUMP_QUIET) |-> since_snap_q >= SINCE_W'(39))
  else $error("%m: two snapshot samples within 40 cycles");

  // A strobe at a slot must be followed by a sample within eight cycles
  a_trk_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_due_q[LATE_CYCLES-1] |-> fe_trk_sample.valid)
  else $error("%m: tracking sample late");

  a_snap_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_due_q[LATE_CYCLES-1] |-> fe_snap_sample.valid)
  else $error("%m: snapshot sample late");

  a_trk_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_trk_sample.valid |-> fe_trk_index == tbase_rxtime[RXTIME_W-1:2])
  else $error("%m: tracking index %0d does not match the current slot", fe_trk_index);

  a_snap_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_snap_sample.valid |-> fe_snap_index == tbase_rxtime[RXTIME_W-1:3])
  else $error("%m: snapshot index %0d does not match the current slot", fe_snap_index);

  a_samples_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_trk_sample.valid || fe_snap_sample.valid |-> !$isunknown(
      {fe_trk_sample, fe_snap_sample}
  ))
  else $error("%m: unknown sample value");

  // ---------------------------------------------------------------------------
  // Counters and configuration
  // ---------------------------------------------------------------------------
  a_counts_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) gap_count >= $past(
      gap_count
  ) && overflow_count >= $past(
      overflow_count
  ) && blank_count >= $past(
      blank_count
  ))
  else $error("%m: a saturating counter went backwards");

  a_enable_follows :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) |-> fe_enable == $past(
      fe_enable_cfg && !pwr_fe_disable
  ))
  else $error("%m: fe_enable differs from FE_EN and not the sleep disable of the cycle before");

  a_enable_reset :
  assert property (@(posedge clk) !rst_n |-> !fe_enable)
  else $error("%m: fe_enable high in core reset");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // The wake window opens when the front end is enabled again and closes
  // 4096 slots later, well after the refill that follows the time jump.
  localparam int unsigned WAKE_SLOTS = 4096;

  logic [$clog2(WAKE_SLOTS+1)-1:0] wake_slots_q;
  logic                            entry_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_slots_q <= '0;
    end else if (pwr_fe_disable) begin
      wake_slots_q <= ($clog2(WAKE_SLOTS + 1))'(WAKE_SLOTS);
    end else if (tbase_slot && wake_slots_q != '0) begin
      wake_slots_q <= wake_slots_q - 1'b1;
    end
  end

  assign entry_gap = fifo_rd_ready && fifo_rd_valid && !fifo_rd_entry_valid;

  c_gap_entry :
  cover property (@(posedge clk) disable iff (!rst_n) entry_gap && wake_slots_q == '0);

  c_gap_at_wake :
  cover property (@(posedge clk) disable iff (!rst_n) entry_gap && wake_slots_q != '0);

  c_time_jump :
  cover property (@(posedge clk) disable iff (!rst_n) slot_jump);

endmodule

`ifndef SYNTHESIS
bind mnm_fe mnm_fe_chk u_fe_chk (
    .clk           (core_clk),
    .rst_n         (core_rst_n),
    .tbase_slot    (tbase_slot),
    .tbase_rxtime  (tbase_rxtime),
    .refill_q      (refill_q),
    .discard_q     (discard_q),
    .slot_jump     (slot_jump),
    .pwr_fe_disable(pwr_fe_disable),
    .fifo_rd_valid (fifo_rd_valid),
    .fifo_rd_ready (fifo_rd_ready),
    .fifo_rd_level (fifo_rd_level),
    .gap_count     (gap_count_q),
    .overflow_count(overflow_count_q),
    .blank_count   (blank_count_q),
    .fe_trk_sample (fe_trk_sample),
    .fe_trk_index  (fe_trk_index),
    .fe_snap_sample(fe_snap_sample),
    .fe_snap_index (fe_snap_index),
    .fe_enable_cfg (host_fe_cfg.enable),
    .fe_enable     (fe_enable),

    // Slot accounting
    .fe_clk      (fe_clk),
    .fe_rst_n    (fe_rst_n),
    .fifo_push   (fifo_wr_valid && fifo_wr_ready),
    .fifo_rd_data(fifo_rd_data),
    .mode_2bit   (host_fe_cfg.mode_2bit),
    .s1_gap      (s1_gap_q),
    .s1_sample   (s1_sample_q),

    // Run start, decimator input and overflows
    .start_time   (start_time_q),
    .mix          (host_fe_cfg.mix),
    .s1_jump      (s1_jump_q),
    .s1_time      (s1_time_q),
    .s2_blank     (s2_blank),
    .s3_valid     (s3_valid_q),
    .s3_i         (s3_i_q),
    .s3_q         (s3_q_q),
    .fifo_wr_valid(fifo_wr_valid),
    .fifo_wr_ready(fifo_wr_ready),
    .fifo_wr_rst_n(fifo_wr_rst_n),

    // Cover points
    .fifo_rd_entry_valid(fifo_rd_data.valid)
);
`endif
