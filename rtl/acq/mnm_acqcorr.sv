// =============================================================================
// mnm_acqcorr.sv : systolic acquisition correlator
// =============================================================================

module mnm_acqcorr
  import mnm_pkg::*;
  import mnm_acqcorr_pkg::*;
#(
    parameter int unsigned LANES = ACQ_LANES
) (
    input  logic                  acq_clk,
    input  logic                  acq_rst_n,
    input  acq_pass_t             acqctl_acqcorr_pass,
    output logic                  acqcorr_acqctl_pass_ready,
    input  logic                  acqctl_acqcorr_abort,
    input  logic           [15:0] acqctl_acqcorr_abort_mask,
    input  replay_sample_t        snap_acqcorr_sample,
    output logic                  acqcorr_snap_ready,
    output acq_drain_t            acqcorr_acqctl_drain,
    output logic                  acqcorr_acqctl_idle
);

  // ---------------------------------------------------------------------------
  // Lane count
  // ---------------------------------------------------------------------------
  // A line stays in use until its last sample has passed the last lane. The
  // count includes the shift from the input register into lane 0.
  localparam int unsigned GROUP_LANES = LANES / LANE_GROUPS;
  localparam int unsigned TAIL_W = $clog2(LANES + 2);
  localparam int unsigned TAIL_START = LANES + 1;

  // Fewer lanes serve layout and unit tests only. Each block pass then tests
  // the first LANES phases of its 256, and no lane is masked.
  localparam bit LANES_LEGAL = LANES >= LANE_GROUPS && LANES <= ACQ_LANES
      && (LANES & (LANES - 1)) == 0;

  if (!LANES_LEGAL) begin : g_lanes_illegal
    $error(
        "mnm_acqcorr: LANES is %0d, not a power of two from %0d to %0d",
        LANES,
        LANE_GROUPS,
        ACQ_LANES
    );
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                                      pass_ready_q;
  logic                                      latest_sel_q;
  logic                                      held_valid_q;
  held_desc_t                                held_q;

  logic                                      active_valid_q;
  logic                                      active_started_q;
  pass_desc_t                                active_q;
  logic                                      active_line_q;
  nco_words_t                                theta_q;
  logic          [ACQ_SEG_W-1:0]             sample_left_q;
  logic          [SEGMENT_W-1:0]             segment_index_q;
  logic          [SEGMENT_W-1:0]             checkpoint_left_q;
  logic                                      segment_first_q;

  logic          [    LINES-1:0][ TAG_W-1:0] line_tag_q;
  logic          [    LINES-1:0][TAIL_W-1:0] tail_q;

  logic                                      in_valid_q;
  entry_data_t                               in_data_q;
  // One flop drives the shift enable of every lane. Copies per lane group
  // are merged by synthesis, so the fan-out is left to the buffer tree.
  logic                                      shift_q;
  segment_meta_t                             segment_meta_q;

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  logic                                      held_kill;
  logic                                      active_kill;
  logic                                      transfer_kill;
  logic          [    LINES-1:0]             line_kill;

  assign held_kill = acqctl_acqcorr_abort && acqctl_acqcorr_abort_mask[held_q.tag];
  assign active_kill = acqctl_acqcorr_abort && acqctl_acqcorr_abort_mask[active_q.tag];
  assign transfer_kill = acqctl_acqcorr_abort
      && acqctl_acqcorr_abort_mask[acqctl_acqcorr_pass.pass_tag];

  for (genvar line = 0; line < LINES; line++) begin : g_line_kill
    assign line_kill[line] = acqctl_acqcorr_abort && acqctl_acqcorr_abort_mask[line_tag_q[line]];
  end

  // ---------------------------------------------------------------------------
  // Code store
  // ---------------------------------------------------------------------------
  logic                               fill_start;
  logic                               fill_cancel;
  logic                               fill_busy;
  logic                               fill_sel;
  logic [     CHIP_W-1:0]             fill_g2;
  logic [  CODE_REGS-1:0]             code_full;
  logic [  CODE_REGS-1:0][CHIP_W-1:0] code_g2;
  logic [      LINES-1:0]             line_load;
  logic [      LINES-1:0]             line_code_sel;
  logic [LANE_GROUPS-1:0][ LINES-1:0] group_chip;

  logic                               active_ready;
  logic                               held_ready;
  logic                               active_filling;
  logic                               held_filling;
  logic                               active_wants;
  logic                               held_wants;
  logic                               request_sel;
  logic [     CHIP_W-1:0]             request_g2;
  logic [  CODE_REGS-1:0]             code_in_use;
  logic [      LINES-1:0]             line_busy;
  logic                               midpass;
  logic                               fill_keep;

  assign midpass = active_valid_q && active_started_q;

  for (genvar line = 0; line < LINES; line++) begin : g_line_busy
    assign line_busy[line] = (midpass && active_line_q == line) || tail_q[line] > TAIL_W'(1);
  end

  for (genvar code_reg = 0; code_reg < CODE_REGS; code_reg++) begin : g_in_use
    assign code_in_use[code_reg] = (line_busy[0] && line_code_sel[0] == code_reg)
        || (line_busy[1] && line_code_sel[1] == code_reg);
  end

  // A pass is ready when its register holds its own code
  assign active_ready = code_full[active_q.code_sel]
      && code_g2[active_q.code_sel] == active_q.g2_init;
  assign held_ready = code_full[held_q.code_sel] && code_g2[held_q.code_sel] == held_q.g2_init;
  assign active_filling = fill_busy && fill_sel == active_q.code_sel && fill_g2 == active_q.g2_init;
  assign held_filling = fill_busy && fill_sel == held_q.code_sel && fill_g2 == held_q.g2_init;

  assign active_wants = active_valid_q && !active_started_q && !active_ready && !active_filling;
  assign held_wants = held_valid_q && !held_ready && !held_filling;
  assign request_sel = active_wants ? active_q.code_sel : held_q.code_sel;
  assign request_g2 = active_wants ? active_q.g2_init : held_q.g2_init;

  // The held pass may not overwrite the code of a waiting active pass
  assign fill_start = (active_wants || held_wants) && !fill_busy && !acqctl_acqcorr_abort
      && !code_in_use[request_sel]
      && !(!active_wants && active_valid_q && active_ready && active_q.code_sel == request_sel);

  assign fill_keep = (active_valid_q && !active_kill && active_filling)
      || (held_valid_q && !held_kill && held_filling);
  assign fill_cancel = acqctl_acqcorr_abort && fill_busy && !fill_keep;

  mnm_acqcorr_code u_code (
      .acq_clk       (acq_clk),
      .acq_rst_n     (acq_rst_n),
      .fill_start    (fill_start),
      .fill_start_sel(request_sel),
      .fill_start_g2 (request_g2),
      .fill_cancel   (fill_cancel),
      .fill_busy     (fill_busy),
      .fill_sel      (fill_sel),
      .fill_g2       (fill_g2),
      .code_full     (code_full),
      .code_g2       (code_g2),
      .line_load     (line_load),
      .line_load_sel (active_q.code_sel),
      .line_load_base(active_q.code_base),
      .line_shift    (shift_q),
      .line_code_sel (line_code_sel),
      .group_shift   ({LANE_GROUPS{shift_q}}),
      .group_chip    (group_chip)
  );

  // ---------------------------------------------------------------------------
  // Descriptors
  // ---------------------------------------------------------------------------
  logic transfer;
  logic transfer_keep;
  logic transfer_sel;
  logic promote;
  logic held_valid_next;
  logic finish;

  // Fold NCO words, D + l x fold_step
  // The words are formed from the held descriptor as it is promoted, where
  // the adders have a whole cycle. On the descriptor input they would have
  // only the half period that the port rule leaves the unit.
  nco_words_t promote_doppler;
  logic [FOLD_NCOS-1:0] promote_nco_on;
  logic [NCO_W-1:0] fold_step_twice;

  assign fold_step_twice = held_q.fold_step << 1;
  assign promote_doppler[0] = held_q.doppler;
  assign promote_doppler[1] = held_q.doppler + held_q.fold_step;
  assign promote_doppler[2] = held_q.doppler + fold_step_twice;
  assign promote_doppler[3] = held_q.doppler + fold_step_twice + held_q.fold_step;

  assign promote_nco_on = {held_q.fold == 2'd3, held_q.fold >= 2'd2, held_q.fold != 2'd0, 1'b1};

  assign transfer = acqctl_acqcorr_pass.valid && pass_ready_q;
  assign transfer_keep = transfer && !transfer_kill;
  assign transfer_sel = acqctl_acqcorr_pass.new_code ? !latest_sel_q : latest_sel_q;
  assign promote = held_valid_q && !held_kill && (!active_valid_q || active_kill || finish);
  assign held_valid_next = transfer_keep || (held_valid_q && !promote && !held_kill);

  always_ff @(posedge acq_clk or negedge acq_rst_n) begin
    if (!acq_rst_n) begin
      pass_ready_q <= 1'b0;
      held_valid_q <= 1'b0;
      latest_sel_q <= 1'b0;
    end else begin
      pass_ready_q <= !held_valid_next;
      held_valid_q <= held_valid_next;
      if (transfer_keep) begin
        latest_sel_q <= transfer_sel;
      end
    end
  end

  always_ff @(posedge acq_clk) begin
    if (transfer_keep) begin
      held_q <= '{
          tag: acqctl_acqcorr_pass.pass_tag,
          doppler: acqctl_acqcorr_pass.doppler,
          fold_step: acqctl_acqcorr_pass.fold_step,
          fold: acqctl_acqcorr_pass.fold,
          code_block: acqctl_acqcorr_pass.code_block,
          code_base: acqctl_acqcorr_pass.code_base,
          g2_init: acqctl_acqcorr_pass.g2_init,
          code_sel: transfer_sel,
          segment_length: acqctl_acqcorr_pass.segment_length,
          segment_count: acqctl_acqcorr_pass.segment_count,
          checkpoint_spacing: acqctl_acqcorr_pass.checkpoint_spacing,
          energy_shift: acqctl_acqcorr_pass.energy_shift
      };
    end
  end

  assign acqcorr_acqctl_pass_ready = pass_ready_q;

  // ---------------------------------------------------------------------------
  // Sample intake
  // ---------------------------------------------------------------------------
  logic             start_ok;
  logic             sample_ready;
  logic             accept;
  logic             start;
  logic             start_line;
  logic             sample_line;
  logic             segment_end;
  logic             last_segment;
  logic             pass_end;
  logic             checkpoint;
  logic             flush;
  logic             shift;
  logic [LINES-1:0] line_free;

  // A line can be reloaded while its last sample still waits in the last lane,
  // because the chip for that lane is already registered
  for (genvar line = 0; line < LINES; line++) begin : g_line_free
    assign line_free[line] = !(midpass && active_line_q == line) && tail_q[line] <= TAIL_W'(1);
  end

  // Ready leaves out the abort so that it comes from flops alone. The
  // snapshot unit ignores ready while its flush strobe is high, and that
  // strobe comes with every abort, so neither side takes a sample then.
  assign start_ok = active_ready && line_free != '0;
  assign sample_ready = active_valid_q && (active_started_q || start_ok);
  assign accept = sample_ready && snap_acqcorr_sample.valid && !acqctl_acqcorr_abort;
  assign start = accept && !active_started_q;
  assign start_line = !line_free[0];
  assign sample_line = active_started_q ? active_line_q : start_line;
  assign segment_end = sample_left_q == ACQ_SEG_W'(1);
  assign last_segment = segment_index_q == active_q.segment_count - 1'b1;
  assign pass_end = segment_end && last_segment;
  assign finish = accept && pass_end;
  assign checkpoint = pass_end
      || (active_q.checkpoint_spacing != '0 && checkpoint_left_q == SEGMENT_W'(1));

  // Bubbles may enter only between passes, where they cannot split a pass
  assign flush = !midpass && tail_q != '0 && !acqctl_acqcorr_abort;
  assign shift = accept || flush;

  assign acqcorr_snap_ready = sample_ready;

  // The sample and checkpoint counters load the descriptor fields unchanged
  // and end at 1. A reload of the field minus one lets synthesis share one
  // subtractor between reload and count, and the abort then reaches its carry
  // chain through the promote select.
  always_ff @(posedge acq_clk or negedge acq_rst_n) begin
    if (!acq_rst_n) begin
      active_valid_q    <= 1'b0;
      active_started_q  <= 1'b0;
      active_line_q     <= 1'b0;
      theta_q           <= '0;
      sample_left_q     <= '0;
      segment_index_q   <= '0;
      checkpoint_left_q <= '0;
      segment_first_q   <= 1'b0;
    end else if (promote) begin
      active_valid_q    <= 1'b1;
      active_started_q  <= 1'b0;
      theta_q           <= '0;
      sample_left_q     <= held_q.segment_length;
      segment_index_q   <= '0;
      checkpoint_left_q <= held_q.checkpoint_spacing;
      segment_first_q   <= 1'b1;
    end else if (finish || active_kill) begin
      active_valid_q   <= 1'b0;
      active_started_q <= 1'b0;
    end else if (accept) begin
      active_started_q <= 1'b1;
      active_line_q    <= sample_line;
      for (int unsigned nco = 0; nco < FOLD_NCOS; nco++) begin
        theta_q[nco] <= theta_q[nco] + active_q.doppler[nco];
      end
      segment_first_q <= segment_end;
      if (segment_end) begin
        sample_left_q <= active_q.segment_length;
        segment_index_q <= segment_index_q + 1'b1;
        checkpoint_left_q <= checkpoint_left_q == SEGMENT_W'(1) ? active_q.checkpoint_spacing
                             : checkpoint_left_q - 1'b1;
      end else begin
        sample_left_q <= sample_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge acq_clk) begin
    if (promote) begin
      active_q <= '{
          tag: held_q.tag,
          doppler: promote_doppler,
          nco_on: promote_nco_on,
          code_block: held_q.code_block,
          code_base: held_q.code_base,
          g2_init: held_q.g2_init,
          code_sel: held_q.code_sel,
          segment_length: held_q.segment_length,
          segment_count: held_q.segment_count,
          checkpoint_spacing: held_q.checkpoint_spacing,
          energy_shift: held_q.energy_shift
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Wipeoff
  // ---------------------------------------------------------------------------
  // The wiped sample is s_i x C + s_q x S, with C and S the sums of the cosine
  // and sine values of the NCOs in use. It is formed for all 16 sample values
  // from the theta registers, and the sample input only selects one, because
  // the adders do not fit the half period that the port rule leaves the input.
  // Each NCO term lies within plus and minus 15 and four of them within 60, so
  // every sum is exact in the 7-bit wiped sample.
  localparam int unsigned SAMPLE_VALUES = 2 ** $bits(sample_t);

  wiped_t [    FOLD_NCOS-1:0] cos_value;
  wiped_t [    FOLD_NCOS-1:0] sin_value;
  wiped_t                     cos_sum;
  wiped_t                     sin_sum;
  wiped_t [SAMPLE_VALUES-1:0] wiped_i_table;
  wiped_t [SAMPLE_VALUES-1:0] wiped_q_table;
  wiped_t                     wiped_i;
  wiped_t                     wiped_q;

  for (genvar nco = 0; nco < FOLD_NCOS; nco++) begin : g_wipe
    logic [3:0] phase;

    assign phase = theta_q[nco][NCO_W-1:NCO_W-4];
    assign cos_value[nco] = active_q.nco_on[nco] ? wiped_t'(wipe_cos(phase)) : '0;
    assign sin_value[nco] = active_q.nco_on[nco] ? wiped_t'(wipe_sin(phase)) : '0;
  end

  assign cos_sum = (cos_value[0] + cos_value[1]) + (cos_value[2] + cos_value[3]);
  assign sin_sum = (sin_value[0] + sin_value[1]) + (sin_value[2] + sin_value[3]);

  for (genvar code = 0; code < SAMPLE_VALUES; code++) begin : g_sample_value
    localparam sample_t SAMPLE = sample_t'(code);
    localparam wiped_t SAMPLE_I = sample_level(SAMPLE.i_sign, SAMPLE.i_mag);
    localparam wiped_t SAMPLE_Q = sample_level(SAMPLE.q_sign, SAMPLE.q_mag);

    assign wiped_i_table[code] = SAMPLE_I * cos_sum + SAMPLE_Q * sin_sum;
    assign wiped_q_table[code] = SAMPLE_Q * cos_sum - SAMPLE_I * sin_sum;
  end

  assign wiped_i = wiped_i_table[snap_acqcorr_sample.sample];
  assign wiped_q = wiped_q_table[snap_acqcorr_sample.sample];

  // ---------------------------------------------------------------------------
  // Input stage and shift enables
  // ---------------------------------------------------------------------------
  always_ff @(posedge acq_clk or negedge acq_rst_n) begin
    if (!acq_rst_n) begin
      in_valid_q <= 1'b0;
      shift_q    <= 1'b0;
    end else begin
      in_valid_q <= accept;
      shift_q    <= shift;
    end
  end

  always_ff @(posedge acq_clk) begin
    if (accept) begin
      in_data_q <= '{
          line: sample_line,
          seg_start: segment_first_q,
          seg_end: segment_end,
          wiped_i: wiped_i,
          wiped_q: wiped_q
      };
    end
  end

  always_ff @(posedge acq_clk) begin
    if (accept && segment_end) begin
      segment_meta_q <= '{
          tag: active_q.tag,
          segment: segment_index_q,
          first: segment_index_q == '0,
          checkpoint: checkpoint,
          last: last_segment,
          energy_shift: active_q.energy_shift,
          top_block: active_q.code_block == CODE_BLOCK_W'(ACQ_BLOCKS - 1)
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Line bookkeeping
  // ---------------------------------------------------------------------------
  for (genvar line = 0; line < LINES; line++) begin : g_line
    assign line_load[line] = start && start_line == line;

    always_ff @(posedge acq_clk or negedge acq_rst_n) begin
      if (!acq_rst_n) begin
        line_tag_q[line] <= '0;
        tail_q[line]     <= '0;
      end else begin
        if (line_load[line]) begin
          line_tag_q[line] <= active_q.tag;
        end

        if (finish && sample_line == line) begin
          tail_q[line] <= TAIL_W'(TAIL_START);
        end else if (line_kill[line]) begin
          tail_q[line] <= '0;
        end else if (shift_q && tail_q[line] != '0) begin
          tail_q[line] <= tail_q[line] - 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  entry_t                chain     [LANES+1];
  logic      [LANES-1:0] lane_done;
  lane_sum_t             lane_sum  [  LANES];

  assign chain[0] = '{valid: in_valid_q, data: in_data_q};

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    mnm_acqcorr_lane u_lane (
        .acq_clk  (acq_clk),
        .acq_rst_n(acq_rst_n),
        .shift_en (shift_q),
        .line_kill(line_kill),
        .line_chip(group_chip[lane/GROUP_LANES]),
        .entry_in (chain[lane]),
        .entry_out(chain[lane+1]),
        .lane_done(lane_done[lane]),
        .lane_sum (lane_sum[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Drain
  // ---------------------------------------------------------------------------
  logic drain_busy;

  mnm_acqcorr_drain #(
      .LANES(LANES)
  ) u_drain (
      .acq_clk                  (acq_clk),
      .acq_rst_n                (acq_rst_n),
      .lane_done                (lane_done),
      .lane_sum                 (lane_sum),
      .segment_meta             (segment_meta_q),
      .acqctl_acqcorr_abort     (acqctl_acqcorr_abort),
      .acqctl_acqcorr_abort_mask(acqctl_acqcorr_abort_mask),
      .acqcorr_acqctl_drain     (acqcorr_acqctl_drain),
      .drain_busy               (drain_busy)
  );

  assign acqcorr_acqctl_idle = !held_valid_q && !active_valid_q && !in_valid_q && tail_q == '0
      && !drain_busy && !fill_busy;

endmodule
