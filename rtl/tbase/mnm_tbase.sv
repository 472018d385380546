// =============================================================================
// mnm_tbase.sv : receiver time, measurements, PPS and timemark
// =============================================================================

module mnm_tbase
  import mnm_pkg::*;
(
    input  logic          core_clk,
    input  logic          core_rst_n,
    input  logic          timemark,
    output logic          pps,
    input  tbase_cfg_t    host_tbase_cfg,
    output tbase_status_t tbase_host_status,
    output logic          tbase_slot,
    output rxtime_t       tbase_rxtime,
    output latch_t        tbase_trk_latch,
    input  block_report_t trk_tbase_report       [NUM_ENGINES],
    input  block_mask_t   trk_tbase_mask,
    input  loop_status_t  loop_status,
    input  channel_mask_t post_tbase_sync,
    output record_req_t   tbase_host_record,
    input  logic          host_tbase_record_ready
);

  localparam logic [2:0] LAST_PHASE = 3'(CORE_PER_SLOT - 1);
  localparam int unsigned LOCK_TAKE_DELAY = 4;

  // ---------------------------------------------------------------------------
  // Slot divider and receiver time
  // ---------------------------------------------------------------------------
  // The divider leaves reset in its last phase. The first cycle out of reset
  // then strobes slot 0 without advancing receiver time.
  logic    [2:0] phase_q;
  logic          slot_q;
  rxtime_t       rxtime_q;
  rxtime_t       rxtime_next_q;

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
        rxtime_q      <= rxtime_next_q;
        rxtime_next_q <= rxtime_next_q + 1'b1;
      end else begin
        phase_q <= phase_q + 1'b1;
      end
    end
  end

  assign tbase_slot   = slot_q;
  assign tbase_rxtime = rxtime_q;

  // ---------------------------------------------------------------------------
  // Measurement epochs
  // ---------------------------------------------------------------------------
  logic                 epoch_done;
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
      .latch         (tbase_trk_latch),
      .epoch_done    (epoch_done),
      .epoch_time    (epoch_time),
      .epoch_channels(epoch_channels)
  );

  mnm_tbase_count u_count (
      .clk            (core_clk),
      .rst_n          (core_rst_n),
      .report         (trk_tbase_report),
      .latch_valid    (tbase_trk_latch.valid),
      .latch_block    (tbase_trk_latch.block),
      .capture_rd_en  (capture_rd_en),
      .capture_rd_addr(capture_rd_addr),
      .capture_rd_data(capture_rd_data),
      .capture_busy   (capture_busy)
  );

  // ---------------------------------------------------------------------------
  // Lock status at the latch block
  // ---------------------------------------------------------------------------
  // The loop takes each dump's flags into its status at the start of a
  // block's processing. The copy for the MEAS records is taken a few cycles
  // after the latch block starts, once that block's changes have settled.
  logic          [LOCK_TAKE_DELAY-1:0] lock_take_q;
  loop_status_t                        lock_status_q;
  channel_mask_t                       lock_sync_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      lock_take_q <= '0;
    end else begin
      lock_take_q <= {
        lock_take_q[LOCK_TAKE_DELAY-2:0],
        trk_tbase_mask.valid && tbase_trk_latch.valid && trk_tbase_mask.block == tbase_trk_latch.block
      };
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      lock_status_q <= '0;
      lock_sync_q   <= '0;
    end else if (lock_take_q[LOCK_TAKE_DELAY-1]) begin
      lock_status_q <= loop_status;
      lock_sync_q   <= post_tbase_sync;
    end
  end

  // ---------------------------------------------------------------------------
  // Timemark
  // ---------------------------------------------------------------------------
  rxtime_t       mark_time;
  logic    [2:0] mark_phase;
  logic          mark_seen;
  logic          mark_event;

  mnm_tbase_tmark u_tmark (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .timemark  (timemark),
      .rxtime    (rxtime_q),
      .phase     (phase_q),
      .mark_time (mark_time),
      .mark_phase(mark_phase),
      .mark_seen (mark_seen),
      .mark_event(mark_event)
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
      .lock_status    (lock_status_q),
      .lock_sync      (lock_sync_q),
      .record         (tbase_host_record),
      .record_ready   (host_tbase_record_ready),
      .epoch_count    (tbase_host_status.meas_epoch_count)
  );

  // ---------------------------------------------------------------------------
  // PPS
  // ---------------------------------------------------------------------------
  mnm_tbase_pps u_pps (
      .clk        (core_clk),
      .rst_n      (core_rst_n),
      .enable     (host_tbase_cfg.pps_enable),
      .first_time (host_tbase_cfg.pps_time),
      .period     (host_tbase_cfg.pps_period),
      .width      (host_tbase_cfg.pps_width),
      .offset     (host_tbase_cfg.pps_offset),
      .phase      (phase_q),
      .rxtime     (rxtime_q),
      .rxtime_next(rxtime_next_q),
      .pps        (pps)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign tbase_host_status.timemark_time  = mark_time;
  assign tbase_host_status.timemark_phase = mark_phase;
  assign tbase_host_status.timemark_valid = mark_seen;
  assign tbase_host_status.timemark_event = mark_event;

endmodule
