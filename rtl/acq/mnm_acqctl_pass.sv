// =============================================================================
// mnm_acqctl_pass.sv : pass sequencing, pass tags and drain cell mapping
// =============================================================================

module mnm_acqctl_pass
  import mnm_pkg::*;
  import mnm_acqctl_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               pass_load,
    input  pass_job_t          pass_load_job,
    input  logic        [31:0] pass_load_doppler,
    input  logic               pass_stop,
    input  logic               pass_flush,
    input  logic               pwr_acq_ready,
    output logic               pass_busy,
    output logic               pass_pending,
    output tag_mask_t          pass_live,
    output acq_pass_t          acqctl_acqcorr_pass,
    input  logic               acqcorr_acqctl_pass_ready,
    output replay_req_t        acqctl_snap_replay,
    input  logic               snap_acqctl_replay_ready,
    input  acq_drain_t         acqcorr_acqctl_drain,
    output logic               cell_valid,
    output cell_t              cell_data,
    output logic               cell_checkpoint_end,
    output logic               cell_bin_end,
    output logic        [ 7:0] cell_segments,
    output logic               cell_final
);

  localparam logic [ACQ_PHASE_W-1:0] CENTRE_OFFSET = ACQ_PHASE_W'(ACQ_LANES / 2);
  localparam logic [ACQ_PHASE_W:0] PHASE_WRAP = (ACQ_PHASE_W + 1)'(ACQ_PHASES);

  // Generator
  logic                          gen_active_q;
  // The first bin is read only at the load
  /* verilator lint_off UNUSEDSIGNAL */
  pass_job_t                     gen_job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [   ACQ_BIN_W-1:0] gen_bin_q;
  logic       [CODE_BLOCK_W-1:0] gen_block_q;
  logic       [       NCO_W-1:0] gen_doppler_q;
  logic                          gen_first_q;
  logic       [   ACQ_BIN_W-1:0] gen_fold_left_q;
  logic       [   ACQ_BIN_W-1:0] gen_fold_left;
  logic       [   ACQ_BIN_W-1:0] gen_fold_step_bins;
  logic       [             1:0] gen_fold;
  logic       [ ACQ_PHASE_W-1:0] gen_base;
  logic                          gen_bin_end;
  logic                          gen_last_pass;
  logic                          present;

  // Presented pass
  logic                          desc_valid_q;
  acq_pass_t                     desc_q;
  tag_entry_t                    desc_entry_q;
  logic                          desc_fire;
  logic                          replay_valid_q;
  logic       [     DWELL_W-1:0] replay_count_q;
  logic                          replay_fire;
  pass_tag_t                     next_tag_q;

  // Tags
  tag_entry_t                    tag_entry_q           [PASS_TAGS];
  tag_mask_t                     live_q;

  // Drain
  logic                          drain_valid_q;
  pass_tag_t                     drain_tag_q;
  logic       [      LANE_W-1:0] drain_lane_q;
  logic                          drain_last_q;
  logic       [ACQ_ENERGY_W-1:0] drain_energy_q;
  logic       [             7:0] drain_segment_q;
  tag_entry_t                    drain_entry;
  logic                          drain_live;
  logic                          drain_take;
  logic                          drain_checkpoint_end;
  logic                          drain_pass_end;
  logic                          drain_bin_end;
  logic       [   ACQ_PHASE_W:0] drain_centred_sum;
  logic       [ ACQ_PHASE_W-1:0] drain_phase;
  logic                          cell_valid_q;
  cell_t                         cell_q;
  logic                          cell_checkpoint_end_q;
  logic                          cell_bin_end_q;
  logic       [             7:0] cell_segments_q;
  logic                          cell_final_q;

  // ---------------------------------------------------------------------------
  // Generator
  // ---------------------------------------------------------------------------
  // Bins run in the outer loop and code blocks in the inner one, so cells
  // reach the peak list in search order. A centred step has one pass per bin.
  assign gen_bin_end = gen_job_q.centred || gen_block_q == LAST_BLOCK;
  assign gen_last_pass = gen_bin_q == gen_job_q.bin_count - 1'b1 && gen_bin_end;

  // A folded pass uses one NCO for each bin left, up to the fold ratio
  assign gen_fold_left = gen_first_q ? gen_job_q.fold_bins : gen_fold_left_q;
  assign gen_fold_step_bins = ACQ_BIN_W'(gen_job_q.fold_ratio);
  assign gen_fold = gen_fold_left >= gen_fold_step_bins ? 2'(gen_job_q.fold_ratio - 1'b1)
      : 2'(gen_fold_left - 1'b1);

  // Lane 0 of a centred pass sits 128 phases below the centre, modulo 2046
  assign gen_base = gen_job_q.code_centre >= CENTRE_OFFSET ? gen_job_q.code_centre - CENTRE_OFFSET
      : ACQ_PHASE_W'(PHASE_WRAP - (ACQ_PHASE_W + 1)'(CENTRE_OFFSET) + (ACQ_PHASE_W + 1)'(gen_job_q.code_centre));
  assign present = gen_active_q && !desc_valid_q && !replay_valid_q && pwr_acq_ready && !pass_load && !pass_stop
      && !pass_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_active_q <= 1'b0;
    end else if (pass_load) begin
      gen_active_q <= 1'b1;
    end else if (pass_stop || pass_flush || (present && gen_last_pass)) begin
      gen_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_load) begin
      gen_job_q     <= pass_load_job;
      gen_bin_q     <= pass_load_job.bin_first;
      gen_block_q   <= '0;
      gen_doppler_q <= pass_load_doppler;
      gen_first_q   <= 1'b1;
    end else if (present) begin
      gen_first_q <= 1'b0;
      gen_block_q <= gen_job_q.centred ? '0 : gen_block_q + 1'b1;
      gen_fold_left_q <= gen_fold_left;
      if (gen_bin_end) begin
        gen_bin_q       <= gen_bin_q + 1'b1;
        gen_doppler_q   <= gen_doppler_q + gen_job_q.doppler_step;
        gen_fold_left_q <= gen_fold_left - gen_fold_step_bins;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Presented pass
  // ---------------------------------------------------------------------------
  // Each pass is offered to the correlator and to the snapshot together. The
  // next one is offered once both have taken it, which is long before the
  // correlator can start it.
  assign desc_fire   = desc_valid_q && acqcorr_acqctl_pass_ready && !pass_flush;
  assign replay_fire = replay_valid_q && snap_acqctl_replay_ready && !pass_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_q   <= 1'b0;
      replay_valid_q <= 1'b0;
      next_tag_q     <= '0;
    end else if (pass_flush) begin
      desc_valid_q   <= 1'b0;
      replay_valid_q <= 1'b0;
    end else if (present) begin
      desc_valid_q   <= 1'b1;
      replay_valid_q <= 1'b1;
      next_tag_q     <= next_tag_q + 1'b1;
    end else begin
      if (desc_fire) begin
        desc_valid_q <= 1'b0;
      end
      if (replay_fire) begin
        replay_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (present) begin
      desc_q <= '{
          valid: 1'b1,
          doppler: gen_doppler_q,
          code_block: gen_block_q,
          code_base: gen_job_q.centred ? gen_base : {gen_block_q, LANE_W'(0)},
          g2_init: gen_job_q.g2_init,
          new_code: gen_first_q && !gen_job_q.same_code,
          segment_length: gen_job_q.segment_length,
          segment_count: gen_job_q.segment_count,
          checkpoint_spacing: gen_job_q.checkpoint_spacing,
          energy_shift: gen_job_q.energy_shift,
          fold: gen_job_q.fold_ratio > 3'd1 ? gen_fold : '0,
          fold_step: gen_job_q.fold_ratio > 3'd1 ? gen_job_q.fold_step : '0,
          pass_tag: next_tag_q
      };
      desc_entry_q <= '{
          final_pass: gen_last_pass,
          bin: gen_bin_q,
          block: gen_block_q,
          centred: gen_job_q.centred,
          base: gen_base,
          every_checkpoint: gen_job_q.every_checkpoint
      };
      replay_count_q <= gen_job_q.dwell;
    end
  end

  // An offer stays up through a flush cycle and is withdrawn after it. A
  // descriptor taken in that cycle is named in the abort mask, so the
  // correlator drops it.
  always_comb begin
    acqctl_acqcorr_pass       = desc_q;
    acqctl_acqcorr_pass.valid = desc_valid_q;
  end

  assign acqctl_snap_replay = '{valid: replay_valid_q, start: '0, count: replay_count_q};

  assign pass_busy = gen_active_q;
  assign pass_pending = desc_valid_q || replay_valid_q;

  // ---------------------------------------------------------------------------
  // Pass tags
  // ---------------------------------------------------------------------------
  // A tag is live from the correlator taking its descriptor until the last
  // lane of its final checkpoint drains, or until a flush.
  always_ff @(posedge clk) begin
    if (desc_fire) begin
      tag_entry_q[desc_q.pass_tag] <= desc_entry_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (pass_flush) begin
      live_q <= '0;
    end else begin
      if (drain_pass_end) begin
        live_q[drain_tag_q] <= 1'b0;
      end
      if (desc_fire) begin
        live_q[desc_q.pass_tag] <= 1'b1;
      end
    end
  end

  assign pass_live = live_q;

  // ---------------------------------------------------------------------------
  // Drain
  // ---------------------------------------------------------------------------
  // Only the final checkpoint of a pass gives a cell, except in a step that
  // tests at every checkpoint. Entries that arrive under a tag that is not
  // live belong to a flushed pass and are dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_valid_q <= 1'b0;
    end else begin
      drain_valid_q <= acqcorr_acqctl_drain.valid && !pass_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (acqcorr_acqctl_drain.valid) begin
      drain_tag_q    <= acqcorr_acqctl_drain.pass_tag;
      drain_lane_q   <= acqcorr_acqctl_drain.lane;
      drain_last_q   <= acqcorr_acqctl_drain.last;
      drain_energy_q <= acqcorr_acqctl_drain.energy;
      drain_segment_q <= acqcorr_acqctl_drain.checkpoint;
    end
  end

  assign drain_entry = tag_entry_q[drain_tag_q];
  assign drain_live = live_q[drain_tag_q];
  assign drain_take = drain_valid_q && (drain_last_q || drain_entry.every_checkpoint) && drain_live && !pass_flush;
  assign drain_checkpoint_end = drain_take && drain_lane_q == (!drain_entry.centred && drain_entry.block == LAST_BLOCK ?
      LAST_LANE_OF_LAST_BLOCK : LAST_LANE);
  assign drain_pass_end = drain_checkpoint_end && drain_last_q;
  assign drain_bin_end = drain_pass_end && (drain_entry.centred || drain_entry.block == LAST_BLOCK);

  assign drain_centred_sum = (ACQ_PHASE_W + 1)'(drain_entry.base) + (ACQ_PHASE_W + 1)'(drain_lane_q);
  assign drain_phase = !drain_entry.centred ? {drain_entry.block, drain_lane_q}
      : drain_centred_sum >= PHASE_WRAP ? ACQ_PHASE_W'(drain_centred_sum - PHASE_WRAP)
      : ACQ_PHASE_W'(drain_centred_sum);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_valid_q <= 1'b0;
    end else begin
      cell_valid_q <= drain_take;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_take) begin
      cell_q <= '{phase: drain_phase, bin: drain_entry.bin, energy: drain_energy_q};
      cell_checkpoint_end_q <= drain_checkpoint_end;
      cell_bin_end_q <= drain_bin_end;
      cell_segments_q <= drain_segment_q + 1'b1;
      cell_final_q <= drain_pass_end && drain_entry.final_pass;
    end
  end

  assign cell_valid          = cell_valid_q;
  assign cell_data           = cell_q;
  assign cell_checkpoint_end = cell_checkpoint_end_q;
  assign cell_bin_end        = cell_bin_end_q;
  assign cell_segments       = cell_segments_q;
  assign cell_final          = cell_final_q;

endmodule
