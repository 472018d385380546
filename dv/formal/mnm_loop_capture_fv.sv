// =============================================================================
// mnm_loop_capture_fv.sv : dump capture against free engine dumps
// =============================================================================

module mnm_loop_capture_fv
  import mnm_pkg::*;
  import mnm_loop_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic     [NUM_ENGINES-1:0] env_dump_valid,
    input channel_t [NUM_ENGINES-1:0] env_dump_channel
);

  // Dumps of one engine come at least 24 cycles apart here, which admits more
  // traces than the 64 of the specification and keeps the proof short
  localparam int unsigned SPACING = 24;
  localparam int unsigned AGE_W = 5;

  // Every held dump is queued within two slot writes of its arrival
  localparam int unsigned QUEUE_BOUND = 2 * SLOT_USED_WORDS + 2;
  localparam logic [STORE_WORD_W-1:0] LAST_WORD = STORE_WORD_W'(SLOT_USED_WORDS - 1);

  // ===========================================================================
  // Design under test
  // ===========================================================================
  dump_t                       trk_loop_dump [NUM_ENGINES];
  logic                        store_wr_en;
  logic     [STORE_ADDR_W-1:0] store_wr_addr;
  logic     [            31:0] store_wr_data;
  logic                        queue_push;
  channel_t                    queue_channel;
  logic                        busy;

  // Only the channel steers the capture, so the accumulators stay at zero
  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      trk_loop_dump[e]         = '0;
      trk_loop_dump[e].valid   = env_dump_valid[e];
      trk_loop_dump[e].channel = env_dump_channel[e];
    end
  end

  mnm_loop_capture u_capture (
      .core_clk     (clk),
      .core_rst_n   (rst_n),
      .trk_loop_dump(trk_loop_dump),
      .store_wr_en  (store_wr_en),
      .store_wr_addr(store_wr_addr),
      .store_wr_data(store_wr_data),
      .queue_push   (queue_push),
      .queue_channel(queue_channel),
      .busy         (busy)
  );

  // ===========================================================================
  // Reference order
  // ===========================================================================
  // At most one dump per engine waits, so the order is the older engine.
  // Dumps of one cycle count engine 0 as the older.
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  logic     [ NUM_ENGINES-1:0][AGE_W-1:0] spacing_q;
  logic     [ NUM_ENGINES-1:0]            pending_q;
  channel_t [ NUM_ENGINES-1:0]            channel_q;
  logic     [ NUM_ENGINES-1:0][AGE_W-1:0] age_q;
  logic                                   older_q;
  logic                                   head;
  logic     [STORE_WORD_W-1:0]            words_q;
  channel_t                               write_channel;
  logic     [STORE_WORD_W-1:0]            write_word;
  logic     [ NUM_ENGINES-1:0]            taken;

  assign write_channel = store_wr_addr[STORE_ADDR_W-1-:CHANNEL_W];
  assign write_word    = store_wr_addr[STORE_WORD_W-1:0];
  assign head          = &pending_q ? older_q : !pending_q[0];

  always_comb begin
    taken       = '0;
    taken[head] = queue_push;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        spacing_q[e] <= AGE_W'(SPACING);
      end
      pending_q <= '0;
      older_q   <= 1'b0;
      words_q   <= '0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (env_dump_valid[e]) begin
          spacing_q[e] <= AGE_W'(1);
        end else if (spacing_q[e] < AGE_W'(SPACING)) begin
          spacing_q[e] <= spacing_q[e] + 1'b1;
        end

        if (env_dump_valid[e]) begin
          pending_q[e] <= 1'b1;
          channel_q[e] <= env_dump_channel[e];
          age_q[e]     <= '0;
        end else begin
          if (taken[e]) begin
            pending_q[e] <= 1'b0;
          end
          if (age_q[e] != '1) begin
            age_q[e] <= age_q[e] + 1'b1;
          end
        end
      end

      // A new dump is younger than one still waiting on the other engine
      if (env_dump_valid[0] && env_dump_valid[1]) begin
        older_q <= 1'b0;
      end else if (env_dump_valid[0]) begin
        older_q <= pending_q[1] && !taken[1];
      end else if (env_dump_valid[1]) begin
        older_q <= !(pending_q[0] && !taken[0]);
      end

      if (queue_push) begin
        words_q <= '0;
      end else if (store_wr_en) begin
        words_q <= words_q + 1'b1;
      end
    end
  end

`ifdef FORMAL
  // ===========================================================================
  // Environment
  // ===========================================================================
  always_comb begin
    assume (rst_n == !init_q);
  end

  // An engine dumps at most once per block of 64 samples
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_env
    always_comb begin
      if (env_dump_valid[e]) begin
        assume (spacing_q[e] >= AGE_W'(SPACING));
        assume (env_dump_channel[e] < channel_t'(NUM_CHANNELS));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // No dump arrives while its engine's previous one still waits
  a_no_overwrite_0 :
  assert property (@(posedge clk) !rst_n || !env_dump_valid[0] || !pending_q[0] || taken[0]);

  a_no_overwrite_1 :
  assert property (@(posedge clk) !rst_n || !env_dump_valid[1] || !pending_q[1] || taken[1]);

  // Each dump is queued once, in arrival order, within the bound
  a_push_has_dump :
  assert property (@(posedge clk) !rst_n || !queue_push || pending_q != '0);

  a_push_order :
  assert property (@(posedge clk) !rst_n || !queue_push || queue_channel == channel_q[head]);

  a_queue_bound_0 :
  assert property (@(posedge clk) !rst_n || !pending_q[0] || age_q[0] <= AGE_W'(QUEUE_BOUND));

  a_queue_bound_1 :
  assert property (@(posedge clk) !rst_n || !pending_q[1] || age_q[1] <= AGE_W'(QUEUE_BOUND));

  // The oldest waiting dump's slot is written word by word before it is queued
  a_write_slot :
  assert property (@(posedge clk) !rst_n || !store_wr_en
                   || (pending_q != '0 && write_channel == channel_q[head] && write_word == words_q));

  a_push_after_slot :
  assert property (@(posedge clk) !rst_n || !queue_push || (store_wr_en && write_word == LAST_WORD));

  c_both_engines :
  cover property (@(posedge clk) rst_n && &pending_q && queue_push && head);
`endif

endmodule
