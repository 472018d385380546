// =============================================================================
// tb_loop_post_collide.svh : bit and lock stage collision cases
// =============================================================================

// -----------------------------------------------------------------------------
// POST_CLEAR against the counts
// -----------------------------------------------------------------------------
// With +clear_stall, POST_CLEAR is held high through the stall, so it meets
// the drops of the full record buffer and any refusal or cancellation in the
// same cycles. The clear must win, so every count reads 0 when it falls, and
// the final counts hold only what happened after it.
longint cleared_pushed = 0;
longint cleared_refused = 0;
longint cleared_cancelled = 0;
longint cleared_drops = 0;

task automatic clear_through_stall();
  if (stall && !cfg.count_clear) begin
    cfg.count_clear = 1'b1;
  end else if (!stall && cfg.count_clear) begin
    mnm_tb_pkg::check(
        status.reacq_pushed == 0 && status.reacq_refused == 0 &&
        status.reacq_cancelled == 0 && status.record_drops == 0,
        "counts not held at 0 by POST_CLEAR");
    cfg.count_clear   = 1'b0;
    cleared_pushed    = expected_pushed;
    cleared_refused   = expected_refused;
    cleared_cancelled = expected_cancelled;
    cleared_drops     = expected_drops;
  end
endtask

// -----------------------------------------------------------------------------
// FULL commit against a reacquisition offer
// -----------------------------------------------------------------------------
// With +full_offer, one channel is declared lost with its job refused, and
// its next dump of the same generation meets a FULL commit whose strobe
// comes 0 to 44 cycles after the result. A job offered after the commit
// cycle would carry the G2_INIT of a commit that is no longer the last, so
// the port monitor checks every offer against the last FULL commit
// accepted before it. The dump is handled within 40 cycles of its result.
localparam int unsigned FULL_OFFER_CHANNEL = 13;
localparam int unsigned FULL_OFFER_LAST = 44;
localparam int unsigned FULL_OFFER_WAIT = 60;

longint full_offer_epoch = 1000;

task automatic full_offer_dump(bit first, bit good, int commit_delay, int g2);
  loop_result_t value;
  int           channel;
  channel = FULL_OFFER_CHANNEL;
  value = '0;
  value.valid = 1'b1;
  value.channel = 5'(channel);
  value.generation = 8'(g2_generation[channel]);
  value.first = first;
  value.reacq_enable = 1'b1;
  value.block = block_t'(full_offer_epoch / 64);
  value.position = 6'(full_offer_epoch % 64);
  value.p_i = acc_t'(2000);
  value.code_lock = good;
  value.carr_freq = 32'(full_offer_epoch * 17);
  full_offer_epoch += SAMPLES_PER_CODE;
  blocks_up_to(longint'(value.block));
  model_result(value);

  @(negedge core_clk);
  result = value;
  if (commit_delay == 0) begin
    full_strobe(channel, g2);
  end
  for (int cycle = 1; cycle <= FULL_OFFER_WAIT; cycle++) begin
    @(negedge core_clk);
    result = '0;
    commit = '0;
    if (cycle == commit_delay) begin
      full_strobe(channel, g2);
    end
  end
  @(negedge core_clk);
  commit = '0;
  mnm_tb_pkg::check(status.lost[channel] == model[channel].lost &&
                    status.reacq_pending[channel] == model[channel].pending, $sformatf(
                    "channel %0d lost %0b pending %0b", channel, status.lost[channel],
                    status.reacq_pending[channel]));
endtask

task automatic full_against_offer();
  int  channel;
  int  offers_before;
  int  offered;
  int  quiet;
  channel = FULL_OFFER_CHANNEL;
  full_offer_mode = 1'b1;
  refuse = 1'b1;
  cfg.loss_count = 16'(2);
  offered = 0;
  quiet = 0;
  full_commit(channel, 17);

  for (int delay = 0; delay <= FULL_OFFER_LAST; delay++) begin
    // First dump, then two bad dumps that declare the loss and leave the
    // refused job pending
    full_offer_dump(1'b1, 1'b1, -1, 0);
    full_offer_dump(1'b0, 1'b0, -1, 0);
    full_offer_dump(1'b0, 1'b0, -1, 0);
    mnm_tb_pkg::check(status.reacq_pending[channel] && expected_offers.size() == 0,
                      "no job pending before the commit");

    offers_before = int'(offers_seen);
    full_offer_dump(1'b0, 1'b0, delay, 100 + delay);
    if (offers_seen == offers_before) begin
      quiet++;
      expected_offers.delete();
      mnm_tb_pkg::check(delay < FULL_OFFER_LAST - 2, $sformatf(
                        "no job offered for a dump %0d cycles before the commit", delay));
    end else begin
      offered++;
      mnm_tb_pkg::check(delay > 0, "job offered for a dump that arrived with the commit");
      mnm_tb_pkg::check(offers_seen == offers_before + 1 && expected_offers.size() == 0,
                        "offers of the dump before the commit");
    end
  end

  // The next first dump cancels the last pending job
  full_offer_dump(1'b1, 1'b1, -1, 0);
  repeat (50) @(negedge core_clk);
  mnm_tb_pkg::check(expected_records.size() == 0, $sformatf(
                    "%0d records never arrived", expected_records.size()));
  mnm_tb_pkg::check(status.reacq_refused == 32'(expected_refused) &&
                    status.reacq_cancelled == 32'(expected_cancelled) &&
                    status.reacq_pushed == 0, $sformatf(
                    "REACQ_REFUSED %0d want %0d, REACQ_CANCELLED %0d want %0d",
                    status.reacq_refused, expected_refused, status.reacq_cancelled,
                    expected_cancelled));
  mnm_tb_pkg::check(offered >= 1 && quiet >= 1, $sformatf(
                    "%0d commits after the offer, %0d before", offered, quiet));
  $display("tb_loop_post: FULL commit against the offer, %0d offered before it, %0d not", offered,
           quiet);
endtask
