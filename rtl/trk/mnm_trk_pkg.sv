// =============================================================================
// mnm_trk_pkg.sv : tracking engine and code generator types
// =============================================================================

package mnm_trk_pkg;

  import mnm_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned LFSR_W = 10;
  localparam int unsigned HISTORY_W = 4;
  localparam int unsigned JUMP_STEPS = 10;
  localparam int unsigned WIPE_W = 6;
  localparam int unsigned WRAP_W = 2;
  localparam int unsigned REPORT_WRAP_W = 8;
  localparam int unsigned EARLY_W = 8;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned UPDATE_TARGET_W = 16;

  localparam logic [CHIP_W-1:0] LAST_CHIP = CHIP_W'(CHIPS_PER_CODE - 1);
  localparam logic [BLOCK_POS_W-1:0] LAST_POSITION = '1;

  // ---------------------------------------------------------------------------
  // Context RAM layout
  // ---------------------------------------------------------------------------
  // The address is {word, channel}, so each channel owns one word in every
  // 32-word row and no multiplier is needed.
  localparam int unsigned CTX_WORDS = 13;
  localparam int unsigned CTX_WORD_INDEX_W = 4;
  localparam int unsigned CTX_DEPTH = 512;
  localparam int unsigned CTX_ADDR_W = CTX_WORD_INDEX_W + CHANNEL_W;
  localparam int unsigned CTX_ACC_WORDS = 6;
  localparam int unsigned ACC_SET_W = NUM_CORRELATORS * 2 * ACC_W;

  localparam int unsigned CTX_CARR_PHASE = 0;
  localparam int unsigned CTX_CARR_FREQ = 1;
  localparam int unsigned CTX_CODE_FRAC = 2;
  localparam int unsigned CTX_CODE_RATE = 3;
  localparam int unsigned CTX_CODE_STATE = 4;
  localparam int unsigned CTX_CONFIG = 5;
  localparam int unsigned CTX_DYNAMIC = 6;
  localparam int unsigned CTX_ACC = 7;

  localparam int unsigned CTX_FIRST_EPOCH_BIT = HISTORY_W + 1 + WRAP_W;

  typedef logic [CTX_WORD_INDEX_W-1:0] ctx_word_t;
  typedef logic [CTX_ADDR_W-1:0] ctx_addr_t;
  typedef logic [LFSR_W-1:0] lfsr_t;
  typedef logic signed [WRAP_W-1:0] wrap_t;
  typedef logic [CTX_WORDS-1:0][WORD_W-1:0] ctx_words_t;

  typedef struct packed {
    logic [1:0]        reserved;
    lfsr_t             g2;
    lfsr_t             g1;
    logic [CHIP_W-1:0] chip;
  } ctx_code_state_t;

  typedef struct packed {
    logic [1:0]           reserved;
    logic                 reacq_enable;
    logic                 sbas;
    logic                 host_loop;
    logic [SPACING_W-1:0] very_early;
    logic [EARLY_W-1:0]   early;
    logic [CHIP_W-1:0]    g2_init;
  } ctx_config_t;

  typedef struct packed {
    logic [23:0]          reserved;
    logic                 first_epoch;
    wrap_t                wrap;
    logic                 epoch;
    logic [HISTORY_W-1:0] history;
  } ctx_dynamic_t;

  // Ten accumulators in record order, P_I in the lowest bits
  typedef struct packed {
    acc_t vl_q;
    acc_t vl_i;
    acc_t ve_q;
    acc_t ve_i;
    acc_t l_q;
    acc_t l_i;
    acc_t e_q;
    acc_t e_i;
    acc_t p_q;
    acc_t p_i;
  } acc_set_t;

  // ---------------------------------------------------------------------------
  // Code generator interface
  // ---------------------------------------------------------------------------
  // Chip bits of the five replicas, 1 is a chip value of -1
  typedef struct packed {
    logic very_early;
    logic early;
    logic prompt;
    logic late;
    logic very_late;
  } replica_t;

  typedef struct packed {
    logic                 step;
    logic                 load;
    logic [CHIP_W-1:0]    load_chip;
    logic [NCO_W-1:0]     load_frac;
    logic [NCO_W-1:0]     load_rate;
    lfsr_t                load_g1;
    lfsr_t                load_g2;
    logic [HISTORY_W-1:0] load_history;
    logic                 load_epoch;
    logic [EARLY_W-1:0]   load_early;
    logic [SPACING_W-1:0] load_very_early;
    logic                 latch;
    logic                 jump_start;
    logic [CHIP_W-1:0]    jump_chip;
    lfsr_t                jump_g2_init;
  } codegen_ctrl_t;

  typedef struct packed {
    replica_t             replica;
    logic                 epoch;
    logic [NCO_W-1:0]     rate;
    logic [CHIP_W-1:0]    next_chip;
    logic [NCO_W-1:0]     next_frac;
    lfsr_t                next_g1;
    lfsr_t                next_g2;
    logic [HISTORY_W-1:0] next_history;
    logic                 next_epoch;
    logic [CHIP_W-1:0]    latch_chip;
    logic [NCO_W-1:0]     latch_frac;
    logic                 jump_busy;
    lfsr_t                jump_g1;
    lfsr_t                jump_g2;
    logic [HISTORY_W-1:0] jump_history;
  } codegen_out_t;

  // ---------------------------------------------------------------------------
  // Engine datapath interface
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic             issue_valid;
    logic             issue_first;
    sample_t          issue_sample;
    logic [NCO_W-1:0] load_phase;
    logic [NCO_W-1:0] load_freq;
    wrap_t            load_wrap;
    logic             s0_valid;
    replica_t         s0_replica;
    logic             s1_valid;
    logic             s1_first;
    logic             s1_epoch;
    acc_set_t         load_acc;
  } dp_ctrl_t;

  typedef struct packed {
    logic [NCO_W-1:0] phase;
    logic [NCO_W-1:0] freq;
    wrap_t            wrap;
    logic [NCO_W-1:0] next_phase;
    wrap_t            next_wrap;
    acc_set_t         acc_base;
    acc_set_t         acc_next;
  } dp_out_t;

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_READ,
    FETCH_READY,
    FETCH_LOADED
  } fetch_state_e;

  typedef enum logic [1:0] {
    JUMP_IDLE,
    JUMP_WAKE,
    JUMP_REQUEST,
    JUMP_WAIT
  } jump_state_e;

  typedef enum logic [1:0] {
    SLEEP_RUN,
    SLEEP_STOPPED,
    SLEEP_PROPAGATE,
    SLEEP_RESUME
  } sleep_state_e;

  typedef enum logic [2:0] {
    PROP_SELECT,
    PROP_READ,
    PROP_REQUEST,
    PROP_WAIT,
    PROP_JUMP,
    PROP_JUMP_WAIT,
    PROP_WRITE
  } prop_state_e;

  // Generation and loop update result, one cycle after a fetch starts
  typedef struct packed {
    logic [GEN_W-1:0] generation;
    logic             update_hit;
    logic [NCO_W-1:0] update_freq;
    logic [NCO_W-1:0] update_rate;
  } fetch_info_t;

  typedef struct packed {
    logic [GEN_W-1:0]           generation;
    logic [UPDATE_TARGET_W-1:0] target;
    logic [NCO_W-1:0]           carr_freq;
    logic [NCO_W-1:0]           code_rate;
  } update_entry_t;

  // ---------------------------------------------------------------------------
  // Wipeoff tables
  // ---------------------------------------------------------------------------
  localparam logic signed [3:0] WIPE_COS[16] = '{
      4'sd4,
      4'sd3,
      4'sd2,
      4'sd1,
      -4'sd1,
      -4'sd2,
      -4'sd3,
      -4'sd4,
      -4'sd4,
      -4'sd3,
      -4'sd2,
      -4'sd1,
      4'sd1,
      4'sd2,
      4'sd3,
      4'sd4
  };

  localparam logic signed [3:0] WIPE_SIN[16] = '{
      4'sd1,
      4'sd2,
      4'sd3,
      4'sd4,
      4'sd4,
      4'sd3,
      4'sd2,
      4'sd1,
      -4'sd1,
      -4'sd2,
      -4'sd3,
      -4'sd4,
      -4'sd4,
      -4'sd3,
      -4'sd2,
      -4'sd1
  };

  // ---------------------------------------------------------------------------
  // Gold code registers
  // ---------------------------------------------------------------------------
  // Bit k of a register is stage 10 - k, so bit 0 is the output stage and the
  // feedback enters bit 9, as in G2_INIT.
  localparam lfsr_t G1_TAPS = 10'h081;
  localparam lfsr_t G2_TAPS = 10'h197;
  localparam lfsr_t G1_INIT = '1;

  // Column j is the image of state bit j
  typedef lfsr_t [LFSR_W-1:0] lfsr_matrix_t;
  typedef lfsr_matrix_t [JUMP_STEPS-1:0] jump_table_t;

  function automatic lfsr_t lfsr_step(lfsr_t state, lfsr_t taps);
    return {^(state & taps), state[LFSR_W-1:1]};
  endfunction

  function automatic lfsr_t matrix_apply(lfsr_matrix_t matrix, lfsr_t state);
    lfsr_t result;
    result = '0;
    for (int unsigned column = 0; column < LFSR_W; column++) begin
      if (state[column]) begin
        result ^= matrix[column];
      end
    end
    return result;
  endfunction

  // Entry k is the step matrix raised to 2^k, built by repeated squaring
  function automatic jump_table_t jump_table(lfsr_t taps);
    jump_table_t  table_out;
    lfsr_matrix_t power;
    lfsr_matrix_t square;
    for (int unsigned column = 0; column < LFSR_W; column++) begin
      power[column] = lfsr_step(lfsr_t'(1) << column, taps);
    end
    for (int unsigned step = 0; step < JUMP_STEPS; step++) begin
      table_out[step] = power;
      for (int unsigned column = 0; column < LFSR_W; column++) begin
        square[column] = matrix_apply(power, power[column]);
      end
      power = square;
    end
    return table_out;
  endfunction

  localparam jump_table_t G1_JUMP = jump_table(G1_TAPS);
  localparam jump_table_t G2_JUMP = jump_table(G2_TAPS);

endpackage
