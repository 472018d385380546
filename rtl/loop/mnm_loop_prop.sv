// =============================================================================
// mnm_loop_prop.sv : channel propagation over a sleep
// =============================================================================

module mnm_loop_prop
  import mnm_pkg::*;
(
    input  logic       core_clk,
    input  logic       core_rst_n,
    input  prop_req_t  trk_loop_prop,
    output prop_rsp_t  loop_trk_prop,
    output prop_post_t loop_post_prop,
    input  logic       post_loop_prop_done,
    output logic       busy
);

  localparam int unsigned COUNT_W = PROP_SAMPLES_W;
  localparam int unsigned SUM_W = NCO_W + 1;
  localparam int unsigned PRODUCT_W = SUM_W + COUNT_W;
  localparam int unsigned WIDE_W = 2 * NCO_W;
  localparam int unsigned DIVIDEND_W = NCO_W + 1;
  localparam int unsigned STEP_W = $clog2(DIVIDEND_W + 1);
  localparam int unsigned CODE_PERIOD = 1023;

  typedef enum logic [2:0] {
    PROP_IDLE,
    PROP_MULTIPLY,
    PROP_SUM,
    PROP_DIVIDE,
    PROP_FINISH,
    PROP_POST,
    PROP_ANSWER
  } prop_state_e;

  prop_state_e                    state_q;
  logic        [      STEP_W-1:0] step_q;
  logic                           step_last;

  // Request fields
  channel_t                       channel_q;
  logic                           start_epoch_q;
  logic        [       NCO_W-1:0] carr_phase_q;
  logic signed [       NCO_W-1:0] carr_freq_q;
  logic        [       NCO_W-1:0] code_frac_q;
  logic        [       NCO_W-1:0] code_rate_q;
  logic        [      CHIP_W-1:0] code_chip_q;

  // Products, F x n signed and V x n unsigned
  logic        [   PRODUCT_W-1:0] carr_product_q;
  logic        [   PRODUCT_W-1:0] code_product_q;
  logic signed [       SUM_W-1:0] carr_partial;
  logic        [       SUM_W-1:0] code_partial;
  logic signed [       SUM_W-1:0] carr_sum;
  logic        [       SUM_W-1:0] code_sum;

  // Sums
  logic signed [        WIDE_W:0] carr_total;
  logic        [        WIDE_W:0] code_total;
  logic        [       NCO_W-1:0] new_carr_phase_q;
  logic signed [PROP_COUNT_W-1:0] carr_cycles_q;
  logic        [       NCO_W-1:0] new_code_frac_q;

  // Division by the code period
  logic        [  DIVIDEND_W-1:0] dividend_q;
  logic        [      CHIP_W-1:0] remainder_q;
  logic        [        CHIP_W:0] trial;
  logic                           fits;
  logic signed [        CHIP_W:0] chip_difference;
  logic        [PROP_COUNT_W-1:0] code_epochs_q;
  logic        [      CHIP_W-1:0] chip_steps_q;

  logic                           post_valid_q;
  logic                           answer_valid_q;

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
            state_q <= PROP_MULTIPLY;
          end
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

  assign busy = state_q != PROP_IDLE;

  // ---------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk) begin
    if (state_q == PROP_IDLE && trk_loop_prop.valid) begin
      channel_q     <= trk_loop_prop.channel;
      start_epoch_q <= trk_loop_prop.start_epoch;
      carr_phase_q  <= trk_loop_prop.carr_phase;
      carr_freq_q   <= trk_loop_prop.carr_freq;
      code_frac_q   <= trk_loop_prop.code_frac;
      code_rate_q   <= trk_loop_prop.code_rate;
      code_chip_q   <= trk_loop_prop.code_chip;
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  // Shift-and-add with the sample count in the low half, one bit per cycle.
  // The carrier sum keeps one extra bit, so the signed partial never
  // overflows before the arithmetic shift.
  assign carr_partial = carr_product_q[PRODUCT_W-1-:SUM_W];
  assign code_partial = code_product_q[PRODUCT_W-1-:SUM_W];
  assign carr_sum = carr_product_q[0] ? carr_partial + SUM_W'(carr_freq_q) : carr_partial;
  assign code_sum = code_product_q[0] ? code_partial + SUM_W'(code_rate_q) : code_partial;

  always_ff @(posedge core_clk) begin
    if (state_q == PROP_IDLE && trk_loop_prop.valid) begin
      carr_product_q <= {{SUM_W{1'b0}}, trk_loop_prop.samples};
      code_product_q <= {{SUM_W{1'b0}}, trk_loop_prop.samples};
    end else if (state_q == PROP_MULTIPLY) begin
      carr_product_q <= {carr_sum[SUM_W-1], carr_sum, carr_product_q[COUNT_W-1:1]};
      code_product_q <= {1'b0, code_sum, code_product_q[COUNT_W-1:1]};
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
  assign unused_quotient = ^{dividend_q[DIVIDEND_W-1], carr_total[WIDE_W], code_total[WIDE_W]};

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

  always_comb begin
    loop_post_prop.valid   = post_valid_q;
    loop_post_prop.channel = channel_q;
    loop_post_prop.epochs  = code_epochs_q + PROP_COUNT_W'(start_epoch_q);
  end

  always_comb begin
    loop_trk_prop.valid       = answer_valid_q;
    loop_trk_prop.channel     = channel_q;
    loop_trk_prop.carr_phase  = new_carr_phase_q;
    loop_trk_prop.code_chip   = remainder_q;
    loop_trk_prop.code_frac   = new_code_frac_q;
    loop_trk_prop.chip_steps  = chip_steps_q;
    loop_trk_prop.carr_cycles = carr_cycles_q;
    loop_trk_prop.code_epochs = code_epochs_q;
  end

endmodule
