// =============================================================================
// mnm_trkeng_fv.sv : context ownership of the tracking engines
// =============================================================================

module mnm_trkeng_fv
  import mnm_pkg::*;
  import mnm_trk_pkg::*;
#(
    parameter int unsigned CHANNELS = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input sample_strobe_t                    fe_trk_sample,
    input logic            [   RXTIME_W-3:0] fe_trk_index,
    input rxtime_t                           tbase_rxtime,
    input latch_t                            tbase_trk_latch,
    input commit_req_t                       host_trk_commit,
    input loop_update_t                      loop_trk_update,
    input sleep_trk_ctrl_t                   pwr_trk_sleep,
    input prop_rsp_t                         loop_trk_prop,
    input codegen_out_t    [NUM_ENGINES-1:0] env_codegen_out
);

  typedef logic [CHANNELS-1:0] channel_set_t;

  localparam ctx_word_t LAST_WORD = ctx_word_t'(CTX_WORDS - 1);

  `include "mnm_trkeng_fv_dut.svh"

  // ===========================================================================
  // Context RAM accesses
  // ===========================================================================
  logic      [NUM_ENGINES-1:0] read;
  logic      [NUM_ENGINES-1:0] write;
  channel_t  [NUM_ENGINES-1:0] read_channel;
  channel_t  [NUM_ENGINES-1:0] write_channel;
  ctx_word_t [NUM_ENGINES-1:0] read_word;
  ctx_word_t [NUM_ENGINES-1:0] write_word;
  logic      [NUM_ENGINES-1:0] take;
  logic                        prop_read;
  logic                        prop_write;
  channel_t                    prop_read_channel;
  channel_t                    prop_write_channel;
  ctx_word_t                   prop_read_word;
  ctx_word_t                   prop_write_word;
  logic                        block_start;
  logic                        block_begin;
  logic      [NUM_ENGINES-1:0] engine_idle;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_access
    assign read[engine] = u_trkeng.ctl_arb_rd_req[engine] && u_trkeng.arb_ctl_rd_grant[engine];
    assign write[engine] = u_trkeng.ctl_arb_wr_req[engine] && u_trkeng.arb_ctl_wr_grant[engine];
    assign read_channel[engine] = u_trkeng.ctl_arb_rd_addr[engine][CHANNEL_W-1:0];
    assign write_channel[engine] = u_trkeng.ctl_arb_wr_addr[engine][CHANNEL_W-1:0];
    assign read_word[engine] = u_trkeng.ctl_arb_rd_addr[engine][CTX_ADDR_W-1-:CTX_WORD_INDEX_W];
    assign write_word[engine] = u_trkeng.ctl_arb_wr_addr[engine][CTX_ADDR_W-1-:CTX_WORD_INDEX_W];
    assign take[engine] = u_trkeng.sched_ctl_take[engine];
  end

  assign prop_read          = u_trkeng.prop_arb_rd_req && u_trkeng.arb_prop_rd_grant;
  assign prop_write         = u_trkeng.prop_arb_wr_req && u_trkeng.arb_prop_wr_grant;
  assign prop_read_channel  = u_trkeng.prop_arb_rd_addr[CHANNEL_W-1:0];
  assign prop_write_channel = u_trkeng.prop_arb_wr_addr[CHANNEL_W-1:0];
  assign prop_read_word     = u_trkeng.prop_arb_rd_addr[CTX_ADDR_W-1-:CTX_WORD_INDEX_W];
  assign prop_write_word    = u_trkeng.prop_arb_wr_addr[CTX_ADDR_W-1-:CTX_WORD_INDEX_W];
  assign block_start        = trk_tbase_mask.valid;
  assign block_begin        = u_trkeng.sched_prop_boundary && !u_trkeng.prop_sched_skip;
  assign engine_idle        = u_trkeng.ctl_prop_idle;

  // ===========================================================================
  // Reference ownership
  // ===========================================================================
  // A context is taken by the read of its word 0 and given back by the write
  // of its last word, for each engine and for the propagation.
  logic                           init_q = 1'b1;
  channel_set_t [NUM_ENGINES-1:0] held_q;
  ctx_word_t    [NUM_ENGINES-1:0] writeback_word_q;
  channel_set_t                   prop_held_q;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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

      if (prop_read && prop_read_word == '0) begin
        prop_held_q[prop_read_channel] <= 1'b1;
      end
      if (prop_write && prop_write_word == LAST_WORD) begin
        prop_held_q[prop_write_channel] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Reference commit
  // ===========================================================================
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

  assign commit_new = host_trk_commit.valid && !trk_host_status.pending &&
      2'(host_trk_commit.kind) != 2'd3 && (host_trk_commit.kind != COMMIT_RATE ||
      trk_host_status.enabled[host_trk_commit.channel]);
  assign commit_immediate = commit_new && host_trk_commit.kind == COMMIT_DISABLE &&
      !trk_host_status.enabled[host_trk_commit.channel];
  assign ref_arm = block_start && ref_before_q && !ref_armed_q;
  assign ref_take = take != '0;
  assign ref_disable = ref_arm && ref_kind_q == COMMIT_DISABLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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
        ref_kind_q    <= host_trk_commit.kind;
        ref_channel_q <= host_trk_commit.channel;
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

`ifdef FORMAL
  // ===========================================================================
  // Environment
  // ===========================================================================
  always_comb begin
    assume (rst_n == !init_q);
  end

  // Channels above the reduced count are refused by the host, as those above
  // 23 are.
  always_comb begin
    if (host_trk_commit.valid) begin
      assume (host_trk_commit.channel < channel_t'(CHANNELS));
      assume (2'(host_trk_commit.kind) != 2'd3);
      assume (host_trk_commit.kind != COMMIT_RATE ||
              trk_host_status.enabled[host_trk_commit.channel]);
    end
    if (loop_trk_update.valid) begin
      assume (loop_trk_update.channel < channel_t'(CHANNELS));
    end
  end

  // Both engines are taken to be idle at every processed block boundary,
  // which does not follow the one before. This stands in for the block
  // spacing of the sample path, so the proof needs no cycle count, and
  // a_own_idle_at_boundary checks it in every simulation.
  always_comb begin
    if (block_begin) begin
      assume (&engine_idle && !block_start);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    // One engine at a time
    a_one_engine :
    assert property (@(posedge clk) !rst_n || !(held_q[0][channel] && held_q[1][channel]));

    // Propagation never meets an engine's hold
    a_prop_alone :
    assert property (@(posedge clk) !rst_n || !(prop_held_q[channel] &&
                     (held_q[0][channel] || held_q[1][channel])));
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    // A fetch starts only on a context that is back in the RAM
    a_fetch_returned :
    assert property (@(posedge clk) !rst_n || !read[engine] || read_word[engine] != '0 ||
                     (!held_q[0][read_channel[engine]] && !held_q[1][read_channel[engine]] &&
                      !prop_held_q[read_channel[engine]]));

    // Every other engine access lies inside the engine's own hold
    a_read_held :
    assert property (@(posedge clk) !rst_n || !read[engine] || read_word[engine] == '0 ||
                     held_q[engine][read_channel[engine]]);

    a_write_held :
    assert property (@(posedge clk) !rst_n || !write[engine] ||
                     held_q[engine][write_channel[engine]]);

    // Write-back gives every word back in order
    a_write_order :
    assert property (@(posedge clk) !rst_n || !write[engine] ||
                     write_word[engine] == writeback_word_q[engine]);

    // A commit is taken only by the fetch of its channel, once
    a_take_fetch :
    assert property (@(posedge clk) !rst_n || !take[engine] ||
                     (read[engine] && read_word[engine] == '0 &&
                      read_channel[engine] == ref_channel_q));
  end

  // ===========================================================================
  // Auxiliary invariants
  // ===========================================================================
  // These tie the reference to the engine, propagation and commit state, so
  // that the properties above become inductive.
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_aux
    logic         fetching;
    logic         slot_busy;
    logic         fetch_start;
    channel_set_t mask;

    assign fetching = u_trkeng.g_engine[engine].u_ctl.fetch_state_q != FETCH_IDLE;
    // From the first sample of a fetched channel until that sample reaches
    // S1, the slot channel still names the channel before it.
    assign slot_busy = ((u_trkeng.g_engine[engine].u_ctl.issuing_q &&
                         !u_trkeng.g_engine[engine].u_ctl.issue_first) ||
                        u_trkeng.g_engine[engine].u_ctl.s0_valid_q ||
                        u_trkeng.g_engine[engine].u_ctl.s1_valid_q) &&
        u_trkeng.g_engine[engine].u_ctl.fetch_state_q != FETCH_LOADED;
    assign fetch_start = u_trkeng.g_engine[engine].u_ctl.fetch_state_q == FETCH_READ &&
        u_trkeng.g_engine[engine].u_ctl.fetch_word_q == '0;
    assign mask = u_trkeng.sched_ctl_mask[engine];

    // Held channels are the fetch, slot and write-back channels of the engine
    for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
      a_held_place :
      assert property (@(posedge clk) !rst_n || !held_q[engine][channel] ||
                       (fetching && !fetch_start &&
                        u_trkeng.g_engine[engine].u_ctl.fetch_channel_q == channel_t'(channel)) ||
                       (slot_busy &&
                        u_trkeng.g_engine[engine].u_ctl.slot_channel_q == channel_t'(channel)) ||
                       (u_trkeng.g_engine[engine].u_ctl.fetch_state_q == FETCH_LOADED &&
                        u_trkeng.g_engine[engine].u_ctl.slot_channel_q == channel_t'(channel)) ||
                       (u_trkeng.g_engine[engine].u_ctl.writeback_active_q &&
                        u_trkeng.g_engine[engine].u_ctl.writeback_channel_q == channel_t'(channel)));
    end

    a_channels_in_range :
    assert property (@(posedge clk) !rst_n ||
                     (u_trkeng.g_engine[engine].u_ctl.fetch_channel_q < channel_t'(CHANNELS) &&
                      u_trkeng.g_engine[engine].u_ctl.slot_channel_q < channel_t'(CHANNELS) &&
                      u_trkeng.g_engine[engine].u_ctl.writeback_channel_q < channel_t'(CHANNELS)));

    // Channels are fetched in ascending order, once per block
    for (genvar low = 0; low < CHANNELS; low++) begin : g_order
      for (genvar high = low; high < CHANNELS; high++) begin : g_pair
        a_remaining_above_held :
        assert property (@(posedge clk) !rst_n ||
                         !(held_q[engine][high] &&
                           u_trkeng.g_engine[engine].u_ctl.remaining_q[low]));

        a_remaining_above_fetch :
        assert property (@(posedge clk) !rst_n || !fetching ||
                         u_trkeng.g_engine[engine].u_ctl.fetch_channel_q != channel_t'(high) ||
                         !u_trkeng.g_engine[engine].u_ctl.remaining_q[low]);

        if (high > low) begin : g_above
          a_held_below_fetch :
          assert property (@(posedge clk) !rst_n || !fetching ||
                           u_trkeng.g_engine[engine].u_ctl.fetch_channel_q != channel_t'(low) ||
                           !held_q[engine][high]);
        end
      end
    end

    a_writeback_below_fetch :
    assert property (@(posedge clk) !rst_n || !fetching ||
                     !u_trkeng.g_engine[engine].u_ctl.writeback_active_q ||
                     u_trkeng.g_engine[engine].u_ctl.writeback_channel_q <
                     u_trkeng.g_engine[engine].u_ctl.fetch_channel_q);

    a_slot_held :
    assert property (@(posedge clk) !rst_n || !slot_busy ||
                     (held_q[engine][u_trkeng.g_engine[engine].u_ctl.slot_channel_q] &&
                      mask[u_trkeng.g_engine[engine].u_ctl.slot_channel_q]));

    a_slot_below_fetch :
    assert property (@(posedge clk) !rst_n || !slot_busy || !fetching ||
                     u_trkeng.g_engine[engine].u_ctl.slot_channel_q <
                     u_trkeng.g_engine[engine].u_ctl.fetch_channel_q);

    a_writeback_below_slot :
    assert property (@(posedge clk) !rst_n || !slot_busy ||
                     !u_trkeng.g_engine[engine].u_ctl.writeback_active_q ||
                     u_trkeng.g_engine[engine].u_ctl.writeback_channel_q <
                     u_trkeng.g_engine[engine].u_ctl.slot_channel_q);

    // A loaded fetch has its first sample in S0 or S1
    a_loaded_pipeline :
    assert property (@(posedge clk) !rst_n ||
                     (u_trkeng.g_engine[engine].u_ctl.fetch_state_q == FETCH_LOADED) ==
                     ((u_trkeng.g_engine[engine].u_ctl.s0_valid_q &&
                       u_trkeng.g_engine[engine].u_ctl.s0_first_q) ||
                      (u_trkeng.g_engine[engine].u_ctl.s1_valid_q &&
                       u_trkeng.g_engine[engine].u_ctl.s1_first_q)));

    a_loaded_issue :
    assert property (@(posedge clk) !rst_n ||
                     u_trkeng.g_engine[engine].u_ctl.fetch_state_q != FETCH_LOADED ||
                     (u_trkeng.g_engine[engine].u_ctl.issuing_q &&
                      (u_trkeng.g_engine[engine].u_ctl.s0_first_q ?
                       u_trkeng.g_engine[engine].u_ctl.position_q == BLOCK_POS_W'(1) :
                       u_trkeng.g_engine[engine].u_ctl.position_q == BLOCK_POS_W'(2))));

    a_held_scheduled :
    assert property (@(posedge clk) !rst_n || (held_q[engine] & ~mask) == '0);

    a_remaining_scheduled :
    assert property (@(posedge clk) !rst_n ||
                     (u_trkeng.g_engine[engine].u_ctl.remaining_q & ~mask) == '0);

    a_remaining_free :
    assert property (@(posedge clk) !rst_n ||
                     (u_trkeng.g_engine[engine].u_ctl.remaining_q & held_q[engine]) == '0);

    a_fetch_scheduled :
    assert property (@(posedge clk) !rst_n || !fetching ||
                     mask[u_trkeng.g_engine[engine].u_ctl.fetch_channel_q]);

    a_fetch_free :
    assert property (@(posedge clk) !rst_n || !fetch_start ||
                     !held_q[engine][u_trkeng.g_engine[engine].u_ctl.fetch_channel_q]);

    a_fetch_held :
    assert property (@(posedge clk) !rst_n || !fetching || fetch_start ||
                     held_q[engine][u_trkeng.g_engine[engine].u_ctl.fetch_channel_q]);

    a_writeback_held :
    assert property (@(posedge clk) !rst_n || !u_trkeng.g_engine[engine].u_ctl.writeback_active_q ||
                     held_q[engine][u_trkeng.g_engine[engine].u_ctl.writeback_channel_q]);

    // Round robin grants the write-back at least every other cycle, so it
    // ends long before the next channel reaches its last sample.
    a_writeback_pace :
    assert property (@(posedge clk) !rst_n || !u_trkeng.g_engine[engine].u_ctl.writeback_active_q ||
                     7'(u_trkeng.g_engine[engine].u_ctl.position_q) +
                     7'(u_trkeng.u_ctxarb.wr_last_q == 1'(engine)) <=
                     7'(u_trkeng.g_engine[engine].u_ctl.writeback_word_q) * 7'd2 + 7'd3);

    a_s0_last_position :
    assert property (@(posedge clk) !rst_n ||
                     !(u_trkeng.g_engine[engine].u_ctl.s0_valid_q &&
                       u_trkeng.g_engine[engine].u_ctl.s0_last_q) ||
                     (u_trkeng.g_engine[engine].u_ctl.position_q == '0 &&
                      !u_trkeng.g_engine[engine].u_ctl.writeback_active_q));

    a_s1_last_position :
    assert property (@(posedge clk) !rst_n ||
                     !(u_trkeng.g_engine[engine].u_ctl.s1_valid_q &&
                       u_trkeng.g_engine[engine].u_ctl.s1_last_q) ||
                     (u_trkeng.g_engine[engine].u_ctl.position_q <= BLOCK_POS_W'(1) &&
                      !u_trkeng.g_engine[engine].u_ctl.writeback_active_q));

    a_writeback_word :
    assert property (@(posedge clk) !rst_n || writeback_word_q[engine] ==
                     (u_trkeng.g_engine[engine].u_ctl.writeback_active_q ?
                      u_trkeng.g_engine[engine].u_ctl.writeback_word_q : ctx_word_t'(0)));
  end

  // Propagation runs only on idle engines
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_aux_prop
    a_prop_place :
    assert property (@(posedge clk) !rst_n || !prop_held_q[channel] ||
                     (u_trkeng.u_prop.state_q != PROP_SELECT &&
                      u_trkeng.u_prop.channel_q == channel_t'(channel)));
  end

  a_prop_channel_in_range :
  assert property (@(posedge clk) !rst_n || u_trkeng.u_prop.channel_q < channel_t'(CHANNELS));

  a_prop_held :
  assert property (@(posedge clk) !rst_n || u_trkeng.u_prop.state_q == PROP_SELECT ||
                   (u_trkeng.u_prop.state_q == PROP_READ && u_trkeng.u_prop.read_word_q == '0) ||
                   prop_held_q[u_trkeng.u_prop.channel_q]);

  a_propagate_idle :
  assert property (@(posedge clk) !rst_n || u_trkeng.u_prop.sleep_q != SLEEP_PROPAGATE ||
                   &engine_idle);

  a_prop_sequence :
  assert property (@(posedge clk) !rst_n || u_trkeng.u_prop.state_q == PROP_SELECT ||
                   u_trkeng.u_prop.sleep_q == SLEEP_PROPAGATE);

  a_held_idle :
  assert property (@(posedge clk) !rst_n || !u_trkeng.u_prop.held_q || &engine_idle);

  // The commit reference follows the scheduler
  a_commit_copy :
  assert property (@(posedge clk) !rst_n || !ref_pending_q ||
                   (u_trkeng.u_sched.commit_channel_q == ref_channel_q &&
                    u_trkeng.u_sched.commit_kind_q == ref_kind_q));

  a_commit_in_range :
  assert property (@(posedge clk) !rst_n || !ref_pending_q ||
                   (ref_channel_q < channel_t'(CHANNELS) && 2'(ref_kind_q) != 2'd3));

  a_commit_rate_enabled :
  assert property (@(posedge clk) !rst_n || !ref_pending_q || ref_kind_q != COMMIT_RATE ||
                   u_trkeng.u_sched.enabled_q[ref_channel_q]);

  a_commit_scheduled :
  assert property (@(posedge clk) !rst_n || !ref_arm || ref_kind_q == COMMIT_DISABLE ||
                   u_trkeng.u_sched.schedule_q[ref_channel_q]);

  a_commit_taken :
  assert property (@(posedge clk) !rst_n || !ref_pending_q ||
                   (!ref_taken_q && !(ref_armed_q && ref_kind_q == COMMIT_DISABLE)));

  a_commit_armed :
  assert property (@(posedge clk) !rst_n || u_trkeng.u_sched.commit_armed_q ==
                   (ref_pending_q && ref_kind_q != COMMIT_DISABLE && (ref_armed_q || ref_arm)));

  a_commit_waits :
  assert property (@(posedge clk) !rst_n || !ref_pending_q || !ref_armed_q ||
                   ref_kind_q == COMMIT_DISABLE ||
                   u_trkeng.g_engine[0].u_ctl.remaining_q[ref_channel_q] ||
                   u_trkeng.g_engine[1].u_ctl.remaining_q[ref_channel_q] ||
                   (g_aux[0].fetch_start &&
                    u_trkeng.g_engine[0].u_ctl.fetch_channel_q == ref_channel_q) ||
                   (g_aux[1].fetch_start &&
                    u_trkeng.g_engine[1].u_ctl.fetch_channel_q == ref_channel_q));

  // Every context is back before the next block starts
  a_returned_at_start :
  assert property (@(posedge clk) !rst_n || !block_start || (held_q == '0 && prop_held_q == '0));

  a_prop_read_free :
  assert property (@(posedge clk) !rst_n || !prop_read ||
                   (!held_q[0][prop_read_channel] && !held_q[1][prop_read_channel]));

  a_prop_write_free :
  assert property (@(posedge clk) !rst_n || !prop_write ||
                   (!held_q[0][prop_write_channel] && !held_q[1][prop_write_channel] &&
                    prop_held_q[prop_write_channel]));

  a_take_once :
  assert property (@(posedge clk) !rst_n || !ref_take ||
                   (ref_pending_q && ref_armed_q && !ref_taken_q && take != '1 &&
                    ref_kind_q != COMMIT_DISABLE));

  // FULL and RATE are taken within the block they were armed for
  a_take_in_block :
  assert property (@(posedge clk) !rst_n || !block_start || !ref_armed_q || !ref_pending_q);

  // A DISABLE leaves the schedule of the block it was armed for
  a_disable_unscheduled :
  assert property (@(posedge clk) !rst_n || !ref_arm || ref_kind_q != COMMIT_DISABLE ||
                   !trk_tbase_mask.channels[ref_channel_q]);

  a_pending :
  assert property (@(posedge clk) !rst_n ||
                   trk_host_status.pending == (ref_pending_q && !ref_disable));

  a_done_once :
  assert property (@(posedge clk) !rst_n || trk_host_status.done == (ref_done_q || ref_disable));

`endif

endmodule
