// =============================================================================
// mnm_acqcorr_lane.sv : one code-phase lane and its delay stage
// =============================================================================

module mnm_acqcorr_lane
  import mnm_acqcorr_pkg::*;
(
    input  logic                  acq_clk,
    input  logic                  acq_rst_n,
    input  logic                  shift_en,
    input  logic      [LINES-1:0] line_kill,
    input  logic      [LINES-1:0] line_chip,
    input  entry_t                entry_in,
    output entry_t                entry_out,
    output logic                  lane_done,
    output lane_sum_t             lane_sum
);

  logic        valid_q;
  entry_data_t data_q;
  logic        done_q;
  lane_acc_t   acc_i_q;
  lane_acc_t   acc_q_q;

  logic        consume;
  logic        negate;
  logic        clear;
  lane_acc_t   base_i;
  lane_acc_t   base_q;
  lane_acc_t   term_i;
  lane_acc_t   term_q;
  lane_acc_t   flip;
  lane_acc_t   addend_i;
  lane_acc_t   addend_q;

  // ---------------------------------------------------------------------------
  // Delay stage
  // ---------------------------------------------------------------------------
  // The kill lines come from the core clock domain. They are decoded inside
  // the clocked processes only, so that no lane logic follows them while the
  // array clock is stopped.
  always_ff @(posedge acq_clk or negedge acq_rst_n) begin
    if (!acq_rst_n) begin
      valid_q <= 1'b0;
    end else if (shift_en || line_kill != '0) begin
      valid_q <= shift_en ? entry_in.valid && !line_kill[entry_in.data.line]
          : valid_q && !line_kill[data_q.line];
    end
  end

  always_ff @(posedge acq_clk) begin
    if (shift_en) begin
      data_q <= entry_in.data;
    end
  end

  assign entry_out = '{valid: valid_q, data: data_q};

  // ---------------------------------------------------------------------------
  // Accumulate
  // ---------------------------------------------------------------------------
  // Ripple carry on purpose. The add has several nanoseconds of slack, and
  // the flow maps a plain add to a parallel-prefix tree that costs far more
  // cells in each of the 256 lanes.
  function automatic lane_acc_t ripple_add(lane_acc_t left, lane_acc_t right, logic carry_in);
    logic      carry;
    lane_acc_t sum;
    carry = carry_in;
    for (int bit_index = 0; bit_index < $bits(lane_acc_t); bit_index++) begin
      sum[bit_index] = left[bit_index] ^ right[bit_index] ^ carry;
      carry = (left[bit_index] & right[bit_index]) | (carry & (left[bit_index] ^ right[bit_index]));
    end
    return sum;
  endfunction

  // A killed entry may still be added, because its lane clears at the next
  // segment start. Only the segment end must see the kill.
  assign consume  = shift_en && valid_q;
  assign negate   = consume && line_chip[data_q.line];
  assign clear    = consume && data_q.seg_start;

  // The accumulators hold by adding zero, which folds the enable into the
  // adder inputs. A chip of one subtracts as the inverted term plus one.
  assign term_i   = lane_acc_t'($signed(data_q.wiped_i));
  assign term_q   = lane_acc_t'($signed(data_q.wiped_q));
  assign flip     = negate ? '1 : '0;
  assign base_i   = clear ? '0 : acc_i_q;
  assign base_q   = clear ? '0 : acc_q_q;
  assign addend_i = consume ? term_i ^ flip : '0;
  assign addend_q = consume ? term_q ^ flip : '0;

  always_ff @(posedge acq_clk) begin
    acc_i_q <= ripple_add(base_i, addend_i, negate);
    acc_q_q <= ripple_add(base_q, addend_q, negate);
  end

  // ---------------------------------------------------------------------------
  // Segment end
  // ---------------------------------------------------------------------------
  always_ff @(posedge acq_clk or negedge acq_rst_n) begin
    if (!acq_rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= shift_en && valid_q && !line_kill[data_q.line] && data_q.seg_end;
    end
  end

  // Gated so that the drain can OR all lanes together
  assign lane_done = done_q;
  assign lane_sum  = done_q ? '{sum_i: acc_i_q, sum_q: acc_q_q} : '0;

endmodule
