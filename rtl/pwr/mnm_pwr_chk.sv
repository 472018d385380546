// =============================================================================
// mnm_pwr_chk.sv : assertions for clock enables and power handshakes
// =============================================================================

module mnm_pwr_chk
  import mnm_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   aon_clk,
    input logic                   aon_rst_n,
    input logic                   gate_enable,
    input logic [NUM_ENGINES-1:0] trk_pwr_eng_busy,
    input logic [NUM_ENGINES-1:0] pwr_eng_clk_en,
    input logic                   loop_pwr_busy,
    input logic                   pwr_loop_clk_en,
    input logic                   acq_pwr_req,
    input logic                   acq_ack_sync,
    input logic                   acq_iso_en,
    input logic                   acq_domain_rst_n,
    input logic                   pwr_acq_clk_en,
    input logic                   pwr_acq_ready,
    input logic                   snap_pwr_req,
    input logic                   snap_ack_sync,
    input logic                   snap_iso_en,
    input logic                   pwr_snap_ready,
    input logic                   core_clk_req,
    input logic                   core_clk_ack_sync,

    // Sleep
    input logic              acqctl_pwr_idle,
    input logic              pwr_acq_stop,
    input sleep_trk_ctrl_t   pwr_trk_sleep,
    input sleep_trk_status_t trk_pwr_sleep,
    input logic              loop_pwr_idle,
    input sleep_tbase_ctrl_t pwr_tbase_sleep,
    input logic              tbase_pwr_idle,
    input logic              pwr_fe_disable,
    input logic              pwr_host_drain,
    input logic              host_pwr_drained,
    input logic              core_sleep_req,
    input logic              core_sleep_arm,
    input logic              sleep_ack_sync,
    input logic              sleep_woke_sync,
    input logic              sleep_lost_sync,
    input logic              aon_sleep_ack,
    input logic              aon_sleep_woke,
    input logic              aon_sleep_lost,
    input logic              calc_start,
    input logic              calc_done,

    // Cover points
    input logic       aon_wake_at_entry,
    input logic       aon_request_fell,
    input logic [3:0] sleep_state,
    input logic       sleep_request_at_duty
);

  localparam int unsigned CALC_LIMIT = 128;

  // ---------------------------------------------------------------------------
  // Clock enables
  // ---------------------------------------------------------------------------
  a_eng_clk_en :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> pwr_eng_clk_en == $past(
      trk_pwr_eng_busy | {NUM_ENGINES{!gate_enable}}
  ))
  else $error("%m: engine clock enable is not the registered busy");

  a_loop_clk_en :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> pwr_loop_clk_en == $past(
      loop_pwr_busy || !gate_enable
  ))
  else $error("%m: loop clock enable is not the registered busy");

  // ---------------------------------------------------------------------------
  // Four-phase handshakes
  // ---------------------------------------------------------------------------
  a_acq_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_pwr_req != acq_ack_sync |=> acq_pwr_req == $past(
      acq_pwr_req
  ))
  else $error("%m: ACQ request changed while it differed from the acknowledge");

  a_snap_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_pwr_req != snap_ack_sync |=> snap_pwr_req == $past(
      snap_pwr_req
  ))
  else $error("%m: SNAP request changed while it differed from the acknowledge");

  // ---------------------------------------------------------------------------
  // ACQ domain sequence
  // ---------------------------------------------------------------------------
  a_acq_open_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !acq_iso_en |-> acq_domain_rst_n)
  else $error("%m: ACQ clamps open while its reset is asserted");

  a_acq_reset_needs_power :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_domain_rst_n |-> acq_pwr_req && acq_ack_sync && pwr_acq_clk_en)
  else $error("%m: ACQ reset released without power and clock");

  a_acq_clock_needs_ack :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_acq_clk_en |-> acq_pwr_req && acq_ack_sync)
  else $error("%m: ACQ clock enabled before the acknowledge");

  a_acq_reset_four_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      pwr_acq_clk_en
  ) |-> !acq_domain_rst_n [* 4] ##1 acq_domain_rst_n)
  else $error("%m: ACQ reset not held for four clocked cycles");

  a_acq_ready_open :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_acq_ready |-> !acq_iso_en)
  else $error("%m: ACQ ready while clamped");

  a_snap_open_needs_ack :
  assert property (@(posedge clk) disable iff (!rst_n) !snap_iso_en |-> snap_pwr_req && snap_ack_sync)
  else $error("%m: SNAP clamps open without power");

  a_snap_ready_open :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_snap_ready |-> !snap_iso_en)
  else $error("%m: SNAP ready while clamped");

  // ---------------------------------------------------------------------------
  // Always-on domain
  // ---------------------------------------------------------------------------
  a_core_clk_req_stable :
  assert property (@(posedge aon_clk) disable iff (!aon_rst_n)
      core_clk_req != core_clk_ack_sync |=> core_clk_req == $past(
      core_clk_req
  ))
  else $error("%m: core clock request changed while it differed from the acknowledge");

  a_woke_needs_ack :
  assert property (@(posedge aon_clk) disable iff (!aon_rst_n) aon_sleep_woke |-> aon_sleep_ack)
  else $error("%m: wake reported for a sleep that was not accepted");

  a_clock_stopped_only_in_sleep :
  assert property (@(posedge aon_clk) disable iff (!aon_rst_n) !core_clk_req |-> aon_sleep_ack && !aon_sleep_woke)
  else $error("%m: core clock request low outside an accepted sleep");

  // The core ends a sleep by itself once it sees the reset flag, so a sleep
  // accepted with the flag set would stop the clock after the core woke
  a_no_sleep_after_reset :
  assert property (@(posedge aon_clk) disable iff (!aon_rst_n) $rose(
      aon_sleep_ack
  ) |-> !aon_sleep_lost)
  else $error("%m: sleep accepted with the AON reset flag set");

  // ---------------------------------------------------------------------------
  // Entry order
  // ---------------------------------------------------------------------------
  // Each entry level lies inside the one raised before it
  a_hold_inside_stop :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_trk_sleep.hold |-> pwr_acq_stop)
  else $error("%m: engines held without the acquisition stop");

  a_asleep_inside_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_tbase_sleep.asleep |-> pwr_trk_sleep.hold)
  else $error("%m: receiver time asleep while the engines run");

  a_drain_inside_asleep :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_host_drain |-> pwr_tbase_sleep.asleep)
  else $error("%m: records blocked before receiver time stopped");

  a_fe_off_inside_drain :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_fe_disable |-> pwr_host_drain)
  else $error("%m: front end disabled outside sleep");

  a_hold_after_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      pwr_trk_sleep.hold
  ) |-> $past(
      acqctl_pwr_idle
  ))
  else $error("%m: engines held before acquisition was idle");

  a_asleep_after_held :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      pwr_tbase_sleep.asleep
  ) |-> $past(
      trk_pwr_sleep.held && loop_pwr_idle
  ))
  else $error("%m: receiver time stopped before the engines and loop were idle");

  a_drain_after_time_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      pwr_host_drain
  ) |-> $past(
      tbase_pwr_idle
  ))
  else $error("%m: drain started with a measurement epoch open");

  a_note_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_tbase_sleep.note |-> host_pwr_drained && !core_sleep_req && !core_sleep_arm)
  else $error("%m: receiver time noted before records were drained");

  a_request_after_note :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      core_sleep_req
  ) |-> $past(
      pwr_tbase_sleep.note
  ) && !sleep_ack_sync)
  else $error("%m: sleep requested without a note or with the last sleep open");

  // ---------------------------------------------------------------------------
  // Wake order
  // ---------------------------------------------------------------------------
  a_set_while_asleep :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_tbase_sleep.set |-> pwr_tbase_sleep.asleep && !pwr_fe_disable && core_sleep_req
                              && (sleep_woke_sync || sleep_lost_sync))
  else $error("%m: receiver time set outside wake");

  a_start_after_set :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_trk_sleep.start |-> $past(
      pwr_tbase_sleep.set, 2
  ))
  else $error("%m: propagation started without receiver time set");

  a_resume_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_tbase_sleep.resume |-> $past(
      trk_pwr_sleep.done
  ) && !pwr_trk_sleep.hold && !pwr_host_drain)
  else $error("%m: resume without the engines done");

  a_resume_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_trk_sleep.start |-> pwr_trk_sleep.resume_block > trk_pwr_sleep.stop_block)
  else
    $error(
        "%m: resume block %0d not after stop block %0d",
        pwr_trk_sleep.resume_block,
        trk_pwr_sleep.stop_block
    );

  a_set_values_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_tbase_sleep.set || pwr_tbase_sleep.resume |-> !$isunknown(
      {pwr_tbase_sleep.elapsed, pwr_tbase_sleep.resume_block}
  ))
  else $error("%m: unknown elapsed time or resume block");

  a_resume_block_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      pwr_trk_sleep.start
  ) && pwr_trk_sleep.hold |-> $stable(
      pwr_trk_sleep.resume_block
  ))
  else $error("%m: resume block changed during propagation");

  a_request_withdrawn_after_wake :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      core_sleep_req
  ) |-> $past(
      pwr_tbase_sleep.resume || trk_pwr_sleep.done
  ))
  else $error("%m: sleep request withdrawn outside resume");

  // Elapsed arithmetic fits between two ticks with room to spare
  int unsigned calc_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_cycles <= 0;
    end else if (calc_start) begin
      calc_cycles <= 1;
    end else if (calc_done) begin
      calc_cycles <= 0;
    end else if (calc_cycles != 0) begin
      calc_cycles <= calc_cycles + 1;
    end
  end

  a_calc_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) calc_cycles < CALC_LIMIT)
  else $error("%m: elapsed arithmetic took %0d cycles", calc_cycles);

  a_core_clk_ack_held :
  assert property (@(posedge aon_clk) disable iff (!aon_rst_n) core_clk_req && $past(
      core_clk_ack_sync
  ) |-> core_clk_ack_sync)
  else $error("%m: core clock acknowledge fell while the request was high");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // Sequencer states of the sleep, as numbered in mnm_pwr_sleep
  localparam logic [3:0] STATE_ASLEEP = 4'd6;
  localparam logic [3:0] STATE_WAKE_TIME = 4'd7;

  c_wake_during_entry :
  cover property (@(posedge aon_clk) disable iff (!aon_rst_n) aon_wake_at_entry);

  c_core_reset_asleep :
  cover property (@(posedge aon_clk) disable iff (!aon_rst_n) !core_clk_req && aon_request_fell);

  c_aon_reset_asleep :
  cover property (@(posedge clk) disable iff (!rst_n)
      sleep_lost_sync && (sleep_state == STATE_ASLEEP || sleep_state == STATE_WAKE_TIME));

  c_sleep_request_at_duty_end :
  cover property (@(posedge clk) disable iff (!rst_n) sleep_request_at_duty);

