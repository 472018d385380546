// =============================================================================
// mnm_snap_pkg.sv : snapshot word layout and bank addressing
// =============================================================================

package mnm_snap_pkg;

  import mnm_pkg::*;

  // ---------------------------------------------------------------------------
  // Word layout
  // ---------------------------------------------------------------------------
  localparam int unsigned SAMPLE_W = $bits(sample_t);
  localparam int unsigned WORD_W = 32;
  localparam int unsigned SAMPLES_PER_WORD = WORD_W / SAMPLE_W;
  localparam int unsigned FIELD_W = $clog2(SAMPLES_PER_WORD);
  localparam int unsigned SNAP_WORDS = SNAP_SAMPLES / SAMPLES_PER_WORD;
  localparam int unsigned WORD_INDEX_W = $clog2(SNAP_WORDS + 1);
  localparam int unsigned BANK_ADDR_W = $clog2(SNAP_BANK_WORDS);
  localparam int unsigned BANK_SEL_W = WORD_INDEX_W - BANK_ADDR_W;

  localparam logic [FIELD_W-1:0] LAST_FIELD = FIELD_W'(SAMPLES_PER_WORD - 1);
  localparam logic [WORD_INDEX_W-1:0] LAST_WORD = WORD_INDEX_W'(SNAP_WORDS - 1);

  typedef logic [FIELD_W-1:0] field_t;
  typedef logic [WORD_INDEX_W-1:0] word_count_t;

  // Word m / 8 of the snapshot is word (m / 8) mod 1024 of bank (m / 8) / 1024
  typedef struct packed {
    logic [BANK_SEL_W-1:0]  bank;
    logic [BANK_ADDR_W-1:0] address;
  } word_index_t;

  // ---------------------------------------------------------------------------
  // Replay queues
  // ---------------------------------------------------------------------------
  localparam int unsigned REQUEST_DEPTH = 2;
  localparam int unsigned PREFETCH_DEPTH = 4;

  typedef struct packed {
    logic [SNAP_INDEX_W-1:0] start;
    logic [SNAP_INDEX_W-1:0] count;
  } request_t;

  // One snapshot word with the fields of it that belong to the stream
  typedef struct packed {
    logic [WORD_W-1:0] word;
    field_t            first;
    field_t            last;
  } prefetch_t;

endpackage
