// =============================================================================
// mnm_rst_sync.sv : reset synchronizer, asynchronous assert, synchronous release
// =============================================================================

module mnm_rst_sync (
    input  logic clk,
    input  logic rst_n_in,
    input  logic scan_en,
    output logic rst_n_out
);

  logic meta_q;
  logic release_q;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      meta_q    <= 1'b0;
      release_q <= 1'b0;
    end else begin
      meta_q    <= 1'b1;
      release_q <= meta_q;
    end
  end

  // Scan shifts need the reset pin under tester control
  assign rst_n_out = scan_en ? rst_n_in : release_q;

endmodule
