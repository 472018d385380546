// =============================================================================
// mnm_acqcorr_drain.sv : lane energies and noncoherent accumulation
// =============================================================================

module mnm_acqcorr_drain
  import mnm_pkg::*;
  import mnm_acqcorr_pkg::*;
#(
    parameter int unsigned LANES = ACQ_LANES
) (
    input  logic                      acq_clk,
    input  logic                      acq_rst_n,
    input  logic          [LANES-1:0] lane_done,
    input  lane_sum_t                 lane_sum                 [LANES],
    input  segment_meta_t             segment_meta,
    input  logic                      acqctl_acqcorr_abort,
    input  logic          [ TAGS-1:0] acqctl_acqcorr_abort_mask,
    output acq_drain_t                acqcorr_acqctl_drain,
    output logic                      drain_busy
);

  localparam int unsigned STAGES = 8;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam logic [ACQ_ENERGY_W-1:0] ENERGY_MAX = '1;

  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [LANE_W-1:0]    lane;
    logic [SEGMENT_W-1:0] segment;
    logic                 first;
    logic                 checkpoint;
    logic                 last;
    logic [SHIFT_W-1:0]   energy_shift;
  } drain_info_t;

  // ---------------------------------------------------------------------------
  // Lane capture
  // ---------------------------------------------------------------------------
  logic                       any_done;
  lane_sum_t                  capture_sum;
  segment_meta_t              sweep_meta_q;
  segment_meta_t              capture_meta;
  logic          [LANE_W-1:0] next_lane_q;
  logic          [LANE_W-1:0] capture_lane;
  logic                       capture_masked;

  logic          [STAGES-1:0] valid_q;
  logic          [STAGES-2:0] stage_kill;
  drain_info_t                info_q         [STAGES];

  assign any_done = |lane_done;

  // Lanes other than the one ending hold zero, so a wide OR selects it.
  // The OR is taken a whole word at a time, which simulates far faster than
  // one bit at a time and gives the same gates.
  always_comb begin
    capture_sum = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      capture_sum = capture_sum | lane_sum[lane];
    end
  end

  // Lane 0 opens a sweep, and the other lanes follow it in order
  assign capture_meta   = lane_done[0] ? segment_meta : sweep_meta_q;
  assign capture_lane   = lane_done[0] ? '0 : next_lane_q;
  assign capture_masked = capture_meta.top_block && 32'(capture_lane) >= FIRST_MASKED_LANE;

  always_ff @(posedge acq_clk or negedge acq_rst_n) begin
    if (!acq_rst_n) begin
      sweep_meta_q <= '0;
      next_lane_q  <= '0;
    end else if (any_done) begin
      sweep_meta_q <= capture_meta;
      next_lane_q  <= capture_lane + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  logic capture_kill;

  assign capture_kill = acqctl_acqcorr_abort && acqctl_acqcorr_abort_mask[capture_meta.tag];

  // The last stage is not killed, so that no input reaches the output. An
  // entry shown in the abort cycle is dropped by the control, which takes
  // no drain entry in a flush cycle.
  for (genvar stage = 0; stage < STAGES - 1; stage++) begin : g_kill
    assign stage_kill[stage] = acqctl_acqcorr_abort && acqctl_acqcorr_abort_mask[info_q[stage].tag];
  end

  always_ff @(posedge acq_clk or negedge acq_rst_n) begin
    if (!acq_rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= any_done && !capture_masked && !capture_kill;
      for (int stage = 1; stage < STAGES; stage++) begin
        valid_q[stage] <= valid_q[stage-1] && !stage_kill[stage-1];
      end
    end
  end

  always_ff @(posedge acq_clk) begin
    if (any_done) begin
      info_q[0] <= '{
          tag: capture_meta.tag,
          lane: capture_lane,
          segment: capture_meta.segment,
          first: capture_meta.first,
          checkpoint: capture_meta.checkpoint,
          last: capture_meta.last,
          energy_shift: capture_meta.energy_shift
      };
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        info_q[stage] <= info_q[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Squares
  // ---------------------------------------------------------------------------
  lane_acc_t                  sum_i_q;
  lane_acc_t                  sum_q_q;
  logic      [ACQ_LANE_W-1:0] mag_i_q;
  logic      [ACQ_LANE_W-1:0] mag_q_q;
  logic      [  2*HALF_W-1:0] high_i_q;
  logic      [  2*HALF_W-1:0] cross_i_q;
  logic      [  2*HALF_W-1:0] low_i_q;
  logic      [  2*HALF_W-1:0] high_q_q;
  logic      [  2*HALF_W-1:0] cross_q_q;
  logic      [  2*HALF_W-1:0] low_q_q;
  logic      [  SQUARE_W-1:0] square_i_q;
  logic      [  SQUARE_W-1:0] square_q_q;
  logic      [   POWER_W-1:0] power_q;

  always_ff @(posedge acq_clk) begin
    // Stage 0
    if (any_done) begin
      sum_i_q <= capture_sum.sum_i;
      sum_q_q <= capture_sum.sum_q;
    end

    // Stage 1
    if (valid_q[0]) begin
      mag_i_q <= sum_i_q < 0 ? ACQ_LANE_W'(-sum_i_q) : ACQ_LANE_W'(sum_i_q);
      mag_q_q <= sum_q_q < 0 ? ACQ_LANE_W'(-sum_q_q) : ACQ_LANE_W'(sum_q_q);
    end

    // Stage 2, partial products of the high and low halves
    if (valid_q[1]) begin
      high_i_q  <= mag_i_q[ACQ_LANE_W-1:HALF_W] * mag_i_q[ACQ_LANE_W-1:HALF_W];
      cross_i_q <= mag_i_q[ACQ_LANE_W-1:HALF_W] * mag_i_q[HALF_W-1:0];
      low_i_q   <= mag_i_q[HALF_W-1:0] * mag_i_q[HALF_W-1:0];
      high_q_q  <= mag_q_q[ACQ_LANE_W-1:HALF_W] * mag_q_q[ACQ_LANE_W-1:HALF_W];
      cross_q_q <= mag_q_q[ACQ_LANE_W-1:HALF_W] * mag_q_q[HALF_W-1:0];
      low_q_q   <= mag_q_q[HALF_W-1:0] * mag_q_q[HALF_W-1:0];
    end

    // Stage 3
    if (valid_q[2]) begin
      square_i_q <= (SQUARE_W'(high_i_q) << (2 * HALF_W)) + (SQUARE_W'(cross_i_q) << (HALF_W + 1))
          + SQUARE_W'(low_i_q);
      square_q_q <= (SQUARE_W'(high_q_q) << (2 * HALF_W)) + (SQUARE_W'(cross_q_q) << (HALF_W + 1))
          + SQUARE_W'(low_q_q);
    end

    // Stage 4
    if (valid_q[3]) begin
      power_q <= POWER_W'(square_i_q) + POWER_W'(square_q_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Shift and saturate
  // ---------------------------------------------------------------------------
  logic [     POWER_W-1:0] power_shifted;
  logic [ACQ_ENERGY_W-1:0] energy_q;
  logic [ACQ_ENERGY_W-1:0] energy_hold_q;
  logic [ACQ_ENERGY_W-1:0] stored_q;
  logic [  ACQ_ENERGY_W:0] total_sum;
  logic [ACQ_ENERGY_W-1:0] total_q;

  assign power_shifted = power_q >> info_q[4].energy_shift;

  always_ff @(posedge acq_clk) begin
    // Stage 5
    if (valid_q[4]) begin
      energy_q <= power_shifted[POWER_W-1:ACQ_ENERGY_W] != '0 ? ENERGY_MAX
                  : power_shifted[ACQ_ENERGY_W-1:0];
    end

    // Stage 6
    if (valid_q[5]) begin
      energy_hold_q <= energy_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Noncoherent memory
  // ---------------------------------------------------------------------------
  // Lanes end one per cycle at consecutive addresses and a lane ends again
  // at least 256 cycles later, so the read never meets a pending write.
  logic [ACQ_ENERGY_W-1:0] ram_rd_data;
  logic                    ram_rd_en;
  logic                    ram_wr_en;

  assign ram_rd_en = valid_q[4] && !info_q[4].first;
  assign ram_wr_en = valid_q[7];

  mnm_ram_2p #(
      .DEPTH(LANES),
      .WIDTH(ACQ_ENERGY_W)
  ) u_noncoherent (
      .clk    (acq_clk),
      .rd_en  (ram_rd_en),
      .rd_addr(info_q[4].lane),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(info_q[7].lane),
      .wr_data(total_q)
  );

  assign total_sum = {1'b0, stored_q} + {1'b0, energy_hold_q};

  always_ff @(posedge acq_clk) begin
    // Stage 6, memory word registered before the add
    if (valid_q[5] && !info_q[5].first) begin
      stored_q <= ram_rd_data;
    end

    // Stage 7
    if (valid_q[6]) begin
      if (info_q[6].first) begin
        total_q <= energy_hold_q;
      end else begin
        total_q <= total_sum[ACQ_ENERGY_W] ? ENERGY_MAX : total_sum[ACQ_ENERGY_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  logic drain_valid;

  assign drain_valid = valid_q[7] && info_q[7].checkpoint;

  always_comb begin
    acqcorr_acqctl_drain = '0;
    acqcorr_acqctl_drain.valid = drain_valid;
    if (valid_q[7]) begin
      acqcorr_acqctl_drain.pass_tag   = info_q[7].tag;
      acqcorr_acqctl_drain.lane       = 8'(info_q[7].lane);
      acqcorr_acqctl_drain.checkpoint = info_q[7].segment;
      acqcorr_acqctl_drain.last       = info_q[7].last;
      acqcorr_acqctl_drain.energy     = total_q;
    end
  end

  assign drain_busy = any_done || valid_q != '0;

endmodule
