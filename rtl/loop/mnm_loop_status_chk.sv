// =============================================================================
// mnm_loop_status_chk.sv : loop status taken at block starts
// =============================================================================

module mnm_loop_status_chk
  import mnm_pkg::*;
(
    input logic              core_clk,
    input logic              core_rst_n,
    input block_mask_t       trk_loop_mask,
    input loop_result_t      loop_post_result,
    input sleep_trk_status_t trk_pwr_sleep,
    input loop_status_t      loop_status
);

  // ---------------------------------------------------------------------------
  // Values waiting for their block
  // ---------------------------------------------------------------------------
  channel_mask_t                               waiting_q;
  block_t                                      waiting_block_q [NUM_CHANNELS];
  channel_mask_t                               waiting_phase_q;
  channel_mask_t                               waiting_code_q;
  logic          [NUM_CHANNELS-1:0][CN0_W-1:0] waiting_cn0_q;
  logic                                        slept_q;
  loop_status_t                                expected_q;
  loop_status_t                                status_q;
  logic                                        mask_q;
  channel_mask_t                               result_here;
  channel_mask_t                               due;
  channel_mask_t                               take;
  block_t                                      age             [NUM_CHANNELS];
  logic                                        started_q;
  block_t                                      block_q;
  logic                                        block_jump;
  block_t                                      result_lead;
  logic                                        result_early;
  channel_mask_t                               unchecked;
  channel_mask_t                               checked_q;
  channel_mask_t                               cn0_wrong;

  // Every value still waiting at the sleep is taken at the first block after it
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      slept_q <= 1'b0;
    end else if (trk_pwr_sleep.held) begin
      slept_q <= 1'b1;
    end else if (trk_loop_mask.valid) begin
      slept_q <= 1'b0;
    end
  end

  // A result of a block not yet started, or a block skipped without a sleep
  // before the value's target, lies outside the interface rules but is driven
  // by unit benches. The status of such a channel is not compared until its
  // next value is taken.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      started_q <= 1'b0;
      block_q   <= '0;
    end else if (trk_loop_mask.valid) begin
      started_q <= 1'b1;
      block_q   <= trk_loop_mask.block;
    end
  end

  assign block_jump = trk_loop_mask.valid && started_q && !slept_q
      && trk_loop_mask.block != block_q + 1'b1;
  assign result_lead = loop_post_result.block - (trk_loop_mask.valid ? trk_loop_mask.block : block_q);
  assign result_early = !(started_q || trk_loop_mask.valid)
      || (result_lead != '0 && !result_lead[BLOCK_W-1]);

  // A result in the strobe cycle still counts for that block
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      result_here[c] = loop_post_result.valid && loop_post_result.channel == channel_t'(c);
      age[c] = trk_loop_mask.block - (result_here[c] ? loop_post_result.block : waiting_block_q[c]);
      due[c] = !age[c][BLOCK_W-1] && age[c] >= block_t'(mnm_loop_pkg::UPDATE_DELAY);
      unchecked[c] = (result_here[c] && result_early)
          || (block_jump && (result_here[c] || waiting_q[c]) && !due[c]);
      take[c] = trk_loop_mask.valid && (result_here[c] || waiting_q[c]) && !unchecked[c]
          && (slept_q || due[c]);
      cn0_wrong[c] = loop_status.cn0[c] != expected_q.cn0[c];
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      waiting_q       <= '0;
      waiting_phase_q <= '0;
      waiting_code_q  <= '0;
      waiting_cn0_q   <= '0;
      expected_q      <= '0;
      checked_q       <= '1;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        waiting_block_q[c] <= '0;
      end
    end else begin
      waiting_q <= (waiting_q | result_here) & ~take & ~unchecked;
      checked_q <= (checked_q | take) & ~unchecked;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (result_here[c]) begin
          waiting_block_q[c] <= loop_post_result.block;
          waiting_phase_q[c] <= loop_post_result.phase_lock;
          waiting_code_q[c]  <= loop_post_result.code_lock;
          waiting_cn0_q[c]   <= loop_post_result.cn0;
        end
        if (take[c]) begin
          expected_q.phase_lock[c] <= result_here[c] ? loop_post_result.phase_lock
              : waiting_phase_q[c];
          expected_q.code_lock[c] <= result_here[c] ? loop_post_result.code_lock
              : waiting_code_q[c];
          expected_q.cn0[c] <= result_here[c] ? loop_post_result.cn0 : waiting_cn0_q[c];
        end
      end
    end
  end

  // Previous cycle
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      status_q <= '0;
      mask_q   <= 1'b0;
    end else begin
      status_q <= loop_status;
      mask_q   <= trk_loop_mask.valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  a_status_at_block_start :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) loop_status != status_q |-> mask_q)
  else $error("%m: loop status changed without a block start in the cycle before");

  a_status_value :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ((loop_status.phase_lock ^ expected_q.phase_lock) & checked_q) == '0
      && ((loop_status.code_lock ^ expected_q.code_lock) & checked_q) == '0
      && (cn0_wrong & checked_q) == '0)
  else
    $error(
        "%m: loop status phase %h code %h, expected phase %h code %h, C/N0 wrong in %h",
        loop_status.phase_lock & checked_q,
        loop_status.code_lock & checked_q,
        expected_q.phase_lock & checked_q,
        expected_q.code_lock & checked_q,
        cn0_wrong & checked_q
    );

  logic unused_inputs;
  assign unused_inputs = ^{
    trk_loop_mask.channels,
    loop_post_result.generation,
    loop_post_result.first,
    loop_post_result.host_loop,
    loop_post_result.sbas,
    loop_post_result.reacq_enable,
    loop_post_result.position,
    loop_post_result.p_i,
    loop_post_result.p_q,
    loop_post_result.cn0_valid,
    loop_post_result.carr_freq,
    trk_pwr_sleep.stop_block,
    trk_pwr_sleep.done
  };

endmodule

`ifndef SYNTHESIS
bind mnm_loop mnm_loop_status_chk u_loop_status_chk (
    .core_clk        (core_clk),
    .core_rst_n      (core_rst_n),
    .trk_loop_mask   (trk_loop_mask),
    .loop_post_result(loop_post_result),
    .trk_pwr_sleep   (trk_pwr_sleep),
    .loop_status     (loop_status)
);
`endif
