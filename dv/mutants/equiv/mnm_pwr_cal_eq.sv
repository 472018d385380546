// =============================================================================
// mnm_pwr_cal_eq.sv : original and mutated calibration on shared inputs
// =============================================================================

module mnm_pwr_cal_eq (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] aon_tick_gray,
    input logic        aon_up,
    input logic        cal_enable,
    input logic        cal_restart,
    input logic [ 3:0] cal_k,
    input logic [ 2:0] cal_avg_log2
);

  localparam int unsigned OUT_W = 32 + 1 + 1 + 32 + 5;

  logic [OUT_W-1:0] original_out;
  logic [OUT_W-1:0] mutant_out;

  mnm_pwr_cal u_original (
      .clk          (clk),
      .rst_n        (rst_n),
      .aon_tick_gray(aon_tick_gray),
      .aon_up       (aon_up),
      .cal_enable   (cal_enable),
      .cal_restart  (cal_restart),
      .cal_k        (cal_k),
      .cal_avg_log2 (cal_avg_log2),
      .tick_count   (original_out[31:0]),
      .tick_step    (original_out[32]),
      .cal_valid    (original_out[33]),
      .cal_value    (original_out[65:34]),
      .cal_shift    (original_out[70:66])
  );

  mnm_pwr_cal_mutant u_mutant (
      .clk          (clk),
      .rst_n        (rst_n),
      .aon_tick_gray(aon_tick_gray),
      .aon_up       (aon_up),
      .cal_enable   (cal_enable),
      .cal_restart  (cal_restart),
      .cal_k        (cal_k),
      .cal_avg_log2 (cal_avg_log2),
      .tick_count   (mutant_out[31:0]),
      .tick_step    (mutant_out[32]),
      .cal_valid    (mutant_out[33]),
      .cal_value    (mutant_out[65:34]),
      .cal_shift    (mutant_out[70:66])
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
