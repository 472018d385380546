// =============================================================================
// tb_wrappers_clk_gate.sv : clock gate edges and glitch freedom
// =============================================================================

module tb_wrappers_clk_gate (
    input logic enable
);

  logic        clk = 1'b0;
  logic        clk_en = 1'b0;
  logic        test_en = 1'b0;
  logic        clk_gated;
  int unsigned cycles;
  int unsigned expected_edges = 0;
  int unsigned gated_edges = 0;
  int unsigned high_phase_toggles = 0;
  realtime     clk_rise_time = 0;
  realtime     clk_fall_time = 0;

  // The generator notes its own edge times, before any process reacts to them
  initial begin
    wait (enable);
    forever begin
      #5 clk = ~clk;
      if (clk) begin
        clk_rise_time = $realtime;
      end else begin
        clk_fall_time = $realtime;
      end
    end
  end

  mnm_tb_watchdog u_watchdog (
      .clk   (clk),
      .enable(enable)
  );

  mnm_clk_gate u_dut (
      .clk      (clk),
      .clk_en   (clk_en),
      .test_en  (test_en),
      .clk_gated(clk_gated)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // A gated edge is due when the enable was high at the end of the low phase
  always @(posedge clk) begin
    if (enable && (clk_en || test_en)) begin
      expected_edges++;
    end
  end

  // The gated clock moves only with the clock
  always @(posedge clk_gated) begin
    gated_edges++;
    mnm_tb_pkg::check(clk && $realtime == clk_rise_time, "gated clock rose away from a clock edge");
  end

  always @(negedge clk_gated) begin
    mnm_tb_pkg::check(!clk && $realtime == clk_fall_time,
                      "gated clock fell away from a clock edge");
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    wait (enable);
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 5000;
    end
    repeat (cycles) begin
      // Enable changes at any point but the rising edge, in the high phase as
      // well
      #(($urandom_range(
          1
      ) != 0 ? $urandom_range(
          4000
      ) : 5500 + $urandom_range(
          4000
      )) * 1ps + 500ps);
      if (clk) begin
        high_phase_toggles++;
      end
      clk_en  = 1'($urandom_range(1));
      test_en = $urandom_range(9) == 0;
      @(negedge clk);
    end
    @(negedge clk);
    mnm_tb_pkg::check(gated_edges == expected_edges, $sformatf(
                      "%0d gated edges, expected %0d", gated_edges, expected_edges));
    mnm_tb_pkg::check(high_phase_toggles > cycles / 4, "enable never changed in the high phase");
    mnm_tb_pkg::check(gated_edges > cycles / 4 && gated_edges < cycles,
                      "enable pattern too one-sided");
    $display("clock gate: %0d gated edges of %0d", gated_edges, cycles);
    mnm_tb_pkg::finish();
  end

endmodule
