// =============================================================================
// mnm_loop_post_sync_chk.sv : MEAS sync flag taken at block starts
// =============================================================================

module mnm_loop_post_sync_chk
  import mnm_pkg::*;
(
    input logic          core_clk,
    input logic          core_rst_n,
    input logic          mask_valid,
    input channel_mask_t post_tbase_sync
);

  channel_mask_t sync_q;
  logic          mask_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sync_q <= '0;
      mask_q <= 1'b0;
    end else begin
      sync_q <= post_tbase_sync;
      mask_q <= mask_valid;
    end
  end

  a_sync_at_block_start :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) post_tbase_sync != sync_q |-> mask_q)
  else
    $error(
        "%m: MEAS sync flags changed from %h to %h without a block start in the cycle before",
        sync_q,
        post_tbase_sync
    );

endmodule

`ifndef SYNTHESIS
bind mnm_loop_post mnm_loop_post_sync_chk u_loop_post_sync_chk (
    .core_clk       (core_clk),
    .core_rst_n     (core_rst_n),
    .mask_valid     (trk_post_mask.valid),
    .post_tbase_sync(post_tbase_sync)
);
`endif
