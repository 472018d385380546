// =============================================================================
// mnm_loop_post_pkg.sv : bit and lock stage row layout
// =============================================================================

package mnm_loop_post_pkg;

  import mnm_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned ROW_WORDS = 8;
  localparam int unsigned ROW_WORD_W = 3;
  localparam int unsigned ROW_W = ROW_WORDS * 32;
  localparam int unsigned HIST_BINS = 20;
  localparam int unsigned HIST_W = 6;
  localparam int unsigned BIT_SUM_W = ACC_W + 5;
  localparam int unsigned LOSS_W = 16;
  localparam int unsigned EPOCH_W = BLOCK_W + BLOCK_POS_W;
  localparam int unsigned PACK_W = 5;
  localparam int unsigned PHASE_DATA_W = BIT_PHASE_W + 2 * HIST_W + HIST_BINS * HIST_W;
  localparam int unsigned SPARE_W = ROW_W - EPOCH_W - LOSS_W - PHASE_DATA_W - 2 - BIT_PHASE_W
      - GEN_W - PACK_W - 2;

  localparam logic [BIT_PHASE_W-1:0] GPS_LAST = BIT_PHASE_W'(19);
  localparam logic [BIT_PHASE_W-1:0] SBAS_LAST = BIT_PHASE_W'(1);

  typedef logic [HIST_W-1:0] hist_t;
  typedef logic signed [BIT_SUM_W-1:0] bit_sum_t;
  typedef logic [EPOCH_W-1:0] epoch_t;

  // ---------------------------------------------------------------------------
  // Channel row
  // ---------------------------------------------------------------------------
  // Before bit sync the phase data holds the histogram, after it the bit
  // being summed and the record being filled. Epoch times are kept as block
  // and position, two bits short of a receiver time. After a sleep the
  // record packing restarts, so the packed count is kept apart from the
  // bit number.
  typedef struct packed {
    logic [BIT_PHASE_W-1:0] leader;
    hist_t                  leader_count;
    hist_t                  runner_count;
    hist_t [HIST_BINS-1:0]  counts;
  } histogram_t;

  typedef struct packed {
    logic [PHASE_DATA_W-32-32-BIT_SUM_W-EPOCH_W-1:0] spare;
    logic [31:0]                                     buffer;
    logic [31:0]                                     number;
    bit_sum_t                                        total;
    epoch_t                                          first_epoch;
  } bit_fill_t;

  typedef struct packed {
    logic [SPARE_W-1:0]      spare;
    logic                    gap;
    logic                    discard;
    logic [PACK_W-1:0]       packed_count;
    epoch_t                  last_epoch;
    logic [LOSS_W-1:0]       loss_count;
    logic                    cn0_known;
    logic [PHASE_DATA_W-1:0] phase_data;
    logic                    last_sign;
    logic [BIT_PHASE_W-1:0]  index;
    logic [GEN_W-1:0]        generation;
  } row_t;

endpackage
