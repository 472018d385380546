// =============================================================================
// mnm_codegen_chk.sv : code generator state and jump checks
// =============================================================================

`ifndef SYNTHESIS

module mnm_codegen_chk
  import mnm_pkg::*;
  import mnm_trk_pkg::*;
(
    input logic               eng_clk,
    input logic               rst_n,
    input logic               load,
    input logic               step,
    input logic  [CHIP_W-1:0] load_chip,
    input lfsr_t              load_g1,
    input logic               jump_start,
    input logic  [CHIP_W-1:0] jump_chip,
    input logic  [CHIP_W-1:0] chip_q,
    input lfsr_t              g1_q,
    input logic  [CHIP_W-1:0] chip_next,
    input logic               epoch_next,
    input logic               jump_busy
);

  // G1 depends on the chip index alone, so one table checks every state
  lfsr_t g1_ahead[CHIPS_PER_CODE];

  initial begin
    lfsr_t state;
    state = G1_INIT;
    for (int chip = 0; chip < CHIPS_PER_CODE; chip++) begin
      g1_ahead[(chip+CHIPS_PER_CODE-2)%CHIPS_PER_CODE] = state;
      state = lfsr_step(state, G1_TAPS);
    end
  end

  a_one_command :
  assert property (@(posedge eng_clk) disable iff (!rst_n) !(load && step));

  a_load_state :
  assert property (@(posedge eng_clk) disable iff (!rst_n)
      load |-> load_chip <= LAST_CHIP && load_g1 == g1_ahead[load_chip])
  else $error("%m: chip index %0d loaded with G1 0x%0h", load_chip, load_g1);

  a_step_state :
  assert property (@(posedge eng_clk) disable iff (!rst_n)
      step |-> chip_q <= LAST_CHIP && g1_q == g1_ahead[chip_q])
  else $error("%m: G1 0x%0h does not belong to chip %0d", g1_q, chip_q);

  a_epoch_at_wrap :
  assert property (@(posedge eng_clk) disable iff (!rst_n) step && epoch_next |-> chip_next == '0);

  a_jump_idle :
  assert property (@(posedge eng_clk) disable iff (!rst_n) jump_start |-> !jump_busy)
  else $error("%m: jump started while one is running");

  a_jump_input :
  assert property (@(posedge eng_clk) disable iff (!rst_n) jump_start |-> jump_chip <= LAST_CHIP)
  else $error("%m: jump to chip %0d", jump_chip);

endmodule

// -----------------------------------------------------------------------------
// Binding
// -----------------------------------------------------------------------------
bind mnm_codegen mnm_codegen_chk u_codegen_chk (
    .eng_clk   (eng_clk),
    .rst_n     (rst_n),
    .load      (trkeng_codegen_ctrl.load),
    .step      (trkeng_codegen_ctrl.step),
    .load_chip (trkeng_codegen_ctrl.load_chip),
    .load_g1   (trkeng_codegen_ctrl.load_g1),
    .jump_start(trkeng_codegen_ctrl.jump_start),
    .jump_chip (trkeng_codegen_ctrl.jump_chip),
    .chip_q    (chip_q),
    .g1_q      (g1_q),
    .chip_next (chip_next),
    .epoch_next(epoch_next),
    .jump_busy (codegen_trkeng_out.jump_busy)
);

`endif
