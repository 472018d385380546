// =============================================================================
// mnm_fe_agc_eq.sv : original and mutated AGC counters on shared inputs
// =============================================================================

module mnm_fe_agc_eq (
    input logic               clk,
    input logic               rst_n,
    input logic        [23:0] window,
    input logic               restart,
    input logic               slot_strobe,
    input logic               slot_valid,
    input logic signed [ 2:0] i_value,
    input logic signed [ 2:0] q_value
);

  localparam int unsigned OUT_W = 4 * 24 + 1;

  logic [OUT_W-1:0] original_out;
  logic [OUT_W-1:0] mutant_out;

  mnm_fe_agc u_original (
      .clk        (clk),
      .rst_n      (rst_n),
      .window     (window),
      .restart    (restart),
      .slot_strobe(slot_strobe),
      .slot_valid (slot_valid),
      .i_value    (i_value),
      .q_value    (q_value),
      .i_mag_count(original_out[23:0]),
      .i_pos_count(original_out[47:24]),
      .q_mag_count(original_out[71:48]),
      .q_pos_count(original_out[95:72]),
      .done       (original_out[96])
  );

  mnm_fe_agc_mutant u_mutant (
      .clk        (clk),
      .rst_n      (rst_n),
      .window     (window),
      .restart    (restart),
      .slot_strobe(slot_strobe),
      .slot_valid (slot_valid),
      .i_value    (i_value),
      .q_value    (q_value),
      .i_mag_count(mutant_out[23:0]),
      .i_pos_count(mutant_out[47:24]),
      .q_mag_count(mutant_out[71:48]),
      .q_pos_count(mutant_out[95:72]),
      .done       (mutant_out[96])
  );

  // ===========================================================================
  // Start in reset, then free
  // ===========================================================================
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
    assert (original_out == mutant_out);
  end

endmodule
