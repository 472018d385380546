// =============================================================================
// tb_trk_smoke.sv : tracking engines against a behavioural channel model
// =============================================================================

module tb_trk_smoke;

  import mnm_pkg::*;

  localparam longint unsigned NUM_BLOCKS = 560;
  localparam longint unsigned SAMPLES_PER_BLOCK = 64;
  localparam longint unsigned CHANNEL_COUNT = 24;
  localparam int unsigned NUM_SAMPLES = int'(NUM_BLOCKS * SAMPLES_PER_BLOCK);
  localparam int unsigned SAMPLE_CYCLES = 20;
  localparam int unsigned NUM_SATELLITES = 4;
  localparam longint unsigned NCO_ONE = 64'h1_0000_0000;
  localparam longint unsigned CODE_MODULUS = 64'd1023 * NCO_ONE;
  localparam real SIGNAL_AMPLITUDE = 0.6;
  localparam int PROMPT_MINIMUM = 1500;
  localparam longint unsigned BUSY_FIRST_BLOCK = 30;
  localparam longint unsigned BUSY_LAST_BLOCK = 130;
  localparam int unsigned PENDING_LIMIT = 2560;
  localparam longint unsigned RESTART_BLOCKS = 150;
  localparam int unsigned SEED = 20261;
  localparam longint unsigned MAX_CYCLES = 1_100_000;

  // ---------------------------------------------------------------------------
  // Clock, reset and gated engine clocks
  // ---------------------------------------------------------------------------
  logic core_clk = 1'b0;
  logic core_rst_n = 1'b1;
  logic eng0_clk;
  logic eng1_clk;
  logic [NUM_ENGINES-1:0] busy;
  logic [NUM_ENGINES-1:0] clk_en_q;

  always #6 core_clk = ~core_clk;

  // Same registered enable as the power unit with gating on
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      clk_en_q <= '0;
    end else begin
      clk_en_q <= busy;
    end
  end

  mnm_clk_gate u_gate0 (
      .clk      (core_clk),
      .clk_en   (clk_en_q[0]),
      .test_en  (1'b0),
      .clk_gated(eng0_clk)
  );

  mnm_clk_gate u_gate1 (
      .clk      (core_clk),
      .clk_en   (clk_en_q[1]),
      .test_en  (1'b0),
      .clk_gated(eng1_clk)
  );

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  sample_strobe_t                            fe_trk_sample;
  logic                       [RXTIME_W-3:0] fe_trk_index;
  latch_t                                    tbase_trk_latch;
  commit_req_t                               host_trk_commit;
  trk_status_t                               trk_host_status;
  dump_t                                     trk_loop_dump      [NUM_ENGINES];
  loop_update_t                              loop_trk_update;
  block_report_t                             trk_tbase_report   [NUM_ENGINES];
  block_mask_t                               trk_tbase_mask;
  mnm_trk_pkg::codegen_ctrl_t                trkeng_codegen_ctrl[NUM_ENGINES];
  mnm_trk_pkg::codegen_out_t                 codegen_trkeng_out [NUM_ENGINES];

  mnm_trkeng u_trkeng (
      .core_clk           (core_clk),
      .eng0_clk           (eng0_clk),
      .eng1_clk           (eng1_clk),
      .core_rst_n         (core_rst_n),
      .fe_trk_sample      (fe_trk_sample),
      .fe_trk_index       (fe_trk_index),
      .tbase_rxtime       ('0),
      .tbase_trk_latch    (tbase_trk_latch),
      .host_trk_commit    (host_trk_commit),
      .trk_host_status    (trk_host_status),
      .trk_loop_dump      (trk_loop_dump),
      .loop_trk_update    (loop_trk_update),
      .trk_tbase_report   (trk_tbase_report),
      .trk_tbase_mask     (trk_tbase_mask),
      .trk_pwr_eng_busy   (busy),
      .pwr_trk_sleep      ('0),
      .trk_pwr_sleep      (),
      .trk_loop_prop      (),
      .loop_trk_prop      ('0),
      .trk_tbase_prop     (),
      .trkeng_codegen_ctrl(trkeng_codegen_ctrl),
      .codegen_trkeng_out (codegen_trkeng_out)
  );

  mnm_codegen u_codegen0 (
      .eng_clk            (eng0_clk),
      .rst_n              (core_rst_n),
      .trkeng_codegen_ctrl(trkeng_codegen_ctrl[0]),
      .codegen_trkeng_out (codegen_trkeng_out[0])
  );

  mnm_codegen u_codegen1 (
      .eng_clk            (eng1_clk),
      .rst_n              (core_rst_n),
      .trkeng_codegen_ctrl(trkeng_codegen_ctrl[1]),
      .codegen_trkeng_out (codegen_trkeng_out[1])
  );

  // ---------------------------------------------------------------------------
  // Gold codes, written from the stage description
  // ---------------------------------------------------------------------------
  typedef bit code_t[1023];

  function automatic bit [9:0] g2_init_for_delay(int unsigned delay);
    bit [10:1] g2;
    bit        feedback;
    bit [ 9:0] init;
    g2 = '1;
    for (int unsigned step = 0; step < (1023 - delay) % 1023; step++) begin
      feedback = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
      g2 = {g2[9:1], feedback};
    end
    for (int stage = 1; stage <= 10; stage++) begin
      init[10-stage] = g2[stage];
    end
    return init;
  endfunction

  function automatic void make_code(bit [9:0] g2_init, output code_t code);
    bit [10:1] g1;
    bit [10:1] g2;
    bit        feedback1;
    bit        feedback2;
    g1 = '1;
    for (int stage = 1; stage <= 10; stage++) begin
      g2[stage] = g2_init[10-stage];
    end
    for (int chip = 0; chip < 1023; chip++) begin
      code[chip] = g1[10] ^ g2[10];
      feedback1  = g1[3] ^ g1[10];
      feedback2  = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
      g1         = {g1[9:1], feedback1};
      g2         = {g2[9:1], feedback2};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sky
  // ---------------------------------------------------------------------------
  typedef struct {
    bit [9:0]        g2_init;
    longint unsigned code_start;
    int unsigned     code_rate;
    int unsigned     carr_start;
    int              carr_freq;
    code_t           code;
  } satellite_t;

  satellite_t satellites[NUM_SATELLITES];
  sample_t    samples   [   NUM_SAMPLES];

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom()) + 1.0) / 4294967297.0;
    u2 = real'($urandom()) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.141592653589793 * u2);
  endfunction

  function automatic longint unsigned code_position(int unsigned index, longint unsigned sample);
    return (satellites[index].code_start + sample * satellites[index].code_rate) % CODE_MODULUS;
  endfunction

  function automatic int unsigned carrier_phase(int unsigned index, longint unsigned sample);
    return int'(longint'(satellites[index].carr_start) + longint'(sample) *
                longint'(satellites[index].carr_freq));
  endfunction

  task automatic make_sky();
    int unsigned delays     [NUM_SATELLITES] = '{5, 139, 255, 512};
    int          dopplers   [NUM_SATELLITES] = '{1200, -2300, 400, -650};
    int unsigned start_chip;
    for (int unsigned index = 0; index < NUM_SATELLITES; index++) begin
      satellites[index].g2_init    = g2_init_for_delay(delays[index]);
      start_chip                   = $urandom() % 1023;
      satellites[index].code_start = longint'(start_chip) * NCO_ONE + longint'($urandom());
      // 1.023 Mcps at 4.092 Msps with code Doppler
      satellites[index].code_rate  = 32'h4000_0000 + int'(dopplers[index] * 699 / 1000);
      satellites[index].carr_start = $urandom();
      satellites[index].carr_freq  = int'(real'(dopplers[index]) / 4.092e6 * 4294967296.0);
      make_code(satellites[index].g2_init, satellites[index].code);
    end
    for (int unsigned sample = 0; sample < NUM_SAMPLES; sample ++) begin
      real value_i;
      real value_q;
      value_i = gaussian();
      value_q = gaussian();
      for (int unsigned index = 0; index < NUM_SATELLITES; index++) begin
        int  chip;
        real angle;
        real sign;
        chip = int'(code_position(index, longint'(sample)) >> 32);
        angle = 2.0 * 3.141592653589793 * real'(carrier_phase(index, longint'(sample))) /
            4294967296.0;
        sign = satellites[index].code[chip] ? -1.0 : 1.0;
        value_i += SIGNAL_AMPLITUDE * sign * $cos(angle);
        value_q += SIGNAL_AMPLITUDE * sign * $sin(angle);
      end
      samples[sample].i_sign = value_i < 0.0;
      samples[sample].i_mag  = value_i >= 1.0 || value_i <= -1.0;
      samples[sample].q_sign = value_q < 0.0;
      samples[sample].q_mag  = value_q >= 1.0 || value_q <= -1.0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sample stream
  // ---------------------------------------------------------------------------
  int unsigned cycle_count = 0;
  int unsigned next_sample = 0;
  int unsigned sample_phase = 0;
  bit          stream_on = 1'b0;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fe_trk_sample <= '0;
      fe_trk_index  <= '0;
      next_sample   <= 0;
      sample_phase  <= 0;
    end else begin
      cycle_count <= cycle_count + 1;
      fe_trk_sample.valid <= 1'b0;
      if (stream_on && next_sample < NUM_SAMPLES) begin
        sample_phase <= sample_phase == SAMPLE_CYCLES - 1 ? 0 : sample_phase + 1;
        if (sample_phase == 0) begin
          fe_trk_sample.valid  <= 1'b1;
          fe_trk_sample.sample <= samples[next_sample];
          fe_trk_index         <= (RXTIME_W - 2)'(next_sample);
          next_sample          <= next_sample + 1;
        end
      end
    end
  end

  always @(posedge core_clk) begin
    if (longint'(cycle_count) > max_cycles) begin
      $display("TEST FAILED %s: no result within %0d cycles", test_name, max_cycles);
      $finish;
    end
  end

  function automatic longint unsigned filling_block();
    return longint'(next_sample) / SAMPLES_PER_BLOCK;
  endfunction

  // ---------------------------------------------------------------------------
  // Host commits and loop updates
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned     channel;
    commit_kind_e    kind;
    channel_shadow_t shadow;
    longint unsigned block;
  } commit_log_t;

  typedef struct {
    int unsigned     channel;
    int unsigned     generation;
    longint unsigned target;
    int unsigned     carr_freq;
    int unsigned     code_rate;
  } update_log_t;

  commit_log_t     commits        [           $];
  update_log_t     updates        [           $];
  int              errors = 0;
  int unsigned     generations    [NUM_CHANNELS];
  int unsigned     done_count = 0;
  string           test_name;
  longint unsigned max_cycles;
  longint unsigned done_block = 0;

  always @(posedge core_clk) begin
    if (core_rst_n && trk_host_status.done) begin
      done_count <= done_count + 1;
      done_block <= longint'(trk_host_status.commit_block);
    end
  end

  // Commits are written away from block boundaries, so the block at which a
  // satellite channel starts is known when its shadow values are formed.
  task automatic wait_block(longint unsigned block);
    while (filling_block() < block || next_sample % BLOCK_SAMPLES < 4 ||
           next_sample % BLOCK_SAMPLES > 56) begin
      @(posedge core_clk);
    end
  endtask

  task automatic commit(int unsigned channel, commit_kind_e kind, channel_shadow_t shadow,
                        bit at_once = 1'b0);
    commit_log_t     entry;
    longint unsigned filling;
    int unsigned     waited;
    int unsigned     done_before;
    if (!at_once) @(posedge core_clk);
    filling = filling_block();
    host_trk_commit.valid   <= 1'b1;
    host_trk_commit.channel <= channel_t'(channel);
    host_trk_commit.kind    <= kind;
    host_trk_commit.shadow  <= shadow;
    done_before = done_count;
    @(posedge core_clk);
    host_trk_commit.valid <= 1'b0;
    waited = 0;
    while (done_count == done_before) begin
      @(posedge core_clk);
      waited++;
      if (waited > PENDING_LIMIT) begin
        $error("commit to channel %0d still pending after %0d cycles", channel, waited);
        errors++;
        return;
      end
    end
    entry.channel = channel;
    entry.kind    = kind;
    entry.shadow  = shadow;
    entry.block   = done_block;
    if (entry.block + 1 < filling || entry.block > filling + 1) begin
      $error("commit to channel %0d took effect at block %0d, written while block %0d filled",
             channel, entry.block, filling);
      errors++;
    end
    if (kind == COMMIT_FULL) begin
      generations[channel] = (generations[channel] + 1) % 256;
    end
    commits.push_back(entry);
  endtask

  // Shadow values that put a channel exactly on a satellite at a block start
  function automatic channel_shadow_t satellite_shadow(int unsigned index, longint unsigned block);
    channel_shadow_t shadow;
    longint unsigned position;
    position                 = code_position(index, block * BLOCK_SAMPLES);
    shadow                   = '0;
    shadow.g2_init           = satellites[index].g2_init;
    shadow.code_chip         = CHIP_W'(position >> 32);
    shadow.code_frac         = position[31:0];
    shadow.code_rate         = satellites[index].code_rate;
    shadow.carr_phase        = carrier_phase(index, block * BLOCK_SAMPLES);
    shadow.carr_freq         = satellites[index].carr_freq;
    shadow.early_offset      = 8'd128;
    shadow.very_early_offset = 9'd256;
    shadow.host_loop         = 1'b1;
    return shadow;
  endfunction

  function automatic channel_shadow_t random_shadow(bit [9:0] g2_init);
    channel_shadow_t shadow;
    shadow                   = '0;
    shadow.g2_init           = g2_init;
    shadow.code_chip         = CHIP_W'($urandom() % 1023);
    shadow.code_frac         = $urandom();
    shadow.code_rate         = 32'h4000_0000 + ($urandom() % 4096) - 2048;
    shadow.carr_phase        = $urandom();
    shadow.carr_freq         = ($urandom() % 8192) * 4096 - 32'h0100_0000;
    shadow.early_offset      = 8'($urandom());
    shadow.very_early_offset = 9'($urandom());
    shadow.host_loop         = 1'($urandom());
    shadow.sbas              = 1'($urandom());
    return shadow;
  endfunction

  task automatic loop_update(int unsigned channel, int unsigned generation, longint unsigned target,
                             int unsigned carr_freq, int unsigned code_rate);
    update_log_t entry;
    @(posedge core_clk);
    loop_trk_update.valid        <= 1'b1;
    loop_trk_update.channel      <= channel_t'(channel);
    loop_trk_update.generation   <= GEN_W'(generation);
    loop_trk_update.target_block <= block_t'(target);
    loop_trk_update.carr_freq    <= carr_freq;
    loop_trk_update.code_rate    <= code_rate;
    @(posedge core_clk);
    loop_trk_update.valid <= 1'b0;
    entry = '{channel, generation, target, carr_freq, code_rate};
    updates.push_back(entry);
  endtask

  // ---------------------------------------------------------------------------
  // Latch schedule
  // ---------------------------------------------------------------------------
  longint unsigned latch_blocks         [3] = '{60, 200, 300};
  int unsigned     latch_positions      [3] = '{17, 63, 0};
  int unsigned     latch_index = 0;
  bit              latch_enabled = 1'b1;

  always_ff @(posedge core_clk) begin
    if (latch_index < 3) begin
      tbase_trk_latch.valid    <= 1'b1;
      tbase_trk_latch.block    <= block_t'(latch_blocks[latch_index]);
      tbase_trk_latch.position <= BLOCK_POS_W'(latch_positions[latch_index]);
      if (filling_block() > latch_blocks[latch_index] + 2) begin
        latch_index <= latch_index + 1;
      end
    end else begin
      tbase_trk_latch.valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  block_report_t   reports            [longint unsigned];
  channel_mask_t   masks              [longint unsigned];
  dump_t           dumps              [NUM_CHANNELS]     [$];
  longint unsigned busy_cycles        [ NUM_ENGINES];
  longint unsigned window_cycles = 0;
  int unsigned     pending_cycles = 0;

  function automatic longint unsigned report_key(longint unsigned block, int unsigned channel);
    return block * CHANNEL_COUNT + longint'(channel);
  endfunction

  always @(posedge core_clk) begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (!core_rst_n) begin
        continue;
      end
      if (trk_tbase_report[engine].valid) begin
        longint unsigned key;
        key = report_key(longint'(trk_tbase_report[engine].block),
                         int'(trk_tbase_report[engine].channel));
        if (reports.exists(key)) begin
          $error("second report for channel %0d block %0d", trk_tbase_report[engine].channel,
                 trk_tbase_report[engine].block);
          errors++;
        end
        reports[key] = trk_tbase_report[engine];
      end
      if (trk_loop_dump[engine].valid) begin
        dumps[trk_loop_dump[engine].channel].push_back(trk_loop_dump[engine]);
      end
    end
    if (core_rst_n && trk_tbase_mask.valid) begin
      masks[longint'(trk_tbase_mask.block)] = trk_tbase_mask.channels;
    end

    if (filling_block() >= BUSY_FIRST_BLOCK && filling_block() < BUSY_LAST_BLOCK) begin
      window_cycles++;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        busy_cycles[engine] += longint'(clk_en_q[engine]);
      end
    end

    if (!$past(
            core_rst_n
        ) && core_rst_n && (trk_host_status.pending || trk_host_status.done ||
                            trk_host_status.enabled != '0)) begin
      $error("status not cleared by the core reset");
      errors++;
    end
    pending_cycles = trk_host_status.pending ? pending_cycles + 1 : 0;
    if (pending_cycles > PENDING_LIMIT) begin
      $error("commit pending for more than %0d cycles", PENDING_LIMIT);
      errors++;
    end
  end

  // ---------------------------------------------------------------------------
  // Channel model
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          enabled;
    int unsigned phase;
    int unsigned freq;
    int unsigned chip;
    int unsigned frac;
    int unsigned rate;
    int          early;
    int          very_early;
    bit          host_loop;
    int unsigned generation;
    int          acc[10];
    bit          first_epoch;
    bit          epoch_in;
    int          wrap_in;
    code_t       code;
    bit          update_valid;
    update_log_t update;
  } model_channel_t;

  model_channel_t model    [NUM_CHANNELS];
  int             cos_table[          16];
  int             sin_table[          16];

  function automatic int wrap18(int value);
    return int'(signed'(value[17:0]));
  endfunction

  function automatic int sample_value(bit sign, bit magnitude);
    int value;
    value = magnitude ? 3 : 1;
    return sign ? -value : value;
  endfunction

  task automatic check_field(string name, int unsigned channel, longint unsigned block, longint got,
                             longint expected);
    if (got != expected) begin
      $error("channel %0d block %0d: %s is %0d, expected %0d", channel, block, name, got, expected);
      errors++;
    end
  endtask

  task automatic run_model(longint unsigned last_block);
    int          dump_index          [NUM_CHANNELS];
    int unsigned commit_index = 0;
    int          satellite_of        [NUM_CHANNELS];
    int unsigned checked_dumps = 0;
    int unsigned checked_reports = 0;

    for (int p = 0; p < 16; p++) begin
      cos_table[p] = int'($floor(4.0 * $cos((real'(p) + 0.5) * 3.141592653589793 / 8.0) + 0.5));
      sin_table[p] = int'($floor(4.0 * $sin((real'(p) + 0.5) * 3.141592653589793 / 8.0) + 0.5));
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      model[channel].enabled      = 1'b0;
      model[channel].generation   = 0;
      model[channel].update_valid = 1'b0;
      dump_index[channel]         = 0;
      satellite_of[channel]       = -1;
    end

    for (longint unsigned block = 0; block <= last_block; block++) begin
      channel_mask_t expected_mask;

      // Commits first, then loop updates
      while (commit_index < commits.size() && commits[commit_index].block == block) begin
        commit_log_t entry;
        entry = commits[commit_index++];
        case (entry.kind)
          COMMIT_FULL: begin
            model[entry.channel].enabled     = 1'b1;
            model[entry.channel].phase       = entry.shadow.carr_phase;
            model[entry.channel].freq        = entry.shadow.carr_freq;
            model[entry.channel].chip        = int'(entry.shadow.code_chip);
            model[entry.channel].frac        = entry.shadow.code_frac;
            model[entry.channel].rate        = entry.shadow.code_rate;
            model[entry.channel].early       = int'(entry.shadow.early_offset);
            model[entry.channel].very_early  = int'(entry.shadow.very_early_offset);
            model[entry.channel].host_loop   = entry.shadow.host_loop;
            model[entry.channel].generation  = (model[entry.channel].generation + 1) % 256;
            model[entry.channel].first_epoch = 1'b1;
            model[entry.channel].epoch_in    = 1'b0;
            model[entry.channel].wrap_in     = 0;
            foreach (model[entry.channel].acc[k]) model[entry.channel].acc[k] = 0;
            make_code(entry.shadow.g2_init, model[entry.channel].code);
          end
          COMMIT_RATE: begin
            model[entry.channel].freq = entry.shadow.carr_freq;
            model[entry.channel].rate = entry.shadow.code_rate;
          end
          default: model[entry.channel].enabled = 1'b0;
        endcase
      end
      foreach (updates[index]) begin
        if (updates[index].target == block) begin
          if (model[updates[index].channel].generation == updates[index].generation &&
              model[updates[index].channel].enabled) begin
            model[updates[index].channel].freq = updates[index].carr_freq;
            model[updates[index].channel].rate = updates[index].code_rate;
          end
        end
      end

      expected_mask = '0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        expected_mask[channel] = model[channel].enabled;
      end
      if (!masks.exists(block) && expected_mask != '0) begin
        $error("no schedule mask for block %0d", block);
        errors++;
      end else if (masks.exists(block) && masks[block] != expected_mask) begin
        $error("block %0d mask %h, expected %h", block, masks[block], expected_mask);
        errors++;
      end

      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        int              wraps;
        int              wraps_after;
        bit              epoch;
        bit              epoch_after;
        bit              latch;
        int unsigned     latch_position;
        int unsigned     latch_phase;
        int unsigned     latch_freq;
        int unsigned     latch_chip;
        int unsigned     latch_frac;
        bit              restart;
        longint unsigned key;
        if (!model[channel].enabled) continue;

        restart = 1'b0;
        foreach (commits[index]) begin
          if (commits[index].block == block && commits[index].channel == channel &&
              commits[index].kind == COMMIT_FULL) begin
            restart = 1'b1;
          end
        end
        wraps          = 0;
        wraps_after    = 0;
        epoch          = 1'b0;
        epoch_after    = 1'b0;
        latch          = 1'b0;
        latch_position = 0;
        latch_phase    = 0;
        latch_freq     = 0;
        latch_chip     = 0;
        latch_frac     = 0;
        for (int index = 0; index < 3; index++) begin
          if (latch_enabled && latch_blocks[index] == block) begin
            latch          = 1'b1;
            latch_position = latch_positions[index];
          end
        end

        for (int position = 0; position < BLOCK_SAMPLES; position++) begin
          sample_t         sample;
          int              value_i;
          int              value_q;
          int              wiped_i;
          int              wiped_q;
          int              p;
          int              offsets   [ 5];
          int              terms     [10];
          int unsigned     next_frac;
          longint unsigned sum;

          sample = samples[int'(block*SAMPLES_PER_BLOCK)+position];
          value_i = sample_value(sample.i_sign, sample.i_mag);
          value_q = sample_value(sample.q_sign, sample.q_mag);
          p = int'(model[channel].phase >> 28);
          wiped_i = value_i * cos_table[p] + value_q * sin_table[p];
          wiped_q = value_q * cos_table[p] - value_i * sin_table[p];

          // Prompt, early, late, very early, very late, in record order
          offsets = '{
              0,
              model[channel].early,
              -model[channel].early,
              model[channel].very_early,
              -model[channel].very_early
          };
          for (int replica = 0; replica < 5; replica++) begin
            int shift;
            int chip;
            int value;
            shift = int'($floor(real'(int'(model[channel].frac >> 24) + offsets[replica]) / 256.0));
            chip = (int'(model[channel].chip) + shift + 1023) % 1023;
            value = model[channel].code[chip] ? -1 : 1;
            terms[2*replica] = wiped_i * value;
            terms[2*replica+1] = wiped_q * value;
          end

          if (latch && position == latch_position) begin
            latch_phase = model[channel].phase;
            latch_freq  = model[channel].freq;
            latch_chip  = model[channel].chip;
            latch_frac  = model[channel].frac;
          end
          wraps += model[channel].wrap_in;
          if (latch && position > latch_position) wraps_after += model[channel].wrap_in;
          if (model[channel].epoch_in) begin
            epoch = 1'b1;
            if (latch && position > latch_position) epoch_after = 1'b1;
            if (model[channel].first_epoch) begin
              model[channel].first_epoch = 1'b0;
            end else begin
              int got_index;
              got_index = dump_index[channel]++;
              if (got_index >= dumps[channel].size()) begin
                $error("channel %0d: dump at block %0d position %0d missing", channel, block,
                       position);
                errors++;
              end else begin
                dump_t got;
                got = dumps[channel][got_index];
                check_field("dump block", channel, block, longint'(longint'(got.block)),
                            longint'(longint'(block)));
                check_field("dump position", channel, block, longint'(got.position),
                            longint'(position));
                check_field("dump generation", channel, block, longint'(got.generation),
                            longint'(model[channel].generation));
                check_field("dump host_loop", channel, block, longint'(got.host_loop),
                            longint'(model[channel].host_loop));
                check_field("P_I", channel, block, longint'(got.p_i),
                            longint'(model[channel].acc[0]));
                check_field("P_Q", channel, block, longint'(got.p_q),
                            longint'(model[channel].acc[1]));
                check_field("E_I", channel, block, longint'(got.e_i),
                            longint'(model[channel].acc[2]));
                check_field("E_Q", channel, block, longint'(got.e_q),
                            longint'(model[channel].acc[3]));
                check_field("L_I", channel, block, longint'(got.l_i),
                            longint'(model[channel].acc[4]));
                check_field("L_Q", channel, block, longint'(got.l_q),
                            longint'(model[channel].acc[5]));
                check_field("VE_I", channel, block, longint'(got.ve_i),
                            longint'(model[channel].acc[6]));
                check_field("VE_Q", channel, block, longint'(got.ve_q),
                            longint'(model[channel].acc[7]));
                check_field("VL_I", channel, block, longint'(got.vl_i),
                            longint'(model[channel].acc[8]));
                check_field("VL_Q", channel, block, longint'(got.vl_q),
                            longint'(model[channel].acc[9]));
                checked_dumps++;
              end
            end
            foreach (terms[k]) model[channel].acc[k] = terms[k];
          end else begin
            foreach (terms[k]) model[channel].acc[k] = wrap18(model[channel].acc[k] + terms[k]);
          end

          // Update into the next sample
          sum = longint'(model[channel].phase) + longint'(model[channel].freq);
          if (!model[channel].freq[31]) begin
            model[channel].wrap_in = sum[32] ? 1 : 0;
          end else begin
            model[channel].wrap_in = sum[32] ? 0 : -1;
          end
          model[channel].phase    = sum[31:0];
          sum                     = longint'(model[channel].frac) + longint'(model[channel].rate);
          next_frac               = sum[31:0];
          model[channel].frac     = next_frac;
          model[channel].epoch_in = 1'b0;
          if (sum[32]) begin
            if (model[channel].chip == 1022) begin
              model[channel].chip     = 0;
              model[channel].epoch_in = 1'b1;
            end else begin
              model[channel].chip++;
            end
          end
        end

        key = report_key(block, channel);
        if (!reports.exists(key)) begin
          $error("channel %0d: no report for block %0d", channel, block);
          errors++;
        end else begin
          block_report_t got;
          got = reports[key];
          check_field("wraps", channel, block, longint'(got.wraps), longint'(wraps));
          check_field("epoch", channel, block, longint'(got.epoch), longint'(epoch));
          check_field("restart", channel, block, longint'(got.restart), longint'(restart));
          check_field("latch", channel, block, longint'(got.latch), longint'(latch));
          check_field("wraps_after", channel, block, longint'(got.wraps_after),
                      longint'(wraps_after));
          check_field("epoch_after", channel, block, longint'(got.epoch_after),
                      longint'(epoch_after));
          check_field("latch phase", channel, block, longint'(got.latch_carr_phase),
                      longint'(latch_phase));
          check_field("latch freq", channel, block, longint'(got.latch_carr_freq),
                      longint'(latch_freq));
          check_field("latch chip", channel, block, longint'(got.latch_chip), longint'(latch_chip));
          check_field("latch frac", channel, block, longint'(got.latch_code_frac),
                      longint'(latch_frac));
          check_field("generation", channel, block, longint'(got.generation),
                      longint'(model[channel].generation));
          checked_reports++;
          reports.delete(key);
        end
      end
    end

    // Nothing left over
    foreach (reports[key]) begin
      if (key / CHANNEL_COUNT <= last_block) begin
        $error("unexpected report for channel %0d block %0d", key % CHANNEL_COUNT,
               key / CHANNEL_COUNT);
        errors++;
      end
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      foreach (dumps[channel][index]) begin
        if (index >= dump_index[channel] &&
            longint'(dumps[channel][index].block) <= last_block) begin
          $error("unexpected dump for channel %0d block %0d", channel, dumps[channel][index].block);
          errors++;
        end
      end
    end
    $display("model: %0d reports and %0d dumps compared", checked_reports, checked_dumps);

    // Prompt sign on the channels that sit on a satellite
    foreach (commits[index]) begin
      if (commits[index].kind == COMMIT_FULL) begin
        satellite_of[commits[index].channel] = -1;
        for (int sat = 0; sat < NUM_SATELLITES; sat++) begin
          if (commits[index].shadow.g2_init == satellites[sat].g2_init &&
              commits[index].shadow.host_loop && commits[index].shadow.early_offset == 8'd128) begin
            satellite_of[commits[index].channel] = sat;
          end
        end
      end
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (satellite_of[channel] >= 0) begin
        dump_t last;
        int    prompt_i;
        int    prompt_q;
        if (dumps[channel].size() == 0) begin
          $error("channel %0d on a satellite made no dump", channel);
          errors++;
        end else begin
          last     = dumps[channel][dumps[channel].size()-1];
          prompt_i = int'(last.p_i);
          prompt_q = int'(last.p_q);
          if (prompt_i < PROMPT_MINIMUM) begin
            $error("channel %0d prompt I %0d, expected above %0d", channel, prompt_i,
                   PROMPT_MINIMUM);
            errors++;
          end else begin
            $display("channel %0d prompt I %0d Q %0d", channel, prompt_i, prompt_q);
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenario
  // ---------------------------------------------------------------------------
  initial begin
    channel_shadow_t shadow;
    real             fraction[NUM_ENGINES];
    int unsigned     seed;

    if (!$value$plusargs("test=%s", test_name)) test_name = "trk_smoke";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = MAX_CYCLES;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("seed %0d", seed);
    host_trk_commit = '0;
    loop_trk_update = '0;
    tbase_trk_latch = '0;
    #1 core_rst_n = 1'b0;
    make_sky();

    repeat (10) @(posedge core_clk);
    core_rst_n <= 1'b1;
    repeat (5) @(posedge core_clk);
    stream_on <= 1'b1;

    // Eight channels on even numbers, four on satellites
    wait_block(2);
    for (int unsigned channel = 0; channel < 16; channel += 2) begin
      if (channel < 2 * NUM_SATELLITES) begin
        commit(channel, COMMIT_FULL, satellite_shadow(channel / 2, filling_block()));
      end else begin
        shadow = random_shadow(g2_init_for_delay(channel * 37));
        // Wraps every third and every fourth sample land on the latch samples
        if (channel == 10) shadow.carr_freq = 32'h5555_5556;
        if (channel == 12) shadow.carr_freq = 32'hC000_0000;
        commit(channel, COMMIT_FULL, shadow);
      end
    end

    // Rate change, loop updates current and stale, disables
    wait_block(140);
    shadow           = '0;
    shadow.carr_freq = satellites[1].carr_freq + 200;
    shadow.code_rate = satellites[1].code_rate + 3;
    commit(2, COMMIT_RATE, shadow);
    wait_block(160);
    loop_update(4, generations[4], filling_block() + 2, satellites[2].carr_freq - 100,
                satellites[2].code_rate - 1);
    loop_update(6, generations[6] - 1, filling_block() + 3, 32'h1234_5678, 32'h4100_0000);
    wait_block(180);
    commit(14, COMMIT_DISABLE, '0);
    wait_block(185);
    commit(20, COMMIT_DISABLE, '0);

    // Reprogramming an enabled channel, and a new odd channel
    wait_block(190);
    commit(6, COMMIT_FULL, satellite_shadow(3, filling_block()));
    wait_block(200);
    shadow = satellite_shadow(0, filling_block());
    shadow.early_offset = 8'd64;
    shadow.very_early_offset = 9'd300;
    commit(1, COMMIT_FULL, shadow);

    // A FULL commit just before a code epoch, which must give no dump
    wait_block(260);
    shadow = random_shadow(g2_init_for_delay(77));
    shadow.code_chip = 10'd1022;
    shadow.code_frac = 32'hF000_0000;
    commit(8, COMMIT_FULL, shadow);

    // Every channel enabled, twelve per engine
    wait_block(400);
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (!trk_host_status.enabled[channel]) begin
        commit(channel, COMMIT_FULL, random_shadow(g2_init_for_delay(channel * 41 + 3)));
      end
    end
    if (trk_host_status.enabled != '1) begin
      $error("channels %h enabled, expected all", trk_host_status.enabled);
      errors++;
    end

    // Core reset while the engines work on the second last block
    wait_block(NUM_BLOCKS - 1);
    repeat (200) @(posedge core_clk);
    core_rst_n <= 1'b0;

    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      fraction[engine] = real'(busy_cycles[engine]) / real'(window_cycles);
      $display("engine %0d clock enabled in %.1f%% of cycles with eight channels", engine,
               100.0 * fraction[engine]);
      if (fraction[engine] > 0.25) begin
        $error("engine %0d enable fraction above 25%%", engine);
        errors++;
      end
    end
    run_model(NUM_BLOCKS - 3);

    // Start again from reset, with a commit in the first cycle after it ends
    commits.delete();
    updates.delete();
    reports.delete();
    masks.delete();
    foreach (dumps[channel]) dumps[channel].delete();
    foreach (generations[channel]) generations[channel] = 0;
    latch_enabled = 1'b0;
    repeat (3) @(posedge core_clk);
    core_rst_n <= 1'b1;
    commit(5, COMMIT_FULL, satellite_shadow(2, 0), 1'b1);
    wait_block(3);
    commit(0, COMMIT_FULL, satellite_shadow(0, filling_block()));
    wait (longint'(next_sample) == RESTART_BLOCKS * SAMPLES_PER_BLOCK);
    repeat (3000) @(posedge core_clk);
    run_model(RESTART_BLOCKS - 3);

    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
