// =============================================================================
// mnm_trkeng_sched.sv : block schedule, host commits and loop updates
// =============================================================================

module mnm_trkeng_sched
  import mnm_pkg::*;
  import mnm_trk_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input  logic                                  core_clk,
    input  logic                                  core_rst_n,
    input  logic                                  fe_trk_valid,
    input  logic            [       RXTIME_W-3:0] fe_trk_index,
    input  commit_req_t                           host_trk_commit,
    output trk_status_t                           trk_host_status,
    input  loop_update_t                          loop_trk_update,
    output block_mask_t                           trk_tbase_mask,
    output logic                                  sched_ctl_start,
    output block_t                                sched_ctl_block,
    output logic            [       CHANNELS-1:0] sched_ctl_mask         [NUM_ENGINES],
    input  logic                                  arb_sched_fetch_start,
    input  logic                                  arb_sched_fetch_engine,
    input  channel_t                              arb_sched_fetch_channel,
    output logic                                  sched_ctl_take         [NUM_ENGINES],
    output commit_kind_e                          sched_ctl_kind,
    output channel_shadow_t                       sched_ctl_shadow,
    output fetch_info_t                           sched_ctl_info,
    output logic                                  sched_update_late,
    output logic                                  sched_update_overwrite,
    output logic                                  sched_commit_dropped,
    input  logic                                  prop_sched_skip,
    input  logic                                  prop_sched_lookup,
    input  channel_t                              prop_sched_channel,
    input  logic            [UPDATE_TARGET_W-1:0] prop_sched_stop_block,
    output logic                                  sched_prop_boundary,
    output block_t                                sched_prop_block,
    output logic            [       CHANNELS-1:0] sched_prop_enabled,
    output fetch_info_t                           sched_prop_info
);

  localparam int unsigned ENTRY_W = $bits(update_entry_t);
  localparam int unsigned ENTRY_ADDR_W = $clog2(CHANNELS);

  typedef logic [CHANNELS-1:0] channel_set_t;

  // Block boundary
  logic                                  block_end_q;
  logic                                  boundary;
  block_t                                end_block_q;
  logic                                  start_q;
  block_t                                block_q;
  channel_set_t                          schedule_q;
  channel_set_t                          schedule;
  channel_set_t                          odd_rank;
  logic            [               31:0] next_block_q;

  // Commits
  channel_set_t                          enabled_q;
  logic                                  commit_valid_q;
  logic                                  commit_armed_q;
  channel_t                              commit_channel_q;
  commit_kind_e                          commit_kind_q;
  channel_shadow_t                       commit_shadow_q;
  logic                                  done_q;
  logic            [               31:0] commit_block_q;
  logic            [          GEN_W-1:0] generation_q     [CHANNELS];
  logic                                  immediate;
  logic                                  refused;
  logic                                  accept;
  logic                                  arm;
  logic                                  take;

  // Loop updates
  channel_set_t                          update_valid_q;
  logic                                  lookup;
  channel_t                              lookup_channel;
  logic                                  info_prop_q;
  logic            [UPDATE_TARGET_W-1:0] reference_block;
  fetch_info_t                           info;
  logic                                  update_write;
  logic                                  disable_now;
  logic                                  bypass;
  logic                                  info_present_q;
  logic                                  info_bypass_q;
  channel_t                              info_channel_q;
  update_entry_t                         bypass_entry_q;
  update_entry_t                         write_entry;
  update_entry_t                         read_entry;
  logic            [        ENTRY_W-1:0] ram_rd_data;
  logic            [UPDATE_TARGET_W-1:0] target_distance;
  logic            [          GEN_W-1:0] info_generation;
  logic                                  consume;

  // ---------------------------------------------------------------------------
  // Block boundary
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      block_end_q <= 1'b0;
    end else begin
      block_end_q <= fe_trk_valid && fe_trk_index[BLOCK_POS_W-1:0] == LAST_POSITION;
    end
  end

  always_ff @(posedge core_clk) begin
    if (fe_trk_valid && fe_trk_index[BLOCK_POS_W-1:0] == LAST_POSITION) begin
      end_block_q <= fe_trk_index[RXTIME_W-3:BLOCK_POS_W];
    end
  end

  // Blocks from the stop block up to the resume block are skipped whole, so
  // commits stay pending and no channel is scheduled until block R.
  assign boundary = block_end_q && !prop_sched_skip;
  assign sched_prop_boundary = block_end_q;
  assign sched_prop_block = end_block_q;

  // ---------------------------------------------------------------------------
  // Commits
  // ---------------------------------------------------------------------------
  // DISABLE of a disabled channel completes at once, and RATE to a disabled
  // channel is refused by the host, so neither becomes pending.
  assign immediate = host_trk_commit.valid && !commit_valid_q &&
      host_trk_commit.kind == COMMIT_DISABLE && !enabled_q[host_trk_commit.channel];
  assign refused = host_trk_commit.valid && (commit_valid_q ||
      (host_trk_commit.kind == COMMIT_RATE && !enabled_q[host_trk_commit.channel]) ||
      2'(host_trk_commit.kind) == 2'd3);
  assign accept = host_trk_commit.valid && !immediate && !refused;
  assign arm = boundary && commit_valid_q && !commit_armed_q;
  assign take = commit_valid_q && commit_armed_q && arb_sched_fetch_start &&
      arb_sched_fetch_channel == commit_channel_q;
  assign disable_now = arm && commit_kind_q == COMMIT_DISABLE;

  always_comb begin
    schedule = enabled_q;
    if (arm && commit_kind_q == COMMIT_DISABLE) begin
      schedule[commit_channel_q] = 1'b0;
    end
    if (arm && commit_kind_q == COMMIT_FULL) begin
      schedule[commit_channel_q] = 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      commit_valid_q <= 1'b0;
      commit_armed_q <= 1'b0;
      done_q         <= 1'b0;
      commit_block_q <= '0;
      enabled_q      <= '0;
      for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
        generation_q[channel] <= '0;
      end
    end else begin
      done_q <= immediate || (arm && commit_kind_q == COMMIT_DISABLE) || take;

      if (accept) begin
        commit_valid_q <= 1'b1;
        commit_armed_q <= 1'b0;
      end else if (arm) begin
        commit_valid_q <= commit_kind_q != COMMIT_DISABLE;
        commit_armed_q <= commit_kind_q != COMMIT_DISABLE;
      end else if (take) begin
        commit_valid_q <= 1'b0;
        commit_armed_q <= 1'b0;
      end

      if (boundary) begin
        enabled_q <= schedule;
      end

      if (immediate) begin
        commit_block_q <= next_block_q;
      end else if (arm && commit_kind_q == COMMIT_DISABLE) begin
        commit_block_q <= end_block_q[31:0];
      end else if (take) begin
        commit_block_q <= block_q[31:0];
      end

      if (take && commit_kind_q == COMMIT_FULL) begin
        generation_q[commit_channel_q] <= generation_q[commit_channel_q] + GEN_W'(1);
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (accept) begin
      commit_channel_q <= host_trk_commit.channel;
      commit_kind_q    <= host_trk_commit.kind;
      commit_shadow_q  <= host_trk_commit.shadow;
    end
  end

  assign trk_host_status.pending      = commit_valid_q;
  assign trk_host_status.done         = done_q;
  assign trk_host_status.commit_block = commit_block_q;
  assign trk_host_status.enabled      = channel_mask_t'(enabled_q);
  assign sched_prop_enabled           = enabled_q;
  assign sched_commit_dropped         = host_trk_commit.valid && refused;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_take
    assign sched_ctl_take[engine] = take && arb_sched_fetch_engine == 1'(engine);
  end

  assign sched_ctl_kind   = commit_kind_q;
  assign sched_ctl_shadow = commit_shadow_q;

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      start_q      <= 1'b0;
      next_block_q <= '0;
    end else begin
      start_q <= boundary;
      if (block_end_q) begin
        next_block_q <= end_block_q[31:0] + 32'd1;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (boundary) begin
      block_q    <= end_block_q;
      schedule_q <= schedule;
    end
  end

  // Enabled channels are dealt in ascending order, so a channel goes to
  // engine 1 when an odd number of enabled channels lie below it.
  always_comb begin
    logic parity;
    parity = 1'b0;
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      odd_rank[channel] = parity;
      parity            = parity ^ schedule_q[channel];
    end
  end

  assign sched_ctl_start = start_q;
  assign sched_ctl_block = block_q;
  assign sched_ctl_mask[0] = schedule_q & ~odd_rank;
  assign sched_ctl_mask[1] = schedule_q & odd_rank;

  assign trk_tbase_mask.valid = start_q;
  assign trk_tbase_mask.block = block_q;
  assign trk_tbase_mask.channels = channel_mask_t'(schedule_q);

  // ---------------------------------------------------------------------------
  // Loop update store
  // ---------------------------------------------------------------------------
  assign write_entry.generation = loop_trk_update.generation;
  assign write_entry.target = loop_trk_update.target_block[UPDATE_TARGET_W-1:0];
  assign write_entry.carr_freq = loop_trk_update.carr_freq;
  assign write_entry.code_rate = loop_trk_update.code_rate;

  // An update for a disabled channel, or one arriving as its DISABLE takes
  // effect, is dropped, because nothing would fetch it before the channel
  // returns with a new generation.
  assign update_write = loop_trk_update.valid && enabled_q[loop_trk_update.channel] &&
      !(disable_now && loop_trk_update.channel == commit_channel_q);

  // The engines and the propagation never look up in the same cycle, because
  // the engines are stopped while propagation runs.
  assign lookup = arb_sched_fetch_start || prop_sched_lookup;
  assign lookup_channel = prop_sched_lookup ? prop_sched_channel : arb_sched_fetch_channel;

  // An update arriving in the cycle its channel is fetched is taken from the
  // input, because the store returns no defined word on that collision.
  assign bypass = lookup && update_write && loop_trk_update.channel == lookup_channel;

  mnm_ram_2p #(
      .DEPTH(CHANNELS),
      .WIDTH(ENTRY_W)
  ) u_update_ram (
      .clk    (core_clk),
      .rd_en  (lookup && !bypass),
      .rd_addr(lookup_channel[ENTRY_ADDR_W-1:0]),
      .rd_data(ram_rd_data),
      .wr_en  (update_write),
      .wr_addr(loop_trk_update.channel[ENTRY_ADDR_W-1:0]),
      .wr_data(write_entry)
  );

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      info_present_q <= 1'b0;
      info_bypass_q  <= 1'b0;
      info_prop_q    <= 1'b0;
    end else begin
      info_present_q <= lookup && (update_valid_q[lookup_channel] || bypass);
      info_bypass_q  <= bypass;
      info_prop_q    <= prop_sched_lookup;
    end
  end

  always_ff @(posedge core_clk) begin
    if (lookup) begin
      info_channel_q <= lookup_channel;
    end
    if (bypass) begin
      bypass_entry_q <= write_entry;
    end
  end

  // The target is compared in 16 bits, as a signed distance from this block.
  // Propagation takes every update aimed at the stop block or later, as if
  // its target were the stop block.
  assign read_entry = info_bypass_q ? bypass_entry_q : update_entry_t'(ram_rd_data);
  assign reference_block = info_prop_q ? prop_sched_stop_block : block_q[UPDATE_TARGET_W-1:0];
  assign target_distance = read_entry.target - reference_block;
  assign info_generation = generation_q[info_channel_q];
  assign consume = info_present_q &&
      (info_prop_q || target_distance == '0 || target_distance[UPDATE_TARGET_W-1]);

  assign info.generation = info_generation;
  assign info.update_hit = info_present_q && read_entry.generation == info_generation &&
      (info_prop_q ? !target_distance[UPDATE_TARGET_W-1] : target_distance == '0);
  assign info.update_freq = read_entry.carr_freq;
  assign info.update_rate = read_entry.code_rate;
  assign sched_ctl_info = info;
  assign sched_prop_info = info;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      update_valid_q <= '0;
    end else begin
      if (consume) begin
        update_valid_q[info_channel_q] <= 1'b0;
      end
      if (disable_now) begin
        update_valid_q[commit_channel_q] <= 1'b0;
      end
      if (update_write) begin
        update_valid_q[loop_trk_update.channel] <= 1'b1;
      end
    end
  end

  // Only a live update can miss its block. One of an old generation is
  // consumed without effect.
  assign sched_update_late = info_present_q && target_distance[UPDATE_TARGET_W-1] &&
      read_entry.generation == info_generation;
  assign sched_update_overwrite = update_write &&
      update_valid_q[loop_trk_update.channel] &&
      !(consume && info_channel_q == loop_trk_update.channel);

endmodule
