// =============================================================================
// mnm_loop_filter_chk.sv : FLL hold and frequency step checks
// =============================================================================

module mnm_loop_filter_chk
  import mnm_pkg::*;
  import mnm_loop_pkg::*;
(
    input logic                      loop_clk,
    input logic                      core_rst_n,
    input logic                      issue,
    input filter_cond_e              cond,
    input logic         [ IMM_W-1:0] imm,
    input logic                      state_write,
    input logic         [      31:0] state_wdata,
    input logic                      host_loop,
    input logic                      fll_enable,
    input logic                      first,
    input logic                      phase_lock_q,
    input logic         [HOLD_W-1:0] hold_q
);

  logic hold_write;
  logic rate_write;
  logic assist;
  logic assist_read;
  logic [HOLD_W-1:0] hold_after;

  assign hold_write = state_write && imm == WORD_HOLD;
  assign rate_write = state_write && imm == WORD_FLL_RATE;
  assign assist = !host_loop && fll_enable && hold_q == HOLD_W'(FLL_HOLD_DUMPS);
  assign assist_read = issue && cond == COND_ASSIST;
  assign hold_after = hold_q == HOLD_W'(FLL_HOLD_DUMPS) ? hold_q : hold_q + HOLD_W'(1);

  // ---------------------------------------------------------------------------
  // Hold count
  // ---------------------------------------------------------------------------
  a_hold_range :
  assert property (@(posedge loop_clk) disable iff (!core_rst_n)
      assist_read |-> hold_q <= HOLD_W'(FLL_HOLD_DUMPS))
  else $error("%m: FLL hold count %0d above the hold", hold_q);

  a_hold_lock :
  assert property (@(posedge loop_clk) disable iff (!core_rst_n)
      hold_write && phase_lock_q |-> state_wdata == '0)
  else $error("%m: hold count %0d stored with phase lock", state_wdata);

  a_hold_step :
  assert property (@(posedge loop_clk) disable iff (!core_rst_n)
      hold_write && !phase_lock_q |-> state_wdata == 32'(hold_after))
  else $error("%m: hold count %0d stored after %0d", state_wdata, hold_q);

  a_hold_first :
  assert property (@(posedge loop_clk) disable iff (!core_rst_n)
      assist_read && first |-> hold_q == HOLD_W'(FLL_HOLD_DUMPS))
  else $error("%m: first dump of a generation without a full hold");

  // ---------------------------------------------------------------------------
  // FLL frequency step
  // ---------------------------------------------------------------------------
  a_rate_idle :
  assert property (@(posedge loop_clk) disable iff (!core_rst_n)
      rate_write && !assist |-> state_wdata == '0)
  else $error("%m: FLL frequency step %0h kept while the FLL is idle", state_wdata);

endmodule

bind mnm_loop_filter mnm_loop_filter_chk u_loop_filter_chk (
    .loop_clk    (loop_clk),
    .core_rst_n  (core_rst_n),
    .issue       (issue),
    .cond        (uop.cond),
    .imm         (uop.imm),
    .state_write (state_write),
    .state_wdata (state_wdata),
    .host_loop   (dp_operands.host_loop),
    .fll_enable  (dp_operands.cfg.fll_enable),
    .first       (first),
    .phase_lock_q(phase_lock_q),
    .hold_q      (hold_q)
);
