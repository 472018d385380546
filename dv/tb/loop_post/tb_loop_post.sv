// =============================================================================
// tb_loop_post.sv : bit and lock stage unit testbench
// =============================================================================

module tb_loop_post;

  import mnm_pkg::*;

  localparam int unsigned USED = 8;
  localparam int unsigned OUTBOX_DEPTH = 4;
  localparam int unsigned MIN_SPACING = 32;
  localparam int unsigned OFFER_WINDOW = 20;
  localparam int unsigned CN0_GOOD = 40 * 256;
  localparam int unsigned CN0_POOR = 20 * 256;
  localparam int unsigned SAMPLES_PER_CODE = 4092;
  localparam int unsigned SLEEP_SPACING = 900;
  localparam int unsigned EARLY_SLEEPS = 10;
  localparam int unsigned EARLY_SPACING = 16;
  localparam longint LONG_SLEEP = 40000;
  localparam int unsigned PROP_LIMIT = 64;
  // Largest epoch count of a propagation, floor((1022 + 2^32 - 1) / 1023)
  localparam longint MAX_EPOCHS = 4198405;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic              core_clk = 1'b0;
  logic              core_rst_n = 1'b0;
  loop_result_t      result;
  bit_state_t        bits;
  block_mask_t       mask;
  channel_mask_t     meas_sync;
  commit_req_t       commit;
  post_cfg_t         cfg;
  post_status_t      status;
  record_req_t       record;
  logic              record_ready;
  acq_job_req_t      job;
  logic              job_ready;
  prop_post_t        prop;
  logic              prop_done;
  logic              stage_idle;
  logic              partial_done;
  logic              post_idle;
  sleep_trk_status_t held = '0;
  logic              drained = 1'b1;

  always #5 core_clk = !core_clk;

  mnm_tb_watchdog u_watchdog (
      .clk   (core_clk),
      .enable(1'b1)
  );

  mnm_loop_post u_dut (
      .core_clk              (core_clk),
      .core_rst_n            (core_rst_n),
      .loop_post_result      (result),
      .post_loop_bits        (bits),
      .trk_post_mask         (mask),
      .post_tbase_sync       (meas_sync),
      .host_trk_commit       (commit),
      .host_post_cfg         (cfg),
      .post_host_status      (status),
      .post_host_record      (record),
      .host_post_record_ready(record_ready),
      .post_acq_job          (job),
      .acq_post_job_ready    (job_ready),
      .loop_post_prop        (prop),
      .post_loop_prop_done   (prop_done),
      .trk_pwr_sleep         (held),
      .loop_post_drained     (drained),
      .post_loop_idle        (stage_idle),
      .post_loop_partial_done(partial_done)
  );

  // Stage part of the loop idle, as the loop unit combines it
  assign post_idle = stage_idle && (!held.held || partial_done);

  // ---------------------------------------------------------------------------
  // Reference model of the specification
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          live;
    int          generation;
    longint      m;
    int          hist[20];
    bit          synced;
    int          leader;
    longint      sync_m;
    longint      pack_base;
    int          packed_bits;
    bit          gap;
    longint      total;
    logic [31:0] buffer;
    longint      first_time;
    longint      last_time;
    bit          last_sign;
    int          loss;
    bit          cn0_known;
    bit          lost;
    bit          pending;
    bit          closed;
    bit          reopened;
  } channel_model_t;

  typedef struct {
    ring_e   ring;
    record_t record;
  } expected_record_t;

  typedef struct {
    int       channel;
    acq_job_t job;
  } expected_offer_t;

  channel_model_t   model                   [NUM_CHANNELS];
  bit               sync_due                [NUM_CHANNELS];
  bit               sync_value              [NUM_CHANNELS];
  longint           sync_target             [NUM_CHANNELS];
  bit               sync_status             [NUM_CHANNELS];
  bit               stale                   [NUM_CHANNELS];
  int               g2_init                 [NUM_CHANNELS];
  int               g2_generation           [NUM_CHANNELS];
  expected_record_t expected_records        [           $];
  expected_offer_t  expected_offers         [           $];
  longint           expected_pushed = 0;
  longint           expected_refused = 0;
  longint           expected_cancelled = 0;
  longint           expected_drops = 0;
  longint           expected_events = 0;
  longint           seen_events = 0;
  longint           bits_records = 0;
  longint           loss_records = 0;
  longint           syncs = 0;
  longint           offers_seen = 0;
  longint           records_after_sleep = 0;
  longint           partial_records = 0;
  longint           partial_one = 0;
  longint           partial_full = 0;
  longint           partial_empty = 0;
  longint           partial_sbas = 0;
  longint           partial_drops = 0;
  longint           second_sleeps = 0;
  longint           cancelled_stops = 0;
  longint           sleeps = 0;
  longint           restart_sleeps = 0;
  longint           propagations = 0;
  int               prop_worst = 0;
  longint           disables = 0;
  longint           disabled_filling = 0;
  longint           ignored_dumps = 0;
  longint           ignored_stale = 0;
  longint           disabled_sleeps = 0;
  longint           off_waiting_sleeps = 0;
  longint           bits_with_loss = 0;
  longint           pending_losses = 0;
  bit               stall = 1'b0;
  bit               refuse = 1'b0;
  bit               full_offer_mode = 1'b0;
  logic [CHIP_W-1:0] accepted_g2             [NUM_CHANNELS];

  function automatic void expect_record(ring_e ring, record_t value);
    if (expected_records.size() >= OUTBOX_DEPTH && stall) begin
      expected_drops++;
    end else begin
      mnm_tb_pkg::check(expected_records.size() < OUTBOX_DEPTH,
                        "outbox would overflow outside a stall, the stimulus is too fast");
      expected_records.push_back('{ring: ring, record: value});
    end
  endfunction

  function automatic longint time_of(loop_result_t value);
    return (longint'(value.block) * 64 + longint'(value.position)) * 4;
  endfunction

  function automatic void model_result(loop_result_t value);
    int      channel;
    int      period;
    bit      fresh;
    bit      sign;
    bit      bad;
    bit      declare;
    int      previous;
    int      bin;
    int      top;
    int      top_index;
    int      second;
    int      margin;
    int      phase;
    bit      made_bits;
    record_t out;
    channel = value.channel;
    period  = value.sbas ? 2 : 20;

    // After a DISABLE the stage ignores the channel's dumps up to the first
    // dump of a generation whose FULL commit came later. An ignored dump
    // still gives a MEAS sync flag of 0.
    if (model[channel].closed) begin
      if (model[channel].reopened && int'(value.generation) == g2_generation[channel]) begin
        model[channel].closed   = 1'b0;
        model[channel].reopened = 1'b0;
      end else begin
        ignored_dumps++;
        ignored_stale += longint'(model[channel].reopened);
        sync_due[channel]    = 1'b1;
        sync_value[channel]  = 1'b0;
        sync_target[channel] = longint'(value.block) + 10;
        return;
      end
    end

    fresh     = value.first || !model[channel].live || model[channel].generation != value.generation;
    sign      = value.p_i < 0;
    made_bits = 1'b0;

    if (fresh) begin
      if (model[channel].pending) begin
        expected_cancelled++;
      end
      model[channel].gap       = 1'b0;
      model[channel].m         = 0;
      model[channel].hist      = '{default: 0};
      model[channel].synced    = 1'b0;
      model[channel].loss      = 0;
      model[channel].cn0_known = 1'b0;
      model[channel].lost      = 1'b0;
      model[channel].pending   = 1'b0;
    end else begin
      model[channel].m++;
    end

    // Bit synchronization and bits. Bit numbers count code periods from the
    // synchronizing dump, and records pack 32 bits from pack_base on.
    if (!fresh && !model[channel].synced && !model[channel].gap &&
        sign != model[channel].last_sign && (!cfg.bsync_plock_req || value.phase_lock)) begin
      bin = int'(model[channel].m % period);
      if (model[channel].hist[bin] < 63) begin
        model[channel].hist[bin]++;
      end
      top = -1;
      top_index = 0;
      for (int index = 0; index < period; index++) begin
        if (model[channel].hist[index] > top) begin
          top       = model[channel].hist[index];
          top_index = index;
        end
      end
      second = 0;
      for (int index = 0; index < period; index++) begin
        if (index != top_index && model[channel].hist[index] > second) begin
          second = model[channel].hist[index];
        end
      end
      margin = cfg.bsync_margin == 0 ? 1 : int'(cfg.bsync_margin);
      if (top >= int'(cfg.bsync_count) && top - second >= margin) begin
        mnm_tb_pkg::check(top_index == bin, "leading bin is not the incremented one");
        model[channel].synced      = 1'b1;
        model[channel].leader      = bin;
        model[channel].total       = value.p_i;
        model[channel].sync_m      = model[channel].m;
        model[channel].pack_base   = 0;
        model[channel].packed_bits = 0;
        model[channel].first_time  = model[channel].last_time;
        syncs++;
      end
    end else if (!fresh && model[channel].synced) begin
      longint number;
      phase  = int'((model[channel].m - model[channel].leader) % period);
      number = (model[channel].m - model[channel].sync_m) / period;
      if (phase == 0) begin
        model[channel].total = value.p_i;
        if (number == model[channel].pack_base) begin
          model[channel].first_time = model[channel].last_time;
        end
      end else begin
        model[channel].total += value.p_i;
      end
      if (phase == period - 1 && number >= model[channel].pack_base) begin
        model[channel].buffer[number-model[channel].pack_base] = model[channel].total < 0;
        model[channel].packed_bits = int'(number - model[channel].pack_base) + 1;
        if (number - model[channel].pack_base == 31) begin
          out = '0;
          out[7:0] = REC_BITS;
          out[12:8] = 5'(channel);
          out[13] = value.sbas;
          out[23:16] = value.generation;
          out[63:32] = 32'(model[channel].pack_base);
          out[95:64] = model[channel].first_time[31:0];
          out[111:96] = model[channel].first_time[47:32];
          out[159:128] = model[channel].buffer;
          out[165:160] = 6'd32;
          expect_record(RING_BITS, out);
          bits_records++;
          made_bits = 1'b1;
          if (model[channel].pack_base % 32 != 0) begin
            records_after_sleep++;
          end
          model[channel].pack_base += 32;
          model[channel].packed_bits = 0;
        end
      end
    end
    model[channel].gap = 1'b0;
    model[channel].last_sign = sign;
    model[channel].last_time = time_of(value);

    // Loss of lock
    model[channel].cn0_known = model[channel].cn0_known || value.cn0_valid;
    bad = !value.code_lock || (model[channel].cn0_known && value.cn0 < cfg.loss_cn0_min);
    declare = 1'b0;
    if (value.host_loop) begin
      model[channel].loss = 0;
    end else begin
      previous = model[channel].loss;
      model[channel].loss = bad ? (previous == 65535 ? previous : previous + 1) : 0;
      declare = bad && cfg.loss_count != 0 && previous + 1 == int'(cfg.loss_count);
    end
    model[channel].lost = declare || (model[channel].lost && bad && !value.host_loop);
    if (declare) begin
      out = '0;
      out[7:0] = REC_EVENT;
      out[12:8] = 5'(channel);
      out[23:16] = value.generation;
      out[63:32] = 32'd4;
      out[95:64] = time_of(value) & 64'hFFFF_FFFF;
      out[111:96] = 16'(time_of(value) >> 32);
      // REACQ is 1 only when this declaration makes the job pending
      out[159:128] = {
        13'd0,
        value.reacq_enable && !model[channel].pending,
        value.phase_lock,
        model[channel].cn0_known,
        value.cn0
      };
      expect_record(RING_MEAS, out);
      expected_events++;
      loss_records++;
      bits_with_loss += longint'(made_bits);
      pending_losses += longint'(model[channel].pending);
      if (value.reacq_enable) begin
        model[channel].pending = 1'b1;
      end
    end

    // Reacquisition offer
    if (model[channel].pending && g2_generation[channel] == int'(value.generation)) begin
      acq_job_t offer;
      offer.g2_init = 10'(g2_init[channel]);
      offer.tag = 8'h80 + 8'(channel);
      offer.doppler_centre = 32'(64'(value.carr_freq) * 2);
      offer.doppler_step = cfg.reacq_step;
      offer.bin_count = cfg.reacq_bins;
      offer.segment_length = cfg.reacq_segment_length;
      offer.segment_count = cfg.reacq_segment_count;
      offer.checkpoint_spacing = cfg.reacq_checkpoint;
      offer.energy_shift = cfg.reacq_energy_shift;
      offer.mode = ACQ_MODE_EXHAUSTIVE;
      offer.fresh_capture = 1'b1;
      offer.threshold_coarse = cfg.reacq_threshold_coarse;
      offer.threshold_fine = cfg.reacq_threshold_fine;
      expected_offers.push_back('{channel: channel, job: offer});
    end

    model[channel].generation = value.generation;
    model[channel].live       = 1'b1;
    if (int'(value.generation) == g2_generation[channel]) begin
      stale[channel] = 1'b0;
    end

    // Flag for the MEAS records, taken at the start of block k_e + D
    sync_due[channel]    = 1'b1;
    sync_value[channel]  = model[channel].synced;
    sync_target[channel] = longint'(value.block) + 10;
  endfunction

  function automatic void model_block_start(longint block);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (sync_due[channel] && block >= sync_target[channel]) begin
        sync_status[channel] = sync_value[channel];
        sync_due[channel]    = 1'b0;
      end
    end
  endfunction

  // Propagation over E epochs. The first dump after wake is number
  // m + E + 2, the bit that contains it is discarded, and the next bit
  // starts a record.
  function automatic void model_propagate(int channel, longint epochs, bit sbas);
    int     period;
    longint first_bit;
    period = sbas ? 2 : 20;
    if (!model[channel].live) begin
      return;
    end
    model[channel].m += epochs + 1;
    model[channel].gap = 1'b1;
    if (model[channel].synced) begin
      first_bit = (model[channel].m + 1 - model[channel].sync_m) / period;
      model[channel].pack_base = first_bit + 1;
      model[channel].packed_bits = 0;
    end
  endfunction

  // Partial BITS records at entry, in ascending channel order. With the
  // record port stalled from an empty outbox, the first four are kept and
  // the rest dropped.
  function automatic void model_partials(bit sbas_of[NUM_CHANNELS], bit full_outbox);
    int      kept;
    record_t out;
    kept = 0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (!model[channel].live || !model[channel].synced) begin
        continue;
      end
      if (model[channel].packed_bits == 0) begin
        partial_empty++;
        continue;
      end
      out = '0;
      out[7:0] = REC_BITS;
      out[12:8] = 5'(channel);
      out[13] = sbas_of[channel];
      out[23:16] = 8'(model[channel].generation);
      out[63:32] = 32'(model[channel].pack_base);
      out[95:64] = model[channel].first_time[31:0];
      out[111:96] = model[channel].first_time[47:32];
      out[159:128] = model[channel].buffer & ~(32'hFFFF_FFFF << model[channel].packed_bits);
      out[165:160] = 6'(model[channel].packed_bits);
      partial_records++;
      partial_one += longint'(model[channel].packed_bits == 1);
      partial_full += longint'(model[channel].packed_bits == 31);
      partial_sbas += longint'(sbas_of[channel]);
      if (full_outbox && kept == OUTBOX_DEPTH) begin
        expected_drops++;
        partial_drops++;
      end else begin
        expected_records.push_back('{ring: RING_BITS, record: out});
        kept++;
      end
      model[channel].pack_base += model[channel].packed_bits;
      model[channel].packed_bits = 0;
    end
  endfunction

  longint mask_block = 0;

  // Block starts up to the block of the next epoch, one every other cycle
  task automatic blocks_up_to(longint block);
    while (mask_block < block) begin
      mask_block++;
      @(negedge core_clk);
      mask = '0;
      mask.valid = 1'b1;
      mask.block = block_t'(mask_block);
      model_block_start(mask_block);
      @(negedge core_clk);
      mask = '0;
    end
  endtask

  function automatic int expected_phase(int channel, bit sbas);
    int period;
    period = sbas ? 2 : 20;
    if (!model[channel].synced || stale[channel]) begin
      return 0;
    end
    return int'((model[channel].m + 1 - model[channel].leader) % period);
  endfunction

  // ---------------------------------------------------------------------------
  // Port monitors
  // ---------------------------------------------------------------------------
  always @(posedge core_clk) begin
    if (core_rst_n && record.valid && record_ready) begin
      if (expected_records.size() == 0) begin
        mnm_tb_pkg::error($sformatf("unexpected record type %0h", record.record[7:0]));
      end else begin
        expected_record_t want;
        want = expected_records.pop_front();
        mnm_tb_pkg::check(record.ring == want.ring && record.record == want.record, $sformatf(
                          "record type %0h channel %0d: got %h on ring %0d, want %h on ring %0d",
                          want.record[7:0],
                          want.record[12:8],
                          record.record,
                          record.ring,
                          want.record,
                          want.ring
                          ));
      end
    end
    if (core_rst_n && job.valid) begin
      offers_seen++;
      if (full_offer_mode) begin
        mnm_tb_pkg::check(job.job.g2_init == accepted_g2[job.job.tag[4:0]], $sformatf(
                          "job of channel %0d offered with G2_INIT %0d after a FULL commit with %0d",
                          job.job.tag[4:0], job.job.g2_init, accepted_g2[job.job.tag[4:0]]));
      end
      if (expected_offers.size() == 0) begin
        mnm_tb_pkg::error($sformatf("unexpected job offer, tag %0h", job.job.tag));
      end else begin
        expected_offer_t want;
        want = expected_offers.pop_front();
        mnm_tb_pkg::check(job.job == want.job, $sformatf(
                          "job of channel %0d: got %p, want %p", want.channel, job.job, want.job));
        if (job_ready) begin
          model[want.channel].pending = 1'b0;
          expected_pushed++;
        end else begin
          expected_refused++;
        end
      end
    end
    if (core_rst_n && status.loss_event) begin
      seen_events++;
    end
    if (core_rst_n && commit.valid && commit.kind == COMMIT_FULL) begin
      accepted_g2[commit.channel] = commit.shadow.g2_init;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  typedef struct {
    int          channel;
    bit          sbas;
    bit          host_loop;
    bit          reacq_enable;
    int          generation;
    bit          first;
    longint      epoch;
    int          bit_edge;
    bit          data;
    int          amplitude;
    int          outage;
    logic [31:0] freq;
  } source_t;

  source_t sources     [USED];
  int      channel_list[USED] = '{0, 3, 5, 8, 11, 16, 20, 23};

  // Channel 23 is disabled for a while and channel 5 meets a BITS record
  // with loss of lock
  localparam int unsigned OFF_SOURCE = 7;
  localparam int unsigned LOSS_SOURCE = 2;
  localparam longint OFF_STEPS = 1000;
  bit     off_planned = 1'b0;
  bit     source_off = 1'b0;
  bit     off_done = 1'b0;
  int     inflight_left = 0;
  int     stale_left = 0;
  longint off_step = 0;

  // Channel 8 is declared lost, makes one good dump and is declared lost
  // again while its first job still waits in a refusing queue
  localparam int unsigned REPEAT_SOURCE = 3;
  int     repeat_phase = 0;

  // Drives the strobe of a FULL commit from this negedge and models it
  function automatic void full_strobe(int channel, int g2);
    commit = '0;
    commit.valid = 1'b1;
    commit.channel = 5'(channel);
    commit.kind = COMMIT_FULL;
    commit.shadow.g2_init = 10'(g2);
    g2_init[channel] = g2;
    g2_generation[channel] = (g2_generation[channel] + 1) & 255;
    stale[channel] = 1'b1;
    if (model[channel].closed) begin
      model[channel].reopened = 1'b1;
    end
  endfunction

  task automatic full_commit(int channel, int g2);
    @(negedge core_clk);
    full_strobe(channel, g2);
    @(negedge core_clk);
    commit = '0;
  endtask

  // A DISABLE discards the histogram, the bit being summed and the record
  // being filled without a record. LOST_STATUS and a pending job are kept.
  task automatic disable_commit(int channel);
    @(negedge core_clk);
    commit = '0;
    commit.valid = 1'b1;
    commit.channel = 5'(channel);
    commit.kind = COMMIT_DISABLE;
    disables++;
    disabled_filling += longint'(model[channel].live && model[channel].synced &&
                                 model[channel].packed_bits != 0 && model[channel].lost &&
                                 model[channel].pending);
    model[channel].closed      = 1'b1;
    model[channel].reopened    = 1'b0;
    model[channel].live        = 1'b0;
    model[channel].synced      = 1'b0;
    model[channel].packed_bits = 0;
    @(negedge core_clk);
    commit = '0;
  endtask

  task automatic start_source(int index);
    int channel;
    channel = sources[index].channel;
    full_commit(channel, 1 + int'($urandom_range(1022)));
    sources[index].generation = g2_generation[channel];
    sources[index].first = 1'b1;
    sources[index].bit_edge = int'($urandom_range(19));
    sources[index].data = 1'($urandom());
    sources[index].amplitude = 1500 + int'($urandom_range(2000));
    sources[index].outage = 0;
    sources[index].freq = $urandom();
  endtask

  function automatic loop_result_t make_result(int index, longint number);
    loop_result_t value;
    int           period;
    int           noise;
    int           level;
    source_t      source;
    source = sources[index];
    period = source.sbas ? 2 : 20;
    if ((number + source.bit_edge) % period == 0 && $urandom_range(1) == 1) begin
      sources[index].data = !source.data;
      source.data = !source.data;
    end
    noise = int'($urandom_range(2 * source.amplitude)) - source.amplitude;
    level = (source.data ? -source.amplitude : source.amplitude) + (noise * 7) / 10;
    value = '0;
    value.valid = 1'b1;
    value.channel = 5'(source.channel);
    value.generation = 8'(source.generation);
    value.first = source.first;
    value.host_loop = source.host_loop;
    value.sbas = source.sbas;
    value.reacq_enable = source.reacq_enable;
    value.block = block_t'(source.epoch / 64);
    value.position = 6'(source.epoch % 64);
    value.p_i = acc_t'(level);
    value.p_q = acc_t'(noise / 3);
    value.phase_lock = $urandom_range(9) != 0;
    value.code_lock = source.outage == 0;
    value.cn0_valid = number % 16 == 15;
    value.cn0 = cn0_t'(source.outage != 0 && $urandom_range(1) == 1 ? CN0_POOR : CN0_GOOD);
    value.carr_freq = source.freq;
    return value;
  endfunction

  task automatic check_state();
    for (int index = 0; index < USED; index++) begin
      int channel;
      channel = sources[index].channel;
      mnm_tb_pkg::check(bits.synced[channel] == (model[channel].synced && !stale[channel]),
                        $sformatf("channel %0d sync flag %0b", channel, bits.synced[channel]));
      mnm_tb_pkg::check(int'(bits.phase[channel]) == expected_phase(channel, sources[index].sbas),
                        $sformatf(
                        "channel %0d bit index %0d, want %0d",
                        channel,
                        bits.phase[channel],
                        expected_phase(
                            channel, sources[index].sbas
                        )
                        ));
      mnm_tb_pkg::check(status.lost[channel] == model[channel].lost, $sformatf(
                        "channel %0d lost flag %0b", channel, status.lost[channel]));
      mnm_tb_pkg::check(status.reacq_pending[channel] == model[channel].pending, $sformatf(
                        "channel %0d pending flag %0b", channel, status.reacq_pending[channel]));
      mnm_tb_pkg::check(status.synced[channel] == model[channel].synced, $sformatf(
                        "channel %0d BSYNC_STATUS bit", channel));
      mnm_tb_pkg::check(meas_sync[channel] == sync_status[channel], $sformatf(
                        "channel %0d MEAS sync flag %0b", channel, meas_sync[channel]));
    end
  endtask

  // Record and job ports answer at random, except during a stall
  always @(negedge core_clk) begin
    record_ready <= !stall && $urandom_range(3) != 0;
    job_ready    <= !refuse && $urandom_range(1) != 0;
  end

  // ---------------------------------------------------------------------------
  // Sleep
  // ---------------------------------------------------------------------------
  longint dumps;
  longint count            [USED];
  int     next_index;
  int     stall_from;
  int     stall_to;
  int     restart_at;
  bit     sleep_due;
  bit     restarted = 1'b0;
  bit     full_due;
  bit     off_sleep_due = 1'b0;
  bit     off_slept = 1'b0;

  function automatic int filling_channels();
    int total;
    total = 0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      total += int'(model[channel].live && model[channel].synced && model[channel].packed_bits != 0);
    end
    return total;
  endfunction

  function automatic bit packed_somewhere(int bits);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (model[channel].live && model[channel].synced && model[channel].packed_bits == bits) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Resume block R past the stop block S, from a few blocks to the largest
  // sample count of a request
  function automatic longint sleep_blocks();
    unique case ($urandom_range(
        7
    ))
      0, 1:    return 9 + longint'($urandom_range(40));
      2, 3:    return 100 + longint'($urandom_range(20000));
      4, 5:    return 33000 + longint'($urandom_range(50000));
      6:       return 1000000 + longint'($urandom_range(1000000));
      default: return (longint'(1) << 26) - 1 - longint'($urandom_range(3));
    endcase
  endfunction

  // A stop cancelled before any block boundary never raises held, so the
  // stage stays idle and makes no record
  task automatic cancelled_stop();
    int waited;
    cancelled_stops++;
    waited = 0;
    while (!post_idle && waited < 500) begin
      @(negedge core_clk);
      waited++;
    end
    repeat (40 + $urandom_range(
        40
    )) begin
      @(negedge core_clk);
      mnm_tb_pkg::check(post_idle, "stage busy without a fixed stop");
    end
  endtask

  // Held rises while the loop still holds dumps, and the stage makes its
  // partial records once drained is high. Idle stays low until every one
  // has left the outbox. A stalled record port from an empty outbox keeps
  // four records and drops the rest.
  task automatic sleep_entry(bit full_outbox);
    bit sbas_of[NUM_CHANNELS];
    int waited;
    sbas_of = '{default: 1'b0};
    for (int index = 0; index < USED; index++) begin
      sbas_of[sources[index].channel] = sources[index].sbas;
    end
    @(negedge core_clk);
    drained = 1'b0;
    held.held = 1'b1;
    stall = full_outbox;
    repeat (2 + $urandom_range(
        20
    )) begin
      @(negedge core_clk);
      mnm_tb_pkg::check(!post_idle, "stage idle before the loop was drained at entry");
    end
    model_partials(sbas_of, full_outbox);
    drained = 1'b1;
    if (full_outbox) begin
      repeat (NUM_CHANNELS * 24) begin
        @(negedge core_clk);
        mnm_tb_pkg::check(!post_idle, "stage idle with records stalled");
      end
      stall = 1'b0;
    end
    waited = 0;
    while (!post_idle && waited < 2000) begin
      @(negedge core_clk);
      waited++;
    end
    mnm_tb_pkg::check(
        post_idle && expected_records.size() == 0, $sformatf(
        "entry: idle %0b with %0d records still due", post_idle, expected_records.size()));
  endtask

  // The engines stop at S, the first block whose processing has not
  // started, and every channel's epochs from sample 64S to 64R are counted
  // as the loop unit counts them. The stage gets one request per channel.
  task automatic sleep_and_wake(longint stop_block, longint length, bit full_outbox);
    longint resume_block;
    longint epochs;
    longint first_epoch;
    int     waited;
    resume_block = stop_block + length;
    sleeps++;

    waited = 0;
    while (!post_idle) begin
      @(negedge core_clk);
      waited++;
      mnm_tb_pkg::check(waited < 500, "stage not idle before the sleep");
      if (waited >= 500) begin
        break;
      end
    end
    sleep_entry(full_outbox);

    first_epoch = -1;
    for (int index = 0; index < USED; index++) begin
      int channel;
      channel = sources[index].channel;

      // A channel disabled before the stop is not propagated, and its dump
      // still in flight was handled before the stop
      if (index == OFF_SOURCE && source_off) begin
        inflight_left = 0;
        disabled_sleeps++;
        off_waiting_sleeps += longint'(sync_due[channel] && sync_target[channel] >= stop_block &&
                                       resume_block - sync_target[channel] >= 32768);
        continue;
      end

      if (sources[index].epoch <= 64 * resume_block) begin
        epochs = (64 * resume_block - sources[index].epoch) / SAMPLES_PER_CODE + 1;
      end else begin
        epochs = 0;
      end
      if (!model[channel].live) begin
        epochs = $urandom_range(3);
      end
      model_propagate(channel, epochs, sources[index].sbas);

      @(negedge core_clk);
      prop = '0;
      prop.valid = 1'b1;
      prop.channel = 5'(channel);
      prop.epochs = PROP_COUNT_W'(epochs);
      @(negedge core_clk);
      prop   = '0;
      waited = 1;
      while (!prop_done) begin
        @(negedge core_clk);
        waited++;
        if (waited > PROP_LIMIT) begin
          break;
        end
      end
      mnm_tb_pkg::check(waited <= PROP_LIMIT, $sformatf(
                        "channel %0d propagation took %0d cycles", channel, waited));
      if (waited > prop_worst) begin
        prop_worst = waited;
      end
      propagations++;
      @(negedge core_clk);

      // The first epoch after 64R gives no dump, the one after it is the
      // first dump after wake
      sources[index].epoch += (epochs + 1) * SAMPLES_PER_CODE;
      count[index] += epochs + 1;
      if (first_epoch < 0 || sources[index].epoch < first_epoch) begin
        first_epoch = sources[index].epoch;
      end
    end
    check_state();

    // No block starts during the sleep, and tracking resumes with block R
    mnm_tb_pkg::check(first_epoch >= 64 * resume_block, "first dump after wake before block R");
    mask_block = resume_block - 1;

    // Hold falls after done, so held falls with it
    @(negedge core_clk);
    held.held = 1'b0;
  endtask

  `include "tb_loop_post_collide.svh"

  // Next result in epoch order, without a disabled source that has no dump
  // left in flight
  function automatic int pick_next();
    int pick;
    pick = -1;
    for (int index = 0; index < USED; index++) begin
      if (index == OFF_SOURCE && source_off && inflight_left == 0) begin
        continue;
      end
      if (pick < 0 || sources[index].epoch < sources[pick].epoch) begin
        pick = index;
      end
    end
    return pick;
  endfunction

  // Dumps of a synchronized source up to and including the one that
  // completes its record being filled
  function automatic longint dumps_to_record(int index);
    int     channel;
    longint period;
    channel = sources[index].channel;
    period  = sources[index].sbas ? 2 : 20;
    return model[channel].sync_m + (model[channel].pack_base + 32) * period - 1 - model[channel].m;
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  initial begin
    result = '0;
    commit = '0;
    cfg = '0;
    mask = '0;
    prop = '0;
    cfg.bsync_count = 6'(5);
    cfg.bsync_margin = 6'(3);
    cfg.bsync_plock_req = $test$plusargs("plock");
    cfg.loss_cn0_min = cn0_t'(25 * 256);
    cfg.loss_count = 16'(30);
    cfg.reacq_step = 32'h0010_0400;
    cfg.reacq_bins = 8'd5;
    cfg.reacq_segment_length = 15'd2046;
    cfg.reacq_segment_count = 8'd1;
    cfg.reacq_energy_shift = 4'd2;
    cfg.reacq_checkpoint = 8'd0;
    cfg.reacq_threshold_coarse = 16'h0200;
    cfg.reacq_threshold_fine = 16'h0300;
    if (!$value$plusargs("dumps=%d", dumps)) begin
      dumps = 12000;
    end
    stall_from = $test$plusargs("stall") ? 3000 : -1;
    stall_to   = stall_from + 3000;
    restart_at = int'(dumps / 2);

    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      model[channel].live = 1'b0;
      model[channel].synced = 1'b0;
      model[channel].lost = 1'b0;
      model[channel].pending = 1'b0;
      model[channel].closed = 1'b0;
      model[channel].reopened = 1'b0;
      sync_due[channel] = 1'b0;
      sync_status[channel] = 1'b0;
      stale[channel] = 1'b0;
      g2_init[channel] = 0;
      g2_generation[channel] = 0;
    end

    repeat (5) @(posedge core_clk);
    @(negedge core_clk);
    core_rst_n = 1'b1;
    repeat (3) @(posedge core_clk);

    if ($test$plusargs("full_offer")) begin
      full_against_offer();
      mnm_tb_pkg::finish();
    end

    // Two SBAS channels, one in host-loop mode, reacquisition on half
    for (int index = 0; index < USED; index++) begin
      sources[index].channel = channel_list[index];
      sources[index].sbas = index == 2 || index == 5;
      sources[index].host_loop = index == 4;
      sources[index].reacq_enable = index % 2 == 1;
      sources[index].epoch = 1000 + longint'($urandom_range(SAMPLES_PER_CODE));
      start_source(index);
      count[index] = 0;
    end

    for (longint step = 0; step < dumps; step++) begin
      loop_result_t value;

      // One synchronized channel loses lock, its job is refused, and it is
      // disabled while lost, with the job pending and whole bits in its
      // record being filled. One dump already made follows, and after a
      // sleep or more a FULL commit restarts it, with one dump of its old
      // generation still to come.
      if (!off_planned && step >= dumps / 4 && sources[OFF_SOURCE].outage == 0 &&
          model[sources[OFF_SOURCE].channel].live &&
          model[sources[OFF_SOURCE].channel].synced &&
          model[sources[OFF_SOURCE].channel].loss == 0) begin
        sources[OFF_SOURCE].outage = int'(cfg.loss_count) + 40;
        off_planned = 1'b1;
      end
      if (off_planned && !off_done && !source_off && model[sources[OFF_SOURCE].channel].lost &&
          model[sources[OFF_SOURCE].channel].pending &&
          model[sources[OFF_SOURCE].channel].packed_bits != 0) begin
        disable_commit(sources[OFF_SOURCE].channel);
        source_off    = 1'b1;
        inflight_left = 1;
        off_step      = step;
      end
      if (source_off && step >= off_step + OFF_STEPS) begin
        int old_generation;
        old_generation = sources[OFF_SOURCE].generation;
        inflight_left = 0;
        sources[OFF_SOURCE].epoch = sources[pick_next()].epoch +
            longint'($urandom_range(SAMPLES_PER_CODE));
        start_source(OFF_SOURCE);
        count[OFF_SOURCE] = 0;
        sources[OFF_SOURCE].generation = old_generation;
        sources[OFF_SOURCE].first = 1'b0;
        stale_left = 1;
        source_off = 1'b0;
        off_done = 1'b1;
      end

      next_index = pick_next();

      // The next dumps of the SBAS channel are bad until the one that
      // completes its record, which then declares loss of lock, away from
      // the stall so that both records are checked
      if (bits_with_loss == 0 && next_index == LOSS_SOURCE &&
          sources[LOSS_SOURCE].outage == 0 &&
          !(stall_from >= 0 && step + 600 >= stall_from && step < stall_to)) begin
        int channel;
        channel = sources[LOSS_SOURCE].channel;
        if (model[channel].live && model[channel].synced && model[channel].loss == 0 &&
            dumps_to_record(LOSS_SOURCE) == longint'(cfg.loss_count)) begin
          sources[LOSS_SOURCE].outage = int'(cfg.loss_count) + 1;
        end
      end

      // Before the restart, channel 3 loses lock and its job is refused
      // until a FULL commit has made it stale
      refuse = (step >= restart_at - 400 && step < restart_at + 100) ||
          (off_planned && !source_off && !off_done) || repeat_phase inside {1, 2};
      if (repeat_phase == 0 && step >= dumps / 8 && sources[REPEAT_SOURCE].outage == 0 &&
          model[sources[REPEAT_SOURCE].channel].live &&
          model[sources[REPEAT_SOURCE].channel].loss == 0 &&
          !model[sources[REPEAT_SOURCE].channel].pending) begin
        sources[REPEAT_SOURCE].outage = int'(cfg.loss_count) + 1;
        repeat_phase = 1;
        refuse = 1'b1;
      end
      if (step == restart_at - 400) begin
        sources[1].outage = 60;
      end

      // Code lock outages, some long enough to be declared. Channel 3 has
      // none in the 900 steps before its forced outage, which then always
      // starts from a count of 0 and declares.
      if (sources[next_index].outage > 0) begin
        sources[next_index].outage--;
      end else if ($urandom_range(250) == 0 &&
                   !(next_index == 1 && step >= restart_at - 1300 && step < restart_at - 400) &&
                   !(next_index == REPEAT_SOURCE && repeat_phase inside {1, 2})) begin
        sources[next_index].outage = $urandom_range(1) == 1 ? 40 + int'($urandom_range(60)) :
            1 + int'($urandom_range(20));
      end

      // A sleep stops the engines at the block of the next epoch, when that
      // block has not started. Early sleeps fall before bit sync, and one
      // follows the first dump of a restarted channel, whose MEAS sync flag
      // then waits across a sleep past half the 16-bit target range.
      sleep_due = step % SLEEP_SPACING == SLEEP_SPACING - 1 ||
          (step < EARLY_SLEEPS * EARLY_SPACING && step % EARLY_SPACING == EARLY_SPACING - 1);
      full_due = partial_drops == 0 && filling_channels() > OUTBOX_DEPTH;
      sleep_due = sleep_due || full_due || (partial_one == 0 && packed_somewhere(1)) ||
          (partial_full == 0 && packed_somewhere(31));
      if ($test$plusargs(
              "sleep"
          ) && (sleep_due || restarted || off_sleep_due) &&
              sources[next_index].epoch / 64 > mask_block && !stall) begin
        if ($urandom_range(3) == 0) begin
          cancelled_stop();
        end
        sleep_and_wake(sources[next_index].epoch / 64,
                       restarted || off_sleep_due ? LONG_SLEEP : sleep_blocks(), full_due);
        off_slept = off_slept || off_sleep_due;
        off_sleep_due = 1'b0;

        // A second sleep asked for before block R stops at R and finds every
        // record empty
        if (sleeps % 5 == 0) begin
          longint records_before;
          records_before = partial_records;
          second_sleeps++;
          sleep_and_wake(mask_block + 1, 9 + longint'($urandom_range(40)), 1'b0);
          mnm_tb_pkg::check(partial_records == records_before,
                            "partial record at a second sleep before block R");
        end
        restart_sleeps += longint'(restarted);
        restarted  = 1'b0;
        next_index = pick_next();
      end
      if (next_index == OFF_SOURCE && source_off) begin
        inflight_left = 0;
      end

      value = make_result(next_index, count[next_index]);
      blocks_up_to(longint'(value.block));
      stall = stall_from >= 0 && step >= stall_from && step < stall_to;
      if ($test$plusargs("clear_stall")) clear_through_stall();
      model_result(value);

      @(negedge core_clk);
      result = value;
      @(negedge core_clk);
      result = '0;
      repeat (MIN_SPACING - 2 + $urandom_range(16)) @(negedge core_clk);
      check_state();

      restarted = next_index == 1 && step > restart_at + 2000 && sources[1].first;

      // With +off_sleep a long sleep follows the dump of the disabled
      // channel that was still in flight, while the value of that dump for
      // the MEAS records waits for its block
      off_sleep_due = off_sleep_due || ($test$plusargs("off_sleep") && !off_slept && source_off &&
          next_index == OFF_SOURCE);

      // Each outage of the repeated loss ends with one good dump
      if (next_index == REPEAT_SOURCE && repeat_phase inside {1, 2} &&
          sources[REPEAT_SOURCE].outage == 0) begin
        if (repeat_phase == 1) begin
          sources[REPEAT_SOURCE].outage = int'(cfg.loss_count) + 1;
        end
        repeat_phase++;
      end
      sources[next_index].first = 1'b0;
      sources[next_index].epoch += SAMPLES_PER_CODE + longint'($urandom_range(4)) - 2;
      sources[next_index].freq += 32'($urandom_range(2000)) - 32'd1000;
      count[next_index]++;
      if (next_index == OFF_SOURCE && stale_left > 0) begin
        stale_left = 0;
        sources[OFF_SOURCE].generation = g2_generation[sources[OFF_SOURCE].channel];
        sources[OFF_SOURCE].first = 1'b1;
        count[OFF_SOURCE] = 0;
      end

      // A FULL commit restarts one channel, sometimes before its last old dump
      if (step == restart_at || step == restart_at + 2000) begin
        start_source(1);
        count[1] = 0;
        if (step == restart_at) begin
          sources[1].generation = (sources[1].generation + 255) & 255;
          sources[1].first = 1'b0;
        end
      end
      if (step == restart_at + 40) begin
        sources[1].generation = g2_generation[sources[1].channel];
        sources[1].first = 1'b1;
        count[1] = 0;
      end
    end

    stall = 1'b0;
    repeat (200) @(negedge core_clk);

    mnm_tb_pkg::check(expected_records.size() == 0, $sformatf(
                      "%0d records never arrived", expected_records.size()));
    mnm_tb_pkg::check(expected_offers.size() == 0, $sformatf(
                      "%0d job offers never made", expected_offers.size()));
    mnm_tb_pkg::check(status.reacq_pushed == 32'(expected_pushed - cleared_pushed), $sformatf(
                      "REACQ_PUSHED %0d, want %0d", status.reacq_pushed,
                      expected_pushed - cleared_pushed));
    mnm_tb_pkg::check(status.reacq_refused == 32'(expected_refused - cleared_refused), $sformatf(
                      "REACQ_REFUSED %0d, want %0d", status.reacq_refused,
                      expected_refused - cleared_refused));
    mnm_tb_pkg::check(status.reacq_cancelled == 32'(expected_cancelled - cleared_cancelled), $sformatf(
                      "REACQ_CANCELLED %0d, want %0d", status.reacq_cancelled,
                      expected_cancelled - cleared_cancelled));
    mnm_tb_pkg::check(status.record_drops == 32'(expected_drops - cleared_drops), $sformatf(
                      "POST_DROPS %0d, want %0d", status.record_drops,
                      expected_drops - cleared_drops));
    mnm_tb_pkg::check(seen_events == expected_events, $sformatf(
                      "%0d loss pulses, want %0d", seen_events, expected_events));

    // Coverage of the stimulus
    mnm_tb_pkg::check(syncs >= USED, $sformatf("only %0d synchronizations", syncs));
    mnm_tb_pkg::check(bits_records >= 10, $sformatf("only %0d BITS records", bits_records));
    mnm_tb_pkg::check(loss_records >= 2, $sformatf("only %0d LOSS_LOCK events", loss_records));
    mnm_tb_pkg::check(expected_cancelled >= 1, "no pending job was cancelled");
    mnm_tb_pkg::check(bits_with_loss >= 1, "no dump made a BITS record and declared loss of lock");
    mnm_tb_pkg::check(pending_losses >= 1, "no loss of lock was declared while a job was pending");
    mnm_tb_pkg::check(
        disables >= 1 && disabled_filling >= 1 && ignored_dumps >= 1 && ignored_stale >= 1,
        $sformatf(
        "%0d DISABLE commits, %0d lost with a job pending and whole bits, %0d dumps ignored, %0d of an old generation",
        disables, disabled_filling, ignored_dumps, ignored_stale));
    mnm_tb_pkg::check(expected_pushed >= 1 && expected_refused >= 1, $sformatf(
                      "offers pushed %0d, refused %0d", expected_pushed, expected_refused));
    if ($test$plusargs("stall")) begin
      mnm_tb_pkg::check(expected_drops >= 1, "the stall dropped no record");
    end
    if ($test$plusargs("sleep")) begin
      mnm_tb_pkg::check(
          sleeps >= 20 && restart_sleeps == 1 && records_after_sleep >= 4, $sformatf(
          "%0d sleeps, %0d BITS records packed from a bit after wake", sleeps, records_after_sleep
          ));
      mnm_tb_pkg::check(
          partial_one >= 1 && partial_full >= 1 && partial_empty >= 1 && partial_sbas >= 1 &&
              partial_drops >= 1 && second_sleeps >= 1 && cancelled_stops >= 1 &&
              disabled_sleeps >= 1,
          "partial record cases not all reached");
      if ($test$plusargs("off_sleep")) begin
        mnm_tb_pkg::check(off_waiting_sleeps >= 1,
                          "no sleep past half the target range with the disabled channel's value waiting");
      end
    end

    // Counters clear
    @(negedge core_clk);
    cfg.count_clear = 1'b1;
    @(negedge core_clk);
    cfg.count_clear = 1'b0;
    @(negedge core_clk);
    mnm_tb_pkg::check(
        status.reacq_pushed == 0 && status.reacq_refused == 0 &&
                      status.reacq_cancelled == 0 && status.record_drops == 0,
        "counts not cleared");

    $display(
        "tb_loop_post: %0d dumps, %0d syncs, %0d BITS, %0d LOSS_LOCK, %0d offers (%0d pushed), %0d cancelled, %0d dropped",
        dumps, syncs, bits_records, loss_records, offers_seen, expected_pushed, expected_cancelled,
        expected_drops);
    $display(
        "tb_loop_post: %0d sleeps, %0d propagations in at most %0d cycles, %0d BITS records packed after a wake",
        sleeps, propagations, prop_worst, records_after_sleep);
    $display("tb_loop_post: %0d partial records, %0d of 1 bit, %0d of 31, %0d SBAS, %0d dropped",
             partial_records, partial_one, partial_full, partial_sbas, partial_drops);
    $display(
        "tb_loop_post: %0d synchronized channels with no bit, %0d second sleeps, %0d cancelled stops",
        partial_empty, second_sleeps, cancelled_stops);
    $display(
        "tb_loop_post: %0d BITS records with loss of lock, %0d DISABLE commits (%0d lost with a job pending and whole bits), %0d dumps ignored (%0d of an old generation), %0d sleeps while disabled",
        bits_with_loss, disables, disabled_filling, ignored_dumps, ignored_stale, disabled_sleeps);
    mnm_tb_pkg::finish();
  end

endmodule
