// =============================================================================
// mnm_trkeng_store.sv : double-buffered tracking block store
// =============================================================================

module mnm_trkeng_store
  import mnm_pkg::*;
(
    input  logic                             core_clk,
    input  sample_strobe_t                   fe_trk_sample,
    input  logic                             fe_trk_buffer,
    input  logic           [BLOCK_POS_W-1:0] fe_trk_position,
    input  logic                             ctl_store_buffer  [NUM_ENGINES],
    input  logic           [BLOCK_POS_W-1:0] ctl_store_position[NUM_ENGINES],
    output sample_t                          store_ctl_sample  [NUM_ENGINES]
);

  sample_t [1:0][BLOCK_SAMPLES-1:0] store_q;

  // ---------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk) begin
    if (fe_trk_sample.valid) begin
      store_q[fe_trk_buffer][fe_trk_position] <= fe_trk_sample.sample;
    end
  end

  // ---------------------------------------------------------------------------
  // Engine reads
  // ---------------------------------------------------------------------------
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_read
    assign store_ctl_sample[engine] = store_q[ctl_store_buffer[engine]][ctl_store_position[engine]];
  end

endmodule
