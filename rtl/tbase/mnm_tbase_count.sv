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
    input  loop_status_t         lock_status,
    input  channel_mask_t        lock_sync,
    input  logic                 capture_rd_en,
    input  logic          [ 7:0] capture_rd_addr,
    output logic          [31:0] capture_rd_data,
    output logic                 capture_busy
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned WORD_SEL_W = 3;
  localparam int unsigned CAPTURE_WORDS = 7;
  localparam int unsigned RAM_DEPTH = 256;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam channel_t LAST_CHANNEL = CHANNEL_W'(NUM_CHANNELS - 1);

  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    count_t cycles;
    count_t epochs;
  } counts_t;

  // ---------------------------------------------------------------------------
  // Input registers, one per engine
  // ---------------------------------------------------------------------------
  // A report waits here until the count lane takes it, and its latch fields
  // stay here until its capture is written, because an engine reports at
  // most once per 64 cycles.
  logic                           pending_q       [NUM_ENGINES];
  block_report_t                  in_report_q     [NUM_ENGINES];
  logic                           in_capture_q    [NUM_ENGINES];
  logic                           take            [NUM_ENGINES];

  // Count lane
  logic                           clear_q;
  channel_t                       clear_channel_q;
  logic                           read_valid;
  logic                           read_engine;
  channel_t                       read_channel;
  logic                           sum_valid_q;
  logic                           sum_prop_q;
  logic                           sum_engine_q;
  channel_t                       sum_channel_q;
  logic                           sum_capture_q;
  counts_t                        table_rd_data;
  counts_t                        table_wr_data;
  counts_t                        base;
  counts_t                        at_latch;
  counts_t                        done;
  logic signed   [           7:0] wraps_after;
  logic                           epoch_after;
  logic signed   [           8:0] wraps_before;
  logic                           epoch_before;

  // Capture staging
  count_t                         stage_cycles_q  [NUM_ENGINES];
  count_t                         stage_epochs_q  [NUM_ENGINES];
  channel_t                       stage_channel_q [NUM_ENGINES];
  logic          [WORD_SEL_W-1:0] stage_word_q    [NUM_ENGINES];
  logic                           stage_busy_q    [NUM_ENGINES];
  logic                           stage_load      [NUM_ENGINES];

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_input
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[engine] <= 1'b0;
      end else if (report[engine].valid) begin
        pending_q[engine] <= 1'b1;
      end else if (take[engine]) begin
        pending_q[engine] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (report[engine].valid) begin
        in_report_q[engine]  <= report[engine];
        in_capture_q[engine] <= latch_valid && report[engine].block == latch_block;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Clear after reset
  // ---------------------------------------------------------------------------
  // The table has no reset, so it is swept to zero through its write port
  // first. A report that comes meanwhile waits in its input register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q         <= 1'b1;
      clear_channel_q <= '0;
    end else if (clear_q) begin
      clear_channel_q <= clear_channel_q + 1'b1;
      if (clear_channel_q == LAST_CHANNEL) begin
        clear_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane read
  // ---------------------------------------------------------------------------
  // The table is read only in cycles in which it is not written, so its ports
  // never meet on one channel. Engine 0 goes first. Propagation reports
  // arrive only while the engines are held, so they never meet a block report
  // in the lane (the checker asserts it).
  logic                           prop_pending_q;
  channel_t                       prop_channel_q;
  logic signed [PROP_COUNT_W-1:0] prop_carr_cycles_q;
  logic        [PROP_COUNT_W-1:0] prop_code_epochs_q;
  logic                           write_busy;
  logic                           take_prop;

  assign write_busy = clear_q || sum_valid_q;
  assign take_prop  = prop_pending_q && !write_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prop_pending_q <= 1'b0;
    end else if (prop.valid) begin
      prop_pending_q <= 1'b1;
    end else if (take_prop) begin
      prop_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (prop.valid) begin
      prop_channel_q     <= prop.channel;
      prop_carr_cycles_q <= prop.carr_cycles;
      prop_code_epochs_q <= prop.code_epochs;
    end
  end

  assign take[0]      = pending_q[0] && !write_busy && !prop_pending_q;
  assign take[1]      = pending_q[1] && !pending_q[0] && !write_busy && !prop_pending_q;
  assign read_engine  = !take[0];
  assign read_valid   = take[0] || take[1] || take_prop;
  assign read_channel = take_prop ? prop_channel_q : in_report_q[read_engine].channel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      sum_prop_q    <= take_prop;
      sum_engine_q  <= read_engine;
      sum_channel_q <= read_channel;
      sum_capture_q <= !take_prop && in_capture_q[read_engine];
    end
  end

  // ---------------------------------------------------------------------------
  // Lane sums
  // ---------------------------------------------------------------------------
  // The counts up to the latch sample go into the record, and the counts
  // after it into the table
  assign wraps_after = in_report_q[sum_engine_q].latch ? in_report_q[sum_engine_q].wraps_after : '0;
  assign epoch_after = in_report_q[sum_engine_q].latch && in_report_q[sum_engine_q].epoch_after;
  assign wraps_before = 9'(in_report_q[sum_engine_q].wraps) - 9'(wraps_after);
  assign epoch_before = in_report_q[sum_engine_q].epoch && !epoch_after;
  assign base = in_report_q[sum_engine_q].restart && !sum_prop_q ? '0 : table_rd_data;

  always_comb begin
    at_latch.cycles = base.cycles + COUNT_W'(wraps_before);
    at_latch.epochs = base.epochs + COUNT_W'(epoch_before);
    if (sum_prop_q) begin
      done.cycles = base.cycles + count_t'(prop_carr_cycles_q);
      done.epochs = base.epochs + count_t'(prop_code_epochs_q);
    end else begin
      done.cycles = at_latch.cycles + COUNT_W'(wraps_after);
      done.epochs = at_latch.epochs + COUNT_W'(epoch_after);
    end
  end

  assign table_wr_data = clear_q ? '0 : done;

  mnm_ram_2p #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(counts_t))
  ) u_table (
      .clk    (clk),
      .rd_en  (read_valid),
      .rd_addr(read_channel),
      .rd_data(table_rd_data),
      .wr_en  (clear_q || sum_valid_q),
      .wr_addr(clear_q ? clear_channel_q : sum_channel_q),
      .wr_data(table_wr_data)
  );

  // ---------------------------------------------------------------------------
  // Capture staging
  // ---------------------------------------------------------------------------
  // The stage keeps the two counts, and the latch fields are drained from
  // the engine's input register
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_stage
    assign stage_load[engine] = sum_valid_q && sum_capture_q && sum_engine_q == 1'(engine);

    always_ff @(posedge clk) begin
      if (stage_load[engine]) begin
        stage_channel_q[engine] <= sum_channel_q;
        stage_cycles_q[engine]  <= at_latch.cycles;
        stage_epochs_q[engine]  <= at_latch.epochs;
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

  // Engine 0 goes first. Both stages are written within seventeen cycles of
  // the reports, far inside the 64 cycles before either engine reports again.
  // The lock flags and C/N0 of the loop status change only at block starts,
  // so the values written here are those in force at the start of the latch
  // block, which is still being processed.
  assign write_engine = !stage_busy_q[0];
  assign ram_wr_en    = stage_busy_q[0] || stage_busy_q[1];
  assign ram_wr_addr  = {stage_channel_q[write_engine], stage_word_q[write_engine]};

  always_comb begin
    unique case (stage_word_q[write_engine])
      3'd0:
      ram_wr_data = {
        8'd0, in_report_q[write_engine].generation, 6'd0, in_report_q[write_engine].latch_chip
      };
      3'd1: ram_wr_data = stage_epochs_q[write_engine];
      3'd2: ram_wr_data = in_report_q[write_engine].latch_code_frac;
      3'd3: ram_wr_data = stage_cycles_q[write_engine];
      3'd4: ram_wr_data = in_report_q[write_engine].latch_carr_phase;
      3'd5: ram_wr_data = in_report_q[write_engine].latch_carr_freq;
      default:
      ram_wr_data = {
        13'd0,
        lock_sync[stage_channel_q[write_engine]],
        lock_status.code_lock[stage_channel_q[write_engine]],
        lock_status.phase_lock[stage_channel_q[write_engine]],
        lock_status.cn0[stage_channel_q[write_engine]]
      };
    endcase
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_drain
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
    capture_busy = sum_valid_q && sum_capture_q;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      capture_busy |= (report[engine].valid && latch_valid && report[engine].block == latch_block) ||
          (pending_q[engine] && in_capture_q[engine]) || stage_busy_q[engine];
    end
  end

endmodule
