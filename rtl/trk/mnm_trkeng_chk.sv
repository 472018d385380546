// =============================================================================
// mnm_trkeng_chk.sv : tracking engine schedule and context checks
// =============================================================================

`ifndef SYNTHESIS

module mnm_trkeng_chk
  import mnm_pkg::*;
  import mnm_trk_pkg::*;
(
    input logic          core_clk,
    input logic          core_rst_n,
    input channel_t      commit_channel,
    input logic          commit_pending,
    input logic          commit_done,
    input dump_t         trk_loop_dump         [NUM_ENGINES],
    input block_report_t trk_tbase_report      [NUM_ENGINES],
    input logic          mask_valid,
    input channel_mask_t mask_channels,
    input logic          sched_ctl_start,
    input channel_mask_t sched_ctl_mask        [NUM_ENGINES],
    input logic          sched_update_late,
    input logic          sched_update_overwrite,
    input logic          sched_commit_dropped,
    input logic          ctl_arb_rd_req        [NUM_ENGINES],
    input ctx_addr_t     ctl_arb_rd_addr       [NUM_ENGINES],
    input logic          arb_ctl_rd_grant      [NUM_ENGINES],
    input logic          ctl_arb_wr_req        [NUM_ENGINES],
    input ctx_addr_t     ctl_arb_wr_addr       [NUM_ENGINES],
    input logic          arb_ctl_wr_grant      [NUM_ENGINES]
);

  localparam int unsigned WINDOW = 64;
  localparam int unsigned ACCESS_LIMIT = 48;
  localparam int unsigned DUMP_SPACING = 63;
  localparam int unsigned PENDING_LIMIT = 2560;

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
  block_t                           last_dump_q   [NUM_CHANNELS];
  int unsigned                      since_dump_q  [ NUM_ENGINES];
  int unsigned                      since_report_q[ NUM_ENGINES];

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

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_report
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
      pending_q <= commit_pending ? pending_q + 1 : 0;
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
    .arb_ctl_wr_grant      (arb_ctl_wr_grant)
);

`endif
