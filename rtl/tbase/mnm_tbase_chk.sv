// =============================================================================
// mnm_tbase_chk.sv : assertions for receiver time and measurements
// =============================================================================

module mnm_tbase_chk
  import mnm_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                tbase_slot,
    input rxtime_t             tbase_rxtime,
    input logic          [2:0] phase,
    input latch_t              tbase_trk_latch,
    input block_report_t       trk_tbase_report       [NUM_ENGINES],
    input logic                mask_valid,
    input block_t              mask_block,
    input logic                meas_enable,
    input logic                epoch_done,
    input logic                epoch_pending,
    input logic                stage_busy             [NUM_ENGINES],
    input logic                stage_load             [NUM_ENGINES],
    input logic                capture_rd_en,
    input logic                capture_busy,
    input record_req_t         tbase_host_record,
    input logic                host_tbase_record_ready,
    input logic                pps,
    input logic                pps_enable,
    input logic          [2:0] pps_offset,
    input logic                sleep_asleep,
    input logic                sleep_note,
    input logic                sleep_set,
    input logic                sleep_resume,
    input block_t              resume_block,
    input logic                set_slot,
    input logic                set_seen,
    input rxtime_t             t1,
    input logic                prop_valid,
    input channel_t            prop_channel,
    input logic                count_clear,
    input logic                count_prop_pending,
    input logic                count_pending          [NUM_ENGINES],
    input logic                skip_valid,
    input logic                skip_pending,
    input logic                event_wr_valid,
    input logic                event_wr_ready,
    input logic                stale,
    input logic                mark_event
);

  // ---------------------------------------------------------------------------
  // Slot strobe and receiver time
  // ---------------------------------------------------------------------------
  // The strobe period and the report spacing are checked against counters
  // of the cycles since the last strobe or report, because Verilator
  // evaluates a repetition as a state machine of one stage per cycle.
  localparam logic [2:0] SLOT_GAP = 3'd4;
  localparam logic [3:0] REPORT_GAP = 4'd15;

  logic [2:0] slot_since_q;
  logic [3:0] report_since_q[NUM_ENGINES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_since_q <= SLOT_GAP + 3'd1;
    end else begin
      slot_since_q <= tbase_slot ? '0 : slot_since_q + 3'(slot_since_q <= SLOT_GAP);
    end
  end

  a_slot_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbase_slot || slot_since_q == SLOT_GAP |-> tbase_slot && slot_since_q >= SLOT_GAP)
  else $error("%m: slot strobe period is not five cycles");

  a_slot_phase :
  assert property (@(posedge clk) disable iff (!rst_n) tbase_slot == (phase == 3'd0))
  else $error("%m: slot strobe and divider phase disagree");

  a_rxtime_step :
  assert property (@(posedge clk) disable iff (!rst_n) tbase_slot && !set_slot && $past(
      tbase_slot, 5
  ) |-> tbase_rxtime == $past(
      tbase_rxtime
  ) + 1'b1)
  else $error("%m: receiver time did not advance by one at the slot strobe");

  a_rxtime_set :
  assert property (@(posedge clk) disable iff (!rst_n) tbase_slot && set_slot |-> tbase_rxtime == t1)
  else $error("%m: the slot after a set does not hold t1");

  // ---------------------------------------------------------------------------
  // Sleep
  // ---------------------------------------------------------------------------
  a_sleep_strobes_asleep :
  assert property (@(posedge clk) disable iff (!rst_n) sleep_note || sleep_set |-> sleep_asleep)
  else $error("%m: note or set outside sleep");

  // The resume block follows t1, or the running time when t1 is behind it
  logic                set_after_q;
  logic [RXTIME_W-9:0] resume_slot_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_after_q <= 1'b0;
      resume_slot_block_q <= '0;
    end else begin
      set_after_q <= sleep_set;
      if (set_after_q) begin
        resume_slot_block_q <= t1 > tbase_rxtime ? t1[RXTIME_W-1:8] : tbase_rxtime[RXTIME_W-1:8];
      end
    end
  end

  a_resume_block :
  assert property (@(posedge clk) disable iff (!rst_n) sleep_resume && set_seen |->
      resume_block == resume_slot_block_q + BLOCK_W'(RESUME_BLOCKS))
  else $error("%m: resume block differs from the one that t1 or the running time gives");

  a_one_skipped :
  assert property (@(posedge clk) disable iff (!rst_n) skip_valid |-> !skip_pending)
  else $error("%m: a SKIPPED record was made while the previous one waited");

  a_event_place :
  assert property (@(posedge clk) disable iff (!rst_n) event_wr_valid |-> event_wr_ready)
  else $error("%m: the EVENT queue refused a record");

  // Receiver time is unknown from the cycle after the note until the first
  // slot strobe at least two cycles after the set, whenever the resume comes
  logic t1_due_q;
  logic unknown_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_due_q  <= 1'b0;
      unknown_q <= 1'b0;
    end else begin
      if (set_after_q) begin
        t1_due_q <= 1'b1;
      end else if (tbase_slot) begin
        t1_due_q <= 1'b0;
      end

      if (sleep_note) begin
        unknown_q <= 1'b1;
      end else if (tbase_slot && t1_due_q) begin
        unknown_q <= 1'b0;
      end
    end
  end

  a_stale_until_t1 :
  assert property (@(posedge clk) disable iff (!rst_n) stale == (unknown_q && !(tbase_slot && t1_due_q)))
  else $error("%m: timemark staleness differs from the window between the note and t1");

  a_stale_not_stored :
  assert property (@(posedge clk) disable iff (!rst_n) stale |=> !mark_event)
  else $error("%m: a timemark was stored while receiver time was stale");

  // The propagation reports come while the engines are held, so they find
  // the count lane empty
  a_prop_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      prop_valid |-> !trk_tbase_report[0].valid && !trk_tbase_report[1].valid &&
      !count_pending[0] && !count_pending[1] && !count_clear && !count_prop_pending)
  else $error("%m: propagation report beside a block report");

  a_prop_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      prop_valid |-> prop_channel < CHANNEL_W'(NUM_CHANNELS))
  else $error("%m: propagation report for channel %0d", prop_channel);

  a_rxtime_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !tbase_slot |-> $stable(tbase_rxtime))
  else $error("%m: receiver time changed between slot strobes");

  // ---------------------------------------------------------------------------
  // Latch broadcast
  // ---------------------------------------------------------------------------
  a_latch_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tbase_trk_latch.valid && $past(
      tbase_trk_latch.valid
  ) |-> $stable(
      tbase_trk_latch
  ))
  else $error("%m: latch changed while valid");

  a_latch_on_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbase_trk_latch.valid |-> tbase_trk_latch.position[1:0] == 2'd0)
  else $error("%m: latch sample is not a multiple of four tracking samples");

  // The engines take the latch at the mask strobe of a block, and every
  // report of that block comes before the next mask strobe. A MEAS_EN clear
  // can withdraw the broadcast while the block is reported, and the reports
  // keep the flag. The clear must withdraw the broadcast for that block
  // itself, not a later one named after a quick set. A withdrawal at
  // completion leaves no report to come.
  logic   mask_latch_q;
  block_t mask_block_q;
  logic   cleared_q;
  block_t started_block;

  assign started_block = mask_valid ? mask_block : mask_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_latch_q <= 1'b0;
      mask_block_q <= '0;
      cleared_q    <= 1'b0;
    end else begin
      if (mask_valid) begin
        mask_latch_q <= tbase_trk_latch.valid && tbase_trk_latch.block == mask_block;
        mask_block_q <= mask_block;
      end

      if (tbase_trk_latch.valid && tbase_trk_latch.block == started_block && !meas_enable) begin
        cleared_q <= 1'b1;
      end else if (mask_valid) begin
        cleared_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reports and capture
  // ---------------------------------------------------------------------------
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    a_latch_flag_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_tbase_report[engine].valid && trk_tbase_report[engine].latch |->
        mask_latch_q && trk_tbase_report[engine].block == mask_block_q &&
        ((tbase_trk_latch.valid && tbase_trk_latch.block == mask_block_q) || cleared_q))
    else $error("%m: latch reported for a block that is not the latch block");

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        report_since_q[engine] <= REPORT_GAP;
      end else if (trk_tbase_report[engine].valid) begin
        report_since_q[engine] <= '0;
      end else if (report_since_q[engine] != REPORT_GAP) begin
        report_since_q[engine] <= report_since_q[engine] + 4'd1;
      end
    end

    // The capture drain reads the latch fields from the input register
    a_report_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_tbase_report[engine].valid |-> report_since_q[engine] == REPORT_GAP)
    else $error("%m: reports closer than the count pipeline allows");

    a_report_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_tbase_report[engine].valid |-> !count_pending[engine])
    else $error("%m: report while the previous one waits for the count lane");

    // The lock flags written with a capture change at the next block start
    a_capture_in_block :
    assert property (@(posedge clk) disable iff (!rst_n)
        mask_valid |-> !stage_load[engine] && !stage_busy[engine])
    else $error("%m: a capture was still being written at a block start");

    a_stage_free :
    assert property (@(posedge clk) disable iff (!rst_n) stage_load[engine] |-> !stage_busy[engine])
    else $error("%m: a capture overwrote a record still being written");
  end

  a_same_channel_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_tbase_report[0].valid && trk_tbase_report[1].valid |->
      trk_tbase_report[0].channel != trk_tbase_report[1].channel)
  else $error("%m: both engines reported one channel in the same cycle");

  a_read_after_capture :
  assert property (@(posedge clk) disable iff (!rst_n) capture_rd_en |-> !capture_busy)
  else $error("%m: capture RAM read while captures are in flight");

  a_epoch_not_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_done |-> !epoch_pending)
  else $error("%m: an epoch closed before the previous one was written");

  // ---------------------------------------------------------------------------
  // Record port
  // ---------------------------------------------------------------------------
  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbase_host_record.valid && !host_tbase_record_ready |=> tbase_host_record.valid &&
      $stable(
      tbase_host_record.record
  ) && $stable(
      tbase_host_record.ring
  ))
  else $error("%m: record changed or dropped before ready");

  a_record_known :
  assert property (@(posedge clk) disable iff (!rst_n) tbase_host_record.valid |-> !$isunknown(
      tbase_host_record
  ))
  else $error("%m: record holds unknown bits");

  a_record_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbase_host_record.valid |-> tbase_host_record.record[7:0] inside {REC_MEAS_HDR, REC_MEAS, REC_EVENT})
  else $error("%m: unexpected record type");

  // ---------------------------------------------------------------------------
  // PPS
  // ---------------------------------------------------------------------------
  a_pps_off :
  assert property (@(posedge clk) disable iff (!rst_n) !pps_enable |=> !pps)
  else $error("%m: pps high while disabled");

  // The rise follows the offset in force in the cycle before it, so an
  // OFFSET write in that cycle does not move it
  a_pps_rise_phase :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      pps
  ) && $past(
      pps_enable
  ) |-> phase == $past(
      pps_offset
  ))
  else $error("%m: pps rose at phase %0d", phase);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_epochs_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) skip_valid);

