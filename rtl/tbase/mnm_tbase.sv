// =============================================================================
// mnm_tbase.sv : receiver time, measurements, PPS and timemark
// =============================================================================

module mnm_tbase
  import mnm_pkg::*;
(
    input  logic              core_clk,
    input  logic              core_rst_n,
    input  logic              timemark,
    output logic              pps,
    input  tbase_cfg_t        host_tbase_cfg,
    output tbase_status_t     tbase_host_status,
    output logic              tbase_slot,
    output rxtime_t           tbase_rxtime,
    output latch_t            tbase_trk_latch,
    input  block_report_t     trk_tbase_report       [NUM_ENGINES],
    input  block_mask_t       trk_tbase_mask,
    input  loop_status_t      loop_status,
    input  channel_mask_t     post_tbase_sync,
    output record_req_t       tbase_host_record,
    input  logic              host_tbase_record_ready,
    input  sleep_tbase_ctrl_t pwr_tbase_sleep,
    output logic              tbase_pwr_idle,
    input  prop_report_t      trk_tbase_prop
);

  localparam logic [2:0] LAST_PHASE = 3'(CORE_PER_SLOT - 1);
  localparam int unsigned BLOCK_SLOTS_LOG2 = 8;
  localparam int unsigned SKIP_W = 16;

  // ---------------------------------------------------------------------------
  // Note and set
  // ---------------------------------------------------------------------------
  rxtime_t t0_q;
  rxtime_t elapsed_q;
  rxtime_t t1_q;
  rxtime_t t1;
  logic    set_q;
  logic    set_slot_q;
  logic    stale_q;
  logic    stale;
  logic    set_seen_q;
  rxtime_t rxtime_q;
  logic    slot_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      t0_q       <= '0;
      elapsed_q  <= '0;
      t1_q       <= '0;
      set_q      <= 1'b0;
      set_slot_q <= 1'b0;
      stale_q    <= 1'b0;
      set_seen_q <= 1'b0;
    end else begin
      set_q <= pwr_tbase_sleep.set;

      if (pwr_tbase_sleep.note) begin
        t0_q    <= rxtime_q;
        stale_q <= 1'b1;
      end

      if (pwr_tbase_sleep.set) begin
        elapsed_q  <= pwr_tbase_sleep.elapsed;
        set_seen_q <= 1'b1;
      end else if (pwr_tbase_sleep.resume) begin
        set_seen_q <= 1'b0;
      end
      if (set_q) begin
        t1_q <= t1;
      end

      // Receiver time is known again from the slot that carries t1. With no
      // channel to propagate the resume strobe can come before that slot, so
      // it clears the flags only for a wake that has no set waiting.
      if (set_q) begin
        set_slot_q <= 1'b1;
      end else if ((slot_q && set_slot_q) || (pwr_tbase_sleep.resume && !set_slot_q)) begin
        set_slot_q <= 1'b0;
        stale_q    <= 1'b0;
      end
    end
  end

  // t1 is summed in the cycle after the set from the registered elapsed
  // time, which keeps the elapsed input off the 48-bit adder. Nothing
  // takes t1 in the set cycle itself.
  assign t1    = set_q ? t0_q + elapsed_q : t1_q;
  assign stale = stale_q && !(slot_q && set_slot_q);

  // ---------------------------------------------------------------------------
  // Slot divider and receiver time
  // ---------------------------------------------------------------------------
  // The divider leaves reset in its last phase. The first cycle out of reset
  // then strobes slot 0 without advancing receiver time. A set loads t1 for
  // the next slot strobe, which is never the one in the cycle after it. The
  // load may go backwards, when an AON reset made the elapsed time 0.
  logic    [2:0] phase_q;
  rxtime_t       rxtime_next_q;
  rxtime_t       slot_time;

  assign slot_time = set_q ? t1 : rxtime_next_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      phase_q       <= LAST_PHASE;
      slot_q        <= 1'b0;
      rxtime_q      <= '0;
      rxtime_next_q <= '0;
    end else begin
      slot_q <= phase_q == LAST_PHASE;
      if (phase_q == LAST_PHASE) begin
        phase_q       <= '0;
        rxtime_q      <= slot_time;
        rxtime_next_q <= slot_time + 1'b1;
      end else begin
        phase_q <= phase_q + 1'b1;
        if (set_q) begin
          rxtime_next_q <= t1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Moves past the resume block
  // ---------------------------------------------------------------------------
  // The move is made at the set, or at the resume strobe when no set came
  // (a wake before the note), where only the epoch moves.
  logic                 move_q;
  logic                 move_pps_q;
  rxtime_t              move_limit_q;
  logic                 wake_early;
  logic                 epoch_moved;
  logic    [SKIP_W-1:0] epoch_skipped;
  logic                 pps_moved;
  logic    [SKIP_W-1:0] pps_skipped;
  logic                 epoch_moved_q;
  logic                 pps_moved_q;
  logic    [SKIP_W-1:0] epoch_skipped_q;
  logic    [SKIP_W-1:0] pps_skipped_q;
  logic                 pps_hold_q;
  logic                 skip_valid_q;
  rxtime_t              skip_t0_q;
  rxtime_t              skip_t1_q;
  logic    [      31:0] skip_counts_q;
  rxtime_t              wake_time_q;
  block_t               time_block;

  assign wake_early = pwr_tbase_sleep.resume && !set_seen_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      move_q       <= 1'b0;
      move_pps_q   <= 1'b0;
      move_limit_q <= '0;
    end else begin
      move_q     <= set_q || wake_early;
      move_pps_q <= set_q;
      if (set_q) begin
        move_limit_q <= {time_block + BLOCK_W'(RESUME_BLOCKS), BLOCK_SLOTS_LOG2'(0)};
      end else if (wake_early) begin
        move_limit_q <= {pwr_tbase_sleep.resume_block, BLOCK_SLOTS_LOG2'(0)};
      end
    end
  end

  // A t1 behind the running time is loaded all the same, and the power unit
  // then takes the resume block from the running time. The moves use the
  // same block, so that no epoch or pulse lands before block R.
  assign time_block = t1 > rxtime_q ? t1[RXTIME_W-1:BLOCK_SLOTS_LOG2] :
      rxtime_q[RXTIME_W-1:BLOCK_SLOTS_LOG2];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pps_hold_q <= 1'b0;
    end else if (pwr_tbase_sleep.note) begin
      pps_hold_q <= 1'b1;
    end else if (pps_moved || pwr_tbase_sleep.resume) begin
      pps_hold_q <= 1'b0;
    end
  end

  // SKIPPED record once both moves are done
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      epoch_moved_q   <= 1'b0;
      pps_moved_q     <= 1'b0;
      epoch_skipped_q <= '0;
      pps_skipped_q   <= '0;
      skip_valid_q    <= 1'b0;
      skip_t0_q       <= '0;
      skip_t1_q       <= '0;
      skip_counts_q   <= '0;
      wake_time_q     <= '0;
    end else begin
      skip_valid_q <= 1'b0;

      if (set_q) begin
        skip_t0_q   <= t0_q;
        skip_t1_q   <= t1;
        wake_time_q <= t1;
      end else if (wake_early) begin
        skip_t0_q <= rxtime_q;
        skip_t1_q <= rxtime_q;
      end

      if (move_q) begin
        pps_moved_q <= !move_pps_q;
      end else if (pps_moved) begin
        pps_moved_q   <= 1'b1;
        pps_skipped_q <= pps_skipped;
      end
      if (move_q && !move_pps_q) begin
        pps_skipped_q <= '0;
      end

      if (epoch_moved) begin
        epoch_moved_q   <= 1'b1;
        epoch_skipped_q <= epoch_skipped;
      end

      if (epoch_moved_q && pps_moved_q) begin
        epoch_moved_q <= 1'b0;
        pps_moved_q   <= 1'b0;
        skip_valid_q  <= 1'b1;
        skip_counts_q <= {pps_skipped_q, epoch_skipped_q};
      end
    end
  end

  assign tbase_slot   = slot_q;
  assign tbase_rxtime = rxtime_q;

  // ---------------------------------------------------------------------------
  // Measurement epochs
  // ---------------------------------------------------------------------------
  logic                 epoch_done;
  logic                 epoch_waiting;
  logic                 epoch_busy;
  rxtime_t              epoch_time;
  channel_mask_t        epoch_channels;
  logic                 capture_busy;
  logic                 capture_rd_en;
  logic          [ 7:0] capture_rd_addr;
  logic          [31:0] capture_rd_data;

  mnm_tbase_epoch u_epoch (
      .clk           (core_clk),
      .rst_n         (core_rst_n),
      .rxtime        (rxtime_q),
      .meas_enable   (host_tbase_cfg.meas_enable),
      .period_ms     (host_tbase_cfg.meas_period_ms),
      .mask          (trk_tbase_mask),
      .report        (trk_tbase_report),
      .asleep        (pwr_tbase_sleep.asleep),
      .move          (move_q),
      .move_limit    (move_limit_q),
      .move_done     (epoch_moved),
      .move_skipped  (epoch_skipped),
      .waiting       (epoch_waiting),
      .latch         (tbase_trk_latch),
      .epoch_done    (epoch_done),
      .epoch_time    (epoch_time),
      .epoch_channels(epoch_channels)
  );

  mnm_tbase_count u_count (
      .clk            (core_clk),
      .rst_n          (core_rst_n),
      .report         (trk_tbase_report),
      .prop           (trk_tbase_prop),
      .latch_valid    (tbase_trk_latch.valid),
      .latch_block    (tbase_trk_latch.block),
      .lock_status    (loop_status),
      .lock_sync      (post_tbase_sync),
      .capture_rd_en  (capture_rd_en),
      .capture_rd_addr(capture_rd_addr),
      .capture_rd_data(capture_rd_data),
      .capture_busy   (capture_busy)
  );

  // ---------------------------------------------------------------------------
  // Timemark
  // ---------------------------------------------------------------------------
  rxtime_t       mark_time;
  logic    [2:0] mark_phase;
  logic          mark_seen;
  logic          mark_event;
  logic          mark_lost;

  mnm_tbase_tmark u_tmark (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .timemark  (timemark),
      .rxtime    (rxtime_q),
      .phase     (phase_q),
      .stale     (stale),
      .mark_time (mark_time),
      .mark_phase(mark_phase),
      .mark_seen (mark_seen),
      .mark_event(mark_event),
      .mark_lost (mark_lost)
  );

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  mnm_tbase_record u_record (
      .clk            (core_clk),
      .rst_n          (core_rst_n),
      .epoch_done     (epoch_done),
      .epoch_time     (epoch_time),
      .epoch_channels (epoch_channels),
      .capture_busy   (capture_busy),
      .capture_rd_en  (capture_rd_en),
      .capture_rd_addr(capture_rd_addr),
      .capture_rd_data(capture_rd_data),
      .mark_valid     (mark_event),
      .mark_time      (mark_time),
      .mark_phase     (mark_phase),
      .mark_lost      (mark_lost),
      .skip_valid     (skip_valid_q),
      .skip_t0        (skip_t0_q),
      .skip_t1        (skip_t1_q),
      .skip_counts    (skip_counts_q),
      .record         (tbase_host_record),
      .record_ready   (host_tbase_record_ready),
      .epoch_count    (tbase_host_status.meas_epoch_count),
      .lost_count     (tbase_host_status.timemark_lost),
      .epoch_busy     (epoch_busy)
  );

  // ---------------------------------------------------------------------------
  // PPS
  // ---------------------------------------------------------------------------
  mnm_tbase_pps u_pps (
      .clk         (core_clk),
      .rst_n       (core_rst_n),
      .enable      (host_tbase_cfg.pps_enable),
      .first_time  (host_tbase_cfg.pps_time),
      .period      (host_tbase_cfg.pps_period),
      .width       (host_tbase_cfg.pps_width),
      .offset      (host_tbase_cfg.pps_offset),
      .phase       (phase_q),
      .rxtime      (rxtime_q),
      .rxtime_next (rxtime_next_q),
      .note        (pwr_tbase_sleep.note),
      .hold        (pps_hold_q),
      .move        (move_q && move_pps_q),
      .move_limit  (move_limit_q),
      .move_done   (pps_moved),
      .move_skipped(pps_skipped),
      .pps         (pps)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign tbase_host_status.timemark_time  = mark_time;
  assign tbase_host_status.timemark_phase = mark_phase;
  assign tbase_host_status.timemark_valid = mark_seen;
  assign tbase_host_status.timemark_event = mark_event;
  assign tbase_host_status.skip_count     = skip_counts_q;
  assign tbase_host_status.wake_time      = wake_time_q;

  // Registered, so that no path runs from the engine mask to the power unit
  logic idle_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= !epoch_waiting && !epoch_busy;
    end
  end

  assign tbase_pwr_idle = idle_q;

endmodule
