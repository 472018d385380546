// =============================================================================
// mnm_snap_replay.sv : replay request queue, word prefetch, sample stream
// =============================================================================

module mnm_snap_replay
  import mnm_pkg::*;
  import mnm_snap_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  replay_req_t                     acqctl_snap_replay,
    output logic                            snap_acqctl_replay_ready,
    input  logic                            acqctl_snap_flush,
    output replay_sample_t                  snap_acqcorr_sample,
    input  logic                            acqcorr_snap_ready,
    input  word_count_t                     words_written,
    input  logic                            banks_open,
    input  logic                            write_busy,
    input  logic           [BANK_SEL_W-1:0] write_bank,
    output logic                            read_valid,
    output word_index_t                     read_word,
    input  logic           [    WORD_W-1:0] read_data
);

  localparam int unsigned REQUEST_LEVEL_W = $clog2(REQUEST_DEPTH + 1);
  localparam int unsigned PREFETCH_LEVEL_W = $clog2(PREFETCH_DEPTH + 1);

  logic                               flushing_q;
  logic                               discard;

  logic                               request_push;
  logic                               request_ready;
  logic                               request_valid;
  logic                               request_pop;
  request_t                           request_head;
  logic        [ REQUEST_LEVEL_W-1:0] unused_request_level;
  logic        [    SNAP_INDEX_W-1:0] request_last;

  logic                               reader_active_q;
  word_index_t                        reader_word_q;
  word_index_t                        reader_last_word_q;
  field_t                             reader_first_field_q;
  field_t                             reader_last_field_q;
  logic                               reader_first_q;
  logic                               reader_on_last;
  logic                               reader_room;
  logic                               reader_load;

  logic                               inflight_q;
  field_t                             inflight_first_q;
  field_t                             inflight_last_q;

  logic                               prefetch_push;
  logic                               unused_prefetch_ready;
  prefetch_t                          prefetch_in;
  logic                               prefetch_valid;
  logic                               prefetch_pop;
  prefetch_t                          prefetch_head;
  logic        [PREFETCH_LEVEL_W-1:0] prefetch_level;

  field_t                             offset_q;
  field_t                             field;
  logic                               sample_fire;

  // ---------------------------------------------------------------------------
  // Flush
  // ---------------------------------------------------------------------------
  // Entries queued before a flush are popped and dropped one per cycle, and
  // nothing new is accepted until both queues are empty.
  assign discard = acqctl_snap_flush || flushing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushing_q <= 1'b0;
    end else if (acqctl_snap_flush) begin
      flushing_q <= 1'b1;
    end else if (flushing_q && !request_valid && !prefetch_valid) begin
      flushing_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Request queue
  // ---------------------------------------------------------------------------
  // Ready comes from flops only. A request offered with the flush is dropped
  // whatever ready shows, as the source withdraws it after the flush.
  assign snap_acqctl_replay_ready = request_ready && !flushing_q;
  assign request_push = acqctl_snap_replay.valid && !discard;

  mnm_sync_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(REQUEST_DEPTH)
  ) u_request_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(request_push),
      .wr_ready(request_ready),
      .wr_data ({acqctl_snap_replay.start, acqctl_snap_replay.count}),
      .rd_valid(request_valid),
      .rd_ready(request_pop),
      .rd_data (request_head),
      .level   (unused_request_level)
  );

  // ---------------------------------------------------------------------------
  // Word reader
  // ---------------------------------------------------------------------------
  // Level plus the read in flight bounds the prefetch queue, so every read
  // finds a free entry when its data returns.
  assign reader_room = PREFETCH_LEVEL_W'(prefetch_level + inflight_q) < PREFETCH_LEVEL_W'(PREFETCH_DEPTH);
  assign reader_on_last = reader_word_q == reader_last_word_q;

  assign read_word = reader_word_q;
  assign read_valid = reader_active_q && reader_room && banks_open && !discard
      && reader_word_q < words_written && !(write_busy && reader_word_q.bank == write_bank);

  // The next request is taken as the last word of the current one is read,
  // so a stream of requests has no gap between them.
  assign reader_load = request_valid && !discard && (!reader_active_q || (read_valid && reader_on_last));
  assign request_pop = request_valid && (discard || reader_load);
  assign request_last = request_head.start + request_head.count - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_active_q <= 1'b0;
    end else if (discard) begin
      reader_active_q <= 1'b0;
    end else if (reader_load) begin
      reader_active_q <= 1'b1;
    end else if (read_valid && reader_on_last) begin
      reader_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (reader_load) begin
      reader_word_q        <= word_index_t'(request_head.start[SNAP_INDEX_W-1:FIELD_W]);
      reader_last_word_q   <= word_index_t'(request_last[SNAP_INDEX_W-1:FIELD_W]);
      reader_first_field_q <= request_head.start[FIELD_W-1:0];
      reader_last_field_q  <= request_last[FIELD_W-1:0];
      reader_first_q       <= 1'b1;
    end else if (read_valid) begin
      reader_word_q  <= reader_word_q + 1'b1;
      reader_first_q <= 1'b0;
    end
  end

  // Read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      inflight_first_q <= reader_first_q ? reader_first_field_q : '0;
      inflight_last_q  <= reader_on_last ? reader_last_field_q : LAST_FIELD;
    end
  end

  // ---------------------------------------------------------------------------
  // Prefetch queue
  // ---------------------------------------------------------------------------
  assign prefetch_push = inflight_q && !discard;
  assign prefetch_in   = '{word: read_data, first: inflight_first_q, last: inflight_last_q};

  mnm_sync_fifo #(
      .WIDTH($bits(prefetch_t)),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(prefetch_push),
      .wr_ready(unused_prefetch_ready),
      .wr_data (prefetch_in),
      .rd_valid(prefetch_valid),
      .rd_ready(prefetch_pop),
      .rd_data (prefetch_head),
      .level   (prefetch_level)
  );

  // ---------------------------------------------------------------------------
  // Sample stream
  // ---------------------------------------------------------------------------
  assign field = prefetch_head.first + offset_q;
  // The sample on offer stays up through a flush cycle, and ready is
  // ignored in that cycle.
  assign snap_acqcorr_sample.valid = prefetch_valid && !flushing_q;
  assign snap_acqcorr_sample.sample = prefetch_head.word[SAMPLE_W*field+:SAMPLE_W];
  assign sample_fire = snap_acqcorr_sample.valid && acqcorr_snap_ready && !acqctl_snap_flush;
  assign prefetch_pop = prefetch_valid && (discard || (sample_fire && field == prefetch_head.last));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= '0;
    end else if (discard || prefetch_pop) begin
      offset_q <= '0;
    end else if (sample_fire) begin
      offset_q <= offset_q + 1'b1;
    end
  end

endmodule
