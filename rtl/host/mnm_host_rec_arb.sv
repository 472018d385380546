// =============================================================================
// mnm_host_rec_arb.sv : record source arbiter and FIFO word writer
// =============================================================================

module mnm_host_rec_arb
  import mnm_pkg::*;
  import mnm_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Record sources
    input  record_req_t [NUM_SOURCES-1:0] source_record,
    output logic        [NUM_SOURCES-1:0] source_ready,

    // Ring state
    input  logic                 block,
    output logic                 busy,
    input  logic [NUM_RINGS-1:0] ring_run,
    input  logic [NUM_RINGS-1:0] fifo_full,

    // Record FIFO write port
    output logic [ NUM_RINGS-1:0] fifo_wr_en,
    output logic [WORD_SEL_W-1:0] fifo_wr_word,
    output logic [AXI_DATA_W-1:0] fifo_wr_data,
    output logic                  fifo_wr_acq,

    // Drops
    output logic [NUM_RINGS-1:0] fifo_drop,
    output logic [NUM_RINGS-1:0] stop_drop
);

  localparam int unsigned SOURCE_W = $clog2(NUM_SOURCES);
  localparam logic [WORD_SEL_W-1:0] LAST_WORD = WORD_SEL_W'(RECORD_WORDS - 1);

  logic    [NUM_SOURCES-1:0]      source_valid;
  logic    [   SOURCE_W-1:0]      priority_q;
  logic    [   SOURCE_W-1:0]      grant;
  logic                           grant_valid;
  logic                           take;

  logic                           stage_valid_q;
  ring_e                          stage_ring_q;
  record_t                        stage_record_q;
  logic    [ WORD_SEL_W-1:0]      stage_word_q;
  logic                           stage_keep;
  logic                           stage_drop;
  logic                           stage_write;
  logic                           stage_done;
  logic    [  NUM_RINGS-1:0][7:0] seq_q;

  // ---------------------------------------------------------------------------
  // Round robin
  // ---------------------------------------------------------------------------
  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_source_valid
    assign source_valid[source] = source_record[source].valid;
  end

  // Rotating priority, wrapping at the source count
  always_comb begin
    int unsigned index;
    grant       = priority_q;
    grant_valid = 1'b0;
    for (int offset = NUM_SOURCES - 1; offset >= 0; offset--) begin
      index = int'(priority_q) + offset;
      if (index >= NUM_SOURCES) begin
        index = index - NUM_SOURCES;
      end
      if (source_valid[index]) begin
        grant       = SOURCE_W'(index);
        grant_valid = 1'b1;
      end
    end
  end

  // The stage takes a new record in the last cycle of the one it holds. While
  // blocked for sleep it finishes the record it holds and takes no other, so
  // the sources hold theirs.
  assign take = grant_valid && !block && (!stage_valid_q || stage_done);
  assign busy = stage_valid_q;

  always_comb begin
    source_ready = '0;
    source_ready[grant] = take;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_q <= '0;
    end else if (take) begin
      priority_q <= grant == SOURCE_W'(NUM_SOURCES - 1) ? '0 : grant + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (take) begin
      stage_record_q <= source_record[grant].record;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_ring_q  <= RING_MEAS;
      stage_word_q  <= '0;
    end else begin
      if (take) begin
        stage_valid_q <= 1'b1;
        stage_ring_q  <= source_record[grant].ring;
      end else if (stage_done) begin
        stage_valid_q <= 1'b0;
      end
      if (take || stage_done) begin
        stage_word_q <= '0;
      end else if (stage_write) begin
        stage_word_q <= stage_word_q + 1'b1;
      end
    end
  end

  // Keep or drop is decided once, at word 0
  assign stage_keep  = ring_run[stage_ring_q] && !fifo_full[stage_ring_q];
  assign stage_drop  = stage_valid_q && stage_word_q == '0 && !stage_keep;
  assign stage_write = stage_valid_q && !stage_drop;
  assign stage_done  = stage_drop || (stage_write && stage_word_q == LAST_WORD);

  always_comb begin
    fifo_drop = '0;
    stop_drop = '0;
    if (stage_drop) begin
      stop_drop[stage_ring_q] = !ring_run[stage_ring_q];
      fifo_drop[stage_ring_q] = ring_run[stage_ring_q];
    end
  end

  // ---------------------------------------------------------------------------
  // Word writer
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (stage_write && stage_word_q == '0) begin
      seq_q[stage_ring_q] <= seq_q[stage_ring_q] + 1'b1;
    end
  end

  always_comb begin
    fifo_wr_en               = '0;
    fifo_wr_en[stage_ring_q] = stage_write;
  end

  assign fifo_wr_word = stage_word_q;
  assign fifo_wr_acq  = stage_record_q[7:0] == REC_ACQ;

  // Word 0 carries the ring sequence number in bits 31:24
  always_comb begin
    fifo_wr_data = stage_record_q[stage_word_q*AXI_DATA_W+:AXI_DATA_W];
    if (stage_word_q == '0) begin
      fifo_wr_data[31:24] = seq_q[stage_ring_q];
    end
  end

endmodule
