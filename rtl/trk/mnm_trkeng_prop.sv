// =============================================================================
// mnm_trkeng_prop.sv : engine stop, propagation and resume across sleep
// =============================================================================

module mnm_trkeng_prop
  import mnm_pkg::*;
  import mnm_trk_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input  logic                                    core_clk,
    input  logic                                    core_rst_n,
    input  sleep_trk_ctrl_t                         pwr_trk_sleep,
    output sleep_trk_status_t                       trk_pwr_sleep,
    input  block_t                                  sched_prop_block,
    input  logic              [       CHANNELS-1:0] sched_prop_enabled,
    input  fetch_info_t                             sched_prop_info,
    output logic                                    prop_sched_skip,
    output logic                                    prop_sched_lookup,
    output channel_t                                prop_sched_channel,
    output logic              [UPDATE_TARGET_W-1:0] prop_sched_stop_block,
    input  logic                                    sched_prop_boundary,
    input  logic              [    NUM_ENGINES-1:0] ctl_prop_idle,
    output logic                                    prop_arb_rd_req,
    output ctx_addr_t                               prop_arb_rd_addr,
    input  logic                                    arb_prop_rd_grant,
    input  logic              [         WORD_W-1:0] arb_prop_rd_data,
    output logic                                    prop_arb_wr_req,
    output ctx_addr_t                               prop_arb_wr_addr,
    output logic              [         WORD_W-1:0] prop_arb_wr_data,
    input  logic                                    arb_prop_wr_grant,
    output prop_req_t                               trk_loop_prop,
    input  prop_rsp_t                               loop_trk_prop,
    output prop_report_t                            trk_tbase_prop
);

  localparam int unsigned READ_INDEX_W = 3;
  localparam ctx_word_t READS_DONE = ctx_word_t'(CTX_DYNAMIC + 1);
  localparam ctx_word_t LAST_WORD = ctx_word_t'(CTX_WORDS - 1);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // Stop and resume
  sleep_state_e                       sleep_q;
  block_t                             stop_block_q;
  block_t                             resume_block_q;
  logic                               hold_low_q;
  logic                               held_q;
  logic                               done_q;
  block_t                             resume_distance;
  logic                               resume_reached;
  logic                               restop;
  logic                               run_allowed;
  logic                               start_accept;

  // Channel sequence
  prop_state_e                        state_q;
  logic            [    CHANNELS-1:0] remaining_q;
  channel_t                           next_channel;
  channel_t                           channel_q;
  ctx_word_t                          read_word_q;
  logic                               return_q;
  logic            [READ_INDEX_W-1:0] return_word_q;
  logic                               info_wait_q;
  logic                               merge_hit_q;
  logic            [       NCO_W-1:0] merge_freq_q;
  logic            [       NCO_W-1:0] merge_rate_q;
  logic            [       GEN_W-1:0] generation_q;
  logic            [      WORD_W-1:0] ctx_q           [CTX_DYNAMIC+1];
  ctx_word_t                          write_word_q;
  logic                               jump_start;
  logic                               jump_busy;
  lfsr_t                              jump_g1;
  lfsr_t                              jump_g2;
  logic            [   HISTORY_W-1:0] jump_history;
  lfsr_t                              new_g1_q;
  lfsr_t                              new_g2_q;
  logic            [   HISTORY_W-1:0] new_history_q;
  logic            [       NCO_W-1:0] new_phase_q;
  logic            [      CHIP_W-1:0] new_chip_q;
  logic            [       NCO_W-1:0] new_frac_q;
  logic            [       NCO_W-1:0] new_freq_q;
  logic            [       NCO_W-1:0] new_rate_q;
  logic                               last_write;

  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved context bits are carried but never read
  ctx_code_state_t                    ctx_code;
  ctx_dynamic_t                       ctx_dynamic;
  ctx_config_t                        ctx_config;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [       NCO_W-1:0] carr_freq;
  logic            [       NCO_W-1:0] code_rate;
  ctx_dynamic_t                       new_dynamic;

  // Outputs
  prop_req_t                          request_q;
  prop_report_t                       report_q;

  // The channel and step count of the answer are read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               unused_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_fields = ^{loop_trk_prop.channel, loop_trk_prop.chip_steps};

  // ---------------------------------------------------------------------------
  // Stop and resume
  // ---------------------------------------------------------------------------
  // A hold that rises again after done, before block R is reached, stops
  // the engines at R itself, because the contexts already describe sample
  // 64R. The low-seen flag keeps the hold of the ending sleep from counting.
  assign resume_distance = sched_prop_block - resume_block_q;
  assign resume_reached = !resume_distance[BLOCK_W-1];
  assign restop = sleep_q == SLEEP_RESUME && hold_low_q && pwr_trk_sleep.hold;
  assign start_accept = sleep_q == SLEEP_STOPPED && held_q && pwr_trk_sleep.start;

  always_comb begin
    case (sleep_q)
      SLEEP_RUN:    run_allowed = !pwr_trk_sleep.hold;
      SLEEP_RESUME: run_allowed = resume_reached && !restop;
      default:      run_allowed = 1'b0;
    endcase
  end

  assign prop_sched_skip = !run_allowed;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sleep_q        <= SLEEP_RUN;
      stop_block_q   <= '0;
      resume_block_q <= '0;
      hold_low_q     <= 1'b0;
      held_q         <= 1'b0;
    end else begin
      held_q <= pwr_trk_sleep.hold && sleep_q != SLEEP_RUN && (held_q || &ctl_prop_idle);

      case (sleep_q)
        SLEEP_RUN: begin
          if (sched_prop_boundary && pwr_trk_sleep.hold) begin
            sleep_q      <= SLEEP_STOPPED;
            stop_block_q <= sched_prop_block;
          end
        end
        SLEEP_STOPPED: begin
          if (start_accept) begin
            sleep_q        <= SLEEP_PROPAGATE;
            resume_block_q <= pwr_trk_sleep.resume_block;
          end
        end
        SLEEP_PROPAGATE: begin
          if (state_q == PROP_SELECT && remaining_q == '0) begin
            sleep_q    <= SLEEP_RESUME;
            hold_low_q <= 1'b0;
          end
        end
        SLEEP_RESUME: begin
          if (!pwr_trk_sleep.hold) begin
            hold_low_q <= 1'b1;
          end
          if (restop) begin
            sleep_q      <= SLEEP_STOPPED;
            stop_block_q <= resume_block_q;
          end else if (sched_prop_boundary && resume_reached) begin
            sleep_q <= SLEEP_RUN;
          end
        end
        default: sleep_q <= SLEEP_RUN;
      endcase
    end
  end

  assign trk_pwr_sleep.held       = held_q;
  assign trk_pwr_sleep.stop_block = stop_block_q;
  assign trk_pwr_sleep.done       = done_q;
  assign prop_sched_stop_block    = stop_block_q[UPDATE_TARGET_W-1:0];

  // ---------------------------------------------------------------------------
  // Channel selection
  // ---------------------------------------------------------------------------
  always_comb begin
    next_channel = '0;
    for (int channel = CHANNELS - 1; channel >= 0; channel--) begin
      if (remaining_q[channel]) begin
        next_channel = channel_t'(channel);
      end
    end
  end

  assign prop_sched_lookup  = sleep_q == SLEEP_PROPAGATE && state_q == PROP_SELECT &&
      remaining_q != '0;
  assign prop_sched_channel = next_channel;

  // ---------------------------------------------------------------------------
  // Context read and update merge
  // ---------------------------------------------------------------------------
  assign ctx_code = ctx_code_state_t'(ctx_q[CTX_CODE_STATE]);
  assign ctx_config = ctx_config_t'(ctx_q[CTX_CONFIG]);
  assign ctx_dynamic = ctx_dynamic_t'(ctx_q[CTX_DYNAMIC]);
  assign carr_freq = merge_hit_q ? merge_freq_q : ctx_q[CTX_CARR_FREQ];
  assign code_rate = merge_hit_q ? merge_rate_q : ctx_q[CTX_CODE_RATE];

  assign prop_arb_rd_req = state_q == PROP_READ && read_word_q != READS_DONE;
  assign prop_arb_rd_addr = {read_word_q, channel_q};

  always_ff @(posedge core_clk) begin
    if (return_q) begin
      ctx_q[return_word_q] <= arb_prop_rd_data;
    end
    if (info_wait_q) begin
      merge_freq_q <= sched_prop_info.update_freq;
      merge_rate_q <= sched_prop_info.update_rate;
      generation_q <= sched_prop_info.generation;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  assign last_write = state_q == PROP_WRITE && arb_prop_wr_grant && write_word_q == LAST_WORD;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state_q       <= PROP_SELECT;
      remaining_q   <= '0;
      channel_q     <= '0;
      read_word_q   <= '0;
      return_q      <= 1'b0;
      return_word_q <= '0;
      info_wait_q   <= 1'b0;
      merge_hit_q   <= 1'b0;
      write_word_q  <= '0;
      done_q        <= 1'b0;
    end else begin
      return_q      <= prop_arb_rd_req && arb_prop_rd_grant;
      return_word_q <= read_word_q[READ_INDEX_W-1:0];
      info_wait_q   <= prop_sched_lookup;
      done_q        <= sleep_q == SLEEP_PROPAGATE && state_q == PROP_SELECT && remaining_q == '0;

      if (info_wait_q) begin
        merge_hit_q <= sched_prop_info.update_hit;
      end

      if (start_accept) begin
        remaining_q <= sched_prop_enabled;
        state_q     <= PROP_SELECT;
      end else begin
        case (state_q)
          PROP_SELECT: begin
            if (prop_sched_lookup) begin
              remaining_q[next_channel] <= 1'b0;
              channel_q                 <= next_channel;
              read_word_q               <= '0;
              state_q                   <= PROP_READ;
            end
          end
          PROP_READ: begin
            if (prop_arb_rd_req && arb_prop_rd_grant) begin
              read_word_q <= read_word_q + ctx_word_t'(1);
            end
            if (read_word_q == READS_DONE && !return_q) begin
              state_q <= PROP_REQUEST;
            end
          end
          PROP_REQUEST: state_q <= PROP_WAIT;
          PROP_WAIT: begin
            if (loop_trk_prop.valid) begin
              state_q <= PROP_JUMP;
            end
          end
          PROP_JUMP:    state_q <= PROP_JUMP_WAIT;
          PROP_JUMP_WAIT: begin
            if (!jump_busy) begin
              write_word_q <= '0;
              state_q      <= PROP_WRITE;
            end
          end
          PROP_WRITE: begin
            if (arb_prop_wr_grant) begin
              write_word_q <= write_word_q + ctx_word_t'(1);
            end
            if (last_write) begin
              state_q <= PROP_SELECT;
            end
          end
          default:      state_q <= PROP_SELECT;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Loop request and answer
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      request_q <= '0;
    end else begin
      request_q.valid <= state_q == PROP_REQUEST;
      if (state_q == PROP_REQUEST) begin
        request_q.channel     <= channel_q;
        request_q.samples     <= PROP_SAMPLES_W'((resume_block_q - stop_block_q) << BLOCK_POS_W);
        request_q.carr_phase  <= ctx_q[CTX_CARR_PHASE];
        request_q.carr_freq   <= carr_freq;
        request_q.code_chip   <= ctx_code.chip;
        request_q.code_frac   <= ctx_q[CTX_CODE_FRAC];
        request_q.code_rate   <= code_rate;
        request_q.start_epoch <= ctx_dynamic.epoch;
        request_q.host_loop   <= ctx_config.host_loop;
        request_q.generation  <= generation_q;
      end
    end
  end

  assign trk_loop_prop = request_q;

  // The wrap and epoch of sample 64S are held in the context and not yet
  // reported, so they join the counts of the answer.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      report_q <= '0;
    end else begin
      report_q.valid <= last_write;
      if (state_q == PROP_WAIT && loop_trk_prop.valid) begin
        report_q.channel <= channel_q;
        report_q.carr_cycles <= loop_trk_prop.carr_cycles + PROP_COUNT_W'(signed'(ctx_dynamic.wrap));
        report_q.code_epochs <= loop_trk_prop.code_epochs + PROP_COUNT_W'(ctx_dynamic.epoch);
      end
    end
  end

  assign trk_tbase_prop = report_q;

  always_ff @(posedge core_clk) begin
    if (state_q == PROP_WAIT && loop_trk_prop.valid) begin
      new_phase_q <= loop_trk_prop.carr_phase;
      new_chip_q  <= loop_trk_prop.code_chip;
      new_frac_q  <= loop_trk_prop.code_frac;
      new_freq_q  <= loop_trk_prop.carr_freq;
      new_rate_q  <= loop_trk_prop.code_rate;
    end
    if (state_q == PROP_JUMP_WAIT && !jump_busy) begin
      new_g1_q      <= jump_g1;
      new_g2_q      <= jump_g2;
      new_history_q <= jump_history;
    end
  end

  // ---------------------------------------------------------------------------
  // Gold state at the new chip index
  // ---------------------------------------------------------------------------
  assign jump_start = state_q == PROP_JUMP;

  mnm_codegen_jump u_jump (
      .eng_clk     (core_clk),
      .rst_n       (core_rst_n),
      .jump_start  (jump_start),
      .jump_chip   (new_chip_q),
      .jump_g2_init(ctx_config.g2_init),
      .jump_busy   (jump_busy),
      .jump_g1     (jump_g1),
      .jump_g2     (jump_g2),
      .jump_history(jump_history)
  );

  // ---------------------------------------------------------------------------
  // Write-back
  // ---------------------------------------------------------------------------
  always_comb begin
    new_dynamic             = '0;
    new_dynamic.first_epoch = 1'b1;
    new_dynamic.history     = new_history_q;
  end

  always_comb begin
    case (write_word_q)
      ctx_word_t'(CTX_CARR_PHASE): prop_arb_wr_data = new_phase_q;
      ctx_word_t'(CTX_CARR_FREQ):  prop_arb_wr_data = new_freq_q;
      ctx_word_t'(CTX_CODE_FRAC):  prop_arb_wr_data = new_frac_q;
      ctx_word_t'(CTX_CODE_RATE):  prop_arb_wr_data = new_rate_q;
      ctx_word_t'(CTX_CODE_STATE): prop_arb_wr_data = {2'b00, new_g2_q, new_g1_q, new_chip_q};
      ctx_word_t'(CTX_CONFIG):     prop_arb_wr_data = ctx_q[CTX_CONFIG];
      ctx_word_t'(CTX_DYNAMIC):    prop_arb_wr_data = new_dynamic;
      default:                     prop_arb_wr_data = '0;
    endcase
  end

  assign prop_arb_wr_req  = state_q == PROP_WRITE;
  assign prop_arb_wr_addr = {write_word_q, channel_q};

endmodule
