// =============================================================================
// mnm_loop_datapath.sv : discriminator datapath on the gated loop clock
// =============================================================================

module mnm_loop_datapath
  import mnm_pkg::*;
  import mnm_loop_pkg::*;
(
    input  logic         core_clk,
    input  logic         core_rst_n,
    input  logic         loop_clk,
    input  dp_ctrl_t     dp_ctrl,
    input  dp_operands_t dp_operands,
    output dp_results_t  dp_results,

    // Propagation reads of the channel state
    input  logic                    prop_state_read,
    input  logic [STATE_ADDR_W-1:0] prop_state_addr,
    output logic [            31:0] prop_state_rdata
);

  logic        [STATE_ADDR_W-1:0] state_addr;
  logic        [            31:0] state_wdata;
  logic        [            31:0] state_rdata;
  acc_t                           prev_i_q;
  acc_t                           prev_q_q;
  logic        [       GEN_W-1:0] prev_gen_q;
  logic                           fll_valid_q;

  acc_t                           mac_operand_a;
  acc_t                           mac_operand_b;
  cordic_in_t                     cross_product;
  cordic_in_t                     dot_product;

  cordic_in_t                     cordic_x;
  cordic_in_t                     cordic_y;
  magnitude_t                     cordic_magnitude;
  angle_t                         cordic_angle_out;
  magnitude_t                     early_q;
  angle_t                         pll_q;
  angle_t                         fll_q;
  magnitude_t                     magnitude_q;
  logic        [  QUOTIENT_W-1:0] dll;

  logic                           filter_state_read;
  logic                           filter_state_write;
  logic        [STATE_ADDR_W-1:0] filter_state_addr;
  interval_t                      interval;
  logic                           interval_close;
  logic                           prev_match;
  logic                           first_q;
  acc_t                           prev_i_next;
  acc_t                           prev_q_next;
  logic        [            31:0] filter_state_wdata;
  logic                           filter_mul_issue;
  logic signed [     MUL_A_W-1:0] filter_mul_a;
  logic signed [     MUL_B_W-1:0] filter_mul_b;
  logic                           filter_mul_multiply;
  logic signed [     MUL_P_W-1:0] mul_product;
  logic signed [     MUL_A_W-1:0] mac_a;
  logic                           filter_send;
  logic        [       NCO_W-1:0] filter_carr_freq;
  logic        [       NCO_W-1:0] filter_code_rate;
  logic                           filter_phase_lock;
  logic                           filter_code_lock;
  logic                           filter_cn0_valid;
  cn0_t                           filter_cn0;
  logic signed [     MUL_B_W-1:0] mac_b;

  // ---------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------
  // Word 0 holds the prompt I and generation of the last dump, word 1 its Q,
  // and the loop filter owns the words above
  // A dump that closes no interval keeps the stored prompt and only renews
  // the generation
  assign prev_i_next = interval_close ? interval.p_i : prev_i_q;
  assign prev_q_next = interval_close ? interval.p_q : prev_q_q;

  always_comb begin
    if (dp_ctrl.state_read || dp_ctrl.state_write) begin
      state_addr = {dp_operands.channel, STATE_WORD_W'(dp_ctrl.state_word)};
      state_wdata = dp_ctrl.state_word ? {{(32 - ACC_W) {1'b0}}, prev_q_next}
                                       : {dp_operands.generation, {(24 - ACC_W) {1'b0}}, prev_i_next};
    end else if (prop_state_read) begin
      state_addr  = prop_state_addr;
      state_wdata = filter_state_wdata;
    end else begin
      state_addr  = filter_state_addr;
      state_wdata = filter_state_wdata;
    end
  end

  mnm_ram_1p #(
      .DEPTH(STATE_DEPTH),
      .WIDTH(32)
  ) u_state_ram (
      .clk(loop_clk),
      .ram_en(dp_ctrl.state_read || dp_ctrl.state_write || filter_state_read || filter_state_write ||
             prop_state_read),
      .ram_we(dp_ctrl.state_write || filter_state_write),
      .ram_addr(state_addr),
      .ram_wdata(state_wdata),
      .ram_rdata(state_rdata)
  );

  assign prop_state_rdata = state_rdata;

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
    if (dp_ctrl.first_check) begin
      first_q <= !(dp_operands.state_valid && prev_gen_q == dp_operands.generation);
    end
  end

  always_ff @(posedge loop_clk) begin
    if (dp_ctrl.fll_check) begin
      fll_valid_q <= !first_q && prev_match;
    end
  end

  // ---------------------------------------------------------------------------
  // Cross and dot products
  // ---------------------------------------------------------------------------
  // Without a valid previous prompt the products are formed from zeros, so no
  // undefined RAM word reaches the pipeline
  assign mac_operand_a = !fll_valid_q ? '0 : dp_ctrl.mac_a == MAC_PREV_Q ? prev_q_q : prev_i_q;
  assign mac_operand_b = dp_ctrl.mac_b == MAC_P_Q ? interval.p_q : interval.p_i;

  assign mac_a = filter_mul_issue ? filter_mul_a : MUL_A_W'(mac_operand_a);
  assign mac_b = filter_mul_issue ? filter_mul_b : MUL_B_W'(mac_operand_b);

  mnm_loop_mac u_mac (
      .clk          (loop_clk),
      .issue        (dp_ctrl.mac_issue || filter_mul_issue),
      .operand_a    (mac_a),
      .operand_b    (mac_b),
      .multiply     (dp_ctrl.mac_multiply || filter_mul_multiply),
      .accumulate   (dp_ctrl.mac_accumulate),
      .negate       (dp_ctrl.mac_negate),
      .clear        (dp_ctrl.mac_clear),
      .dest         (dp_ctrl.mac_dest),
      .norm_find    (dp_ctrl.norm_find),
      .norm_shift   (dp_ctrl.norm_shift),
      .cross_product(cross_product),
      .dot_product  (dot_product),
      .product      (mul_product)
  );

  // ---------------------------------------------------------------------------
  // CORDIC
  // ---------------------------------------------------------------------------
  always_comb begin
    unique case (dp_ctrl.cordic_source)
      CORDIC_PROMPT: begin
        cordic_x = CORDIC_IN_W'(interval.p_i);
        cordic_y = CORDIC_IN_W'(interval.p_q);
      end
      CORDIC_EARLY: begin
        cordic_x = CORDIC_IN_W'(interval.e_i);
        cordic_y = CORDIC_IN_W'(interval.e_q);
      end
      CORDIC_LATE: begin
        cordic_x = CORDIC_IN_W'(interval.l_i);
        cordic_y = CORDIC_IN_W'(interval.l_q);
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

  // ---------------------------------------------------------------------------
  // Loop filters, lock detectors and C/N0
  // ---------------------------------------------------------------------------
  mnm_loop_filter u_filter (
      .core_clk      (core_clk),
      .core_rst_n    (core_rst_n),
      .loop_clk      (loop_clk),
      .dp_ctrl       (dp_ctrl),
      .dp_operands   (dp_operands),
      .pll           (pll_q),
      .fll           (fll_q),
      .fll_valid     (fll_valid_q),
      .dll           (dll),
      .first         (first_q),
      .state_read    (filter_state_read),
      .state_write   (filter_state_write),
      .state_addr    (filter_state_addr),
      .state_wdata   (filter_state_wdata),
      .state_rdata   (state_rdata),
      .interval      (interval),
      .interval_close(interval_close),
      .prev_match    (prev_match),
      .mul_issue     (filter_mul_issue),
      .mul_a         (filter_mul_a),
      .mul_b         (filter_mul_b),
      .mul_multiply  (filter_mul_multiply),
      .mul_product   (mul_product),
      .send          (filter_send),
      .send_carr_freq(filter_carr_freq),
      .send_code_rate(filter_code_rate),
      .phase_lock    (filter_phase_lock),
      .code_lock     (filter_code_lock),
      .cn0_valid     (filter_cn0_valid),
      .cn0           (filter_cn0)
  );

  always_comb begin
    dp_results.first            = first_q;
    dp_results.send             = filter_send;
    dp_results.update_carr_freq = filter_carr_freq;
    dp_results.update_code_rate = filter_code_rate;
    dp_results.phase_lock       = filter_phase_lock;
    dp_results.code_lock        = filter_code_lock;
    dp_results.cn0_valid        = filter_cn0_valid;
    dp_results.cn0              = filter_cn0;
    dp_results.pll              = pll_q;
    dp_results.fll              = fll_q;
    dp_results.fll_valid        = fll_valid_q;
    dp_results.dll              = dll;
    dp_results.magnitude        = magnitude_q;
  end

endmodule
