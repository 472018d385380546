// =============================================================================
// mnm_trkeng_own_chk.sv : context ownership and commit merge checks
// =============================================================================

`ifndef SYNTHESIS

module mnm_trkeng_own_chk
  import mnm_pkg::*;
  import mnm_trk_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input logic                            core_clk,
    input logic                            core_rst_n,
    input logic                            ctl_arb_rd_req     [NUM_ENGINES],
    input ctx_addr_t                       ctl_arb_rd_addr    [NUM_ENGINES],
    input logic                            arb_ctl_rd_grant   [NUM_ENGINES],
    input logic                            ctl_arb_wr_req     [NUM_ENGINES],
    input ctx_addr_t                       ctl_arb_wr_addr    [NUM_ENGINES],
    input logic                            arb_ctl_wr_grant   [NUM_ENGINES],
    input logic                            prop_ctx_read,
    input ctx_addr_t                       prop_ctx_read_addr,
    input logic                            prop_ctx_write,
    input ctx_addr_t                       prop_ctx_write_addr,
    input logic                            sched_ctl_take     [NUM_ENGINES],
    input logic                            commit_valid,
    input channel_t                        commit_channel,
    input commit_kind_e                    commit_kind,
    input logic                            commit_pending,
    input logic                            commit_done,
    input channel_mask_t                   commit_enabled,
    input logic                            mask_valid,
    input channel_mask_t                   mask_channels,
    input logic                            block_begin,
    input logic          [NUM_ENGINES-1:0] engine_idle,
    input logic          [   CHANNELS-1:0] engine_mask        [NUM_ENGINES]
);

  typedef logic [CHANNELS-1:0] channel_set_t;

  localparam ctx_word_t LAST_WORD = ctx_word_t'(CTX_WORDS - 1);

  logic      [NUM_ENGINES-1:0] read;
  logic      [NUM_ENGINES-1:0] write;
  logic      [NUM_ENGINES-1:0] take;
  channel_t  [NUM_ENGINES-1:0] read_channel;
  channel_t  [NUM_ENGINES-1:0] write_channel;
  ctx_word_t [NUM_ENGINES-1:0] read_word;
  ctx_word_t [NUM_ENGINES-1:0] write_word;
  channel_t                    prop_read_channel;
  channel_t                    prop_write_channel;
  ctx_word_t                   prop_read_word;
  ctx_word_t                   prop_write_word;

  // ---------------------------------------------------------------------------
  // Context accesses
  // ---------------------------------------------------------------------------
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_access
    assign read[engine]          = ctl_arb_rd_req[engine] && arb_ctl_rd_grant[engine];
    assign write[engine]         = ctl_arb_wr_req[engine] && arb_ctl_wr_grant[engine];
    assign take[engine]          = sched_ctl_take[engine];
    assign read_channel[engine]  = ctl_arb_rd_addr[engine][CHANNEL_W-1:0];
    assign write_channel[engine] = ctl_arb_wr_addr[engine][CHANNEL_W-1:0];
    assign read_word[engine]     = ctl_arb_rd_addr[engine][CTX_ADDR_W-1-:CTX_WORD_INDEX_W];
    assign write_word[engine]    = ctl_arb_wr_addr[engine][CTX_ADDR_W-1-:CTX_WORD_INDEX_W];
  end

  assign prop_read_channel  = prop_ctx_read_addr[CHANNEL_W-1:0];
  assign prop_write_channel = prop_ctx_write_addr[CHANNEL_W-1:0];
  assign prop_read_word     = prop_ctx_read_addr[CTX_ADDR_W-1-:CTX_WORD_INDEX_W];
  assign prop_write_word    = prop_ctx_write_addr[CTX_ADDR_W-1-:CTX_WORD_INDEX_W];

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------
  // A context is taken by the read of its word 0 and given back by the write
  // of its last word, for each engine and for the propagation.
  channel_set_t [NUM_ENGINES-1:0] held_q;
  ctx_word_t    [NUM_ENGINES-1:0] writeback_word_q;
  channel_set_t                   prop_held_q;
  channel_set_t                   engine_held;

  assign engine_held = held_q[0] | held_q[1];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      held_q           <= '0;
      writeback_word_q <= '0;
      prop_held_q      <= '0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (read[engine] && read_word[engine] == '0) begin
          held_q[engine][read_channel[engine]] <= 1'b1;
        end
        if (write[engine]) begin
          writeback_word_q[engine] <= write_word[engine] == LAST_WORD ? '0 :
              write_word[engine] + ctx_word_t'(1);
          if (write_word[engine] == LAST_WORD) begin
            held_q[engine][write_channel[engine]] <= 1'b0;
          end
        end
      end
      if (prop_ctx_read && prop_read_word == '0) begin
        prop_held_q[prop_read_channel] <= 1'b1;
      end
      if (prop_ctx_write && prop_write_word == LAST_WORD) begin
        prop_held_q[prop_write_channel] <= 1'b0;
      end
    end
  end

  a_own_one_engine :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) (held_q[0] & held_q[1]) == '0)
  else $error("%m: channels %h held by both engines", held_q[0] & held_q[1]);

  a_own_prop_alone :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) (prop_held_q & engine_held) == '0)
  else $error("%m: channels %h held by propagation and an engine", prop_held_q & engine_held);

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    a_own_fetch_returned :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        read[engine] && read_word[engine] == '0 |->
        !engine_held[read_channel[engine]] && !prop_held_q[read_channel[engine]])
    else $error("%m: channel %0d fetched before its write-back", read_channel[engine]);

    a_own_read_held :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        read[engine] && read_word[engine] != '0 |-> held_q[engine][read_channel[engine]]);

    a_own_write_held :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        write[engine] |-> held_q[engine][write_channel[engine]])
    else
      $error(
          "%m: write-back of channel %0d, which the engine does not hold", write_channel[engine]
      );

    a_own_write_order :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        write[engine] |-> write_word[engine] == writeback_word_q[engine]);
  end

  a_own_prop_read_free :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      prop_ctx_read |-> !engine_held[prop_read_channel])
  else $error("%m: propagation read of channel %0d, held by an engine", prop_read_channel);

  a_own_prop_write_free :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      prop_ctx_write |-> !engine_held[prop_write_channel] && prop_held_q[prop_write_channel])
  else $error("%m: propagation write of channel %0d, held by an engine", prop_write_channel);

  a_own_returned_at_start :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      mask_valid |-> engine_held == '0 && prop_held_q == '0)
  else $error("%m: channels %h still held at the block start", engine_held | prop_held_q);

  // ---------------------------------------------------------------------------
  // Block timing
  // ---------------------------------------------------------------------------
  // An engine is idle 64 cycles per channel dealt to it after the block
  // boundary, plus 62 cycles for the first fetch and the last write-back.
  // With at most 12 channels per engine that is 830 cycles, well inside the
  // 1280 cycles of a block.
  localparam int unsigned ELAPSED_W = 11;
  localparam int unsigned IDLE_MARGIN = 62;
  localparam int unsigned CHANNEL_CYCLES = 64;

  logic [ELAPSED_W-1:0] elapsed_q;
  logic [          5:0] dealt_q   [NUM_ENGINES];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      elapsed_q <= '1;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        dealt_q[engine] <= '0;
      end
    end else begin
      if (block_begin) begin
        elapsed_q <= '0;
      end else if (elapsed_q != '1) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
      if (mask_valid) begin
        for (int engine = 0; engine < NUM_ENGINES; engine++) begin
          dealt_q[engine] <= 6'($countones(engine_mask[engine]));
        end
      end
    end
  end

  a_own_idle_at_boundary :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      block_begin |-> &engine_idle && !mask_valid)
  else $error("%m: block boundary while an engine is still busy");

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_timing
    a_own_idle_bound :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        !engine_idle[engine] |->
        32'(elapsed_q) <= IDLE_MARGIN + CHANNEL_CYCLES * 32'(dealt_q[engine]))
    else $error("%m: engine %0d busy %0d cycles after the boundary", engine, elapsed_q);
  end

  // ---------------------------------------------------------------------------
  // Commit merge
  // ---------------------------------------------------------------------------
  // A commit is armed by the first block start after the cycle in which it
  // became pending. A DISABLE completes in the cycle of that block start,
  // or at once for a disabled channel.
  logic         commit_new;
  logic         commit_immediate;
  logic         ref_pending_q;
  logic         ref_before_q;
  logic         ref_armed_q;
  logic         ref_taken_q;
  logic         ref_done_q;
  commit_kind_e ref_kind_q;
  channel_t     ref_channel_q;
  logic         ref_arm;
  logic         ref_take;
  logic         ref_disable;

  assign commit_new = commit_valid && !commit_pending && 2'(commit_kind) != 2'd3 &&
      (commit_kind != COMMIT_RATE || commit_enabled[commit_channel]);
  assign commit_immediate = commit_new && commit_kind == COMMIT_DISABLE &&
      !commit_enabled[commit_channel];
  assign ref_arm = mask_valid && ref_before_q && !ref_armed_q;
  assign ref_take = take != '0;
  assign ref_disable = ref_arm && ref_kind_q == COMMIT_DISABLE;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ref_pending_q <= 1'b0;
      ref_before_q  <= 1'b0;
      ref_armed_q   <= 1'b0;
      ref_taken_q   <= 1'b0;
      ref_done_q    <= 1'b0;
      ref_kind_q    <= COMMIT_FULL;
      ref_channel_q <= '0;
    end else begin
      ref_before_q <= ref_pending_q;
      ref_done_q   <= commit_immediate || ref_take;
      if (commit_new && !commit_immediate) begin
        ref_pending_q <= 1'b1;
        ref_before_q  <= 1'b0;
        ref_armed_q   <= 1'b0;
        ref_taken_q   <= 1'b0;
        ref_kind_q    <= commit_kind;
        ref_channel_q <= commit_channel;
      end else begin
        if (ref_arm) begin
          ref_armed_q <= 1'b1;
          if (ref_kind_q == COMMIT_DISABLE) begin
            ref_pending_q <= 1'b0;
          end
        end
        if (ref_take) begin
          ref_taken_q   <= 1'b1;
          ref_pending_q <= 1'b0;
        end
      end
    end
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_take
    a_commit_take_fetch :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        take[engine] |-> read[engine] && read_word[engine] == '0 &&
        read_channel[engine] == ref_channel_q)
    else $error("%m: commit to channel %0d taken by another fetch", ref_channel_q);
  end

  a_commit_take_once :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ref_take |-> ref_pending_q && ref_armed_q && !ref_taken_q && take != '1 &&
      ref_kind_q != COMMIT_DISABLE)
  else $error("%m: commit to channel %0d merged twice or before its block", ref_channel_q);

  a_commit_take_in_block :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      mask_valid && ref_armed_q |-> !ref_pending_q)
  else $error("%m: commit to channel %0d not merged in its block", ref_channel_q);

  a_commit_disable_unscheduled :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      ref_disable |-> !mask_channels[ref_channel_q]);

  a_commit_pending :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      commit_pending == (ref_pending_q && !ref_disable));

  a_commit_done_once :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      commit_done == (ref_done_q || ref_disable));

endmodule

// -----------------------------------------------------------------------------
// Binding
// -----------------------------------------------------------------------------
bind mnm_trkeng mnm_trkeng_own_chk #(
    .CHANNELS(CHANNELS)
) u_trkeng_own_chk (
    .core_clk           (core_clk),
    .core_rst_n         (core_rst_n),
    .ctl_arb_rd_req     (ctl_arb_rd_req),
    .ctl_arb_rd_addr    (ctl_arb_rd_addr),
    .arb_ctl_rd_grant   (arb_ctl_rd_grant),
    .ctl_arb_wr_req     (ctl_arb_wr_req),
    .ctl_arb_wr_addr    (ctl_arb_wr_addr),
    .arb_ctl_wr_grant   (arb_ctl_wr_grant),
    .prop_ctx_read      (prop_arb_rd_req && arb_prop_rd_grant),
    .prop_ctx_read_addr (prop_arb_rd_addr),
    .prop_ctx_write     (prop_arb_wr_req && arb_prop_wr_grant),
    .prop_ctx_write_addr(prop_arb_wr_addr),
    .sched_ctl_take     (sched_ctl_take),
    .commit_valid       (host_trk_commit.valid),
    .commit_channel     (host_trk_commit.channel),
    .commit_kind        (host_trk_commit.kind),
    .commit_pending     (trk_host_status.pending),
    .commit_done        (trk_host_status.done),
    .commit_enabled     (trk_host_status.enabled),
    .mask_valid         (trk_tbase_mask.valid),
    .mask_channels      (trk_tbase_mask.channels),
    .block_begin        (sched_prop_boundary && !prop_sched_skip),
    .engine_idle        (ctl_prop_idle),
    .engine_mask        (sched_ctl_mask)
);

`endif
