// =============================================================================
// mnm_fe_chk.sv : assertions for the sample path
// =============================================================================

module mnm_fe_chk
  import mnm_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          tbase_slot,
    input rxtime_t                       tbase_rxtime,
    input logic                          refill_q,
    input logic                          fifo_rd_valid,
    input logic                          fifo_rd_ready,
    input logic           [         3:0] fifo_rd_level,
    input logic           [        31:0] gap_count,
    input logic           [        31:0] overflow_count,
    input logic           [        31:0] blank_count,
    input sample_strobe_t                fe_trk_sample,
    input logic           [RXTIME_W-3:0] fe_trk_index,
    input sample_strobe_t                fe_snap_sample,
    input logic           [RXTIME_W-4:0] fe_snap_index,
    input logic                          fe_enable_cfg,
    input logic                          fe_enable
);

  // ---------------------------------------------------------------------------
  // FIFO pops
  // ---------------------------------------------------------------------------
  a_pop_at_slot :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_rd_ready |-> tbase_slot)
  else $error("%m: FIFO popped outside a slot strobe");

  a_no_pop_refilling :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_rd_ready |-> !refill_q)
  else $error("%m: FIFO popped while refilling");

  a_pop_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_rd_ready |-> fifo_rd_valid)
  else $error("%m: FIFO popped while empty");

  a_refill_on_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbase_slot && !refill_q && !fifo_rd_valid |=> refill_q)
  else $error("%m: empty FIFO at a slot did not start a refill");

  a_refill_ends_at_four :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      refill_q
  ) |-> $past(
      fifo_rd_level
  ) >= 4)
  else $error("%m: refill ended below four entries");

  // ---------------------------------------------------------------------------
  // Decimated streams
  // ---------------------------------------------------------------------------
  // Spacing and deadlines are tracked by counters and shift registers rather
  // than repetition and delay ranges, which Verilator evaluates as a state
  // machine of one stage per cycle. Each assertion reads the value before
  // the edge, so it sees the cycles since the last sample, or the pending
  // deadlines by age.
  localparam int unsigned TRK_GAP = 19;
  localparam int unsigned SNAP_GAP = 39;
  localparam int unsigned LATE_CYCLES = 8;

  logic [            4:0] trk_since_q;
  logic [            5:0] snap_since_q;
  logic [LATE_CYCLES-1:0] trk_due_q;
  logic [LATE_CYCLES-1:0] snap_due_q;
  logic                   trk_slot;
  logic                   snap_slot;

  assign trk_slot  = tbase_slot && tbase_rxtime[1:0] == 2'd3;
  assign snap_slot = tbase_slot && tbase_rxtime[2:0] == 3'd7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_since_q  <= 5'(TRK_GAP);
      snap_since_q <= 6'(SNAP_GAP);
      trk_due_q    <= '0;
      snap_due_q   <= '0;
    end else begin
      trk_since_q <= fe_trk_sample.valid ? '0 : trk_since_q + 5'(trk_since_q < 5'(TRK_GAP));
      snap_since_q <= fe_snap_sample.valid ? '0 : snap_since_q + 6'(snap_since_q < 6'(SNAP_GAP));
      trk_due_q <= {
        trk_due_q[LATE_CYCLES-2:0] & {(LATE_CYCLES - 1) {!fe_trk_sample.valid}}, trk_slot
      };
      snap_due_q <= {
        snap_due_q[LATE_CYCLES-2:0] & {(LATE_CYCLES - 1) {!fe_snap_sample.valid}}, snap_slot
      };
    end
  end

  a_trk_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) fe_trk_sample.valid |-> trk_since_q == 5'(TRK_GAP))
  else $error("%m: two tracking samples within 20 cycles");

  a_snap_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_snap_sample.valid |-> snap_since_q == 6'(SNAP_GAP))
  else $error("%m: two snapshot samples within 40 cycles");

  // A strobe at a slot must be followed by a sample within eight cycles
  a_trk_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) trk_due_q[LATE_CYCLES-1] |-> fe_trk_sample.valid)
  else $error("%m: tracking sample late");

  a_snap_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) snap_due_q[LATE_CYCLES-1] |-> fe_snap_sample.valid)
  else $error("%m: snapshot sample late");

  a_trk_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_trk_sample.valid |-> fe_trk_index == tbase_rxtime[RXTIME_W-1:2])
  else $error("%m: tracking index %0d does not match the current slot", fe_trk_index);

  a_snap_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_snap_sample.valid |-> fe_snap_index == tbase_rxtime[RXTIME_W-1:3])
  else $error("%m: snapshot index %0d does not match the current slot", fe_snap_index);

  a_samples_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_trk_sample.valid || fe_snap_sample.valid |-> !$isunknown(
      {fe_trk_sample, fe_snap_sample}
  ))
  else $error("%m: unknown sample value");

  // ---------------------------------------------------------------------------
  // Counters and configuration
  // ---------------------------------------------------------------------------
  a_counts_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) gap_count >= $past(
      gap_count
  ) && overflow_count >= $past(
      overflow_count
  ) && blank_count >= $past(
      blank_count
  ))
  else $error("%m: a saturating counter went backwards");

  a_enable_follows :
  assert property (@(posedge clk) fe_enable == fe_enable_cfg)
  else $error("%m: fe_enable differs from FE_EN");

endmodule

`ifndef SYNTHESIS
bind mnm_fe mnm_fe_chk u_fe_chk (
    .clk           (core_clk),
    .rst_n         (core_rst_n),
    .tbase_slot    (tbase_slot),
    .tbase_rxtime  (tbase_rxtime),
    .refill_q      (refill_q),
    .fifo_rd_valid (fifo_rd_valid),
    .fifo_rd_ready (fifo_rd_ready),
    .fifo_rd_level (fifo_rd_level),
    .gap_count     (gap_count_q),
    .overflow_count(overflow_count_q),
    .blank_count   (blank_count_q),
    .fe_trk_sample (fe_trk_sample),
    .fe_trk_index  (fe_trk_index),
    .fe_snap_sample(fe_snap_sample),
    .fe_snap_index (fe_snap_index),
    .fe_enable_cfg (host_fe_cfg.enable),
    .fe_enable     (fe_enable)
);
`endif
