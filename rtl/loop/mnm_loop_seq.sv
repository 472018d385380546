// =============================================================================
// mnm_loop_seq.sv : microcode sequencer and record buffer
// =============================================================================

module mnm_loop_seq
  import mnm_pkg::*;
  import mnm_loop_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    // Channel queue and dump store
    input  logic                        queue_valid,
    input  channel_t                    queue_channel,
    output logic                        queue_pop,
    output logic                        store_rd_en,
    output logic     [STORE_ADDR_W-1:0] store_rd_addr,
    input  logic     [            31:0] store_rd_data,

    // Datapath
    output dp_ctrl_t     dp_ctrl,
    output dp_operands_t dp_operands,
    input  dp_results_t  dp_results,
    output logic         loop_pwr_busy,

    // Configuration, updates and results
    input  loop_cfg_t     host_loop_cfg,
    input  bit_state_t    post_loop_bits,
    output loop_update_t  loop_trk_update,
    output loop_result_t  result,
    input  prop_post_t    loop_post_prop,
    output logic          busy,
    output channel_mask_t state_valid,

    // Records
    output record_req_t loop_host_record,
    input  logic        host_loop_record_ready
);

  logic                            running_q;
  logic         [        PC_W-1:0] pc_q;
  logic         [      ITER_W-1:0] iter_q;
  channel_t                        channel_q;
  uop_t                            uop;
  logic                            start;
  logic                            stall;
  logic                            execute;
  logic                            repeat_done;

  logic                            store_capture_q;
  logic         [STORE_WORD_W-1:0] store_capture_word_q;
  logic                            state_capture_q;
  logic                            state_capture_word_q;
  logic                            mac_multiply_q;
  logic                            mac_accumulate_q;
  logic                            mac_negate_mul_q;
  logic                            mac_negate_acc_q;
  logic                            mac_clear_mul_q;
  logic                            mac_clear_acc_q;
  mac_dest_e                       mac_dest_mul_q;
  mac_dest_e                       mac_dest_acc_q;
  logic         [NUM_CHANNELS-1:0] state_valid_q;
  logic         [NUM_CHANNELS-1:0] resumed_q;
  logic                            dump_resumed_q;

  record_t                         record_q;
  logic                            record_valid_q;
  logic                            host_loop_q;
  logic                            sbas_q;
  logic                            reacq_enable_q;
  logic         [       NCO_W-1:0] carr_freq_q;
  logic         [       NCO_W-1:0] code_rate_q;
  logic         [BLOCK_HIGH_W-1:0] block_high_q;
  loop_cfg_t                       cfg_q;
  block_t                          block;
  logic         [            31:0] disc_word0;
  logic                            sent_q;
  logic                            update_valid_q;
  logic                            result_valid_q;
  loop_update_t                    update_q;
  loop_result_t                    result_q;

  // ---------------------------------------------------------------------------
  // Program counter
  // ---------------------------------------------------------------------------
  mnm_loop_rom u_rom (
      .pc (pc_q),
      .uop(uop)
  );

  // A dump starts only once the previous DISC has left the record buffer
  assign start       = !running_q && queue_valid && !record_valid_q;
  assign queue_pop   = start;
  assign stall       = uop.disc && record_valid_q;
  assign execute     = running_q && !stall;
  assign repeat_done = iter_q == uop.repeat_count;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      running_q <= 1'b0;
      pc_q      <= '0;
      iter_q    <= '0;
      channel_q <= '0;
    end else if (start) begin
      running_q <= 1'b1;
      pc_q      <= '0;
      iter_q    <= '0;
      channel_q <= queue_channel;
    end else if (execute) begin
      if (!repeat_done) begin
        iter_q <= iter_q + 1'b1;
      end else begin
        iter_q    <= '0;
        pc_q      <= pc_q + 1'b1;
        running_q <= !uop.last;
      end
    end
  end

  // The last instruction only loads the record buffer, so the loop clock can
  // stop while it waits
  assign loop_pwr_busy = start || (running_q && !uop.last);

  assign busy = running_q || record_valid_q;

  // ---------------------------------------------------------------------------
  // Delayed enables
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      store_capture_q      <= 1'b0;
      store_capture_word_q <= '0;
      state_capture_q      <= 1'b0;
      state_capture_word_q <= 1'b0;
      mac_multiply_q       <= 1'b0;
      mac_accumulate_q     <= 1'b0;
      mac_negate_mul_q     <= 1'b0;
      mac_negate_acc_q     <= 1'b0;
      mac_clear_mul_q      <= 1'b0;
      mac_clear_acc_q      <= 1'b0;
      mac_dest_mul_q       <= MAC_CROSS;
      mac_dest_acc_q       <= MAC_CROSS;
    end else begin
      store_capture_q      <= execute && uop.store_read;
      store_capture_word_q <= uop.store_word;
      state_capture_q      <= execute && uop.state_read;
      state_capture_word_q <= uop.state_word;
      mac_multiply_q       <= execute && uop.mac_issue;
      mac_accumulate_q     <= mac_multiply_q;
      mac_negate_mul_q     <= uop.mac_negate;
      mac_negate_acc_q     <= mac_negate_mul_q;
      mac_clear_mul_q      <= uop.mac_clear;
      mac_clear_acc_q      <= mac_clear_mul_q;
      mac_dest_mul_q       <= uop.mac_dest;
      mac_dest_acc_q       <= mac_dest_mul_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Store reads
  // ---------------------------------------------------------------------------
  assign store_rd_en   = execute && uop.store_read;
  assign store_rd_addr = {channel_q, uop.store_word};

  // ---------------------------------------------------------------------------
  // Datapath control
  // ---------------------------------------------------------------------------
  always_comb begin
    dp_ctrl                    = '0;
    dp_ctrl.state_read         = execute && uop.state_read;
    dp_ctrl.state_write        = execute && uop.state_write;
    dp_ctrl.state_word         = uop.state_word;
    dp_ctrl.state_capture      = state_capture_q;
    dp_ctrl.state_capture_word = state_capture_word_q;
    dp_ctrl.first_check        = execute && uop.first_check;
    dp_ctrl.fll_check          = execute && uop.fll_check;
    dp_ctrl.mac_issue          = execute && uop.mac_issue;
    dp_ctrl.mac_a              = uop.mac_a;
    dp_ctrl.mac_b              = uop.mac_b;
    dp_ctrl.mac_multiply       = mac_multiply_q;
    dp_ctrl.mac_accumulate     = mac_accumulate_q;
    dp_ctrl.mac_negate         = mac_negate_acc_q;
    dp_ctrl.mac_clear          = mac_clear_acc_q;
    dp_ctrl.mac_dest           = mac_dest_acc_q;
    dp_ctrl.norm_find          = execute && uop.norm_find;
    dp_ctrl.norm_shift         = execute && uop.norm_shift;
    dp_ctrl.cordic_load        = execute && uop.cordic_load;
    dp_ctrl.cordic_source      = uop.cordic_source;
    dp_ctrl.cordic_step        = execute && uop.cordic_step;
    dp_ctrl.cordic_index       = iter_q;
    dp_ctrl.cordic_save        = SAVE_NONE;
    if (execute) begin
      dp_ctrl.cordic_save = uop.cordic_save;
    end
    dp_ctrl.div_setup = execute && uop.div_setup;
    dp_ctrl.div_step = execute && uop.div_step;
    dp_ctrl.div_finish = execute && uop.div_finish;
    dp_ctrl.filter_issue = execute && uop.filter.op != F_NOP;
    dp_ctrl.filter = uop.filter;
  end

  always_comb begin
    dp_operands.channel     = channel_q;
    dp_operands.generation  = record_q[SLOT_GEN_LSB+:GEN_W];
    dp_operands.state_valid = state_valid_q[channel_q];
    dp_operands.resumed     = dump_resumed_q;
    dp_operands.p_i         = record_q[P_I_LSB+:ACC_W];
    dp_operands.p_q         = record_q[P_Q_LSB+:ACC_W];
    dp_operands.e_i         = record_q[E_I_LSB+:ACC_W];
    dp_operands.e_q         = record_q[E_Q_LSB+:ACC_W];
    dp_operands.l_i         = record_q[L_I_LSB+:ACC_W];
    dp_operands.l_q         = record_q[L_Q_LSB+:ACC_W];
    dp_operands.ve_i        = record_q[VE_I_LSB+:ACC_W];
    dp_operands.ve_q        = record_q[VE_Q_LSB+:ACC_W];
    dp_operands.vl_i        = record_q[VL_I_LSB+:ACC_W];
    dp_operands.vl_q        = record_q[VL_Q_LSB+:ACC_W];
    dp_operands.host_loop   = host_loop_q;
    dp_operands.sbas        = sbas_q;
    dp_operands.synced      = post_loop_bits.synced[channel_q];
    dp_operands.bit_phase   = post_loop_bits.phase[channel_q];
    dp_operands.carr_freq   = carr_freq_q;
    dp_operands.code_rate   = code_rate_q;
    dp_operands.cfg         = cfg_q;
  end

  // Registers are sampled once per dump, so a write never splits a dump
  always_ff @(posedge core_clk) begin
    if (start) begin
      cfg_q <= host_loop_cfg;
    end
  end

  // The state valid flags sit in flops because the state RAM holds no defined
  // value after reset
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state_valid_q <= '0;
    end else if (execute && uop.state_write) begin
      state_valid_q[channel_q] <= 1'b1;
    end
  end

  // A propagated channel's next dump follows a gap, so it starts no FLL
  // product and no bit sum from the state before the sleep
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      resumed_q      <= '0;
      dump_resumed_q <= 1'b0;
    end else begin
      if (start) begin
        resumed_q[queue_channel] <= 1'b0;
        dump_resumed_q           <= resumed_q[queue_channel];
      end
      if (loop_post_prop.valid) begin
        resumed_q[loop_post_prop.channel] <= 1'b1;
      end
    end
  end

  assign state_valid = state_valid_q;

  // ---------------------------------------------------------------------------
  // Record buffer
  // ---------------------------------------------------------------------------
  // The datapath reads its operands from the buffer until the DISC record
  // replaces them
  assign disc_word0 = {
    8'h00,
    record_q[SLOT_GEN_LSB+:GEN_W],
    2'b00,
    dp_results.fll_valid,
    record_q[SLOT_CHANNEL_LSB+:CHANNEL_W],
    REC_DISC
  };

  always_ff @(posedge core_clk) begin
    if (store_capture_q) begin
      if (store_capture_word_q == '0) begin
        record_q[31:0] <= {
          8'h00,
          store_rd_data[SLOT_GEN_LSB+:GEN_W],
          3'b000,
          store_rd_data[SLOT_CHANNEL_LSB+:CHANNEL_W],
          REC_DUMP
        };
      end else if (store_capture_word_q < STORE_WORD_W'(RECORD_SLOT_WORDS)) begin
        record_q[32*store_capture_word_q[2:0]+:32] <= store_rd_data;
      end
    end else if (execute && uop.disc) begin
      record_q[31:0]            <= disc_word0;
      record_q[32*2+:32]        <= {dp_results.fll, dp_results.pll};
      record_q[32*3+:32]        <= {{(32 - QUOTIENT_W) {1'b0}}, dp_results.dll};
      record_q[32*4+:32]        <= {{(32 - MAGNITUDE_W) {1'b0}}, dp_results.magnitude};
      record_q[RECORD_W-1:32*5] <= '0;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      host_loop_q    <= 1'b0;
      sbas_q         <= 1'b0;
      reacq_enable_q <= 1'b0;
    end else if (store_capture_q && store_capture_word_q == '0) begin
      host_loop_q    <= store_rd_data[SLOT_HOST_LOOP_BIT];
      sbas_q         <= store_rd_data[SLOT_SBAS_BIT];
      reacq_enable_q <= store_rd_data[SLOT_REACQ_BIT];
    end
  end

  // Slot words that the record does not carry
  always_ff @(posedge core_clk) begin
    if (store_capture_q && store_capture_word_q == SLOT_CARR_FREQ_WORD) begin
      carr_freq_q <= store_rd_data;
    end
    if (store_capture_q && store_capture_word_q == SLOT_CODE_RATE_WORD) begin
      code_rate_q <= store_rd_data;
    end
    if (store_capture_q && store_capture_word_q == SLOT_BLOCK_WORD) begin
      block_high_q <= store_rd_data[BLOCK_HIGH_W-1:0];
    end
  end

  logic unused_block_word;
  assign unused_block_word = ^{store_rd_data[31:BLOCK_HIGH_W], loop_post_prop.epochs};

  assign block = {block_high_q, record_q[32+:16]};

  // ---------------------------------------------------------------------------
  // Loop update
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= dp_results.send;
    end
  end

  always_ff @(posedge core_clk) begin
    update_q.valid <= 1'b0;
    if (dp_results.send) begin
      update_q.channel      <= channel_q;
      update_q.generation   <= record_q[SLOT_GEN_LSB+:GEN_W];
      update_q.target_block <= block + BLOCK_W'(UPDATE_DELAY);
      update_q.carr_freq    <= dp_results.update_carr_freq;
      update_q.code_rate    <= dp_results.update_code_rate;
    end
  end

  always_comb begin
    loop_trk_update       = update_q;
    loop_trk_update.valid = update_valid_q;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sent_q <= 1'b0;
    end else if (start) begin
      sent_q <= 1'b0;
    end else if (dp_results.send) begin
      sent_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Dump result
  // ---------------------------------------------------------------------------
  // An interval closed by this dump sends its update before the DISC step, so
  // the carrier frequency in force is the one just sent
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= execute && uop.disc;
    end
  end

  always_ff @(posedge core_clk) begin
    result_q.valid <= 1'b0;
    if (execute && uop.disc) begin
      result_q.channel      <= channel_q;
      result_q.generation   <= record_q[SLOT_GEN_LSB+:GEN_W];
      result_q.first        <= dp_results.first;
      result_q.host_loop    <= host_loop_q;
      result_q.sbas         <= sbas_q;
      result_q.reacq_enable <= reacq_enable_q;
      result_q.block        <= block;
      result_q.position     <= record_q[32+16+:BLOCK_POS_W];
      result_q.p_i          <= record_q[P_I_LSB+:ACC_W];
      result_q.p_q          <= record_q[P_Q_LSB+:ACC_W];
      result_q.phase_lock   <= dp_results.phase_lock;
      result_q.code_lock    <= dp_results.code_lock;
      result_q.cn0_valid    <= dp_results.cn0_valid;
      result_q.cn0          <= dp_results.cn0;
      result_q.carr_freq    <= sent_q ? update_q.carr_freq : carr_freq_q;
    end
  end

  always_comb begin
    result       = result_q;
    result.valid = result_valid_q;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      record_valid_q <= 1'b0;
    end else if (execute && (uop.offer_dump || uop.disc)) begin
      record_valid_q <= host_loop_q;
    end else if (host_loop_record_ready) begin
      record_valid_q <= 1'b0;
    end
  end

  always_comb begin
    loop_host_record.valid  = record_valid_q;
    loop_host_record.ring   = RING_MEAS;
    loop_host_record.record = record_q;
  end

endmodule
