// =============================================================================
// tb_loop.sv : mnm_loop unit testbench
// =============================================================================

module tb_loop;

  import mnm_pkg::*;
  import mnm_loop_model_pkg::*;

  localparam int unsigned RANDOM_BURSTS = 40;
  localparam int unsigned RESET_BURST = 6;
  // Worst case of 24 dumps from the update timing rule, 24 x (320 + 96)
  localparam int unsigned DRAIN_LIMIT = 9984;
  localparam int unsigned HOST_LATENCY = 48;
  localparam int unsigned DUMP_CYCLES = 320;
  localparam int unsigned TIMING_ROUNDS = 3;
  localparam int unsigned BIT_DUMPS = 50;
  localparam int unsigned PROP_LIMIT = 160;
  localparam int unsigned POST_PROP_LIMIT = 64;
  localparam int unsigned PROP_ROUNDS = 6;

  // ---------------------------------------------------------------------------
  // Clocks, power model and DUT
  // ---------------------------------------------------------------------------
  logic              core_clk = 1'b0;
  logic              core_rst_n = 1'b0;
  logic              gate_enable = 1'b1;
  logic              test_enable = 1'b0;
  logic              loop_clk_en;
  logic              loop_clk;
  dump_t             dump             [NUM_ENGINES];
  loop_update_t      update;
  block_mask_t       mask = '0;
  loop_cfg_t         loop_cfg;
  loop_result_t      result;
  loop_status_t      status;
  logic              busy;
  record_req_t       record;
  logic              ready = 1'b0;
  bit                slow_host = 1'b0;
  prop_req_t         prop_request = '0;
  prop_rsp_t         prop_answer;
  prop_post_t        post_prop;
  logic              post_done = 1'b0;
  logic              post_idle = 1'b1;
  logic              partial_done = 1'b0;
  sleep_trk_status_t sleep_status = '0;
  logic              loop_idle;
  logic              loop_drained;

  always #5 core_clk = !core_clk;

  // Register image of the model's configuration
  function automatic loop_coef_t coef(loop_config_t settings, int k);
    loop_coef_t value;
    value.mantissa = 16'(settings.mantissa[k]);
    value.shift    = 5'(settings.shift[k]);
    return value;
  endfunction

  function automatic loop_cfg_t pack_config(loop_config_t settings);
    loop_cfg_t value;
    value                = '0;
    value.fll_enable     = settings.fll_enable;
    value.dll_order2     = settings.dll_order2;
    value.bit_update     = settings.bit_update;
    value.lock_shift     = 4'(settings.lock_shift);
    value.cn0_log        = 4'(settings.cn0_log);
    value.pll_k1         = coef(settings, K_PLL1);
    value.pll_k2         = coef(settings, K_PLL2);
    value.pll_k3         = coef(settings, K_PLL3);
    value.fll_k1         = coef(settings, K_FLL1);
    value.fll_k2         = coef(settings, K_FLL2);
    value.dll_k1         = coef(settings, K_DLL1);
    value.dll_k2         = coef(settings, K_DLL2);
    value.code_aid       = coef(settings, K_AID);
    value.phase_lock_on  = 8'(settings.phase_on);
    value.phase_lock_off = 8'(settings.phase_off);
    value.code_lock_on   = 12'(settings.code_on);
    value.code_lock_off  = 12'(settings.code_off);
    value.pll_bit_k1     = coef(settings, K_PLL_BIT1);
    value.pll_bit_k2     = coef(settings, K_PLL_BIT2);
    value.pll_bit_k3     = coef(settings, K_PLL_BIT3);
    value.fll_bit_k1     = coef(settings, K_FLL_BIT1);
    value.fll_bit_k2     = coef(settings, K_FLL_BIT2);
    return value;
  endfunction

  // Any field value, since the loop takes every register as it stands
  task automatic random_config();
    loop_config_t settings;
    settings = reset_config();
    if ($urandom_range(0, 2) != 0) begin
      settings.fll_enable = 1'($urandom_range(0, 1));
      settings.dll_order2 = 1'($urandom_range(0, 1));
      settings.bit_update = 1'($urandom_range(0, 1));
      settings.lock_shift = $urandom_range(0, 15);
      settings.cn0_log    = $urandom_range(0, 8);
      foreach (settings.mantissa[k]) begin
        settings.mantissa[k] = longint'($urandom_range(0, 65535));
        settings.shift[k]    = $urandom_range(0, 31);
      end
      settings.phase_on  = longint'($urandom_range(0, 255));
      settings.phase_off = longint'($urandom_range(0, 255));
      settings.code_on   = longint'($urandom_range(0, 4095));
      settings.code_off  = longint'($urandom_range(0, 4095));
    end
    loops.settings = settings;
    loop_cfg     = pack_config(settings);
  endtask

  // Cycle budget from +max_cycles
  longint unsigned watchdog_cycles = 0;
  longint unsigned watchdog_limit = 0;

  initial void'($value$plusargs("max_cycles=%d", watchdog_limit));

  always @(posedge core_clk) begin
    watchdog_cycles++;
    if (watchdog_limit != 0 && watchdog_cycles > watchdog_limit) begin
      $display("TEST FAILED: cycle watchdog at %0d cycles", watchdog_limit);
      $finish;
    end
  end

  // Registered enable, as the power unit gives it
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      loop_clk_en <= 1'b0;
    end else begin
      loop_clk_en <= gate_enable ? busy : 1'b1;
    end
  end

  mnm_clk_gate u_gate (
    .clk      (core_clk),
    .clk_en   (loop_clk_en),
    .test_en  (test_enable),
    .clk_gated(loop_clk)
  );

  mnm_loop u_dut (
    .core_clk              (core_clk),
    .loop_clk              (loop_clk),
    .core_rst_n            (core_rst_n),
    .trk_loop_dump         (dump),
    .trk_loop_mask         (mask),
    .loop_trk_update       (update),
    .host_loop_cfg         (loop_cfg),
    .loop_post_result      (result),
    .post_loop_bits        (bits),
    .loop_status           (status),
    .loop_pwr_busy         (busy),
    .loop_host_record      (record),
    .host_loop_record_ready(ready),
    .trk_loop_prop         (prop_request),
    .loop_trk_prop         (prop_answer),
    .loop_post_prop        (post_prop),
    .post_loop_prop_done   (post_done),
    .post_loop_idle        (post_idle),
    .post_loop_partial_done(partial_done),
    .trk_pwr_sleep         (sleep_status),
    .loop_post_drained     (loop_drained),
    .loop_pwr_idle         (loop_idle)
  );

  // ---------------------------------------------------------------------------
  // Model state and scoreboard
  // ---------------------------------------------------------------------------
  logic   [255:0] expected_q      [NUM_CHANNELS][$];
  int             dump_order_q    [$];
  int             channel_gen     [NUM_CHANNELS];
  bit             channel_sbas    [NUM_CHANNELS];
  int             channel_phase   [NUM_CHANNELS];
  bit_state_t     bits = '0;
  bit             channel_host    [NUM_CHANNELS];

  loop_model      loops = new();
  loop_out_t      expected_update_q[NUM_CHANNELS][$];
  loop_out_t      expected_result_q[NUM_CHANNELS][$];
  loop_out_t      last_expected   [NUM_CHANNELS];
  int unsigned    updates_checked = 0;
  int unsigned    results_checked = 0;
  int unsigned    locks_seen = 0;
  int unsigned    cn0_seen = 0;

  int unsigned    errors = 0;
  int unsigned    records_checked = 0;
  int unsigned    dumps_sent = 0;
  int unsigned    fll_valid_checked = 0;
  longint         cycle = 0;
  longint         clock_on_cycles = 0;
  longint         worst_drain = 0;

  function automatic logic [255:0] pack_words(words_t words);
    logic [255:0] flat;
    for (int w = 0; w < 8; w++) begin
      flat[32*w+:32] = words[w];
    end
    return flat;
  endfunction

  function automatic bit scoreboard_empty();
    foreach (expected_q[c]) begin
      if (expected_q[c].size() != 0 || expected_update_q[c].size() != 0
          || expected_result_q[c].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Expected records are formed when the dump is sent, because a channel's
  // state depends only on its own dumps
  task automatic expect_dump(int channel, sums_t sums, int generation, bit host_loop,
                             longint block, int position, longint carr_freq, longint code_rate);
    disc_t     disc;
    loop_out_t out;
    out = loops.step(channel, sums, generation, host_loop, carr_freq, code_rate, block,
                     channel_sbas[channel], bits.synced[channel], int'(bits.phase[channel]));
    disc = out.disc;
    expected_result_q[channel].push_back(out);
    last_expected[channel] = out;
    if (out.send) begin
      expected_update_q[channel].push_back(out);
    end
    if (host_loop) begin
      dump_order_q.push_back(channel);
      expected_q[channel].push_back(
          pack_words(dump_words(sums, channel, generation, block, position)));
      expected_q[channel].push_back(
          pack_words(disc_words(disc, channel, generation, block, position)));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Record monitor and host
  // ---------------------------------------------------------------------------
  int unsigned hold_cycles = 0;

  always @(posedge core_clk) begin
    cycle <= cycle + 1;
    if (loop_clk_en || test_enable) begin
      clock_on_cycles <= clock_on_cycles + 1;
    end
    if (core_rst_n && record.valid && ready) begin
      check_record(record.record);
    end
  end

  // ---------------------------------------------------------------------------
  // Update and result monitors
  // ---------------------------------------------------------------------------
  always @(posedge core_clk) begin
    if (core_rst_n && update.valid) begin
      check_update(update);
    end
    if (core_rst_n && result.valid) begin
      check_result(result);
    end
  end

  task automatic check_update(loop_update_t actual);
    int        channel;
    loop_out_t expected;
    channel = int'(actual.channel);
    if (expected_update_q[channel].size() == 0) begin
      $error("unexpected update for channel %0d", channel);
      errors++;
      return;
    end
    expected = expected_update_q[channel].pop_front();
    updates_checked++;
    if (longint'(actual.target_block) != expected.target_block
        || longint'(actual.carr_freq) != expected.carr_freq
        || longint'(actual.code_rate) != expected.code_rate) begin
      errors++;
      $error("channel %0d update: block %0d F %08h V %08h, expected block %0d F %08h V %08h",
             channel, actual.target_block, actual.carr_freq, actual.code_rate,
             expected.target_block, expected.carr_freq, expected.code_rate);
    end
  endtask

  task automatic check_result(loop_result_t actual);
    int        channel;
    loop_out_t expected;
    channel = int'(actual.channel);
    if (expected_result_q[channel].size() == 0) begin
      $error("unexpected result for channel %0d", channel);
      errors++;
      return;
    end
    expected = expected_result_q[channel].pop_front();
    results_checked++;
    locks_seen += int'(actual.phase_lock) + int'(actual.code_lock);
    cn0_seen += int'(actual.cn0_valid && actual.cn0 != 0);
    if (actual.first != expected.first || actual.phase_lock != expected.phase_lock
        || actual.code_lock != expected.code_lock || actual.cn0_valid != expected.cn0_valid
        || longint'(actual.cn0) != expected.cn0
        || longint'(actual.carr_freq) != expected.carr_freq) begin
      errors++;
      $error("channel %0d result: first %0b locks %0b%0b cn0 %0b/%0d F %08h, expected %0b %0b%0b %0b/%0d %08h",
             channel, actual.first, actual.phase_lock, actual.code_lock, actual.cn0_valid,
             actual.cn0, actual.carr_freq, expected.first, expected.phase_lock,
             expected.code_lock, expected.cn0_valid, expected.cn0, expected.carr_freq);
    end
  endtask

  task automatic check_record(logic [255:0] actual);
    int channel;
    logic [255:0] expected;
    channel = int'(actual[12:8]);
    if (expected_q[channel].size() == 0) begin
      $error("unexpected record type %0h for channel %0d", actual[7:0], channel);
      errors++;
      return;
    end
    expected = expected_q[channel].pop_front();
    records_checked++;

    // DUMP records leave in arrival order, engine 0 first within a cycle
    if (actual[7:0] == 8'h01) begin
      if (dump_order_q.size() == 0 || dump_order_q[0] != channel) begin
        errors++;
        $error("DUMP of channel %0d out of arrival order", channel);
      end
      if (dump_order_q.size() != 0) begin
        void'(dump_order_q.pop_front());
      end
    end

    if (actual[7:0] == 8'h02 && actual[13]) begin
      fll_valid_checked++;
    end
    if (actual !== expected) begin
      errors++;
      for (int w = 0; w < 8; w++) begin
        $display("  word %0d  got %08h  expected %08h", w, actual[32*w+:32], expected[32*w+:32]);
      end
      $error("channel %0d record mismatch", channel);
    end
  endtask

  // Ready within the host latency of every record, and random while idle. A
  // slow host holds records past that latency, so that the DISC record has to
  // wait for the DUMP.
  bit taken = 1'b0;

  always @(posedge core_clk) begin
    taken <= core_rst_n && record.valid && ready;
  end

  always @(negedge core_clk) begin
    if (taken) begin
      if (slow_host) begin
        hold_cycles = $urandom_range(0, 3 * HOST_LATENCY);
      end else if ($urandom_range(0, 3) == 0) begin
        hold_cycles = $urandom_range(0, HOST_LATENCY - 2);
      end else begin
        hold_cycles = $urandom_range(0, 2);
      end
    end
    if (!core_rst_n) begin
      ready <= 1'b0;
    end else if (record.valid) begin
      if (hold_cycles == 0) begin
        ready <= 1'b1;
      end else begin
        ready <= 1'b0;
        hold_cycles--;
      end
    end else begin
      ready <= 1'($urandom_range(0, 1));
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function automatic longint random_sum();
    int     width;
    longint value;
    width = $urandom_range(1, 18);
    value = longint'($urandom_range(0, (1 << width) - 1)) - (longint'(1) << (width - 1));
    return value;
  endfunction

  function automatic sums_t random_sums();
    sums_t sums;
    sums.p_i  = random_sum();
    sums.p_q  = random_sum();
    sums.e_i  = random_sum();
    sums.e_q  = random_sum();
    sums.l_i  = random_sum();
    sums.l_q  = random_sum();
    sums.ve_i = random_sum();
    sums.ve_q = random_sum();
    sums.vl_i = random_sum();
    sums.vl_q = random_sum();
    return sums;
  endfunction

  function automatic sums_t corner_sums(longint p_i, longint p_q, longint e_i, longint e_q,
                                        longint l_i, longint l_q);
    sums_t sums;
    sums      = random_sums();
    sums.p_i  = p_i;
    sums.p_q  = p_q;
    sums.e_i  = e_i;
    sums.e_q  = e_q;
    sums.l_i  = l_i;
    sums.l_q  = l_q;
    return sums;
  endfunction

  function automatic dump_t make_dump(int channel, sums_t sums, int generation, bit host_loop,
                                      longint block, int position, longint carr_freq,
                                      longint code_rate);
    dump_t value;
    value            = '0;
    value.valid      = 1'b1;
    value.channel    = channel_t'(channel);
    value.generation = GEN_W'(generation);
    value.block      = block_t'(block);
    value.position   = BLOCK_POS_W'(position);
    value.host_loop  = host_loop;
    value.sbas       = channel_sbas[channel];
    value.carr_freq  = NCO_W'(carr_freq);
    value.code_rate  = NCO_W'(code_rate);
    value.p_i        = acc_t'(sums.p_i);
    value.p_q        = acc_t'(sums.p_q);
    value.e_i        = acc_t'(sums.e_i);
    value.e_q        = acc_t'(sums.e_q);
    value.l_i        = acc_t'(sums.l_i);
    value.l_q        = acc_t'(sums.l_q);
    value.ve_i       = acc_t'(sums.ve_i);
    value.ve_q       = acc_t'(sums.ve_q);
    value.vl_i       = acc_t'(sums.vl_i);
    value.vl_q       = acc_t'(sums.vl_q);
    return value;
  endfunction

  // Bit sync as mnm_loop_post would give it, now and then lost, found again
  // or out of step, and held until the channel's next dump
  function automatic void next_bit_phase(int channel);
    int periods;
    periods = channel_sbas[channel] ? 2 : 20;
    channel_phase[channel] = (channel_phase[channel] + 1) % periods;
    if ($urandom_range(0, 49) == 0) begin
      bits.synced[channel] = !bits.synced[channel];
    end
    if ($urandom_range(0, 59) == 0) begin
      channel_phase[channel] = $urandom_range(0, 31);
    end
    bits.phase[channel] = BIT_PHASE_W'(channel_phase[channel]);
  endfunction

  // Drives one strobe per engine in the coming cycle; a channel below 0 is idle
  task automatic send(int channel0, sums_t sums0, int channel1, sums_t sums1, longint block);
    int     channels[NUM_ENGINES];
    sums_t  sums[NUM_ENGINES];
    channels = '{channel0, channel1};
    sums     = '{sums0, sums1};
    @(negedge core_clk);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      dump[e] = '0;
      if (channels[e] >= 0) begin
        int     position;
        longint carr_freq;
        longint code_rate;
        position  = $urandom_range(0, 63);
        next_bit_phase(channels[e]);
        carr_freq = longint'($urandom());
        code_rate = longint'($urandom());
        dump[e] = make_dump(channels[e], sums[e], channel_gen[channels[e]],
                            channel_host[channels[e]], block, position, carr_freq, code_rate);
        if (core_rst_n) begin
          expect_dump(channels[e], sums[e], channel_gen[channels[e]], channel_host[channels[e]],
                      block, position, carr_freq, code_rate);
          dumps_sent++;
        end
      end
    end
    @(negedge core_clk);
    dump = '{default: '0};
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge core_clk);
  endtask

  // Quiet for 16 cycles, so a dump still being written to the store is seen
  task automatic wait_drained(longint start, string label);
    longint limit;
    int     quiet;
    limit = cycle + 20000;
    quiet = 0;
    while (quiet < 16) begin
      @(negedge core_clk);
      quiet = scoreboard_empty() && !busy && !record.valid ? quiet + 1 : 0;
      if (cycle > limit) begin
        $error("%s: records still missing after %0d cycles", label, cycle - start);
        errors++;
        break;
      end
    end
  endtask

  task automatic reset_model();
    foreach (expected_q[c]) begin
      expected_q[c].delete();
      expected_update_q[c].delete();
      expected_result_q[c].delete();
    end
    loops.reset();
    dump_order_q.delete();
  endtask

  task automatic pulse_reset();
    @(negedge core_clk);
    core_rst_n = 1'b0;
    dump = '{default: '0};
    reset_model();
    idle(3);
    core_rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Directed corners
  // ---------------------------------------------------------------------------
  localparam longint MAX = 131071;
  localparam longint MIN = -131072;

  task automatic directed();
    sums_t corners[$];
    sums_t none;
    none = random_sums();

    corners.push_back(corner_sums(0, 0, 0, 0, 0, 0));
    corners.push_back(corner_sums(0, 0, 0, 0, 0, 0));
    corners.push_back(corner_sums(MAX, MAX, MAX, MAX, MAX, MAX));
    corners.push_back(corner_sums(MAX, MAX, MAX, MAX, MAX, MAX));
    corners.push_back(corner_sums(MIN, MIN, MIN, MIN, MIN, MIN));
    corners.push_back(corner_sums(MIN, MIN, MIN, MIN, MIN, MIN));
    corners.push_back(corner_sums(MIN, MAX, MIN, MAX, MAX, MIN));
    corners.push_back(corner_sums(MAX, MIN, MAX, MIN, MIN, MAX));
    corners.push_back(corner_sums(MIN, 0, -1, 0, 0, 0));
    corners.push_back(corner_sums(-1, 0, 0, 0, MIN, MIN));
    corners.push_back(corner_sums(-1, -1, -7, 3, 5, -9));
    corners.push_back(corner_sums(-7, 3, 1, 0, 0, 1));
    corners.push_back(corner_sums(0, 1000, 0, -1, -1, 0));
    corners.push_back(corner_sums(0, -1000, 1000, 0, 1000, 0));
    corners.push_back(corner_sums(1000, 0, -1000, 0, 0, -1000));
    corners.push_back(corner_sums(-1000, 0, 3, 4, -4, -3));
    corners.push_back(corner_sums(1, 0, 1, 1, 1, 1));
    corners.push_back(corner_sums(MIN, -1, 0, MIN, MIN, 0));
    corners.push_back(corner_sums(-512, 0, 2, 2, 2, 2));
    corners.push_back(corner_sums(1024, 0, 2, 2, 2, 3));
    corners.push_back(corner_sums(512, 0, 0, 0, 0, 0));
    corners.push_back(corner_sums(0, -1024, 0, 0, 0, 0));
    corners.push_back(corner_sums(MIN, MIN, 1, 0, 0, 0));
    corners.push_back(corner_sums(MAX, MAX, 0, 1, 0, 0));

    // One channel for the chain of prompts, so each dump has a previous one
    channel_gen[3]  = 7;
    channel_host[3] = 1'b1;
    foreach (corners[k]) begin
      send(3, corners[k], -1, none, 100 + longint'(k));
      idle(DUMP_CYCLES);
    end

    // A new generation has no previous prompt
    channel_gen[3] = 8;
    send(3, corners[2], -1, none, 200);
    idle(DUMP_CYCLES);

    // A slot is free again once it has been read, even while the dump is
    // still being worked on
    for (int k = 0; k < 2; k++) begin
      send(3, random_sums(), -1, none, 210 + longint'(k));
      idle(62);
    end
    idle(2 * DUMP_CYCLES);

    // Both engines in one cycle, then a hardware-loop channel
    channel_gen[4]  = 1;
    channel_host[4] = 1'b1;
    channel_gen[5]  = 255;
    channel_host[5] = 1'b1;
    channel_gen[6]  = 2;
    channel_host[6] = 1'b0;
    send(4, corners[4], 5, corners[3], 300);
    idle(62);
    send(6, corners[6], -1, none, 301);
    idle(3 * DUMP_CYCLES);
    send(5, corners[5], 4, corners[7], 302);
    idle(62);
    send(6, corners[8], -1, none, 303);
    wait_drained(cycle, "directed");

    // Phase lock on the I axis, then a prompt near 80 degrees that clears
    // the flag for longer than the FLL hold
    channel_gen[7]  = 3;
    channel_host[7] = 1'b0;
    for (int k = 0; k < 120; k++) begin
      sums_t sums;
      sums = strong_sums();
      if (k >= 8) begin
        sums.p_q = sums.p_i;
        sums.p_i = sums.p_i / 5 + longint'($urandom_range(0, 2000)) - 1000;
      end
      send(7, sums, -1, none, 400 + 64 * longint'(k));
      idle(DUMP_CYCLES);
    end
    wait_drained(cycle, "handover");
  endtask

  // ---------------------------------------------------------------------------
  // Block timing: 24 epochs in one block, status at block k + D
  // ---------------------------------------------------------------------------
  localparam int unsigned BLOCK_CYCLES = 1280;

  task automatic start_block(longint block);
    @(negedge core_clk);
    mask.valid    = 1'b1;
    mask.block    = block_t'(block);
    mask.channels = '1;
    @(negedge core_clk);
    mask.valid = 1'b0;
  endtask

  task automatic status_snapshot(output bit phase[NUM_CHANNELS], output bit code[NUM_CHANNELS],
                                 output longint cn0[NUM_CHANNELS]);
    foreach (phase[c]) begin
      phase[c] = status.phase_lock[c];
      code[c]  = status.code_lock[c];
      cn0[c]   = longint'(status.cn0[c]);
    end
  endtask

  // Prompt well above the very early and very late correlators
  function automatic sums_t strong_sums();
    sums_t sums;
    sums      = random_sums();
    sums.p_i  = longint'($urandom_range(20000, 40000));
    sums.p_q  = longint'($urandom_range(0, 4000)) - 2000;
    sums.e_i  = sums.p_i / 2 + longint'($urandom_range(0, 400)) - 200;
    sums.e_q  = longint'($urandom_range(0, 400)) - 200;
    sums.l_i  = sums.p_i / 2 + longint'($urandom_range(0, 400)) - 200;
    sums.l_q  = longint'($urandom_range(0, 400)) - 200;
    sums.ve_i = longint'($urandom_range(0, 1000)) - 500;
    sums.ve_q = longint'($urandom_range(0, 1000)) - 500;
    sums.vl_i = longint'($urandom_range(0, 1000)) - 500;
    sums.vl_q = longint'($urandom_range(0, 1000)) - 500;
    return sums;
  endfunction

  task automatic block_timing(int rounds);
    bit        old_phase[NUM_CHANNELS];
    bit        old_code[NUM_CHANNELS];
    longint    old_cn0[NUM_CHANNELS];
    bit        new_phase[NUM_CHANNELS];
    bit        new_code[NUM_CHANNELS];
    longint    new_cn0[NUM_CHANNELS];
    loop_out_t last_out[NUM_CHANNELS];
    gate_enable = 1'b1;
    loops.settings = reset_config();
    loop_cfg = pack_config(loops.settings);
    foreach (channel_host[c]) begin
      channel_gen[c]  = (channel_gen[c] + 1) % 256;
      channel_host[c] = c % 3 == 0;
    end

    for (int r = 0; r < rounds; r++) begin
      longint epoch_block;
      epoch_block = 1000 + longint'(r) * 16;

      // Every channel has its epoch in one block and is dumped while that
      // block is processed
      start_block(epoch_block);
      status_snapshot(old_phase, old_code, old_cn0);
      for (int k = 0; k < NUM_CHANNELS / 2; k++) begin
        send(2 * k, strong_sums(), 2 * k + 1, strong_sums(), epoch_block);
        idle(62);
      end
      last_out = last_expected;

      // The status keeps its old values until block k + D starts, and every
      // update has left by then
      for (longint b = epoch_block + 1; b <= epoch_block + UPDATE_DELAY_BLOCKS + 2; b++) begin
        idle(BLOCK_CYCLES - 2 - (b == epoch_block + 1 ? 64 * NUM_CHANNELS / 2 : 0));
        start_block(b);
        status_snapshot(new_phase, new_code, new_cn0);
        foreach (new_phase[c]) begin
          bit due;
          due = b >= epoch_block + UPDATE_DELAY_BLOCKS;
          if (new_phase[c] != (due ? last_out[c].phase_lock : old_phase[c])
              || new_code[c] != (due ? last_out[c].code_lock : old_code[c])
              || new_cn0[c] != (due ? last_out[c].cn0 : old_cn0[c])) begin
            errors++;
            $error("channel %0d status at block %0d for epoch block %0d: %0b%0b %0d, expected %0b%0b %0d",
                   c, b, epoch_block, new_phase[c], new_code[c], new_cn0[c],
                   due ? last_out[c].phase_lock : old_phase[c],
                   due ? last_out[c].code_lock : old_code[c], due ? last_out[c].cn0 : old_cn0[c]);
          end
        end
        if (b == epoch_block + UPDATE_DELAY_BLOCKS && !scoreboard_empty()) begin
          errors++;
          $error("updates of epoch block %0d not all out by block %0d", epoch_block, b);
        end
      end
    end
    wait_drained(cycle, "block timing");
  endtask

  // Held rises at a fixed stop, and idle is low from the next cycle until
  // the bit stage has made its partial records
  task automatic fix_stop();
    int waited;
    waited = 0;
    while (!loop_idle && waited < 20000) begin
      @(negedge core_clk);
      waited++;
    end
    sleep_status.held = 1'b1;
    repeat (2 + $urandom_range(20)) begin
      @(negedge core_clk);
      if (loop_idle) begin
        errors++;
        $error("loop idle with the partial records of a fixed stop still due");
      end
    end
    partial_done = 1'b1;
    @(negedge core_clk);
    if (!loop_idle) begin
      errors++;
      $error("loop not idle after the partial records were made");
    end
  endtask

  // Values still waiting at a sleep are taken at the first block after it,
  // however far the resume block lies past their target
  task automatic status_across_sleep();
    longint    epoch_block;
    bit        new_phase[NUM_CHANNELS];
    bit        new_code[NUM_CHANNELS];
    longint    new_cn0[NUM_CHANNELS];
    loop_out_t last_out[NUM_CHANNELS];
    bit        old_phase[NUM_CHANNELS];
    bit        old_code[NUM_CHANNELS];
    longint    old_cn0[NUM_CHANNELS];
    int        changed;

    // Locked channels restart with weak dumps, so most flags fall
    epoch_block = 7000;
    start_block(epoch_block);
    status_snapshot(old_phase, old_code, old_cn0);
    foreach (channel_gen[c]) begin
      channel_gen[c] = (channel_gen[c] + 1) % 256;
    end
    for (int k = 0; k < NUM_CHANNELS / 2; k++) begin
      send(2 * k, random_sums(), 2 * k + 1, random_sums(), epoch_block);
      idle(62);
    end
    wait_drained(cycle, "status before sleep");
    last_out = last_expected;
    fix_stop();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      propagate_one(random_prop(c));
    end
    @(negedge core_clk);
    sleep_status.held = 1'b0;
    @(negedge core_clk);
    partial_done = 1'b0;
    start_block(epoch_block + UPDATE_DELAY_BLOCKS + 200);
    status_snapshot(new_phase, new_code, new_cn0);
    changed = 0;
    foreach (new_phase[c]) begin
      if (old_phase[c] != last_out[c].phase_lock || old_code[c] != last_out[c].code_lock
          || old_cn0[c] != last_out[c].cn0) begin
        changed++;
      end
      if (new_phase[c] != last_out[c].phase_lock || new_code[c] != last_out[c].code_lock
          || new_cn0[c] != last_out[c].cn0) begin
        errors++;
        $error("channel %0d status after sleep: %0b%0b %0d, expected %0b%0b %0d", c,
               new_phase[c], new_code[c], new_cn0[c], last_out[c].phase_lock,
               last_out[c].code_lock, last_out[c].cn0);
      end
    end
    if (changed < NUM_CHANNELS / 2) begin
      errors++;
      $error("only %0d channels changed their status across the sleep", changed);
    end
  endtask

  // A channel disabled before the stop is not propagated, and the value of
  // its last dump still waits at the sleep. It is taken at the first block
  // after the sleep all the same, here 200 blocks past its target.
  task automatic status_unpropagated_sleep();
    longint    epoch_block;
    bit        new_phase[NUM_CHANNELS];
    bit        new_code[NUM_CHANNELS];
    longint    new_cn0[NUM_CHANNELS];
    loop_out_t last_out[NUM_CHANNELS];
    bit        old_phase[NUM_CHANNELS];
    bit        old_code[NUM_CHANNELS];
    longint    old_cn0[NUM_CHANNELS];
    int        changed;

    epoch_block = 7000;
    start_block(epoch_block);
    status_snapshot(old_phase, old_code, old_cn0);
    foreach (channel_gen[c]) begin
      channel_gen[c] = (channel_gen[c] + 1) % 256;
    end
    for (int k = 0; k < NUM_CHANNELS / 2; k++) begin
      send(2 * k, random_sums(), 2 * k + 1, strong_sums(), epoch_block);
      idle(62);
    end
    wait_drained(cycle, "status before sleep");
    last_out = last_expected;
    start_block(epoch_block + 1);

    // The stop block is the next one, and only the even channels are
    // propagated
    for (int c = 0; c < NUM_CHANNELS; c += 2) begin
      propagate_one(random_prop(c));
    end
    start_block(epoch_block + UPDATE_DELAY_BLOCKS + 200);
    status_snapshot(new_phase, new_code, new_cn0);
    changed = 0;
    foreach (new_phase[c]) begin
      if (c % 2 == 1 && (old_phase[c] != last_out[c].phase_lock
          || old_code[c] != last_out[c].code_lock || old_cn0[c] != last_out[c].cn0)) begin
        changed++;
      end
      if (new_phase[c] != last_out[c].phase_lock || new_code[c] != last_out[c].code_lock
          || new_cn0[c] != last_out[c].cn0) begin
        errors++;
        $error("channel %0d status after sleep, %0s: %0b%0b %0d, expected %0b%0b %0d", c,
               c % 2 == 0 ? "propagated" : "not propagated", new_phase[c], new_code[c],
               new_cn0[c], last_out[c].phase_lock, last_out[c].code_lock, last_out[c].cn0);
      end
    end
    if (changed < NUM_CHANNELS / 4) begin
      errors++;
      $error("only %0d channels not propagated changed their status across the sleep", changed);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Bit-period intervals on a GPS and an SBAS channel
  // ---------------------------------------------------------------------------
  task automatic bit_periods(int dumps);
    sums_t      none;
    loop_config_t settings;
    none = random_sums();
    settings = reset_config();
    settings.bit_update = 1'b1;
    loops.settings = settings;
    loop_cfg = pack_config(settings);
    foreach (channel_host[c]) begin
      channel_gen[c] = (channel_gen[c] + 1) % 256;
    end
    channel_host[7] = 1'b0;
    channel_sbas[7] = 1'b0;
    channel_host[8] = 1'b0;
    channel_sbas[8] = 1'b1;
    bits.synced[7] = 1'b1;
    bits.synced[8] = 1'b1;
    channel_phase[7] = 12;
    channel_phase[8] = 1;
    for (int k = 0; k < dumps; k++) begin
      send(7, strong_sums(), 8, strong_sums(), 2000 + 64 * longint'(k));
      idle(2 * DUMP_CYCLES);

      // A sleep in mid-bit
      if (k == dumps / 2) begin
        wait_drained(cycle, "bit periods before sleep");
        propagate_one(random_prop(7));
        propagate_one(random_prop(8));
      end
    end
    wait_drained(cycle, "bit periods");
  endtask

  // ---------------------------------------------------------------------------
  // Random bursts of 24 dumps within one block
  // ---------------------------------------------------------------------------
  task automatic burst(int index);
    int     order[NUM_CHANNELS];
    int     offset;
    longint start;
    longint drain;
    longint reset_cycle;
    longint block;
    sums_t  none;
    none  = random_sums();
    block = {$urandom_range(0, 255), $urandom()};
    random_config();

    foreach (order[c]) begin
      order[c] = c;
      if ($urandom_range(0, 9) == 0) begin
        channel_gen[c]  = (channel_gen[c] + 1) % 256;
        channel_host[c] = $urandom_range(0, 4) != 0;
        channel_sbas[c] = $urandom_range(0, 3) == 0;
      end
    end
    order.shuffle();

    gate_enable = $urandom_range(0, 3) != 0;
    test_enable = index == 3;
    slow_host   = index % 5 == 4;
    reset_cycle = index == RESET_BURST ? longint'($urandom_range(100, 1500)) : -1;

    // Engine 1 runs either in step with engine 0 or a random part of a
    // context later
    offset = $urandom_range(0, 1) == 0 ? 0 : $urandom_range(1, 62);
    start  = cycle;
    for (int k = 0; k < NUM_CHANNELS / 2; k++) begin
      send(order[2*k], random_sums(), offset == 0 ? order[2*k+1] : -1, none, block + longint'(k));
      if (offset != 0) begin
        idle(offset - 1);
        send(-1, none, order[2*k+1], random_sums(), block + longint'(k));
        idle(62 - offset - 1);
      end else begin
        idle(62);
      end
      if (reset_cycle >= 0 && cycle >= start + reset_cycle) begin
        pulse_reset();
        send(order[0], random_sums(), -1, none, block);
        idle(62);
        reset_cycle = -1;
      end
    end
    wait_drained(start, $sformatf("burst %0d", index));
    drain = cycle - start - 16;
    if (index == RESET_BURST || slow_host) begin
      $display("tb_loop: burst %0d drained in %0d cycles (not timed)", index, drain);
    end else if (drain > worst_drain) begin
      worst_drain = drain;
    end
    if (drain > longint'(DRAIN_LIMIT) && index != RESET_BURST && !slow_host) begin
      $error("burst %0d took %0d cycles to drain, limit %0d", index, drain, DRAIN_LIMIT);
      errors++;
    end
    slow_host = 1'b0;
    idle($urandom_range(0, 200));
  endtask

  // ---------------------------------------------------------------------------
  // Propagation
  // ---------------------------------------------------------------------------
  typedef struct {
    int      channel;
    longint  samples;
    longint  carr_phase;
    longint  carr_freq;
    longint  code_chip;
    longint  code_frac;
    longint  code_rate;
    bit      start_epoch;
    bit      host_loop;
    int      generation;
  } prop_case_t;

  typedef struct {
    bit     filter;
    bit     clamped;
    longint carr_freq;
    longint code_rate;
    longint carr_phase;
    longint carr_cycles;
    longint code_frac;
    longint code_chip;
    longint chip_steps;
    longint code_epochs;
  } prop_expected_t;

  int unsigned props_checked = 0;
  int unsigned prop_worst = 0;
  int unsigned post_delay_worst = 0;
  int unsigned props_filter = 0;
  int unsigned props_old_generation = 0;
  int unsigned props_host = 0;
  int unsigned props_clamped = 0;
  int unsigned props_negative = 0;

  // Propagation rates: the filter rates of a hardware-loop channel whose
  // loop state belongs to the request's generation, else the request's own
  function automatic void prop_rates(prop_case_t value, ref prop_expected_t out);
    channel_loop_t st;
    longint        difference;
    st = loops.channels[value.channel];
    out.filter    = !value.host_loop && st.valid && st.generation == value.generation;
    out.clamped   = 1'b0;
    out.carr_freq = value.carr_freq;
    out.code_rate = value.code_rate;
    if (out.filter) begin
      out.carr_freq = wrap_bits(st.frequency >>> 16, 32);
      difference    = wrap_bits(out.carr_freq - st.carr_base, 32);
      out.clamped   = difference > (longint'(1) <<< 25) - 1 || difference < -(longint'(1) <<< 25);
      if (difference > (longint'(1) <<< 25) - 1) difference = (longint'(1) <<< 25) - 1;
      if (difference < -(longint'(1) <<< 25)) difference = -(longint'(1) <<< 25);
      out.code_rate = (wrap_bits((st.code_base <<< 16) + st.code
                                 + gain(loops.settings, K_AID, difference), 48) >>> 16)
                      & 64'hFFFF_FFFF;
    end
  endfunction

  // Exact integer arithmetic of the propagation rules. F x n stays within
  // 2^63 in magnitude, and V x n + Rc below 2^64 as an unsigned value.
  function automatic prop_expected_t propagate(prop_case_t value);
    prop_expected_t  out;
    longint          carr_total;
    longint unsigned code_total;
    longint unsigned carries;
    longint unsigned chips;
    prop_rates(value, out);
    carr_total = value.carr_phase + out.carr_freq * value.samples;
    out.carr_phase  = carr_total & 64'hFFFF_FFFF;
    out.carr_cycles = carr_total >>> 32;
    code_total = longint'(value.code_frac) + longint'(out.code_rate) * longint'(value.samples);
    out.code_frac   = longint'(code_total & 64'hFFFF_FFFF);
    carries         = code_total >> 32;
    chips           = carries + longint'(value.code_chip);
    out.code_chip   = longint'(chips % 1023);
    out.code_epochs = longint'(chips / 1023);
    out.chip_steps  = longint'(carries % 1023);
    return out;
  endfunction

  function automatic longint pick_signed();
    unique case ($urandom_range(0, 7))
      0:       return -(longint'(1) <<< 31);
      1:       return (longint'(1) <<< 31) - 1;
      2:       return -1;
      3:       return longint'($urandom_range(0, 20000)) - 10000;
      default: return longint'($signed($urandom()));
    endcase
  endfunction

  function automatic longint pick_unsigned();
    unique case ($urandom_range(0, 7))
      0:       return 64'hFFFF_FFFF;
      1:       return 64'hFFFF_FFFE;
      2:       return 0;
      3:       return 64'h4000_0000 + longint'($urandom_range(0, 20000)) - 10000;
      default: return longint'($urandom());
    endcase
  endfunction

  function automatic prop_case_t random_prop(int channel);
    prop_case_t value;
    value.channel     = channel;
    value.samples     = $urandom_range(0, 3) == 0 ? pick_unsigned()
                                                  : 64 * longint'($urandom_range(9, 65535));
    value.carr_phase  = pick_unsigned();
    value.carr_freq   = pick_signed();
    value.code_chip   = $urandom_range(0, 3) == 0 ? 1022 : longint'($urandom_range(0, 1022));
    value.code_frac   = pick_unsigned();
    value.code_rate   = pick_unsigned();
    value.start_epoch = 1'($urandom_range(0, 1));
    value.host_loop   = channel_host[channel];
    value.generation  = $urandom_range(0, 5) == 0 ? (channel_gen[channel] + 1) % 256
                                                  : channel_gen[channel];
    return value;
  endfunction

  // The bit and lock stage answers after a random delay within its limit,
  // or after the limit itself when post_slowest is set
  int unsigned post_delay = 0;
  bit          post_busy = 1'b0;
  bit          post_slowest = 1'b0;
  prop_post_t  post_seen;

  always @(posedge core_clk) begin
    post_done <= 1'b0;
    if (core_rst_n && post_prop.valid) begin
      post_seen = post_prop;
      post_busy = 1'b1;
      post_idle <= 1'b0;
      post_delay = post_slowest ? POST_PROP_LIMIT - 2 : $urandom_range(0, POST_PROP_LIMIT - 2);
      if (post_delay > post_delay_worst) begin
        post_delay_worst = post_delay;
      end
    end else if (post_busy) begin
      if (post_delay == 0) begin
        post_done <= 1'b1;
        post_idle <= 1'b1;
        post_busy = 1'b0;
      end else begin
        post_delay--;
      end
    end
  end

  task automatic propagate_one(prop_case_t value);
    prop_expected_t want;
    int unsigned    waited;
    bit             post_checked;
    want = propagate(value);

    waited = 0;
    while (!loop_idle) begin
      @(negedge core_clk);
      waited++;
      if (waited > 20000) begin
        $error("loop not idle before propagation");
        errors++;
        return;
      end
    end

    @(negedge core_clk);
    prop_request             = '0;
    prop_request.valid       = 1'b1;
    prop_request.channel     = channel_t'(value.channel);
    prop_request.samples     = PROP_SAMPLES_W'(value.samples);
    prop_request.carr_phase  = NCO_W'(value.carr_phase);
    prop_request.carr_freq   = NCO_W'(value.carr_freq);
    prop_request.code_chip   = CHIP_W'(value.code_chip);
    prop_request.code_frac   = NCO_W'(value.code_frac);
    prop_request.code_rate   = NCO_W'(value.code_rate);
    prop_request.start_epoch = value.start_epoch;
    prop_request.host_loop   = value.host_loop;
    prop_request.generation  = GEN_W'(value.generation);
    post_seen.valid = 1'b0;
    @(negedge core_clk);
    prop_request = '0;

    waited = 1;
    post_checked = 1'b0;
    while (!prop_answer.valid && waited <= PROP_LIMIT + 4) begin
      if (post_seen.valid && !post_checked) begin
        post_checked = 1'b1;
        if (int'(post_seen.channel) != value.channel
            || longint'(post_seen.epochs) != want.code_epochs + longint'(value.start_epoch)) begin
          errors++;
          $error("channel %0d bit stage given channel %0d and %0d epochs, expected %0d",
                 value.channel, post_seen.channel, post_seen.epochs,
                 want.code_epochs + longint'(value.start_epoch));
        end
      end
      @(negedge core_clk);
      waited++;
    end
    if (!prop_answer.valid || !post_checked) begin
      errors++;
      $error("channel %0d propagation not answered within %0d cycles", value.channel, waited);
      return;
    end
    if (waited > prop_worst) begin
      prop_worst = waited;
    end
    props_checked++;
    props_filter += int'(want.filter);
    props_host += int'(value.host_loop && loops.channels[value.channel].valid);
    props_old_generation += int'(!value.host_loop && loops.channels[value.channel].valid
                                 && loops.channels[value.channel].generation != value.generation);
    props_negative += int'(want.filter && want.carr_freq < 0);
    props_clamped += int'(want.clamped);
    if (int'(prop_answer.channel) != value.channel
        || longint'(prop_answer.carr_freq) != (want.carr_freq & 64'hFFFF_FFFF)
        || longint'(prop_answer.code_rate) != want.code_rate
        || longint'(prop_answer.carr_phase) != want.carr_phase
        || longint'(prop_answer.carr_cycles) != want.carr_cycles
        || longint'(prop_answer.code_frac) != want.code_frac
        || longint'(prop_answer.code_chip) != want.code_chip
        || longint'(prop_answer.chip_steps) != want.chip_steps
        || longint'(prop_answer.code_epochs) != want.code_epochs) begin
      errors++;
      $error({"channel %0d n %0d P %08h F %0d C %0d Rc %08h V %08h: got F %08h V %08h P' %08h",
              " W %0d Rc' %08h C' %0d steps %0d N %0d, expected %08h %08h %08h %0d %08h %0d %0d %0d"},
             value.channel, value.samples, value.carr_phase, value.carr_freq, value.code_chip,
             value.code_frac, value.code_rate, prop_answer.carr_freq, prop_answer.code_rate,
             prop_answer.carr_phase, prop_answer.carr_cycles,
             prop_answer.code_frac, prop_answer.code_chip, prop_answer.chip_steps,
             prop_answer.code_epochs, want.carr_freq & 64'hFFFF_FFFF, want.code_rate,
             want.carr_phase, want.carr_cycles, want.code_frac,
             want.code_chip, want.chip_steps, want.code_epochs);
    end
    loops.resume(value.channel);
    @(negedge core_clk);
  endtask

  // Extreme values first, then random channels as after a sleep
  task automatic propagation_extremes();
    prop_case_t value;
    longint     freqs[4];
    longint     rates[4];
    freqs = '{-(longint'(1) <<< 31), (longint'(1) <<< 31) - 1, -1, 0};
    rates = '{64'hFFFF_FFFF, 64'hFFFF_FFFE, 64'h4000_0000, 0};
    foreach (freqs[f]) begin
      foreach (rates[r]) begin
        value.channel     = (4 * f + r) % NUM_CHANNELS;
        value.samples     = (f + r) % 2 == 0 ? 64'hFFFF_FFFF : 64'hFFFF_FFC0;
        value.carr_phase  = r % 2 == 0 ? 64'hFFFF_FFFF : 0;
        value.carr_freq   = freqs[f];
        value.code_chip   = 1022;
        value.code_frac   = f % 2 == 0 ? 64'hFFFF_FFFF : 0;
        value.code_rate   = rates[r];
        value.start_epoch = 1'(f);
        value.host_loop   = 1'b1;
        value.generation  = channel_gen[value.channel];
        propagate_one(value);
      end
    end
    value = random_prop(3);
    value.samples = 0;
    propagate_one(value);
    value = random_prop(4);
    value.samples = 1;
    value.code_chip = 0;
    propagate_one(value);
  endtask

  // ---------------------------------------------------------------------------
  // Propagation rates
  // ---------------------------------------------------------------------------
  localparam logic [3:0] STATE_FREQ_LOW = 4'd3;
  localparam logic [3:0] STATE_FREQ_HIGH = 4'd4;
  localparam logic [3:0] STATE_CODE = 4'd5;
  localparam logic [3:0] STATE_CARR_BASE = 4'd6;
  localparam logic [3:0] STATE_CODE_BASE = 4'd7;

  // Loads B, C, F0 and V0 of a channel into the state RAM and the model alike,
  // for values that the loop reaches only after a long run
  task automatic load_loop_state(int channel, longint frequency, longint code, longint carr_base,
                                 longint code_base);
    u_dut.u_datapath.u_state_ram.backdoor_write({channel_t'(channel), STATE_FREQ_LOW},
                                                 32'(frequency));
    u_dut.u_datapath.u_state_ram.backdoor_write({channel_t'(channel), STATE_FREQ_HIGH},
                                                 {16'h0000, 16'(frequency >> 32)});
    u_dut.u_datapath.u_state_ram.backdoor_write({channel_t'(channel), STATE_CODE}, 32'(code));
    u_dut.u_datapath.u_state_ram.backdoor_write({channel_t'(channel), STATE_CARR_BASE},
                                                 32'(carr_base));
    u_dut.u_datapath.u_state_ram.backdoor_write({channel_t'(channel), STATE_CODE_BASE},
                                                 32'(code_base));
    loops.channels[channel].frequency = wrap_bits(frequency, 48);
    loops.channels[channel].code      = wrap_bits(code, 32);
    loops.channels[channel].carr_base = wrap_bits(carr_base, 32);
    loops.channels[channel].code_base = code_base & 64'hFFFF_FFFF;
  endtask

  function automatic prop_case_t loop_prop(int channel, bit host_loop, int generation);
    prop_case_t value;
    value            = random_prop(channel);
    value.host_loop  = host_loop;
    value.generation = generation;
    return value;
  endfunction

  // Four hardware-loop channels with a loop state, each propagated with the
  // bit stage at its slowest
  task automatic propagation_rates();
    loop_config_t settings;
    longint       base;
    settings = reset_config();
    settings.mantissa[K_AID] = 65535;
    settings.shift[K_AID] = 0;
    loops.settings = settings;
    loop_cfg = pack_config(settings);
    for (int c = 10; c < 14; c++) begin
      channel_gen[c]  = (channel_gen[c] + 1) % 256;
      channel_host[c] = 1'b0;
      channel_sbas[c] = 1'b0;
      bits.synced[c]  = 1'b0;
    end
    for (int k = 0; k < 4; k++) begin
      send(10, strong_sums(), 11, strong_sums(), 3000 + 64 * longint'(k));
      idle(2 * DUMP_CYCLES);
      send(12, strong_sums(), 13, strong_sums(), 3000 + 64 * longint'(k));
      idle(2 * DUMP_CYCLES);
    end
    wait_drained(cycle, "propagation rates");
    post_slowest = 1'b1;

    // Filter rates, a state of an older generation, and host-loop mode
    propagate_one(loop_prop(10, 1'b0, channel_gen[10]));
    propagate_one(loop_prop(11, 1'b0, (channel_gen[11] + 1) % 256));
    propagate_one(loop_prop(12, 1'b1, channel_gen[12]));

    // Aiding clamped above and below, and a negative filter frequency
    base = 1_000_000;
    load_loop_state(13, ((base + (longint'(1) <<< 25) + 12345) <<< 16) + 23130, -7_000_000,
                    base, 64'h4000_0000);
    propagate_one(loop_prop(13, 1'b0, channel_gen[13]));
    load_loop_state(13, ((-base - (longint'(1) <<< 25) - 777) <<< 16) + 42405, 3_000_000,
                    -base, 64'h3FFF_0000);
    propagate_one(loop_prop(13, 1'b0, channel_gen[13]));
    load_loop_state(13, (-1_498_000 <<< 16) + 40000, -123456, -1_500_000, 64'h4000_1234);
    propagate_one(loop_prop(13, 1'b0, channel_gen[13]));
    settings.shift[K_AID] = 31;
    loops.settings = settings;
    loop_cfg = pack_config(settings);
    propagate_one(loop_prop(13, 1'b0, channel_gen[13]));
    post_slowest = 1'b0;

    // The next dumps step the filters from the loaded state
    for (int k = 0; k < 2; k++) begin
      send(13, strong_sums(), -1, strong_sums(), 3400 + 64 * longint'(k));
      idle(2 * DUMP_CYCLES);
    end
    wait_drained(cycle, "after propagation rates");
    loops.settings = reset_config();
    loop_cfg = pack_config(loops.settings);
  endtask

  task automatic propagation_round();
    int order[NUM_CHANNELS];
    foreach (order[c]) begin
      order[c] = c;
    end
    order.shuffle();
    for (int k = 0; k < $urandom_range(1, NUM_CHANNELS); k++) begin
      propagate_one(random_prop(order[k]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned table_spec[14];
    int unsigned seed;
    longint      clock_before;
    int unsigned dumps_before;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 32'h4d4e4d01;
    end
    $display("tb_loop: seed %0d", seed);
    process::self().srandom(seed);
    dump = '{default: '0};
    loop_cfg = pack_config(loops.settings);
    table_spec = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};
    foreach (table_spec[i]) begin
      if (angle_step(i) != table_spec[i]) begin
        $error("angle table %0d: %0d from atan, %0d listed", i, angle_step(i), table_spec[i]);
        errors++;
      end
    end
    foreach (channel_gen[c]) begin
      channel_gen[c]  = c;
      channel_host[c] = 1'b1;
    end
    reset_model();

    idle(4);
    core_rst_n = 1'b1;

    // A dump in the first cycle out of reset
    channel_gen[0] = 9;
    send(0, random_sums(), -1, random_sums(), 5);
    wait_drained(cycle, "first");

    // Status of channels left out of a propagation, alone
    if ($test$plusargs("sleep_gap")) begin
      string name;
      status_unpropagated_sleep();
      if (errors != 0) begin
        $fatal(1, "tb_loop: FAIL, %0d errors", errors);
      end
      void'($value$plusargs("test=%s", name));
      $display("TEST PASSED %s", name);
      $finish;
    end

    clock_before = clock_on_cycles;
    dumps_before = dumps_sent;
    directed();
    $display("tb_loop: directed, %0d loop clock cycles for %0d dumps", clock_on_cycles - clock_before,
             dumps_sent - dumps_before);
    bit_periods(BIT_DUMPS);
    propagation_extremes();
    propagation_rates();
    $display("tb_loop: %0d bit intervals closed", loops.bit_intervals);
    if (loops.bit_intervals < BIT_DUMPS / 5) begin
      $error("too few bit intervals");
      errors++;
    end
    block_timing(TIMING_ROUNDS);
    $display("tb_loop: block timing, %0d rounds of 24 epochs in one block", TIMING_ROUNDS);
    status_across_sleep();
    for (int b = 0; b < RANDOM_BURSTS; b++) begin
      burst(b);
      if (b % (RANDOM_BURSTS / PROP_ROUNDS) == 1) begin
        propagation_round();
      end
    end
    test_enable = 1'b0;

    $display("tb_loop: %0d dumps, %0d records checked, %0d with FLL_VALID, worst drain %0d cycles",
             dumps_sent, records_checked, fll_valid_checked, worst_drain);
    $display("tb_loop: %0d updates and %0d results checked, %0d lock flags and %0d C/N0 values set",
             updates_checked, results_checked, locks_seen, cn0_seen);
    if (updates_checked == 0 || locks_seen == 0 || cn0_seen == 0) begin
      $error("hardware-loop outputs not exercised");
      errors++;
    end
    $display("tb_loop: %0d intervals with the FLL back after a hold", loops.fll_resumed);
    if (loops.fll_resumed == 0) begin
      $error("FLL never resumed after a loss of phase lock");
      errors++;
    end
    $display("tb_loop: %0d propagations checked, worst %0d cycles with the bit stage at %0d",
             props_checked, prop_worst, post_delay_worst);
    if (props_checked < 20 || prop_worst > PROP_LIMIT) begin
      $error("propagations not exercised or too slow");
      errors++;
    end
    $display("tb_loop: propagation rates from the filters %0d, old generation %0d, host loop %0d",
             props_filter, props_old_generation, props_host);
    $display("tb_loop: clamped code aid %0d, negative filter frequency %0d", props_clamped,
             props_negative);
    if (props_filter < 5 || props_old_generation == 0 || props_host == 0 || props_clamped < 2
        || props_negative == 0) begin
      $error("propagation rate cases not reached");
      errors++;
    end
    $display("tb_loop: loop clock on for %0d of %0d cycles", clock_on_cycles, cycle);
    if (errors != 0 || records_checked == 0) begin
      $fatal(1, "tb_loop: FAIL, %0d errors", errors);
    end
    $display("TEST PASSED tb_loop");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "tb_loop: FAIL, time-out");
  end

endmodule
