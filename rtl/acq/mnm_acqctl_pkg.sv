// =============================================================================
// mnm_acqctl_pkg.sv : job, pass, peak and result types of acquisition control
// =============================================================================

package mnm_acqctl_pkg;

  import mnm_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned PASS_TAG_W = 4;
  localparam int unsigned PASS_TAGS = 2 ** PASS_TAG_W;
  localparam int unsigned CODE_BLOCK_W = $clog2(ACQ_BLOCKS);
  localparam int unsigned LANE_W = $clog2(ACQ_LANES);
  localparam int unsigned CYCLES_W = 24;
  localparam int unsigned DWELL_W = SNAP_INDEX_W;
  localparam int unsigned QUEUE_LEVEL_W = $clog2(ACQ_QUEUE_DEPTH + 1);
  localparam int unsigned RECORD_DEPTH = 2;
  localparam int unsigned SLOTS = 2;

  localparam logic [CODE_BLOCK_W-1:0] LAST_BLOCK = CODE_BLOCK_W'(ACQ_BLOCKS - 1);
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(ACQ_LANES - 1);

  // Phases 2046 and 2047 of the last block produce no cell
  localparam logic [LANE_W-1:0] LAST_LANE_OF_LAST_BLOCK = LANE_W'(ACQ_PHASES - 1 - ACQ_LANES * (ACQ_BLOCKS - 1));

  // Limits of a job accepted for search
  localparam logic [ACQ_SEG_W-1:0] SEGMENT_MIN = ACQ_SEG_W'(ACQ_SEG_MIN);
  localparam logic [ACQ_SEG_W-1:0] SEGMENT_MAX = ACQ_SEG_W'(ACQ_SEG_MAX);
  localparam int unsigned DWELL_PRODUCT_W = ACQ_SEG_W + 8;
  localparam logic [DWELL_PRODUCT_W-1:0] DWELL_MAX = DWELL_PRODUCT_W'(SNAP_SAMPLES);

  // The factor-4 coarse dwell (79 x 512) limits a two-step dwell, and the bin
  // count keeps every fine-bin offset within plus and minus 127
  localparam logic [DWELL_PRODUCT_W-1:0] TWO_STEP_DWELL_MAX = DWELL_PRODUCT_W'(40448);
  localparam logic [ACQ_BIN_W-1:0] TWO_STEP_BINS_MAX = ACQ_BIN_W'(236);

  typedef logic [PASS_TAG_W-1:0] pass_tag_t;
  typedef logic [PASS_TAGS-1:0] tag_mask_t;
  typedef logic [CYCLES_W-1:0] cycles_t;
  typedef logic [SNAP_ID_W-1:0] snapshot_id_t;

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  typedef struct packed {
    acq_job_t     job;
    snapshot_id_t snapshot_id;
  } queued_job_t;

  // A dispatched job with the values derived from it at dispatch
  typedef struct packed {
    queued_job_t        entry;
    logic [NCO_W-1:0]   doppler_first;
    logic [DWELL_W-1:0] dwell;
  } context_t;

  // Fields that every pass of one step repeats. A centred step runs one
  // pass per bin around code_centre, a block step eight. Bins run from
  // bin_first to bin_count - 1. A folded step spreads fold_bins bins over
  // its passes, fold_ratio to a pass. A step with same_code keeps the code
  // register of the step before it.
  typedef struct packed {
    logic [CHIP_W-1:0]      g2_init;
    logic [NCO_W-1:0]       doppler_step;
    logic [ACQ_BIN_W-1:0]   bin_first;
    logic [ACQ_BIN_W-1:0]   bin_count;
    logic [ACQ_SEG_W-1:0]   segment_length;
    logic [7:0]             segment_count;
    logic [7:0]             checkpoint_spacing;
    logic [3:0]             energy_shift;
    logic [DWELL_W-1:0]     dwell;
    logic                   centred;
    logic [ACQ_PHASE_W-1:0] code_centre;
    logic                   every_checkpoint;
    logic [2:0]             fold_ratio;
    logic [ACQ_BIN_W-1:0]   fold_bins;
    logic [NCO_W-1:0]       fold_step;
    logic                   same_code;
  } pass_job_t;

  // ---------------------------------------------------------------------------
  // Cells and peaks
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ACQ_PHASE_W-1:0]  phase;
    logic [ACQ_BIN_W-1:0]    bin;
    logic [ACQ_ENERGY_W-1:0] energy;
  } cell_t;

  typedef struct packed {
    logic                    valid;
    logic [ACQ_PHASE_W-1:0]  phase;
    logic [ACQ_BIN_W-1:0]    bin;
    logic [ACQ_ENERGY_W-1:0] energy;
  } peak_t;

  // Entry 0 is the largest
  typedef peak_t [ACQ_PEAKS-1:0] peak_list_t;

  // What the drain needs to know about a pass issued under a tag
  typedef struct packed {
    logic                    final_pass;
    logic [ACQ_BIN_W-1:0]    bin;
    logic [CODE_BLOCK_W-1:0] block;
    logic                    centred;
    logic [ACQ_PHASE_W-1:0]  base;
    logic                    every_checkpoint;
  } tag_entry_t;

  // Steps as the record numbers them
  typedef enum logic [1:0] {
    STEP_SEARCH = 2'd0,
    STEP_FIRST  = 2'd1,
    STEP_SECOND = 2'd2
  } step_e;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  typedef struct packed {
    acq_status_e          status;
    logic [JOB_TAG_W-1:0] tag;
    snapshot_id_t         snapshot_id;
    cycles_t              cycles;
    logic [7:0]           segments;
    step_e                step;
    logic [2:0]           factor;
    logic [ACQ_BIN_W-1:0] bin;
    peak_list_t           peaks;
  } result_t;

  function automatic record_t acq_record(input result_t result);
    record_t record;
    record = '0;

    // Word 0
    record[7:0] = REC_ACQ;
    record[15:13] = result.status;
    record[23:16] = result.tag;

    // Word 1, the winning cell
    if (result.peaks[0].valid) begin
      record[32+:ACQ_PHASE_W] = result.peaks[0].phase;
      record[43+:ACQ_BIN_W]   = result.bin;
    end
    record[51+:8] = result.segments;
    record[59+:2] = result.step;
    record[61+:3] = result.factor;

    // Word 2
    record[64+:SNAP_ID_W] = result.snapshot_id;
    record[72+:CYCLES_W] = result.cycles;

    // Words 3 to 7, E1 to E5
    for (int unsigned rank = 0; rank < ACQ_PEAKS; rank++) begin
      if (result.peaks[rank].valid) begin
        record[96+32*rank+:ACQ_ENERGY_W] = result.peaks[rank].energy;
      end
    end
    return record;
  endfunction

endpackage
