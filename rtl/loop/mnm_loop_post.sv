// =============================================================================
// mnm_loop_post.sv : bit sync, bits, loss of lock and reacquisition
// =============================================================================

module mnm_loop_post
  import mnm_pkg::*;
  import mnm_loop_post_pkg::*;
(
    input  logic              core_clk,
    input  logic              core_rst_n,
    input  loop_result_t      loop_post_result,
    output bit_state_t        post_loop_bits,
    input  block_mask_t       trk_post_mask,
    output channel_mask_t     post_tbase_sync,
    input  commit_req_t       host_trk_commit,
    input  post_cfg_t         host_post_cfg,
    output post_status_t      post_host_status,
    output record_req_t       post_host_record,
    input  logic              host_post_record_ready,
    output acq_job_req_t      post_acq_job,
    input  logic              acq_post_job_ready,
    input  prop_post_t        loop_post_prop,
    output logic              post_loop_prop_done,
    input  sleep_trk_status_t trk_pwr_sleep,
    input  logic              loop_post_drained,
    output logic              post_loop_idle,
    output logic              post_loop_partial_done
);

  localparam int unsigned ROW_ADDR_W = ROW_WORD_W + CHANNEL_W;
  localparam int unsigned ROW_DEPTH = 1 << ROW_ADDR_W;
  localparam int unsigned DIV_STEP_W = $clog2(PROP_COUNT_W + 2);

  localparam logic [7:0] EVENT_LOSS_LOCK = 8'h04;
  localparam logic [JOB_TAG_W-1:0] REACQ_TAG = 8'h80;
  localparam int unsigned TARGET_W = 16;
  localparam logic [TARGET_W-1:0] UPDATE_DELAY = TARGET_W'(10);

  typedef enum logic [2:0] {
    POST_IDLE,
    POST_READ,
    POST_SETTLE,
    POST_ADVANCE,
    POST_APPLY,
    POST_WRITE,
    POST_SKIP
  } post_state_e;

  // Sequencer
  post_state_e                      state_q;
  logic                             prop_mode_q;
  logic                             partial_mode_q;
  channel_t                         channel_q;
  logic          [PROP_COUNT_W-1:0] epochs_q;
  loop_result_t                     result_q;
  logic          [  ROW_WORD_W-1:0] word_q;
  logic                             read_back_q;
  logic          [  ROW_WORD_W-1:0] read_word_q;
  row_t                             row_q;
  row_t                             row_write_q;
  logic          [       ROW_W-1:0] row_read_bits;
  logic          [       ROW_W-1:0] row_write_bits;
  logic                             ram_rd_en;
  logic                             ram_wr_en;
  logic          [  ROW_ADDR_W-1:0] ram_rd_addr;
  logic          [  ROW_ADDR_W-1:0] ram_wr_addr;
  logic          [            31:0] ram_rd_data;
  logic          [            31:0] ram_wr_data;
  logic                             idle;
  logic                             apply;
  logic                             apply_dump;
  logic                             apply_result;
  logic                             apply_prop;
  logic                             apply_partial;
  logic                             prop_skip;
  logic                             prop_done_q;
  logic                             out_idle;

  // Channel flags
  channel_mask_t                    live_q;
  channel_mask_t                    synced_q;
  channel_mask_t                    lost_q;
  channel_mask_t                    pending_q;
  channel_mask_t                    sbas_q;
  logic          [ BIT_PHASE_W-1:0] phase_q         [NUM_CHANNELS];
  logic          [      CHIP_W-1:0] g2_init_q       [NUM_CHANNELS];
  logic          [       GEN_W-1:0] g2_generation_q [NUM_CHANNELS];
  channel_mask_t                    sync_due_q;
  block_t                           mask_block_q;
  channel_mask_t                    sync_value_q;
  logic          [    TARGET_W-1:0] sync_target_q   [NUM_CHANNELS];
  channel_mask_t                    sync_status_q;
  channel_mask_t                    stale_q;
  channel_mask_t                    filling_q;
  logic                             partial_made_q;
  logic                             partial_due;
  logic                             partial_start;
  channel_t                         partial_channel;
  logic                             disable_accept;
  logic                             full_accept;
  channel_mask_t                    closed_q;
  channel_mask_t                    reopened_q;
  logic                             shut;

  // Row update
  channel_t                         channel;
  logic                             sbas;
  logic                             new_generation;
  logic                             was_synced;
  logic          [ BIT_PHASE_W-1:0] period_last;
  logic          [ BIT_PHASE_W-1:0] index_next;
  logic                             sign_now;
  epoch_t                           epoch_now;
  histogram_t                       histogram;
  histogram_t                       histogram_next;
  bit_fill_t                        fill;
  bit_fill_t                        fill_next;
  hist_t                            bin_count;
  logic                             sign_change;
  logic          [      HIST_W-1:0] margin;
  logic                             sync_now;
  logic                             discard_now;
  logic                             bit_done;
  logic                             record_done;
  logic          [      PACK_W-1:0] packed_next;
  logic          [ BIT_PHASE_W-1:0] stored_index;
  logic          [ BIT_PHASE_W-1:0] next_phase;
  logic          [      LOSS_W-1:0] loss_previous;
  logic          [      LOSS_W-1:0] loss_next;
  logic                             bad;
  logic                             cn0_known;
  logic                             declare;
  logic                             reacq_now;
  logic                             reacq_made;
  logic                             pending_kept;
  logic                             pending_next;
  logic                             cancel;
  logic                             offer;
  row_t                             row_next;
  record_t                          bits_record;
  record_t                          partial_record;
  row_t                             row_partial;
  record_t                          event_record;
  acq_job_t                         job;
  logic                             job_taken;
  channel_t                         job_channel;
  logic          [            31:0] reacq_pushed;
  logic          [            31:0] reacq_refused;
  logic          [            31:0] reacq_cancelled;
  logic          [            31:0] record_drops;
  logic                             loss_event;

  // Advance over a sleep
  logic          [ BIT_PHASE_W-1:0] first_index;
  logic          [            31:0] bits_passed;
  logic          [  DIV_STEP_W-1:0] div_step_q;
  logic          [ BIT_PHASE_W-1:0] period;
  logic          [            31:0] last_bit;
  bit_fill_t                        fill_prop;
  row_t                             row_prop;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  // Every result reads its channel row, updates it in one cycle and writes it
  // back, 19 cycles in all, so results 32 cycles apart never wait. A
  // propagation divides between the read and the update.
  assign prop_skip = loop_post_prop.valid && !live_q[loop_post_prop.channel];

  // Partial records at sleep entry wait until the loop has passed on every
  // dump made before the stop block
  assign partial_due = trk_pwr_sleep.held && !partial_made_q;
  assign partial_start = idle && partial_due && loop_post_drained && filling_q != '0 &&
      !loop_post_result.valid && !loop_post_prop.valid;

  always_comb begin
    partial_channel = '0;
    for (int index = NUM_CHANNELS - 1; index >= 0; index--) begin
      if (filling_q[index]) begin
        partial_channel = channel_t'(index);
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state_q        <= POST_IDLE;
      word_q         <= '0;
      prop_mode_q    <= 1'b0;
      partial_mode_q <= 1'b0;
      div_step_q     <= '0;
    end else begin
      unique case (state_q)
        POST_IDLE: begin
          word_q     <= '0;
          div_step_q <= '0;
          if (loop_post_result.valid) begin
            state_q        <= POST_READ;
            prop_mode_q    <= 1'b0;
            partial_mode_q <= 1'b0;
          end else if (prop_skip) begin
            state_q <= POST_SKIP;
          end else if (loop_post_prop.valid) begin
            state_q        <= POST_READ;
            prop_mode_q    <= 1'b1;
            partial_mode_q <= 1'b0;
          end else if (partial_start) begin
            state_q        <= POST_READ;
            prop_mode_q    <= 1'b0;
            partial_mode_q <= 1'b1;
          end
        end
        POST_READ: begin
          word_q <= word_q + ROW_WORD_W'(1);
          if (word_q == ROW_WORD_W'(ROW_WORDS - 1)) begin
            state_q <= POST_SETTLE;
          end
        end
        POST_SETTLE: state_q <= prop_mode_q ? POST_ADVANCE : POST_APPLY;
        POST_ADVANCE: begin
          div_step_q <= div_step_q + DIV_STEP_W'(1);
          if (div_step_q == DIV_STEP_W'(PROP_COUNT_W)) begin
            state_q <= POST_APPLY;
          end
        end
        POST_APPLY: begin
          state_q <= POST_WRITE;
          word_q  <= '0;
        end
        POST_WRITE: begin
          word_q <= word_q + ROW_WORD_W'(1);
          if (word_q == ROW_WORD_W'(ROW_WORDS - 1)) begin
            state_q <= POST_IDLE;
          end
        end
        POST_SKIP: state_q <= POST_IDLE;
        default: state_q <= POST_IDLE;
      endcase
    end
  end

  assign idle = state_q == POST_IDLE;

  always_ff @(posedge core_clk) begin
    if (idle && loop_post_result.valid) begin
      result_q <= loop_post_result;
    end
  end

  always_ff @(posedge core_clk) begin
    if (idle && loop_post_result.valid) begin
      channel_q <= loop_post_result.channel;
    end else if (idle && loop_post_prop.valid) begin
      channel_q <= loop_post_prop.channel;
      epochs_q  <= loop_post_prop.epochs;
    end else if (partial_start) begin
      channel_q <= partial_channel;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      prop_done_q <= 1'b0;
    end else begin
      prop_done_q <= state_q == POST_SKIP ||
          (state_q == POST_WRITE && prop_mode_q && word_q == ROW_WORD_W'(ROW_WORDS - 1));
    end
  end

  assign post_loop_prop_done = prop_done_q;

  // Row RAM
  assign ram_rd_en = state_q == POST_READ;
  assign ram_rd_addr = {word_q, channel_q};
  assign ram_wr_en = state_q == POST_WRITE;
  assign ram_wr_addr = {word_q, channel_q};
  assign row_write_bits = row_write_q;
  assign ram_wr_data = row_write_bits[32*word_q+:32];

  mnm_ram_2p #(
      .DEPTH(ROW_DEPTH),
      .WIDTH(32)
  ) u_row_ram (
      .clk    (core_clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      read_back_q <= 1'b0;
    end else begin
      read_back_q <= ram_rd_en;
    end
  end

  always_ff @(posedge core_clk) begin
    if (ram_rd_en) begin
      read_word_q <= word_q;
    end
  end

  always_comb begin
    row_read_bits = row_q;
    if (read_back_q) begin
      row_read_bits[32*read_word_q+:32] = ram_rd_data;
    end
  end

  always_ff @(posedge core_clk) begin
    if (read_back_q) begin
      row_q <= row_t'(row_read_bits);
    end
  end

  assign apply = state_q == POST_APPLY;
  assign apply_dump = apply && !prop_mode_q && !partial_mode_q;
  assign apply_result = apply_dump && !shut;
  assign apply_prop = apply && prop_mode_q;
  assign apply_partial = apply && partial_mode_q && !shut;

  // ---------------------------------------------------------------------------
  // Disabled channels
  // ---------------------------------------------------------------------------
  // A DISABLE drops the bit state at once. Dumps still in flight, of the
  // disabled generation or older, are ignored up to the first dump of a
  // generation whose FULL commit came after the DISABLE. A DISABLE taken in
  // the cycle of an update ignores that update too.
  assign disable_accept = host_trk_commit.valid && host_trk_commit.kind == COMMIT_DISABLE;
  assign full_accept = host_trk_commit.valid && host_trk_commit.kind == COMMIT_FULL;
  assign shut = (disable_accept && host_trk_commit.channel == channel) || (closed_q[channel] &&
      (partial_mode_q || !reopened_q[channel] || result_q.generation != g2_generation_q[channel]));

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      closed_q   <= '0;
      reopened_q <= '0;
    end else begin
      if (apply_result) begin
        closed_q[channel]   <= 1'b0;
        reopened_q[channel] <= 1'b0;
      end
      if (full_accept) begin
        reopened_q[host_trk_commit.channel] <= 1'b1;
      end
      if (disable_accept) begin
        closed_q[host_trk_commit.channel]   <= 1'b1;
        reopened_q[host_trk_commit.channel] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row update
  // ---------------------------------------------------------------------------
  assign channel = channel_q;
  assign sbas = prop_mode_q || partial_mode_q ? sbas_q[channel] : result_q.sbas;
  assign new_generation = result_q.first || !live_q[channel] ||
      row_q.generation != result_q.generation;
  assign was_synced = synced_q[channel] && !new_generation;
  assign period_last = sbas ? SBAS_LAST : GPS_LAST;
  assign index_next = new_generation || row_q.index >= period_last ? '0 :
      row_q.index + BIT_PHASE_W'(1);
  assign sign_now = result_q.p_i[ACC_W-1];
  assign epoch_now = {result_q.block, result_q.position};
  assign histogram = histogram_t'(row_q.phase_data);
  assign fill = bit_fill_t'(row_q.phase_data);

  // Histogram and leader. The first dump after a sleep is no neighbour of
  // the dump before it, so it counts no transition.
  assign sign_change = !new_generation && !was_synced && !row_q.gap &&
      sign_now != row_q.last_sign &&
      (!host_post_cfg.bsync_plock_req || result_q.phase_lock);
  assign bin_count = histogram.counts[index_next] == '1 ? histogram.counts[index_next] :
      histogram.counts[index_next] + HIST_W'(1);
  assign margin = host_post_cfg.bsync_margin == '0 ? HIST_W'(1) : host_post_cfg.bsync_margin;

  always_comb begin
    histogram_next = new_generation ? '0 : histogram;
    if (sign_change) begin
      histogram_next.counts[index_next] = bin_count;
      if (index_next == histogram.leader) begin
        histogram_next.leader_count = bin_count;
      end else if (bin_count > histogram.leader_count) begin
        histogram_next.leader       = index_next;
        histogram_next.leader_count = bin_count;
        histogram_next.runner_count = histogram.leader_count;
      end else if (bin_count > histogram.runner_count) begin
        histogram_next.runner_count = bin_count;
      end
    end
  end

  assign sync_now = sign_change && histogram_next.leader_count >= host_post_cfg.bsync_count &&
      histogram_next.leader_count - histogram_next.runner_count >= margin;

  // Bits and BITS records
  mnm_loop_post_bits u_bits (
      .row              (row_q),
      .was_synced       (was_synced),
      .sync_now         (sync_now),
      .index_next       (index_next),
      .period_last      (period_last),
      .result_sum       (result_q.p_i),
      .result_generation(result_q.generation),
      .result_sbas      (result_q.sbas),
      .channel          (channel),
      .channel_sbas     (sbas_q[channel]),
      .fill_next        (fill_next),
      .packed_next      (packed_next),
      .discard_now      (discard_now),
      .bit_done         (bit_done),
      .record_done      (record_done),
      .bits_record      (bits_record),
      .partial_record   (partial_record)
  );

  assign stored_index = sync_now ? '0 : index_next;
  assign next_phase = stored_index >= period_last ? '0 : stored_index + BIT_PHASE_W'(1);

  // Loss of lock
  assign loss_previous = new_generation ? '0 : row_q.loss_count;
  assign cn0_known = result_q.cn0_valid || (!new_generation && row_q.cn0_known);
  assign bad = !result_q.code_lock || (cn0_known && result_q.cn0 < host_post_cfg.loss_cn0_min);
  assign declare = !result_q.host_loop && bad && host_post_cfg.loss_count != '0 &&
      {1'b0, loss_previous} + (LOSS_W + 1)'(1) == {1'b0, host_post_cfg.loss_count};
  assign reacq_now = declare && result_q.reacq_enable;

  always_comb begin
    loss_next = '0;
    if (!result_q.host_loop && bad) begin
      loss_next = loss_previous == '1 ? loss_previous : loss_previous + LOSS_W'(1);
    end
  end

  // Reacquisition. A declaration while the channel's job is still pending
  // makes no second job, so its record leaves REACQ at 0. The offer goes out
  // in the next cycle, so a FULL commit of the channel in this cycle already
  // makes the dump's generation old.
  assign cancel = new_generation && pending_q[channel];
  assign pending_kept = pending_q[channel] && !new_generation;
  assign pending_next = reacq_now || pending_kept;
  assign reacq_made = reacq_now && !pending_kept;
  assign offer = pending_next && g2_generation_q[channel] == result_q.generation &&
      !(full_accept && host_trk_commit.channel == channel);

  always_comb begin
    row_next = row_q;
    row_next.spare = '0;
    row_next.gap = 1'b0;
    row_next.discard = discard_now && !bit_done;
    row_next.packed_count = packed_next;
    row_next.generation = result_q.generation;
    row_next.index = stored_index;
    row_next.last_sign = sign_now;
    row_next.last_epoch = epoch_now;
    row_next.loss_count = loss_next;
    row_next.cn0_known = cn0_known;
    row_next.phase_data   = (was_synced || sync_now) ? PHASE_DATA_W'(fill_next) :
        PHASE_DATA_W'(histogram_next);
  end

  // ---------------------------------------------------------------------------
  // Advance over a sleep
  // ---------------------------------------------------------------------------
  assign period = sbas ? SBAS_LAST + BIT_PHASE_W'(1) : GPS_LAST + BIT_PHASE_W'(1);

  mnm_loop_post_advance u_advance (
      .core_clk   (core_clk),
      .load       (state_q == POST_SETTLE),
      .step       (state_q == POST_ADVANCE),
      .epochs     (epochs_q),
      .index      (row_q.index),
      .period     (period),
      .first_index(first_index),
      .bits_passed(bits_passed)
  );

  // The bit number field names the bit of the channel's next dump, which is
  // one past the bit of the last dump when that dump completed it
  assign last_bit = row_q.index == period_last ? fill.number - 32'd1 : fill.number;

  always_comb begin
    fill_prop        = fill;
    fill_prop.number = last_bit + bits_passed;
    fill_prop.buffer = '0;
  end

  always_comb begin
    row_prop              = row_q;
    row_prop.spare        = '0;
    row_prop.gap          = 1'b1;
    row_prop.index        = first_index == '0 ? period_last : first_index - BIT_PHASE_W'(1);
    row_prop.discard      = synced_q[channel];
    row_prop.packed_count = '0;
    if (synced_q[channel]) begin
      row_prop.phase_data = PHASE_DATA_W'(fill_prop);
    end
  end

  // ---------------------------------------------------------------------------
  // Partial record at sleep entry
  // ---------------------------------------------------------------------------
  // The record being filled is empty once its partial record is made
  always_comb begin
    row_partial              = row_q;
    row_partial.spare        = '0;
    row_partial.packed_count = '0;
  end

  always_ff @(posedge core_clk) begin
    if (apply) begin
      if (prop_mode_q) begin
        row_write_q <= row_prop;
      end else if (partial_mode_q) begin
        row_write_q <= row_partial;
      end else begin
        row_write_q <= row_next;
      end
    end
  end

  // Channels whose record being filled holds a whole bit, and the partial
  // records of the stop in force
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      filling_q      <= '0;
      partial_made_q <= 1'b0;
    end else begin
      if (apply_result) begin
        filling_q[channel] <= packed_next != '0;
      end
      if (apply_prop || apply_partial) begin
        filling_q[channel] <= 1'b0;
      end
      if (disable_accept) begin
        filling_q[host_trk_commit.channel] <= 1'b0;
      end
      if (!trk_pwr_sleep.held) begin
        partial_made_q <= 1'b0;
      end else if (partial_due && loop_post_drained && idle && filling_q == '0) begin
        partial_made_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Channel flags
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      live_q    <= '0;
      synced_q  <= '0;
      lost_q    <= '0;
      pending_q <= '0;
      sbas_q    <= '0;
      for (int unsigned index = 0; index < NUM_CHANNELS; index++) begin
        phase_q[index] <= '0;
      end
    end else begin
      if (apply_result) begin
        live_q[channel]    <= 1'b1;
        synced_q[channel]  <= was_synced || sync_now;
        phase_q[channel]   <= (was_synced || sync_now) ? next_phase : '0;
        lost_q[channel]    <= declare || (lost_q[channel] && !new_generation && bad);
        pending_q[channel] <= pending_next;
        sbas_q[channel]    <= result_q.sbas;
      end
      if (apply_prop) begin
        phase_q[channel] <= synced_q[channel] ? first_index : '0;
      end
      if (job_taken) begin
        pending_q[job_channel] <= 1'b0;
      end
      if (disable_accept) begin
        live_q[host_trk_commit.channel]   <= 1'b0;
        synced_q[host_trk_commit.channel] <= 1'b0;
        phase_q[host_trk_commit.channel]  <= '0;
      end
    end
  end

  // G2 state and generation of the last accepted FULL commit per channel
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int unsigned index = 0; index < NUM_CHANNELS; index++) begin
        g2_generation_q[index] <= '0;
      end
    end else if (full_accept) begin
      g2_generation_q[host_trk_commit.channel] <= g2_generation_q[host_trk_commit.channel] +
          GEN_W'(1);
    end
  end

  always_ff @(posedge core_clk) begin
    if (full_accept) begin
      g2_init_q[host_trk_commit.channel] <= host_trk_commit.shadow.g2_init;
    end
  end

  // Block still ahead of the target, as a 16-bit signed distance
  function automatic logic before_target(logic [TARGET_W-1:0] block, logic [TARGET_W-1:0] target);
    logic [TARGET_W-1:0] distance;
    distance = block - target;
    return distance[TARGET_W-1];
  endfunction

  // Sync flag for the MEAS records, taken at the start of block k_e + D as
  // the loop takes its lock flags. A flag still waiting at a sleep is taken
  // at the first block start after it, as in the loop, since blocks start
  // one after another except across a sleep. An ignored dump gives a flag
  // of 0, because the loop still takes its lock flags.
  logic after_sleep;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      mask_block_q <= '0;
    end else if (trk_post_mask.valid) begin
      mask_block_q <= trk_post_mask.block;
    end
  end

  assign after_sleep = trk_post_mask.block != mask_block_q + 1'b1;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sync_due_q    <= '0;
      sync_value_q  <= '0;
      sync_status_q <= '0;
    end else begin
      for (int unsigned index = 0; index < NUM_CHANNELS; index++) begin
        if (trk_post_mask.valid && sync_due_q[index] && (after_sleep || !before_target(
                trk_post_mask.block[TARGET_W-1:0], sync_target_q[index]
            ))) begin
          sync_status_q[index] <= sync_value_q[index];
          sync_due_q[index]    <= 1'b0;
        end
      end
      if (apply_dump) begin
        sync_due_q[channel]   <= 1'b1;
        sync_value_q[channel] <= !shut && (was_synced || sync_now);
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (apply_dump) begin
      sync_target_q[channel] <= result_q.block[TARGET_W-1:0] + UPDATE_DELAY;
    end
  end

  assign post_tbase_sync = sync_status_q;

  // The loop sees no bit sync from an accepted FULL commit until the first
  // result of the new generation, because the first dump of that generation
  // would otherwise meet the flags of the old one.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      stale_q <= '0;
    end else begin
      if (apply_result && result_q.generation == g2_generation_q[channel]) begin
        stale_q[channel] <= 1'b0;
      end
      if (full_accept) begin
        stale_q[host_trk_commit.channel] <= 1'b1;
      end
    end
  end

  assign post_loop_bits.synced = synced_q & ~stale_q;
  for (genvar index = 0; index < NUM_CHANNELS; index++) begin : g_phase
    assign post_loop_bits.phase[index] = stale_q[index] ? '0 : phase_q[index];
  end

  // ---------------------------------------------------------------------------
  // Records and job
  // ---------------------------------------------------------------------------
  always_comb begin
    event_record = '0;
    event_record[31:0] = {8'h00, result_q.generation, 3'b000, result_q.channel, REC_EVENT};
    event_record[63:32] = 32'(EVENT_LOSS_LOCK);
    event_record[111:64] = {epoch_now, 2'b00};
    event_record[159:128] = {13'd0, reacq_made, result_q.phase_lock, cn0_known, result_q.cn0};
  end

  always_comb begin
    job.g2_init            = g2_init_q[channel];
    job.tag                = REACQ_TAG | JOB_TAG_W'(channel);
    job.doppler_centre     = {result_q.carr_freq[NCO_W-2:0], 1'b0};
    job.doppler_step       = host_post_cfg.reacq_step;
    job.bin_count          = host_post_cfg.reacq_bins;
    job.segment_length     = host_post_cfg.reacq_segment_length;
    job.segment_count      = host_post_cfg.reacq_segment_count;
    job.checkpoint_spacing = host_post_cfg.reacq_checkpoint;
    job.energy_shift       = host_post_cfg.reacq_energy_shift;
    job.mode               = ACQ_MODE_EXHAUSTIVE;
    job.fresh_capture      = 1'b1;
    job.threshold_coarse   = host_post_cfg.reacq_threshold_coarse;
    job.threshold_fine     = host_post_cfg.reacq_threshold_fine;
    job.fold_ratio         = '0;
  end

  mnm_loop_post_out u_out (
      .core_clk              (core_clk),
      .core_rst_n            (core_rst_n),
      .count_clear           (host_post_cfg.count_clear),
      .apply                 (apply_result || apply_partial),
      .bits_due              (apply_partial || record_done),
      .bits_record           (apply_partial ? partial_record : bits_record),
      .event_due             (declare && !partial_mode_q),
      .event_record          (event_record),
      .offer                 (offer && !partial_mode_q),
      .job                   (job),
      .channel               (channel),
      .cancel                (cancel && !partial_mode_q),
      .post_host_record      (post_host_record),
      .host_post_record_ready(host_post_record_ready),
      .post_acq_job          (post_acq_job),
      .acq_post_job_ready    (acq_post_job_ready),
      .job_taken             (job_taken),
      .job_channel           (job_channel),
      .reacq_pushed          (reacq_pushed),
      .reacq_refused         (reacq_refused),
      .reacq_cancelled       (reacq_cancelled),
      .record_drops          (record_drops),
      .loss_event            (loss_event),
      .idle                  (out_idle)
  );

  // The mask channels and the quadrature sum are not needed
  logic unused_result;
  assign unused_result = ^{
    result_q.valid, result_q.p_q, trk_post_mask.channels, trk_pwr_sleep.stop_block, trk_pwr_sleep.done
  };

  always_comb begin
    post_host_status.synced          = synced_q;
    post_host_status.lost            = lost_q;
    post_host_status.reacq_pending   = pending_q;
    post_host_status.reacq_pushed    = reacq_pushed;
    post_host_status.reacq_refused   = reacq_refused;
    post_host_status.reacq_cancelled = reacq_cancelled;
    post_host_status.record_drops    = record_drops;
    post_host_status.loss_event      = loss_event;
  end

  // Held is combined with these in the loop unit, so both stay flop-driven
  assign post_loop_idle         = idle && out_idle;
  assign post_loop_partial_done = partial_made_q;

endmodule
