// =============================================================================
// mnm_clk_gate.sv : latch-based clock gate
// =============================================================================

module mnm_clk_gate (
    input  logic clk,
    input  logic clk_en,
    input  logic test_en,
    output logic clk_gated
);

`ifdef SYNTHESIS
  sg13g2_slgcp_1 u_cell (
      .CLK (clk),
      .GATE(clk_en),
      .SCE (test_en),
      .GCLK(clk_gated)
  );
`else
  // Transparent while clk is low, so the enable cannot glitch the high phase
  logic enable_latch;

  always_latch begin
    if (!clk) begin
      enable_latch = clk_en || test_en;
    end
  end

  assign clk_gated = clk && enable_latch;
`endif

endmodule