endmodule

`ifndef SYNTHESIS
bind mnm_tbase mnm_tbase_chk u_tbase_chk (
    .clk                    (core_clk),
    .rst_n                  (core_rst_n),
    .tbase_slot             (tbase_slot),
    .tbase_rxtime           (tbase_rxtime),
    .phase                  (phase_q),
    .tbase_trk_latch        (tbase_trk_latch),
    .trk_tbase_report       (trk_tbase_report),
    .mask_valid             (trk_tbase_mask.valid),
    .mask_block             (trk_tbase_mask.block),
    .meas_enable            (host_tbase_cfg.meas_enable),
    .epoch_done             (epoch_done),
    .epoch_pending          (u_record.epoch_pending_q),
    .stage_busy             (u_count.stage_busy_q),
    .stage_load             (u_count.stage_load),
    .capture_rd_en          (capture_rd_en),
    .capture_busy           (capture_busy),
    .tbase_host_record      (tbase_host_record),
    .host_tbase_record_ready(host_tbase_record_ready),
    .pps                    (pps),
    .pps_enable             (host_tbase_cfg.pps_enable),
    .pps_offset             (host_tbase_cfg.pps_offset),
    .sleep_asleep           (pwr_tbase_sleep.asleep),
    .sleep_note             (pwr_tbase_sleep.note),
    .sleep_set              (pwr_tbase_sleep.set),
    .sleep_resume           (pwr_tbase_sleep.resume),
    .resume_block           (pwr_tbase_sleep.resume_block),
    .set_slot               (set_slot_q),
    .set_seen               (set_seen_q),
    .t1                     (t1),
    .prop_valid             (trk_tbase_prop.valid),
    .prop_channel           (trk_tbase_prop.channel),
    .count_clear            (u_count.clear_q),
    .count_prop_pending     (u_count.prop_pending_q),
    .count_pending          (u_count.pending_q),
    .skip_valid             (skip_valid_q),
    .skip_pending           (u_record.skip_pending_q),
    .event_wr_valid         (u_record.event_wr_valid),
    .event_wr_ready         (u_record.u_event_fifo.wr_ready),
    .stale                  (stale),
    .mark_event             (mark_event)
);
`endif
