// =============================================================================
// mnm_loop_datapath.sv : discriminator datapath on the gated loop clock
// =============================================================================

module mnm_loop_datapath
  import mnm_pkg::*;
  import mnm_loop_pkg::*;
(
    input  logic         loop_clk,
    input  dp_ctrl_t     dp_ctrl,
    input  dp_operands_t dp_operands,
    output dp_results_t  dp_results
);

  logic       [STATE_ADDR_W-1:0] state_addr;
  logic       [            31:0] state_wdata;
  logic       [            31:0] state_rdata;
  acc_t                          prev_i_q;
  acc_t                          prev_q_q;
  logic       [       GEN_W-1:0] prev_gen_q;
  logic                          fll_valid_q;

  acc_t                          mac_operand_a;
  acc_t                          mac_operand_b;
  cordic_in_t                    cross_product;
  cordic_in_t                    dot_product;

  cordic_in_t                    cordic_x;
  cordic_in_t                    cordic_y;
  magnitude_t                    cordic_magnitude;
  angle_t                        cordic_angle_out;
  magnitude_t                    early_q;
  angle_t                        pll_q;
  angle_t                        fll_q;
  magnitude_t                    magnitude_q;
  logic       [  QUOTIENT_W-1:0] dll;

  // ---------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------
  // Word 0 holds the prompt I and generation of the last dump, word 1 its Q
  assign state_addr = {dp_operands.channel, STATE_WORD_W'(dp_ctrl.state_word)};
  assign state_wdata = dp_ctrl.state_word ? {{(32 - ACC_W) {1'b0}}, dp_operands.p_q}
                                          : {dp_operands.generation, {(24 - ACC_W) {1'b0}}, dp_operands.p_i};

  mnm_ram_1p #(
      .DEPTH(STATE_DEPTH),
      .WIDTH(32)
  ) u_state_ram (
      .clk      (loop_clk),
      .ram_en   (dp_ctrl.state_read || dp_ctrl.state_write),
      .ram_we   (dp_ctrl.state_write),
      .ram_addr (state_addr),
      .ram_wdata(state_wdata),
      .ram_rdata(state_rdata)
  );

  always_ff @(posedge loop_clk) begin
    if (dp_ctrl.state_capture) begin
      if (dp_ctrl.state_capture_word) begin
        prev_q_q <= state_rdata[ACC_W-1:0];
      end else begin
        prev_i_q   <= state_rdata[ACC_W-1:0];
        prev_gen_q <= state_rdata[31-:GEN_W];
      end
    end
  end

  logic unused_state_bits;
  assign unused_state_bits = ^state_rdata[31-GEN_W:ACC_W];

  always_ff @(posedge loop_clk) begin
    if (dp_ctrl.fll_check) begin
      fll_valid_q <= dp_operands.state_valid && prev_gen_q == dp_operands.generation;
    end
  end

  // ---------------------------------------------------------------------------
  // Cross and dot products
  // ---------------------------------------------------------------------------
  // Without a valid previous prompt the products are formed from zeros, so no
  // undefined RAM word reaches the pipeline
  assign mac_operand_a = !fll_valid_q ? '0 : dp_ctrl.mac_a == MAC_PREV_Q ? prev_q_q : prev_i_q;
  assign mac_operand_b = dp_ctrl.mac_b == MAC_P_Q ? dp_operands.p_q : dp_operands.p_i;

  mnm_loop_mac u_mac (
      .clk          (loop_clk),
      .issue        (dp_ctrl.mac_issue),
      .operand_a    (mac_operand_a),
      .operand_b    (mac_operand_b),
      .multiply     (dp_ctrl.mac_multiply),
      .accumulate   (dp_ctrl.mac_accumulate),
      .negate       (dp_ctrl.mac_negate),
      .clear        (dp_ctrl.mac_clear),
      .dest         (dp_ctrl.mac_dest),
      .norm_find    (dp_ctrl.norm_find),
      .norm_shift   (dp_ctrl.norm_shift),
      .cross_product(cross_product),
      .dot_product  (dot_product)
  );

  // ---------------------------------------------------------------------------
  // CORDIC
  // ---------------------------------------------------------------------------
  always_comb begin
    unique case (dp_ctrl.cordic_source)
      CORDIC_PROMPT: begin
        cordic_x = CORDIC_IN_W'(dp_operands.p_i);
        cordic_y = CORDIC_IN_W'(dp_operands.p_q);
      end
      CORDIC_EARLY: begin
        cordic_x = CORDIC_IN_W'(dp_operands.e_i);
        cordic_y = CORDIC_IN_W'(dp_operands.e_q);
      end
      CORDIC_LATE: begin
        cordic_x = CORDIC_IN_W'(dp_operands.l_i);
        cordic_y = CORDIC_IN_W'(dp_operands.l_q);
      end
      CORDIC_FLL: begin
        cordic_x = dot_product;
        cordic_y = cross_product;
      end
    endcase
  end

  mnm_loop_cordic u_cordic (
      .clk      (loop_clk),
      .load     (dp_ctrl.cordic_load),
      .x_in     (cordic_x),
      .y_in     (cordic_y),
      .step     (dp_ctrl.cordic_step),
      .index    (dp_ctrl.cordic_index),
      .magnitude(cordic_magnitude),
      .angle    (cordic_angle_out)
  );

  always_ff @(posedge loop_clk) begin
    unique case (dp_ctrl.cordic_save)
      SAVE_PROMPT: begin
        pll_q       <= cordic_angle_out;
        magnitude_q <= cordic_magnitude;
      end
      SAVE_EARLY: early_q <= cordic_magnitude;
      SAVE_FLL:   fll_q <= fll_valid_q ? cordic_angle_out : '0;
      SAVE_NONE:  ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // DLL quotient
  // ---------------------------------------------------------------------------
  mnm_loop_div u_div (
      .clk   (loop_clk),
      .setup (dp_ctrl.div_setup),
      .early (early_q),
      .late  (cordic_magnitude),
      .step  (dp_ctrl.div_step),
      .finish(dp_ctrl.div_finish),
      .dll   (dll)
  );

  always_comb begin
    dp_results.pll       = pll_q;
    dp_results.fll       = fll_q;
    dp_results.fll_valid = fll_valid_q;
    dp_results.dll       = dll;
    dp_results.magnitude = magnitude_q;
  end

endmodule
