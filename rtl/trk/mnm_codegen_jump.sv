// =============================================================================
// mnm_codegen_jump.sv : Gold generator jump to any chip index
// =============================================================================

module mnm_codegen_jump
  import mnm_pkg::*;
  import mnm_trk_pkg::*;
(
    input  logic                  eng_clk,
    input  logic                  rst_n,
    input  logic                  jump_start,
    input  logic  [   CHIP_W-1:0] jump_chip,
    input  lfsr_t                 jump_g2_init,
    output logic                  jump_busy,
    output lfsr_t                 jump_g1,
    output lfsr_t                 jump_g2,
    output logic  [HISTORY_W-1:0] jump_history
);

  localparam int unsigned STEP_W = $clog2(JUMP_STEPS + 1);
  localparam logic [STEP_W-1:0] FINISH_STEP = STEP_W'(JUMP_STEPS);

  logic                  busy_q;
  logic  [   STEP_W-1:0] step_q;
  logic  [   CHIP_W-1:0] target_q;
  lfsr_t                 g1_q;
  lfsr_t                 g2_q;
  logic  [HISTORY_W-1:0] history_q;
  logic  [   CHIP_W-1:0] target_chip;
  lfsr_t                 g1_walk     [HISTORY_W+1];
  lfsr_t                 g2_walk     [HISTORY_W+1];

  // ---------------------------------------------------------------------------
  // Target
  // ---------------------------------------------------------------------------
  // The jump lands on chip C - 2, and four single steps then fill the history
  // with chips C - 2 to C + 1 and leave the registers on chip C + 2.
  always_comb begin
    if (jump_chip >= CHIP_W'(2)) begin
      target_chip = jump_chip - CHIP_W'(2);
    end else begin
      target_chip = jump_chip + CHIP_W'(CHIPS_PER_CODE - 2);
    end
  end

  // ---------------------------------------------------------------------------
  // History walk
  // ---------------------------------------------------------------------------
  always_comb begin
    g1_walk[0] = g1_q;
    g2_walk[0] = g2_q;
    for (int unsigned index = 0; index < HISTORY_W; index++) begin
      g1_walk[index+1] = lfsr_step(g1_walk[index], G1_TAPS);
      g2_walk[index+1] = lfsr_step(g2_walk[index], G2_TAPS);
    end
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always_ff @(posedge eng_clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (jump_start) begin
      busy_q <= 1'b1;
      step_q <= '0;
    end else if (busy_q) begin
      step_q <= step_q + STEP_W'(1);
      if (step_q == FINISH_STEP) begin
        busy_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge eng_clk) begin
    if (jump_start) begin
      target_q <= target_chip;
      g1_q     <= G1_INIT;
      g2_q     <= jump_g2_init;
    end else if (busy_q) begin
      if (step_q == FINISH_STEP) begin
        g1_q <= g1_walk[HISTORY_W];
        g2_q <= g2_walk[HISTORY_W];
        for (int unsigned index = 0; index < HISTORY_W; index++) begin
          history_q[index] <= g1_walk[index][0] ^ g2_walk[index][0];
        end
      end else if (target_q[step_q]) begin
        g1_q <= matrix_apply(G1_JUMP[step_q], g1_q);
        g2_q <= matrix_apply(G2_JUMP[step_q], g2_q);
      end
    end
  end

  assign jump_busy    = busy_q;
  assign jump_g1      = g1_q;
  assign jump_g2      = g2_q;
  assign jump_history = history_q;

endmodule
