// =============================================================================
// mnm_fe_fv.sv : sample crossing and slots against free clocks
// =============================================================================

module mnm_fe_fv
  import mnm_pkg::*;
(
    input logic           fe_clk,
    input logic           fe_rst_n,
    input logic           core_clk,
    input logic           core_rst_n,
    input sample_strobe_t env_sample,
    input logic           pwr_fe_disable,
    input fe_cfg_t        host_fe_cfg,
    input logic           env_set,
    input rxtime_t        env_time,
    input logic           env_watch,
    input logic           env_fe_rst_n
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned DEPTH_LOG2 = 3;
  localparam int unsigned COUNT_W = DEPTH_LOG2 + 1;
  localparam int unsigned REFILL_LEVEL = 4;
  localparam int unsigned SLOT_CYCLES = 5;

  // ===========================================================================
  // Slots and receiver time
  // ===========================================================================
  // Slots come every five core cycles from the first cycle after reset, and
  // a set loads any receiver time at any slot, so any slot can be a jump
  logic    [2:0] phase_q;
  rxtime_t       expected_q;
  logic          time_known_q;
  logic          slot;
  rxtime_t       slot_time;
  logic          jump;

  assign slot      = phase_q == '0;
  assign slot_time = env_set ? env_time : expected_q;
  assign jump      = slot && time_known_q && slot_time != expected_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      phase_q      <= '0;
      expected_q   <= '0;
      time_known_q <= 1'b0;
    end else begin
      phase_q <= phase_q == 3'(SLOT_CYCLES - 1) ? '0 : phase_q + 1'b1;
      if (slot) begin
        expected_q   <= slot_time + 1'b1;
        time_known_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  fe_status_t                    fe_host_status;
  sample_strobe_t                fe_trk_sample;
  logic           [RXTIME_W-3:0] fe_trk_index;
  sample_strobe_t                fe_snap_sample;
  logic           [RXTIME_W-4:0] fe_snap_index;
  logic                          fe_enable;

  mnm_fe u_fe (
      .fe_clk        (fe_clk),
      .fe_rst_n      (fe_rst_n),
      .core_clk      (core_clk),
      .core_rst_n    (core_rst_n),
      .fe_i_sign     (env_sample.sample.i_sign),
      .fe_i_mag      (env_sample.sample.i_mag),
      .fe_q_sign     (env_sample.sample.q_sign),
      .fe_q_mag      (env_sample.sample.q_mag),
      .fe_valid      (env_sample.valid),
      .fe_enable     (fe_enable),
      .pwr_fe_disable(pwr_fe_disable),
      .tbase_slot    (slot),
      .tbase_rxtime  (slot_time),
      .host_fe_cfg   (host_fe_cfg),
      .fe_host_status(fe_host_status),
      .fe_trk_sample (fe_trk_sample),
      .fe_trk_index  (fe_trk_index),
      .fe_snap_sample(fe_snap_sample),
      .fe_snap_index (fe_snap_index),
      .scan_en       (1'b0)
  );

  // FIFO ports and the slot stage, seen inside the unit
  logic           push;
  logic           pop;
  logic           rd_valid;
  sample_strobe_t wr_entry;
  sample_strobe_t rd_entry;
  logic           s1_gap;
  sample_t        s1_sample;

  assign push      = u_fe.fifo_wr_valid && u_fe.fifo_wr_ready;
  assign rd_valid  = u_fe.fifo_rd_valid;
  assign pop       = rd_valid && u_fe.fifo_rd_ready;
  assign wr_entry  = u_fe.capture_q;
  assign rd_entry  = u_fe.fifo_rd_data;
  assign s1_gap    = u_fe.s1_gap_q;
  assign s1_sample = u_fe.s1_sample_q;

  // ===========================================================================
  // Reference counts and the watched entry
  // ===========================================================================
  // Either reset flushes the FIFO
  logic                         flush_n;
  logic           [COUNT_W-1:0] push_count_q;
  logic           [COUNT_W-1:0] pop_count_q;
  logic           [COUNT_W-1:0] held;
  logic                         watch_q;
  logic           [COUNT_W-1:0] watch_index_q;
  sample_strobe_t               watch_entry_q;
  logic                         watch_left_q;
  logic                         watch_pop;

  assign flush_n   = fe_rst_n && core_rst_n;
  assign held      = push_count_q - pop_count_q;
  assign watch_pop = pop && watch_q && !watch_left_q && pop_count_q == watch_index_q;

  always_ff @(posedge fe_clk or negedge flush_n) begin
    if (!flush_n) begin
      push_count_q  <= '0;
      watch_q       <= 1'b0;
      watch_index_q <= '0;
      watch_entry_q <= '0;
    end else if (push) begin
      push_count_q <= push_count_q + 1'b1;
      if (env_watch && !watch_q) begin
        watch_q       <= 1'b1;
        watch_index_q <= push_count_q;
        watch_entry_q <= wr_entry;
      end
    end
  end

  always_ff @(posedge core_clk or negedge flush_n) begin
    if (!flush_n) begin
      pop_count_q  <= '0;
      watch_left_q <= 1'b0;
    end else if (pop) begin
      pop_count_q <= pop_count_q + 1'b1;
      if (watch_pop) begin
        watch_left_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Slot outcome
  // ===========================================================================
  // After a jump every entry is discarded until the FIFO is seen empty. A
  // slot delivers the entry it pops unless that entry is discarded or its
  // valid bit is low, and every other slot is a gap.
  logic           discard_q;
  logic           deliver;
  logic           running;
  logic           last_slot_q;
  logic           last_deliver_q;
  logic           last_pop_q;
  logic           last_running_q;
  logic           last_mode_2bit_q;
  sample_t        last_sample_q;
  logic    [31:0] last_gaps_q;
  logic    [31:0] gaps_expected;

  assign deliver = slot && pop && !discard_q && rd_entry.valid;
  assign running = fe_host_status.running;
  assign gaps_expected = last_slot_q && !last_deliver_q && last_gaps_q != '1 ?
      last_gaps_q + 1'b1 : last_gaps_q;

  // A flush between two core edges may empty the FIFO of a run that has
  // just started
  logic flush_seen_q;

  always_ff @(posedge core_clk or negedge flush_n) begin
    if (!flush_n) begin
      flush_seen_q <= 1'b1;
    end else begin
      flush_seen_q <= 1'b0;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      discard_q <= 1'b0;
    end else if (jump) begin
      discard_q <= 1'b1;
    end else if (!rd_valid) begin
      discard_q <= 1'b0;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      last_slot_q      <= 1'b0;
      last_deliver_q   <= 1'b0;
      last_pop_q       <= 1'b0;
      last_running_q   <= 1'b0;
      last_mode_2bit_q <= 1'b0;
      last_sample_q    <= '0;
      last_gaps_q      <= '0;
    end else begin
      last_slot_q      <= slot;
      last_deliver_q   <= deliver;
      last_pop_q       <= pop;
      last_running_q   <= running;
      last_mode_2bit_q <= host_fe_cfg.mode_2bit;
      last_sample_q    <= rd_entry.sample;
      last_gaps_q      <= fe_host_status.gap_count;
    end
  end

  // ===========================================================================
  // Start of a run
  // ===========================================================================
  // FE_START takes the time of the first slot that pops after a refill, and
  // each later running slot pops the entry of the next slot time
  logic    run_pop;
  logic    start_pending_q;
  rxtime_t start_time_q;
  rxtime_t run_index_q;

  assign run_pop = slot && pop && running;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      start_pending_q <= 1'b1;
      start_time_q    <= '0;
      run_index_q     <= '0;
    end else if (!running) begin
      start_pending_q <= 1'b1;
    end else if (run_pop) begin
      start_pending_q <= 1'b0;
      if (start_pending_q) begin
        start_time_q <= slot_time;
        run_index_q  <= RXTIME_W'(1);
      end else begin
        run_index_q <= run_index_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Decimator input
  // ===========================================================================
  // Each slot reaches the decimators three cycles later, mixed by its time
  // and zeroed when the blanking unit blanks it
  typedef logic signed [2:0] value_t;

  function automatic value_t sample_value(input logic sign, input logic mag, input logic gap);
    if (gap) begin
      return 3'sd0;
    end
    return sign ? (mag ? -3'sd3 : -3'sd1) : (mag ? 3'sd3 : 3'sd1);
  endfunction

  logic    [2:0] slot_history_q;
  rxtime_t       last_time_q;
  logic          last_jump_q;
  value_t        s1_i_value;
  value_t        s1_q_value;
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

  assign s1_i_value = sample_value(
      last_sample_q.i_sign, last_sample_q.i_mag && last_mode_2bit_q, !last_deliver_q
  );
  assign s1_q_value = sample_value(
      last_sample_q.q_sign, last_sample_q.q_mag && last_mode_2bit_q, !last_deliver_q
  );

  // Rotation by j^s for MIX = 1 and by (-j)^s for MIX = 2
  always_comb begin
    mixed_i = s1_i_value;
    mixed_q = s1_q_value;
    if (host_fe_cfg.mix == 2'd1 || host_fe_cfg.mix == 2'd2) begin
      case (last_time_q[1:0])
        2'd1: begin
          mixed_i = host_fe_cfg.mix == 2'd1 ? -s1_q_value : s1_q_value;
          mixed_q = host_fe_cfg.mix == 2'd1 ? s1_i_value : -s1_i_value;
        end
        2'd2: begin
          mixed_i = -s1_i_value;
          mixed_q = -s1_q_value;
        end
        2'd3: begin
          mixed_i = host_fe_cfg.mix == 2'd1 ? s1_q_value : -s1_q_value;
          mixed_q = host_fe_cfg.mix == 2'd1 ? -s1_i_value : s1_i_value;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      slot_history_q <= '0;
      last_time_q    <= '0;
      last_jump_q    <= 1'b0;
      s2_i_q         <= '0;
      s2_q_q         <= '0;
      s2_time_q      <= '0;
      s2_jump_q      <= 1'b0;
      s3_i_q         <= '0;
      s3_q_q         <= '0;
      s3_time_q      <= '0;
      s3_jump_q      <= 1'b0;
    end else begin
      slot_history_q <= {slot_history_q[1:0], slot};
      if (slot) begin
        last_time_q <= slot_time;
        last_jump_q <= jump;
      end
      if (slot_history_q[0]) begin
        s2_i_q    <= mixed_i;
        s2_q_q    <= mixed_q;
        s2_time_q <= last_time_q;
        s2_jump_q <= last_jump_q;
      end
      if (slot_history_q[1]) begin
        s3_i_q    <= u_fe.s2_blank ? 3'sd0 : s2_i_q;
        s3_q_q    <= u_fe.s2_blank ? 3'sd0 : s2_q_q;
        s3_time_q <= s2_time_q;
        s3_jump_q <= s2_jump_q;
      end
    end
  end

  // ===========================================================================
  // Overflows
  // ===========================================================================
  // A sample is lost when the write side offers it and a FIFO out of reset
  // refuses it. FE_OVERFLOWS is a core register, so only a core reset
  // clears the count.
  localparam int unsigned OVERFLOW_LAG = 5;

  logic        fifo_live_q;
  logic        lost;
  logic [31:0] lost_count_q;
  logic [31:0] lost_seen_q  [OVERFLOW_LAG];

  assign lost = u_fe.fifo_wr_valid && !u_fe.fifo_wr_ready && fifo_live_q;

  always_ff @(posedge fe_clk or negedge u_fe.u_fifo.wr_side_rst_n) begin
    if (!u_fe.u_fifo.wr_side_rst_n) begin
      fifo_live_q <= 1'b0;
    end else begin
      fifo_live_q <= 1'b1;
    end
  end

  always_ff @(posedge fe_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      lost_count_q <= '0;
    end else if (lost && lost_count_q != '1) begin
      lost_count_q <= lost_count_q + 1'b1;
    end
  end

  // The count as it was one to five core edges ago
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int stage = 0; stage < OVERFLOW_LAG; stage++) begin
        lost_seen_q[stage] <= '0;
      end
    end else begin
      lost_seen_q[0] <= lost_count_q;
      for (int stage = 1; stage < OVERFLOW_LAG; stage++) begin
        lost_seen_q[stage] <= lost_seen_q[stage-1];
      end
    end
  end

`ifdef FORMAL
  // ===========================================================================
  // Environment
  // ===========================================================================
  // Both resets are asserted until the first core clock edge, then free
  logic init_q = 1'b1;

  always_ff @(posedge core_clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!fe_rst_n && !core_rst_n);
    end
  end

`ifdef FE_PROOF_OVERFLOW
  // The overflow count needs core_clk at least as fast as fe_clk, as it is
  // five times faster in the design. Each fe_clk edge must follow a core_clk
  // edge that came after the fe_clk edge before it.
  logic fe_toggle_q;
  logic fe_toggle_seen_q;
  logic fe_ahead_q;

  always_ff @(posedge fe_clk) begin
    fe_toggle_q <= !fe_toggle_q;
    fe_ahead_q  <= fe_toggle_q != fe_toggle_seen_q;
  end

  always_ff @(posedge core_clk) begin
    fe_toggle_seen_q <= fe_toggle_q;
  end

  // An fe reset loses a lost sample that the core side has not counted yet,
  // so the reset is kept clear of one for five core edges
  always_comb begin
    assume (!fe_ahead_q);
    assume (fe_rst_n || lost_count_q == lost_seen_q[OVERFLOW_LAG-1]);
  end

  // The fe reset comes through the reset synchronizer of its domain, as at
  // the top level. A shorter fe reset would let the stale drop count in the
  // core pipeline be added again.
  logic fe_reset_synced_n;

  mnm_rst_sync u_env_fe_rst_sync (
      .clk      (fe_clk),
      .rst_n_in (env_fe_rst_n),
      .scan_en  (1'b0),
      .rst_n_out(fe_reset_synced_n)
  );

  always_comb begin
    assume (fe_rst_n == fe_reset_synced_n);
  end

  // The script frees the FIFO's write ready, so a refusal can come at any
  // edge. As in the FIFO, ready is low in reset and high at the first edge
  // out of it.
  logic fifo_live_old_q;

  always_ff @(posedge fe_clk or negedge u_fe.u_fifo.wr_side_rst_n) begin
    if (!u_fe.u_fifo.wr_side_rst_n) begin
      fifo_live_old_q <= 1'b0;
    end else begin
      fifo_live_old_q <= fifo_live_q;
    end
  end

  always_comb begin
    assume (fifo_live_q || !u_fe.fifo_wr_ready);
    assume (fifo_live_old_q || !fifo_live_q || u_fe.fifo_wr_ready);
  end
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Every property is checked at every step of the global clock, not only
  // at clock edges
  // The tasks of sample_fifo.sby check one group each, to keep every proof
  // small
`ifdef FE_PROOF_SLOTS
  always_comb begin
    // FIFO order, the watched entry leaving once, in its place, unchanged
    a_pop_written : assert (!pop || held != '0);
    a_held_bound : assert (held <= COUNT_W'(DEPTH));
    a_watch_order : assert (!watch_pop || rd_entry == watch_entry_q);

    // Entries leave only at slots or while discarding after a jump, a jump
    // slot pops nothing unless an earlier discard is still going on, and a
    // discard takes an entry in every cycle
    a_pop_at_slot : assert (!core_rst_n || !pop || slot || discard_q);
    a_jump_no_pop : assert (!core_rst_n || !jump || !pop || discard_q);
    a_discard_drains : assert (!core_rst_n || !discard_q || !rd_valid || pop);

    // Each slot adds one to FE_GAPS unless it delivers, and nothing else does
    a_gap_counted : assert (fe_host_status.gap_count == gaps_expected);

    // The slot stage holds the delivered entry unchanged, or a gap
    a_slot_sample :
    assert (!last_slot_q || (s1_gap == !last_deliver_q && (!last_deliver_q
                            || (s1_sample.i_sign == last_sample_q.i_sign
                            && s1_sample.q_sign == last_sample_q.q_sign
                            && s1_sample.i_mag == (last_sample_q.i_mag && last_mode_2bit_q)
                            && s1_sample.q_mag == (last_sample_q.q_mag && last_mode_2bit_q)))));

    // Popping starts with four entries held unless a reset has flushed them
    // since, and a running slot that pops nothing starts a refill
    a_run_starts_full :
    assert (last_running_q || !running || flush_seen_q || held >= COUNT_W'(REFILL_LEVEL));
    a_run_no_skip : assert (!last_slot_q || !last_running_q || last_pop_q || !running);
  end
`endif

`ifdef FE_PROOF_RUN
  always_comb begin
    // FE_START holds the time of the first slot that pops after a refill,
    // and every later slot of the run pops the entry that follows
    a_start_time : assert (fe_host_status.start_time == start_time_q);
    a_run_time : assert (!run_pop || start_pending_q || slot_time == start_time_q + run_index_q);

    // Every slot reaches the decimators once, three cycles later, with its
    // own time, jump flag and mixed value, or 0 when blanked
    a_decim_strobe : assert (!core_rst_n || u_fe.s3_valid_q == slot_history_q[2]);
    a_decim_value :
    assert (!core_rst_n || !slot_history_q[2] || (u_fe.s3_i_q == s3_i_q && u_fe.s3_q_q == s3_q_q
                            && u_fe.s1_time_q == s3_time_q && u_fe.s1_jump_q == s3_jump_q));
  end
`endif

`ifdef FE_PROOF_OVERFLOW
  always_comb begin
    // FE_OVERFLOWS counts every lost sample once, within five core edges
    a_overflow_once : assert (fe_host_status.overflow_count <= lost_count_q);
    a_overflow_counted : assert (fe_host_status.overflow_count >= lost_seen_q[OVERFLOW_LAG-1]);
  end

  // Two losses counted, and a count after a core reset that followed losses
  logic lost_ever_q = 1'b0;
  logic lost_reset_q = 1'b0;

  always_ff @(posedge fe_clk) begin
    if (lost) begin
      lost_ever_q <= 1'b1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!core_rst_n && lost_ever_q) begin
      lost_reset_q <= 1'b1;
    end
  end

  c_overflow_two :
  cover property (@(posedge core_clk) fe_host_status.overflow_count == 32'd2);

  c_overflow_after_reset :
  cover property (@(posedge core_clk) lost_reset_q && fe_host_status.overflow_count != '0);
`endif

  // ===========================================================================
  // Induction invariants
  // ===========================================================================
  // The FIFO invariants of mnm_async_fifo_fv, and the unit's time, discard
  // and refill state against the reference
  function automatic logic [COUNT_W-1:0] to_bin(input logic [COUNT_W-1:0] gray);
    logic [COUNT_W-1:0] bin;
    bin[COUNT_W-1] = gray[COUNT_W-1];
    for (int bit_index = COUNT_W - 2; bit_index >= 0; bit_index--) begin
      bin[bit_index] = bin[bit_index+1] ^ gray[bit_index];
    end
    return bin;
  endfunction

  logic [COUNT_W-1:0] rd_copy_meta;
  logic [COUNT_W-1:0] rd_copy;
  logic [COUNT_W-1:0] wr_copy_meta;
  logic [COUNT_W-1:0] wr_copy;
  logic               watch_held;

  assign rd_copy_meta = to_bin(u_fe.u_fifo.u_rd_ptr_sync.meta_q);
  assign rd_copy      = to_bin(u_fe.u_fifo.u_rd_ptr_sync.stable_q);
  assign wr_copy_meta = to_bin(u_fe.u_fifo.u_wr_ptr_sync.meta_q);
  assign wr_copy      = to_bin(u_fe.u_fifo.u_wr_ptr_sync.stable_q);
  assign watch_held   = watch_q && !watch_left_q;

  // The overflow proof frees the write ready, so these do not hold there
`ifndef FE_PROOF_OVERFLOW
  always_comb begin
    h_reset :
    assert ((!u_fe.u_fifo.u_wr_rst_sync.release_q || u_fe.u_fifo.u_wr_rst_sync.meta_q)
                      && (!u_fe.u_fifo.u_rd_rst_sync.release_q || u_fe.u_fifo.u_rd_rst_sync.meta_q));
    h_wr_ptr :
    assert (u_fe.u_fifo.wr_bin_q == push_count_q
                       && u_fe.u_fifo.wr_gray_q == (push_count_q ^ (push_count_q >> 1)));
    h_rd_ptr :
    assert (u_fe.u_fifo.rd_bin_q == pop_count_q
                       && u_fe.u_fifo.rd_gray_q == (pop_count_q ^ (pop_count_q >> 1)));
    h_rd_copy :
    assert (COUNT_W'(rd_copy_meta - rd_copy) <= COUNT_W'(pop_count_q - rd_copy)
                        && COUNT_W'(pop_count_q - rd_copy) <= COUNT_W'(push_count_q - rd_copy)
                        && COUNT_W'(push_count_q - rd_copy) <= COUNT_W'(DEPTH));
    h_wr_copy :
    assert (COUNT_W'(wr_copy - pop_count_q) <= COUNT_W'(wr_copy_meta - pop_count_q)
                        && COUNT_W'(wr_copy_meta - pop_count_q) <= held);
    h_level :
    assert (COUNT_W'(u_fe.u_fifo.rd_level_q) <= COUNT_W'(wr_copy - pop_count_q)
                      && u_fe.u_fifo.rd_valid_q == (u_fe.u_fifo.rd_level_q != '0));
    h_ready :
    assert (!u_fe.u_fifo.wr_ready_q || COUNT_W'(push_count_q - rd_copy) < COUNT_W'(DEPTH));
    h_watch :
    assert (!watch_held || (COUNT_W'(watch_index_q - pop_count_q) < held
                      && u_fe.u_fifo.mem_q[watch_index_q[DEPTH_LOG2-1:0]] == watch_entry_q));
    h_time : assert (u_fe.time_known_q == time_known_q && u_fe.time_expected_q == expected_q);
    h_discard : assert (u_fe.discard_q == discard_q && (!discard_q || !running));
  end
`endif

`ifdef FE_PROOF_RUN
  // Run start and the slot pipeline against the reference
  always_comb begin
    h_start :
    assert ((u_fe.refill_q || u_fe.start_pending_q == start_pending_q)
                      && (!u_fe.refill_q || u_fe.start_pending_q));
    h_run :
    assert (phase_q <= 3'(SLOT_CYCLES - 1) && (start_pending_q || time_known_q)
                    && (!running || start_pending_q || expected_q == start_time_q + run_index_q));

    // Nothing can be popped before the core side sees the fe side up, so a
    // refill for an fe reset never meets the first pop of a run
    h_up_fe :
    assert (u_fe.fe_side_up_q || (push_count_q == pop_count_q && wr_copy_meta == pop_count_q
                       && wr_copy == pop_count_q && !u_fe.u_fifo.rd_valid_q));
    h_up_meta :
    assert (u_fe.u_fe_up_sync.meta_q || (wr_copy_meta == pop_count_q
                       && wr_copy == pop_count_q && !u_fe.u_fifo.rd_valid_q));
    h_up_stable : assert (u_fe.fe_side_up || (wr_copy == pop_count_q && !u_fe.u_fifo.rd_valid_q));
    h_phase :
    assert (!core_rst_n || slot_history_q == {phase_q == 3'd3, phase_q == 3'd2, phase_q == 3'd1});
    h_stages :
    assert (!core_rst_n || (u_fe.s1_valid_q == slot_history_q[0]
                       && u_fe.s2_valid_q == slot_history_q[1]));
    h_stage1 :
    assert (!core_rst_n || slot_history_q[0] == '0 || (u_fe.s1_time_q == last_time_q
                       && u_fe.s1_jump_q == last_jump_q && u_fe.s1_i_value == s1_i_value
                       && u_fe.s1_q_value == s1_q_value));
    h_stage2 :
    assert (!core_rst_n || slot_history_q[1] == '0 || (u_fe.s2_i_q == s2_i_q
                       && u_fe.s2_q_q == s2_q_q && u_fe.s1_time_q == s2_time_q
                       && u_fe.s1_jump_q == s2_jump_q));
  end
`endif


`ifdef FE_PROOF_SLOTS
  // ===========================================================================
  // Cover points
  // ===========================================================================
  // The watched entry delivered at a slot, once as the first entry after
  // reset and once behind the first four
  c_watch_delivered :
  cover property (@(posedge core_clk) core_rst_n && watch_pop && deliver && watch_index_q == '0);

  c_watch_behind :
  cover property (@(posedge core_clk) core_rst_n && watch_pop && deliver
                  && watch_index_q >= COUNT_W'(REFILL_LEVEL + 1));

  // A discard with entries left, a running slot that finds the FIFO empty,
  // and a full FIFO
  c_discard :
  cover property (@(posedge core_clk) core_rst_n && discard_q && pop && held >= COUNT_W'(2));

  c_empty_slot :
  cover property (@(posedge core_clk) core_rst_n && last_slot_q && last_running_q && !last_pop_q);

  c_full :
  cover property (@(posedge core_clk) core_rst_n && held == COUNT_W'(DEPTH));
`endif
`endif

endmodule
