// =============================================================================
// mnm_codegen.sv : C/A code NCO, Gold generator and replicas
// =============================================================================

module mnm_codegen
  import mnm_pkg::*;
  import mnm_trk_pkg::*;
(
    input  logic          eng_clk,
    input  logic          rst_n,
    input  codegen_ctrl_t trkeng_codegen_ctrl,
    output codegen_out_t  codegen_trkeng_out
);

  localparam int unsigned OFFSET_W = 11;
  localparam int unsigned CHIPS_HELD = HISTORY_W + 1;

  codegen_ctrl_t                  ctrl;
  logic          [    CHIP_W-1:0] chip_q;
  logic          [     NCO_W-1:0] frac_q;
  logic          [     NCO_W-1:0] rate_q;
  lfsr_t                          g1_q;
  lfsr_t                          g2_q;
  logic          [ HISTORY_W-1:0] history_q;
  logic                           epoch_q;
  logic          [   EARLY_W-1:0] early_q;
  logic          [ SPACING_W-1:0] very_early_q;
  logic          [    CHIP_W-1:0] latch_chip_q;
  logic          [     NCO_W-1:0] latch_frac_q;

  logic                           carry;
  logic          [     NCO_W-1:0] frac_next;
  logic          [    CHIP_W-1:0] chip_next;
  logic                           epoch_next;
  lfsr_t                          g1_next;
  lfsr_t                          g2_next;
  logic          [ HISTORY_W-1:0] history_next;
  logic          [CHIPS_HELD-1:0] chips;
  replica_t                       replica;

  assign ctrl = trkeng_codegen_ctrl;

  // ---------------------------------------------------------------------------
  // Code NCO and generator step
  // ---------------------------------------------------------------------------
  assign {carry, frac_next} = {1'b0, frac_q} + {1'b0, rate_q};
  assign epoch_next = carry && chip_q == LAST_CHIP;

  always_comb begin
    chip_next    = chip_q;
    g1_next      = g1_q;
    g2_next      = g2_q;
    history_next = history_q;
    if (carry) begin
      chip_next    = epoch_next ? '0 : chip_q + CHIP_W'(1);
      g1_next      = lfsr_step(g1_q, G1_TAPS);
      g2_next      = lfsr_step(g2_q, G2_TAPS);
      history_next = {chips[CHIPS_HELD-1], history_q[HISTORY_W-1:1]};
    end
  end

  // ---------------------------------------------------------------------------
  // Replicas
  // ---------------------------------------------------------------------------
  // Chips C - 2 to C + 2, the last one straight from the generator
  assign chips = {g1_q[0] ^ g2_q[0], history_q};

  function automatic logic replica_chip(input logic [7:0] frac_top,
                                        input logic signed [OFFSET_W-1:0] offset,
                                        input logic [CHIPS_HELD-1:0] held);
    logic [2:0] index;
    index = 3'(($signed({3'b000, frac_top}) + offset) >>> 8) + 3'd2;
    return held[index];
  endfunction

  always_comb begin
    replica.very_early = replica_chip(frac_q[31:24], $signed({2'b00, very_early_q}), chips);
    replica.early      = replica_chip(frac_q[31:24], $signed({3'b000, early_q}), chips);
    replica.prompt     = replica_chip(frac_q[31:24], '0, chips);
    replica.late       = replica_chip(frac_q[31:24], -$signed({3'b000, early_q}), chips);
    replica.very_late  = replica_chip(frac_q[31:24], -$signed({2'b00, very_early_q}), chips);
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  always_ff @(posedge eng_clk) begin
    if (ctrl.load) begin
      chip_q       <= ctrl.load_chip;
      frac_q       <= ctrl.load_frac;
      rate_q       <= ctrl.load_rate;
      g1_q         <= ctrl.load_g1;
      g2_q         <= ctrl.load_g2;
      history_q    <= ctrl.load_history;
      epoch_q      <= ctrl.load_epoch;
      early_q      <= ctrl.load_early;
      very_early_q <= ctrl.load_very_early;
    end else if (ctrl.step) begin
      chip_q    <= chip_next;
      frac_q    <= frac_next;
      g1_q      <= g1_next;
      g2_q      <= g2_next;
      history_q <= history_next;
      epoch_q   <= epoch_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Latch capture
  // ---------------------------------------------------------------------------
  always_ff @(posedge eng_clk) begin
    if (ctrl.latch) begin
      latch_chip_q <= chip_q;
      latch_frac_q <= frac_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Jump
  // ---------------------------------------------------------------------------
  mnm_codegen_jump u_jump (
      .eng_clk     (eng_clk),
      .rst_n       (rst_n),
      .jump_start  (ctrl.jump_start),
      .jump_chip   (ctrl.jump_chip),
      .jump_g2_init(ctrl.jump_g2_init),
      .jump_busy   (codegen_trkeng_out.jump_busy),
      .jump_g1     (codegen_trkeng_out.jump_g1),
      .jump_g2     (codegen_trkeng_out.jump_g2),
      .jump_history(codegen_trkeng_out.jump_history)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign codegen_trkeng_out.replica      = replica;
  assign codegen_trkeng_out.epoch        = epoch_q;
  assign codegen_trkeng_out.rate         = rate_q;
  assign codegen_trkeng_out.next_chip    = chip_next;
  assign codegen_trkeng_out.next_frac    = frac_next;
  assign codegen_trkeng_out.next_g1      = g1_next;
  assign codegen_trkeng_out.next_g2      = g2_next;
  assign codegen_trkeng_out.next_history = history_next;
  assign codegen_trkeng_out.next_epoch   = epoch_next;
  assign codegen_trkeng_out.latch_chip   = latch_chip_q;
  assign codegen_trkeng_out.latch_frac   = latch_frac_q;

endmodule
