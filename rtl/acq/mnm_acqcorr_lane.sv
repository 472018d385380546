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

  logic        live;
  logic        consume;
  logic        finish;
  logic        chip;
  lane_acc_t   base_i;
  lane_acc_t   base_q;
  lane_acc_t   term_i;
  lane_acc_t   term_q;

  // ---------------------------------------------------------------------------
  // Delay stage
  // ---------------------------------------------------------------------------
  assign live = valid_q && !line_kill[data_q.line];

  always_ff @(posedge acq_clk or negedge acq_rst_n) begin
    if (!acq_rst_n) begin
      valid_q <= 1'b0;
    end else if (shift_en || line_kill != '0) begin
      valid_q <= shift_en ? entry_in.valid && !line_kill[entry_in.data.line] : live;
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
  // A killed entry may still be added, because its lane clears at the next
  // segment start. Only the segment end must see the kill.
  assign consume = shift_en && valid_q;
  assign finish  = shift_en && live && data_q.seg_end;
  assign chip    = line_chip[data_q.line];
  assign base_i  = data_q.seg_start ? '0 : acc_i_q;
  assign base_q  = data_q.seg_start ? '0 : acc_q_q;
  assign term_i  = lane_acc_t'($signed(data_q.wiped_i));
  assign term_q  = lane_acc_t'($signed(data_q.wiped_q));

  always_ff @(posedge acq_clk) begin
    if (consume) begin
      acc_i_q <= chip ? base_i - term_i : base_i + term_i;
      acc_q_q <= chip ? base_q - term_q : base_q + term_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Segment end
  // ---------------------------------------------------------------------------
  always_ff @(posedge acq_clk or negedge acq_rst_n) begin
    if (!acq_rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= finish;
    end
  end

  // Gated so that the drain can OR all lanes together
  assign lane_done = done_q;
  assign lane_sum  = done_q ? '{sum_i: acc_i_q, sum_q: acc_q_q} : '0;

endmodule
