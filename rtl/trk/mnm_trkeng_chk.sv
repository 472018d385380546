// =============================================================================
// mnm_trkeng_chk.sv : tracking engine schedule and context checks
// =============================================================================

`ifndef SYNTHESIS

module mnm_trkeng_chk
  import mnm_pkg::*;
  import mnm_trk_pkg::*;
(
    input logic                           core_clk,
    input logic                           core_rst_n,
    input channel_t                       commit_channel,
    input logic                           commit_pending,
    input logic                           commit_done,
    input dump_t                          trk_loop_dump         [NUM_ENGINES],
    input block_report_t                  trk_tbase_report      [NUM_ENGINES],
    input logic                           mask_valid,
    input channel_mask_t                  mask_channels,
    input logic                           sched_ctl_start,
    input channel_mask_t                  sched_ctl_mask        [NUM_ENGINES],
    input logic                           sched_update_late,
    input logic                           sched_update_overwrite,
    input logic                           sched_commit_dropped,
    input logic                           ctl_arb_rd_req        [NUM_ENGINES],
    input ctx_addr_t                      ctl_arb_rd_addr       [NUM_ENGINES],
    input logic                           arb_ctl_rd_grant      [NUM_ENGINES],
    input logic                           ctl_arb_wr_req        [NUM_ENGINES],
    input ctx_addr_t                      ctl_arb_wr_addr       [NUM_ENGINES],
    input logic                           arb_ctl_wr_grant      [NUM_ENGINES],
    input block_t                         sched_ctl_block,
    input channel_mask_t                  trk_host_enabled,
    // The checks read only some fields of the sleep structures and words
    /* verilator lint_off UNUSEDSIGNAL */
    input sleep_trk_ctrl_t                pwr_trk_sleep,
    input sleep_trk_status_t              trk_pwr_sleep,
    input prop_req_t                      trk_loop_prop,
    input prop_rsp_t                      loop_trk_prop,
    input prop_report_t                   trk_tbase_prop,
    input logic                           sched_prop_boundary,
    input block_t                         sched_prop_block,
    input logic                           prop_sched_skip,
    input logic                           prop_sched_lookup,
    input logic                           arb_sched_fetch_start,
    input logic                           prop_ctx_write,
    input ctx_addr_t                      prop_ctx_addr,
    input logic              [WORD_W-1:0] prop_ctx_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Cover points
    input logic commit_full_disabled,
    input logic commit_immediate,
    input logic update_valid,
    input logic update_write,
    input logic update_cleared,
    input logic update_stale
);

  localparam int unsigned WINDOW = 64;
  localparam int unsigned ACCESS_LIMIT = 48;
  localparam int unsigned DUMP_SPACING = 63;
  localparam int unsigned PENDING_LIMIT = 2560;
  localparam int unsigned ANSWER_LIMIT = 256;
  localparam int unsigned REPORT_SLACK = 96;

  logic                             rd_en;
  logic                             wr_en;
  ctx_addr_t                        rd_addr;
  ctx_addr_t                        wr_addr;
  logic          [      WINDOW-1:0] rd_history_q;
  logic          [      WINDOW-1:0] wr_history_q;
  int unsigned                      pending_q;
  channel_mask_t                    outstanding_q;
  channel_mask_t                    outstanding;
  logic          [NUM_CHANNELS-1:0] dumped_q;
  block_t                           last_dump_q     [NUM_CHANNELS];
  int unsigned                      since_dump_q    [ NUM_ENGINES];
  int unsigned                      since_report_q  [ NUM_ENGINES];
  int unsigned                      since_start_q;
  int unsigned                      place_q         [ NUM_ENGINES];

  // Sleep
  logic                             stopped_q;
  logic                             started_q;
  logic                             prop_done_q;
  block_t                           stop_q;
  block_t                           resume_q;
  channel_mask_t                    prop_left_q;
  channel_mask_t                    fresh_q;
  channel_mask_t                    fresh;
  logic                             asked_q;
  logic                             asked_any_q;
  channel_t                         asked_channel_q;
  int unsigned                      answer_age_q;
  logic                             stop_now;
  block_t                           span;

  // ---------------------------------------------------------------------------
  // Context RAM
  // ---------------------------------------------------------------------------
  assign rd_en   = arb_ctl_rd_grant[0] || arb_ctl_rd_grant[1];
  assign wr_en   = arb_ctl_wr_grant[0] || arb_ctl_wr_grant[1];
  assign rd_addr = arb_ctl_rd_grant[1] ? ctl_arb_rd_addr[1] : ctl_arb_rd_addr[0];
  assign wr_addr = arb_ctl_wr_grant[1] ? ctl_arb_wr_addr[1] : ctl_arb_wr_addr[0];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rd_history_q <= '0;
      wr_history_q <= '0;
    end else begin
      rd_history_q <= {rd_history_q[WINDOW-2:0], rd_en};
      wr_history_q <= {wr_history_q[WINDOW-2:0], wr_en};
    end
  end

  a_ctx_no_collision :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      rd_en && wr_en |-> rd_addr != wr_addr)
  else $error("%m: context read and write of address 0x%0h in one cycle", rd_addr);

  a_ctx_read_budget :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) $countones(
      rd_history_q
  ) <= ACCESS_LIMIT)
  else $error("%m: more than %0d context reads in %0d cycles", ACCESS_LIMIT, WINDOW);

  a_ctx_write_budget :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) $countones(
      wr_history_q
  ) <= ACCESS_LIMIT)
  else $error("%m: more than %0d context writes in %0d cycles", ACCESS_LIMIT, WINDOW);

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_grant
    a_rd_grant_requested :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        arb_ctl_rd_grant[engine] |-> ctl_arb_rd_req[engine]);

    a_wr_grant_requested :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        arb_ctl_wr_grant[engine] |-> ctl_arb_wr_req[engine]);
  end

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  a_engine_balance :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) sched_ctl_start |-> $countones(
      sched_ctl_mask[0]
  ) - $countones(
      sched_ctl_mask[1]
  ) inside {0, 1})
  else
    $error(
        "%m: engine loads %0d and %0d", $countones(sched_ctl_mask[0]), $countones(sched_ctl_mask[1])
    );

  a_engine_partition :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      sched_ctl_start |-> (sched_ctl_mask[0] & sched_ctl_mask[1]) == '0 &&
      (sched_ctl_mask[0] | sched_ctl_mask[1]) == mask_channels);

  a_mask_with_start :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) mask_valid == sched_ctl_start);

  // Every scheduled channel reports its block exactly once before the next
  always_comb begin
    outstanding = outstanding_q;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (trk_tbase_report[engine].valid) begin
        outstanding[trk_tbase_report[engine].channel] = 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= sched_ctl_start ? mask_channels : outstanding;
    end
  end

  a_reports_complete :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      sched_ctl_start |-> outstanding_q == '0)
  else $error("%m: channels %h did not report their block", outstanding_q);

  // Report time within the block
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      since_start_q <= 0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        place_q[engine] <= 0;
      end
    end else begin
      since_start_q <= sched_ctl_start ? 1 : since_start_q + 1;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (sched_ctl_start) begin
          place_q[engine] <= 0;
        end else if (trk_tbase_report[engine].valid) begin
          place_q[engine] <= place_q[engine] + 1;
        end
      end
    end
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_report
    a_report_time :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        trk_tbase_report[engine].valid |->
        since_start_q >= BLOCK_SAMPLES * (place_q[engine] + 1) &&
        since_start_q <= BLOCK_SAMPLES * (place_q[engine] + 1) + REPORT_SLACK)
    else
      $error(
          "%m: engine %0d place %0d reported %0d cycles after the mask strobe",
          engine,
          place_q[engine],
          since_start_q
      );

    a_report_scheduled :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        trk_tbase_report[engine].valid |-> outstanding_q[trk_tbase_report[engine].channel])
    else
      $error(
          "%m: unscheduled or repeated report for channel %0d", trk_tbase_report[engine].channel
      );

    a_report_spacing :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        trk_tbase_report[engine].valid |-> since_report_q[engine] >= BLOCK_SAMPLES);

    a_dump_spacing :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        trk_loop_dump[engine].valid |-> since_dump_q[engine] >= BLOCK_SAMPLES);

    a_dump_channel_spacing :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        trk_loop_dump[engine].valid && dumped_q[trk_loop_dump[engine].channel] |->
        trk_loop_dump[engine].block - last_dump_q[trk_loop_dump[engine].channel] >=
        block_t'(DUMP_SPACING))
    else
      $error(
          "%m: channel %0d dumps at blocks %0d and %0d",
          trk_loop_dump[engine].channel,
          last_dump_q[trk_loop_dump[engine].channel],
          trk_loop_dump[engine].block
      );

    a_dump_reported :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        trk_loop_dump[engine].valid |-> trk_tbase_report[engine].valid &&
        trk_tbase_report[engine].epoch &&
        trk_tbase_report[engine].channel == trk_loop_dump[engine].channel);
  end

  a_two_reports_differ :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      trk_tbase_report[0].valid && trk_tbase_report[1].valid |->
      trk_tbase_report[0].channel != trk_tbase_report[1].channel);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      dumped_q <= '0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        since_dump_q[engine]   <= BLOCK_SAMPLES;
        since_report_q[engine] <= BLOCK_SAMPLES;
      end
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (trk_loop_dump[engine].valid) begin
          dumped_q[trk_loop_dump[engine].channel]    <= 1'b1;
          last_dump_q[trk_loop_dump[engine].channel] <= trk_loop_dump[engine].block;
          since_dump_q[engine]                       <= 1;
        end else if (since_dump_q[engine] < BLOCK_SAMPLES) begin
          since_dump_q[engine] <= since_dump_q[engine] + 1;
        end
        if (trk_tbase_report[engine].valid) begin
          since_report_q[engine] <= 1;
        end else if (since_report_q[engine] < BLOCK_SAMPLES) begin
          since_report_q[engine] <= since_report_q[engine] + 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commits and loop updates
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pending_q <= 0;
    end else begin
      pending_q <= commit_pending && !stopped_q ? pending_q + 1 : 0;
    end
  end

  a_commit_bounded :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) pending_q <= PENDING_LIMIT)
  else $error("%m: commit pending for more than %0d cycles", PENDING_LIMIT);

  a_commit_accepted :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !sched_commit_dropped)
  else
    $error(
        "%m: commit to channel %0d refused (pending or RATE to a disabled channel)", commit_channel
    );

  a_done_pulse :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      commit_done |-> !commit_pending && !$past(
      commit_done
  ));

  a_update_in_time :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !sched_update_late)
  else $error("%m: loop update reached its channel after its target block");

  a_update_not_overwritten :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !sched_update_overwrite)
  else $error("%m: loop update replaced one that was never merged");

  // ---------------------------------------------------------------------------
  // Sleep: stop, propagation and resume
  // ---------------------------------------------------------------------------
  // G1 depends on the chip index alone, so one table checks every jump
  lfsr_t g1_ahead[CHIPS_PER_CODE];

  initial begin
    lfsr_t state;
    state = G1_INIT;
    for (int chip = 0; chip < CHIPS_PER_CODE; chip++) begin
      g1_ahead[(chip+CHIPS_PER_CODE-2)%CHIPS_PER_CODE] = state;
      state = lfsr_step(state, G1_TAPS);
    end
  end

  assign stop_now = sched_prop_boundary && prop_sched_skip && !stopped_q;
  assign span     = resume_q - stop_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      stopped_q   <= 1'b0;
      started_q   <= 1'b0;
      prop_done_q <= 1'b0;
      stop_q      <= '0;
      resume_q    <= '0;
      prop_left_q <= '0;
      asked_q     <= 1'b0;
      asked_any_q <= 1'b0;
    end else begin
      if (stop_now) begin
        stopped_q <= 1'b1;
        stop_q    <= sched_prop_block;
      end
      if (pwr_trk_sleep.start && trk_pwr_sleep.held) begin
        started_q   <= 1'b1;
        prop_done_q <= 1'b0;
        resume_q    <= pwr_trk_sleep.resume_block;
        prop_left_q <= trk_host_enabled;
        asked_any_q <= 1'b0;
        if (started_q) begin
          stop_q <= resume_q;
        end
      end
      if (trk_pwr_sleep.done) begin
        prop_done_q <= 1'b1;
      end
      if (trk_tbase_prop.valid) begin
        prop_left_q[trk_tbase_prop.channel] <= 1'b0;
      end
      if (sched_ctl_start) begin
        stopped_q <= 1'b0;
        started_q <= 1'b0;
      end
      if (trk_loop_prop.valid) begin
        asked_q         <= 1'b1;
        asked_any_q     <= 1'b1;
        asked_channel_q <= trk_loop_prop.channel;
      end else if (loop_trk_prop.valid) begin
        asked_q <= 1'b0;
      end
    end
  end

  a_stop_block :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      trk_pwr_sleep.held && !started_q |-> trk_pwr_sleep.stop_block == stop_q)
  else $error("%m: stop block %0d, first skipped block %0d", trk_pwr_sleep.stop_block, stop_q);

  a_no_block_in_sleep :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      sched_ctl_start && stopped_q |-> started_q && prop_done_q && sched_ctl_block == resume_q)
  else $error("%m: block %0d processed during a sleep from block %0d", sched_ctl_block, stop_q);

  a_quiet_when_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      trk_pwr_sleep.held |-> !ctl_arb_rd_req[0] && !ctl_arb_rd_req[1] &&
      !ctl_arb_wr_req[0] && !ctl_arb_wr_req[1] && !trk_loop_dump[0].valid &&
      !trk_loop_dump[1].valid)
  else $error("%m: engine active while held");

  a_start_when_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      pwr_trk_sleep.start |-> trk_pwr_sleep.held && (!started_q || prop_done_q))
  else $error("%m: start without a held stop");

  a_resume_distance :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      pwr_trk_sleep.start |-> pwr_trk_sleep.resume_block - (started_q ? resume_q : stop_q) >=
      block_t'(RESUME_BLOCKS))
  else $error("%m: resume block %0d too close to the stop", pwr_trk_sleep.resume_block);

  a_samples_fit :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      trk_loop_prop.valid |-> span < block_t'(1 << (PROP_SAMPLES_W - BLOCK_POS_W)))
  else $error("%m: sleep of %0d blocks does not fit the sample count", span);

  // Every enabled channel once, in ascending order
  a_prop_enabled_once :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      trk_tbase_prop.valid |-> started_q && prop_left_q[trk_tbase_prop.channel])
  else $error("%m: channel %0d propagated twice or not enabled", trk_tbase_prop.channel);

  a_prop_all_done :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      trk_pwr_sleep.done |-> started_q && prop_left_q == '0 && !asked_q)
  else $error("%m: done with channels %h left", prop_left_q);

  a_prop_ascending :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      trk_loop_prop.valid && asked_any_q |-> trk_loop_prop.channel > asked_channel_q)
  else $error("%m: channel %0d requested after %0d", trk_loop_prop.channel, asked_channel_q);

  a_prop_one_request :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      trk_loop_prop.valid |-> !asked_q && started_q && !prop_done_q)
  else $error("%m: propagation request while one is outstanding");

  a_prop_answer_matches :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      loop_trk_prop.valid |-> asked_q && loop_trk_prop.channel == asked_channel_q &&
      (32'(loop_trk_prop.code_chip) == (32'(trk_loop_prop.code_chip) +
      32'(loop_trk_prop.chip_steps)) % CHIPS_PER_CODE))
  else
    $error(
        "%m: propagation answer for channel %0d does not match its request", loop_trk_prop.channel
    );

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      answer_age_q <= 0;
    end else begin
      answer_age_q <= asked_q && !loop_trk_prop.valid ? answer_age_q + 1 : 0;
    end
  end

  a_prop_answer_time :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) answer_age_q < ANSWER_LIMIT)
  else $error("%m: no propagation answer within %0d cycles", ANSWER_LIMIT);

  a_lookup_alone :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      prop_sched_lookup |-> !arb_sched_fetch_start);

  a_jump_gold_state :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      prop_ctx_write && prop_ctx_addr[CTX_ADDR_W-1-:CTX_WORD_INDEX_W] == ctx_word_t'(CTX_CODE_STATE) |->
      prop_ctx_data[CHIP_W-1:0] <= LAST_CHIP &&
      prop_ctx_data[CHIP_W+:LFSR_W] == g1_ahead[prop_ctx_data[CHIP_W-1:0]])
  else
    $error(
        "%m: G1 state 0x%0h written for chip %0d",
        prop_ctx_data[CHIP_W+:LFSR_W],
        prop_ctx_data[CHIP_W-1:0]
    );

  // No dump spans a sleep: after a propagation the first epoch gives none
  always_comb begin
    fresh = fresh_q;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (trk_tbase_report[engine].valid && trk_tbase_report[engine].epoch) begin
        fresh[trk_tbase_report[engine].channel] = 1'b0;
      end
    end
    if (trk_tbase_prop.valid) begin
      fresh[trk_tbase_prop.channel] = 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fresh_q <= '0;
    end else begin
      fresh_q <= fresh;
    end
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_fresh
    a_no_dump_across_sleep :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        trk_loop_dump[engine].valid |-> !fresh_q[trk_loop_dump[engine].channel])
    else $error("%m: dump of channel %0d spans a sleep", trk_loop_dump[engine].channel);
  end

  // ---------------------------------------------------------------------------
  // Known outputs
  // ---------------------------------------------------------------------------
  a_status_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(
      {commit_pending, commit_done, mask_valid}
  ));

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_known
    a_strobes_known :
    assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(
        {trk_loop_dump[engine].valid, trk_tbase_report[engine].valid}
    ));
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_full_commit_disabled :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) commit_full_disabled);

  c_disable_commit_disabled :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) commit_immediate);

  c_update_dropped_disabled :
  cover property (@(posedge core_clk) disable iff (!core_rst_n)
      (update_valid && !update_write) || update_cleared);

  c_update_old_generation :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) update_stale);

endmodule

// -----------------------------------------------------------------------------
// Binding
// -----------------------------------------------------------------------------
bind mnm_trkeng mnm_trkeng_chk u_trkeng_chk (
    .core_clk              (core_clk),
    .core_rst_n            (core_rst_n),
    .commit_channel        (host_trk_commit.channel),
    .commit_pending        (trk_host_status.pending),
    .commit_done           (trk_host_status.done),
    .trk_loop_dump         (trk_loop_dump),
    .trk_tbase_report      (trk_tbase_report),
    .mask_valid            (trk_tbase_mask.valid),
    .mask_channels         (trk_tbase_mask.channels),
    .sched_ctl_start       (sched_ctl_start),
    .sched_ctl_mask        (sched_ctl_mask),
    .sched_update_late     (sched_update_late),
    .sched_update_overwrite(sched_update_overwrite),
    .sched_commit_dropped  (sched_commit_dropped),
    .ctl_arb_rd_req        (ctl_arb_rd_req),
    .ctl_arb_rd_addr       (ctl_arb_rd_addr),
    .arb_ctl_rd_grant      (arb_ctl_rd_grant),
    .ctl_arb_wr_req        (ctl_arb_wr_req),
    .ctl_arb_wr_addr       (ctl_arb_wr_addr),
    .arb_ctl_wr_grant      (arb_ctl_wr_grant),
    .sched_ctl_block       (sched_ctl_block),
    .trk_host_enabled      (trk_host_status.enabled),
    .pwr_trk_sleep         (pwr_trk_sleep),
    .trk_pwr_sleep         (trk_pwr_sleep),
    .trk_loop_prop         (trk_loop_prop),
    .loop_trk_prop         (loop_trk_prop),
    .trk_tbase_prop        (trk_tbase_prop),
    .sched_prop_boundary   (sched_prop_boundary),
    .sched_prop_block      (sched_prop_block),
    .prop_sched_skip       (prop_sched_skip),
    .prop_sched_lookup     (prop_sched_lookup),
    .arb_sched_fetch_start (arb_sched_fetch_start),
    .prop_ctx_write        (prop_arb_wr_req && arb_prop_wr_grant),
    .prop_ctx_addr         (prop_arb_wr_addr),
    .prop_ctx_data         (prop_arb_wr_data),

    // Cover points
    .commit_full_disabled (u_sched.accept && host_trk_commit.kind == COMMIT_FULL &&
                           !trk_host_status.enabled[host_trk_commit.channel]),
    .commit_immediate(u_sched.immediate),
    .update_valid(loop_trk_update.valid),
    .update_write(u_sched.update_write),
    .update_cleared(u_sched.disable_now && u_sched.update_valid_q[u_sched.commit_channel_q]),
    .update_stale(u_sched.consume && u_sched.read_entry.generation != u_sched.info_generation)
);

`endif
