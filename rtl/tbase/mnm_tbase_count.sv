// =============================================================================
// mnm_tbase_count.sv : per-channel carrier and code counts, latch capture
// =============================================================================

module mnm_tbase_count
  import mnm_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  block_report_t        report         [NUM_ENGINES],
    input  prop_report_t         prop,
    input  logic                 latch_valid,
    input  block_t               latch_block,
    input  logic                 capture_rd_en,
    input  logic          [ 7:0] capture_rd_addr,
    output logic          [31:0] capture_rd_data,
    output logic                 capture_busy
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned WORD_SEL_W = 3;
  localparam int unsigned CAPTURE_WORDS = 6;
  localparam int unsigned RAM_DEPTH = 256;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);

  typedef logic [COUNT_W-1:0] count_t;

  // ---------------------------------------------------------------------------
  // Count table
  // ---------------------------------------------------------------------------
  count_t                         cycles_q         [NUM_CHANNELS];
  count_t                         epochs_q         [NUM_CHANNELS];

  // ---------------------------------------------------------------------------
  // Report pipeline, one lane per engine
  // ---------------------------------------------------------------------------
  logic                           in_valid_q       [ NUM_ENGINES];
  block_report_t                  in_report_q      [ NUM_ENGINES];
  logic                           in_capture_q     [ NUM_ENGINES];

  logic                           sum_valid_q      [ NUM_ENGINES];
  channel_t                       sum_channel_q    [ NUM_ENGINES];
  count_t                         sum_cycles_q     [ NUM_ENGINES];
  count_t                         sum_epochs_q     [ NUM_ENGINES];
  logic signed   [           7:0] sum_wraps_after_q[ NUM_ENGINES];
  logic                           sum_epoch_after_q[ NUM_ENGINES];
  logic                           sum_capture_q    [ NUM_ENGINES];

  count_t                         done_cycles      [ NUM_ENGINES];
  count_t                         done_epochs      [ NUM_ENGINES];

  logic          [          31:0] stage_words_q    [ NUM_ENGINES] [CAPTURE_WORDS];
  channel_t                       stage_channel_q  [ NUM_ENGINES];
  logic          [WORD_SEL_W-1:0] stage_word_q     [ NUM_ENGINES];
  logic                           stage_busy_q     [ NUM_ENGINES];
  logic                           stage_load       [ NUM_ENGINES];

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_lane
    count_t            base_cycles;
    count_t            base_epochs;
    logic signed [8:0] wraps_before;
    logic              epoch_before;
    logic signed [7:0] wraps_after;
    logic              epoch_after;

    // Input register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_valid_q[engine] <= 1'b0;
      end else begin
        in_valid_q[engine] <= report[engine].valid;
      end
    end

    always_ff @(posedge clk) begin
      if (report[engine].valid) begin
        in_report_q[engine]  <= report[engine];
        in_capture_q[engine] <= latch_valid && report[engine].block == latch_block;
      end
    end

    // Counts up to the latch sample
    assign wraps_after  = in_report_q[engine].latch ? in_report_q[engine].wraps_after : '0;
    assign epoch_after  = in_report_q[engine].latch && in_report_q[engine].epoch_after;
    assign wraps_before = 9'(in_report_q[engine].wraps) - 9'(wraps_after);
    assign epoch_before = in_report_q[engine].epoch && !epoch_after;
    assign base_cycles  = in_report_q[engine].restart ? '0 : cycles_q[in_report_q[engine].channel];
    assign base_epochs  = in_report_q[engine].restart ? '0 : epochs_q[in_report_q[engine].channel];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sum_valid_q[engine] <= 1'b0;
      end else begin
        sum_valid_q[engine] <= in_valid_q[engine];
      end
    end

    always_ff @(posedge clk) begin
      if (in_valid_q[engine]) begin
        sum_channel_q[engine]     <= in_report_q[engine].channel;
        sum_cycles_q[engine]      <= base_cycles + COUNT_W'(wraps_before);
        sum_epochs_q[engine]      <= base_epochs + COUNT_W'(epoch_before);
        sum_wraps_after_q[engine] <= wraps_after;
        sum_epoch_after_q[engine] <= epoch_after;
        sum_capture_q[engine]     <= in_capture_q[engine];
      end
    end

    // Counts after the latch sample
    assign done_cycles[engine] = sum_cycles_q[engine] + COUNT_W'(sum_wraps_after_q[engine]);
    assign done_epochs[engine] = sum_epochs_q[engine] + COUNT_W'(sum_epoch_after_q[engine]);

    // Record staging, drained into the capture RAM one word per cycle. The
    // latch fields are taken from the input register, which holds the same
    // report here because reports of one engine are at least four cycles apart.
    assign stage_load[engine]  = sum_valid_q[engine] && sum_capture_q[engine];

    always_ff @(posedge clk) begin
      if (stage_load[engine]) begin
        stage_channel_q[engine] <= sum_channel_q[engine];
        stage_words_q[engine][0] <= {
          8'd0, in_report_q[engine].generation, 6'd0, in_report_q[engine].latch_chip
        };
        stage_words_q[engine][1] <= sum_epochs_q[engine];
        stage_words_q[engine][2] <= in_report_q[engine].latch_code_frac;
        stage_words_q[engine][3] <= sum_cycles_q[engine];
        stage_words_q[engine][4] <= in_report_q[engine].latch_carr_phase;
        stage_words_q[engine][5] <= in_report_q[engine].latch_carr_freq;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Propagation reports
  // ---------------------------------------------------------------------------
  // They arrive only while the engines are held, so they never meet a block
  // report on the table (the checker asserts it).
  logic                           prop_valid_q;
  channel_t                       prop_channel_q;
  logic signed [PROP_COUNT_W-1:0] prop_carr_cycles_q;
  logic        [PROP_COUNT_W-1:0] prop_code_epochs_q;
  count_t                         prop_cycles;
  count_t                         prop_epochs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prop_valid_q <= 1'b0;
    end else begin
      prop_valid_q <= prop.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (prop.valid) begin
      prop_channel_q     <= prop.channel;
      prop_carr_cycles_q <= prop.carr_cycles;
      prop_code_epochs_q <= prop.code_epochs;
    end
  end

  assign prop_cycles = cycles_q[prop_channel_q] + count_t'(prop_carr_cycles_q);
  assign prop_epochs = epochs_q[prop_channel_q] + count_t'(prop_code_epochs_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        cycles_q[channel] <= '0;
        epochs_q[channel] <= '0;
      end
    end else begin
      if (prop_valid_q) begin
        cycles_q[prop_channel_q] <= prop_cycles;
        epochs_q[prop_channel_q] <= prop_epochs;
      end
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (sum_valid_q[engine]) begin
          cycles_q[sum_channel_q[engine]] <= done_cycles[engine];
          epochs_q[sum_channel_q[engine]] <= done_epochs[engine];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Capture RAM writer
  // ---------------------------------------------------------------------------
  logic                  ram_wr_en;
  logic [RAM_ADDR_W-1:0] ram_wr_addr;
  logic [          31:0] ram_wr_data;
  logic                  write_engine;

  // Engine 0 goes first. Both stages drain in twelve cycles, far inside the
  // 64 cycles before either engine can report again.
  assign write_engine = !stage_busy_q[0];
  assign ram_wr_en    = stage_busy_q[0] || stage_busy_q[1];
  assign ram_wr_addr  = {stage_channel_q[write_engine], stage_word_q[write_engine]};
  assign ram_wr_data  = stage_words_q[write_engine][stage_word_q[write_engine]];

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_stage
    logic draining;

    assign draining = ram_wr_en && write_engine == 1'(engine);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_busy_q[engine] <= 1'b0;
        stage_word_q[engine] <= '0;
      end else if (stage_load[engine]) begin
        stage_busy_q[engine] <= 1'b1;
        stage_word_q[engine] <= '0;
      end else if (draining) begin
        stage_word_q[engine] <= stage_word_q[engine] + 1'b1;
        if (stage_word_q[engine] == WORD_SEL_W'(CAPTURE_WORDS - 1)) begin
          stage_busy_q[engine] <= 1'b0;
        end
      end
    end
  end

  mnm_ram_2p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(32)
  ) u_capture_ram (
      .clk    (clk),
      .rd_en  (capture_rd_en),
      .rd_addr(capture_rd_addr),
      .rd_data(capture_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // ---------------------------------------------------------------------------
  // Busy
  // ---------------------------------------------------------------------------
  // Only captures write the RAM. Reports of other blocks never hold off the
  // record reads.
  always_comb begin
    capture_busy = 1'b0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      capture_busy |= (report[engine].valid && latch_valid && report[engine].block == latch_block) ||
          (in_valid_q[engine] && in_capture_q[engine]) || stage_load[engine] ||
          stage_busy_q[engine];
    end
  end

endmodule
