// =============================================================================
// mnm_trkeng_ctl_chk.sv : engine sequencer and clock request checks
// =============================================================================

`ifndef SYNTHESIS

module mnm_trkeng_ctl_chk
  import mnm_pkg::*;
  import mnm_trk_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input logic                        core_clk,
    input logic                        core_rst_n,
    input logic                        trk_pwr_eng_busy,
    input logic                        sched_ctl_start,
    input logic                        sched_ctl_take,
    input logic                        read_granted,
    input ctx_word_t                   fetch_word_q,
    input fetch_state_e                fetch_state_q,
    input jump_state_e                 jump_state_q,
    input logic         [CHANNELS-1:0] remaining_q,
    input logic                        start_q,
    input logic                        issuing_q,
    input logic                        issue_first,
    input logic                        s0_valid_q,
    input logic                        s0_last_q,
    input logic                        s1_valid_q,
    input logic                        s1_first_q,
    input logic                        s1_epoch_q,
    input logic                        epoch_q,
    input logic                        writeback_active_q,
    input logic                        return_q,
    input ctx_word_t                   return_word_q,
    input logic                        jump_busy,
    input logic                        ctl_prop_idle,
    input logic                        ctl_arb_rd_req,
    input logic                        ctl_arb_wr_req
);

  logic engine_edge;

  // ---------------------------------------------------------------------------
  // Clock request
  // ---------------------------------------------------------------------------
  // An engine register takes a new value at the end of every cycle listed
  // here, and the gated clock only has that edge if busy was high one cycle
  // earlier.
  assign engine_edge = issuing_q || s0_valid_q || s1_valid_q || jump_state_q == JUMP_REQUEST ||
      (jump_state_q == JUMP_WAIT && jump_busy);

  a_busy_leads :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) engine_edge |-> $past(
      trk_pwr_eng_busy
  ))
  else $error("%m: engine register update without a clock request");

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  a_idle_at_block_start :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      sched_ctl_start |-> fetch_state_q == FETCH_IDLE && remaining_q == '0 && !start_q &&
      !issuing_q && !s0_valid_q && !s1_valid_q && jump_state_q == JUMP_IDLE)
  else $error("%m: previous block still in progress at the block start");

  a_take_at_fetch_start :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      sched_ctl_take |-> read_granted && fetch_word_q == '0);

  a_load_when_ready :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      issue_first |-> fetch_state_q == FETCH_READY);

  a_writeback_free :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      s0_valid_q && s0_last_q |-> !writeback_active_q)
  else $error("%m: write-back of the previous channel not finished");

  a_return_in_range :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      return_q |-> return_word_q < ctx_word_t'(CTX_WORDS));

  a_one_epoch_per_block :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      s1_valid_q && s1_epoch_q && !s1_first_q |-> !epoch_q)
  else $error("%m: second code epoch of a channel in one block");

  a_busy_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(trk_pwr_eng_busy));

  // ---------------------------------------------------------------------------
  // Idle, which lets propagation take the context RAM
  // ---------------------------------------------------------------------------
  a_idle_quiet :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ctl_prop_idle |-> !trk_pwr_eng_busy && !ctl_arb_rd_req && !ctl_arb_wr_req)
  else $error("%m: engine idle while it still uses its clock or the context RAM");

  a_idle_until_start :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ctl_prop_idle && !sched_ctl_start |=> ctl_prop_idle)
  else $error("%m: engine left idle without a block start");

endmodule

// -----------------------------------------------------------------------------
// Binding
// -----------------------------------------------------------------------------
bind mnm_trkeng_ctl mnm_trkeng_ctl_chk #(
    .CHANNELS(CHANNELS)
) u_ctl_chk (
    .core_clk          (core_clk),
    .core_rst_n        (core_rst_n),
    .trk_pwr_eng_busy  (trk_pwr_eng_busy),
    .sched_ctl_start   (sched_ctl_start),
    .sched_ctl_take    (sched_ctl_take),
    .read_granted      (read_granted),
    .fetch_word_q      (fetch_word_q),
    .fetch_state_q     (fetch_state_q),
    .jump_state_q      (jump_state_q),
    .remaining_q       (remaining_q),
    .start_q           (start_q),
    .issuing_q         (issuing_q),
    .issue_first       (issue_first),
    .s0_valid_q        (s0_valid_q),
    .s0_last_q         (s0_last_q),
    .s1_valid_q        (s1_valid_q),
    .s1_first_q        (s1_first_q),
    .s1_epoch_q        (s1_epoch_q),
    .epoch_q           (epoch_q),
    .writeback_active_q(writeback_active_q),
    .return_q          (return_q),
    .return_word_q     (return_word_q),
    .jump_busy         (codegen_trkeng_out.jump_busy),
    .ctl_prop_idle     (ctl_prop_idle),
    .ctl_arb_rd_req    (ctl_arb_rd_req),
    .ctl_arb_wr_req    (ctl_arb_wr_req)
);

`endif
