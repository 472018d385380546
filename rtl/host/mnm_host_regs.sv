// =============================================================================
// mnm_host_regs.sv : APB slave, register decode and read-back
// =============================================================================

module mnm_host_regs
  import mnm_pkg::*;
  import mnm_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [          31:0] pwdata,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Units
    output fe_cfg_t       host_fe_cfg,
    input  fe_status_t    fe_host_status,
    output tbase_cfg_t    host_tbase_cfg,
    input  tbase_status_t tbase_host_status,
    input  rxtime_t       tbase_rxtime,
    output pwr_cfg_t      host_pwr_cfg,
    input  pwr_status_t   pwr_host_status,
    output acq_job_t      host_acq_job,
    output logic          host_acq_push,
    input  logic          acq_host_full,
    output logic          host_acq_abort,
    output logic          host_acq_flush,
    output logic          host_acq_capture_abort,
    output logic          host_acq_capture,
    output snap_cfg_t     host_snap_cfg,
    input  logic          acq_host_capture_refuse,
    input  acq_status_t   acq_host_status,
    output commit_req_t   host_trk_commit,
    input  trk_status_t   trk_host_status,
    output loop_cfg_t     host_loop_cfg,
    output post_cfg_t     host_post_cfg,
    input  post_status_t  post_host_status,

    // Rings
    output ring_cfg_t [NUM_RINGS-1:0] ring_cfg,
    output logic      [NUM_RINGS-1:0] ring_restart,
    output logic      [NUM_RINGS-1:0] ring_resume,
    input  ring_ptr_t [NUM_RINGS-1:0] ring_wptr,
    input  logic      [NUM_RINGS-1:0] ring_run,
    input  logic      [NUM_RINGS-1:0] ring_fifo_drop,
    input  logic      [NUM_RINGS-1:0] ring_stop_drop,
    input  logic      [NUM_RINGS-1:0] ring_full_drop,
    input  logic      [NUM_RINGS-1:0] ring_lost,
    input  logic      [NUM_RINGS-1:0] ring_error,

    // Interrupts
    output logic [NUM_IRQ-1:0] irq_enable,
    output logic [        7:0] coal_count,
    output logic [       15:0] coal_timeout,
    output logic               irq_clear,
    output logic [NUM_IRQ-1:0] irq_clear_mask,
    input  logic [NUM_IRQ-1:0] irq_status
);

  localparam ring_ptr_t MIN_RING_SIZE = ring_ptr_t'(2);
  localparam logic [CHIP_W-1:0] LAST_CHIP = CHIP_W'(CHIPS_PER_CODE - 1);
  localparam logic [2:0] MAX_PPS_OFFSET = 3'd4;
  localparam logic [4:0] MAX_CAL_WINDOW_LOG2 = 5'd20;

  logic                                              reset_done_q;
  logic                                              pready_q;
  logic                                              pslverr_q;
  logic            [         31:0]                   prdata_q;
  logic                                              access;
  logic                                              reply_error;
  logic            [         11:0]                   reg_addr;
  logic                                              ring_page;
  logic                                              loop_page;
  logic            [         31:0]                   loop_read_value;
  logic                                              loop_mapped;
  logic                                              loop_read_only;
  logic                                              loop_refused;
  logic                                              ring_index;
  logic                                              reg_mapped;
  logic                                              reg_read_only;
  logic                                              reg_refused;
  logic            [         31:0]                   read_value;
  logic                                              wr_accept;
  logic                                              rd_accept;
  logic                                              commit_busy;
  channel_shadow_t                                   shadow;
  logic                                              snap_capture;
  logic            [  NUM_IRQ-1:0]                   irq_enable_q;
  logic            [          7:0]                   coal_count_q;
  logic            [         15:0]                   coal_timeout_q;
  logic            [         15:0]                   rxtime_hi_q;
  logic                                              tmark_valid_q;
  logic            [NUM_RINGS-1:0][             3:0] ring_flags;
  logic            [NUM_RINGS-1:0][DROP_COUNT_W-1:0] ring_drops;

  // ---------------------------------------------------------------------------
  // Access
  // ---------------------------------------------------------------------------
  // One wait state. The reply comes from flops in the ready cycle, and no
  // access is taken before the first clock edge after reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_done_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
    end
  end

  assign access = psel && penable && !pready_q && reset_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= access;
      pslverr_q <= reply_error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q <= '0;
    end else if (access || pready_q) begin
      prdata_q <= rd_accept ? read_value : '0;
    end
  end

  assign pready      = pready_q;
  assign pslverr     = pslverr_q;
  assign prdata      = prdata_q;
  assign reg_addr    = {paddr[11:2], 2'b00};
  assign ring_page   = reg_addr[11:6] == RING_PAGE;
  assign ring_index  = reg_addr[5];
  assign loop_page   = reg_addr[11:7] == LOOP_PAGE;
  assign shadow      = host_trk_commit.shadow;

  // The engines raise pending the cycle after the commit strobe
  assign commit_busy = trk_host_status.pending || host_trk_commit.valid;

  assign wr_accept   = access && pwrite && reg_mapped && !reg_read_only && !reg_refused;
  assign rd_accept   = access && !pwrite && reg_mapped;
  assign reply_error = access && (!reg_mapped || (pwrite && (reg_read_only || reg_refused)));

  // ---------------------------------------------------------------------------
  // Read-back
  // ---------------------------------------------------------------------------
  always_comb begin
    reg_mapped = 1'b1;
    read_value = '0;
    if (loop_page) begin
      reg_mapped = loop_mapped;
      read_value = loop_read_value;
    end else if (ring_page) begin
      unique case (reg_addr[4:2])
        RING_BASE:   read_value = {ring_cfg[ring_index].base, 5'd0};
        RING_SIZE:   read_value = 32'(ring_cfg[ring_index].size);
        RING_RPTR:   read_value = 32'(ring_cfg[ring_index].rptr);
        RING_WPTR:   read_value = 32'(ring_wptr[ring_index]);
        RING_CTRL:   read_value = 32'(ring_cfg[ring_index].enable);
        RING_STATUS: read_value = 32'({ring_flags[ring_index], ring_run[ring_index]});
        RING_DROPS:  read_value = ring_drops[ring_index];
        default:     reg_mapped = 1'b0;
      endcase
    end else begin
      unique case (reg_addr)
        // Block
        REG_ID: read_value = BLOCK_ID;
        REG_CTRL: read_value = 32'(host_fe_cfg.enable);
        REG_STATUS: begin
          read_value = 32'({
            ring_run,
            commit_busy,
            acq_host_status.capturing,
            acq_host_status.snapshot_valid,
            acq_host_status.busy,
            fe_host_status.running
          });
        end
        REG_IRQ_STATUS: read_value = 32'(irq_status);
        REG_IRQ_ENABLE: read_value = 32'(irq_enable_q);
        REG_IRQ_COAL: read_value = {coal_timeout_q, 8'd0, coal_count_q};

        // Front end
        REG_FE_CTRL: begin
          read_value = {
            11'd0,
            host_fe_cfg.dec8_threshold,
            4'd0,
            host_fe_cfg.dec4_threshold,
            4'd0,
            host_fe_cfg.blank_enable,
            host_fe_cfg.mix,
            host_fe_cfg.mode_2bit
          };
        end
        REG_BLANK_CFG: begin
          read_value = {
            host_fe_cfg.blank_hold,
            2'd0,
            host_fe_cfg.blank_threshold,
            3'd0,
            host_fe_cfg.blank_window_m1
          };
        end
        REG_AGC_WINDOW: read_value = 32'(host_fe_cfg.agc_window);
        REG_AGC_I_MAG: read_value = 32'(fe_host_status.agc_i_mag);
        REG_AGC_I_POS: read_value = 32'(fe_host_status.agc_i_pos);
        REG_AGC_Q_MAG: read_value = 32'(fe_host_status.agc_q_mag);
        REG_AGC_Q_POS: read_value = 32'(fe_host_status.agc_q_pos);
        REG_FE_GAPS: read_value = fe_host_status.gap_count;
        REG_FE_OVERFLOWS: read_value = fe_host_status.overflow_count;
        REG_FE_BLANKED: read_value = fe_host_status.blank_count;
        REG_FE_START_LO: read_value = fe_host_status.start_time[31:0];
        REG_FE_START_HI: read_value = 32'(fe_host_status.start_time[47:32]);

        // Receiver time
        REG_RXTIME_LO: read_value = tbase_rxtime[31:0];
        REG_RXTIME_HI: read_value = 32'(rxtime_hi_q);
        REG_MEAS_CTRL: begin
          read_value = {host_tbase_cfg.meas_period_ms, 15'd0, host_tbase_cfg.meas_enable};
        end
        REG_MEAS_COUNT: read_value = tbase_host_status.meas_epoch_count;
        REG_PPS_TIME_LO: read_value = host_tbase_cfg.pps_time[31:0];
        REG_PPS_TIME_HI: read_value = 32'(host_tbase_cfg.pps_time[47:32]);
        REG_PPS_PERIOD: read_value = host_tbase_cfg.pps_period;
        REG_PPS_CTRL: begin
          read_value = {
            host_tbase_cfg.pps_width,
            1'b0,
            host_tbase_cfg.pps_offset,
            3'd0,
            host_tbase_cfg.pps_enable
          };
        end
        REG_TMARK_LO: read_value = tbase_host_status.timemark_time[31:0];
        REG_TMARK_HI: begin
          read_value = {
            tmark_valid_q,
            12'd0,
            tbase_host_status.timemark_phase,
            tbase_host_status.timemark_time[47:32]
          };
        end
        REG_TMARK_LOST: read_value = tbase_host_status.timemark_lost;
        REG_SKIP_COUNT: read_value = tbase_host_status.skip_count;
        REG_WAKE_T1_LO: read_value = tbase_host_status.wake_time[31:0];
        REG_WAKE_T1_HI: read_value = 32'(tbase_host_status.wake_time[47:32]);

        // Power
        REG_PWR_CTRL: begin
          read_value = {
            13'd0,
            host_pwr_cfg.cal_avg_log2,
            host_pwr_cfg.cal_k,
            3'd0,
            host_pwr_cfg.cal_enable,
            6'd0,
            host_pwr_cfg.acq_keep,
            host_pwr_cfg.gate_enable
          };
        end
        REG_PWR_STATUS: begin
          read_value = {
            22'd0,
            pwr_host_status.wake_req,
            pwr_host_status.cal_valid,
            2'd0,
            pwr_host_status.snap_iso,
            pwr_host_status.snap_ack,
            pwr_host_status.snap_req,
            pwr_host_status.acq_iso,
            pwr_host_status.acq_ack,
            pwr_host_status.acq_req
          };
        end
        REG_TICK_COUNT: read_value = pwr_host_status.tick_count;
        REG_CAL_VALUE: read_value = pwr_host_status.cal_value;
        REG_CYCLE_COUNT: read_value = pwr_host_status.cycle_count;
        REG_ENG0_ON: read_value = pwr_host_status.eng0_on_count;
        REG_ENG1_ON: read_value = pwr_host_status.eng1_on_count;
        REG_COUNT_CLEAR: read_value = '0;
        REG_SLEEP_CTRL: read_value = 32'({host_pwr_cfg.acq_retain, host_pwr_cfg.duty_enable});
        REG_SLEEP_REQ: read_value = '0;
        REG_SLEEP_TICKS: read_value = 32'(host_pwr_cfg.sleep_ticks);
        REG_WAKE_MS: read_value = 32'(host_pwr_cfg.wake_ms);
        REG_SLEEP_STATUS: begin
          read_value = 32'({
            pwr_host_status.nominal, pwr_host_status.time_unknown, 4'd0, pwr_host_status.sleep_state
          });
        end
        REG_SLEEP_COUNT: read_value = pwr_host_status.sleep_count;
        REG_SLEEP_ELAPSED: read_value = pwr_host_status.sleep_elapsed;
        REG_SLEEP_RESUME: read_value = pwr_host_status.sleep_resume;

        // Acquisition
        REG_JOB_PRN: read_value = {8'd0, host_acq_job.tag, 6'd0, host_acq_job.g2_init};
        REG_JOB_DOPPLER: read_value = host_acq_job.doppler_centre;
        REG_JOB_STEP: read_value = host_acq_job.doppler_step;
        REG_JOB_BINS: read_value = 32'(host_acq_job.bin_count);
        REG_JOB_SEGMENT: begin
          read_value = {8'd0, host_acq_job.segment_count, 1'b0, host_acq_job.segment_length};
        end
        REG_JOB_CONTROL: begin
          read_value = {
            8'd0,
            host_acq_job.checkpoint_spacing,
            4'd0,
            host_acq_job.energy_shift,
            5'd0,
            host_acq_job.fresh_capture,
            host_acq_job.mode
          };
        end
        REG_JOB_THRESHOLD: begin
          read_value = {host_acq_job.threshold_fine, host_acq_job.threshold_coarse};
        end
        REG_JOB_PUSH: read_value = '0;
        REG_JOB_FOLD: read_value = 32'(host_acq_job.fold_ratio);
        REG_ACQ_STATUS: begin
          read_value = {
            16'd0,
            acq_host_status.snapshot_id,
            1'b0,
            acq_host_status.snapshot_valid,
            acq_host_status.capturing,
            acq_host_status.busy,
            acq_host_status.queue_level
          };
        end
        REG_ACQ_ABORT: read_value = '0;
        REG_SNAP_CTRL: begin
          read_value = {29'd0, host_snap_cfg.retain, host_snap_cfg.capture_at_time, snap_capture};
        end
        REG_SNAP_TIME_LO: read_value = host_snap_cfg.capture_time[31:0];
        REG_SNAP_TIME_HI: read_value = 32'(host_snap_cfg.capture_time[47:32]);
        REG_SNAP_T0_LO: read_value = acq_host_status.snapshot_time[31:0];
        REG_SNAP_T0_HI: begin
          read_value = {acq_host_status.snapshot_id, 8'd0, acq_host_status.snapshot_time[47:32]};
        end

        // Channel programming
        REG_CH_PRN: read_value = 32'(shadow.g2_init);
        REG_CH_CODE_CHIP: read_value = 32'(shadow.code_chip);
        REG_CH_CODE_FRAC: read_value = shadow.code_frac;
        REG_CH_CODE_RATE: read_value = shadow.code_rate;
        REG_CH_CARR_PHASE: read_value = shadow.carr_phase;
        REG_CH_CARR_FREQ: read_value = shadow.carr_freq;
        REG_CH_SPACING: read_value = {7'd0, shadow.very_early_offset, 8'd0, shadow.early_offset};
        REG_CH_MODE: read_value = {29'd0, shadow.reacq_enable, shadow.sbas, shadow.host_loop};
        REG_CH_COMMIT: read_value = '0;
        REG_CH_STATUS: read_value = {19'd0, host_trk_commit.channel, 7'd0, commit_busy};
        REG_CH_ENABLED: read_value = 32'(trk_host_status.enabled);
        REG_CH_COMMIT_BLOCK: read_value = trk_host_status.commit_block;

        default: reg_mapped = 1'b0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Write checks
  // ---------------------------------------------------------------------------
  assign reg_read_only = loop_page ? loop_read_only :
      ring_page ? reg_addr[4:2] inside {RING_WPTR, RING_DROPS} :
      reg_addr inside {REG_ID, REG_STATUS, REG_AGC_I_MAG, REG_AGC_I_POS, REG_AGC_Q_MAG,
                       REG_AGC_Q_POS, REG_FE_GAPS, REG_FE_OVERFLOWS, REG_FE_BLANKED,
                       REG_FE_START_LO, REG_FE_START_HI, REG_RXTIME_LO, REG_RXTIME_HI,
                       REG_MEAS_COUNT, REG_TMARK_LO, REG_TMARK_HI, REG_TMARK_LOST,
                       REG_SKIP_COUNT, REG_WAKE_T1_LO, REG_WAKE_T1_HI, REG_PWR_STATUS,
                       REG_TICK_COUNT, REG_CAL_VALUE, REG_CYCLE_COUNT, REG_ENG0_ON,
                       REG_ENG1_ON, REG_SLEEP_COUNT, REG_SLEEP_ELAPSED, REG_SLEEP_RESUME, REG_ACQ_STATUS, REG_SNAP_T0_LO, REG_SNAP_T0_HI,
                       REG_CH_STATUS, REG_CH_ENABLED, REG_CH_COMMIT_BLOCK};

  always_comb begin
    reg_refused = 1'b0;
    if (loop_page) begin
      reg_refused = loop_refused;
    end else if (ring_page) begin
      unique case (reg_addr[4:2])
        RING_BASE: reg_refused = ring_cfg[ring_index].enable;
        RING_SIZE: begin
          reg_refused = ring_cfg[ring_index].enable || pwdata[15:0] < MIN_RING_SIZE ||
              pwdata[15:0] <= ring_cfg[ring_index].rptr;
        end
        RING_RPTR: reg_refused = pwdata[15:0] >= ring_cfg[ring_index].size;
        default:   reg_refused = 1'b0;
      endcase
    end else begin
      unique case (reg_addr)
        REG_MEAS_CTRL: begin
          reg_refused = (pwdata[0] && host_tbase_cfg.meas_enable) || pwdata[31:16] == '0;
        end
        REG_PPS_CTRL: reg_refused = pwdata[6:4] > MAX_PPS_OFFSET;
        REG_PWR_CTRL: reg_refused = 5'(pwdata[15:12]) + 5'(pwdata[18:16]) > MAX_CAL_WINDOW_LOG2;
        REG_JOB_PUSH: reg_refused = acq_host_full || pwr_host_status.acq_stop;
        REG_SNAP_CTRL: begin
          reg_refused = pwdata[0] && (acq_host_capture_refuse || pwr_host_status.acq_stop);
        end
        REG_SLEEP_REQ: reg_refused = pwr_host_status.sleep_state != '0;
        REG_SLEEP_TICKS: reg_refused = pwdata[SLEEP_TICKS_W-1:0] == '0;
        REG_WAKE_MS: reg_refused = pwdata[WAKE_MS_W-1:0] == '0;
        REG_CH_PRN, REG_CH_CODE_FRAC, REG_CH_CODE_RATE, REG_CH_CARR_PHASE, REG_CH_CARR_FREQ,
        REG_CH_SPACING, REG_CH_MODE: begin
          reg_refused = commit_busy;
        end
        REG_CH_CODE_CHIP: reg_refused = commit_busy || pwdata[CHIP_W-1:0] > LAST_CHIP;
        REG_CH_COMMIT: begin
          reg_refused = commit_busy ||
              !commit_allowed(pwdata[CHANNEL_W-1:0], pwdata[9:8], trk_host_status.enabled);
        end
        default: reg_refused = 1'b0;
      endcase
    end
  end

  // Channel number, kind and, for RATE, an enabled channel
  function automatic logic commit_allowed(input channel_t channel, input logic [1:0] kind,
                                          input channel_mask_t enabled);
    if (channel >= CHANNEL_W'(NUM_CHANNELS) || kind == 2'd3) begin
      return 1'b0;
    end
    return kind != COMMIT_RATE || enabled[channel];
  endfunction

  // ---------------------------------------------------------------------------
  // Interrupt registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q   <= '0;
      coal_count_q   <= 8'd1;
      coal_timeout_q <= '0;
    end else begin
      if (wr_accept && reg_addr == REG_IRQ_ENABLE) begin
        irq_enable_q <= pwdata[NUM_IRQ-1:0];
      end
      if (wr_accept && reg_addr == REG_IRQ_COAL) begin
        coal_count_q   <= pwdata[7:0];
        coal_timeout_q <= pwdata[31:16];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_clear      <= 1'b0;
      irq_clear_mask <= '0;
    end else begin
      irq_clear <= wr_accept && reg_addr == REG_IRQ_STATUS;
      if (wr_accept && reg_addr == REG_IRQ_STATUS) begin
        irq_clear_mask <= pwdata[NUM_IRQ-1:0];
      end
    end
  end

  assign irq_enable   = irq_enable_q;
  assign coal_count   = coal_count_q;
  assign coal_timeout = coal_timeout_q;

  // ---------------------------------------------------------------------------
  // Read side effects
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxtime_hi_q <= '0;
    end else if (rd_accept && reg_addr == REG_RXTIME_LO) begin
      rxtime_hi_q <= tbase_rxtime[47:32];
    end
  end

  // A timemark in the cycle of a TMARK_HI read stays valid for the next read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmark_valid_q <= 1'b0;
    end else if (tbase_host_status.timemark_event) begin
      tmark_valid_q <= 1'b1;
    end else if (rd_accept && reg_addr == REG_TMARK_HI) begin
      tmark_valid_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit configuration
  // ---------------------------------------------------------------------------
  mnm_host_cfg u_cfg (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reg_write             (wr_accept),
      .reg_addr              (reg_addr),
      .pwdata                (pwdata),
      .host_fe_cfg           (host_fe_cfg),
      .host_tbase_cfg        (host_tbase_cfg),
      .host_pwr_cfg          (host_pwr_cfg),
      .host_acq_job          (host_acq_job),
      .host_acq_push         (host_acq_push),
      .host_acq_abort        (host_acq_abort),
      .host_acq_flush        (host_acq_flush),
      .host_acq_capture_abort(host_acq_capture_abort),
      .host_acq_capture      (host_acq_capture),
      .host_snap_cfg         (host_snap_cfg),
      .snap_capture          (snap_capture),
      .host_trk_commit       (host_trk_commit)
  );

  mnm_host_loop_regs u_loop_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_write       (wr_accept && loop_page),
      .reg_addr        (reg_addr),
      .pwdata          (pwdata),
      .read_value      (loop_read_value),
      .reg_mapped      (loop_mapped),
      .reg_read_only   (loop_read_only),
      .reg_refused     (loop_refused),
      .host_loop_cfg   (host_loop_cfg),
      .host_post_cfg   (host_post_cfg),
      .post_host_status(post_host_status)
  );

  // ---------------------------------------------------------------------------
  // Ring registers
  // ---------------------------------------------------------------------------
  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring
    mnm_host_ring_regs u_ring_regs (
        .clk         (clk),
        .rst_n       (rst_n),
        .reg_write   (wr_accept && ring_page && ring_index == ring),
        .reg_field   (reg_addr[4:2]),
        .pwdata      (pwdata),
        .fifo_drop   (ring_fifo_drop[ring]),
        .stop_drop   (ring_stop_drop[ring]),
        .full_drop   (ring_full_drop[ring]),
        .lost_drop   (ring_lost[ring]),
        .error       (ring_error[ring]),
        .ring_cfg    (ring_cfg[ring]),
        .ring_restart(ring_restart[ring]),
        .ring_resume (ring_resume[ring]),
        .ring_flags  (ring_flags[ring]),
        .ring_drops  (ring_drops[ring])
    );
  end

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_inputs;
  assign unused_inputs = ^{paddr[1:0], fe_host_status.agc_done, tbase_host_status.timemark_valid,
                           trk_host_status.done, pwr_host_status.wake_event};

endmodule
