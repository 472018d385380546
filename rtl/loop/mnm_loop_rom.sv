// =============================================================================
// mnm_loop_rom.sv : discriminator microprogram
// =============================================================================

module mnm_loop_rom
  import mnm_loop_pkg::*;
(
    input  logic [PC_W-1:0] pc,
    output uop_t            uop
);

  localparam logic [ITER_W-1:0] CORDIC_REPEAT = ITER_W'(CORDIC_STEPS - 1);

  always_comb begin
    uop = UOP_NOP;
    unique case (pc)

      // -----------------------------------------------------------------------
      // Dump slot and channel state
      // -----------------------------------------------------------------------
      5'd0: begin
        uop.store_read = 1'b1;
        uop.store_word = 3'd0;
        uop.state_read = 1'b1;
        uop.state_word = 1'b0;
      end
      5'd1: begin
        uop.store_read = 1'b1;
        uop.store_word = 3'd1;
        uop.state_read = 1'b1;
        uop.state_word = 1'b1;
      end
      5'd2: begin
        uop.store_read = 1'b1;
        uop.store_word = 3'd2;
      end
      5'd3: begin
        uop.store_read = 1'b1;
        uop.store_word = 3'd3;
        uop.fll_check  = 1'b1;
      end
      5'd4: begin
        uop.store_read  = 1'b1;
        uop.store_word  = 3'd4;
        uop.state_write = 1'b1;
        uop.state_word  = 1'b0;
      end

      // -----------------------------------------------------------------------
      // Cross and dot products
      // -----------------------------------------------------------------------
      5'd5: begin
        uop.store_read  = 1'b1;
        uop.store_word  = 3'd5;
        uop.state_write = 1'b1;
        uop.state_word  = 1'b1;
        uop.mac_issue   = 1'b1;
        uop.mac_a       = MAC_PREV_I;
        uop.mac_b       = MAC_P_Q;
        uop.mac_clear   = 1'b1;
        uop.mac_dest    = MAC_CROSS;
      end
      5'd6: begin
        uop.store_read = 1'b1;
        uop.store_word = 3'd6;
        uop.mac_issue  = 1'b1;
        uop.mac_a      = MAC_PREV_Q;
        uop.mac_b      = MAC_P_I;
        uop.mac_negate = 1'b1;
        uop.mac_dest   = MAC_CROSS;
      end
      5'd7: begin
        uop.store_read = 1'b1;
        uop.store_word = 3'd7;
        uop.mac_issue  = 1'b1;
        uop.mac_a      = MAC_PREV_I;
        uop.mac_b      = MAC_P_I;
        uop.mac_clear  = 1'b1;
        uop.mac_dest   = MAC_DOT;
      end
      5'd8: begin
        uop.mac_issue = 1'b1;
        uop.mac_a     = MAC_PREV_Q;
        uop.mac_b     = MAC_P_Q;
        uop.mac_dest  = MAC_DOT;
      end

      // -----------------------------------------------------------------------
      // Early and late envelopes
      // -----------------------------------------------------------------------
      5'd9: begin
        uop.offer_dump    = 1'b1;
        uop.cordic_load   = 1'b1;
        uop.cordic_source = CORDIC_EARLY;
      end
      5'd10: begin
        uop.repeat_count = CORDIC_REPEAT;
        uop.cordic_step  = 1'b1;
      end
      5'd11: begin
        uop.cordic_save   = SAVE_EARLY;
        uop.cordic_load   = 1'b1;
        uop.cordic_source = CORDIC_LATE;
        uop.norm_find     = 1'b1;
      end
      5'd12: begin
        uop.repeat_count = CORDIC_REPEAT;
        uop.cordic_step  = 1'b1;
      end

      // -----------------------------------------------------------------------
      // Prompt phase and DLL quotient
      // -----------------------------------------------------------------------
      5'd13: begin
        uop.div_setup     = 1'b1;
        uop.cordic_load   = 1'b1;
        uop.cordic_source = CORDIC_PROMPT;
        uop.norm_shift    = 1'b1;
      end
      5'd14: begin
        uop.repeat_count = CORDIC_REPEAT;
        uop.cordic_step  = 1'b1;
        uop.div_step     = 1'b1;
      end

      // -----------------------------------------------------------------------
      // Frequency discriminator
      // -----------------------------------------------------------------------
      5'd15: begin
        uop.cordic_save   = SAVE_PROMPT;
        uop.cordic_load   = 1'b1;
        uop.cordic_source = CORDIC_FLL;
        uop.div_step      = 1'b1;
      end
      5'd16: begin
        uop.repeat_count = CORDIC_REPEAT;
        uop.cordic_step  = 1'b1;
        uop.div_step     = 1'b1;
      end
      5'd17: begin
        uop.cordic_save = SAVE_FLL;
        uop.div_finish  = 1'b1;
      end

      // -----------------------------------------------------------------------
      // DISC record
      // -----------------------------------------------------------------------
      5'd18: begin
        uop.disc = 1'b1;
        uop.last = 1'b1;
      end

      default: uop = UOP_NOP;
    endcase
  end

endmodule
