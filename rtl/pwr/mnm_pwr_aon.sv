// =============================================================================
// mnm_pwr_aon.sv : always-on tick counter and core clock request
// =============================================================================

module mnm_pwr_aon #(
    parameter int unsigned TICK_W = 32
) (
    input  logic              aon_clk,
    input  logic              aon_rst_n,
    output logic [TICK_W-1:0] tick_gray,
    output logic              aon_up,
    output logic              core_clk_req,
    input  logic              core_clk_ack
);

  logic [TICK_W-1:0] tick_bin_q;
  logic [TICK_W-1:0] tick_bin_next;
  logic [TICK_W-1:0] tick_gray_q;
  logic              core_clk_req_q;
  logic              aon_up_q;

  // ---------------------------------------------------------------------------
  // Tick counter
  // ---------------------------------------------------------------------------
  assign tick_bin_next = tick_bin_q + 1'b1;

  always_ff @(posedge aon_clk or negedge aon_rst_n) begin
    if (!aon_rst_n) begin
      tick_bin_q  <= '0;
      tick_gray_q <= '0;
      aon_up_q    <= 1'b0;
    end else begin
      tick_bin_q  <= tick_bin_next;
      tick_gray_q <= tick_bin_next ^ (tick_bin_next >> 1);
      aon_up_q    <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Core clock request
  // ---------------------------------------------------------------------------
  // The request stays high while sleep is not built. It is driven from a flop
  // reset to 1 because the SoC clock controller needs a glitch-free level.
  always_ff @(posedge aon_clk or negedge aon_rst_n) begin
    if (!aon_rst_n) begin
      core_clk_req_q <= 1'b1;
    end else begin
      core_clk_req_q <= 1'b1;
    end
  end

  // The acknowledge is only observed in this version
  /* verilator lint_off UNUSEDSIGNAL */
  logic core_clk_ack_sync;
  /* verilator lint_on UNUSEDSIGNAL */

  mnm_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk   (aon_clk),
      .rst_n (aon_rst_n),
      .sync_d(core_clk_ack),
      .sync_q(core_clk_ack_sync)
  );

  assign tick_gray    = tick_gray_q;
  assign aon_up       = aon_up_q;
  assign core_clk_req = core_clk_req_q;

endmodule
