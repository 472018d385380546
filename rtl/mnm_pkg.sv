// =============================================================================
// mnm_pkg.sv : shared widths, records and unit interface types
// =============================================================================

package mnm_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_CHANNELS = 24;
  localparam int unsigned CHANNEL_W = 5;
  localparam int unsigned NUM_ENGINES = 2;
  localparam int unsigned RXTIME_W = 48;
  localparam int unsigned BLOCK_SAMPLES = 64;
  localparam int unsigned BLOCK_POS_W = 6;
  localparam int unsigned BLOCK_W = 40;
  localparam int unsigned SLOTS_PER_MS = 16368;
  localparam int unsigned CORE_PER_SLOT = 5;
  localparam int unsigned CHIPS_PER_CODE = 1023;
  localparam int unsigned CHIP_W = 10;
  localparam int unsigned NCO_W = 32;
  localparam int unsigned ACC_W = 18;
  localparam int unsigned NUM_CORRELATORS = 5;
  localparam int unsigned GEN_W = 8;
  localparam int unsigned SPACING_W = 9;

  localparam int unsigned SNAP_SAMPLES = 40920;
  localparam int unsigned SNAP_INDEX_W = 16;
  localparam int unsigned SNAP_BANKS = 5;
  localparam int unsigned SNAP_BANK_WORDS = 1024;
  localparam int unsigned SNAP_ID_W = 8;
  localparam int unsigned ACQ_LANES = 256;
  localparam int unsigned ACQ_PHASES = 2046;
  localparam int unsigned ACQ_PHASE_W = 11;
  localparam int unsigned ACQ_BLOCKS = 8;
  localparam int unsigned ACQ_LANE_W = 22;
  localparam int unsigned ACQ_ENERGY_W = 32;
  localparam int unsigned ACQ_SEG_MIN = 256;
  localparam int unsigned ACQ_SEG_MAX = 20460;
  localparam int unsigned ACQ_SEG_W = 15;
  localparam int unsigned ACQ_BIN_W = 8;
  localparam int unsigned ACQ_QUEUE_DEPTH = 8;
  localparam int unsigned ACQ_PEAKS = 5;
  localparam int unsigned JOB_TAG_W = 8;

  localparam int unsigned RECORD_WORDS = 8;
  localparam int unsigned RECORD_W = 32 * RECORD_WORDS;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 32;
  localparam int unsigned AXI_ID_W = 4;

  typedef logic [CHANNEL_W-1:0] channel_t;
  typedef logic [RXTIME_W-1:0] rxtime_t;
  typedef logic [NUM_CHANNELS-1:0] channel_mask_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic [RECORD_W-1:0] record_t;
  typedef logic [BLOCK_W-1:0] block_t;

  // ---------------------------------------------------------------------------
  // Samples
  // ---------------------------------------------------------------------------
  // Bit 0 is the I sign, matching the sample files and the snapshot words.
  typedef struct packed {
    logic q_mag;
    logic q_sign;
    logic i_mag;
    logic i_sign;
  } sample_t;

  typedef struct packed {
    logic    valid;
    sample_t sample;
  } sample_strobe_t;

  // ---------------------------------------------------------------------------
  // Record types and ring selection
  // ---------------------------------------------------------------------------
  typedef enum logic [7:0] {
    REC_DUMP     = 8'h01,
    REC_DISC     = 8'h02,
    REC_MEAS_HDR = 8'h03,
    REC_MEAS     = 8'h04,
    REC_ACQ      = 8'h05,
    REC_EVENT    = 8'h06,
    REC_BITS     = 8'h07
  } record_type_e;

  typedef enum logic [7:0] {
    EVENT_TIMEMARK = 8'h01,
    EVENT_CAPTURE  = 8'h02,
    EVENT_SKIPPED  = 8'h03
  } event_code_e;

  typedef enum logic {
    RING_MEAS = 1'b0,
    RING_BITS = 1'b1
  } ring_e;

  // One record source port into mnm_host (valid/ready, ready within 48 cycles)
  typedef struct packed {
    logic    valid;
    ring_e   ring;
    record_t record;
  } record_req_t;

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    MIX_NONE = 2'd0,
    MIX_UP   = 2'd1,
    MIX_DOWN = 2'd2
  } mix_e;

  typedef struct packed {
    logic        enable;
    logic        mode_2bit;
    mix_e        mix;
    logic        blank_enable;
    logic [4:0]  blank_window_m1;
    logic [5:0]  blank_threshold;
    logic [15:0] blank_hold;
    logic [23:0] agc_window;
    logic        agc_restart;
    logic [3:0]  dec4_threshold;
    logic [4:0]  dec8_threshold;
  } fe_cfg_t;

  typedef struct packed {
    logic [23:0] agc_i_mag;
    logic [23:0] agc_i_pos;
    logic [23:0] agc_q_mag;
    logic [23:0] agc_q_pos;
    logic        agc_done;
    logic [31:0] gap_count;
    logic [31:0] overflow_count;
    logic [31:0] blank_count;
    rxtime_t     start_time;
    logic        running;
  } fe_status_t;

  // ---------------------------------------------------------------------------
  // Receiver time
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic        meas_enable;
    logic [15:0] meas_period_ms;
    logic        pps_enable;
    rxtime_t     pps_time;
    logic [2:0]  pps_offset;
    logic [23:0] pps_width;
    logic [31:0] pps_period;
  } tbase_cfg_t;

  typedef struct packed {
    rxtime_t     timemark_time;
    logic [2:0]  timemark_phase;
    logic        timemark_valid;
    logic        timemark_event;
    logic [31:0] meas_epoch_count;
    logic [31:0] timemark_lost;
    logic [31:0] skip_count;
    rxtime_t     wake_time;
  } tbase_status_t;

  // Latch sample of the next measurement epoch, held until that block is done
  typedef struct packed {
    logic                   valid;
    block_t                 block;
    logic [BLOCK_POS_W-1:0] position;
  } latch_t;

  // Per channel block report from an engine (one per channel and block)
  typedef struct packed {
    logic              valid;
    channel_t          channel;
    block_t            block;
    logic              restart;
    logic signed [7:0] wraps;
    logic              epoch;
    logic              latch;
    logic signed [7:0] wraps_after;
    logic              epoch_after;
    logic [NCO_W-1:0]  latch_carr_phase;
    logic [CHIP_W-1:0] latch_chip;
    logic [NCO_W-1:0]  latch_code_frac;
    logic [NCO_W-1:0]  latch_carr_freq;
    logic [GEN_W-1:0]  generation;
  } block_report_t;

  // Channels scheduled for a block, given at the block start
  typedef struct packed {
    logic          valid;
    block_t        block;
    channel_mask_t channels;
  } block_mask_t;

  // ---------------------------------------------------------------------------
  // Channel programming
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    COMMIT_FULL    = 2'd0,
    COMMIT_RATE    = 2'd1,
    COMMIT_DISABLE = 2'd2
  } commit_kind_e;

  typedef struct packed {
    logic [CHIP_W-1:0]    g2_init;
    logic [CHIP_W-1:0]    code_chip;
    logic [NCO_W-1:0]     code_frac;
    logic [NCO_W-1:0]     code_rate;
    logic [NCO_W-1:0]     carr_phase;
    logic [NCO_W-1:0]     carr_freq;
    logic [7:0]           early_offset;
    logic [SPACING_W-1:0] very_early_offset;
    logic                 host_loop;
    logic                 sbas;
    logic                 reacq_enable;
  } channel_shadow_t;

  typedef struct packed {
    logic            valid;
    channel_t        channel;
    commit_kind_e    kind;
    channel_shadow_t shadow;
  } commit_req_t;

  typedef struct packed {
    logic          pending;
    logic          done;
    logic [31:0]   commit_block;
    channel_mask_t enabled;
  } trk_status_t;

  // Correlator dump at a prompt code epoch
  typedef struct packed {
    logic                   valid;
    channel_t               channel;
    logic [GEN_W-1:0]       generation;
    block_t                 block;
    logic [BLOCK_POS_W-1:0] position;
    logic                   host_loop;
    logic                   sbas;
    logic                   reacq_enable;
    logic [NCO_W-1:0]       carr_freq;
    logic [NCO_W-1:0]       code_rate;
    acc_t                   ve_i;
    acc_t                   ve_q;
    acc_t                   e_i;
    acc_t                   e_q;
    acc_t                   p_i;
    acc_t                   p_q;
    acc_t                   l_i;
    acc_t                   l_q;
    acc_t                   vl_i;
    acc_t                   vl_q;
  } dump_t;

  // Loop NCO update, merged at the context fetch for its target block
  typedef struct packed {
    logic             valid;
    channel_t         channel;
    logic [GEN_W-1:0] generation;
    block_t           target_block;
    logic [NCO_W-1:0] carr_freq;
    logic [NCO_W-1:0] code_rate;
  } loop_update_t;

  // ---------------------------------------------------------------------------
  // Hardware loops
  // ---------------------------------------------------------------------------
  localparam int unsigned CN0_W = 16;
  localparam int unsigned BIT_PHASE_W = 5;

  typedef logic [CN0_W-1:0] cn0_t;

  // Result of one dump on the loop datapath, to the bit and lock-loss logic.
  // C/N0 is in units of 2^-8 dB-Hz, and carr_freq is the carrier frequency in
  // force once this dump's update is applied.
  typedef struct packed {
    logic                   valid;
    channel_t               channel;
    logic [GEN_W-1:0]       generation;
    logic                   first;
    logic                   host_loop;
    logic                   sbas;
    logic                   reacq_enable;
    block_t                 block;
    logic [BLOCK_POS_W-1:0] position;
    acc_t                   p_i;
    acc_t                   p_q;
    logic                   phase_lock;
    logic                   code_lock;
    logic                   cn0_valid;
    cn0_t                   cn0;
    logic [NCO_W-1:0]       carr_freq;
  } loop_result_t;

  // Bit synchronization state per channel, back to the loop datapath. Phase
  // is the code period index within the bit of the channel's next dump.
  typedef struct packed {
    channel_mask_t                            synced;
    logic [NUM_CHANNELS-1:0][BIT_PHASE_W-1:0] phase;
  } bit_state_t;

  // Lock flags and C/N0 of every channel, to the time base and the host
  typedef struct packed {
    channel_mask_t                      phase_lock;
    channel_mask_t                      code_lock;
    logic [NUM_CHANNELS-1:0][CN0_W-1:0] cn0;
  } loop_status_t;

  // Loop filter gain, applied as (mantissa x value) >>> shift
  typedef struct packed {
    logic [4:0]  shift;
    logic [15:0] mantissa;
  } loop_coef_t;

  // Loop registers 0x400 to 0x43C, common to every channel
  typedef struct packed {
    logic        fll_enable;
    logic        dll_order2;
    logic        bit_update;
    logic [3:0]  lock_shift;
    logic [3:0]  cn0_log;
    loop_coef_t  pll_k1;
    loop_coef_t  pll_k2;
    loop_coef_t  pll_k3;
    loop_coef_t  fll_k1;
    loop_coef_t  fll_k2;
    loop_coef_t  dll_k1;
    loop_coef_t  dll_k2;
    loop_coef_t  code_aid;
    logic [7:0]  phase_lock_on;
    logic [7:0]  phase_lock_off;
    logic [11:0] code_lock_on;
    logic [11:0] code_lock_off;
    loop_coef_t  pll_bit_k1;
    loop_coef_t  pll_bit_k2;
    loop_coef_t  pll_bit_k3;
    loop_coef_t  fll_bit_k1;
    loop_coef_t  fll_bit_k2;
  } loop_cfg_t;

  // Register reset values: FLL 10 Hz, PLL 15 Hz, first-order DLL 1 Hz, and
  // for bit intervals FLL 2 Hz and PLL 5 Hz
  localparam loop_cfg_t LOOP_CFG_RESET = '{
      fll_enable: 1'b1,
      dll_order2: 1'b0,
      bit_update: 1'b0,
      lock_shift: 4'd5,
      cn0_log: 4'd6,
      pll_k1: '{shift: 5'd13, mantissa: 16'd50145},
      pll_k2: '{shift: 5'd6, mantissa: 16'd43529},
      pll_k3: '{shift: 5'd0, mantissa: 16'd37786},
      fll_k1: '{shift: 5'd7, mantissa: 16'd47828},
      fll_k2: '{shift: 5'd1, mantissa: 16'd56014},
      dll_k1: '{shift: 5'd3, mantissa: 16'd33587},
      dll_k2: '{shift: 5'd14, mantissa: 16'd61220},
      code_aid: '{shift: 5'd10, mantissa: 16'd43577},
      phase_lock_on: 8'd128,
      phase_lock_off: 8'd77,
      code_lock_on: 12'd768,
      code_lock_off: 12'd410,
      pll_bit_k1: '{shift: 5'd18, mantissa: 16'd59432},
      pll_bit_k2: '{shift: 5'd9, mantissa: 16'd38692},
      pll_bit_k3: '{shift: 5'd2, mantissa: 16'd50381},
      fll_bit_k1: '{shift: 5'd12, mantissa: 16'd61220},
      fll_bit_k2: '{shift: 5'd3, mantissa: 16'd44811}
  };

  // ---------------------------------------------------------------------------
  // Acquisition
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ACQ_MODE_EXHAUSTIVE = 2'd0,
    ACQ_MODE_TWO_STEP   = 2'd1,
    ACQ_MODE_FOLD       = 2'd2
  } acq_mode_e;

  typedef enum logic [2:0] {
    ACQ_DETECTED     = 3'd0,
    ACQ_NOT_DETECTED = 3'd1,
    ACQ_ABORTED      = 3'd2,
    ACQ_REJECTED     = 3'd3
  } acq_status_e;

  typedef struct packed {
    logic [CHIP_W-1:0]    g2_init;
    logic [JOB_TAG_W-1:0] tag;
    logic [NCO_W-1:0]     doppler_centre;
    logic [NCO_W-1:0]     doppler_step;
    logic [ACQ_BIN_W-1:0] bin_count;
    logic [ACQ_SEG_W-1:0] segment_length;
    logic [7:0]           segment_count;
    logic [7:0]           checkpoint_spacing;
    logic [3:0]           energy_shift;
    acq_mode_e            mode;
    logic                 fresh_capture;
    logic [15:0]          threshold_coarse;
    logic [15:0]          threshold_fine;
    logic [2:0]           fold_ratio;
  } acq_job_t;

  // Job from a second source into the queue (valid/ready)
  typedef struct packed {
    logic     valid;
    acq_job_t job;
  } acq_job_req_t;

  typedef struct packed {
    logic    capture_now;
    logic    capture_at_time;
    rxtime_t capture_time;
    logic    retain;
  } snap_cfg_t;

  typedef struct packed {
    logic [3:0]           queue_level;
    logic                 busy;
    logic                 capturing;
    logic                 snapshot_valid;
    logic [SNAP_ID_W-1:0] snapshot_id;
    rxtime_t              snapshot_time;
  } acq_status_t;

  // Capture request from mnm_acqctl to mnm_snap
  typedef struct packed {
    logic                 valid;
    logic                 at_time;
    rxtime_t              capture_time;
    logic [SNAP_ID_W-1:0] snapshot_id;
  } capture_req_t;

  typedef struct packed {
    logic                    capturing;
    logic                    valid;
    logic [SNAP_ID_W-1:0]    snapshot_id;
    rxtime_t                 snapshot_time;
    logic [SNAP_INDEX_W-1:0] written;
  } snap_status_t;

  // Replay request from mnm_acqctl to mnm_snap (one per pass)
  typedef struct packed {
    logic                    valid;
    logic [SNAP_INDEX_W-1:0] start;
    logic [SNAP_INDEX_W-1:0] count;
  } replay_req_t;

  typedef struct packed {
    logic    valid;
    sample_t sample;
  } replay_sample_t;

  // One pass of 256 lanes at one Doppler hypothesis. Lane 0 tests the
  // half-chip phase code_base, and code_block 7 masks lanes 254 and 255. A
  // folded pass wipes with fold + 1 NCOs spaced by fold_step.
  typedef struct packed {
    logic                   valid;
    logic [NCO_W-1:0]       doppler;
    logic [2:0]             code_block;
    logic [ACQ_PHASE_W-1:0] code_base;
    logic [CHIP_W-1:0]      g2_init;
    logic                   new_code;
    logic [ACQ_SEG_W-1:0]   segment_length;
    logic [7:0]             segment_count;
    logic [7:0]             checkpoint_spacing;
    logic [3:0]             energy_shift;
    logic [1:0]             fold;
    logic [NCO_W-1:0]       fold_step;
    logic [3:0]             pass_tag;
  } acq_pass_t;

  // Drain output: one lane energy per cycle at checkpoints and the dwell end
  typedef struct packed {
    logic                    valid;
    logic [3:0]              pass_tag;
    logic [7:0]              lane;
    logic [7:0]              checkpoint;
    logic                    last;
    logic [ACQ_ENERGY_W-1:0] energy;
  } acq_drain_t;

  // ---------------------------------------------------------------------------
  // Bit and lock stage of the loop
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [5:0]           bsync_count;
    logic [5:0]           bsync_margin;
    logic                 bsync_plock_req;
    cn0_t                 loss_cn0_min;
    logic [15:0]          loss_count;
    logic [NCO_W-1:0]     reacq_step;
    logic [ACQ_BIN_W-1:0] reacq_bins;
    logic [ACQ_SEG_W-1:0] reacq_segment_length;
    logic [7:0]           reacq_segment_count;
    logic [3:0]           reacq_energy_shift;
    logic [7:0]           reacq_checkpoint;
    logic [15:0]          reacq_threshold_coarse;
    logic [15:0]          reacq_threshold_fine;
    logic                 count_clear;
  } post_cfg_t;

  typedef struct packed {
    channel_mask_t synced;
    channel_mask_t lost;
    channel_mask_t reacq_pending;
    logic [31:0]   reacq_pushed;
    logic [31:0]   reacq_refused;
    logic [31:0]   reacq_cancelled;
    logic [31:0]   record_drops;
    logic          loss_event;
  } post_status_t;

  // ---------------------------------------------------------------------------
  // Power
  // ---------------------------------------------------------------------------
  localparam int unsigned SLEEP_TICKS_W = 24;
  localparam int unsigned WAKE_MS_W = 16;
  localparam int unsigned SLEEP_STATE_W = 4;

  typedef struct packed {
    logic                     gate_enable;
    logic                     acq_keep;
    logic                     cal_enable;
    logic [3:0]               cal_k;
    logic [2:0]               cal_avg_log2;
    logic                     count_clear;
    logic                     sleep_request;
    logic                     duty_enable;
    logic                     acq_retain;
    logic [SLEEP_TICKS_W-1:0] sleep_ticks;
    logic [WAKE_MS_W-1:0]     wake_ms;
    logic                     time_unknown_clear;
  } pwr_cfg_t;

  typedef struct packed {
    logic                     acq_req;
    logic                     acq_ack;
    logic                     acq_iso;
    logic                     snap_req;
    logic                     snap_ack;
    logic                     snap_iso;
    logic [31:0]              tick_count;
    logic                     wake_req;
    logic                     cal_valid;
    logic [31:0]              cal_value;
    logic [31:0]              cycle_count;
    logic [31:0]              eng0_on_count;
    logic [31:0]              eng1_on_count;
    logic [SLEEP_STATE_W-1:0] sleep_state;
    logic                     acq_stop;
    logic                     time_unknown;
    logic                     nominal;
    logic [31:0]              sleep_count;
    logic [31:0]              sleep_elapsed;
    logic [31:0]              sleep_resume;
    logic                     wake_event;
  } pwr_status_t;

  // ---------------------------------------------------------------------------
  // Sleep and wake
  // ---------------------------------------------------------------------------
  localparam int unsigned RESUME_BLOCKS = 8;
  localparam int unsigned PROP_SAMPLES_W = 32;
  localparam int unsigned PROP_COUNT_W = 32;

  // Sleep control from the power unit to the tracking engines
  typedef struct packed {
    logic   hold;
    logic   start;
    block_t resume_block;
  } sleep_trk_ctrl_t;

  typedef struct packed {
    logic   held;
    block_t stop_block;
    logic   done;
  } sleep_trk_status_t;

  // Sleep control from the power unit to the receiver time unit
  typedef struct packed {
    logic    asleep;
    logic    note;
    logic    set;
    rxtime_t elapsed;
    logic    resume;
    block_t  resume_block;
  } sleep_tbase_ctrl_t;

  // One channel's state at the stop block, sent to the loop datapath
  typedef struct packed {
    logic                      valid;
    channel_t                  channel;
    logic [PROP_SAMPLES_W-1:0] samples;
    logic [NCO_W-1:0]          carr_phase;
    logic [NCO_W-1:0]          carr_freq;
    logic [CHIP_W-1:0]         code_chip;
    logic [NCO_W-1:0]          code_frac;
    logic [NCO_W-1:0]          code_rate;
    logic                      start_epoch;
    logic                      host_loop;
    logic [GEN_W-1:0]          generation;
  } prop_req_t;

  // The same channel at the resume block, with the whole cycles and epochs
  typedef struct packed {
    logic                           valid;
    channel_t                       channel;
    logic        [NCO_W-1:0]        carr_freq;
    logic        [NCO_W-1:0]        code_rate;
    logic        [NCO_W-1:0]        carr_phase;
    logic        [CHIP_W-1:0]       code_chip;
    logic        [NCO_W-1:0]        code_frac;
    logic        [CHIP_W-1:0]       chip_steps;
    logic signed [PROP_COUNT_W-1:0] carr_cycles;
    logic        [PROP_COUNT_W-1:0] code_epochs;
  } prop_rsp_t;

  // Whole carrier cycles and code epochs of one channel over a sleep
  typedef struct packed {
    logic                           valid;
    channel_t                       channel;
    logic signed [PROP_COUNT_W-1:0] carr_cycles;
    logic        [PROP_COUNT_W-1:0] code_epochs;
  } prop_report_t;

  // Code epochs of one channel from the stop block to the resume block, to
  // the bit and lock stage
  typedef struct packed {
    logic                    valid;
    channel_t                channel;
    logic [PROP_COUNT_W-1:0] epochs;
  } prop_post_t;

endpackage
