// =============================================================================
// mnm_loop_pkg.sv : loop store layout, microcode and datapath types
// =============================================================================

package mnm_loop_pkg;

  import mnm_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned STORE_WORDS = 8;
  localparam int unsigned STORE_WORD_W = 3;
  localparam int unsigned STORE_DEPTH = 256;
  localparam int unsigned STORE_ADDR_W = CHANNEL_W + STORE_WORD_W;
  localparam int unsigned QUEUE_DEPTH = NUM_CHANNELS;

  localparam int unsigned STATE_DEPTH = 512;
  localparam int unsigned STATE_WORD_W = 4;
  localparam int unsigned STATE_ADDR_W = CHANNEL_W + STATE_WORD_W;

  localparam int unsigned PC_W = 5;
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

  typedef logic [STORE_WORDS-1:0][31:0] slot_image_t;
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

  localparam int unsigned ACC_BASE = 64;
  localparam int unsigned P_I_LSB = ACC_BASE + 0 * ACC_W;
  localparam int unsigned P_Q_LSB = ACC_BASE + 1 * ACC_W;
  localparam int unsigned E_I_LSB = ACC_BASE + 2 * ACC_W;
  localparam int unsigned E_Q_LSB = ACC_BASE + 3 * ACC_W;
  localparam int unsigned L_I_LSB = ACC_BASE + 4 * ACC_W;
  localparam int unsigned L_Q_LSB = ACC_BASE + 5 * ACC_W;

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
  } dp_ctrl_t;

  // Dump fields that the datapath reads from the record buffer
  typedef struct packed {
    channel_t         channel;
    logic [GEN_W-1:0] generation;
    logic             state_valid;
    acc_t             p_i;
    acc_t             p_q;
    acc_t             e_i;
    acc_t             e_q;
    acc_t             l_i;
    acc_t             l_q;
  } dp_operands_t;

  typedef struct packed {
    angle_t                pll;
    angle_t                fll;
    logic                  fll_valid;
    logic [QUOTIENT_W-1:0] dll;
    magnitude_t            magnitude;
  } dp_results_t;

endpackage