endmodule

`ifndef SYNTHESIS
bind mnm_pwr mnm_pwr_chk u_pwr_chk (
    .clk              (core_clk),
    .rst_n            (core_rst_n),
    .aon_clk          (aon_clk),
    .aon_rst_n        (aon_rst_n),
    .gate_enable      (host_pwr_cfg.gate_enable),
    .trk_pwr_eng_busy (trk_pwr_eng_busy),
    .pwr_eng_clk_en   (pwr_eng_clk_en),
    .loop_pwr_busy    (loop_pwr_busy),
    .pwr_loop_clk_en  (pwr_loop_clk_en),
    .acq_pwr_req      (acq_pwr_req),
    .acq_ack_sync     (acq_ack_sync),
    .acq_iso_en       (acq_iso_en),
    .acq_domain_rst_n (acq_domain_rst_n),
    .pwr_acq_clk_en   (pwr_acq_clk_en),
    .pwr_acq_ready    (pwr_acq_ready),
    .snap_pwr_req     (snap_pwr_req),
    .snap_ack_sync    (snap_ack_sync),
    .snap_iso_en      (snap_iso_en),
    .pwr_snap_ready   (pwr_snap_ready),
    .core_clk_req     (core_clk_req),
    .core_clk_ack_sync(u_aon.core_clk_ack_sync),
    .acqctl_pwr_idle  (acqctl_pwr_idle),
    .pwr_acq_stop     (pwr_acq_stop),
    .pwr_trk_sleep    (pwr_trk_sleep),
    .trk_pwr_sleep    (trk_pwr_sleep),
    .loop_pwr_idle    (loop_pwr_idle),
    .pwr_tbase_sleep  (pwr_tbase_sleep),
    .tbase_pwr_idle   (tbase_pwr_idle),
    .pwr_fe_disable   (pwr_fe_disable),
    .pwr_host_drain   (pwr_host_drain),
    .host_pwr_drained (host_pwr_drained),
    .core_sleep_req   (core_sleep_req),
    .core_sleep_arm   (core_sleep_arm),
    .sleep_ack_sync   (u_sleep.ack_sync),
    .sleep_woke_sync  (u_sleep.woke_sync),
    .sleep_lost_sync  (u_sleep.lost_sync),
    .aon_sleep_ack    (aon_sleep_ack),
    .aon_sleep_woke   (aon_sleep_woke),
    .aon_sleep_lost   (aon_sleep_lost),
    .calc_start       (u_sleep.calc_start),
    .calc_done        (u_sleep.calc_done),

    // Cover points
    .aon_wake_at_entry    (u_aon.sleep_start && u_aon.aon_wake_req),
    .aon_request_fell     (!u_aon.sleep_req_sync),
    .sleep_state          (u_sleep.state_q),
    .sleep_request_at_duty(u_sleep.sleep_request && u_sleep.duty_due)
);
`endif
