// =============================================================================
// mnm_acqcorr_chk.sv : correlator handshake, drain and alignment checks
// =============================================================================

module mnm_acqcorr_chk
  import mnm_pkg::*;
  import mnm_acqcorr_pkg::*;
#(
    parameter  int unsigned LANES       = ACQ_LANES,
    localparam int unsigned LANE_W      = $clog2(LANES),
    localparam int unsigned GROUP_LANES = LANES / LANE_GROUPS,
    localparam int unsigned TAIL_W      = $clog2(LANES + 2)
) (
    input logic                                         acq_clk,
    input logic                                         acq_rst_n,
    input acq_pass_t                                    acqctl_acqcorr_pass,
    input logic                                         acqcorr_acqctl_pass_ready,
    input logic                                         acqctl_acqcorr_abort,
    input logic           [           15:0]             acqctl_acqcorr_abort_mask,
    input replay_sample_t                               snap_acqcorr_sample,
    input logic                                         acqcorr_snap_ready,
    input acq_drain_t                                   acqcorr_acqctl_drain,
    input logic                                         acqcorr_acqctl_idle,
    input logic                                         accept,
    input logic                                         start,
    input logic                                         shift,
    input logic                                         midpass,
    input logic                                         sample_line,
    input logic           [ACQ_PHASE_W-1:0]             active_code_base,
    input logic           [     CHIP_W-1:0]             active_g2_init,
    input logic           [      LINES-1:0]             line_load,
    input logic           [      LINES-1:0][TAIL_W-1:0] tail_q,
    input logic                                         shift_q,
    input logic           [      LINES-1:0]             line_kill,
    input logic           [LANE_GROUPS-1:0][ LINES-1:0] group_chip,
    input entry_t                                       chain                    [LANES+1],
    input logic           [      LANES-1:0]             lane_done,
    input logic           [     LANE_W-1:0]             capture_lane,
    input logic                                         ram_rd_en,
    input logic           [     LANE_W-1:0]             ram_rd_addr,
    input logic                                         ram_wr_en,
    input logic           [     LANE_W-1:0]             ram_wr_addr,
    input logic           [            2:0]             pending_valid,
    input logic           [            2:0][LANE_W-1:0] pending_lane
);

  default clocking cb @(posedge acq_clk);
  endclocking

  default disable iff (!acq_rst_n);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_ready_low_in_reset :
  assert property (@(posedge acq_clk) disable iff (1'b0)
                   !acq_rst_n |-> !acqcorr_acqctl_pass_ready && !acqcorr_snap_ready)
  else $error("%m: a port is ready during reset");

  a_drain_quiet_in_reset :
  assert property (@(posedge acq_clk) disable iff (1'b0) !acq_rst_n |-> !acqcorr_acqctl_drain.valid)
  else $error("%m: drain output during reset");

  // ---------------------------------------------------------------------------
  // Pass descriptors
  // ---------------------------------------------------------------------------
  // The source may withdraw a descriptor only in an abort cycle
  a_pass_valid_held :
  assert property (acqctl_acqcorr_pass.valid && !acqcorr_acqctl_pass_ready && !acqctl_acqcorr_abort
                   |=> acqctl_acqcorr_pass.valid)
  else $error("%m: pass descriptor withdrawn before ready");

  a_pass_stable :
  assert property (acqctl_acqcorr_pass.valid && !acqcorr_acqctl_pass_ready && !acqctl_acqcorr_abort
                   |=> $stable(
      acqctl_acqcorr_pass
  ))
  else $error("%m: pass descriptor changed while waiting");

  a_pass_known :
  assert property (acqctl_acqcorr_pass.valid |-> !$isunknown(acqctl_acqcorr_pass))
  else $error("%m: pass descriptor unknown");

  // Only block 7 masks lanes, so a block pass starts on its block boundary
  a_pass_base :
  assert property (acqctl_acqcorr_pass.valid && acqctl_acqcorr_pass.code_block != '0
                   |-> acqctl_acqcorr_pass.code_base
                       == ACQ_PHASE_W'(acqctl_acqcorr_pass.code_block * ACQ_LANES))
  else $error("%m: block pass with code base %0d", acqctl_acqcorr_pass.code_base);

  a_pass_base_range :
  assert property (acqctl_acqcorr_pass.valid |-> acqctl_acqcorr_pass.code_base < ACQ_PHASE_W'(ACQ_PHASES))
  else $error("%m: code base %0d beyond the code", acqctl_acqcorr_pass.code_base);

  a_pass_segment :
  assert property (acqctl_acqcorr_pass.valid
                   |-> acqctl_acqcorr_pass.segment_length >= ACQ_SEG_W'(ACQ_SEG_MIN)
                   && acqctl_acqcorr_pass.segment_length <= ACQ_SEG_W'(ACQ_SEG_MAX)
                   && acqctl_acqcorr_pass.segment_count != '0)
  else
    $error(
        "%m: pass with segment length %0d and count %0d",
        acqctl_acqcorr_pass.segment_length,
        acqctl_acqcorr_pass.segment_count
    );

  // ---------------------------------------------------------------------------
  // Samples
  // ---------------------------------------------------------------------------
  // Ready may be high in an abort cycle, but no sample is taken then
  a_no_sample_in_abort :
  assert property (acqctl_acqcorr_abort |-> !accept)
  else $error("%m: sample taken in an abort cycle");

  a_sample_valid_held :
  assert property (snap_acqcorr_sample.valid && !acqcorr_snap_ready && !acqctl_acqcorr_abort
                   |=> snap_acqcorr_sample.valid && $stable(
      snap_acqcorr_sample.sample
  ))
  else $error("%m: replay sample withdrawn or changed before ready");

  a_accept_shifts :
  assert property (accept |-> shift)
  else $error("%m: sample accepted without a shift");

  // ---------------------------------------------------------------------------
  // Shift alignment
  // ---------------------------------------------------------------------------
  a_no_bubble_in_pass :
  assert property (shift && !accept |-> !midpass)
  else $error("%m: empty shift inside a pass");

  logic [LANES-1:0] segment_end_entries;
  logic [LANES-1:0] orphan_entries;
  logic [LINES-1:0] line_live;

  for (genvar line = 0; line < LINES; line++) begin : g_line_live
    assign line_live[line] = tail_q[line] != '0 || (midpass && sample_line == line);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_entry_flags
    assign segment_end_entries[lane] = chain[lane+1].valid && chain[lane+1].data.seg_end;
    assign orphan_entries[lane] = chain[lane+1].valid && !line_live[chain[lane+1].data.line];
  end

  // Checked at the edge, because as a concurrent property it made the
  // simulator keep a sampled copy of every lane's entry at every time step
  always_ff @(posedge acq_clk) begin
    if (acq_rst_n) begin
      a_single_segment_end :
      assert ($countones(segment_end_entries) <= 1)
      else $error("%m: two segment ends in the delay line");
    end
  end

  a_entry_on_live_line :
  assert property (orphan_entries == '0)
  else $error("%m: lane entries 0x%0h on a line that is no longer in use", orphan_entries);

  // Sample index and code of every entry, kept apart from the design
  logic        [CHIPS_PER_CODE-1:0] line_code  [  LINES];
  int unsigned                      line_base  [  LINES];
  int unsigned                      next_index;
  int unsigned                      entry_index[LANES+1];

  function automatic logic [CHIPS_PER_CODE-1:0] gold_chips(input logic [CHIP_W-1:0] g2_init);
    logic [CHIP_W-1:0] g1;
    logic [CHIP_W-1:0] g2;
    logic [CHIPS_PER_CODE-1:0] chips;
    g1 = '1;
    g2 = g2_init;
    for (int chip = 0; chip < CHIPS_PER_CODE; chip++) begin
      chips[chip] = g1[0] ^ g2[0];
      g1 = {g1[7] ^ g1[0], g1[CHIP_W-1:1]};
      g2 = {g2[8] ^ g2[7] ^ g2[4] ^ g2[2] ^ g2[1] ^ g2[0], g2[CHIP_W-1:1]};
    end
    return chips;
  endfunction

  always_ff @(posedge acq_clk) begin
    for (int line = 0; line < LINES; line++) begin
      if (line_load[line]) begin
        line_code[line] <= gold_chips(active_g2_init);
        line_base[line] <= int'(active_code_base);
      end
    end
    if (accept) begin
      next_index     <= start ? 1 : next_index + 1;
      entry_index[0] <= start ? 0 : next_index;
    end
    if (shift_q) begin
      for (int lane = 1; lane <= LANES; lane++) begin
        entry_index[lane] <= entry_index[lane-1];
      end
    end
  end

  // Every lane must see chip floor((m + base + j) / 2) of its own pass. The
  // lanes are checked at the edge in one loop. As a property per lane they
  // made the simulator keep a sampled copy of every lane's signals at every
  // time step, and as a vector of combinational flags they were evaluated
  // at every core clock edge, with the array clock stopped as well.
  always_ff @(posedge acq_clk) begin
    if (acq_rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic              line;
        logic              consume;
        logic [CHIP_W-1:0] chip_index;
        line = chain[lane+1].data.line;
        consume = shift_q && chain[lane+1].valid && !line_kill[line];
        chip_index = CHIP_W'(((entry_index[lane+1] + line_base[line] + lane) / 2) % CHIPS_PER_CODE);
        a_lane_chip :
        assert (!consume || group_chip[lane/GROUP_LANES][line] == line_code[line][chip_index])
        else $error("%m: lane %0d sample %0d used the wrong chip", lane, entry_index[lane+1]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drain
  // ---------------------------------------------------------------------------
  a_one_lane_per_cycle :
  assert property ($onehot0(lane_done))
  else $error("%m: two lanes ended in one cycle (0x%0h)", lane_done);

  a_capture_lane :
  assert property (lane_done != '0 |-> lane_done[capture_lane])
  else $error("%m: drain numbered lane %0d, but another lane ended", capture_lane);

  a_drain_known :
  assert property (acqcorr_acqctl_drain.valid |-> !$isunknown(acqcorr_acqctl_drain))
  else $error("%m: drain output unknown");

  // An entry of a flushed pass may still be shown in the abort cycle, which
  // the control drops, and never after it until the tag is taken again
  logic            pass_taken;
  logic [TAGS-1:0] flushed_tags_q;
  logic [TAGS-1:0] flushed_tags_next;
  logic            drain_flushed;

  assign pass_taken = acqctl_acqcorr_pass.valid && acqcorr_acqctl_pass_ready;
  assign drain_flushed = acqctl_acqcorr_abort
      && acqctl_acqcorr_abort_mask[acqcorr_acqctl_drain.pass_tag];

  always_comb begin
    flushed_tags_next = flushed_tags_q;
    if (pass_taken) begin
      flushed_tags_next[acqctl_acqcorr_pass.pass_tag] = 1'b0;
    end
    if (acqctl_acqcorr_abort) begin
      flushed_tags_next = flushed_tags_next | acqctl_acqcorr_abort_mask;
    end
  end

  always_ff @(posedge acq_clk or negedge acq_rst_n) begin
    if (!acq_rst_n) begin
      flushed_tags_q <= '0;
    end else begin
      flushed_tags_q <= flushed_tags_next;
    end
  end

  a_drain_not_aborted :
  assert property (acqcorr_acqctl_drain.valid |-> !flushed_tags_q[acqcorr_acqctl_drain.pass_tag])
  else $error("%m: drain output for tag %0d after its abort cycle", acqcorr_acqctl_drain.pass_tag);

  a_idle_means_ready :
  assert property (acqcorr_acqctl_idle |-> !acqcorr_acqctl_drain.valid && !acqcorr_snap_ready)
  else $error("%m: idle with work in flight");

  // One output per lane and checkpoint, lanes in order
  logic                 sweep_open_q;
  logic [    TAG_W-1:0] sweep_tag_q;
  logic [SEGMENT_W-1:0] sweep_checkpoint_q;
  logic [          7:0] sweep_lane_q;
  logic                 sweep_start;
  logic                 sweep_next;

  assign sweep_start = acqcorr_acqctl_drain.lane == '0;
  assign sweep_next  = sweep_open_q && acqcorr_acqctl_drain.pass_tag == sweep_tag_q
      && acqcorr_acqctl_drain.checkpoint == sweep_checkpoint_q
      && acqcorr_acqctl_drain.lane == sweep_lane_q + 1'b1;

  // An abort closes the sweep of a flushed pass, including one whose entry
  // is shown in the abort cycle
  always_ff @(posedge acq_clk or negedge acq_rst_n) begin
    if (!acq_rst_n) begin
      sweep_open_q <= 1'b0;
    end else if (acqcorr_acqctl_drain.valid) begin
      sweep_open_q       <= acqcorr_acqctl_drain.lane != 8'(LANES - 1) && !drain_flushed;
      sweep_tag_q        <= acqcorr_acqctl_drain.pass_tag;
      sweep_checkpoint_q <= acqcorr_acqctl_drain.checkpoint;
      sweep_lane_q       <= acqcorr_acqctl_drain.lane;
    end else if (acqctl_acqcorr_abort && acqctl_acqcorr_abort_mask[sweep_tag_q]) begin
      sweep_open_q <= 1'b0;
    end
  end

  // A sweep of block 7 closes at lane 253 of 256 lanes
  a_drain_order :
  assert property (acqcorr_acqctl_drain.valid |->
                   sweep_next
                   || (sweep_start
                       && (!sweep_open_q || sweep_lane_q == 8'(FIRST_MASKED_LANE - 1))))
  else
    $error(
        "%m: drain lane %0d of tag %0d out of order",
        acqcorr_acqctl_drain.lane,
        acqcorr_acqctl_drain.pass_tag
    );

  // ---------------------------------------------------------------------------
  // Noncoherent memory
  // ---------------------------------------------------------------------------
  a_ram_no_collision :
  assert property (ram_rd_en && ram_wr_en |-> ram_rd_addr != ram_wr_addr)
  else $error("%m: noncoherent read and write of lane %0d in one cycle", ram_rd_addr);

  logic [2:0] pending_write;

  for (genvar stage = 0; stage < 3; stage++) begin : g_pending
    assign pending_write[stage] = pending_valid[stage] && pending_lane[stage] == ram_rd_addr;
  end

  a_ram_no_hazard :
  assert property (ram_rd_en |-> pending_write == '0)
  else $error("%m: noncoherent read of lane %0d before its previous write", ram_rd_addr);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_segment_10ms :
  cover property (@(posedge acq_clk) disable iff (!acq_rst_n)
      pass_taken && acqctl_acqcorr_pass.segment_length == ACQ_SEG_W'(ACQ_SEG_MAX));

  c_pass_across_wrap :
  cover property (@(posedge acq_clk) disable iff (!acq_rst_n)
      pass_taken && 32'(acqctl_acqcorr_pass.code_base) > ACQ_PHASES - LANES);

  c_abort_midpass :
  cover property (@(posedge acq_clk) disable iff (!acq_rst_n) acqctl_acqcorr_abort && midpass);

  c_sample_in_abort :
  cover property (@(posedge acq_clk) disable iff (!acq_rst_n)
      acqctl_acqcorr_abort && snap_acqcorr_sample.valid && acqcorr_snap_ready);

  c_drain_in_abort :
  cover property (@(posedge acq_clk) disable iff (!acq_rst_n)
      acqcorr_acqctl_drain.valid && drain_flushed);

endmodule

bind mnm_acqcorr mnm_acqcorr_chk #(
    .LANES(LANES)
) u_chk (
    .acq_clk(acq_clk),
    .acq_rst_n(acq_rst_n),
    .acqctl_acqcorr_pass(acqctl_acqcorr_pass),
    .acqcorr_acqctl_pass_ready(acqcorr_acqctl_pass_ready),
    .acqctl_acqcorr_abort(acqctl_acqcorr_abort),
    .acqctl_acqcorr_abort_mask(acqctl_acqcorr_abort_mask),
    .snap_acqcorr_sample(snap_acqcorr_sample),
    .acqcorr_snap_ready(acqcorr_snap_ready),
    .acqcorr_acqctl_drain(acqcorr_acqctl_drain),
    .acqcorr_acqctl_idle(acqcorr_acqctl_idle),
    .accept(accept),
    .start(start),
    .shift(shift),
    .midpass(midpass),
    .sample_line(active_line_q),
    .active_code_base(active_q.code_base),
    .active_g2_init(active_q.g2_init),
    .line_load(line_load),
    .tail_q(tail_q),
    .shift_q(shift_q),
    .line_kill(line_kill),
    .group_chip(group_chip),
    .chain(chain),
    .lane_done(lane_done),
    .capture_lane(u_drain.capture_lane),
    .ram_rd_en(u_drain.ram_rd_en),
    .ram_rd_addr(u_drain.u_noncoherent.rd_addr),
    .ram_wr_en(u_drain.ram_wr_en),
    .ram_wr_addr(u_drain.u_noncoherent.wr_addr),
    .pending_valid(u_drain.valid_q[7:5]),
    .pending_lane({u_drain.info_q[7].lane, u_drain.info_q[6].lane, u_drain.info_q[5].lane})
);
