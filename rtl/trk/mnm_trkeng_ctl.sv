// =============================================================================
// mnm_trkeng_ctl.sv : engine sequencer, context fetch and write-back
// =============================================================================

module mnm_trkeng_ctl
  import mnm_pkg::*;
  import mnm_trk_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input  logic                              core_clk,
    input  logic                              core_rst_n,
    input  logic                              sched_ctl_start,
    input  block_t                            sched_ctl_block,
    input  logic            [   CHANNELS-1:0] sched_ctl_mask,
    input  latch_t                            tbase_trk_latch,
    input  logic                              sched_ctl_take,
    input  commit_kind_e                      sched_ctl_kind,
    input  channel_shadow_t                   sched_ctl_shadow,
    input  fetch_info_t                       sched_ctl_info,
    output logic                              ctl_arb_rd_req,
    output ctx_addr_t                         ctl_arb_rd_addr,
    input  logic                              arb_ctl_rd_grant,
    input  logic            [     WORD_W-1:0] arb_ctl_rd_data,
    output logic                              ctl_arb_wr_req,
    output ctx_addr_t                         ctl_arb_wr_addr,
    output logic            [     WORD_W-1:0] ctl_arb_wr_data,
    input  logic                              arb_ctl_wr_grant,
    output logic                              ctl_store_buffer,
    output logic            [BLOCK_POS_W-1:0] ctl_store_position,
    input  sample_t                           store_ctl_sample,
    output dp_ctrl_t                          ctl_dp_ctrl,
    input  dp_out_t                           dp_ctl_out,
    output codegen_ctrl_t                     trkeng_codegen_ctrl,
    input  codegen_out_t                      codegen_trkeng_out,
    output dump_t                             trk_loop_dump,
    output block_report_t                     trk_tbase_report,
    output logic                              trk_pwr_eng_busy,
    output logic                              ctl_prop_idle
);

  typedef logic signed [REPORT_WRAP_W-1:0] report_wrap_t;

  localparam ctx_word_t WORDS_DONE = ctx_word_t'(CTX_WORDS);
  localparam ctx_word_t LAST_WORD = ctx_word_t'(CTX_WORDS - 1);
  localparam logic [BLOCK_POS_W-1:0] PREFETCH_POSITION = BLOCK_POS_W'(16);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // Block
  block_t                                     block_q;
  logic                                       latch_hit_q;
  logic            [         BLOCK_POS_W-1:0] latch_position_q;
  logic            [            CHANNELS-1:0] remaining_q;
  channel_t                                   next_channel;

  // Fetch
  fetch_state_e                               fetch_state_q;
  jump_state_e                                jump_state_q;
  channel_t                                   fetch_channel_q;
  ctx_word_t                                  fetch_word_q;
  logic                                       return_q;
  ctx_word_t                                  return_word_q;
  logic                                       started_q;
  logic            [           CTX_WORDS-1:0] lock_q;
  logic            [               GEN_W-1:0] fetch_generation_q;
  logic                                       fetch_restart_q;
  ctx_words_t                                 ctx_q;
  ctx_words_t                                 full_words;
  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved context bits are carried but never read
  ctx_code_state_t                            ctx_code;
  ctx_dynamic_t                               ctx_dynamic;
  logic            [CTX_ACC_WORDS*WORD_W-1:0] ctx_acc_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  ctx_config_t                                ctx_config;
  acc_set_t                                   ctx_acc;
  logic                                       fetch_begin;
  logic                                       read_granted;
  logic                                       take_full;
  logic                                       take_rate;
  logic                                       fetch_complete;
  logic                                       jump_capture;

  // Issue and pipeline
  logic                                       start_q;
  logic                                       issuing_q;
  logic            [         BLOCK_POS_W-1:0] position_q;
  logic                                       issue_first;
  logic                                       issue_last;
  logic                                       s0_valid_q;
  logic                                       s0_first_q;
  logic                                       s0_last_q;
  logic            [         BLOCK_POS_W-1:0] s0_position_q;
  logic                                       s1_valid_q;
  logic                                       s1_first_q;
  logic                                       s1_last_q;
  logic            [         BLOCK_POS_W-1:0] s1_position_q;
  logic                                       s1_epoch_q;
  wrap_t                                      s1_wrap_q;

  // Slot
  channel_t                                   slot_channel_q;
  logic            [               GEN_W-1:0] slot_generation_q;
  ctx_config_t                                slot_config_q;
  logic                                       slot_restart_q;
  logic                                       slot_first_epoch_q;
  logic                                       slot_first_epoch;
  report_wrap_t                               wraps_q;
  report_wrap_t                               wraps_after_q;
  logic                                       epoch_q;
  logic                                       epoch_after_q;
  report_wrap_t                               wraps_next;
  report_wrap_t                               wraps_after_next;
  logic                                       epoch_next;
  logic                                       epoch_after_next;
  logic                                       after_latch;
  logic            [               NCO_W-1:0] latch_phase_q;
  logic            [               NCO_W-1:0] latch_freq_q;
  logic                                       dump_now;
  logic                                       dump_pending_q;
  logic                                       dump_pending_next;
  acc_set_t                                   dump_acc_q;
  logic            [         BLOCK_POS_W-1:0] dump_position_q;

  // Write-back
  ctx_words_t                                 writeback_q;
  channel_t                                   writeback_channel_q;
  ctx_word_t                                  writeback_word_q;
  logic                                       writeback_active_q;
  ctx_dynamic_t                               writeback_dynamic;

  // Outputs
  dump_t                                      dump_q;
  block_report_t                              report_q;

  // ---------------------------------------------------------------------------
  // Block start
  // ---------------------------------------------------------------------------
  always_comb begin
    next_channel = '0;
    for (int channel = CHANNELS - 1; channel >= 0; channel--) begin
      if (remaining_q[channel]) begin
        next_channel = channel_t'(channel);
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      block_q          <= '0;
      latch_hit_q      <= 1'b0;
      latch_position_q <= '0;
      remaining_q      <= '0;
    end else if (sched_ctl_start) begin
      block_q          <= sched_ctl_block;
      latch_hit_q      <= tbase_trk_latch.valid && tbase_trk_latch.block == sched_ctl_block;
      latch_position_q <= tbase_trk_latch.position;
      remaining_q      <= sched_ctl_mask;
    end else if (fetch_begin) begin
      remaining_q[next_channel] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Context fetch
  // ---------------------------------------------------------------------------
  assign ctx_code = ctx_code_state_t'(ctx_q[CTX_CODE_STATE]);
  assign ctx_config = ctx_config_t'(ctx_q[CTX_CONFIG]);
  assign ctx_dynamic = ctx_dynamic_t'(ctx_q[CTX_DYNAMIC]);
  assign ctx_acc_bits = ctx_q[CTX_ACC+:CTX_ACC_WORDS];
  assign ctx_acc = ctx_acc_bits[ACC_SET_W-1:0];

  // The next fetch waits for position 16 of the running channel, so each
  // engine fetches once per 64 cycles and the read budget holds at block start.
  assign fetch_begin = fetch_state_q == FETCH_IDLE && remaining_q != '0 &&
      (!issuing_q || position_q >= PREFETCH_POSITION);
  assign ctl_arb_rd_req = fetch_state_q == FETCH_READ && fetch_word_q != WORDS_DONE;
  assign ctl_arb_rd_addr = {fetch_word_q, fetch_channel_q};
  assign read_granted = ctl_arb_rd_req && arb_ctl_rd_grant;
  assign take_full = sched_ctl_take && sched_ctl_kind == COMMIT_FULL;
  assign take_rate = sched_ctl_take && sched_ctl_kind == COMMIT_RATE;
  assign jump_capture = jump_state_q == JUMP_WAIT && !codegen_trkeng_out.jump_busy;
  assign fetch_complete = fetch_state_q == FETCH_READ && fetch_word_q == WORDS_DONE &&
      !return_q && !started_q && jump_state_q == JUMP_IDLE;

  // A FULL commit sets every word, so the fetch stops after word 0 and the
  // Gold state comes from a jump to the programmed chip.
  always_comb begin
    ctx_code_state_t code_word;
    ctx_config_t     config_word;
    ctx_dynamic_t    dynamic_word;
    code_word                  = '0;
    code_word.chip             = sched_ctl_shadow.code_chip;
    config_word                = '0;
    config_word.sbas           = sched_ctl_shadow.sbas;
    config_word.host_loop      = sched_ctl_shadow.host_loop;
    config_word.reacq_enable   = sched_ctl_shadow.reacq_enable;
    config_word.very_early     = sched_ctl_shadow.very_early_offset;
    config_word.early          = sched_ctl_shadow.early_offset;
    config_word.g2_init        = sched_ctl_shadow.g2_init;
    dynamic_word               = '0;
    dynamic_word.first_epoch   = 1'b1;
    full_words                 = '0;
    full_words[CTX_CARR_PHASE] = sched_ctl_shadow.carr_phase;
    full_words[CTX_CARR_FREQ]  = sched_ctl_shadow.carr_freq;
    full_words[CTX_CODE_FRAC]  = sched_ctl_shadow.code_frac;
    full_words[CTX_CODE_RATE]  = sched_ctl_shadow.code_rate;
    full_words[CTX_CODE_STATE] = code_word;
    full_words[CTX_CONFIG]     = config_word;
    full_words[CTX_DYNAMIC]    = dynamic_word;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fetch_state_q      <= FETCH_IDLE;
      jump_state_q       <= JUMP_IDLE;
      fetch_channel_q    <= '0;
      fetch_word_q       <= '0;
      return_q           <= 1'b0;
      return_word_q      <= '0;
      started_q          <= 1'b0;
      lock_q             <= '0;
      fetch_generation_q <= '0;
      fetch_restart_q    <= 1'b0;
    end else begin
      return_q      <= read_granted;
      return_word_q <= fetch_word_q;
      started_q     <= read_granted && fetch_word_q == '0;

      case (fetch_state_q)
        FETCH_IDLE: begin
          if (fetch_begin) begin
            fetch_state_q   <= FETCH_READ;
            fetch_channel_q <= next_channel;
            fetch_word_q    <= '0;
            lock_q          <= '0;
            fetch_restart_q <= 1'b0;
          end
        end
        FETCH_READ: begin
          if (read_granted) begin
            fetch_word_q <= take_full ? WORDS_DONE : fetch_word_q + ctx_word_t'(1);
          end
          if (fetch_complete) begin
            fetch_state_q <= FETCH_READY;
          end
        end
        FETCH_READY: begin
          if (issue_first) begin
            fetch_state_q <= FETCH_LOADED;
          end
        end
        FETCH_LOADED: begin
          if (s1_valid_q && s1_first_q) begin
            fetch_state_q <= FETCH_IDLE;
          end
        end
        default: fetch_state_q <= FETCH_IDLE;
      endcase

      if (take_full) begin
        lock_q          <= '1;
        fetch_restart_q <= 1'b1;
      end
      if (take_rate) begin
        lock_q[CTX_CARR_FREQ] <= 1'b1;
        lock_q[CTX_CODE_RATE] <= 1'b1;
      end
      if (started_q) begin
        fetch_generation_q <= sched_ctl_info.generation;
        if (sched_ctl_info.update_hit) begin
          lock_q[CTX_CARR_FREQ] <= 1'b1;
          lock_q[CTX_CODE_RATE] <= 1'b1;
        end
      end

      case (jump_state_q)
        JUMP_IDLE:    if (take_full) jump_state_q <= JUMP_WAKE;
        JUMP_WAKE:    jump_state_q <= JUMP_REQUEST;
        JUMP_REQUEST: jump_state_q <= JUMP_WAIT;
        JUMP_WAIT:    if (jump_capture) jump_state_q <= JUMP_IDLE;
        default:      jump_state_q <= JUMP_IDLE;
      endcase
    end
  end

  // Commit first, then the loop update, then the jump result
  always_ff @(posedge core_clk) begin
    if (return_q && !lock_q[return_word_q]) begin
      ctx_q[return_word_q] <= arb_ctl_rd_data;
    end
    if (take_full) begin
      ctx_q <= full_words;
    end
    if (take_rate) begin
      ctx_q[CTX_CARR_FREQ] <= sched_ctl_shadow.carr_freq;
      ctx_q[CTX_CODE_RATE] <= sched_ctl_shadow.code_rate;
    end
    if (started_q && sched_ctl_info.update_hit) begin
      ctx_q[CTX_CARR_FREQ] <= sched_ctl_info.update_freq;
      ctx_q[CTX_CODE_RATE] <= sched_ctl_info.update_rate;
    end
    if (jump_capture) begin
      ctx_q[CTX_CODE_STATE][CHIP_W+:2*LFSR_W] <= {
        codegen_trkeng_out.jump_g2, codegen_trkeng_out.jump_g1
      };
      ctx_q[CTX_DYNAMIC][HISTORY_W-1:0] <= codegen_trkeng_out.jump_history;
    end
  end

  // ---------------------------------------------------------------------------
  // Sample issue
  // ---------------------------------------------------------------------------
  assign issue_first = issuing_q && position_q == '0;
  assign issue_last  = issuing_q && position_q == LAST_POSITION;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      start_q    <= 1'b0;
      issuing_q  <= 1'b0;
      position_q <= '0;
    end else begin
      start_q <= !issuing_q && !start_q && fetch_state_q == FETCH_READY;
      if (start_q) begin
        issuing_q  <= 1'b1;
        position_q <= '0;
      end else if (issue_last) begin
        issuing_q  <= fetch_state_q == FETCH_READY;
        position_q <= '0;
      end else if (issuing_q) begin
        position_q <= position_q + BLOCK_POS_W'(1);
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s0_valid_q    <= 1'b0;
      s0_first_q    <= 1'b0;
      s0_last_q     <= 1'b0;
      s0_position_q <= '0;
      s1_valid_q    <= 1'b0;
      s1_first_q    <= 1'b0;
      s1_last_q     <= 1'b0;
      s1_position_q <= '0;
      s1_epoch_q    <= 1'b0;
      s1_wrap_q     <= '0;
    end else begin
      s0_valid_q    <= issuing_q;
      s0_first_q    <= issue_first;
      s0_last_q     <= issue_last;
      s0_position_q <= position_q;
      s1_valid_q    <= s0_valid_q;
      s1_first_q    <= s0_first_q;
      s1_last_q     <= s0_last_q;
      s1_position_q <= s0_position_q;
      s1_epoch_q    <= s0_valid_q && codegen_trkeng_out.epoch;
      s1_wrap_q     <= s0_valid_q ? dp_ctl_out.wrap : wrap_t'(0);
    end
  end

  assign ctl_store_buffer   = block_q[0];
  assign ctl_store_position = position_q;

  // ---------------------------------------------------------------------------
  // Engine controls
  // ---------------------------------------------------------------------------
  always_comb begin
    trkeng_codegen_ctrl = '0;
    trkeng_codegen_ctrl.step = issuing_q && !issue_first;
    trkeng_codegen_ctrl.load = issue_first;
    trkeng_codegen_ctrl.load_chip = ctx_code.chip;
    trkeng_codegen_ctrl.load_frac = ctx_q[CTX_CODE_FRAC];
    trkeng_codegen_ctrl.load_rate = ctx_q[CTX_CODE_RATE];
    trkeng_codegen_ctrl.load_g1 = ctx_code.g1;
    trkeng_codegen_ctrl.load_g2 = ctx_code.g2;
    trkeng_codegen_ctrl.load_history = ctx_dynamic.history;
    trkeng_codegen_ctrl.load_epoch = ctx_dynamic.epoch;
    trkeng_codegen_ctrl.load_early = ctx_config.early;
    trkeng_codegen_ctrl.load_very_early = ctx_config.very_early;
    trkeng_codegen_ctrl.latch = s0_valid_q && latch_hit_q && s0_position_q == latch_position_q;
    trkeng_codegen_ctrl.jump_start = jump_state_q == JUMP_REQUEST;
    trkeng_codegen_ctrl.jump_chip = ctx_code.chip;
    trkeng_codegen_ctrl.jump_g2_init = ctx_config.g2_init;
  end

  always_comb begin
    ctl_dp_ctrl.issue_valid  = issuing_q;
    ctl_dp_ctrl.issue_first  = issue_first;
    ctl_dp_ctrl.issue_sample = store_ctl_sample;
    ctl_dp_ctrl.load_phase   = ctx_q[CTX_CARR_PHASE];
    ctl_dp_ctrl.load_freq    = ctx_q[CTX_CARR_FREQ];
    ctl_dp_ctrl.load_wrap    = ctx_dynamic.wrap;
    ctl_dp_ctrl.s0_valid     = s0_valid_q;
    ctl_dp_ctrl.s0_replica   = codegen_trkeng_out.replica;
    ctl_dp_ctrl.s1_valid     = s1_valid_q;
    ctl_dp_ctrl.s1_first     = s1_first_q;
    ctl_dp_ctrl.s1_epoch     = s1_epoch_q;
    ctl_dp_ctrl.load_acc     = ctx_acc;
  end

  // The gated clock follows busy one cycle late, so busy leads every cycle in
  // which an engine register must take a new value. Busy stays high for the
  // whole jump wait, capture cycle included, so that it never depends on the
  // jump busy input.
  assign trk_pwr_eng_busy = start_q || issuing_q || s0_valid_q || jump_state_q != JUMP_IDLE;

  // No channel left in the block and the last write-back finished
  assign ctl_prop_idle = remaining_q == '0 && fetch_state_q == FETCH_IDLE &&
      jump_state_q == JUMP_IDLE && !start_q && !issuing_q && !s0_valid_q && !s1_valid_q &&
      !writeback_active_q && !dump_q.valid && !report_q.valid;

  // ---------------------------------------------------------------------------
  // Slot results
  // ---------------------------------------------------------------------------
  assign slot_first_epoch = s1_first_q ? ctx_dynamic.first_epoch : slot_first_epoch_q;
  assign dump_now = s1_valid_q && s1_epoch_q && !slot_first_epoch;
  assign dump_pending_next = (dump_pending_q && !s1_first_q) || dump_now;
  assign after_latch = latch_hit_q && s1_position_q > latch_position_q;
  assign wraps_next = (s1_first_q ? report_wrap_t'(0) : wraps_q) + report_wrap_t'(s1_wrap_q);
  assign wraps_after_next = (s1_first_q ? report_wrap_t'(0) : wraps_after_q) +
      (after_latch ? report_wrap_t'(s1_wrap_q) : report_wrap_t'(0));
  assign epoch_next = (epoch_q && !s1_first_q) || s1_epoch_q;
  assign epoch_after_next = (epoch_after_q && !s1_first_q) || (s1_epoch_q && after_latch);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      slot_channel_q     <= '0;
      slot_generation_q  <= '0;
      slot_config_q      <= '0;
      slot_restart_q     <= 1'b0;
      slot_first_epoch_q <= 1'b0;
      wraps_q            <= '0;
      wraps_after_q      <= '0;
      epoch_q            <= 1'b0;
      epoch_after_q      <= 1'b0;
      dump_pending_q     <= 1'b0;
    end else if (s1_valid_q) begin
      if (s1_first_q) begin
        slot_channel_q    <= fetch_channel_q;
        slot_generation_q <= fetch_generation_q;
        slot_config_q     <= ctx_config;
        slot_restart_q    <= fetch_restart_q;
      end
      slot_first_epoch_q <= slot_first_epoch && !s1_epoch_q;
      wraps_q            <= wraps_next;
      wraps_after_q      <= wraps_after_next;
      epoch_q            <= epoch_next;
      epoch_after_q      <= epoch_after_next;
      dump_pending_q     <= dump_pending_next;
    end
  end

  always_ff @(posedge core_clk) begin
    if (dump_now) begin
      dump_acc_q      <= dp_ctl_out.acc_base;
      dump_position_q <= s1_position_q;
    end
    if (s0_valid_q && latch_hit_q && s0_position_q == latch_position_q) begin
      latch_phase_q <= dp_ctl_out.phase;
      latch_freq_q  <= dp_ctl_out.freq;
    end
  end

  // ---------------------------------------------------------------------------
  // Dump and block report
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      dump_q   <= '0;
      report_q <= '0;
    end else begin
      dump_q.valid   <= s1_valid_q && s1_last_q && dump_pending_next;
      report_q.valid <= s1_valid_q && s1_last_q;
      if (s1_valid_q && s1_last_q) begin
        dump_q.channel      <= slot_channel_q;
        dump_q.generation   <= slot_generation_q;
        dump_q.block        <= block_q;
        dump_q.host_loop    <= slot_config_q.host_loop;
        dump_q.sbas         <= slot_config_q.sbas;
        dump_q.reacq_enable <= slot_config_q.reacq_enable;
        dump_q.carr_freq    <= writeback_q[CTX_CARR_FREQ];
        dump_q.code_rate    <= writeback_q[CTX_CODE_RATE];
        if (dump_now) begin
          dump_q.position <= s1_position_q;
          {dump_q.vl_q, dump_q.vl_i, dump_q.ve_q, dump_q.ve_i, dump_q.l_q, dump_q.l_i,
           dump_q.e_q, dump_q.e_i, dump_q.p_q, dump_q.p_i} <= dp_ctl_out.acc_base;
        end else begin
          dump_q.position <= dump_position_q;
          {dump_q.vl_q, dump_q.vl_i, dump_q.ve_q, dump_q.ve_i, dump_q.l_q, dump_q.l_i,
           dump_q.e_q, dump_q.e_i, dump_q.p_q, dump_q.p_i} <= dump_acc_q;
        end

        report_q.channel          <= slot_channel_q;
        report_q.block            <= block_q;
        report_q.restart          <= slot_restart_q;
        report_q.wraps            <= wraps_next;
        report_q.epoch            <= epoch_next;
        report_q.latch            <= latch_hit_q;
        report_q.wraps_after      <= wraps_after_next;
        report_q.epoch_after      <= epoch_after_next;
        report_q.latch_carr_phase <= latch_hit_q ? latch_phase_q : '0;
        report_q.latch_chip       <= latch_hit_q ? codegen_trkeng_out.latch_chip : '0;
        report_q.latch_code_frac  <= latch_hit_q ? codegen_trkeng_out.latch_frac : '0;
        report_q.latch_carr_freq  <= latch_hit_q ? latch_freq_q : '0;
        report_q.generation       <= slot_generation_q;
      end
    end
  end

  assign trk_loop_dump    = dump_q;
  assign trk_tbase_report = report_q;

  // ---------------------------------------------------------------------------
  // Write-back
  // ---------------------------------------------------------------------------
  // The NCO words are taken as the last sample leaves S0, the accumulators
  // one cycle later as it leaves S1.
  always_comb begin
    writeback_dynamic         = '0;
    writeback_dynamic.history = codegen_trkeng_out.next_history;
    writeback_dynamic.epoch   = codegen_trkeng_out.next_epoch;
    writeback_dynamic.wrap    = dp_ctl_out.next_wrap;
  end

  always_ff @(posedge core_clk) begin
    if (s0_valid_q && s0_last_q) begin
      writeback_q[CTX_CARR_PHASE] <= dp_ctl_out.next_phase;
      writeback_q[CTX_CARR_FREQ] <= dp_ctl_out.freq;
      writeback_q[CTX_CODE_FRAC] <= codegen_trkeng_out.next_frac;
      writeback_q[CTX_CODE_RATE] <= codegen_trkeng_out.rate;
      writeback_q[CTX_CODE_STATE] <= {
        2'b00, codegen_trkeng_out.next_g2, codegen_trkeng_out.next_g1, codegen_trkeng_out.next_chip
      };
      writeback_q[CTX_CONFIG] <= slot_config_q;
      writeback_q[CTX_DYNAMIC] <= writeback_dynamic;
    end
    if (s1_valid_q && s1_last_q) begin
      writeback_q[CTX_ACC+:CTX_ACC_WORDS] <= (CTX_ACC_WORDS * WORD_W)'(dp_ctl_out.acc_next);
      writeback_q[CTX_DYNAMIC][CTX_FIRST_EPOCH_BIT] <= slot_first_epoch && !s1_epoch_q;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      writeback_active_q  <= 1'b0;
      writeback_word_q    <= '0;
      writeback_channel_q <= '0;
    end else if (s1_valid_q && s1_last_q) begin
      writeback_active_q  <= 1'b1;
      writeback_word_q    <= '0;
      writeback_channel_q <= slot_channel_q;
    end else if (writeback_active_q && arb_ctl_wr_grant) begin
      writeback_word_q <= writeback_word_q + ctx_word_t'(1);
      if (writeback_word_q == LAST_WORD) begin
        writeback_active_q <= 1'b0;
      end
    end
  end

  assign ctl_arb_wr_req  = writeback_active_q;
  assign ctl_arb_wr_addr = {writeback_word_q, writeback_channel_q};
  assign ctl_arb_wr_data = writeback_q[writeback_word_q];

endmodule
