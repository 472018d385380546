// =============================================================================
// mnm_fe_decim.sv : boxcar decimator with 2-bit requantization
// =============================================================================

module mnm_fe_decim
  import mnm_pkg::*;
#(
    parameter int unsigned FACTOR_LOG2 = 2,
    parameter int unsigned INDEX_W     = RXTIME_W - FACTOR_LOG2,
    parameter int unsigned THRESHOLD_W = 4
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             slot_valid,
    input  rxtime_t                          slot_time,
    input  logic                             restart,
    input  logic signed    [            2:0] i_value,
    input  logic signed    [            2:0] q_value,
    input  logic           [THRESHOLD_W-1:0] threshold,
    output sample_strobe_t                   out_sample,
    output logic           [    INDEX_W-1:0] out_index
);

  localparam int unsigned SUM_W = 3 + FACTOR_LOG2;

  logic        [FACTOR_LOG2-1:0] phase;
  logic        [    INDEX_W-1:0] index;
  logic                          first_slot;
  logic                          last_slot;
  logic signed [      SUM_W-1:0] i_sum_q;
  logic signed [      SUM_W-1:0] q_sum_q;
  logic signed [      SUM_W-1:0] i_sum_next;
  logic signed [      SUM_W-1:0] q_sum_next;
  logic                          out_valid_q;
  sample_t                       out_value_q;
  logic        [    INDEX_W-1:0] out_index_q;

  assign phase      = slot_time[FACTOR_LOG2-1:0];
  assign index      = slot_time[FACTOR_LOG2+:INDEX_W];
  // A jump of receiver time starts a new sum, so the sample that holds the
  // jump is made of the slots after it alone
  assign first_slot = phase == '0 || restart;
  assign last_slot  = phase == '1;

  // ---------------------------------------------------------------------------
  // Boxcar sums
  // ---------------------------------------------------------------------------
  assign i_sum_next = (first_slot ? '0 : i_sum_q) + SUM_W'(i_value);
  assign q_sum_next = (first_slot ? '0 : q_sum_q) + SUM_W'(q_value);

  always_ff @(posedge clk) begin
    if (slot_valid) begin
      i_sum_q <= i_sum_next;
      q_sum_q <= q_sum_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Requantization
  // ---------------------------------------------------------------------------
  // A zero sum takes its sign from the sample index. Gaps and cancelling
  // sums then alternate and add no DC.
  function automatic logic sum_sign(input logic signed [SUM_W-1:0] sum, input logic index_lsb);
    if (sum == '0) begin
      return index_lsb;
    end
    return sum < 0;
  endfunction

  function automatic logic sum_mag(input logic signed [SUM_W-1:0] sum,
                                   input logic [THRESHOLD_W-1:0] limit);
    logic [SUM_W-1:0] magnitude;
    magnitude = sum < 0 ? SUM_W'(-sum) : SUM_W'(sum);
    return {1'b0, magnitude} >= (SUM_W + 1)'(limit);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= slot_valid && last_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_valid && last_slot) begin
      out_value_q.i_sign <= sum_sign(i_sum_next, index[0]);
      out_value_q.i_mag  <= sum_mag(i_sum_next, threshold);
      out_value_q.q_sign <= sum_sign(q_sum_next, index[0]);
      out_value_q.q_mag  <= sum_mag(q_sum_next, threshold);
      out_index_q        <= index;
    end
  end

  assign out_sample = '{valid: out_valid_q, sample : out_value_q};
  assign out_index  = out_index_q;

endmodule
