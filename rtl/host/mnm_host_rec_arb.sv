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
  logic    [NUM_SOURCES-1:0]      offer_q;
  logic    [   SOURCE_W-1:0]      offer_source_q;
  logic                           stage_free_next;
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

  // Ready is an offer registered in the cycle before the stage frees, so it
  // never depends on a valid of its own cycle. A record dropped at word 0
  // leaves one idle cycle. An offer still open as the sleep block rises is
  // honoured and counted in busy.
  assign stage_free_next = !stage_valid_q || stage_done || (stage_write && stage_word_q == LAST_WORD - 1'b1);
  assign take = (offer_q & source_valid) != '0;
  assign busy = stage_valid_q || offer_q != '0;
  assign source_ready = offer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q        <= '0;
      offer_source_q <= '0;
    end else begin
      offer_q <= '0;
      if (grant_valid && !block && !take && stage_free_next) begin
        offer_q[grant] <= 1'b1;
        offer_source_q <= grant;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_q <= '0;
    end else if (take) begin
      priority_q <= offer_source_q == SOURCE_W'(NUM_SOURCES - 1) ? '0 : offer_source_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (take) begin
      stage_record_q <= source_record[offer_source_q].record;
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
        stage_ring_q  <= source_record[offer_source_q].ring;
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
