// =============================================================================
// mnm_loop_status.sv : per-channel lock flags and C/N0 in force
// =============================================================================

module mnm_loop_status
  import mnm_pkg::*;
  import mnm_loop_pkg::*;
(
    input  logic         core_clk,
    input  logic         core_rst_n,
    input  loop_result_t result,
    input  block_mask_t  trk_loop_mask,
    output loop_status_t loop_status
);

  // Targets lie at most UPDATE_DELAY blocks ahead, so eight block bits tell
  // a due entry from a future one
  localparam int unsigned TARGET_W = 8;

  typedef logic [TARGET_W-1:0] target_t;

  logic         [NUM_CHANNELS-1:0] pending_q;
  target_t                         target_q          [NUM_CHANNELS];
  logic         [NUM_CHANNELS-1:0] phase_lock_q;
  logic         [NUM_CHANNELS-1:0] code_lock_q;
  cn0_t                            cn0_q             [NUM_CHANNELS];
  logic         [NUM_CHANNELS-1:0] next_phase_lock_q;
  logic         [NUM_CHANNELS-1:0] next_code_lock_q;
  cn0_t                            next_cn0_q        [NUM_CHANNELS];
  loop_status_t                    status_q;
  target_t                         result_target;
  block_t                          mask_block_q;
  block_t                          expected_block;
  logic                            after_sleep;

  assign result_target = result.block[TARGET_W-1:0] + TARGET_W'(UPDATE_DELAY);

  // ---------------------------------------------------------------------------
  // First block after a sleep
  // ---------------------------------------------------------------------------
  // Blocks start one after another except across a sleep, which skips at
  // least eight. A value still waiting at the stop is taken at the first
  // block start after it, whether or not its channel was propagated.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      mask_block_q <= '0;
    end else if (trk_loop_mask.valid) begin
      mask_block_q <= trk_loop_mask.block;
    end
  end

  assign expected_block = mask_block_q + 1'b1;
  assign after_sleep    = trk_loop_mask.block != expected_block;

  // ---------------------------------------------------------------------------
  // Pending values
  // ---------------------------------------------------------------------------
  // The target compare uses the block that follows the last one, which the
  // mask carries whenever it is not the first after a sleep. It is taken from
  // registers, so the mask input reaches only the block compare.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    logic take;
    logic reached;
    logic due;

    assign take    = result.valid && result.channel == channel_t'(c);
    assign reached = $signed(expected_block[TARGET_W-1:0] - target_q[c]) >= 0;
    assign due     = trk_loop_mask.valid && pending_q[c] && (after_sleep || reached);

    always_ff @(posedge core_clk) begin
      if (take) begin
        target_q[c]          <= result_target;
        next_phase_lock_q[c] <= result.phase_lock;
        next_code_lock_q[c]  <= result.code_lock;
        next_cn0_q[c]        <= result.cn0;
      end
    end

    // A new result replaces one still waiting, which has then been overtaken
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        pending_q[c]    <= 1'b0;
        phase_lock_q[c] <= 1'b0;
        code_lock_q[c]  <= 1'b0;
        cn0_q[c]        <= '0;
      end else begin
        if (take) begin
          pending_q[c] <= 1'b1;
        end else if (due) begin
          pending_q[c] <= 1'b0;
        end
        if (due) begin
          phase_lock_q[c] <= next_phase_lock_q[c];
          code_lock_q[c]  <= next_code_lock_q[c];
          cn0_q[c]        <= next_cn0_q[c];
        end
      end
    end

    assign status_q.phase_lock[c] = phase_lock_q[c];
    assign status_q.code_lock[c]  = code_lock_q[c];
    assign status_q.cn0[c]        = cn0_q[c];
  end

  assign loop_status = status_q;

  logic unused_inputs;
  assign unused_inputs = ^{
    result.generation,
    result.first,
    result.host_loop,
    result.sbas,
    result.reacq_enable,
    result.block[BLOCK_W-1:TARGET_W],
    result.position,
    result.p_i,
    result.p_q,
    result.cn0_valid,
    result.carr_freq,
    trk_loop_mask.channels
  };

endmodule
