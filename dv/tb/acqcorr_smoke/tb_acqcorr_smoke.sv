// =============================================================================
// tb_acqcorr_smoke.sv : short correlator test against a loop model
// =============================================================================

module tb_acqcorr_smoke;

  import mnm_pkg::*;

  localparam int unsigned SNAP_LENGTH = 16384;
  localparam int unsigned SIGNAL_PHASE = 37;
  localparam int unsigned TIMEOUT_CYCLES = 80000;
  localparam longint unsigned ENERGY_LIMIT = 64'hFFFF_FFFF;

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned tag;
    int unsigned prn;
    int unsigned code_block;
    int unsigned doppler;
    int unsigned segment_length;
    int unsigned segment_count;
    int unsigned spacing;
    int unsigned energy_shift;
    bit          new_code;
    int          abort_after;
    int unsigned gap_percent;
    int          code_base;
    int unsigned fold;
    int unsigned fold_step;
  } pass_cfg_t;

  typedef struct {
    int unsigned     tag;
    int unsigned     lane;
    int unsigned     checkpoint;
    bit              last;
    longint unsigned energy;
  } drain_item_t;

  pass_cfg_t passes[$];

  // GPS G2 delays of the PRNs used here
  function automatic int unsigned prn_delay(input int unsigned prn);
    case (prn)
      3: return 7;
      17: return 469;
      31: return 861;
      default: $fatal(1, "no delay for PRN %0d", prn);
    endcase
    return 0;
  endfunction

  initial begin
    passes.push_back('{1, 3, 0, 32'h0052_0000, 256, 2, 1, 0, 1'b1, -1, 20, -1, 0, 0});
    passes.push_back('{1, 3, 7, 32'hFF80_0000, 300, 2, 0, 2, 1'b0, -1, 20, -1, 0, 0});
    passes.push_back('{2, 17, 3, 32'h0123_4567, 256, 5, 2, 3, 1'b1, -1, 10, -1, 0, 0});
    passes.push_back('{3, 17, 1, 32'h0300_0000, 256, 3, 0, 1, 1'b0, 100, 0, -1, 0, 0});
    passes.push_back('{3, 17, 2, 32'h0300_0000, 256, 3, 0, 1, 1'b0, -1, 0, -1, 0, 0});
    passes.push_back('{4, 3, 5, 32'hF000_0001, 512, 1, 0, 0, 1'b1, -1, 0, -1, 0, 0});
    passes.push_back('{4, 3, 0, 32'h0052_0000, 1023, 2, 1, 4, 1'b0, -1, 0, -1, 0, 0});
    passes.push_back('{5, 31, 4, 32'h0000_8000, 256, 1, 0, 0, 1'b1, -1, 0, -1, 0, 0});
    passes.push_back('{6, 17, 6, 32'h8000_0000, 256, 3, 1, 2, 1'b1, 268, 0, -1, 0, 0});
    passes.push_back('{7, 3, 2, 32'h0052_0000, 256, 1, 0, 0, 1'b1, -1, 5, -1, 0, 0});
    // Centred bases across the wrap and at an odd phase, and folds of two and four
    passes.push_back('{9, 31, 0, 32'h0052_0000, 256, 2, 1, 1, 1'b1, -1, 0, 1990, 0, 0});
    passes.push_back('{10, 3, 0, 32'h0050_0000, 300, 1, 0, 2, 1'b1, -1, 10, 1, 1, 32'h0002_0000});
    passes.push_back('{11, 3, 7, 32'h004E_0000, 256, 2, 1, 3, 1'b0, -1, 0, -1, 3, 32'h0002_0000});
    passes.push_back('{8, 3, 0, 32'h0052_0000, 8192, 2, 1, 0, 1'b1, -1, 5, -1, 0, 0});
  end

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------
  int unsigned random_state = 32'h1234_5678;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  // Chips as +1 and -1, generated stage by stage as the interface describes
  function automatic void gold_code(input int unsigned prn, output int chips[1023]);
    bit g1[1:10];
    bit g2[1:10];
    bit g1_new;
    bit g2_new;
    for (int stage = 1; stage <= 10; stage++) begin
      g1[stage] = 1'b1;
      g2[stage] = 1'b1;
    end
    // G2 started as the all-ones register delayed by the PRN delay
    for (int step = 0; step < 1023 - prn_delay(prn); step++) begin
      g2_new = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
      for (int stage = 10; stage > 1; stage--) g2[stage] = g2[stage-1];
      g2[1] = g2_new;
    end
    for (int chip = 0; chip < 1023; chip++) begin
      chips[chip] = (g1[10] ^ g2[10]) ? -1 : 1;
      g1_new = g1[3] ^ g1[10];
      g2_new = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
      for (int stage = 10; stage > 1; stage--) begin
        g1[stage] = g1[stage-1];
        g2[stage] = g2[stage-1];
      end
      g1[1] = g1_new;
      g2[1] = g2_new;
    end
  endfunction

  function automatic logic [9:0] g2_init_of(input int unsigned prn);
    bit g2[1:10];
    bit g2_new;
    logic [9:0] value;
    for (int stage = 1; stage <= 10; stage++) g2[stage] = 1'b1;
    for (int step = 0; step < 1023 - prn_delay(prn); step++) begin
      g2_new = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
      for (int stage = 10; stage > 1; stage--) g2[stage] = g2[stage-1];
      g2[1] = g2_new;
    end
    for (int stage = 1; stage <= 10; stage++) value[10-stage] = g2[stage];
    return value;
  endfunction

  int          table_cos       [         16];
  int          table_sin       [         16];
  sample_t     snapshot        [SNAP_LENGTH];
  drain_item_t expected        [          $];
  drain_item_t aborted_expected[int unsigned] [$];
  bit          abort_planned   [int unsigned];
  longint      largest_sum;
  int unsigned saturated;

  function automatic int sample_value(input bit sign, input bit magnitude);
    int value = magnitude ? 3 : 1;
    return sign ? -value : value;
  endfunction

  function automatic void build_snapshot();
    int    chips[1023];
    real   phase;
    real   signal_i;
    real   signal_q;
    real   noise_i;
    real   noise_q;
    real   radius;
    real   angle;
    real   pi = 3.14159265358979;
    gold_code(3, chips);
    for (int index = 0; index < 16; index++) begin
      table_cos[index] = int'($floor(4.0 * $cos((index + 0.5) * pi / 8.0) + 0.5));
      table_sin[index] = int'($floor(4.0 * $sin((index + 0.5) * pi / 8.0) + 0.5));
    end
    for (int m = 0; m < SNAP_LENGTH; m++) begin
      phase    = 2.0 * pi * real'(m) * real'(32'h0052_0000) / 4294967296.0;
      signal_i = 1.5 * chips[((m + SIGNAL_PHASE) / 2) % 1023] * $cos(phase);
      signal_q = 1.5 * chips[((m + SIGNAL_PHASE) / 2) % 1023] * $sin(phase);
      radius   = $sqrt(-2.0 * $ln((real'(next_random() % 65535) + 1.0) / 65536.0));
      angle    = 2.0 * pi * real'(next_random() % 65536) / 65536.0;
      noise_i  = radius * $cos(angle);
      noise_q  = radius * $sin(angle);
      snapshot[m].i_sign = (signal_i + noise_i) < 0.0;
      snapshot[m].q_sign = (signal_q + noise_q) < 0.0;
      snapshot[m].i_mag  = ((signal_i + noise_i) > 1.0) || ((signal_i + noise_i) < -1.0);
      snapshot[m].q_mag  = ((signal_q + noise_q) > 1.0) || ((signal_q + noise_q) < -1.0);
    end
  endfunction

  // Drain records of one pass, lane by lane at each checkpoint
  function automatic void model_pass(input pass_cfg_t cfg);
    int              chips          [1023];
    longint          sum_i;
    longint          sum_q;
    longint unsigned theta;
    int              phase;
    int              sample_i;
    int              sample_q;
    int              wiped_i;
    int              wiped_q;
    int              code;
    int unsigned     tau;
    longint unsigned power;
    longint unsigned energy         [ 256];
    longint unsigned segment_energy;
    bit              is_checkpoint;
    gold_code(cfg.prn, chips);
    for (int segment = 0; segment < cfg.segment_count; segment++) begin
      is_checkpoint = segment == cfg.segment_count - 1
          || (cfg.spacing != 0 && (segment + 1) % cfg.spacing == 0);
      for (int lane = 0; lane < 256; lane++) begin
        tau   = cfg.code_base >= 0 ? (cfg.code_base + lane) % 2046 : 256 * cfg.code_block + lane;
        sum_i = 0;
        sum_q = 0;
        for (
            int m = segment * cfg.segment_length; m < (segment + 1) * cfg.segment_length; m++
        ) begin
          sample_i = sample_value(snapshot[m].i_sign, snapshot[m].i_mag);
          sample_q = sample_value(snapshot[m].q_sign, snapshot[m].q_mag);
          wiped_i  = 0;
          wiped_q  = 0;
          for (int nco = 0; nco <= int'(cfg.fold); nco++) begin
            theta = (longint'(m) * ((longint'(cfg.doppler) + longint'(nco) * longint'(cfg.fold_step))
                                    & 64'hFFFF_FFFF)) & 64'hFFFF_FFFF;
            phase = int'(theta >> 28);
            wiped_i += sample_i * table_cos[phase] + sample_q * table_sin[phase];
            wiped_q += sample_q * table_cos[phase] - sample_i * table_sin[phase];
          end
          code = chips[((m+tau)/2)%1023];
          sum_i += wiped_i * code;
          sum_q += wiped_q * code;
        end
        if (sum_i > largest_sum) largest_sum = sum_i;
        if (-sum_i > largest_sum) largest_sum = -sum_i;
        power = longint'(sum_i * sum_i + sum_q * sum_q) >> cfg.energy_shift;
        segment_energy = power > ENERGY_LIMIT ? ENERGY_LIMIT : power;
        if (segment == 0) energy[lane] = segment_energy;
        else
          energy[lane] = energy[lane] + segment_energy > ENERGY_LIMIT ? ENERGY_LIMIT
            : energy[lane] + segment_energy;
        if (segment != 0 && energy[lane] == ENERGY_LIMIT) saturated++;
        if (is_checkpoint && (cfg.code_base >= 0 || tau < 2046)) begin
          if (cfg.abort_after >= 0) begin
            aborted_expected[cfg.tag].push_back('{cfg.tag, lane, segment,
                                                segment == cfg.segment_count - 1, energy[lane]});
          end else begin
            expected.push_back('{cfg.tag, lane, segment, segment == cfg.segment_count - 1,
                               energy[lane]});
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b1;
  acq_pass_t             pass;
  logic                  pass_ready;
  logic                  abort;
  logic           [15:0] abort_mask;
  replay_sample_t        sample;
  logic                  sample_ready;
  acq_drain_t            drain;
  logic                  idle;

  always #6 clk = !clk;

  // Cycle budget from +max_cycles
  longint unsigned watchdog_cycles = 0;
  longint unsigned watchdog_limit = 0;

  initial void'($value$plusargs("max_cycles=%d", watchdog_limit));

  always @(posedge clk) begin
    watchdog_cycles++;
    if (watchdog_limit != 0 && watchdog_cycles > watchdog_limit) begin
      $display("TEST FAILED: cycle watchdog at %0d cycles", watchdog_limit);
      $finish;
    end
  end

  mnm_acqcorr u_dut (
      .acq_clk                  (clk),
      .acq_rst_n                (rst_n),
      .acqctl_acqcorr_pass      (pass),
      .acqcorr_acqctl_pass_ready(pass_ready),
      .acqctl_acqcorr_abort     (abort),
      .acqctl_acqcorr_abort_mask(abort_mask),
      .snap_acqcorr_sample      (sample),
      .acqcorr_snap_ready       (sample_ready),
      .acqcorr_acqctl_drain     (drain),
      .acqcorr_acqctl_idle      (idle)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int unsigned stream_pass       [$];
  int unsigned stream_index      [$];
  int unsigned next_desc;
  int unsigned accepted          [int unsigned];
  bit          aborted_tag       [int unsigned];
  int unsigned cycle;
  int unsigned errors;
  int unsigned received;
  int unsigned first_accept_cycle[int unsigned];
  int unsigned last_accept_cycle [int unsigned];
  int unsigned stall_cycles;
  int unsigned abort_entries;

  function automatic acq_pass_t descriptor(input pass_cfg_t cfg);
    acq_pass_t value;
    value = '0;
    value.valid = 1'b1;
    value.doppler = cfg.doppler;
    value.code_block = 3'(cfg.code_block);
    value.code_base          = cfg.code_base >= 0 ? ACQ_PHASE_W'(cfg.code_base) : ACQ_PHASE_W'(256 * cfg.code_block);
    value.fold = 2'(cfg.fold);
    value.fold_step = cfg.fold_step;
    value.g2_init = g2_init_of(cfg.prn);
    value.new_code = cfg.new_code;
    value.segment_length = ACQ_SEG_W'(cfg.segment_length);
    value.segment_count = 8'(cfg.segment_count);
    value.checkpoint_spacing = 8'(cfg.spacing);
    value.energy_shift = 4'(cfg.energy_shift);
    value.pass_tag = 4'(cfg.tag);
    return value;
  endfunction

  // A valid sample is held until it is taken or flushed
  function automatic void drive_sample(input bit hold);
    int unsigned pass_id;
    if (hold) return;
    sample <= '0;
    if (stream_pass.size() != 0) begin
      pass_id = stream_pass[0];
      if (next_random() % 100 >= passes[pass_id].gap_percent) begin
        sample <= '{valid: 1'b1, sample : snapshot[stream_index[0]]};
      end
    end
  endfunction

  function automatic void check_drain();
    drain_item_t item;
    if (!drain.valid) return;

    // The control drops an entry of a flushed pass in its abort cycle
    if (abort && abort_mask[drain.pass_tag]) begin
      abort_entries++;
      return;
    end

    received++;
    if (aborted_tag.exists(int'(drain.pass_tag))) begin
      $error("drain output for aborted tag %0d lane %0d", drain.pass_tag, drain.lane);
      errors++;
      return;
    end

    // Records of a pass that is aborted later are checked until the abort
    if (abort_planned.exists(int'(drain.pass_tag))) begin
      if (aborted_expected[int'(drain.pass_tag)].size() == 0) begin
        $error("unexpected drain output tag %0d lane %0d", drain.pass_tag, drain.lane);
        errors++;
        return;
      end
      item = aborted_expected[int'(drain.pass_tag)].pop_front();
    end else if (expected.size() == 0) begin
      $error("unexpected drain output tag %0d lane %0d", drain.pass_tag, drain.lane);
      errors++;
      return;
    end else begin
      item = expected.pop_front();
    end
    if (drain.pass_tag != 4'(item.tag) || drain.lane != 8'(item.lane)
        || drain.checkpoint != 8'(item.checkpoint) || drain.last != item.last
        || drain.energy != 32'(item.energy)) begin
      $error(
          "drain got tag %0d lane %0d point %0d last %0d energy %0d, expected %0d %0d %0d %0d %0d",
          drain.pass_tag, drain.lane, drain.checkpoint, drain.last, drain.energy, item.tag,
          item.lane, item.checkpoint, item.last, item.energy);
      errors++;
    end
  endfunction

  always @(posedge clk) begin
    bit hold;
    if (rst_n) begin
      cycle <= cycle + 1;
      check_drain();

      // Handshakes of the cycle that ends here. Ready is ignored in an abort
      // cycle.
      hold = sample.valid && !sample_ready && !abort;
      if (sample.valid && sample_ready && !abort) begin
        if (!first_accept_cycle.exists(stream_pass[0])) first_accept_cycle[stream_pass[0]] = cycle;
        last_accept_cycle[stream_pass[0]] = cycle;
        accepted[stream_pass[0]]++;
        void'(stream_pass.pop_front());
        void'(stream_index.pop_front());
      end else if (sample.valid && !abort) begin
        stall_cycles++;
      end
      if (pass.valid && pass_ready) begin
        next_desc++;
      end

      // Abort: the stream and any waiting descriptor of the tag go away
      if (abort) begin
        while (stream_pass.size() != 0 && aborted_tag.exists(
            passes[stream_pass[0]].tag
        )) begin
          void'(stream_pass.pop_front());
          void'(stream_index.pop_front());
        end
        while (next_desc < passes.size() && aborted_tag.exists(passes[next_desc].tag)) next_desc++;
        abort      <= 1'b0;
        abort_mask <= '0;
      end else begin
        foreach (passes[id]) begin
          if (passes[id].abort_after >= 0 && accepted.exists(
                  id
              ) && accepted[id] == passes[id].abort_after && !aborted_tag.exists(
                  passes[id].tag
              )) begin
            aborted_tag[passes[id].tag] = 1'b1;
            abort      <= 1'b1;
            abort_mask <= 16'(1 << passes[id].tag);
          end
        end
      end

      pass <= next_desc < passes.size() ? descriptor(passes[next_desc]) : '0;
      drive_sample(hold);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned wait_cycles;
    pass          = '0;
    sample        = '0;
    abort         = 1'b0;
    abort_mask    = '0;
    errors        = 0;
    received      = 0;
    abort_entries = 0;
    cycle         = 0;
    next_desc     = 0;
    build_snapshot();
    largest_sum = 0;
    saturated   = 0;
    foreach (passes[id]) begin
      if (passes[id].abort_after >= 0) abort_planned[passes[id].tag] = 1'b1;
    end
    foreach (passes[id]) begin
      if (passes[id].abort_after >= 0 || !abort_planned.exists(passes[id].tag)) begin
        model_pass(passes[id]);
      end
      for (int m = 0; m < passes[id].segment_length * passes[id].segment_count; m++) begin
        stream_pass.push_back(id);
        stream_index.push_back(m);
      end
    end
    $display("model: %0d drain records expected, largest coherent sum %0d, %0d saturated",
             expected.size(), largest_sum, saturated);

    // An edge after time 0 starts the asynchronous reset before the first clock
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    if (pass_ready || sample_ready) begin
      $error("ready high during reset");
      errors++;
    end
    rst_n <= 1'b1;

    wait_cycles = 0;
    while ((expected.size() != 0 || stream_pass.size() != 0 || !idle)
           && wait_cycles < TIMEOUT_CYCLES) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (20) @(posedge clk);

    if (wait_cycles >= TIMEOUT_CYCLES) begin
      $error("timeout with %0d records and %0d samples left", expected.size(), stream_pass.size());
      errors++;
    end
    if (!idle) begin
      $error("idle low at the end");
      errors++;
    end

    // Passes 5 to 7 are streamed without gaps and must follow with no idle cycle
    if (last_accept_cycle[7] - first_accept_cycle[5] + 1 != 2814) begin
      $error("passes 5 to 7 took %0d cycles, 2814 expected",
             last_accept_cycle[7] - first_accept_cycle[5] + 1);
      errors++;
    end

    // The abort of tag 6 must fall inside a sweep
    if (aborted_expected[6].size() == 0 || aborted_expected[6].size() == 256) begin
      $error("abort of tag 6 left %0d of 256 records, none or all", aborted_expected[6].size());
      errors++;
    end

    if (saturated == 0) begin
      $error("no noncoherent sum saturated");
      errors++;
    end

    // The high half of the squarer must see use
    if (largest_sum < 2048) begin
      $error("largest coherent sum %0d does not reach the high half", largest_sum);
      errors++;
    end

    $display("received %0d drain records, %0d stall cycles, %0d errors", received, stall_cycles,
             errors);
    $display("%0d drain records dropped in abort cycles", abort_entries);
    if (errors == 0) $display("TEST PASSED acqcorr_smoke");
    else $display("TEST FAILED acqcorr_smoke");
    $finish;
  end

endmodule
