// =============================================================================
// mnm_loop_capture.sv : dump holding registers and store writer
// =============================================================================

module mnm_loop_capture
  import mnm_pkg::*;
  import mnm_loop_pkg::*;
(
    input  logic                        core_clk,
    input  logic                        core_rst_n,
    input  dump_t                       trk_loop_dump[NUM_ENGINES],
    output logic                        store_wr_en,
    output logic     [STORE_ADDR_W-1:0] store_wr_addr,
    output logic     [            31:0] store_wr_data,
    output logic                        queue_push,
    output channel_t                    queue_channel,
    output logic                        busy
);

  localparam int unsigned ENGINE_W = $clog2(NUM_ENGINES);
  localparam logic [STORE_WORD_W-1:0] LAST_WORD = STORE_WORD_W'(SLOT_USED_WORDS - 1);

  slot_image_t                    hold_q         [NUM_ENGINES];
  logic        [ NUM_ENGINES-1:0] hold_valid_q;
  logic        [ NUM_ENGINES-1:0] hold_release;
  logic                           write_active_q;
  logic        [    ENGINE_W-1:0] write_engine_q;
  logic        [STORE_WORD_W-1:0] write_word_q;
  logic        [    ENGINE_W-1:0] next_engine;
  logic                           write_done;
  slot_image_t                    write_image;

  // ---------------------------------------------------------------------------
  // Holding registers
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_hold
    dump_t       dump;
    slot_image_t image;

    assign dump = trk_loop_dump[e];

    always_comb begin
      image = '0;
      image[0][SLOT_CHANNEL_LSB+:CHANNEL_W] = dump.channel;
      image[0][SLOT_GEN_LSB+:GEN_W] = dump.generation;
      image[0][SLOT_HOST_LOOP_BIT] = dump.host_loop;
      image[0][SLOT_SBAS_BIT] = dump.sbas;
      image[0][SLOT_REACQ_BIT] = dump.reacq_enable;
      image[1] = {10'b0, dump.position, dump.block[15:0]};
      image[SLOT_CARR_FREQ_WORD] = dump.carr_freq;
      image[SLOT_CODE_RATE_WORD] = dump.code_rate;
      image[SLOT_BLOCK_WORD] = 32'(dump.block[BLOCK_W-1:16]);
      image[RECORD_SLOT_WORDS-1:2] = {
        12'b0,
        dump.vl_q,
        dump.vl_i,
        dump.ve_q,
        dump.ve_i,
        dump.l_q,
        dump.l_i,
        dump.e_q,
        dump.e_i,
        dump.p_q,
        dump.p_i
      };
    end

    always_ff @(posedge core_clk) begin
      if (dump.valid) begin
        hold_q[e] <= image;
      end
    end

    assign hold_release[e] = write_done && write_engine_q == ENGINE_W'(e);

    // A new dump wins over the release of the old one
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        hold_valid_q[e] <= 1'b0;
      end else if (dump.valid) begin
        hold_valid_q[e] <= 1'b1;
      end else if (hold_release[e]) begin
        hold_valid_q[e] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Store writer
  // ---------------------------------------------------------------------------
  // Dumps of one cycle are written lowest engine first
  always_comb begin
    next_engine = '0;
    for (int e = NUM_ENGINES - 1; e >= 0; e--) begin
      if (hold_valid_q[e]) begin
        next_engine = ENGINE_W'(e);
      end
    end
  end

  assign write_done = write_active_q && write_word_q == LAST_WORD;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      write_active_q <= 1'b0;
      write_engine_q <= '0;
      write_word_q   <= '0;
    end else if (write_active_q) begin
      write_active_q <= !write_done;
      write_word_q   <= write_word_q + 1'b1;
    end else if (|hold_valid_q) begin
      write_active_q <= 1'b1;
      write_engine_q <= next_engine;
      write_word_q   <= '0;
    end
  end

  assign write_image   = hold_q[write_engine_q];
  assign store_wr_en   = write_active_q;
  assign store_wr_addr = {write_image[0][SLOT_CHANNEL_LSB+:CHANNEL_W], write_word_q};
  assign store_wr_data = write_image[write_word_q];

  // ---------------------------------------------------------------------------
  // Channel queue
  // ---------------------------------------------------------------------------
  // The channel is queued with its last word, so a read never overtakes the
  // write of its slot
  assign queue_push    = write_done;
  assign queue_channel = write_image[0][SLOT_CHANNEL_LSB+:CHANNEL_W];

  assign busy = |hold_valid_q || write_active_q;

endmodule
