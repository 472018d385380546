// =============================================================================
// mnm_loop_pkg.sv : loop store layout, microcode and datapath types
// =============================================================================

package mnm_loop_pkg;

  import mnm_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned STORE_WORD_W = 4;
  localparam int unsigned STORE_DEPTH = 512;
  localparam int unsigned RECORD_SLOT_WORDS = 8;
  localparam int unsigned SLOT_USED_WORDS = 11;
  localparam int unsigned STORE_ADDR_W = CHANNEL_W + STORE_WORD_W;
  localparam int unsigned QUEUE_DEPTH = NUM_CHANNELS;

  localparam int unsigned STATE_DEPTH = 512;
  localparam int unsigned STATE_WORD_W = 4;
  localparam int unsigned STATE_ADDR_W = CHANNEL_W + STATE_WORD_W;

  localparam int unsigned PC_W = 8;
  localparam int unsigned ITER_W = 4;

  localparam int unsigned CORDIC_IN_W = 20;
  localparam int unsigned CORDIC_W = 24;
  localparam int unsigned CORDIC_STEPS = 14;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned MAGNITUDE_W = 19;

  localparam int unsigned PRODUCT_W = 2 * ACC_W;
  localparam int unsigned MAC_W = PRODUCT_W + 1;
  localparam int unsigned SHIFT_W = 5;

  localparam int unsigned DIV_SUM_W = MAGNITUDE_W + 1;
  localparam int unsigned DIV_REM_W = DIV_SUM_W + 1;
  localparam int unsigned QUOTIENT_W = 16;

  typedef logic [SLOT_USED_WORDS-1:0][31:0] slot_image_t;
  typedef logic signed [CORDIC_IN_W-1:0] cordic_in_t;
  typedef logic [ANGLE_W-1:0] angle_t;
  typedef logic [MAGNITUDE_W-1:0] magnitude_t;

  // ---------------------------------------------------------------------------
  // Dump slot layout
  // ---------------------------------------------------------------------------
  // Words 1 to 7 are those of the DUMP record. Word 0 holds the header fields
  // at their record positions, and the mode in a bit the record leaves 0.
  localparam int unsigned SLOT_CHANNEL_LSB = 8;
  localparam int unsigned SLOT_GEN_LSB = 16;
  localparam int unsigned SLOT_HOST_LOOP_BIT = 24;
  localparam int unsigned SLOT_SBAS_BIT = 25;
  localparam int unsigned SLOT_REACQ_BIT = 26;

  // Words 8 and 9 hold the rates in force at the epoch, word 10 the block
  // bits that the record leaves out
  localparam logic [STORE_WORD_W-1:0] SLOT_CARR_FREQ_WORD = 4'd8;
  localparam logic [STORE_WORD_W-1:0] SLOT_CODE_RATE_WORD = 4'd9;
  localparam logic [STORE_WORD_W-1:0] SLOT_BLOCK_WORD = 4'd10;
  localparam int unsigned BLOCK_HIGH_W = BLOCK_W - 16;

  localparam int unsigned ACC_BASE = 64;
  localparam int unsigned P_I_LSB = ACC_BASE + 0 * ACC_W;
  localparam int unsigned P_Q_LSB = ACC_BASE + 1 * ACC_W;
  localparam int unsigned E_I_LSB = ACC_BASE + 2 * ACC_W;
  localparam int unsigned E_Q_LSB = ACC_BASE + 3 * ACC_W;
  localparam int unsigned L_I_LSB = ACC_BASE + 4 * ACC_W;
  localparam int unsigned L_Q_LSB = ACC_BASE + 5 * ACC_W;
  localparam int unsigned VE_I_LSB = ACC_BASE + 6 * ACC_W;
  localparam int unsigned VE_Q_LSB = ACC_BASE + 7 * ACC_W;
  localparam int unsigned VL_I_LSB = ACC_BASE + 8 * ACC_W;
  localparam int unsigned VL_Q_LSB = ACC_BASE + 9 * ACC_W;

  // ---------------------------------------------------------------------------
  // Loop filter constants
  // ---------------------------------------------------------------------------
  localparam int unsigned UPDATE_DELAY = 10;
  localparam int unsigned FILTER_W = 48;
  localparam int unsigned REG_COUNT = 16;
  localparam int unsigned REG_W = 4;
  localparam int unsigned IMM_W = 6;
  localparam int unsigned MUL_A_W = 26;
  localparam int unsigned MUL_B_W = 18;
  localparam int unsigned MUL_P_W = MUL_A_W + MUL_B_W;
  localparam int unsigned WINDOW_COUNT_W = 9;
  localparam int unsigned WINDOW_COUNT_LSB = 18;
  localparam int unsigned PHASE_LOCK_BIT = 16;
  localparam int unsigned CODE_LOCK_BIT = 17;
  localparam int unsigned LOG_SCALE = 771;
  localparam int unsigned CN0_OFFSET = 8128;

  typedef logic signed [FILTER_W-1:0] filter_t;
  typedef logic [REG_W-1:0] reg_index_t;

  // Channel state words beyond the previous prompt in words 0 and 1
  localparam logic [IMM_W-1:0] WORD_RATE = 6'd2;
  localparam logic [IMM_W-1:0] WORD_FREQ_LOW = 6'd3;
  localparam logic [IMM_W-1:0] WORD_FREQ_HIGH = 6'd4;
  localparam logic [IMM_W-1:0] WORD_CODE = 6'd5;
  localparam logic [IMM_W-1:0] WORD_CARR_BASE = 6'd6;
  localparam logic [IMM_W-1:0] WORD_CODE_BASE = 6'd7;
  localparam logic [IMM_W-1:0] WORD_POWER = 6'd8;
  localparam logic [IMM_W-1:0] WORD_EXCESS = 6'd9;
  localparam logic [IMM_W-1:0] WORD_NOISE = 6'd10;
  localparam logic [IMM_W-1:0] WORD_SUM_POWER = 6'd11;
  localparam logic [IMM_W-1:0] WORD_SUM_NOISE = 6'd12;
  localparam logic [IMM_W-1:0] WORD_STATUS = 6'd13;
  localparam logic [IMM_W-1:0] WORD_FLL_RATE = 6'd14;
  localparam logic [IMM_W-1:0] WORD_HOLD = 6'd15;

  // FLL hold after a loss of phase lock, and the offset of the NCO from the
  // filter frequency as the FLL value sees it
  localparam int unsigned HOLD_W = 7;
  localparam int unsigned FLL_HOLD_DUMPS = 64;
  localparam int unsigned OFFSET_LIMIT_LOG = 20;
  localparam int unsigned CODE_AID_LIMIT_LOG = 25;
  localparam loop_coef_t PERIOD_SAMPLES = '{shift: 5'd16, mantissa: 16'd4092};

  // Bit sums and bit state sit in the words of the channel numbers above 23,
  // four per channel, selected by bit 4 of the word index
  localparam int unsigned BANK_BIT = 4;
  localparam logic [IMM_W-1:0] WORD_BIT_PROMPT = 6'd16;
  localparam logic [IMM_W-1:0] WORD_BIT_EARLY = 6'd17;
  localparam logic [IMM_W-1:0] WORD_BIT_LATE = 6'd18;
  localparam logic [IMM_W-1:0] WORD_BIT_STATE = 6'd19;
  localparam int unsigned BIT_COUNT_W = 5;
  localparam int unsigned BIT_PREV_VALID = 8;
  localparam int unsigned BIT_PREV_LONG = 9;
  localparam int unsigned GPS_BIT_PERIODS = 20;
  localparam int unsigned SBAS_BIT_PERIODS = 2;
  localparam int unsigned GPS_BIT_SHIFT = 7;
  localparam int unsigned SBAS_BIT_SHIFT = 4;

  // Prompt, early and late inputs of the interval being closed
  typedef struct packed {
    acc_t p_i;
    acc_t p_q;
    acc_t e_i;
    acc_t e_q;
    acc_t l_i;
    acc_t l_q;
  } interval_t;

  // Leading-one fraction table, round(256 log2(1 + (f + 1/2) / 32))
  function automatic logic [7:0] log_fraction(input logic [4:0] f);
    unique case (f)
      5'd0:    return 8'd6;
      5'd1:    return 8'd17;
      5'd2:    return 8'd28;
      5'd3:    return 8'd38;
      5'd4:    return 8'd49;
      5'd5:    return 8'd59;
      5'd6:    return 8'd68;
      5'd7:    return 8'd78;
      5'd8:    return 8'd87;
      5'd9:    return 8'd96;
      5'd10:   return 8'd105;
      5'd11:   return 8'd113;
      5'd12:   return 8'd122;
      5'd13:   return 8'd130;
      5'd14:   return 8'd138;
      5'd15:   return 8'd146;
      5'd16:   return 8'd154;
      5'd17:   return 8'd161;
      5'd18:   return 8'd169;
      5'd19:   return 8'd176;
      5'd20:   return 8'd183;
      5'd21:   return 8'd190;
      5'd22:   return 8'd197;
      5'd23:   return 8'd203;
      5'd24:   return 8'd210;
      5'd25:   return 8'd216;
      5'd26:   return 8'd223;
      5'd27:   return 8'd229;
      5'd28:   return 8'd235;
      5'd29:   return 8'd241;
      5'd30:   return 8'd247;
      default: return 8'd253;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // CORDIC angle table
  // ---------------------------------------------------------------------------
  function automatic angle_t cordic_angle(input logic [ITER_W-1:0] step);
    unique case (step)
      4'd0:    return 16'd8192;
      4'd1:    return 16'd4836;
      4'd2:    return 16'd2555;
      4'd3:    return 16'd1297;
      4'd4:    return 16'd651;
      4'd5:    return 16'd326;
      4'd6:    return 16'd163;
      4'd7:    return 16'd81;
      4'd8:    return 16'd41;
      4'd9:    return 16'd20;
      4'd10:   return 16'd10;
      4'd11:   return 16'd5;
      4'd12:   return 16'd3;
      4'd13:   return 16'd1;
      default: return 16'd0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Operand and destination selects
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CORDIC_PROMPT = 2'd0,
    CORDIC_EARLY  = 2'd1,
    CORDIC_LATE   = 2'd2,
    CORDIC_FLL    = 2'd3
  } cordic_source_e;

  typedef enum logic [1:0] {
    SAVE_NONE   = 2'd0,
    SAVE_PROMPT = 2'd1,
    SAVE_EARLY  = 2'd2,
    SAVE_FLL    = 2'd3
  } cordic_save_e;

  typedef enum logic {
    MAC_PREV_I = 1'b0,
    MAC_PREV_Q = 1'b1
  } mac_a_e;

  typedef enum logic {
    MAC_P_I = 1'b0,
    MAC_P_Q = 1'b1
  } mac_b_e;

  typedef enum logic {
    MAC_CROSS = 1'b0,
    MAC_DOT   = 1'b1
  } mac_dest_e;

  // ---------------------------------------------------------------------------
  // Filter operations
  // ---------------------------------------------------------------------------
  typedef enum logic [4:0] {
    F_NOP    = 5'd0,
    F_LD     = 5'd1,
    F_LDW    = 5'd2,
    F_STW    = 5'd3,
    F_STWH   = 5'd4,
    F_ADD    = 5'd5,
    F_SUB    = 5'd6,
    F_SHL    = 5'd7,
    F_SHR    = 5'd8,
    F_SHRH   = 5'd9,
    F_WRAP   = 5'd10,
    F_HIGH   = 5'd11,
    F_CAT    = 5'd12,
    F_CLAMP  = 5'd13,
    F_SCALEN = 5'd14,
    F_LOG    = 5'd15,
    F_FIELD  = 5'd16,
    F_PACK   = 5'd17,
    F_GE     = 5'd18,
    F_MUL    = 5'd19,
    F_MULK   = 5'd20,
    F_SEND   = 5'd21,
    F_LIMIT  = 5'd22,
    F_LDWU   = 5'd23,
    F_BIT    = 5'd24,
    F_BITW   = 5'd25,
    F_ROUND  = 5'd26,
    F_LOW16  = 5'd27,
    F_HIGH16 = 5'd28,
    F_PAIR   = 5'd29,
    F_PUT    = 5'd30,
    F_HOLD   = 5'd31
  } filter_op_e;

  // Sources of F_LD
  typedef enum logic [IMM_W-1:0] {
    SRC_ZERO       = 6'd0,
    SRC_ONE        = 6'd1,
    SRC_P_I        = 6'd2,
    SRC_P_Q        = 6'd3,
    SRC_VE_I       = 6'd4,
    SRC_VE_Q       = 6'd5,
    SRC_VL_I       = 6'd6,
    SRC_VL_Q       = 6'd7,
    SRC_PLL        = 6'd8,
    SRC_FLL        = 6'd9,
    SRC_DLL        = 6'd10,
    SRC_CARR_FREQ  = 6'd11,
    SRC_CODE_RATE  = 6'd12,
    SRC_PLOCK_THR  = 6'd13,
    SRC_CLOCK_THR  = 6'd14,
    SRC_WINDOW     = 6'd15,
    SRC_LOG_SCALE  = 6'd16,
    SRC_CN0_OFFSET = 6'd17,
    SRC_E_I        = 6'd18,
    SRC_E_Q        = 6'd19,
    SRC_L_I        = 6'd20,
    SRC_L_Q        = 6'd21
  } filter_source_e;

  // Coefficients of F_MULK
  typedef enum logic [IMM_W-1:0] {
    COEF_PLL_K1   = 6'd0,
    COEF_PLL_K2   = 6'd1,
    COEF_PLL_K3   = 6'd2,
    COEF_FLL_K1   = 6'd3,
    COEF_FLL_K2   = 6'd4,
    COEF_DLL_K1   = 6'd5,
    COEF_DLL_K2   = 6'd6,
    COEF_CODE_AID = 6'd7,
    COEF_PERIOD   = 6'd8
  } filter_coef_e;

  // Flags written by F_GE
  typedef enum logic [IMM_W-1:0] {
    FLAG_PHASE_LOCK = 6'd0,
    FLAG_CODE_LOCK  = 6'd1,
    FLAG_WINDOW_END = 6'd2,
    FLAG_SIGNAL     = 6'd3,
    FLAG_NOISE      = 6'd4
  } filter_flag_e;

  // Predicates of a filter operation
  typedef enum logic [3:0] {
    COND_ALWAYS     = 4'd0,
    COND_FIRST      = 4'd1,
    COND_LATER      = 4'd2,
    COND_HW         = 4'd3,
    COND_ASSIST     = 4'd4,
    COND_ORDER2     = 4'd5,
    COND_WINDOW_END = 4'd6,
    COND_CN0_NONE   = 4'd7,
    COND_ACCUMULATE = 4'd8,
    COND_BIT_PATH   = 4'd9,
    COND_BIT_CLOSE  = 4'd10,
    COND_CLOSE      = 4'd11,
    COND_SEND       = 4'd12,
    COND_FLL_VALID  = 4'd13
  } filter_cond_e;

  typedef struct packed {
    filter_op_e       op;
    filter_cond_e     cond;
    reg_index_t       dst;
    reg_index_t       a;
    reg_index_t       b;
    logic [IMM_W-1:0] imm;
  } filter_uop_t;

  // ---------------------------------------------------------------------------
  // Microinstruction
  // ---------------------------------------------------------------------------
  // An instruction runs repeat_count + 1 times, and the CORDIC shift is the
  // repetition index. div_setup takes |L| straight from the CORDIC, so it must
  // sit in the instruction that follows the late-envelope iterations.
  typedef struct packed {
    logic                    last;
    logic [ITER_W-1:0]       repeat_count;
    logic                    store_read;
    logic [STORE_WORD_W-1:0] store_word;
    logic                    offer_dump;
    logic                    state_read;
    logic                    state_write;
    logic                    state_word;
    logic                    first_check;
    logic                    fll_check;
    logic                    mac_issue;
    mac_a_e                  mac_a;
    mac_b_e                  mac_b;
    logic                    mac_negate;
    logic                    mac_clear;
    mac_dest_e               mac_dest;
    logic                    norm_find;
    logic                    norm_shift;
    logic                    cordic_load;
    cordic_source_e          cordic_source;
    logic                    cordic_step;
    cordic_save_e            cordic_save;
    logic                    div_setup;
    logic                    div_step;
    logic                    div_finish;
    logic                    disc;
    filter_uop_t             filter;
  } uop_t;

  localparam uop_t UOP_NOP = '0;

  // ---------------------------------------------------------------------------
  // Datapath control
  // ---------------------------------------------------------------------------
  // Every enable of a loop_clk register, valid only in cycles in which the
  // sequencer has kept the loop clock running
  typedef struct packed {
    logic              state_read;
    logic              state_write;
    logic              state_word;
    logic              state_capture;
    logic              state_capture_word;
    logic              first_check;
    logic              fll_check;
    logic              mac_issue;
    mac_a_e            mac_a;
    mac_b_e            mac_b;
    logic              mac_multiply;
    logic              mac_accumulate;
    logic              mac_negate;
    logic              mac_clear;
    mac_dest_e         mac_dest;
    logic              norm_find;
    logic              norm_shift;
    logic              cordic_load;
    cordic_source_e    cordic_source;
    logic              cordic_step;
    logic [ITER_W-1:0] cordic_index;
    cordic_save_e      cordic_save;
    logic              div_setup;
    logic              div_step;
    logic              div_finish;
    logic              filter_issue;
    filter_uop_t       filter;
  } dp_ctrl_t;

  // Dump fields that the datapath reads from the record buffer
  typedef struct packed {
    channel_t               channel;
    logic [GEN_W-1:0]       generation;
    logic                   state_valid;
    logic                   resumed;
    acc_t                   p_i;
    acc_t                   p_q;
    acc_t                   e_i;
    acc_t                   e_q;
    acc_t                   l_i;
    acc_t                   l_q;
    acc_t                   ve_i;
    acc_t                   ve_q;
    acc_t                   vl_i;
    acc_t                   vl_q;
    logic                   host_loop;
    logic                   sbas;
    logic                   synced;
    logic [BIT_PHASE_W-1:0] bit_phase;
    logic [NCO_W-1:0]       carr_freq;
    logic [NCO_W-1:0]       code_rate;
    loop_cfg_t              cfg;
  } dp_operands_t;

  typedef struct packed {
    angle_t                pll;
    angle_t                fll;
    logic                  fll_valid;
    logic [QUOTIENT_W-1:0] dll;
    magnitude_t            magnitude;
    logic                  first;
    logic                  send;
    logic [NCO_W-1:0]      update_carr_freq;
    logic [NCO_W-1:0]      update_code_rate;
    logic                  phase_lock;
    logic                  code_lock;
    logic                  cn0_valid;
    cn0_t                  cn0;
  } dp_results_t;

endpackage
