// =============================================================================
// mnm_acqcorr_pkg.sv : correlator sizes and internal records
// =============================================================================

package mnm_acqcorr_pkg;

  import mnm_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // Sizes that follow the lane count are derived from LANES in the modules
  localparam int unsigned LINES = 2;
  localparam int unsigned CODE_REGS = 2;
  localparam int unsigned LANE_GROUPS = 16;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned TAGS = 2 ** TAG_W;
  localparam int unsigned CODE_BLOCK_W = $clog2(ACQ_BLOCKS);
  localparam int unsigned SEGMENT_W = 8;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned FOLD_NCOS = 4;

  // Wiped sample sized for a fold of four (plus or minus 60)
  localparam int unsigned WIPED_W = 7;

  localparam int unsigned HALF_W = ACQ_LANE_W / 2;
  localparam int unsigned SQUARE_W = 2 * ACQ_LANE_W;
  localparam int unsigned POWER_W = SQUARE_W + 1;

  // Lanes 254 and 255 of block 7 lie past the last code phase. Blocks are
  // 256 phases apart at every lane count.
  localparam int unsigned FIRST_MASKED_LANE = ACQ_PHASES - ACQ_LANES * (ACQ_BLOCKS - 1);

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  typedef logic signed [WIPED_W-1:0] wiped_t;
  typedef logic signed [ACQ_LANE_W-1:0] lane_acc_t;

  typedef struct packed {
    logic   line;
    logic   seg_start;
    logic   seg_end;
    wiped_t wiped_i;
    wiped_t wiped_q;
  } entry_data_t;

  typedef struct packed {
    logic        valid;
    entry_data_t data;
  } entry_t;

  typedef struct packed {
    lane_acc_t sum_i;
    lane_acc_t sum_q;
  } lane_sum_t;

  // ---------------------------------------------------------------------------
  // Pass state
  // ---------------------------------------------------------------------------
  typedef logic [FOLD_NCOS-1:0][NCO_W-1:0] nco_words_t;

  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    nco_words_t              doppler;
    logic [FOLD_NCOS-1:0]    nco_on;
    logic [CODE_BLOCK_W-1:0] code_block;
    logic [ACQ_PHASE_W-1:0]  code_base;
    logic [CHIP_W-1:0]       g2_init;
    logic                    code_sel;
    logic [ACQ_SEG_W-1:0]    segment_length;
    logic [SEGMENT_W-1:0]    segment_count;
    logic [SEGMENT_W-1:0]    checkpoint_spacing;
    logic [SHIFT_W-1:0]      energy_shift;
  } pass_desc_t;

  // Pass as accepted, before its fold NCO words are formed
  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic [NCO_W-1:0]        doppler;
    logic [NCO_W-1:0]        fold_step;
    logic [1:0]              fold;
    logic [CODE_BLOCK_W-1:0] code_block;
    logic [ACQ_PHASE_W-1:0]  code_base;
    logic [CHIP_W-1:0]       g2_init;
    logic                    code_sel;
    logic [ACQ_SEG_W-1:0]    segment_length;
    logic [SEGMENT_W-1:0]    segment_count;
    logic [SEGMENT_W-1:0]    checkpoint_spacing;
    logic [SHIFT_W-1:0]      energy_shift;
  } held_desc_t;

  // Facts of one segment end, shared by all its lane ends
  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [SEGMENT_W-1:0] segment;
    logic                 first;
    logic                 checkpoint;
    logic                 last;
    logic [SHIFT_W-1:0]   energy_shift;
    logic                 top_block;
  } segment_meta_t;

  // ---------------------------------------------------------------------------
  // Wipeoff tables
  // ---------------------------------------------------------------------------
  typedef logic signed [3:0] table_t;

  // Sample levels plus and minus 1 and 3
  function automatic wiped_t sample_level(input logic sign, input logic magnitude);
    wiped_t level;
    level = magnitude ? 7'sd3 : 7'sd1;
    return sign ? -level : level;
  endfunction

  function automatic table_t wipe_cos(input logic [3:0] phase);
    case (phase)
      4'd0, 4'd15: return 4'sd4;
      4'd1, 4'd14: return 4'sd3;
      4'd2, 4'd13: return 4'sd2;
      4'd3, 4'd12: return 4'sd1;
      4'd4, 4'd11: return -4'sd1;
      4'd5, 4'd10: return -4'sd2;
      4'd6, 4'd9:  return -4'sd3;
      default:     return -4'sd4;
    endcase
  endfunction

  function automatic table_t wipe_sin(input logic [3:0] phase);
    case (phase)
      4'd0, 4'd7:   return 4'sd1;
      4'd1, 4'd6:   return 4'sd2;
      4'd2, 4'd5:   return 4'sd3;
      4'd3, 4'd4:   return 4'sd4;
      4'd8, 4'd15:  return -4'sd1;
      4'd9, 4'd14:  return -4'sd2;
      4'd10, 4'd13: return -4'sd3;
      default:      return -4'sd4;
    endcase
  endfunction

endpackage
