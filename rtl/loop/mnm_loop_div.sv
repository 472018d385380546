// =============================================================================
// mnm_loop_div.sv : restoring divider for the DLL quotient
// =============================================================================

module mnm_loop_div
  import mnm_loop_pkg::*;
(
    input  logic                        clk,
    input  logic                        setup,
    input  magnitude_t                  early,
    input  magnitude_t                  late,
    input  logic                        step,
    input  logic                        finish,
    output logic       [QUOTIENT_W-1:0] dll
);

  logic       [ DIV_SUM_W-1:0] sum_q;
  logic       [ DIV_REM_W-1:0] remainder_q;
  logic       [  QUOTIENT_W:0] quotient_q;
  logic                        negative_q;
  logic       [QUOTIENT_W-1:0] dll_q;
  logic                        early_ge_late;
  magnitude_t                  early_minus_late;
  magnitude_t                  late_minus_early;
  logic       [ DIV_REM_W-1:0] difference;
  logic                        fits;
  logic       [ DIV_REM_W-1:0] remainder_next;

  // ---------------------------------------------------------------------------
  // Setup
  // ---------------------------------------------------------------------------
  // The quotient starts as a single 1 that reaches the top bit after exactly
  // 16 steps and then blocks further steps, so the microcode may over-issue
  assign early_ge_late    = early >= late;
  assign early_minus_late = early - late;
  assign late_minus_early = late - early;

  always_ff @(posedge clk) begin
    if (setup) begin
      sum_q       <= DIV_SUM_W'(early) + DIV_SUM_W'(late);
      remainder_q <= DIV_REM_W'(early_ge_late ? early_minus_late : late_minus_early);
      negative_q  <= !early_ge_late;
      quotient_q  <= (QUOTIENT_W + 1)'(1);
    end else if (step && !quotient_q[QUOTIENT_W]) begin
      remainder_q <= remainder_next << 1;
      quotient_q  <= {quotient_q[QUOTIENT_W-1:0], fits};
    end
  end

  // ---------------------------------------------------------------------------
  // Step
  // ---------------------------------------------------------------------------
  assign difference     = remainder_q - DIV_REM_W'(sum_q);
  assign fits           = remainder_q >= DIV_REM_W'(sum_q);
  assign remainder_next = fits ? difference : remainder_q;

  // ---------------------------------------------------------------------------
  // Sign
  // ---------------------------------------------------------------------------
  // With one envelope at 0 the quotient is 2^15, which fits only as a
  // negative value, so the positive case saturates to 0x7FFF
  always_ff @(posedge clk) begin
    if (finish) begin
      if (sum_q == '0) begin
        dll_q <= '0;
      end else if (negative_q) begin
        dll_q <= -quotient_q[QUOTIENT_W-1:0];
      end else if (quotient_q[QUOTIENT_W-1]) begin
        dll_q <= {1'b0, {(QUOTIENT_W - 1) {1'b1}}};
      end else begin
        dll_q <= quotient_q[QUOTIENT_W-1:0];
      end
    end
  end

  assign dll = dll_q;

endmodule
