// =============================================================================
// mnm_loop_prop.sv : channel propagation over a sleep
// =============================================================================

module mnm_loop_prop
  import mnm_pkg::*;
  import mnm_loop_pkg::*;
(
    input  logic                          core_clk,
    input  logic                          core_rst_n,
    input  prop_req_t                     trk_loop_prop,
    output prop_rsp_t                     loop_trk_prop,
    output prop_post_t                    loop_post_prop,
    input  logic                          post_loop_prop_done,
    input  loop_coef_t                    code_aid,
    input  logic       [NUM_CHANNELS-1:0] state_valid,
    output logic                          state_read,
    output logic       [STATE_ADDR_W-1:0] state_addr,
    input  logic       [            31:0] state_rdata,
    output logic                          clock_request,
    output logic                          busy
);

  localparam int unsigned COUNT_W = PROP_SAMPLES_W;
  localparam int unsigned SUM_W = NCO_W + 1;
  localparam int unsigned SAMPLE_PRODUCT_W = SUM_W + COUNT_W;
  localparam int unsigned WIDE_W = 2 * NCO_W;
  localparam int unsigned DIVIDEND_W = NCO_W + 1;
  localparam int unsigned STEP_W = $clog2(DIVIDEND_W + 1);
  localparam int unsigned CODE_PERIOD = 1023;
  localparam int unsigned DIFF_W = 26;
  localparam int unsigned AID_SUM_W = DIFF_W + 1;
  localparam int unsigned AID_W = AID_SUM_W + $bits(code_aid.mantissa);
  localparam int unsigned AID_STEPS = $bits(code_aid.mantissa) / 2;
  localparam int unsigned READS = 6;
  localparam int unsigned READ_INDEX_W = 3;
  localparam logic signed [NCO_W-1:0] DIFF_HIGH = NCO_W'((1 << (DIFF_W - 1)) - 1);
  localparam logic signed [NCO_W-1:0] DIFF_LOW = -NCO_W'(1 << (DIFF_W - 1));

  typedef enum logic [3:0] {
    PROP_IDLE,
    PROP_WAKE,
    PROP_READ,
    PROP_DIFF,
    PROP_AID,
    PROP_SHIFT,
    PROP_RATE,
    PROP_MULTIPLY,
    PROP_SUM,
    PROP_DIVIDE,
    PROP_FINISH,
    PROP_POST,
    PROP_ANSWER
  } prop_state_e;

  prop_state_e                        state_q;
  logic        [          STEP_W-1:0] step_q;
  logic                               step_last;

  // Request fields
  channel_t                           channel_q;
  logic                               start_epoch_q;
  logic        [           NCO_W-1:0] carr_phase_q;
  logic        [           NCO_W-1:0] request_freq_q;
  logic        [           NCO_W-1:0] code_frac_q;
  logic        [           NCO_W-1:0] request_rate_q;
  logic        [          CHIP_W-1:0] code_chip_q;
  logic        [           GEN_W-1:0] generation_q;
  loop_coef_t                         code_aid_q;
  logic                               fetch;
  logic                               fetch_q;

  // Loop state of the channel
  logic        [    READ_INDEX_W-1:0] read_index;
  logic        [    STATE_WORD_W-1:0] read_word;
  logic                               return_q;
  logic        [    READ_INDEX_W-1:0] return_index_q;
  logic        [                15:0] freq_high_q;
  logic        [                15:0] freq_low_q;
  logic signed [           NCO_W-1:0] carr_base_q;
  logic signed [           NCO_W-1:0] code_state_q;
  logic        [           NCO_W-1:0] code_base_q;
  logic        [           GEN_W-1:0] state_generation_q;

  // Filter rates
  logic signed [           NCO_W-1:0] filter_freq;
  logic signed [           NCO_W-1:0] difference;
  logic signed [          DIFF_W-1:0] difference_q;
  logic        [           AID_W-1:0] aid_product_q;
  logic        [           AID_W-1:0] aid_once;
  logic        [           AID_W-1:0] aid_twice;
  logic signed [       AID_SUM_W-1:0] aid_first;
  logic signed [       AID_SUM_W-1:0] aid_second;
  logic signed [           AID_W-1:0] aid_q;
  logic        [        FILTER_W-1:0] code_sum;
  logic        [           NCO_W-1:0] carr_freq_q;
  logic        [           NCO_W-1:0] code_rate_q;

  // Products, F x n signed and V x n unsigned
  logic        [SAMPLE_PRODUCT_W-1:0] carr_product_q;
  logic        [SAMPLE_PRODUCT_W-1:0] code_product_q;
  logic signed [           SUM_W-1:0] carr_partial;
  logic        [           SUM_W-1:0] code_partial;
  logic signed [           SUM_W-1:0] carr_sum;
  logic        [           SUM_W-1:0] code_step_sum;

  // Sums
  logic signed [            WIDE_W:0] carr_total;
  logic        [            WIDE_W:0] code_total;
  logic        [           NCO_W-1:0] new_carr_phase_q;
  logic signed [    PROP_COUNT_W-1:0] carr_cycles_q;
  logic        [           NCO_W-1:0] new_code_frac_q;

  // Division by the code period
  logic        [      DIVIDEND_W-1:0] dividend_q;
  logic        [          CHIP_W-1:0] remainder_q;
  logic        [            CHIP_W:0] trial;
  logic                               fits;
  logic signed [            CHIP_W:0] chip_difference;
  logic        [    PROP_COUNT_W-1:0] code_epochs_q;
  logic        [          CHIP_W-1:0] chip_steps_q;

  logic                               post_valid_q;
  logic                               answer_valid_q;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  assign step_last = step_q == STEP_W'(NCO_W - 1);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state_q <= PROP_IDLE;
      step_q  <= '0;
    end else begin
      unique case (state_q)
        PROP_IDLE: begin
          step_q <= '0;
          if (trk_loop_prop.valid) begin
            state_q <= PROP_WAKE;
          end
        end
        PROP_WAKE: state_q <= PROP_READ;
        PROP_READ: begin
          step_q <= step_q + STEP_W'(1);
          if (step_q == STEP_W'(READS - 1)) begin
            state_q <= PROP_DIFF;
          end
        end
        PROP_DIFF: begin
          step_q  <= '0;
          state_q <= PROP_AID;
        end
        PROP_AID: begin
          step_q <= step_q + STEP_W'(1);
          if (step_q == STEP_W'(AID_STEPS - 1)) begin
            state_q <= PROP_SHIFT;
          end
        end
        PROP_SHIFT: state_q <= PROP_RATE;
        PROP_RATE: begin
          step_q  <= '0;
          state_q <= PROP_MULTIPLY;
        end
        PROP_MULTIPLY: begin
          step_q <= step_q + STEP_W'(1);
          if (step_last) begin
            state_q <= PROP_SUM;
          end
        end
        PROP_SUM: begin
          step_q  <= '0;
          state_q <= PROP_DIVIDE;
        end
        PROP_DIVIDE: begin
          step_q <= step_q + STEP_W'(1);
          if (step_q == STEP_W'(DIVIDEND_W - 1)) begin
            state_q <= PROP_FINISH;
          end
        end
        PROP_FINISH: state_q <= PROP_POST;
        PROP_POST: begin
          if (post_loop_prop_done) begin
            state_q <= PROP_ANSWER;
          end
        end
        PROP_ANSWER: state_q <= PROP_IDLE;
        default: state_q <= PROP_IDLE;
      endcase
    end
  end

  assign busy  = state_q != PROP_IDLE;

  // ---------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------
  // Only a hardware-loop channel with a loop state needs the state words
  assign fetch = !trk_loop_prop.host_loop && state_valid[trk_loop_prop.channel];

  always_ff @(posedge core_clk) begin
    if (state_q == PROP_IDLE && trk_loop_prop.valid) begin
      channel_q      <= trk_loop_prop.channel;
      start_epoch_q  <= trk_loop_prop.start_epoch;
      carr_phase_q   <= trk_loop_prop.carr_phase;
      request_freq_q <= trk_loop_prop.carr_freq;
      code_frac_q    <= trk_loop_prop.code_frac;
      request_rate_q <= trk_loop_prop.code_rate;
      code_chip_q    <= trk_loop_prop.code_chip;
      generation_q   <= trk_loop_prop.generation;
      code_aid_q     <= code_aid;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fetch_q <= 1'b0;
    end else if (state_q == PROP_IDLE && trk_loop_prop.valid) begin
      fetch_q <= fetch;
    end
  end

  // ---------------------------------------------------------------------------
  // Loop state reads
  // ---------------------------------------------------------------------------
  // The state RAM runs on the loop clock, which is requested one cycle ahead
  // of each read. The wake cycle makes the first request from a register
  // rather than from the request strobe. The microprogram is idle during a
  // propagation, so the port is free; the checker asserts it.
  assign read_index = step_q[READ_INDEX_W-1:0];

  always_comb begin
    unique case (read_index)
      3'd0:    read_word = WORD_FREQ_HIGH[STATE_WORD_W-1:0];
      3'd1:    read_word = WORD_FREQ_LOW[STATE_WORD_W-1:0];
      3'd2:    read_word = WORD_CARR_BASE[STATE_WORD_W-1:0];
      3'd3:    read_word = WORD_CODE[STATE_WORD_W-1:0];
      3'd4:    read_word = WORD_CODE_BASE[STATE_WORD_W-1:0];
      default: read_word = '0;
    endcase
  end

  assign state_read = state_q == PROP_READ && fetch_q;
  assign state_addr = {channel_q, read_word};
  assign clock_request = (state_q == PROP_WAKE && fetch_q) ||
      (state_read && read_index != READ_INDEX_W'(READS - 1));

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      return_q <= 1'b0;
    end else begin
      return_q <= state_read;
    end
  end

  always_ff @(posedge core_clk) begin
    return_index_q <= read_index;
  end

  // Word 0 holds the generation of the channel's last dump in its top bits
  always_ff @(posedge core_clk) begin
    if (return_q) begin
      unique case (return_index_q)
        3'd0:    freq_high_q <= state_rdata[15:0];
        3'd1:    freq_low_q <= state_rdata[31:16];
        3'd2:    carr_base_q <= state_rdata;
        3'd3:    code_state_q <= state_rdata;
        3'd4:    code_base_q <= state_rdata;
        default: state_generation_q <= state_rdata[31-:GEN_W];
      endcase
    end
  end

  logic unused_state_bits;
  assign unused_state_bits = ^{state_rdata[31-GEN_W:16]};

  // ---------------------------------------------------------------------------
  // Filter rates
  // ---------------------------------------------------------------------------
  // F = B[47:16], and d = F - F0 clamped to 26 bits
  assign filter_freq = {freq_high_q, freq_low_q};
  assign difference = filter_freq - carr_base_q;

  always_ff @(posedge core_clk) begin
    if (state_q == PROP_DIFF) begin
      if (difference > DIFF_HIGH) begin
        difference_q <= DIFF_HIGH[DIFF_W-1:0];
      end else if (difference < DIFF_LOW) begin
        difference_q <= DIFF_LOW[DIFF_W-1:0];
      end else begin
        difference_q <= difference[DIFF_W-1:0];
      end
    end
  end

  // Shift-and-add of the code aid mantissa, two bits per cycle with the
  // mantissa in the low bits
  assign aid_first = aid_product_q[AID_W-1-:AID_SUM_W] +
      (aid_product_q[0] ? AID_SUM_W'(difference_q) : '0);
  assign aid_once = {aid_first[AID_SUM_W-1], aid_first, aid_product_q[AID_W-AID_SUM_W-1:1]};
  assign aid_second = aid_once[AID_W-1-:AID_SUM_W] + (aid_once[0] ? AID_SUM_W'(difference_q) : '0);
  assign aid_twice = {aid_second[AID_SUM_W-1], aid_second, aid_once[AID_W-AID_SUM_W-1:1]};

  always_ff @(posedge core_clk) begin
    if (state_q == PROP_DIFF) begin
      aid_product_q <= {{AID_SUM_W{1'b0}}, code_aid_q.mantissa};
    end else if (state_q == PROP_AID) begin
      aid_product_q <= aid_twice;
    end
  end

  always_ff @(posedge core_clk) begin
    if (state_q == PROP_SHIFT) begin
      aid_q <= $signed(aid_product_q) >>> code_aid_q.shift;
    end
  end

  // V = bits [47:16] of V0 x 2^16 + C + CODE_AID(d)
  assign code_sum = {code_base_q, 16'h0000} + FILTER_W'(code_state_q) + FILTER_W'(aid_q);

  always_ff @(posedge core_clk) begin
    if (state_q == PROP_RATE) begin
      if (fetch_q && state_generation_q == generation_q) begin
        carr_freq_q <= filter_freq;
        code_rate_q <= code_sum[FILTER_W-1-:NCO_W];
      end else begin
        carr_freq_q <= request_freq_q;
        code_rate_q <= request_rate_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  // Shift-and-add with the sample count in the low half, one bit per cycle.
  // The carrier sum keeps one extra bit, so the signed partial never
  // overflows before the arithmetic shift.
  assign carr_partial = carr_product_q[SAMPLE_PRODUCT_W-1-:SUM_W];
  assign code_partial = code_product_q[SAMPLE_PRODUCT_W-1-:SUM_W];
  assign carr_sum = carr_product_q[0] ? carr_partial + SUM_W'($signed(carr_freq_q)) : carr_partial;
  assign code_step_sum = code_product_q[0] ? code_partial + SUM_W'(code_rate_q) : code_partial;

  always_ff @(posedge core_clk) begin
    if (state_q == PROP_IDLE && trk_loop_prop.valid) begin
      carr_product_q <= {{SUM_W{1'b0}}, trk_loop_prop.samples};
      code_product_q <= {{SUM_W{1'b0}}, trk_loop_prop.samples};
    end else if (state_q == PROP_MULTIPLY) begin
      carr_product_q <= {carr_sum[SUM_W-1], carr_sum, carr_product_q[COUNT_W-1:1]};
      code_product_q <= {1'b0, code_step_sum, code_product_q[COUNT_W-1:1]};
    end
  end

  // ---------------------------------------------------------------------------
  // Sums
  // ---------------------------------------------------------------------------
  assign carr_total = $signed(
      {1'b0, {NCO_W{1'b0}}, carr_phase_q}
  ) + $signed(
      carr_product_q[WIDE_W:0]
  );
  assign code_total = {1'b0, {NCO_W{1'b0}}, code_frac_q} + {1'b0, code_product_q[WIDE_W-1:0]};

  always_ff @(posedge core_clk) begin
    if (state_q == PROP_SUM) begin
      new_carr_phase_q <= carr_total[NCO_W-1:0];
      carr_cycles_q    <= carr_total[WIDE_W-1:NCO_W];
      new_code_frac_q  <= code_total[NCO_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Division by the code period
  // ---------------------------------------------------------------------------
  // Restoring division of C + K, most significant bit first. The quotient
  // bits fill the dividend register from below as its bits leave at the top.
  assign trial = {remainder_q, dividend_q[DIVIDEND_W-1]};
  assign fits  = trial >= (CHIP_W + 1)'(CODE_PERIOD);

  always_ff @(posedge core_clk) begin
    if (state_q == PROP_SUM) begin
      dividend_q  <= DIVIDEND_W'(code_chip_q) + DIVIDEND_W'(code_total[WIDE_W-1:NCO_W]);
      remainder_q <= '0;
    end else if (state_q == PROP_DIVIDE) begin
      dividend_q  <= {dividend_q[DIVIDEND_W-2:0], fits};
      remainder_q <= fits ? CHIP_W'(trial - (CHIP_W + 1)'(CODE_PERIOD)) : trial[CHIP_W-1:0];
    end
  end

  // Chips stepped, K modulo 1023, from the old and new chip index
  assign chip_difference = $signed({1'b0, remainder_q}) - $signed({1'b0, code_chip_q});

  always_ff @(posedge core_clk) begin
    if (state_q == PROP_FINISH) begin
      code_epochs_q <= dividend_q[PROP_COUNT_W-1:0];
      chip_steps_q  <= chip_difference < 0 ? CHIP_W'(chip_difference + (CHIP_W + 1)'(CODE_PERIOD))
                                           : CHIP_W'(chip_difference);
    end
  end

  logic unused_quotient;
  assign unused_quotient = ^{
      dividend_q[DIVIDEND_W-1], carr_total[WIDE_W], code_total[WIDE_W], code_sum[15:0]
  };

  // ---------------------------------------------------------------------------
  // Bit stage and answer
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      post_valid_q   <= 1'b0;
      answer_valid_q <= 1'b0;
    end else begin
      post_valid_q   <= state_q == PROP_FINISH;
      answer_valid_q <= state_q == PROP_ANSWER;
    end
  end

  // The epoch count is summed into a register as the count is loaded, so
  // the port leaves a flop. It is read only with the strobe that follows.
  logic [PROP_COUNT_W-1:0] post_epochs_q;

  always_ff @(posedge core_clk) begin
    if (state_q == PROP_FINISH) begin
      post_epochs_q <= dividend_q[PROP_COUNT_W-1:0] + PROP_COUNT_W'(start_epoch_q);
    end
  end

  always_comb begin
    loop_post_prop.valid   = post_valid_q;
    loop_post_prop.channel = channel_q;
    loop_post_prop.epochs  = post_epochs_q;
  end

  always_comb begin
    loop_trk_prop.valid       = answer_valid_q;
    loop_trk_prop.channel     = channel_q;
    loop_trk_prop.carr_freq   = carr_freq_q;
    loop_trk_prop.code_rate   = code_rate_q;
    loop_trk_prop.carr_phase  = new_carr_phase_q;
    loop_trk_prop.code_chip   = remainder_q;
    loop_trk_prop.code_frac   = new_code_frac_q;
    loop_trk_prop.chip_steps  = chip_steps_q;
    loop_trk_prop.carr_cycles = carr_cycles_q;
    loop_trk_prop.code_epochs = code_epochs_q;
  end

endmodule
