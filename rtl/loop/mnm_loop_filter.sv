// =============================================================================
// mnm_loop_filter.sv : loop filter registers, ALU and predicates
// =============================================================================

module mnm_loop_filter
  import mnm_pkg::*;
  import mnm_loop_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,
    input logic loop_clk,

    // Microcode and operands
    input dp_ctrl_t                      dp_ctrl,
    input dp_operands_t                  dp_operands,
    input angle_t                        pll,
    input angle_t                        fll,
    input logic                          fll_valid,
    input logic         [QUOTIENT_W-1:0] dll,
    input logic                          first,

    // Channel state RAM
    output logic                    state_read,
    output logic                    state_write,
    output logic [STATE_ADDR_W-1:0] state_addr,
    output logic [            31:0] state_wdata,
    input  logic [            31:0] state_rdata,

    // Interval inputs of the discriminators
    output interval_t interval,
    output logic      interval_close,
    output logic      prev_match,

    // Shared multiplier
    output logic                      mul_issue,
    output logic signed [MUL_A_W-1:0] mul_a,
    output logic signed [MUL_B_W-1:0] mul_b,
    output logic                      mul_multiply,
    input  logic signed [MUL_P_W-1:0] mul_product,

    // Results
    output logic             send,
    output logic [NCO_W-1:0] send_carr_freq,
    output logic [NCO_W-1:0] send_code_rate,
    output logic             phase_lock,
    output logic             code_lock,
    output logic             cn0_valid,
    output cn0_t             cn0
);

  localparam int unsigned LOG_POS_W = $clog2(FILTER_W);
  localparam filter_t CLAMP_HIGH = filter_t'((64'sd1 <<< CODE_AID_LIMIT_LOG) - 1);
  localparam filter_t CLAMP_LOW = -filter_t'(64'sd1 <<< CODE_AID_LIMIT_LOG);
  localparam filter_t OFFSET_HIGH = filter_t'((64'sd1 <<< OFFSET_LIMIT_LOG) - 1);
  localparam filter_t OFFSET_LOW = -filter_t'(64'sd1 <<< OFFSET_LIMIT_LOG);
  localparam logic [HOLD_W-1:0] HOLD_FULL = HOLD_W'(FLL_HOLD_DUMPS);
  localparam filter_t CN0_MAX = filter_t'(2 ** CN0_W - 1);

  filter_uop_t                   uop;
  logic                          issue;
  logic                          cond_true;
  logic                          alu_write;
  filter_t                       alu_result;
  filter_t                       operand_a;
  filter_t                       operand_b;
  filter_t                       source_value;
  loop_coef_t                    coef;
  filter_t                       clamp_high;
  filter_t                       clamp_low;

  filter_t                       regs_q               [REG_COUNT];
  logic                          load_valid_q;
  reg_index_t                    load_dst_q;
  logic                          load_unsigned_q;
  logic                          load_status_q;
  logic                          load_hold_q;
  logic        [     HOLD_W-1:0] hold_q;
  logic        [     HOLD_W-1:0] hold_next;
  logic                          mul_valid_q;
  logic                          mul_write_q;
  reg_index_t                    mul_dst_q;
  reg_index_t                    mul_write_dst_q;
  logic        [            4:0] mul_shift_q;
  logic        [            4:0] mul_write_shift_q;

  logic                          phase_lock_old_q;
  logic                          code_lock_old_q;
  logic                          phase_lock_q;
  logic                          code_lock_q;
  logic                          window_end_q;
  logic                          signal_q;
  logic                          noise_q;
  logic                          greater_equal;
  logic        [            7:0] phase_lock_threshold;
  logic        [           11:0] code_lock_threshold;
  interval_t                     interval_q;
  logic                          restart_state;
  logic        [BIT_COUNT_W-1:0] bit_old;
  logic                          bit_prev_valid;
  logic                          bit_prev_long;
  logic        [BIT_COUNT_W-1:0] bit_periods;
  logic                          bit_mode;
  logic                          bit_restart;
  logic                          bit_accumulate;
  logic        [BIT_COUNT_W-1:0] bit_next;
  logic                          bit_close;
  logic                          close;
  logic        [BIT_COUNT_W-1:0] periods;
  logic                          accumulate_q;
  logic                          bit_path_q;
  logic                          bit_close_q;
  logic                          close_q;
  logic                          prev_match_q;
  logic        [BIT_COUNT_W-1:0] periods_q;
  logic        [BIT_COUNT_W-1:0] bit_store_q;
  logic                          prev_valid_store_q;
  logic                          prev_long_store_q;
  filter_t                       scaled;
  filter_t                       rounded;

  logic        [  LOG_POS_W-1:0] leading_one;
  filter_t                       normalized;
  filter_t                       log_value;

  assign uop   = dp_ctrl.filter;
  assign issue = dp_ctrl.filter_issue;

  // ---------------------------------------------------------------------------
  // Predicates
  // ---------------------------------------------------------------------------
  always_comb begin
    unique case (uop.cond)
      COND_ALWAYS: cond_true = 1'b1;
      COND_FIRST: cond_true = first;
      COND_LATER: cond_true = !first;
      COND_HW: cond_true = !dp_operands.host_loop;
      COND_ASSIST:
      cond_true = !dp_operands.host_loop && dp_operands.cfg.fll_enable && hold_q == HOLD_FULL;
      COND_FLL_VALID: cond_true = fll_valid;
      COND_ORDER2: cond_true = dp_operands.cfg.dll_order2;
      COND_WINDOW_END: cond_true = window_end_q;
      COND_CN0_NONE: cond_true = window_end_q && !(signal_q && noise_q);
      COND_ACCUMULATE: cond_true = accumulate_q;
      COND_BIT_PATH: cond_true = bit_path_q;
      COND_BIT_CLOSE: cond_true = bit_close_q;
      COND_CLOSE: cond_true = close_q;
      COND_SEND: cond_true = close_q && !dp_operands.host_loop;
      default: cond_true = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------
  assign operand_a = regs_q[uop.a];
  assign operand_b = regs_q[uop.b];

  // Lock thresholds for the flag held before this dump, giving the hysteresis
  assign phase_lock_threshold = phase_lock_old_q ? dp_operands.cfg.phase_lock_off
                                                 : dp_operands.cfg.phase_lock_on;
  assign code_lock_threshold = code_lock_old_q ? dp_operands.cfg.code_lock_off
                                               : dp_operands.cfg.code_lock_on;

  always_comb begin
    unique case (filter_source_e'(uop.imm))
      SRC_ZERO: source_value = '0;
      SRC_ONE: source_value = filter_t'(1);
      SRC_P_I: source_value = filter_t'(dp_operands.p_i);
      SRC_P_Q: source_value = filter_t'(dp_operands.p_q);
      SRC_E_I: source_value = filter_t'(dp_operands.e_i);
      SRC_E_Q: source_value = filter_t'(dp_operands.e_q);
      SRC_L_I: source_value = filter_t'(dp_operands.l_i);
      SRC_L_Q: source_value = filter_t'(dp_operands.l_q);
      SRC_VE_I: source_value = filter_t'(dp_operands.ve_i);
      SRC_VE_Q: source_value = filter_t'(dp_operands.ve_q);
      SRC_VL_I: source_value = filter_t'(dp_operands.vl_i);
      SRC_VL_Q: source_value = filter_t'(dp_operands.vl_q);
      SRC_PLL: source_value = filter_t'($signed(pll));
      SRC_FLL: source_value = filter_t'($signed(fll));
      SRC_DLL: source_value = filter_t'($signed(dll));
      SRC_CARR_FREQ: source_value = filter_t'($signed(dp_operands.carr_freq));
      SRC_CODE_RATE: source_value = filter_t'($signed(dp_operands.code_rate));
      SRC_PLOCK_THR: source_value = filter_t'(phase_lock_threshold);
      SRC_CLOCK_THR: source_value = filter_t'(code_lock_threshold);
      SRC_WINDOW: source_value = filter_t'(1) <<< dp_operands.cfg.cn0_log;
      SRC_LOG_SCALE: source_value = filter_t'(LOG_SCALE);
      SRC_CN0_OFFSET: source_value = filter_t'(CN0_OFFSET);
      default: source_value = '0;
    endcase
  end

  // A dump that closes a bit interval takes the carrier gains of the bit set
  always_comb begin
    unique case (filter_coef_e'(uop.imm))
      COEF_PLL_K1:   coef = bit_close_q ? dp_operands.cfg.pll_bit_k1 : dp_operands.cfg.pll_k1;
      COEF_PLL_K2:   coef = bit_close_q ? dp_operands.cfg.pll_bit_k2 : dp_operands.cfg.pll_k2;
      COEF_PLL_K3:   coef = bit_close_q ? dp_operands.cfg.pll_bit_k3 : dp_operands.cfg.pll_k3;
      COEF_FLL_K1:   coef = bit_close_q ? dp_operands.cfg.fll_bit_k1 : dp_operands.cfg.fll_k1;
      COEF_FLL_K2:   coef = bit_close_q ? dp_operands.cfg.fll_bit_k2 : dp_operands.cfg.fll_k2;
      COEF_DLL_K1:   coef = dp_operands.cfg.dll_k1;
      COEF_DLL_K2:   coef = dp_operands.cfg.dll_k2;
      COEF_CODE_AID: coef = dp_operands.cfg.code_aid;
      COEF_PERIOD:   coef = PERIOD_SAMPLES;
      default:       coef = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Logarithm
  // ---------------------------------------------------------------------------
  // Leading-one position and the five bits below it, for positive operands
  always_comb begin
    leading_one = '0;
    for (int b = 0; b < FILTER_W; b++) begin
      if (operand_a[b]) begin
        leading_one = LOG_POS_W'(b);
      end
    end
  end

  assign normalized = operand_a << (LOG_POS_W'(FILTER_W - 1) - leading_one);
  assign log_value = filter_t'({leading_one, log_fraction(normalized[FILTER_W-2-:5])});

  // ---------------------------------------------------------------------------
  // Bit-period intervals
  // ---------------------------------------------------------------------------
  // F_BIT reads the channel's bit state word and decides whether this dump
  // starts, extends or completes a bit, or is an interval of its own. The
  // bit state still describes the old generation at a first dump, and the
  // time before a sleep at the first dump after it.
  assign restart_state = first || dp_operands.resumed;
  assign bit_old = restart_state ? '0 : operand_a[BIT_COUNT_W-1:0];
  assign bit_prev_valid = !restart_state && operand_a[BIT_PREV_VALID];
  assign bit_prev_long = !restart_state && operand_a[BIT_PREV_LONG];
  assign bit_periods = dp_operands.sbas ? BIT_COUNT_W'(SBAS_BIT_PERIODS) : BIT_COUNT_W'(GPS_BIT_PERIODS);
  assign bit_mode = !dp_operands.host_loop && dp_operands.cfg.bit_update && dp_operands.synced && !first;
  assign bit_restart = bit_mode && dp_operands.bit_phase == '0;
  assign bit_accumulate = bit_mode && !bit_restart && bit_old != '0 && bit_old == dp_operands.bit_phase;
  assign bit_next = bit_restart ? BIT_COUNT_W'(1) : bit_old + BIT_COUNT_W'(1);
  assign bit_close = (bit_restart || bit_accumulate) && bit_next == bit_periods;
  assign close = !(bit_restart || bit_accumulate) || bit_close;
  assign periods = bit_close ? bit_periods : BIT_COUNT_W'(1);

  always_ff @(posedge loop_clk) begin
    if (issue && cond_true && uop.op == F_BIT) begin
      accumulate_q       <= bit_accumulate;
      bit_path_q         <= bit_restart || bit_accumulate;
      bit_close_q        <= bit_close;
      close_q            <= close;
      periods_q          <= periods;
      prev_match_q       <= bit_prev_valid && bit_prev_long == bit_close;
      bit_store_q        <= (bit_restart || bit_accumulate) && !bit_close ? bit_next : '0;
      prev_valid_store_q <= close || bit_prev_valid;
      prev_long_store_q  <= close ? bit_close : bit_prev_long;
    end
  end

  // Multiplication by 1, 2 or 20 code periods
  always_comb begin
    unique case (periods_q)
      BIT_COUNT_W'(GPS_BIT_PERIODS):  scaled = (operand_a <<< 4) + (operand_a <<< 2);
      BIT_COUNT_W'(SBAS_BIT_PERIODS): scaled = operand_a <<< 1;
      default:                        scaled = operand_a;
    endcase
  end

  assign rounded = dp_operands.sbas ? (operand_a + filter_t'(1 << (SBAS_BIT_SHIFT - 1))) >>> SBAS_BIT_SHIFT
                                    : (operand_a + filter_t'(1 << (GPS_BIT_SHIFT - 1))) >>> GPS_BIT_SHIFT;

  always_ff @(posedge loop_clk) begin
    if (issue && cond_true && uop.op == F_PUT) begin
      unique case (uop.imm[2:0])
        3'd0:    interval_q.p_i <= operand_a[ACC_W-1:0];
        3'd1:    interval_q.p_q <= operand_a[ACC_W-1:0];
        3'd2:    interval_q.e_i <= operand_a[ACC_W-1:0];
        3'd3:    interval_q.e_q <= operand_a[ACC_W-1:0];
        3'd4:    interval_q.l_i <= operand_a[ACC_W-1:0];
        default: interval_q.l_q <= operand_a[ACC_W-1:0];
      endcase
    end
  end

  assign interval       = interval_q;
  assign interval_close = close_q;
  assign prev_match     = prev_match_q;

  // ---------------------------------------------------------------------------
  // ALU
  // ---------------------------------------------------------------------------
  assign greater_equal  = operand_a >= operand_b;

  assign clamp_high     = uop.imm == IMM_W'(OFFSET_LIMIT_LOG) ? OFFSET_HIGH : CLAMP_HIGH;
  assign clamp_low      = uop.imm == IMM_W'(OFFSET_LIMIT_LOG) ? OFFSET_LOW : CLAMP_LOW;

  // Dumps without phase lock, saturating at the hold
  assign hold_next      = phase_lock_q ? '0 : hold_q == HOLD_FULL ? HOLD_FULL : hold_q + HOLD_W'(1);

  always_comb begin
    alu_write  = 1'b1;
    alu_result = '0;
    unique case (uop.op)
      F_LD:    alu_result = source_value;
      F_ADD:   alu_result = operand_a + operand_b;
      F_SUB:   alu_result = operand_a - operand_b;
      F_SHL:   alu_result = operand_a <<< uop.imm;
      F_SHR:   alu_result = operand_a >>> uop.imm;
      F_SHRH:  alu_result = operand_a >>> dp_operands.cfg.lock_shift;
      F_WRAP:  alu_result = filter_t'($signed(operand_a[31:0]));
      F_HIGH:  alu_result = filter_t'($signed(operand_a[FILTER_W-1:16]));
      F_CAT:   alu_result = {operand_b[15:0], operand_a[31:0]};
      F_CLAMP: begin
        if (operand_a > clamp_high) begin
          alu_result = clamp_high;
        end else if (operand_a < clamp_low) begin
          alu_result = clamp_low;
        end else begin
          alu_result = operand_a;
        end
      end
      F_LIMIT: begin
        if (operand_a > CN0_MAX) begin
          alu_result = CN0_MAX;
        end else if (operand_a < 0) begin
          alu_result = '0;
        end else begin
          alu_result = operand_a;
        end
      end
      F_LOG:   alu_result = log_value;
      F_SCALEN: alu_result = scaled;
      F_ROUND: alu_result = rounded;
      F_LOW16: alu_result = filter_t'($signed(operand_a[15:0]));
      F_HIGH16: alu_result = filter_t'($signed(operand_a[31:16]));
      F_PAIR: alu_result = filter_t'({operand_b[15:0], operand_a[15:0]});
      F_BITW: begin
        alu_result = '0;
        alu_result[BIT_COUNT_W-1:0] = bit_store_q;
        alu_result[BIT_PREV_VALID] = prev_valid_store_q;
        alu_result[BIT_PREV_LONG] = prev_long_store_q;
      end
      F_FIELD: alu_result = filter_t'(operand_a[WINDOW_COUNT_LSB+:WINDOW_COUNT_W]);
      F_HOLD: alu_result = filter_t'(hold_next);
      F_PACK: begin
        alu_result = '0;
        alu_result[WINDOW_COUNT_LSB+:WINDOW_COUNT_W] = operand_a[WINDOW_COUNT_W-1:0];
        alu_result[CODE_LOCK_BIT] = code_lock_q;
        alu_result[PHASE_LOCK_BIT] = phase_lock_q;
        alu_result[CN0_W-1:0] = operand_b[CN0_W-1:0];
      end
      default: alu_write = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Multiplier requests
  // ---------------------------------------------------------------------------
  // Products are written back two cycles after the issue, so the microcode
  // reads them no earlier than the third instruction after it
  assign mul_issue = issue && cond_true && (uop.op == F_MUL || uop.op == F_MULK);
  assign mul_a = operand_a[MUL_A_W-1:0];
  assign mul_b = uop.op == F_MULK ? MUL_B_W'(coef.mantissa) : operand_b[MUL_B_W-1:0];
  assign mul_multiply = mul_valid_q;

  // Control flops sit on the free-running clock so that no stale write is
  // left when the loop clock stops
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      mul_valid_q  <= 1'b0;
      mul_write_q  <= 1'b0;
      load_valid_q <= 1'b0;
    end else begin
      mul_valid_q  <= mul_issue;
      mul_write_q  <= mul_valid_q;
      load_valid_q <= state_read;
    end
  end

  always_ff @(posedge core_clk) begin
    mul_dst_q         <= uop.dst;
    mul_shift_q       <= uop.op == F_MULK ? coef.shift : '0;
    mul_write_dst_q   <= mul_dst_q;
    mul_write_shift_q <= mul_shift_q;
    load_dst_q        <= uop.dst;
    load_unsigned_q   <= uop.op == F_LDWU;
    load_status_q     <= uop.imm == WORD_STATUS;
    load_hold_q       <= uop.imm == WORD_HOLD;
  end

  // ---------------------------------------------------------------------------
  // Channel state words
  // ---------------------------------------------------------------------------
  assign state_read = issue && cond_true && (uop.op == F_LDW || uop.op == F_LDWU);
  assign state_write = issue && cond_true && (uop.op == F_STW || uop.op == F_STWH);
  assign state_addr = uop.imm[BANK_BIT] ? {2'b11, dp_operands.channel, uop.imm[1:0]}
                                        : {dp_operands.channel, uop.imm[STATE_WORD_W-1:0]};
  assign state_wdata = uop.op == F_STWH ? 32'(operand_a[FILTER_W-1:32]) : operand_a[31:0];

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // A load, an ALU result and a product may land in one cycle, always in
  // different registers. Powers and their sums reach 2^31, so F_LDWU loads
  // them without sign extension.
  always_ff @(posedge loop_clk) begin
    if (issue && cond_true && alu_write) begin
      regs_q[uop.dst] <= alu_result;
    end
    if (load_valid_q) begin
      regs_q[load_dst_q] <= load_unsigned_q ? filter_t'(state_rdata) :
          filter_t'($signed(state_rdata));
    end
    if (mul_write_q) begin
      regs_q[mul_write_dst_q] <= filter_t'(mul_product) >>> mul_write_shift_q;
    end
  end

  // The first dump of a generation starts from unlocked flags and a full
  // hold, so the FLL assists from its first interval
  always_ff @(posedge loop_clk) begin
    if (load_valid_q && load_status_q) begin
      phase_lock_old_q <= !first && state_rdata[PHASE_LOCK_BIT];
      code_lock_old_q  <= !first && state_rdata[CODE_LOCK_BIT];
    end
  end

  always_ff @(posedge loop_clk) begin
    if (load_valid_q && load_hold_q) begin
      hold_q <= first ? HOLD_FULL : state_rdata[HOLD_W-1:0];
    end
  end

  always_ff @(posedge loop_clk) begin
    if (issue && cond_true && uop.op == F_GE) begin
      unique case (filter_flag_e'(uop.imm))
        FLAG_PHASE_LOCK: phase_lock_q <= greater_equal;
        FLAG_CODE_LOCK:  code_lock_q <= greater_equal;
        FLAG_WINDOW_END: window_end_q <= greater_equal;
        FLAG_SIGNAL:     signal_q <= greater_equal;
        FLAG_NOISE:      noise_q <= greater_equal;
        default:         ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  // The update takes its rates from the two named registers, and the status
  // word is left in the last register
  assign send           = issue && cond_true && uop.op == F_SEND;
  assign send_carr_freq = operand_a[NCO_W-1:0];
  assign send_code_rate = operand_b[NCO_W-1:0];
  assign phase_lock     = phase_lock_q;
  assign code_lock      = code_lock_q;
  assign cn0_valid      = window_end_q;
  assign cn0            = regs_q[REG_COUNT-1][CN0_W-1:0];

  logic unused_inputs;
  assign unused_inputs = ^{
    dp_ctrl.state_read,
    dp_ctrl.state_write,
    dp_ctrl.state_word,
    dp_ctrl.state_capture,
    dp_ctrl.state_capture_word,
    dp_ctrl.first_check,
    dp_ctrl.fll_check,
    dp_ctrl.mac_issue,
    dp_ctrl.mac_a,
    dp_ctrl.mac_b,
    dp_ctrl.mac_multiply,
    dp_ctrl.mac_accumulate,
    dp_ctrl.mac_negate,
    dp_ctrl.mac_clear,
    dp_ctrl.mac_dest,
    dp_ctrl.norm_find,
    dp_ctrl.norm_shift,
    dp_ctrl.cordic_load,
    dp_ctrl.cordic_source,
    dp_ctrl.cordic_step,
    dp_ctrl.cordic_index,
    dp_ctrl.cordic_save,
    dp_ctrl.div_setup,
    dp_ctrl.div_step,
    dp_ctrl.div_finish,
    dp_operands.generation,
    dp_operands.state_valid,
    normalized[FILTER_W-1],
    normalized[FILTER_W-7:0]
  };

endmodule
