// =============================================================================
// mnm_tb_watchdog.sv : cycle budget from +max_cycles=<n>
// =============================================================================

module mnm_tb_watchdog (
    input logic clk,
    input logic enable
);

  longint unsigned max_cycles;
  longint unsigned cycles;

  initial begin
    cycles = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 0;
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      if (max_cycles == 0) begin
        mnm_tb_pkg::fail("no cycle budget, run with +max_cycles=<n>");
      end
      cycles++;
      if (cycles > max_cycles) begin
        mnm_tb_pkg::fail($sformatf("cycle budget of %0d exhausted", max_cycles));
      end
    end
  end

endmodule
