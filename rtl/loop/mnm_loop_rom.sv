// =============================================================================
// mnm_loop_rom.sv : discriminator and loop filter microprogram
// =============================================================================

module mnm_loop_rom
  import mnm_loop_pkg::*;
(
    input  logic [PC_W-1:0] pc,
    output uop_t            uop
);

  localparam logic [ITER_W-1:0] CORDIC_REPEAT = ITER_W'(CORDIC_STEPS - 1);

  localparam reg_index_t R0 = 4'd0;
  localparam reg_index_t R1 = 4'd1;
  localparam reg_index_t R2 = 4'd2;
  localparam reg_index_t R3 = 4'd3;
  localparam reg_index_t R4 = 4'd4;
  localparam reg_index_t R5 = 4'd5;
  localparam reg_index_t R6 = 4'd6;
  localparam reg_index_t R7 = 4'd7;
  localparam reg_index_t R8 = 4'd8;
  localparam reg_index_t R9 = 4'd9;
  localparam reg_index_t R10 = 4'd10;
  localparam reg_index_t R11 = 4'd11;
  localparam reg_index_t R12 = 4'd12;
  localparam reg_index_t R13 = 4'd13;
  localparam reg_index_t R14 = 4'd14;
  localparam reg_index_t R15 = 4'd15;

  function automatic filter_uop_t step(input filter_op_e op, input filter_cond_e cond,
                                       input reg_index_t dst, input reg_index_t a,
                                       input reg_index_t b, input logic [IMM_W-1:0] imm);
    step.op   = op;
    step.cond = cond;
    step.dst  = dst;
    step.a    = a;
    step.b    = b;
    step.imm  = imm;
  endfunction

  always_comb begin
    uop = UOP_NOP;
    unique case (pc)

      // -----------------------------------------------------------------------
      // Dump slot and channel state
      // -----------------------------------------------------------------------
      8'd0: begin
        uop.store_read = 1'b1;
        uop.store_word = 4'd0;
        uop.state_read = 1'b1;
        uop.state_word = 1'b0;
      end
      8'd1: begin
        uop.store_read = 1'b1;
        uop.store_word = 4'd1;
        uop.state_read = 1'b1;
        uop.state_word = 1'b1;
      end
      8'd2: begin
        uop.store_read  = 1'b1;
        uop.store_word  = 4'd2;
        uop.first_check = 1'b1;
      end
      8'd3: begin
        uop.store_read = 1'b1;
        uop.store_word = 4'd3;
      end
      8'd4: begin
        uop.store_read = 1'b1;
        uop.store_word = 4'd4;
      end
      8'd5: begin
        uop.store_read = 1'b1;
        uop.store_word = 4'd5;
      end
      8'd6: begin
        uop.store_read = 1'b1;
        uop.store_word = 4'd6;
      end
      8'd7: begin
        uop.store_read = 1'b1;
        uop.store_word = 4'd7;
      end
      8'd8: begin
        uop.store_read = 1'b1;
        uop.store_word = SLOT_CARR_FREQ_WORD;
      end
      8'd9: begin
        uop.store_read = 1'b1;
        uop.store_word = SLOT_CODE_RATE_WORD;
      end
      8'd10: begin
        uop.store_read = 1'b1;
        uop.store_word = SLOT_BLOCK_WORD;
      end

      // -----------------------------------------------------------------------
      // Interval inputs and bit sums
      // -----------------------------------------------------------------------
      8'd11: uop.filter = step(F_LD, COND_ALWAYS, R0, R0, R0, SRC_P_I);
      8'd12: uop.filter = step(F_LD, COND_ALWAYS, R1, R0, R0, SRC_P_Q);
      8'd13: uop.filter = step(F_LD, COND_ALWAYS, R2, R0, R0, SRC_E_I);
      8'd14: uop.filter = step(F_LD, COND_ALWAYS, R3, R0, R0, SRC_E_Q);
      8'd15: uop.filter = step(F_LD, COND_ALWAYS, R4, R0, R0, SRC_L_I);
      8'd16: uop.filter = step(F_LD, COND_ALWAYS, R5, R0, R0, SRC_L_Q);
      8'd17: uop.filter = step(F_PUT, COND_ALWAYS, R0, R0, R0, 6'd0);
      8'd18: uop.filter = step(F_PUT, COND_ALWAYS, R0, R1, R0, 6'd1);
      8'd19: uop.filter = step(F_PUT, COND_ALWAYS, R0, R2, R0, 6'd2);
      8'd20: uop.filter = step(F_PUT, COND_ALWAYS, R0, R3, R0, 6'd3);
      8'd21: uop.filter = step(F_PUT, COND_ALWAYS, R0, R4, R0, 6'd4);
      8'd22: uop.filter = step(F_PUT, COND_ALWAYS, R0, R5, R0, 6'd5);
      8'd23: uop.filter = step(F_LDW, COND_ALWAYS, R6, R0, R0, WORD_BIT_PROMPT);
      8'd24: uop.filter = step(F_LDW, COND_ALWAYS, R7, R0, R0, WORD_BIT_EARLY);
      8'd25: uop.filter = step(F_LDW, COND_ALWAYS, R8, R0, R0, WORD_BIT_LATE);
      8'd26: uop.filter = step(F_LDW, COND_ALWAYS, R9, R0, R0, WORD_BIT_STATE);
      8'd27: uop.filter = step(F_ROUND, COND_ALWAYS, R0, R0, R0, 6'd0);
      8'd28: uop.filter = step(F_BIT, COND_ALWAYS, R0, R9, R0, 6'd0);
      8'd29: uop.filter = step(F_ROUND, COND_ALWAYS, R1, R1, R0, 6'd0);
      8'd30: uop.filter = step(F_ROUND, COND_ALWAYS, R2, R2, R0, 6'd0);
      8'd31: uop.filter = step(F_ROUND, COND_ALWAYS, R3, R3, R0, 6'd0);
      8'd32: uop.filter = step(F_ROUND, COND_ALWAYS, R4, R4, R0, 6'd0);
      8'd33: uop.filter = step(F_ROUND, COND_ALWAYS, R5, R5, R0, 6'd0);
      8'd34: uop.filter = step(F_LOW16, COND_ALWAYS, R10, R6, R0, 6'd0);
      8'd35: uop.filter = step(F_HIGH16, COND_ALWAYS, R11, R6, R0, 6'd0);
      8'd36: uop.filter = step(F_ADD, COND_ACCUMULATE, R0, R0, R10, 6'd0);
      8'd37: uop.filter = step(F_ADD, COND_ACCUMULATE, R1, R1, R11, 6'd0);
      8'd38: uop.filter = step(F_LOW16, COND_ALWAYS, R10, R7, R0, 6'd0);
      8'd39: uop.filter = step(F_HIGH16, COND_ALWAYS, R11, R7, R0, 6'd0);
      8'd40: uop.filter = step(F_ADD, COND_ACCUMULATE, R2, R2, R10, 6'd0);
      8'd41: uop.filter = step(F_ADD, COND_ACCUMULATE, R3, R3, R11, 6'd0);
      8'd42: uop.filter = step(F_LOW16, COND_ALWAYS, R10, R8, R0, 6'd0);
      8'd43: uop.filter = step(F_HIGH16, COND_ALWAYS, R11, R8, R0, 6'd0);
      8'd44: uop.filter = step(F_ADD, COND_ACCUMULATE, R4, R4, R10, 6'd0);
      8'd45: uop.filter = step(F_ADD, COND_ACCUMULATE, R5, R5, R11, 6'd0);
      8'd46: uop.filter = step(F_PAIR, COND_ALWAYS, R6, R0, R1, 6'd0);
      8'd47: uop.filter = step(F_PAIR, COND_ALWAYS, R7, R2, R3, 6'd0);
      8'd48: uop.filter = step(F_PAIR, COND_ALWAYS, R8, R4, R5, 6'd0);
      8'd49: uop.filter = step(F_STW, COND_BIT_PATH, R0, R6, R0, WORD_BIT_PROMPT);
      8'd50: uop.filter = step(F_STW, COND_BIT_PATH, R0, R7, R0, WORD_BIT_EARLY);
      8'd51: uop.filter = step(F_STW, COND_BIT_PATH, R0, R8, R0, WORD_BIT_LATE);
      8'd52: uop.filter = step(F_BITW, COND_ALWAYS, R12, R0, R0, 6'd0);
      8'd53: uop.filter = step(F_STW, COND_ALWAYS, R0, R12, R0, WORD_BIT_STATE);
      8'd54: uop.filter = step(F_PUT, COND_BIT_CLOSE, R0, R0, R0, 6'd0);
      8'd55: uop.filter = step(F_PUT, COND_BIT_CLOSE, R0, R1, R0, 6'd1);
      8'd56: uop.filter = step(F_PUT, COND_BIT_CLOSE, R0, R2, R0, 6'd2);
      8'd57: uop.filter = step(F_PUT, COND_BIT_CLOSE, R0, R3, R0, 6'd3);
      8'd58: uop.filter = step(F_PUT, COND_BIT_CLOSE, R0, R4, R0, 6'd4);
      8'd59: uop.filter = step(F_PUT, COND_BIT_CLOSE, R0, R5, R0, 6'd5);
      8'd60: uop.fll_check = 1'b1;
      8'd61: begin
        uop.state_write = 1'b1;
        uop.state_word  = 1'b0;
      end

      // -----------------------------------------------------------------------
      // Cross and dot products
      // -----------------------------------------------------------------------
      8'd62: begin
        uop.state_write = 1'b1;
        uop.state_word  = 1'b1;
        uop.mac_issue   = 1'b1;
        uop.mac_a       = MAC_PREV_I;
        uop.mac_b       = MAC_P_Q;
        uop.mac_clear   = 1'b1;
        uop.mac_dest    = MAC_CROSS;
      end
      8'd63: begin
        uop.mac_issue  = 1'b1;
        uop.mac_a      = MAC_PREV_Q;
        uop.mac_b      = MAC_P_I;
        uop.mac_negate = 1'b1;
        uop.mac_dest   = MAC_CROSS;
      end
      8'd64: begin
        uop.mac_issue = 1'b1;
        uop.mac_a     = MAC_PREV_I;
        uop.mac_b     = MAC_P_I;
        uop.mac_clear = 1'b1;
        uop.mac_dest  = MAC_DOT;
      end
      8'd65: begin
        uop.mac_issue = 1'b1;
        uop.mac_a     = MAC_PREV_Q;
        uop.mac_b     = MAC_P_Q;
        uop.mac_dest  = MAC_DOT;
      end

      // -----------------------------------------------------------------------
      // Early and late envelopes
      // -----------------------------------------------------------------------
      8'd66: begin
        uop.offer_dump    = 1'b1;
        uop.cordic_load   = 1'b1;
        uop.cordic_source = CORDIC_EARLY;
      end
      8'd67: begin
        uop.repeat_count = CORDIC_REPEAT;
        uop.cordic_step  = 1'b1;
      end
      8'd68: begin
        uop.cordic_save   = SAVE_EARLY;
        uop.cordic_load   = 1'b1;
        uop.cordic_source = CORDIC_LATE;
        uop.norm_find     = 1'b1;
      end
      8'd69: begin
        uop.repeat_count = CORDIC_REPEAT;
        uop.cordic_step  = 1'b1;
      end

      // -----------------------------------------------------------------------
      // Prompt phase and DLL quotient
      // -----------------------------------------------------------------------
      8'd70: begin
        uop.div_setup     = 1'b1;
        uop.cordic_load   = 1'b1;
        uop.cordic_source = CORDIC_PROMPT;
        uop.norm_shift    = 1'b1;
      end
      8'd71: begin
        uop.repeat_count = CORDIC_REPEAT;
        uop.cordic_step  = 1'b1;
        uop.div_step     = 1'b1;
      end

      // -----------------------------------------------------------------------
      // Frequency discriminator
      // -----------------------------------------------------------------------
      8'd72: begin
        uop.cordic_save   = SAVE_PROMPT;
        uop.cordic_load   = 1'b1;
        uop.cordic_source = CORDIC_FLL;
        uop.div_step      = 1'b1;
      end
      8'd73: begin
        uop.repeat_count = CORDIC_REPEAT;
        uop.cordic_step  = 1'b1;
        uop.div_step     = 1'b1;
      end
      8'd74: begin
        uop.cordic_save = SAVE_FLL;
        uop.div_finish  = 1'b1;
      end

      // -----------------------------------------------------------------------
      // Lock detectors and C/N0
      // -----------------------------------------------------------------------
      8'd75:  uop.filter = step(F_LD, COND_ALWAYS, R0, R0, R0, SRC_P_I);
      8'd76:  uop.filter = step(F_LD, COND_ALWAYS, R1, R0, R0, SRC_P_Q);
      8'd77:  uop.filter = step(F_MUL, COND_ALWAYS, R6, R0, R0, 6'd0);
      8'd78:  uop.filter = step(F_MUL, COND_ALWAYS, R7, R1, R1, 6'd0);
      8'd79:  uop.filter = step(F_LD, COND_ALWAYS, R2, R0, R0, SRC_VE_I);
      8'd80:  uop.filter = step(F_LD, COND_ALWAYS, R3, R0, R0, SRC_VE_Q);
      8'd81:  uop.filter = step(F_MUL, COND_ALWAYS, R8, R2, R2, 6'd0);
      8'd82:  uop.filter = step(F_MUL, COND_ALWAYS, R9, R3, R3, 6'd0);
      8'd83:  uop.filter = step(F_LD, COND_ALWAYS, R4, R0, R0, SRC_VL_I);
      8'd84:  uop.filter = step(F_LD, COND_ALWAYS, R5, R0, R0, SRC_VL_Q);
      8'd85:  uop.filter = step(F_MUL, COND_ALWAYS, R10, R4, R4, 6'd0);
      8'd86:  uop.filter = step(F_MUL, COND_ALWAYS, R11, R5, R5, 6'd0);
      8'd87:  uop.filter = step(F_ADD, COND_ALWAYS, R12, R6, R7, 6'd0);
      8'd88:  uop.filter = step(F_SUB, COND_ALWAYS, R13, R6, R7, 6'd0);
      8'd89:  uop.filter = step(F_ADD, COND_ALWAYS, R14, R9, R11, 6'd0);
      8'd90:  uop.filter = step(F_ADD, COND_ALWAYS, R10, R8, R10, 6'd0);
      8'd91:  uop.filter = step(F_ADD, COND_ALWAYS, R8, R14, R10, 6'd0);
      8'd92:  uop.filter = step(F_SHR, COND_ALWAYS, R12, R12, R0, 6'd12);
      8'd93:  uop.filter = step(F_SHR, COND_ALWAYS, R13, R13, R0, 6'd12);
      8'd94:  uop.filter = step(F_SHR, COND_ALWAYS, R8, R8, R0, 6'd13);
      8'd95:  uop.filter = step(F_LDWU, COND_ALWAYS, R0, R0, R0, WORD_POWER);
      8'd96:  uop.filter = step(F_LDW, COND_ALWAYS, R1, R0, R0, WORD_EXCESS);
      8'd97:  uop.filter = step(F_LDWU, COND_ALWAYS, R2, R0, R0, WORD_NOISE);
      8'd98:  uop.filter = step(F_LDW, COND_ALWAYS, R3, R0, R0, WORD_STATUS);
      8'd99:  uop.filter = step(F_LDW, COND_ALWAYS, R9, R0, R0, WORD_HOLD);
      8'd100: uop.filter = step(F_SHL, COND_ALWAYS, R4, R12, R0, 6'd8);
      8'd101: uop.filter = step(F_SUB, COND_ALWAYS, R5, R4, R0, 6'd0);
      8'd102: uop.filter = step(F_SHRH, COND_ALWAYS, R5, R5, R0, 6'd0);
      8'd103: uop.filter = step(F_ADD, COND_LATER, R0, R0, R5, 6'd0);
      8'd104: uop.filter = step(F_SHL, COND_FIRST, R0, R12, R0, 6'd8);
      8'd105: uop.filter = step(F_SHL, COND_ALWAYS, R4, R13, R0, 6'd8);
      8'd106: uop.filter = step(F_SUB, COND_ALWAYS, R5, R4, R1, 6'd0);
      8'd107: uop.filter = step(F_SHRH, COND_ALWAYS, R5, R5, R0, 6'd0);
      8'd108: uop.filter = step(F_ADD, COND_LATER, R1, R1, R5, 6'd0);
      8'd109: uop.filter = step(F_SHL, COND_FIRST, R1, R13, R0, 6'd8);
      8'd110: uop.filter = step(F_SHL, COND_ALWAYS, R4, R8, R0, 6'd8);
      8'd111: uop.filter = step(F_SUB, COND_ALWAYS, R5, R4, R2, 6'd0);
      8'd112: uop.filter = step(F_SHRH, COND_ALWAYS, R5, R5, R0, 6'd0);
      8'd113: uop.filter = step(F_ADD, COND_LATER, R2, R2, R5, 6'd0);
      8'd114: uop.filter = step(F_SHL, COND_FIRST, R2, R8, R0, 6'd8);
      8'd115: uop.filter = step(F_STW, COND_ALWAYS, R0, R0, R0, WORD_POWER);
      8'd116: uop.filter = step(F_STW, COND_ALWAYS, R0, R1, R0, WORD_EXCESS);
      8'd117: uop.filter = step(F_STW, COND_ALWAYS, R0, R2, R0, WORD_NOISE);
      8'd118: uop.filter = step(F_LD, COND_ALWAYS, R4, R0, R0, SRC_PLOCK_THR);
      8'd119: uop.filter = step(F_SHR, COND_ALWAYS, R5, R0, R0, 6'd8);
      8'd120: uop.filter = step(F_MUL, COND_ALWAYS, R5, R5, R4, 6'd0);
      8'd121: uop.filter = step(F_LD, COND_ALWAYS, R6, R0, R0, SRC_CLOCK_THR);
      8'd122: uop.filter = step(F_SHR, COND_ALWAYS, R7, R2, R0, 6'd8);
      8'd123: uop.filter = step(F_MUL, COND_ALWAYS, R7, R7, R6, 6'd0);
      8'd124: uop.filter = step(F_GE, COND_ALWAYS, R0, R1, R5, FLAG_PHASE_LOCK);
      8'd125: uop.filter = step(F_HOLD, COND_ALWAYS, R9, R0, R0, 6'd0);
      8'd126: uop.filter = step(F_GE, COND_ALWAYS, R0, R0, R7, FLAG_CODE_LOCK);
      8'd127: uop.filter = step(F_STW, COND_ALWAYS, R0, R9, R0, WORD_HOLD);
      8'd128: uop.filter = step(F_LDWU, COND_ALWAYS, R4, R0, R0, WORD_SUM_POWER);
      8'd129: uop.filter = step(F_LDWU, COND_ALWAYS, R5, R0, R0, WORD_SUM_NOISE);
      8'd130: uop.filter = step(F_FIELD, COND_ALWAYS, R6, R3, R0, 6'd0);
      8'd131: uop.filter = step(F_LD, COND_FIRST, R4, R0, R0, SRC_ZERO);
      8'd132: uop.filter = step(F_LD, COND_FIRST, R5, R0, R0, SRC_ZERO);
      8'd133: uop.filter = step(F_LD, COND_FIRST, R6, R0, R0, SRC_ZERO);
      8'd134: uop.filter = step(F_LD, COND_FIRST, R3, R0, R0, SRC_ZERO);
      // The quadrature noise has waited in R14 since pc 89, because R9 takes
      // the hold count at pc 99
      8'd135: uop.filter = step(F_SHR, COND_ALWAYS, R14, R14, R0, 6'd12);
      8'd136: uop.filter = step(F_ADD, COND_ALWAYS, R4, R4, R12, 6'd0);
      8'd137: uop.filter = step(F_ADD, COND_ALWAYS, R5, R5, R14, 6'd0);
      8'd138: uop.filter = step(F_LD, COND_ALWAYS, R7, R0, R0, SRC_ONE);
      8'd139: uop.filter = step(F_ADD, COND_ALWAYS, R6, R6, R7, 6'd0);
      8'd140: uop.filter = step(F_LD, COND_ALWAYS, R9, R0, R0, SRC_WINDOW);
      8'd141: uop.filter = step(F_GE, COND_ALWAYS, R0, R6, R9, FLAG_WINDOW_END);
      8'd142: uop.filter = step(F_SUB, COND_ALWAYS, R9, R4, R5, 6'd0);
      8'd143: uop.filter = step(F_GE, COND_ALWAYS, R0, R9, R7, FLAG_SIGNAL);
      8'd144: uop.filter = step(F_LOG, COND_WINDOW_END, R10, R9, R0, 6'd0);
      8'd145: uop.filter = step(F_LOG, COND_WINDOW_END, R11, R5, R0, 6'd0);
      8'd146: uop.filter = step(F_SUB, COND_WINDOW_END, R10, R10, R11, 6'd0);
      8'd147: uop.filter = step(F_LD, COND_ALWAYS, R11, R0, R0, SRC_LOG_SCALE);
      8'd148: uop.filter = step(F_MUL, COND_WINDOW_END, R10, R10, R11, 6'd0);
      8'd149: uop.filter = step(F_LD, COND_ALWAYS, R11, R0, R0, SRC_CN0_OFFSET);
      // The noise check waits here for the product, because R5 and R7 are
      // unchanged until pc 157 and the flag is first read at pc 154
      8'd150: uop.filter = step(F_GE, COND_ALWAYS, R0, R5, R7, FLAG_NOISE);
      8'd151: uop.filter = step(F_SHR, COND_WINDOW_END, R10, R10, R0, 6'd8);
      8'd152: uop.filter = step(F_ADD, COND_WINDOW_END, R10, R10, R11, 6'd0);
      8'd153: uop.filter = step(F_LIMIT, COND_WINDOW_END, R10, R10, R0, 6'd0);
      8'd154: uop.filter = step(F_LD, COND_CN0_NONE, R10, R0, R0, SRC_ZERO);
      8'd155: uop.filter = step(F_LD, COND_WINDOW_END, R6, R0, R0, SRC_ZERO);
      8'd156: uop.filter = step(F_LD, COND_WINDOW_END, R4, R0, R0, SRC_ZERO);
      8'd157: uop.filter = step(F_LD, COND_WINDOW_END, R5, R0, R0, SRC_ZERO);
      8'd158: uop.filter = step(F_PACK, COND_ALWAYS, R15, R6, R3, 6'd0);
      8'd159: uop.filter = step(F_PACK, COND_WINDOW_END, R15, R6, R10, 6'd0);
      8'd160: uop.filter = step(F_STW, COND_ALWAYS, R0, R4, R0, WORD_SUM_POWER);
      8'd161: uop.filter = step(F_STW, COND_ALWAYS, R0, R5, R0, WORD_SUM_NOISE);
      8'd162: uop.filter = step(F_STW, COND_ALWAYS, R0, R15, R0, WORD_STATUS);

      // -----------------------------------------------------------------------
      // Carrier and code loops
      // -----------------------------------------------------------------------
      8'd163: uop.filter = step(F_LD, COND_ALWAYS, R0, R0, R0, SRC_PLL);
      8'd164: uop.filter = step(F_LD, COND_ALWAYS, R1, R0, R0, SRC_FLL);
      8'd165: uop.filter = step(F_LD, COND_ALWAYS, R2, R0, R0, SRC_DLL);
      8'd166: uop.filter = step(F_LDW, COND_ALWAYS, R3, R0, R0, WORD_RATE);
      8'd167: uop.filter = step(F_LDW, COND_ALWAYS, R4, R0, R0, WORD_FREQ_LOW);
      8'd168: uop.filter = step(F_LDW, COND_ALWAYS, R5, R0, R0, WORD_FREQ_HIGH);
      8'd169: uop.filter = step(F_LDW, COND_ALWAYS, R6, R0, R0, WORD_CODE);
      8'd170: uop.filter = step(F_LDW, COND_ALWAYS, R7, R0, R0, WORD_CARR_BASE);
      8'd171: uop.filter = step(F_LDW, COND_ALWAYS, R8, R0, R0, WORD_CODE_BASE);
      8'd172: uop.filter = step(F_CAT, COND_ALWAYS, R4, R4, R5, 6'd0);
      8'd173: uop.filter = step(F_LDW, COND_ALWAYS, R5, R0, R0, WORD_FLL_RATE);
      8'd174: uop.filter = step(F_LD, COND_FIRST, R3, R0, R0, SRC_ZERO);
      8'd175: uop.filter = step(F_LD, COND_FIRST, R4, R0, R0, SRC_CARR_FREQ);
      8'd176: uop.filter = step(F_SHL, COND_FIRST, R4, R4, R0, 6'd16);
      8'd177: uop.filter = step(F_LD, COND_FIRST, R6, R0, R0, SRC_ZERO);
      8'd178: uop.filter = step(F_LD, COND_FIRST, R7, R0, R0, SRC_CARR_FREQ);
      8'd179: uop.filter = step(F_LD, COND_FIRST, R8, R0, R0, SRC_CODE_RATE);
      8'd180: uop.filter = step(F_LD, COND_FIRST, R5, R0, R0, SRC_ZERO);

      // FLL value against the filter frequency
      8'd181: uop.filter = step(F_LD, COND_ALWAYS, R13, R0, R0, SRC_CARR_FREQ);
      8'd182: uop.filter = step(F_HIGH, COND_ALWAYS, R14, R4, R0, 6'd0);
      8'd183: uop.filter = step(F_SUB, COND_ALWAYS, R13, R13, R14, 6'd0);
      8'd184: uop.filter = step(F_WRAP, COND_ALWAYS, R13, R13, R0, 6'd0);
      8'd185: uop.filter = step(F_CLAMP, COND_ALWAYS, R13, R13, R0, 6'(OFFSET_LIMIT_LOG));
      8'd186: uop.filter = step(F_MULK, COND_ALWAYS, R13, R13, R0, COEF_PERIOD);
      8'd187: uop.filter = step(F_SCALEN, COND_ALWAYS, R9, R0, R0, 6'd0);
      8'd188: uop.filter = step(F_LD, COND_ALWAYS, R10, R0, R0, SRC_ZERO);
      8'd189: uop.filter = step(F_SCALEN, COND_ALWAYS, R13, R13, R0, 6'd0);
      8'd190: uop.filter = step(F_ADD, COND_FLL_VALID, R1, R1, R13, 6'd0);

      // Gains
      8'd191: uop.filter = step(F_MULK, COND_ASSIST, R10, R1, R0, COEF_FLL_K1);
      8'd192: uop.filter = step(F_MULK, COND_ALWAYS, R11, R9, R0, COEF_PLL_K2);
      8'd193: uop.filter = step(F_MULK, COND_ALWAYS, R9, R9, R0, COEF_PLL_K1);
      8'd194: uop.filter = step(F_MULK, COND_ALWAYS, R12, R0, R0, COEF_PLL_K3);
      8'd195: uop.filter = step(F_LD, COND_ALWAYS, R13, R0, R0, SRC_ZERO);
      8'd196: uop.filter = step(F_MULK, COND_ASSIST, R13, R1, R0, COEF_FLL_K2);
      8'd197: uop.filter = step(F_ADD, COND_ALWAYS, R3, R3, R9, 6'd0);
      8'd198: uop.filter = step(F_WRAP, COND_ALWAYS, R3, R3, R0, 6'd0);
      8'd199: uop.filter = step(F_LD, COND_ALWAYS, R14, R0, R0, SRC_ZERO);
      8'd200: uop.filter = step(F_ADD, COND_ASSIST, R14, R5, R10, 6'd0);
      8'd201: uop.filter = step(F_WRAP, COND_ALWAYS, R5, R14, R0, 6'd0);
      8'd202: uop.filter = step(F_ADD, COND_ALWAYS, R14, R3, R5, 6'd0);
      8'd203: uop.filter = step(F_SCALEN, COND_ALWAYS, R14, R14, R0, 6'd0);
      8'd204: uop.filter = step(F_ADD, COND_ALWAYS, R4, R4, R14, 6'd0);
      8'd205: uop.filter = step(F_ADD, COND_ALWAYS, R4, R4, R11, 6'd0);
      8'd206: uop.filter = step(F_ADD, COND_ALWAYS, R4, R4, R13, 6'd0);
      8'd207: uop.filter = step(F_ADD, COND_ALWAYS, R14, R4, R12, 6'd0);
      8'd208: uop.filter = step(F_HIGH, COND_ALWAYS, R14, R14, R0, 6'd0);
      8'd209: uop.filter = step(F_SCALEN, COND_ALWAYS, R9, R2, R0, 6'd0);
      8'd210: uop.filter = step(F_MULK, COND_ALWAYS, R10, R2, R0, COEF_DLL_K1);
      8'd211: uop.filter = step(F_MULK, COND_ORDER2, R9, R9, R0, COEF_DLL_K2);
      8'd212: uop.filter = step(F_SUB, COND_ALWAYS, R11, R14, R7, 6'd0);
      8'd213: uop.filter = step(F_WRAP, COND_ALWAYS, R11, R11, R0, 6'd0);
      8'd214: uop.filter = step(F_CLAMP, COND_ALWAYS, R11, R11, R0, 6'(CODE_AID_LIMIT_LOG));
      8'd215: uop.filter = step(F_ADD, COND_ORDER2, R6, R6, R9, 6'd0);
      8'd216: uop.filter = step(F_WRAP, COND_ALWAYS, R6, R6, R0, 6'd0);
      8'd217: uop.filter = step(F_MULK, COND_ALWAYS, R11, R11, R0, COEF_CODE_AID);
      8'd218: uop.filter = step(F_SHL, COND_ALWAYS, R12, R8, R0, 6'd16);
      8'd219: uop.filter = step(F_ADD, COND_ALWAYS, R12, R12, R6, 6'd0);
      8'd220: uop.filter = step(F_ADD, COND_ALWAYS, R12, R12, R10, 6'd0);
      8'd221: uop.filter = step(F_ADD, COND_ALWAYS, R12, R12, R11, 6'd0);
      8'd222: uop.filter = step(F_HIGH, COND_ALWAYS, R12, R12, R0, 6'd0);
      8'd223: uop.filter = step(F_SEND, COND_SEND, R0, R14, R12, 6'd0);
      8'd224: uop.filter = step(F_STW, COND_CLOSE, R0, R3, R0, WORD_RATE);
      8'd225: uop.filter = step(F_STW, COND_CLOSE, R0, R4, R0, WORD_FREQ_LOW);
      8'd226: uop.filter = step(F_STWH, COND_CLOSE, R0, R4, R0, WORD_FREQ_HIGH);
      8'd227: uop.filter = step(F_STW, COND_CLOSE, R0, R6, R0, WORD_CODE);
      8'd228: uop.filter = step(F_STW, COND_CLOSE, R0, R7, R0, WORD_CARR_BASE);
      8'd229: uop.filter = step(F_STW, COND_CLOSE, R0, R8, R0, WORD_CODE_BASE);
      8'd230: uop.filter = step(F_STW, COND_CLOSE, R0, R5, R0, WORD_FLL_RATE);

      // -----------------------------------------------------------------------
      // DISC record and result
      // -----------------------------------------------------------------------
      8'd231: begin
        uop.disc = 1'b1;
        uop.last = 1'b1;
      end

      default: uop = UOP_NOP;
    endcase
  end

endmodule
