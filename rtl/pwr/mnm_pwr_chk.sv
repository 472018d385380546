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
    input logic                   core_clk_ack_sync
);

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
  a_core_clk_req_high :
  assert property (@(posedge aon_clk) disable iff (!aon_rst_n) core_clk_req)
  else $error("%m: core clock request dropped");

  a_core_clk_ack_held :
  assert property (@(posedge aon_clk) disable iff (!aon_rst_n) core_clk_req && $past(
      core_clk_ack_sync
  ) |-> core_clk_ack_sync)
  else $error("%m: core clock acknowledge fell while the request was high");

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
    .core_clk_ack_sync(u_aon.core_clk_ack_sync)
);
`endif
