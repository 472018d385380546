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
    input logic                          discard_q,
    input logic                          slot_jump,
    input logic                          pwr_fe_disable,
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
    input logic                          fe_enable,

    // Cover points
    input logic fifo_rd_entry_valid
);

  // ---------------------------------------------------------------------------
  // FIFO pops
  // ---------------------------------------------------------------------------
  a_pop_at_slot :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_rd_ready && !discard_q |-> tbase_slot)
  else $error("%m: FIFO popped outside a slot strobe");

  a_no_pop_refilling :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_rd_ready && !discard_q |-> !refill_q)
  else $error("%m: FIFO popped while refilling");

  // ---------------------------------------------------------------------------
  // Receiver time jump
  // ---------------------------------------------------------------------------
  a_jump_discards :
  assert property (@(posedge clk) disable iff (!rst_n) slot_jump |=> discard_q && refill_q)
  else $error("%m: a receiver time jump did not start a discard and refill");

  a_discard_refilling :
  assert property (@(posedge clk) disable iff (!rst_n) discard_q |-> refill_q)
  else $error("%m: discarding while the FIFO is in use");

  a_discard_ends_empty :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      discard_q
  ) && !$past(
      slot_jump
  ) |-> !$past(
      fifo_rd_valid
  ))
  else $error("%m: discard ended before the FIFO was seen empty");

  a_jump_no_pop :
  assert property (@(posedge clk) disable iff (!rst_n) slot_jump |-> !fifo_rd_ready)
  else $error("%m: the jump slot popped an entry");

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
  // The first sample after a receiver time jump may follow the last one
  // before it closely, because the sums restart at the jump. It comes at
  // most seven slots and the pipeline delay after the jump.
  localparam int unsigned SINCE_W = 7;
  localparam int unsigned JUMP_QUIET = 48;

  // Deadlines are tracked by shift registers rather than delay ranges, which
  // the simulator evaluates as a state machine of one stage per cycle. Each
  // assertion reads the value before the edge, so it sees the pending
  // deadlines by age.
  localparam int unsigned LATE_CYCLES = 8;

  logic [    SINCE_W-1:0] since_trk_q;
  logic [    SINCE_W-1:0] since_snap_q;
  logic [    SINCE_W-1:0] since_jump_q;
  logic [LATE_CYCLES-1:0] trk_due_q;
  logic [LATE_CYCLES-1:0] snap_due_q;
  logic                   trk_slot;
  logic                   snap_slot;

  assign trk_slot  = tbase_slot && tbase_rxtime[1:0] == 2'd3;
  assign snap_slot = tbase_slot && tbase_rxtime[2:0] == 3'd7;

  function automatic logic [SINCE_W-1:0] count_up(input logic [SINCE_W-1:0] value);
    return value == '1 ? value : value + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_trk_q  <= '1;
      since_snap_q <= '1;
      since_jump_q <= '1;
      trk_due_q    <= '0;
      snap_due_q   <= '0;
    end else begin
      since_trk_q  <= fe_trk_sample.valid ? '0 : count_up(since_trk_q);
      since_snap_q <= fe_snap_sample.valid ? '0 : count_up(since_snap_q);
      since_jump_q <= slot_jump ? '0 : count_up(since_jump_q);
      trk_due_q <= {
        trk_due_q[LATE_CYCLES-2:0] & {(LATE_CYCLES - 1) {!fe_trk_sample.valid}}, trk_slot
      };
      snap_due_q <= {
        snap_due_q[LATE_CYCLES-2:0] & {(LATE_CYCLES - 1) {!fe_snap_sample.valid}}, snap_slot
      };
    end
  end

  a_trk_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_trk_sample.valid && since_jump_q >= SINCE_W'(JUMP_QUIET) |-> since_trk_q >= SINCE_W'(19))
  else $error("%m: two tracking samples within 20 cycles");

  a_snap_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_snap_sample.valid && since_jump_q >= SINCE_W'(JUMP_QUIET) |-> since_snap_q >= SINCE_W'(39))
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
  assert property (@(posedge clk) fe_enable == (fe_enable_cfg && !pwr_fe_disable))
  else $error("%m: fe_enable differs from FE_EN and not the sleep disable");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // The wake window opens when the front end is enabled again and closes
  // 4096 slots later, well after the refill that follows the time jump.
  localparam int unsigned WAKE_SLOTS = 4096;

  logic [$clog2(WAKE_SLOTS+1)-1:0] wake_slots_q;
  logic                            entry_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_slots_q <= '0;
    end else if (pwr_fe_disable) begin
      wake_slots_q <= ($clog2(WAKE_SLOTS + 1))'(WAKE_SLOTS);
    end else if (tbase_slot && wake_slots_q != '0) begin
      wake_slots_q <= wake_slots_q - 1'b1;
    end
  end

  assign entry_gap = fifo_rd_ready && fifo_rd_valid && !fifo_rd_entry_valid;

  c_gap_entry :
  cover property (@(posedge clk) disable iff (!rst_n) entry_gap && wake_slots_q == '0);

  c_gap_at_wake :
  cover property (@(posedge clk) disable iff (!rst_n) entry_gap && wake_slots_q != '0);

  c_time_jump :
  cover property (@(posedge clk) disable iff (!rst_n) slot_jump);

endmodule

`ifndef SYNTHESIS
bind mnm_fe mnm_fe_chk u_fe_chk (
    .clk           (core_clk),
    .rst_n         (core_rst_n),
    .tbase_slot    (tbase_slot),
    .tbase_rxtime  (tbase_rxtime),
    .refill_q      (refill_q),
    .discard_q     (discard_q),
    .slot_jump     (slot_jump),
    .pwr_fe_disable(pwr_fe_disable),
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
    .fe_enable     (fe_enable),

    // Cover points
    .fifo_rd_entry_valid(fifo_rd_data.valid)
);
`endif
