// =============================================================================
// mnm_acqctl_step.sv : search steps, peak tests and step results
// =============================================================================

module mnm_acqctl_step
  import mnm_pkg::*;
  import mnm_acqctl_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  acq_mode_e                   start_mode,
    input  logic        [          2:0] start_fold_ratio,
    // The tag, mode and capture flag of the running job are the caller's
    /* verilator lint_off UNUSEDSIGNAL */
    input  acq_job_t                    run_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [    NCO_W-1:0] run_doppler_first,
    input  logic        [  DWELL_W-1:0] run_dwell,
    input  logic                        job_start,
    input  logic                        job_stop,
    input  logic                        cell_valid,
    input  logic                        cell_take,
    input  logic                        cell_checkpoint_end,
    input  logic                        cell_bin_end,
    input  logic        [ACQ_BIN_W-1:0] cell_bin,
    input  logic        [          7:0] cell_segments,
    input  logic                        cell_final,
    input  peak_list_t                  peaks,
    output logic                        step_load,
    output pass_job_t                   step_load_job,
    output logic        [    NCO_W-1:0] step_load_doppler,
    output logic                        step_flush,
    output logic                        step_clear,
    output logic                        step_restore,
    output peak_list_t                  step_restore_peaks,
    output logic                        test_busy,
    output logic                        test_decide,
    output logic                        job_end,
    output acq_status_e                 job_end_status,
    output peak_list_t                  job_end_peaks,
    output step_e                       result_step,
    output logic        [          2:0] result_factor,
    output logic        [          7:0] result_segments,
    output logic        [ACQ_BIN_W-1:0] result_bin,
    output logic        [ACQ_BIN_W-1:0] abort_bin
);

  localparam int unsigned PRODUCT_W = 16 + ACQ_ENERGY_W;
  localparam int unsigned SETUP_CYCLES = 4;
  localparam int unsigned SETUP_W = $clog2(SETUP_CYCLES + 1);

  // Search factors are held as half their value, 4 for factor 8 down to 1
  // for factor 2. A fine step spans 2 x half + 3 bins.
  localparam logic [2:0] HALF_FIRST = 3'd4;
  localparam logic [2:0] HALF_LAST = 3'd1;
  localparam logic [3:0] FINE_EXTRA_BINS = 4'd3;

  // Coarse segments for factors 2, 4, 6 and 8 (2046 / F rounded up)
  localparam logic [ACQ_SEG_W-1:0] SEGMENT_F2 = ACQ_SEG_W'(1023);
  localparam logic [ACQ_SEG_W-1:0] SEGMENT_F4 = ACQ_SEG_W'(512);
  localparam logic [ACQ_SEG_W-1:0] SEGMENT_F6 = ACQ_SEG_W'(341);
  localparam logic [ACQ_SEG_W-1:0] SEGMENT_F8 = ACQ_SEG_W'(256);

  // Quotients by 6, 341 and 1023 by multiplication, exact over the ranges
  // that accepted jobs reach (bins up to 242, dwells up to 41,470)
  localparam int unsigned DIV6_MUL = 171;
  localparam int unsigned DIV6_SHIFT = 10;
  localparam int unsigned DIV341_MUL = 49201;
  localparam int unsigned DIV341_SHIFT = 24;
  localparam int unsigned DIV1023_MUL = 65601;
  localparam int unsigned DIV1023_SHIFT = 26;

  typedef enum logic [1:0] {
    PHASE_IDLE  = 2'd0,
    PHASE_SETUP = 2'd1,
    PHASE_RUN   = 2'd2
  } phase_e;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  phase_e                     phase_q;
  acq_mode_e                  mode_q;
  step_e                      step_q;
  logic       [          2:0] half_q;
  logic       [          2:0] next_half_q;
  logic       [  SETUP_W-1:0] setup_wait_q;
  logic       [          7:0] coarse_segments_q;

  // Configuration of the coarse factor in next_half_q, or of the fold
  logic       [ACQ_BIN_W-1:0] setup_bins_q;
  logic       [ACQ_SEG_W-1:0] setup_segment_q;
  logic       [          7:0] setup_count_q;
  logic       [    NCO_W-1:0] setup_half_step_q;
  logic       [    NCO_W-1:0] setup_margin_step_q;
  logic       [ACQ_BIN_W-1:0] setup_span_q;
  logic       [  DWELL_W-1:0] setup_dwell_q;
  logic       [    NCO_W-1:0] setup_bin_step_q;
  logic       [    NCO_W-1:0] setup_first_q;
  logic       [    NCO_W-1:0] setup_fine_base_q;

  // Coarse step in use
  logic       [ACQ_BIN_W-1:0] coarse_bins_q;
  logic       [ACQ_BIN_W-1:0] coarse_last_bin_q;
  logic       [ACQ_SEG_W-1:0] coarse_segment_q;
  logic       [    NCO_W-1:0] coarse_bin_step_q;
  logic       [    NCO_W-1:0] coarse_second_q;
  logic       [    NCO_W-1:0] coarse_fine_base_q;
  logic       [ACQ_BIN_W-1:0] coarse_winner_q;

  // Extension of a passed coarse step
  logic                       extend_q;
  logic                       extend_next_q;
  logic       [    NCO_W-1:0] extend_doppler_q;
  logic       [  DWELL_W-1:0] extend_dwell_q;

  // Fold group in resolution
  logic       [ACQ_BIN_W-1:0] group_q;

  // Test pipeline
  logic                       test_now;
  logic       [          7:0] cell_segments_q;
  logic       [ACQ_BIN_W-1:0] cell_bin_q;
  logic                       test_q;
  logic                       test_last_q;
  logic                       decide_q;
  logic                       decide_last_q;
  peak_list_t                 test_peaks_q;
  logic                       passed_q;
  logic       [    NCO_W-1:0] next_doppler_q;
  logic       [ACQ_BIN_W-1:0] next_bins_q;
  logic                       passed;
  logic                       two_step;
  logic                       fold;
  logic                       coarse;
  logic                       second;
  logic                       enter_first;
  logic                       enter_coarse_next;
  logic                       enter_extension;
  logic                       enter_fine;
  logic                       enter_resolution;

  assign two_step = phase_q != PHASE_IDLE && mode_q == ACQ_MODE_TWO_STEP;
  assign fold = phase_q != PHASE_IDLE && mode_q == ACQ_MODE_FOLD;
  assign coarse = two_step && step_q == STEP_FIRST;
  assign second = step_q == STEP_SECOND;

  // ---------------------------------------------------------------------------
  // Step configuration
  // ---------------------------------------------------------------------------
  // The configuration is computed over SETUP_CYCLES cycles from the running
  // job and next_half_q, both held steady meanwhile. Each coarse step starts
  // the setup of the next factor, which is ready long before a failed test
  // can need it.
  logic [ACQ_BIN_W:0] bins_rounded;
  logic [DWELL_W:0] dwell_f2;
  logic [DWELL_W:0] dwell_f4;
  logic [DWELL_W:0] dwell_f6;
  logic [DWELL_W:0] dwell_f8;
  logic [ACQ_BIN_W-1:0] setup_bins;
  logic [ACQ_SEG_W-1:0] setup_segment;
  logic [7:0] setup_count;
  logic setup_enable;
  logic [1:0] fold_shift;

  assign bins_rounded = (ACQ_BIN_W + 1)'(run_job.bin_count) - 1'b1 + (ACQ_BIN_W + 1)'(next_half_q);
  assign dwell_f2 = (DWELL_W + 1)'(run_dwell) + (DWELL_W + 1)'(SEGMENT_F2 - 1'b1);
  assign dwell_f4 = (DWELL_W + 1)'(run_dwell) + (DWELL_W + 1)'(SEGMENT_F4 - 1'b1);
  assign dwell_f6 = (DWELL_W + 1)'(run_dwell) + (DWELL_W + 1)'(SEGMENT_F6 - 1'b1);
  assign dwell_f8 = (DWELL_W + 1)'(run_dwell) + (DWELL_W + 1)'(SEGMENT_F8 - 1'b1);
  assign fold_shift = run_job.fold_ratio == 3'd4 ? 2'd2 : 2'd1;

  // Bins, segment length and segment count of each factor
  always_comb begin
    unique case (next_half_q)
      3'd4: begin
        setup_bins    = ACQ_BIN_W'(bins_rounded >> 3) + ACQ_BIN_W'(2);
        setup_segment = SEGMENT_F8;
        setup_count   = 8'(dwell_f8 >> 8);
      end
      3'd3: begin
        setup_bins    = ACQ_BIN_W'((bins_rounded * DIV6_MUL) >> DIV6_SHIFT) + ACQ_BIN_W'(2);
        setup_segment = SEGMENT_F6;
        setup_count   = 8'((dwell_f6 * DIV341_MUL) >> DIV341_SHIFT);
      end
      3'd2: begin
        setup_bins    = ACQ_BIN_W'(bins_rounded >> 2) + ACQ_BIN_W'(2);
        setup_segment = SEGMENT_F4;
        setup_count   = 8'(dwell_f4 >> 9);
      end
      default: begin
        setup_bins    = ACQ_BIN_W'(bins_rounded >> 1) + ACQ_BIN_W'(2);
        setup_segment = SEGMENT_F2;
        setup_count   = 8'((dwell_f2 * DIV1023_MUL) >> DIV1023_SHIFT);
      end
    endcase
  end

  assign setup_enable = setup_wait_q != '0;

  always_ff @(posedge clk) begin
    if (setup_enable) begin
      // Stage 1
      setup_bins_q        <= setup_bins;
      setup_segment_q     <= setup_segment;
      setup_count_q       <= setup_count;
      setup_half_step_q   <= run_job.doppler_step * NCO_W'(next_half_q);
      setup_margin_step_q <= run_job.doppler_step * NCO_W'(next_half_q + 1'b1);

      // Stage 2
      setup_span_q        <= ACQ_BIN_W'((setup_bins_q - 1'b1) * ACQ_BIN_W'(next_half_q));
      setup_dwell_q       <= DWELL_W'(setup_segment_q * ACQ_SEG_W'(setup_count_q));

      // Stage 3
      setup_first_q       <= run_job.doppler_centre - run_job.doppler_step * NCO_W'(setup_span_q);

      // Stage 4
      setup_fine_base_q   <= setup_first_q - setup_margin_step_q;

      if (mode_q == ACQ_MODE_FOLD) begin
        setup_bins_q     <= ACQ_BIN_W'(((ACQ_BIN_W + 2)'(run_job.bin_count) + (ACQ_BIN_W + 2)'(run_job.fold_ratio)
            - 1'b1) >> fold_shift);
        setup_bin_step_q <= run_job.doppler_step << fold_shift;
      end else begin
        setup_bin_step_q <= setup_half_step_q << 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test pipeline
  // ---------------------------------------------------------------------------
  // A coarse step is tested after every checkpoint, its extension after
  // each bin and every other step after its last cell. The list is copied
  // in the cycle after the cell, before a later cell can change it.
  logic test_point;

  assign test_point = extend_q ? cell_bin_end : coarse ? cell_checkpoint_end : cell_final;
  assign test_now   = cell_take && test_point;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_q   <= 1'b0;
      decide_q <= 1'b0;
    end else begin
      test_q   <= test_now && !job_stop;
      decide_q <= test_q && !job_stop;
    end
  end

  always_ff @(posedge clk) begin
    if (test_now) begin
      test_last_q <= cell_final;
    end
    if (test_q) begin
      decide_last_q <= test_last_q;
    end
  end

  // Whether the first peak lies in the newest bin, below the last
  always_ff @(posedge clk) begin
    if (test_q) begin
      extend_next_q <= peaks[0].valid && peaks[0].bin == cell_bin_q && cell_bin_q != coarse_last_bin_q;
    end
  end

  always_ff @(posedge clk) begin
    logic [ACQ_ENERGY_W-1:0] e1;
    logic [ACQ_ENERGY_W-1:0] ek;
    logic [PRODUCT_W:0] margin;
    logic [NCO_W-1:0] coarse_offset;
    logic use_fine;
    if (test_q) begin
      use_fine = (two_step || fold) && second;
      e1 = peaks[0].valid ? peaks[0].energy : '0;
      if (use_fine) begin
        ek = peaks[2].valid ? peaks[2].energy : '0;
      end else begin
        ek = peaks[ACQ_PEAKS-1].valid ? peaks[ACQ_PEAKS-1].energy : '0;
      end
      test_peaks_q <= peaks;

      // The test is decided here, a cycle before it acts, so that the step
      // entries and the flush strobes leaving the unit start at a flop. The
      // product is subtracted in the same sum as E1 x 256 and the sign read.
      // No test passes on an all-zero list.
      margin = (PRODUCT_W + 1)'({e1, 8'h00})
          - (PRODUCT_W + 1)'(use_fine ? run_job.threshold_fine : run_job.threshold_coarse) * (PRODUCT_W + 1)'(ek);
      passed_q <= !margin[PRODUCT_W] && peaks[0].valid && peaks[0].energy != '0;

      // Start of the step that a passing test opens. An extension opens
      // only when the first peak lies in the newest bin, so its first bin
      // follows that of the first peak.
      coarse_offset = coarse_bin_step_q * NCO_W'(peaks[0].bin);
      if (fold) begin
        next_doppler_q <= run_doppler_first + setup_bin_step_q * NCO_W'(peaks[0].bin);
      end else begin
        next_doppler_q <= coarse_fine_base_q + coarse_offset;
      end
      extend_doppler_q <= coarse_second_q + coarse_offset;
      extend_dwell_q <= DWELL_W'(coarse_segment_q * ACQ_SEG_W'(cell_segments_q));
      next_bins_q <= ACQ_BIN_W'((ACQ_BIN_W + 2)'(run_job.bin_count)
          - ((ACQ_BIN_W + 2)'(peaks[0].bin) << fold_shift));
    end
  end

  assign passed = passed_q;

  // The abort waits on a test from the cell onwards, judged before the
  // flush gating of the cell to avoid a loop through the abort
  assign test_busy = (cell_valid && test_point) || test_q || decide_q;
  assign test_decide = decide_q;

  // ---------------------------------------------------------------------------
  // Step sequence
  // ---------------------------------------------------------------------------
  assign enter_first = phase_q == PHASE_SETUP && setup_wait_q == '0 && !job_stop;
  // A passing coarse test extends the step while the first peak stays in
  // the newest bin. Tests in the extension only check where the peak is.
  assign enter_extension = decide_q && coarse && !extend_q && passed && extend_next_q;
  assign enter_fine = decide_q && coarse && (passed || extend_q) && !extend_next_q;
  assign enter_coarse_next = decide_q && two_step && decide_last_q && !extend_q && !(coarse && passed)
      && !(second && passed) && half_q > HALF_LAST;
  assign enter_resolution = decide_q && fold && !second && passed;

  assign job_end = decide_q && !extend_q && !enter_extension && !enter_fine && !enter_coarse_next
      && !enter_resolution && (!coarse || decide_last_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q           <= PHASE_IDLE;
      mode_q            <= ACQ_MODE_EXHAUSTIVE;
      step_q            <= STEP_SEARCH;
      half_q            <= '0;
      next_half_q       <= '0;
      setup_wait_q      <= '0;
      coarse_segments_q <= '0;
      extend_q          <= 1'b0;
    end else begin
      if (setup_wait_q != '0) begin
        setup_wait_q <= setup_wait_q - 1'b1;
      end

      if (job_stop || job_end) begin
        phase_q <= PHASE_IDLE;
      end else if (job_start) begin
        phase_q           <= PHASE_SETUP;
        mode_q            <= start_mode;
        step_q            <= STEP_FIRST;
        half_q            <= start_mode == ACQ_MODE_FOLD ? start_fold_ratio >> 1 : HALF_FIRST;
        next_half_q       <= start_mode == ACQ_MODE_FOLD ? start_fold_ratio >> 1 : HALF_FIRST;
        setup_wait_q      <= SETUP_W'(SETUP_CYCLES);
        coarse_segments_q <= '0;
      end else if (enter_first || enter_coarse_next) begin
        phase_q <= PHASE_RUN;
        step_q  <= STEP_FIRST;
        half_q  <= next_half_q;
        if (mode_q == ACQ_MODE_TWO_STEP && next_half_q > HALF_LAST) begin
          next_half_q  <= next_half_q - 1'b1;
          setup_wait_q <= SETUP_W'(SETUP_CYCLES);
        end
      end else if (enter_fine || enter_resolution) begin
        step_q <= STEP_SECOND;
      end

      if (test_q && coarse && !extend_q) begin
        coarse_segments_q <= cell_segments_q;
      end

      if (enter_extension) begin
        extend_q <= 1'b1;
      end else if (enter_fine || job_stop || job_start) begin
        extend_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (test_now) begin
      cell_segments_q <= cell_segments;
      cell_bin_q      <= cell_bin;
    end
  end

  always_ff @(posedge clk) begin
    if (enter_first || enter_coarse_next) begin
      coarse_bins_q      <= setup_bins_q;
      coarse_last_bin_q  <= setup_bins_q - 1'b1;
      coarse_segment_q   <= setup_segment_q;
      coarse_bin_step_q  <= setup_bin_step_q;
      coarse_second_q    <= setup_first_q + setup_bin_step_q;
      coarse_fine_base_q <= setup_fine_base_q;
    end
    if (enter_fine) begin
      coarse_winner_q <= test_peaks_q[0].bin;
    end
    if (enter_resolution) begin
      group_q <= test_peaks_q[0].bin;
    end
  end

  // ---------------------------------------------------------------------------
  // Pass loads
  // ---------------------------------------------------------------------------
  // A coarse test that passes flushes the passes still in flight, and the
  // extension or the fine step is loaded in the same cycle. The extension
  // runs every bin above the newest with the segments tested so far, and
  // the end of the extension flushes the bins that it did not need.
  assign step_load = enter_first || enter_coarse_next || enter_extension || enter_fine || enter_resolution;
  assign step_flush = enter_extension || enter_fine;
  assign step_clear = (two_step || fold) ? (step_load && !enter_first && !enter_extension) || job_end : test_q;
  assign step_restore = enter_extension;
  assign step_restore_peaks = test_peaks_q;

  always_comb begin
    step_load_job = '{
        g2_init: run_job.g2_init,
        doppler_step: run_job.doppler_step,
        bin_first: '0,
        bin_count: run_job.bin_count,
        segment_length: run_job.segment_length,
        segment_count: run_job.segment_count,
        checkpoint_spacing: run_job.checkpoint_spacing,
        energy_shift: run_job.energy_shift,
        dwell: run_dwell,
        centred: 1'b0,
        code_centre: '0,
        every_checkpoint: 1'b0,
        fold_ratio: 3'd1,
        fold_bins: '0,
        fold_step: '0,
        same_code: !enter_first
    };
    step_load_doppler = run_doppler_first;

    if (enter_fine || enter_resolution) begin
      step_load_job.centred = 1'b1;
      step_load_job.code_centre = test_peaks_q[0].phase;
      step_load_doppler = next_doppler_q;
      if (enter_fine) begin
        step_load_job.bin_count = ACQ_BIN_W'({half_q, 1'b0} + FINE_EXTRA_BINS);
      end else begin
        step_load_job.bin_count = next_bins_q < ACQ_BIN_W'(run_job.fold_ratio) ? next_bins_q
            : ACQ_BIN_W'(run_job.fold_ratio);
      end
    end else if (enter_extension) begin
      step_load_job.doppler_step   = coarse_bin_step_q;
      step_load_job.bin_first      = cell_bin_q + 1'b1;
      step_load_job.bin_count      = coarse_bins_q;
      step_load_job.segment_length = coarse_segment_q;
      step_load_job.segment_count  = cell_segments_q;
      step_load_job.dwell          = extend_dwell_q;
      step_load_doppler            = extend_doppler_q;
    end else if (mode_q == ACQ_MODE_FOLD) begin
      step_load_job.doppler_step = setup_bin_step_q;
      step_load_job.bin_count    = setup_bins_q;
      step_load_job.fold_ratio   = run_job.fold_ratio;
      step_load_job.fold_bins    = run_job.bin_count;
      step_load_job.fold_step    = run_job.doppler_step;
    end else begin
      step_load_job.doppler_step     = setup_bin_step_q;
      step_load_job.bin_count        = setup_bins_q;
      step_load_job.segment_length   = setup_segment_q;
      step_load_job.segment_count    = setup_count_q;
      step_load_job.dwell            = setup_dwell_q;
      step_load_job.every_checkpoint = 1'b1;
      step_load_doppler              = setup_first_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  // Two-step bins are reported as signed offsets in fine bins from the
  // centre, and resolution bins by their index in the whole range. Offsets
  // are formed modulo 256, which gives the two's complement field directly.
  function automatic logic [ACQ_BIN_W-1:0] report_bin(input logic [ACQ_BIN_W-1:0] bin);
    logic [ACQ_BIN_W-1:0] span;
    logic [ACQ_BIN_W-1:0] half;
    half = ACQ_BIN_W'(half_q);
    if (two_step && step_q == STEP_FIRST) begin
      span = (bin << 1) - coarse_bins_q + 1'b1;
      return ACQ_BIN_W'(span * half);
    end else if (two_step) begin
      span = (coarse_winner_q << 1) - coarse_bins_q + 1'b1;
      return ACQ_BIN_W'(span * half) + bin - half - 1'b1;
    end else if (fold && step_q == STEP_SECOND) begin
      return (group_q << fold_shift) + bin;
    end
    return bin;
  endfunction

  assign job_end_status = passed ? ACQ_DETECTED : ACQ_NOT_DETECTED;
  assign job_end_peaks = test_peaks_q;
  assign result_step = (two_step || fold) ? step_q : STEP_SEARCH;
  assign result_factor = (two_step || fold) ? half_q : '0;
  assign result_segments = two_step ? coarse_segments_q : run_job.segment_count;
  assign result_bin = report_bin(test_peaks_q[0].bin);
  assign abort_bin = report_bin(peaks[0].bin);

endmodule
