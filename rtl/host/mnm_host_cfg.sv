// =============================================================================
// mnm_host_cfg.sv : unit configuration registers and command strobes
// =============================================================================

module mnm_host_cfg
  import mnm_pkg::*;
  import mnm_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Accepted register write
    input logic        reg_write,
    input logic [11:0] reg_addr,
    input logic [31:0] pwdata,

    // Units
    output fe_cfg_t     host_fe_cfg,
    output tbase_cfg_t  host_tbase_cfg,
    output pwr_cfg_t    host_pwr_cfg,
    output acq_job_t    host_acq_job,
    output logic        host_acq_push,
    output logic        host_acq_abort,
    output logic        host_acq_flush,
    output logic        host_acq_capture_abort,
    output logic        host_acq_capture,
    output snap_cfg_t   host_snap_cfg,
    output logic        snap_capture,
    output commit_req_t host_trk_commit
);

  // Front end
  logic                         fe_enable_q;
  logic                         fe_mode_2bit_q;
  logic         [          1:0] fe_mix_q;
  logic                         fe_blank_enable_q;
  logic         [          3:0] fe_dec4_threshold_q;
  logic         [          4:0] fe_dec8_threshold_q;
  logic         [          4:0] blank_window_m1_q;
  logic         [          5:0] blank_threshold_q;
  logic         [         15:0] blank_hold_q;
  logic         [         23:0] agc_window_q;
  logic                         agc_restart_q;

  // Receiver time
  logic                         meas_enable_q;
  logic         [         15:0] meas_period_q;
  rxtime_t                      pps_time_q;
  logic         [         31:0] pps_period_q;
  logic                         pps_enable_q;
  logic         [          2:0] pps_offset_q;
  logic         [         23:0] pps_width_q;

  // Power
  logic                         gate_enable_q;
  logic                         acq_keep_q;
  logic                         cal_enable_q;
  logic         [          3:0] cal_k_q;
  logic         [          2:0] cal_avg_q;
  logic                         count_clear_q;

  // Acquisition
  logic         [   CHIP_W-1:0] job_g2_init_q;
  logic         [JOB_TAG_W-1:0] job_tag_q;
  logic         [    NCO_W-1:0] job_doppler_q;
  logic         [    NCO_W-1:0] job_step_q;
  logic         [ACQ_BIN_W-1:0] job_bins_q;
  logic         [ACQ_SEG_W-1:0] job_segment_length_q;
  logic         [          7:0] job_segment_count_q;
  logic         [          1:0] job_mode_q;
  logic                         job_fresh_q;
  logic         [          3:0] job_energy_shift_q;
  logic         [          7:0] job_checkpoint_q;
  logic         [         15:0] job_threshold_coarse_q;
  logic         [         15:0] job_threshold_fine_q;
  logic         [          2:0] job_fold_ratio_q;
  logic                         snap_capture_q;
  logic                         snap_at_time_q;
  logic                         snap_retain_q;
  rxtime_t                      snap_time_q;

  // Channel programming
  logic         [   CHIP_W-1:0] ch_g2_init_q;
  logic         [   CHIP_W-1:0] ch_code_chip_q;
  logic         [    NCO_W-1:0] ch_code_frac_q;
  logic         [    NCO_W-1:0] ch_code_rate_q;
  logic         [    NCO_W-1:0] ch_carr_phase_q;
  logic         [    NCO_W-1:0] ch_carr_freq_q;
  logic         [          7:0] ch_early_q;
  logic         [SPACING_W-1:0] ch_very_early_q;
  logic                         ch_host_loop_q;
  logic                         ch_sbas_q;
  logic                         ch_reacq_enable_q;
  logic                         commit_valid_q;
  channel_t                     commit_channel_q;
  commit_kind_e                 commit_kind_q;

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_enable_q         <= 1'b0;
      fe_mode_2bit_q      <= 1'b1;
      fe_mix_q            <= MIX_NONE;
      fe_blank_enable_q   <= 1'b0;
      fe_dec4_threshold_q <= 4'd6;
      fe_dec8_threshold_q <= 5'd10;
      blank_window_m1_q   <= '0;
      blank_threshold_q   <= '0;
      blank_hold_q        <= '0;
      agc_window_q        <= '0;
    end else if (reg_write) begin
      if (reg_addr == REG_CTRL) begin
        fe_enable_q <= pwdata[0];
      end
      if (reg_addr == REG_FE_CTRL) begin
        fe_mode_2bit_q      <= pwdata[0];
        fe_mix_q            <= pwdata[2:1];
        fe_blank_enable_q   <= pwdata[3];
        fe_dec4_threshold_q <= pwdata[11:8];
        fe_dec8_threshold_q <= pwdata[20:16];
      end
      if (reg_addr == REG_BLANK_CFG) begin
        blank_window_m1_q <= pwdata[4:0];
        blank_threshold_q <= pwdata[13:8];
        blank_hold_q      <= pwdata[31:16];
      end
      if (reg_addr == REG_AGC_WINDOW) begin
        agc_window_q <= pwdata[23:0];
      end
    end
  end

  assign host_fe_cfg.enable          = fe_enable_q;
  assign host_fe_cfg.mode_2bit       = fe_mode_2bit_q;
  assign host_fe_cfg.mix             = mix_e'(fe_mix_q);
  assign host_fe_cfg.blank_enable    = fe_blank_enable_q;
  assign host_fe_cfg.blank_window_m1 = blank_window_m1_q;
  assign host_fe_cfg.blank_threshold = blank_threshold_q;
  assign host_fe_cfg.blank_hold      = blank_hold_q;
  assign host_fe_cfg.agc_window      = agc_window_q;
  assign host_fe_cfg.agc_restart     = agc_restart_q;
  assign host_fe_cfg.dec4_threshold  = fe_dec4_threshold_q;
  assign host_fe_cfg.dec8_threshold  = fe_dec8_threshold_q;

  // ---------------------------------------------------------------------------
  // Receiver time
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_enable_q <= 1'b0;
      meas_period_q <= 16'd1;
      pps_time_q    <= '0;
      pps_period_q  <= 32'(SLOTS_PER_MS * 1000);
      pps_enable_q  <= 1'b0;
      pps_offset_q  <= '0;
      pps_width_q   <= 24'(SLOTS_PER_MS);
    end else if (reg_write) begin
      if (reg_addr == REG_MEAS_CTRL) begin
        meas_enable_q <= pwdata[0];
        meas_period_q <= pwdata[31:16];
      end
      if (reg_addr == REG_PPS_TIME_LO) begin
        pps_time_q[31:0] <= pwdata;
      end
      if (reg_addr == REG_PPS_TIME_HI) begin
        pps_time_q[47:32] <= pwdata[15:0];
      end
      if (reg_addr == REG_PPS_PERIOD) begin
        pps_period_q <= pwdata;
      end
      if (reg_addr == REG_PPS_CTRL) begin
        pps_enable_q <= pwdata[0];
        pps_offset_q <= pwdata[6:4];
        pps_width_q  <= pwdata[31:8];
      end
    end
  end

  assign host_tbase_cfg.meas_enable    = meas_enable_q;
  assign host_tbase_cfg.meas_period_ms = meas_period_q;
  assign host_tbase_cfg.pps_enable     = pps_enable_q;
  assign host_tbase_cfg.pps_time       = pps_time_q;
  assign host_tbase_cfg.pps_offset     = pps_offset_q;
  assign host_tbase_cfg.pps_width      = pps_width_q;
  assign host_tbase_cfg.pps_period     = pps_period_q;

  // ---------------------------------------------------------------------------
  // Power
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_enable_q <= 1'b1;
      acq_keep_q    <= 1'b0;
      cal_enable_q  <= 1'b0;
      cal_k_q       <= 4'd11;
      cal_avg_q     <= '0;
    end else if (reg_write && reg_addr == REG_PWR_CTRL) begin
      gate_enable_q <= pwdata[0];
      acq_keep_q    <= pwdata[1];
      cal_enable_q  <= pwdata[8];
      cal_k_q       <= pwdata[15:12];
      cal_avg_q     <= pwdata[18:16];
    end
  end

  assign host_pwr_cfg.gate_enable  = gate_enable_q;
  assign host_pwr_cfg.acq_keep     = acq_keep_q;
  assign host_pwr_cfg.cal_enable   = cal_enable_q;
  assign host_pwr_cfg.cal_k        = cal_k_q;
  assign host_pwr_cfg.cal_avg_log2 = cal_avg_q;
  assign host_pwr_cfg.count_clear  = count_clear_q;

  // ---------------------------------------------------------------------------
  // Sleep
  // ---------------------------------------------------------------------------
  logic                     sleep_request_q;
  logic                     time_unknown_clear_q;
  logic                     duty_enable_q;
  logic                     acq_retain_q;
  logic [SLEEP_TICKS_W-1:0] sleep_ticks_q;
  logic [    WAKE_MS_W-1:0] wake_ms_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      duty_enable_q <= 1'b0;
      acq_retain_q  <= 1'b0;
      sleep_ticks_q <= SLEEP_TICKS_W'(32768);
      wake_ms_q     <= WAKE_MS_W'(100);
    end else if (reg_write) begin
      if (reg_addr == REG_SLEEP_CTRL) begin
        duty_enable_q <= pwdata[0];
        acq_retain_q  <= pwdata[1];
      end
      if (reg_addr == REG_SLEEP_TICKS) begin
        sleep_ticks_q <= pwdata[SLEEP_TICKS_W-1:0];
      end
      if (reg_addr == REG_WAKE_MS) begin
        wake_ms_q <= pwdata[WAKE_MS_W-1:0];
      end
    end
  end

  // Strobes of SLEEP_REQ and of a TIME_UNKNOWN clear, in the cycle after the write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sleep_request_q      <= 1'b0;
      time_unknown_clear_q <= 1'b0;
    end else begin
      sleep_request_q      <= reg_write && reg_addr == REG_SLEEP_REQ;
      time_unknown_clear_q <= reg_write && reg_addr == REG_SLEEP_STATUS && pwdata[8];
    end
  end

  assign host_pwr_cfg.sleep_request      = sleep_request_q;
  assign host_pwr_cfg.duty_enable        = duty_enable_q;
  assign host_pwr_cfg.acq_retain         = acq_retain_q;
  assign host_pwr_cfg.sleep_ticks        = sleep_ticks_q;
  assign host_pwr_cfg.wake_ms            = wake_ms_q;
  assign host_pwr_cfg.time_unknown_clear = time_unknown_clear_q;

  // ---------------------------------------------------------------------------
  // Acquisition
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_g2_init_q          <= '0;
      job_tag_q              <= '0;
      job_doppler_q          <= '0;
      job_step_q             <= '0;
      job_bins_q             <= ACQ_BIN_W'(41);
      job_segment_length_q   <= ACQ_SEG_W'(ACQ_PHASES);
      job_segment_count_q    <= 8'd1;
      job_mode_q             <= ACQ_MODE_EXHAUSTIVE;
      job_fresh_q            <= 1'b0;
      job_energy_shift_q     <= '0;
      job_checkpoint_q       <= '0;
      job_threshold_coarse_q <= 16'h0220;
      job_threshold_fine_q   <= 16'h0280;
      job_fold_ratio_q       <= 3'd2;
    end else if (reg_write) begin
      if (reg_addr == REG_JOB_PRN) begin
        job_g2_init_q <= pwdata[CHIP_W-1:0];
        job_tag_q     <= pwdata[23:16];
      end
      if (reg_addr == REG_JOB_DOPPLER) begin
        job_doppler_q <= pwdata;
      end
      if (reg_addr == REG_JOB_STEP) begin
        job_step_q <= pwdata;
      end
      if (reg_addr == REG_JOB_BINS) begin
        job_bins_q <= pwdata[ACQ_BIN_W-1:0];
      end
      if (reg_addr == REG_JOB_SEGMENT) begin
        job_segment_length_q <= pwdata[ACQ_SEG_W-1:0];
        job_segment_count_q  <= pwdata[23:16];
      end
      if (reg_addr == REG_JOB_CONTROL) begin
        job_mode_q         <= pwdata[1:0];
        job_fresh_q        <= pwdata[2];
        job_energy_shift_q <= pwdata[11:8];
        job_checkpoint_q   <= pwdata[23:16];
      end
      if (reg_addr == REG_JOB_THRESHOLD) begin
        job_threshold_coarse_q <= pwdata[15:0];
        job_threshold_fine_q   <= pwdata[31:16];
      end
      if (reg_addr == REG_JOB_FOLD) begin
        job_fold_ratio_q <= pwdata[2:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_capture_q <= 1'b0;
      snap_at_time_q <= 1'b0;
      snap_retain_q  <= 1'b0;
      snap_time_q    <= '0;
    end else if (reg_write) begin
      if (reg_addr == REG_SNAP_CTRL) begin
        snap_capture_q <= pwdata[0];
        snap_at_time_q <= pwdata[1];
        snap_retain_q  <= pwdata[2];
      end
      if (reg_addr == REG_SNAP_TIME_LO) begin
        snap_time_q[31:0] <= pwdata;
      end
      if (reg_addr == REG_SNAP_TIME_HI) begin
        snap_time_q[47:32] <= pwdata[15:0];
      end
    end
  end

  assign host_acq_job.g2_init            = job_g2_init_q;
  assign host_acq_job.tag                = job_tag_q;
  assign host_acq_job.doppler_centre     = job_doppler_q;
  assign host_acq_job.doppler_step       = job_step_q;
  assign host_acq_job.bin_count          = job_bins_q;
  assign host_acq_job.segment_length     = job_segment_length_q;
  assign host_acq_job.segment_count      = job_segment_count_q;
  assign host_acq_job.checkpoint_spacing = job_checkpoint_q;
  assign host_acq_job.energy_shift       = job_energy_shift_q;
  assign host_acq_job.mode               = acq_mode_e'(job_mode_q);
  assign host_acq_job.fresh_capture      = job_fresh_q;
  assign host_acq_job.threshold_coarse   = job_threshold_coarse_q;
  assign host_acq_job.threshold_fine     = job_threshold_fine_q;
  assign host_acq_job.fold_ratio         = job_fold_ratio_q;

  assign host_snap_cfg.capture_now       = snap_capture_q && !snap_at_time_q;
  assign host_snap_cfg.capture_at_time   = snap_at_time_q;
  assign host_snap_cfg.capture_time      = snap_time_q;
  assign host_snap_cfg.retain            = snap_retain_q;
  assign snap_capture                    = snap_capture_q;

  // ---------------------------------------------------------------------------
  // Channel shadow and commit
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_g2_init_q      <= '0;
      ch_code_chip_q    <= '0;
      ch_code_frac_q    <= '0;
      ch_code_rate_q    <= 32'h4000_0000;
      ch_carr_phase_q   <= '0;
      ch_carr_freq_q    <= '0;
      ch_early_q        <= 8'h80;
      ch_very_early_q   <= 9'h100;
      ch_host_loop_q    <= 1'b1;
      ch_sbas_q         <= 1'b0;
      ch_reacq_enable_q <= 1'b0;
    end else if (reg_write) begin
      if (reg_addr == REG_CH_PRN) begin
        ch_g2_init_q <= pwdata[CHIP_W-1:0];
      end
      if (reg_addr == REG_CH_CODE_CHIP) begin
        ch_code_chip_q <= pwdata[CHIP_W-1:0];
      end
      if (reg_addr == REG_CH_CODE_FRAC) begin
        ch_code_frac_q <= pwdata;
      end
      if (reg_addr == REG_CH_CODE_RATE) begin
        ch_code_rate_q <= pwdata;
      end
      if (reg_addr == REG_CH_CARR_PHASE) begin
        ch_carr_phase_q <= pwdata;
      end
      if (reg_addr == REG_CH_CARR_FREQ) begin
        ch_carr_freq_q <= pwdata;
      end
      if (reg_addr == REG_CH_SPACING) begin
        ch_early_q      <= pwdata[7:0];
        ch_very_early_q <= pwdata[24:16];
      end
      if (reg_addr == REG_CH_MODE) begin
        ch_host_loop_q    <= pwdata[0];
        ch_sbas_q         <= pwdata[1];
        ch_reacq_enable_q <= pwdata[2];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_channel_q <= '0;
      commit_kind_q    <= COMMIT_FULL;
    end else if (reg_write && reg_addr == REG_CH_COMMIT) begin
      commit_channel_q <= pwdata[CHANNEL_W-1:0];
      commit_kind_q    <= commit_kind_e'(pwdata[9:8]);
    end
  end

  assign host_trk_commit.valid                    = commit_valid_q;
  assign host_trk_commit.channel                  = commit_channel_q;
  assign host_trk_commit.kind                     = commit_kind_q;
  assign host_trk_commit.shadow.g2_init           = ch_g2_init_q;
  assign host_trk_commit.shadow.code_chip         = ch_code_chip_q;
  assign host_trk_commit.shadow.code_frac         = ch_code_frac_q;
  assign host_trk_commit.shadow.code_rate         = ch_code_rate_q;
  assign host_trk_commit.shadow.carr_phase        = ch_carr_phase_q;
  assign host_trk_commit.shadow.carr_freq         = ch_carr_freq_q;
  assign host_trk_commit.shadow.early_offset      = ch_early_q;
  assign host_trk_commit.shadow.very_early_offset = ch_very_early_q;
  assign host_trk_commit.shadow.host_loop         = ch_host_loop_q;
  assign host_trk_commit.shadow.sbas              = ch_sbas_q;
  assign host_trk_commit.shadow.reacq_enable      = ch_reacq_enable_q;

  // ---------------------------------------------------------------------------
  // Strobes
  // ---------------------------------------------------------------------------
  // Each strobe is high for the cycle after the accepted write, while the
  // register values it goes with are already in place
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_acq_push          <= 1'b0;
      host_acq_abort         <= 1'b0;
      host_acq_flush         <= 1'b0;
      host_acq_capture       <= 1'b0;
      host_acq_capture_abort <= 1'b0;
      agc_restart_q          <= 1'b0;
      count_clear_q          <= 1'b0;
      commit_valid_q         <= 1'b0;
    end else begin
      host_acq_push          <= reg_write && reg_addr == REG_JOB_PUSH;
      host_acq_abort         <= reg_write && reg_addr == REG_ACQ_ABORT && pwdata[0];
      host_acq_flush         <= reg_write && reg_addr == REG_ACQ_ABORT && pwdata[1];
      host_acq_capture       <= reg_write && reg_addr == REG_SNAP_CTRL && pwdata[0];
      host_acq_capture_abort <= reg_write && reg_addr == REG_ACQ_ABORT && pwdata[2];
      agc_restart_q          <= reg_write && reg_addr == REG_AGC_WINDOW;
      count_clear_q          <= reg_write && reg_addr == REG_COUNT_CLEAR;
      commit_valid_q         <= reg_write && reg_addr == REG_CH_COMMIT;
    end
  end

endmodule
