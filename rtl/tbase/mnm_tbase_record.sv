// =============================================================================
// mnm_tbase_record.sv : measurement and timemark record sequencer
// =============================================================================

module mnm_tbase_record
  import mnm_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 epoch_done,
    input  rxtime_t              epoch_time,
    input  channel_mask_t        epoch_channels,
    input  logic                 capture_busy,
    output logic                 capture_rd_en,
    output logic          [ 7:0] capture_rd_addr,
    input  logic          [31:0] capture_rd_data,
    input  logic                 mark_valid,
    input  rxtime_t              mark_time,
    input  logic          [ 2:0] mark_phase,
    input  logic                 mark_lost,
    input  logic                 skip_valid,
    input  rxtime_t              skip_t0,
    input  rxtime_t              skip_t1,
    input  logic          [31:0] skip_counts,
    output record_req_t          record,
    input  logic                 record_ready,
    output logic          [31:0] epoch_count,
    output logic          [31:0] lost_count,
    output logic                 epoch_busy
);

  // Four places for timemarks and one kept for the SKIPPED record
  localparam int unsigned EVENT_DEPTH = 5;
  localparam int unsigned MARK_PLACES = 4;
  localparam int unsigned LOST_W = 8;
  localparam int unsigned EVENT_LEVEL_W = $clog2(EVENT_DEPTH + 1);
  localparam int unsigned CAPTURE_WORDS = 7;
  localparam int unsigned WORD_SEL_W = 3;

  typedef struct packed {
    logic       skipped;
    rxtime_t    slot;
    logic [2:0] phase;
  } mark_t;

  typedef enum logic [2:0] {
    IDLE,
    NEXT_CHANNEL,
    READ,
    SEND_EVENT,
    SEND_HEADER,
    SEND_MEAS
  } state_e;

  state_e                            state_q;
  logic          [             31:0] word_q           [RECORD_WORDS];
  logic                              epoch_pending_q;
  rxtime_t                           epoch_time_q;
  channel_mask_t                     epoch_channels_q;
  channel_mask_t                     remaining_q;
  logic          [EVENT_LEVEL_W-1:0] events_ahead_q;
  logic          [             31:0] epoch_count_q;
  channel_t                          channel_q;
  logic          [   WORD_SEL_W-1:0] issue_word_q;
  logic          [   WORD_SEL_W-1:0] fill_word_q;
  logic                              fill_valid_q;
  channel_t                          lowest_channel;

  // ---------------------------------------------------------------------------
  // Timemark queue
  // ---------------------------------------------------------------------------
  logic                              event_rd_valid;
  logic                              event_pop;
  mark_t                             event_rd_data;
  logic          [EVENT_LEVEL_W-1:0] event_level;
  logic                              event_first;
  mark_t                             event_wr_data;
  logic                              event_wr_valid;
  logic                              mark_fits;
  logic                              mark_dropped;
  logic                              skip_pending_q;
  logic                              skip_write;
  logic                              lost_now;
  logic          [       LOST_W-1:0] lost_since_q;
  logic          [             31:0] lost_count_q;

  // A timemark that finds four queued is dropped, TMARK still holds it. The
  // SKIPPED record waits a cycle for a timemark written in the same cycle.
  assign mark_fits      = event_level < EVENT_LEVEL_W'(MARK_PLACES);
  assign mark_dropped   = mark_valid && !mark_fits;
  assign skip_write     = skip_pending_q && !mark_valid;
  assign event_wr_valid = (mark_valid && mark_fits) || skip_write;
  assign event_wr_data  = '{skipped: !mark_valid, slot: mark_time, phase: mark_phase};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_pending_q <= 1'b0;
    end else if (skip_valid) begin
      skip_pending_q <= 1'b1;
    end else if (skip_write) begin
      skip_pending_q <= 1'b0;
    end
  end

  mnm_sync_fifo #(
      .WIDTH($bits(mark_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(event_wr_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      // The level keeps a place free for SKIPPED, so ready is never low here
      .wr_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .wr_data (event_wr_data),
      .rd_valid(event_rd_valid),
      .rd_ready(event_pop),
      .rd_data (event_rd_data),
      .level   (event_level)
  );

  // Timemarks queued before an epoch closed are sent ahead of its records,
  // and later ones after them. The ring then sees both in the order made.
  assign event_first = event_rd_valid && (events_ahead_q != '0 || !epoch_pending_q);
  assign event_pop   = state_q == IDLE && event_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_ahead_q <= '0;
    end else if (epoch_done) begin
      events_ahead_q <= event_level - EVENT_LEVEL_W'(event_pop);
    end else if (event_pop && events_ahead_q != '0) begin
      events_ahead_q <= events_ahead_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lost timemarks
  // ---------------------------------------------------------------------------
  // The count since the last EVENT record goes into the next one formed. A
  // loss in the cycle of forming it belongs to the record after.
  assign lost_now = mark_dropped || mark_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_since_q <= '0;
      lost_count_q <= '0;
    end else begin
      if (event_pop) begin
        lost_since_q <= LOST_W'(lost_now);
      end else if (lost_now && lost_since_q != '1) begin
        lost_since_q <= lost_since_q + 1'b1;
      end

      if (lost_now && lost_count_q != '1) begin
        lost_count_q <= lost_count_q + 1'b1;
      end
    end
  end

  assign lost_count = lost_count_q;

  // ---------------------------------------------------------------------------
  // Epoch bookkeeping
  // ---------------------------------------------------------------------------
  always_comb begin
    lowest_channel = '0;
    for (int channel = NUM_CHANNELS - 1; channel >= 0; channel--) begin
      if (remaining_q[channel]) begin
        lowest_channel = channel_t'(channel);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_pending_q  <= 1'b0;
      epoch_time_q     <= '0;
      epoch_channels_q <= '0;
      epoch_count_q    <= '0;
    end else if (epoch_done) begin
      epoch_pending_q  <= 1'b1;
      epoch_time_q     <= epoch_time;
      epoch_channels_q <= epoch_channels;
    end else if (state_q == NEXT_CHANNEL && remaining_q == '0) begin
      epoch_pending_q <= 1'b0;
      epoch_count_q   <= epoch_count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= IDLE;
      remaining_q  <= '0;
      channel_q    <= '0;
      issue_word_q <= '0;
    end else begin
      unique case (state_q)
        IDLE: begin
          if (event_first) begin
            state_q <= SEND_EVENT;
          end else if (epoch_pending_q) begin
            state_q     <= SEND_HEADER;
            remaining_q <= epoch_channels_q;
          end
        end
        NEXT_CHANNEL: begin
          if (remaining_q == '0) begin
            state_q <= IDLE;
          end else if (!capture_busy) begin
            state_q      <= READ;
            channel_q    <= lowest_channel;
            issue_word_q <= '0;
          end
        end
        READ: begin
          if (issue_word_q != WORD_SEL_W'(CAPTURE_WORDS)) begin
            issue_word_q <= issue_word_q + 1'b1;
          end else if (!fill_valid_q) begin
            state_q <= SEND_MEAS;
          end
        end
        SEND_EVENT: begin
          if (record_ready) begin
            state_q <= IDLE;
          end
        end
        SEND_HEADER: begin
          if (record_ready) begin
            state_q <= NEXT_CHANNEL;
          end
        end
        SEND_MEAS: begin
          if (record_ready) begin
            state_q                <= NEXT_CHANNEL;
            remaining_q[channel_q] <= 1'b0;
          end
        end
        default: state_q <= IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Capture reads
  // ---------------------------------------------------------------------------
  assign capture_rd_en   = state_q == READ && issue_word_q != WORD_SEL_W'(CAPTURE_WORDS);
  assign capture_rd_addr = {channel_q, issue_word_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
      fill_word_q  <= '0;
    end else begin
      fill_valid_q <= capture_rd_en;
      fill_word_q  <= issue_word_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Record words
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (event_pop && event_rd_data.skipped) begin
      word_q[0] <= {24'd0, REC_EVENT};
      word_q[1] <= {8'd0, lost_since_q, 7'd0, lost_since_q != '0, EVENT_SKIPPED};
      word_q[2] <= skip_t1[31:0];
      word_q[3] <= {16'd0, skip_t1[47:32]};
      word_q[4] <= skip_counts;
      word_q[5] <= skip_t0[31:0];
      word_q[6] <= {16'd0, skip_t0[47:32]};
      word_q[7] <= '0;
    end else if (event_pop) begin
      word_q[0] <= {24'd0, REC_EVENT};
      word_q[1] <= {8'd0, lost_since_q, 7'd0, lost_since_q != '0, EVENT_TIMEMARK};
      word_q[2] <= event_rd_data.slot[31:0];
      word_q[3] <= {13'd0, event_rd_data.phase, event_rd_data.slot[47:32]};
      for (int word = 4; word < RECORD_WORDS; word++) begin
        word_q[word] <= '0;
      end
    end else if (state_q == IDLE && epoch_pending_q) begin
      word_q[0] <= {24'd0, REC_MEAS_HDR};
      word_q[1] <= epoch_time_q[31:0];
      word_q[2] <= {epoch_count_q[15:0], epoch_time_q[47:32]};
      word_q[3] <= {8'd0, epoch_channels_q};
      for (int word = 4; word < RECORD_WORDS; word++) begin
        word_q[word] <= '0;
      end
    end else if (fill_valid_q) begin
      unique case (fill_word_q)
        3'd0: begin
          word_q[0] <= {8'd0, capture_rd_data[23:16], 3'd0, channel_q, REC_MEAS};
          word_q[2] <= {22'd0, capture_rd_data[CHIP_W-1:0]};
          word_q[7] <= {16'd0, epoch_count_q[15:0]};
        end
        3'd1:    word_q[1] <= capture_rd_data;
        3'd2:    word_q[3] <= capture_rd_data;
        3'd3:    word_q[4] <= capture_rd_data;
        3'd4:    word_q[5] <= capture_rd_data;
        3'd5:    word_q[6] <= capture_rd_data;
        3'd6: begin
          word_q[0][15:13] <= capture_rd_data[CN0_W+2:CN0_W];
          word_q[7][31:16] <= capture_rd_data[CN0_W-1:0];
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    record.valid = state_q == SEND_EVENT || state_q == SEND_HEADER || state_q == SEND_MEAS;
    record.ring  = RING_MEAS;
    for (int word = 0; word < RECORD_WORDS; word++) begin
      record.record[32*word+:32] = word_q[word];
    end
  end

  assign epoch_count = epoch_count_q;
  assign epoch_busy  = epoch_pending_q;

endmodule
