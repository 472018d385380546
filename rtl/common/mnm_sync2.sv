// =============================================================================
// mnm_sync2.sv : two-flop level synchronizer
// =============================================================================

module mnm_sync2 #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] sync_d,
    output logic [WIDTH-1:0] sync_q
);

  // Each bit is synchronized on its own. Buses must be Gray coded or held
  // stable by a handshake while they cross.
  logic [WIDTH-1:0] meta_q;
  logic [WIDTH-1:0] stable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q   <= RESET_VALUE;
      stable_q <= RESET_VALUE;
    end else begin
      meta_q   <= sync_d;
      stable_q <= meta_q;
    end
  end

  assign sync_q = stable_q;

endmodule
