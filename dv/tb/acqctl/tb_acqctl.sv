// =============================================================================
// tb_acqctl.sv : queue, pass, peak list, abort and flush tests
// =============================================================================

module tb_acqctl;

  import mnm_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 6_000_000;
  localparam int unsigned DRAIN_LATENCY = 5;
  localparam int unsigned CODE_FILL = 1023;
  localparam int unsigned CAPTURE_START_DELAY = 300;
  localparam int unsigned WRITE_PERIOD = 2;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned     errors = 0;

  always #5 clk = ~clk;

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

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > TIMEOUT_CYCLES) begin
      $display("TEST FAILED tb_acqctl: time-out");
      $fatal(1, "time-out");
    end
  end

  function automatic void fail(input string message);
    errors++;
    $display("[%0d] ERROR %s", cycle, message);
    if (errors > 20) begin
      $display("TEST FAILED tb_acqctl: too many errors");
      $fatal(1, "too many errors");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cell energies
  // ---------------------------------------------------------------------------
  // The correlator model gives each cell an energy that depends only on the
  // code, the Doppler word and the code phase. ENERGY_SHIFT picks one of four
  // kinds of surface so that ties, large values and real peaks all occur.
  // Bit 2 widens the peak of the fourth kind over about 40 Doppler steps of
  // 0x100, so that several coarse bins see it and it rises towards the signal.
  function automatic logic [31:0] mix32(input logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7FEB_352D;
    x = x ^ (x >> 15);
    x = x * 32'h846C_A68B;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic logic [31:0] signal_doppler(input logic [9:0] g2);
    return mix32({22'h2A5, g2}) & 32'hFFFF_FF00;
  endfunction

  function automatic int signal_phase(input logic [9:0] g2);
    // Some codes put the peak across the 2045-to-0 wrap
    return g2[0] ? 2044 + int'(g2[1]) : int'(mix32({22'h1C3, g2}) % 2046);
  endfunction

  function automatic int phase_distance(input int a, input int b);
    int d;
    d = a > b ? a - b : b - a;
    return d < 2046 - d ? d : 2046 - d;
  endfunction

  function automatic logic [31:0] cell_energy(input logic [9:0] g2, input logic [31:0] doppler,
                                              input int phase, input logic [3:0] style);
    logic [31:0] noise;
    int          distance;
    int          steps;
    noise = mix32(doppler ^ (32'(phase) * 32'h9E37_79B1) ^ (32'(g2) * 32'h85EB_CA6B));
    if (style[3]) begin
      return '0;
    end
    unique case (style[1:0])
      2'd0: return {16'h0000, noise[15:0]};
      2'd1: return {24'h000000, noise[1:0], 6'h00};
      2'd2: return noise | 32'hFF00_0000;
      default: begin
        distance = phase_distance(phase, signal_phase(g2));
        if (style[2]) begin
          steps = int'($signed(doppler - signal_doppler(g2))) / 256;
          steps = steps < 0 ? -steps : steps;
          if (distance <= 1 && steps < 40) begin
            return {20'h00000, noise[11:0]} + ((32'h0040_0000 >> (steps / 4)) >> distance);
          end
          return {20'h00000, noise[11:0]};
        end
        if (doppler == signal_doppler(g2) && distance <= 3) begin
          return {20'h00000, noise[11:0]} + (32'h0010_0000 >> distance);
        end
        if ((doppler == signal_doppler(
                g2
            ) + 32'h100 || doppler == signal_doppler(
                g2
            ) - 32'h100) && distance <= 1) begin
          return {20'h00000, noise[11:0]} + 32'h0004_0000;
        end
        return {20'h00000, noise[11:0]};
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Reference search
  // ---------------------------------------------------------------------------
  typedef struct {
    int          phase;
    int          bin;
    logic [31:0] energy;
  } peak_t;

  function automatic logic [31:0] bin_doppler(input acq_job_t job, input int bin);
    return job.doppler_centre + 32'(bin - int'(job.bin_count) / 2) * job.doppler_step;
  endfunction

  // One cell into the list, as the peak-list rules state them
  function automatic void peak_insert(ref peak_t list[$], input peak_t entry);
    int hit;
    int position;
    hit = -1;
    for (int rank = 0; rank < list.size(); rank++) begin
      if (phase_distance(
              entry.phase, list[rank].phase
          ) <= 2 && entry.bin - list[rank].bin <= 1 && list[rank].bin - entry.bin <= 1) begin
        hit = rank;
        break;
      end
    end
    if (hit >= 0) begin
      if (entry.energy <= list[hit].energy) begin
        return;
      end
      list.delete(hit);
    end else if (list.size() == 5 && entry.energy <= list[4].energy) begin
      return;
    end
    position = 0;
    while (position < list.size() && list[position].energy >= entry.energy) begin
      position++;
    end
    list.insert(position, entry);
    if (list.size() > 5) begin
      list.delete(5);
    end
  endfunction

  function automatic record_t expected_record(input acq_job_t job, input logic [7:0] snapshot,
                                              input int status);
    record_t        record;
    peak_t          list   [$];
    logic    [63:0] left;
    logic    [63:0] right;
    record = '0;
    record[7:0] = REC_ACQ;
    record[23:16] = job.tag;
    record[71:64] = snapshot;
    if (status == ACQ_DETECTED && job.mode == ACQ_MODE_TWO_STEP) begin
      return two_step_record(job, snapshot);
    end else if (status == ACQ_DETECTED && job.mode == ACQ_MODE_FOLD) begin
      return fold_record(job, snapshot);
    end else if (status == ACQ_DETECTED) begin
      for (int bin = 0; bin < int'(job.bin_count); bin++) begin
        for (int phase = 0; phase < 2046; phase++) begin
          peak_t entry;
          entry.phase  = phase;
          entry.bin    = bin;
          entry.energy = cell_energy(job.g2_init, bin_doppler(job, bin), phase, job.energy_shift);
          peak_insert(list, entry);
        end
      end
      left = 64'(list[0].energy) * 256;
      right = list.size() == 5 ? 64'(job.threshold_coarse) * 64'(list[4].energy) : 0;
      record[15:13] = list[0].energy != 0 && left >= right ? ACQ_DETECTED : ACQ_NOT_DETECTED;
      record[42:32] = 11'(list[0].phase);
      record[50:43] = 8'(list[0].bin);
      record[58:51] = job.segment_count;
      for (int rank = 0; rank < list.size(); rank++) begin
        record[96+32*rank+:32] = list[rank].energy;
      end
    end else begin
      record[15:13] = 3'(status);
    end
    return record;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference two-step and fold searches
  // ---------------------------------------------------------------------------
  // The steps follow the written rules: coarse factors 8 to 2 tested at every
  // checkpoint against E5, fine and resolution steps against E3.
  // Passing coarse steps by the number of bins their extension ran
  int unsigned extended_bins[int];

  function automatic logic list_passes(ref peak_t list[$], input logic [15:0] threshold,
                                       input int rank);
    logic [63:0] left;
    logic [63:0] right;
    if (list.size() == 0 || list[0].energy == 0) begin
      return 1'b0;
    end
    left  = 64'(list[0].energy) * 256;
    right = list.size() > rank ? 64'(threshold) * 64'(list[rank].energy) : 0;
    return left >= right;
  endfunction

  function automatic void fill_record(ref record_t record, ref peak_t list[$], input int status,
                                      input int bin, input int segments, input int step,
                                      input int factor);
    record[15:13] = 3'(status);
    if (list.size() != 0) begin
      record[42:32] = 11'(list[0].phase);
      record[50:43] = 8'(bin);
    end
    record[58:51] = 8'(segments);
    record[60:59] = 2'(step);
    record[63:61] = 3'(factor);
    for (int rank = 0; rank < list.size(); rank++) begin
      record[96+32*rank+:32] = list[rank].energy;
    end
  endfunction

  function automatic record_t two_step_record(input acq_job_t job, input logic [7:0] snapshot);
    record_t record;
    peak_t   list            [$];
    int      dwell;
    int      segments_tested;
    record = '0;
    record[7:0] = REC_ACQ;
    record[23:16] = job.tag;
    record[71:64] = snapshot;
    dwell = int'(job.segment_length) * int'(job.segment_count);
    segments_tested = 0;
    for (int half = 4; half >= 1; half--) begin
      int          factor;
      int          coarse_bins;
      int          coarse_length;
      int          coarse_count;
      logic [31:0] first_centre;
      logic        passed;
      int          winner_phase;
      int          winner_bin;
      int          newest;
      int          passed_bin;
      factor = 2 * half;
      coarse_bins = (int'(job.bin_count) - 1 + half) / factor + 2;
      coarse_length = (2046 + factor - 1) / factor;
      coarse_count = (dwell + coarse_length - 1) / coarse_length;
      first_centre = job.doppler_centre - 32'((coarse_bins - 1) * half) * job.doppler_step;
      passed = 1'b0;
      newest = 0;
      list.delete();
      for (int bin = 0; bin < coarse_bins && !passed; bin++) begin
        newest = bin;
        for (int block = 0; block < 8 && !passed; block++) begin
          for (int segment = 0; segment < coarse_count && !passed; segment++) begin
            if (segment != coarse_count - 1
                && (job.checkpoint_spacing == 0 || (segment + 1) % int'(job.checkpoint_spacing) != 0)) begin
              continue;
            end
            for (int lane = 0; lane < (block == 7 ? 254 : 256); lane++) begin
              peak_t entry;
              entry.phase = 256 * block + lane;
              entry.bin = bin;
              entry.energy = running_energy(
                  cell_energy(
                      job.g2_init,
                      first_centre + 32'(bin * factor) * job.doppler_step,
                      entry.phase,
                      job.energy_shift
                  ),
                  segment,
                  coarse_count
              );
              peak_insert(list, entry);
            end
            segments_tested = segment + 1;
            passed = list_passes(list, job.threshold_coarse, 4);
          end
        end
      end
      if (!passed) begin
        if (half == 1) begin
          fill_record(record, list, ACQ_NOT_DETECTED,
                      list.size() == 0 ? 0 : (2 * list[0].bin - coarse_bins + 1) * half,
                      segments_tested, 1, half);
          return record;
        end
        continue;
      end

      // Extension upward while the first peak lies in the newest bin, with
      // the segments tested and the last segment's energies only
      passed_bin = newest;
      while (list[0].bin == newest && newest < coarse_bins - 1) begin
        newest++;
        for (int block = 0; block < 8; block++) begin
          for (int lane = 0; lane < (block == 7 ? 254 : 256); lane++) begin
            peak_t entry;
            entry.phase = 256 * block + lane;
            entry.bin = newest;
            entry.energy = running_energy(
                cell_energy(
                    job.g2_init,
                    first_centre + 32'(newest * factor) * job.doppler_step,
                    entry.phase,
                    job.energy_shift
                ),
                segments_tested - 1,
                segments_tested
            );
            peak_insert(list, entry);
          end
        end
      end
      extended_bins[newest-passed_bin] = extended_bins.exists(newest - passed_bin) ?
          extended_bins[newest-passed_bin] + 1 : 1;

      // Fine step around the first coarse peak
      winner_phase = list[0].phase;
      winner_bin = list[0].bin;
      list.delete();
      for (int bin = 0; bin < factor + 3; bin++) begin
        for (int lane = 0; lane < 256; lane++) begin
          peak_t entry;
          entry.phase = (winner_phase - 128 + lane + 2046) % 2046;
          entry.bin = bin;
          entry.energy = cell_energy(
              job.g2_init,
              first_centre + 32'(winner_bin * factor + bin - half - 1) * job.doppler_step,
              entry.phase,
              job.energy_shift
          );
          peak_insert(list, entry);
        end
      end
      if (list_passes(list, job.threshold_fine, 2) || half == 1) begin
        fill_record(record, list, list_passes(list, job.threshold_fine, 2
                    ) ? ACQ_DETECTED : ACQ_NOT_DETECTED,
                    (2 * winner_bin - coarse_bins + 1) * half + list[0].bin - half - 1,
                    segments_tested, 2, half);
        return record;
      end
    end
    return record;
  endfunction

  function automatic record_t fold_record(input acq_job_t job, input logic [7:0] snapshot);
    record_t record;
    peak_t   list          [$];
    int      ratio;
    int      groups;
    int      group;
    int      winner_phase;
    int      bins_in_group;
    record = '0;
    record[7:0] = REC_ACQ;
    record[23:16] = job.tag;
    record[71:64] = snapshot;
    ratio = int'(job.fold_ratio);
    groups = (int'(job.bin_count) + ratio - 1) / ratio;
    for (int index = 0; index < groups; index++) begin
      for (int phase = 0; phase < 2046; phase++) begin
        peak_t entry;
        entry.phase = phase;
        entry.bin = index;
        entry.energy = 0;
        for (int nco = 0; nco < ratio && index * ratio + nco < int'(job.bin_count); nco++) begin
          logic [31:0] value;
          value = cell_energy(job.g2_init, bin_doppler(job, index * ratio + nco), phase,
                              job.energy_shift);
          entry.energy = value > entry.energy ? value : entry.energy;
        end
        peak_insert(list, entry);
      end
    end
    if (!list_passes(list, job.threshold_coarse, 4)) begin
      fill_record(record, list, ACQ_NOT_DETECTED, list[0].bin, job.segment_count, 1, ratio / 2);
      return record;
    end

    // Resolution over the bins of the first group
    group = list[0].bin;
    winner_phase = list[0].phase;
    bins_in_group = int'(job.bin_count) - group * ratio < ratio ? int'(job.bin_count) - group * ratio : ratio;
    list.delete();
    for (int bin = 0; bin < bins_in_group; bin++) begin
      for (int lane = 0; lane < 256; lane++) begin
        peak_t entry;
        entry.phase = (winner_phase - 128 + lane + 2046) % 2046;
        entry.bin = bin;
        entry.energy = cell_energy(job.g2_init, bin_doppler(job, group * ratio + bin), entry.phase,
                                   job.energy_shift);
        peak_insert(list, entry);
      end
    end
    fill_record(record, list, list_passes(list, job.threshold_fine, 2
                ) ? ACQ_DETECTED : ACQ_NOT_DETECTED, group * ratio + list[0].bin, job.segment_count,
                2, ratio / 2);
    return record;
  endfunction

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  acq_job_t            host_job;
  logic                host_push;
  logic                host_full;
  logic                host_abort;
  logic                host_flush;
  logic                host_capture;
  logic                host_capture_abort;
  logic                snap_abort;
  snap_cfg_t           snap_cfg;
  logic                capture_refuse;
  acq_status_t         status;
  acq_pass_t           pass;
  logic                pass_ready;
  logic                abort;
  logic         [15:0] abort_mask;
  acq_drain_t          drain;
  logic                corr_idle;
  capture_req_t        capture_req;
  snap_status_t        snap_status;
  replay_req_t         replay_req;
  logic                replay_ready;
  logic                snap_flush;
  logic                snap_hold;
  logic                acq_want;
  logic                acq_ready;
  record_req_t         record;
  logic                record_ready;
  logic                acq_stop = 1'b0;
  logic                acq_idle;

  mnm_acqctl u_dut (
      .core_clk                 (clk),
      .core_rst_n               (rst_n),
      .host_acq_job             (host_job),
      .host_acq_push            (host_push),
      .acq_host_full            (host_full),
      .post_acq_job             ('0),
      .acq_post_job_ready       (),
      .host_acq_abort           (host_abort),
      .host_acq_flush           (host_flush),
      .host_acq_capture         (host_capture),
      .host_acq_capture_abort   (host_capture_abort),
      .host_snap_cfg            (snap_cfg),
      .acq_host_capture_refuse  (capture_refuse),
      .acq_host_status          (status),
      .acqctl_acqcorr_pass      (pass),
      .acqcorr_acqctl_pass_ready(pass_ready),
      .acqctl_acqcorr_abort     (abort),
      .acqctl_acqcorr_abort_mask(abort_mask),
      .acqcorr_acqctl_drain     (drain),
      .acqcorr_acqctl_idle      (corr_idle),
      .acqctl_snap_capture      (capture_req),
      .acqctl_snap_abort        (snap_abort),
      .snap_acqctl_status       (snap_status),
      .acqctl_snap_replay       (replay_req),
      .snap_acqctl_replay_ready (replay_ready),
      .acqctl_snap_flush        (snap_flush),
      .acqctl_snap_hold         (snap_hold),
      .acqctl_pwr_acq_want      (acq_want),
      .pwr_acq_ready            (acq_ready),
      .pwr_acq_stop             (acq_stop),
      .acqctl_pwr_idle          (acq_idle),
      .acq_host_record          (record),
      .host_acq_record_ready    (record_ready)
  );

  // ---------------------------------------------------------------------------
  // ACQ power controller
  // ---------------------------------------------------------------------------
  int unsigned power_delay;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_ready   <= 1'b0;
      power_delay <= 0;
    end else if (acq_want != acq_ready) begin
      if (power_delay == 0) begin
        power_delay <= 2 + $urandom_range(20, 0);
      end else if (power_delay == 1) begin
        acq_ready   <= acq_want;
        power_delay <= 0;
      end else begin
        power_delay <= power_delay - 1;
      end
    end else begin
      power_delay <= 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot model
  // ---------------------------------------------------------------------------
  int unsigned       replay_ready_percent = 100;
  int unsigned       sample_stall_percent = 0;
  replay_req_t       requests                   [$];
  int unsigned       capture_countdown;
  int unsigned       write_countdown;
  logic        [7:0] expected_capture_id;
  logic              expected_capture_at_time;
  int unsigned       captures_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_status       <= '0;
      replay_ready      <= 1'b0;
      capture_countdown <= 0;
      write_countdown   <= 0;
      captures_seen     <= 0;
      requests.delete();
    end else begin
      // Like the snapshot, the model ignores ready in a flush cycle
      if (snap_flush) begin
        requests.delete();
      end else if (replay_req.valid && replay_ready) begin
        if (requests.size() >= 2) begin
          fail("replay request beyond the queue depth");
        end
        requests.push_back(replay_req);
      end
      replay_ready <= $urandom_range(99, 0) < replay_ready_percent && requests.size() < 2;

      // Capture. An abort wins over a request in the same cycle.
      if (snap_abort && !snap_status.capturing && !capture_req.valid) begin
        fail("capture abort with no capture requested or running");
      end
      if (snap_abort) begin
        snap_status.capturing <= 1'b0;
        snap_status.valid     <= 1'b0;
        snap_status.written   <= '0;
        capture_countdown     <= 0;
      end else if (capture_req.valid) begin
        captures_seen <= captures_seen + 1;
        if (capture_req.snapshot_id != expected_capture_id || capture_req.at_time != expected_capture_at_time) begin
          fail($sformatf(
               "capture request for snapshot %0d at time %0b, expected %0d at time %0b",
               capture_req.snapshot_id,
               capture_req.at_time,
               expected_capture_id,
               expected_capture_at_time
               ));
        end
        snap_status.capturing <= 1'b1;
        snap_status.valid     <= 1'b0;
        snap_status.written   <= '0;
        capture_countdown     <= CAPTURE_START_DELAY;
        expected_capture_id   <= capture_req.snapshot_id;
      end else if (capture_countdown == 1) begin
        snap_status.valid         <= 1'b1;
        snap_status.snapshot_id   <= expected_capture_id;
        snap_status.snapshot_time <= rxtime_t'(cycle * 8);
        capture_countdown         <= 0;
      end else if (capture_countdown > 1) begin
        capture_countdown <= capture_countdown - 1;
      end else if (snap_status.capturing && snap_status.valid) begin
        if (write_countdown == 0) begin
          write_countdown <= WRITE_PERIOD - 1;
          if (snap_status.written == 16'(SNAP_SAMPLES - 8)) begin
            snap_status.capturing <= 1'b0;
          end
          snap_status.written <= snap_status.written + 16'd8;
        end else begin
          write_countdown <= write_countdown - 1;
        end
      end else if (snap_status.valid && !snap_status.capturing && !snap_hold && !snap_cfg.retain) begin
        snap_status.valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Correlator model
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned due;
    logic [3:0]      tag;
    logic [7:0]      lane;
    logic [7:0]      checkpoint;
    logic            last;
    logic [31:0]     energy;
  } drain_entry_t;

  logic                  held_valid;
  acq_pass_t             held;
  longint unsigned       held_fill_done;
  logic                  run_valid;
  acq_pass_t             running;
  int unsigned           run_consumed;
  int unsigned           run_total;
  drain_entry_t          drains              [ $];
  logic                  code_loaded;
  logic            [9:0] code_g2;
  longint unsigned       last_drained        [16];
  longint unsigned       passes_started;
  longint unsigned       passes_ended;
  longint unsigned       busy_cycles;
  longint unsigned       gap_cycles;
  logic                  measure_gaps = 1'b0;
  logic                  stream_open;

  // Extension passes issued back to back, measured from the first sample of
  // an extension while passes are left to issue
  localparam int EXTENSION_OFFSETS[6] = '{-3, 14, 24, -42, -17, -18};
  logic            extension_watch = 1'b0;
  logic            extension_streaming = 1'b0;
  longint unsigned extension_cycles = 0;
  longint unsigned extension_idle = 0;

  // A folded pass takes the largest energy of its NCOs at the cell
  function automatic logic [31:0] pass_energy(input acq_pass_t this_pass, input int phase);
    logic [31:0] best;
    logic [31:0] value;
    best = 0;
    for (int nco = 0; nco <= int'(this_pass.fold); nco++) begin
      value = cell_energy(
          this_pass.g2_init,
          this_pass.doppler + 32'(nco) * this_pass.fold_step,
          phase,
          this_pass.energy_shift
      );
      best = value > best ? value : best;
    end
    return best;
  endfunction

  // Earlier checkpoints carry an even share of the final energy per segment
  function automatic logic [31:0] running_energy(input logic [31:0] final_energy, input int segment,
                                                 input int count);
    return segment == count - 1 ? final_energy : (final_energy / 32'(count)) * 32'(segment + 1);
  endfunction

  function automatic void schedule_checkpoint(input acq_pass_t this_pass, input int segment,
                                              input logic last);
    int lanes;
    lanes = this_pass.code_block == 3'd7 ? 254 : 256;
    for (int lane = 0; lane < lanes; lane++) begin
      drain_entry_t entry;
      entry.due = cycle + DRAIN_LATENCY + lane;
      entry.tag = this_pass.pass_tag;
      entry.lane = 8'(lane);
      entry.checkpoint = 8'(segment);
      entry.last = last;
      entry.energy = running_energy(
          pass_energy(
              this_pass, (int'(this_pass.code_base) + lane) % 2046
          ),
          segment,
          int'(this_pass.segment_count)
      );
      drains.push_back(entry);
    end
  endfunction

  function automatic logic tag_in_flight(input logic [3:0] tag);
    if (held_valid && held.pass_tag == tag) begin
      return 1'b1;
    end
    if (run_valid && running.pass_tag == tag) begin
      return 1'b1;
    end
    foreach (drains[index]) begin
      if (drains[index].tag == tag && drains[index].last) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !acq_ready) begin
      held_valid  = 1'b0;
      run_valid   = 1'b0;
      code_loaded = 1'b0;
      stream_open = 1'b0;
      drains.delete();
      pass_ready <= 1'b0;
      drain      <= '0;
      corr_idle  <= 1'b1;
      if (!rst_n) begin
        passes_started = 0;
        passes_ended   = 0;
        busy_cycles    = 0;
        gap_cycles     = 0;
      end
    end else begin
      logic consumed;
      consumed = 1'b0;

      if (abort) begin
        // Every pass in flight must be named in the mask
        // A pass whose last lane has just left the drain may still be named
        for (int tag = 0; tag < 16; tag++) begin
          if (tag_in_flight(4'(tag)) && !abort_mask[tag]) begin
            fail($sformatf("abort mask misses pass %0d in flight", tag));
          end
          if (!tag_in_flight(
                  4'(tag)
              ) && abort_mask[tag] && cycle > last_drained[tag] + 4 &&
                  !(pass.valid && pass.pass_tag == 4'(tag))) begin
            fail($sformatf("abort mask names pass %0d, which is not in flight", tag));
          end
        end
        if (held_valid && abort_mask[held.pass_tag]) begin
          held_valid = 1'b0;
        end
        // A descriptor taken in the abort cycle is kept unless the mask names it
        if (pass.valid && pass_ready && !abort_mask[pass.pass_tag]) begin
          held = pass;
          held_valid = 1'b1;
          held_fill_done = cycle + CODE_FILL;
        end
        if (run_valid && abort_mask[running.pass_tag]) begin
          run_valid = 1'b0;
        end
        for (int index = drains.size() - 1; index >= 0; index--) begin
          if (abort_mask[drains[index].tag]) begin
            drains.delete(index);
          end
        end
        // The code registers keep their contents, so a later pass of the same
        // job may reuse its code after a flush
        stream_open = 1'b0;
      end else begin
        // Descriptor handshake
        if (pass.valid && pass_ready) begin
          if (pass.code_block != '0 && int'(pass.code_base) != 256 * int'(pass.code_block)) begin
            fail("block pass with a code base off its block");
          end
          held = pass;
          held_valid = 1'b1;
          held_fill_done = pass.new_code ? cycle + CODE_FILL : cycle;
        end

        // Start the held pass as soon as the previous one has its samples
        if (!run_valid && held_valid && cycle >= held_fill_done && requests.size() != 0) begin
          replay_req_t request;
          request = requests.pop_front();
          if (request.start != 0 || 32'(request.count) != 32'(held.segment_length) * 32'(held.segment_count)) begin
            fail($sformatf(
                 "replay of %0d from %0d for a pass of %0d x %0d",
                 request.count,
                 request.start,
                 held.segment_length,
                 held.segment_count
                 ));
          end
          if (!held.new_code && (!code_loaded || code_g2 != held.g2_init)) begin
            fail("pass without a new code after a change of code");
          end
          code_loaded = 1'b1;
          code_g2 = held.g2_init;
          running = held;
          run_valid = 1'b1;
          run_consumed = 0;
          run_total = int'(held.segment_length) * int'(held.segment_count);
          held_valid = 1'b0;
          passes_started++;
        end

        // One sample per cycle, when the snapshot has it
        if (run_valid && run_consumed < int'(snap_status.written) && $urandom_range(
                99, 0
            ) >= sample_stall_percent) begin
          run_consumed++;
          consumed = 1'b1;
          if (run_consumed % int'(running.segment_length) == 0) begin
            int segment;
            segment = run_consumed / int'(running.segment_length) - 1;
            if (run_consumed == run_total) begin
              schedule_checkpoint(running, segment, 1'b1);
              run_valid = 1'b0;
              passes_ended++;
            end else if (running.checkpoint_spacing != 0 && (segment + 1) % int'(running.checkpoint_spacing) == 0)
            begin
              schedule_checkpoint(running, segment, 1'b0);
            end
          end
        end

        // Idle correlator inside an extension
        if (!u_dut.u_step.extend_q) begin
          extension_streaming = 1'b0;
        end else if (consumed) begin
          extension_streaming = 1'b1;
        end
        if (extension_watch && extension_streaming && u_dut.pass_busy) begin
          extension_cycles++;
          if (!consumed) begin
            extension_idle++;
          end
        end

        // Gaps between passes while work is ready
        if (measure_gaps) begin
          if (consumed) begin
            stream_open = 1'b1;
            busy_cycles++;
          end else if (stream_open && (run_valid || held_valid)) begin
            gap_cycles++;
          end
        end
      end

      // Drain output
      if (drains.size() != 0 && drains[0].due <= cycle) begin
        if (drains[0].due < cycle) begin
          fail("correlator model drain overrun");
        end
        drain <= '{
            valid: 1'b1,
            pass_tag: drains[0].tag,
            lane: drains[0].lane,
            checkpoint: drains[0].checkpoint,
            last: drains[0].last,
            energy: drains[0].energy
        };
        if (drains[0].last) begin
          last_drained[drains[0].tag] = cycle;
        end
        void'(drains.pop_front());
      end else begin
        drain <= '0;
      end

      pass_ready <= !held_valid;
      corr_idle  <= !held_valid && !run_valid && drains.size() == 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  record_t         expected           [int];
  logic            check_body         [int];
  longint unsigned pushed_at          [int];
  longint unsigned minimum_cycles     [int];
  int unsigned     record_order       [$];
  int unsigned     records_seen = 0;
  int unsigned     record_wait;
  logic            may_abort          [int];
  int unsigned     stop_aborted = 0;
  int unsigned     stop_completed = 0;

  `include "tb_acqctl_collide.svh"

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_ready <= 1'b0;
      record_wait  <= 0;
    end else begin
      // Random backpressure, bounded so that a long run of refusals cannot
      // stretch a job past the cycle budget of the test
      record_ready <= record.valid && !record_ready && ($urandom_range(7, 0) == 0 || record_wait >= 40);
      record_wait  <= record.valid && !record_ready ? record_wait + 1 : 0;
      if (record.valid && record_ready) begin
        int tag;
        tag = int'(record.record[23:16]);
        records_seen <= records_seen + 1;
        record_order.push_back(tag);
        if (record.ring != RING_MEAS || record.record[7:0] != REC_ACQ) begin
          fail("record type or ring");
        end
        if (!expected.exists(tag)) begin
          fail($sformatf("record for job %0d, which is not outstanding", tag));
        end else begin
          record_t want;
          record_t got;
          longint unsigned used;
          if (abort_or_end.exists(tag) && record.record[15:13] == 3'(ACQ_ABORTED)) begin
            expect_aborted(tag);
          end
          want = expected[tag];
          got = record.record;
          used = longint'(got[95:72]);
          got[95:72] = '0;

          // A stop in the cycle the job ends may abort it or let it finish
          if (may_abort.exists(tag)) begin
            if (got[15:13] == 3'(ACQ_ABORTED)) begin
              stop_aborted++;
              check_body[tag] = 1'b0;
              want[15:13] = ACQ_ABORTED;
              want[63:32] = '0;
              want[255:96] = '0;
            end else begin
              stop_completed++;
            end
            may_abort.delete(tag);
          end
          if (!check_body[tag]) begin
            // Aborted: status, tag and snapshot only
            got[63:32]  = '0;
            got[255:96] = '0;
          end
          if (got != want) begin
            fail($sformatf("job %0d record\n   got  %h\n   want %h", tag, got, want));
          end
          if (check_body[tag] && want[15:13] <= 3'd1
              && (used < minimum_cycles[tag] || used > cycle - pushed_at[tag])) begin
            fail($sformatf(
                 "job %0d used %0d cycles, expected %0d to %0d",
                 tag,
                 used,
                 minimum_cycles[tag],
                 cycle - pushed_at[tag]
                 ));
          end
          expected.delete(tag);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host
  // ---------------------------------------------------------------------------
  logic [7:0] newest_snapshot = 8'd0;
  logic [7:0] captured_snapshot = 8'd0;
  int unsigned next_tag = 1;

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  int unsigned jobs_made = 0;

  // Codes differ from job to job, so a job can be found by its code
  function automatic acq_job_t random_job(input logic [3:0] style);
    acq_job_t job;
    job = '0;
    jobs_made++;
    job.g2_init = 10'(1 + (jobs_made * 389) % 1023);
    job.doppler_step = 32'h100;
    job.bin_count = 8'($urandom_range(5, 1));
    job.doppler_centre = signal_doppler(job.g2_init) + 32'($urandom_range(4, 0)) * 32'h100 -
        32'h200;
    job.segment_length = 15'($urandom_range(700, 256));
    job.segment_count = 8'($urandom_range(3, 1));
    job.checkpoint_spacing = 8'($urandom_range(2, 0));
    job.energy_shift = style;
    job.threshold_coarse = 16'($urandom_range(65535, 1));
    return job;
  endfunction

  // Push with the spacing of APB writes, waiting while the queue is full
  task automatic push_job(input acq_job_t job_in, input int status);
    acq_job_t job;
    logic [7:0] snapshot;
    job = job_in;
    job.tag = 8'(next_tag);
    next_tag = next_tag == 255 ? 1 : next_tag + 1;
    @(posedge clk);
    while (host_full) begin
      @(posedge clk);
    end
    if (job.fresh_capture) begin
      newest_snapshot = newest_snapshot + 1'b1;
    end
    snapshot = newest_snapshot;
    expected[job.tag] = expected_record(job, snapshot, status);
    check_body[job.tag] = status != ACQ_ABORTED;
    pushed_at[job.tag] = cycle;
    minimum_cycles[job.tag] = job.mode != ACQ_MODE_EXHAUSTIVE ? 0
        : longint'(job.bin_count) * 8 * longint'(job.segment_length) * job.segment_count;
    host_job  <= job;
    host_push <= 1'b1;
    @(posedge clk);
    host_push <= 1'b0;
  endtask

  // Mark an outstanding job as one that must end aborted
  function automatic void expect_aborted(input int tag);
    expected[tag][15:13] = ACQ_ABORTED;
    expected[tag][63:32] = '0;
    expected[tag][255:96] = '0;
    check_body[tag] = 1'b0;
  endfunction

  task automatic host_capture_now();
    @(posedge clk);
    if (capture_refuse) begin
      fail("host capture refused with nothing queued");
    end
    newest_snapshot = newest_snapshot + 1'b1;
    expected_capture_id = newest_snapshot;
    expected_capture_at_time = 1'b0;
    host_capture <= 1'b1;
    @(posedge clk);
    host_capture <= 1'b0;

    // The snapshot before it can still be valid here, so the task waits
    // for the new number, which comes with the first sample stored
    wait (snap_status.valid && snap_status.snapshot_id == newest_snapshot);
    captured_snapshot = newest_snapshot;
  endtask

  task automatic strobe_abort(input logic with_abort, input logic with_flush);
    @(posedge clk);
    host_abort <= with_abort;
    host_flush <= with_flush;
    @(posedge clk);
    host_abort <= 1'b0;
    host_flush <= 1'b0;
  endtask

  task automatic wait_all_records();
    wait (expected.size() == 0);
    wait_cycles(20);
  endtask

  // First pass of a job, found by its code, taken by the correlator
  logic [1023:0] first_pass_taken = '0;

  always @(posedge clk) begin
    if (pass.valid && pass_ready && pass.new_code) begin
      first_pass_taken[pass.g2_init] <= 1'b1;
    end
  end

  task automatic wait_first_pass(input logic [9:0] g2);
    wait (first_pass_taken[g2]);
    @(posedge clk);
  endtask

  function automatic int tag_of_last_push();
    return next_tag == 1 ? 255 : next_tag - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    acq_job_t job;
    int       first_tag;
    host_job = '0;
    host_push = 1'b0;
    host_abort = 1'b0;
    host_flush = 1'b0;
    host_capture = 1'b0;
    host_capture_abort = 1'b0;
    snap_cfg = '0;
    expected_capture_id = '0;
    expected_capture_at_time = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait_cycles(10);

    if ($test$plusargs("steps")) begin
      run_steps();
      finish_test();
      @(posedge clk);
    end
    if ($test$plusargs("stop")) begin
      run_stop();
      finish_test();
      @(posedge clk);
    end
    if ($test$plusargs("capture_abort")) begin
      run_capture_abort();
      finish_test();
      @(posedge clk);
    end
    if ($test$plusargs("abort_end")) begin
      run_abort_at_end();
      finish_test();
      @(posedge clk);
    end

    // 1. No snapshot yet
    $display("[%0d] job without a snapshot", cycle);
    push_job(random_job(4'd0), ACQ_REJECTED);
    wait_all_records();

    // 2. Parameter checks among valid jobs. The snapshot is retained from here
    // on, because it is released whenever the queue runs empty.
    $display("[%0d] parameter checks", cycle);
    snap_cfg.retain <= 1'b1;
    host_capture_now();
    job = random_job(4'd0);
    job.segment_length = 15'd255;
    push_job(job, ACQ_REJECTED);
    job = random_job(4'd1);
    push_job(job, ACQ_DETECTED);
    job = random_job(4'd0);
    job.segment_length = 15'd20461;
    job.segment_count = 8'd1;
    push_job(job, ACQ_REJECTED);
    job = random_job(4'd0);
    job.segment_count = 8'd0;
    push_job(job, ACQ_REJECTED);
    job = random_job(4'd0);
    job.bin_count = 8'd0;
    push_job(job, ACQ_REJECTED);
    job = random_job(4'd0);
    job.segment_length = 15'd10231;
    job.segment_count = 8'd4;
    push_job(job, ACQ_REJECTED);
    job = random_job(4'd0);
    job.g2_init = 10'd0;
    push_job(job, ACQ_REJECTED);
    job = random_job(4'd0);
    job.mode = acq_mode_e'(2'd3);
    push_job(job, ACQ_REJECTED);
    job = random_job(4'd0);
    job.mode = ACQ_MODE_FOLD;
    job.fold_ratio = 3'd3;
    push_job(job, ACQ_REJECTED);
    job = random_job(4'd0);
    job.mode = ACQ_MODE_TWO_STEP;
    job.bin_count = 8'd237;
    push_job(job, ACQ_REJECTED);
    job = random_job(4'd0);
    job.mode = ACQ_MODE_TWO_STEP;
    job.segment_length = 15'd20225;
    job.segment_count = 8'd2;
    push_job(job, ACQ_REJECTED);
    job = random_job(4'd2);
    push_job(job, ACQ_DETECTED);
    wait_all_records();
    for (int index = 1; index < record_order.size(); index++) begin
      if (record_order[index] != record_order[index-1] + 1) begin
        fail("records out of push order");
      end
    end

    // 3. Searches of every surface kind, with stalls on the snapshot side
    $display("[%0d] searches", cycle);
    replay_ready_percent = 60;
    sample_stall_percent = 10;
    for (int count = 0; count < 14; count++) begin
      push_job(random_job(4'(count % 4)), ACQ_DETECTED);
    end
    // Four energy levels make E1 x 256 equal to COARSE x E5 at these thresholds
    job = random_job(4'd1);
    job.bin_count = 8'd5;
    job.threshold_coarse = 16'd256;
    push_job(job, ACQ_DETECTED);
    job = random_job(4'd1);
    job.bin_count = 8'd5;
    job.threshold_coarse = 16'd257;
    push_job(job, ACQ_DETECTED);
    job = random_job(4'd3);
    job.bin_count = 8'd1;
    job.segment_length = 15'd20460;
    job.segment_count = 8'd2;
    push_job(job, ACQ_DETECTED);
    // An all-zero surface ends not detected
    job = random_job(4'd8);
    job.bin_count = 8'd2;
    push_job(job, ACQ_DETECTED);
    wait_all_records();

    // 4. Passes stream across blocks, bins and jobs without a gap
    $display("[%0d] pass streaming", cycle);
    replay_ready_percent = 100;
    sample_stall_percent = 0;
    measure_gaps = 1'b1;
    for (int count = 0; count < 4; count++) begin
      job = random_job(4'd3);
      job.segment_length = 15'd2046;
      job.segment_count = 8'd1;
      job.bin_count = 8'd2;
      push_job(job, ACQ_DETECTED);
    end
    wait_all_records();
    measure_gaps = 1'b0;
    $display("   %0d busy cycles, %0d gap cycles", busy_cycles, gap_cycles);
    if (gap_cycles != 0) begin
      fail($sformatf("%0d idle cycles between passes", gap_cycles));
    end

    // 5. Fresh capture behind jobs of the current snapshot
    $display("[%0d] fresh capture", cycle);
    replay_ready_percent = 80;
    push_job(random_job(4'd0), ACQ_DETECTED);
    push_job(random_job(4'd1), ACQ_DETECTED);
    job = random_job(4'd3);
    job.fresh_capture = 1'b1;
    expected_capture_id = newest_snapshot + 1'b1;
    push_job(job, ACQ_DETECTED);
    push_job(random_job(4'd3), ACQ_DETECTED);
    wait_all_records();
    captured_snapshot = newest_snapshot;

    // 6. Abort in the middle of a job
    $display("[%0d] abort", cycle);
    job = random_job(4'd0);
    job.bin_count = 8'd4;
    push_job(job, ACQ_DETECTED);
    first_tag = tag_of_last_push();
    push_job(random_job(4'd3), ACQ_DETECTED);
    push_job(random_job(4'd1), ACQ_DETECTED);
    wait_first_pass(job.g2_init);
    wait_cycles(3000);
    expect_aborted(first_tag);
    strobe_abort(1'b1, 1'b0);
    wait_all_records();

    // 7. Abort once the next job has started its passes
    $display("[%0d] abort with the next job started", cycle);
    job = random_job(4'd2);
    push_job(job, ACQ_DETECTED);
    first_tag = tag_of_last_push();
    job = random_job(4'd3);
    push_job(job, ACQ_DETECTED);
    wait_first_pass(job.g2_init);
    if (!expected.exists(first_tag)) begin
      fail("first job ended before the next one started");
    end
    expect_aborted(first_tag);
    strobe_abort(1'b1, 1'b0);
    wait_all_records();

    // 8. Abort with nothing running
    $display("[%0d] abort while idle", cycle);
    strobe_abort(1'b1, 1'b0);
    wait_cycles(200);
    if (records_seen != record_order.size() || record.valid) begin
      fail("record after an idle abort");
    end

    // 9. Flush behind a running job
    $display("[%0d] flush", cycle);
    job = random_job(4'd1);
    job.bin_count = 8'd3;
    push_job(job, ACQ_DETECTED);
    first_tag = tag_of_last_push();
    for (int count = 0; count < 4; count++) begin
      push_job(random_job(4'd0), ACQ_DETECTED);
    end
    wait_first_pass(job.g2_init);
    wait_cycles(1000);
    for (int tag = first_tag + 1; tag <= first_tag + 4; tag++) begin
      expect_aborted(tag);
    end
    record_order.delete();
    strobe_abort(1'b0, 1'b1);
    push_job(random_job(4'd3), ACQ_DETECTED);
    wait_all_records();
    for (int index = 0; index < 4; index++) begin
      if (record_order[index] != first_tag + 1 + index) begin
        fail("flushed jobs not ended first and in queue order");
      end
    end

    // 10. Flush once the next job has started its passes
    $display("[%0d] flush with the next job started", cycle);
    push_job(random_job(4'd0), ACQ_DETECTED);
    first_tag = tag_of_last_push();
    job = random_job(4'd1);
    push_job(job, ACQ_DETECTED);
    push_job(random_job(4'd2), ACQ_DETECTED);
    wait_first_pass(job.g2_init);
    expect_aborted(first_tag + 1);
    expect_aborted(first_tag + 2);
    record_order.delete();
    strobe_abort(1'b0, 1'b1);
    wait_all_records();
    if (record_order.size() != 3 || record_order[0] != first_tag || record_order[1] != first_tag + 1
        || record_order[2] != first_tag + 2) begin
      fail("records after a flush with the next job started are out of order");
    end

    // 11. Abort and flush together
    $display("[%0d] abort and flush", cycle);
    job = random_job(4'd0);
    push_job(job, ACQ_DETECTED);
    first_tag = tag_of_last_push();
    for (int count = 0; count < 3; count++) begin
      push_job(random_job(4'd0), ACQ_DETECTED);
    end
    wait_first_pass(job.g2_init);
    wait_cycles(500);
    for (int tag = first_tag; tag <= first_tag + 3; tag++) begin
      expect_aborted(tag);
    end
    record_order.delete();
    strobe_abort(1'b1, 1'b1);
    wait_all_records();
    for (int index = 0; index < 4; index++) begin
      if (record_order[index] != first_tag + index) begin
        fail("abort and flush records out of order");
      end
    end

    // 12. Full queue
    $display("[%0d] full queue", cycle);
    job = random_job(4'd0);
    job.bin_count = 8'd5;
    job.segment_length = 15'd2000;
    push_job(job, ACQ_DETECTED);
    for (int count = 0; count < 9; count++) begin
      push_job(random_job(4'd1), ACQ_DETECTED);
    end
    wait_cycles(4);
    if (!host_full || status.queue_level != 4'd8 || !status.busy) begin
      fail($sformatf(
           "full %0b level %0d busy %0b with nine jobs queued behind a running one",
           host_full,
           status.queue_level,
           status.busy
           ));
    end
    if (!capture_refuse) begin
      fail("host capture not refused with jobs queued");
    end
    wait_all_records();

    // 13. Released snapshot
    $display("[%0d] released snapshot", cycle);
    snap_cfg.retain <= 1'b0;
    wait_cycles(20);
    if (snap_status.valid || capture_refuse || status.busy || status.queue_level != 0) begin
      fail("snapshot held or unit busy with no jobs");
    end
    push_job(random_job(4'd0), ACQ_REJECTED);
    wait_all_records();
    snap_cfg.retain <= 1'b1;
    host_capture_now();
    wait (!snap_status.capturing);
    wait_cycles(100);
    push_job(random_job(4'd3), ACQ_DETECTED);
    wait_all_records();
    if (!snap_status.valid) begin
      fail("retained snapshot released");
    end

    // 14. Core reset in the middle of a search
    $display("[%0d] reset in mid-search", cycle);
    job = random_job(4'd0);
    push_job(job, ACQ_DETECTED);
    wait_first_pass(job.g2_init);
    wait_cycles(700);
    rst_n <= 1'b0;
    wait_cycles(2);
    expected.delete();
    if (record.valid || pass.valid || replay_req.valid || capture_req.valid || acq_want || status.busy) begin
      fail("outputs active in reset");
    end
    rst_n <= 1'b1;
    newest_snapshot = 8'd0;
    push_job(random_job(4'd0), ACQ_REJECTED);
    wait_all_records();
    host_capture_now();
    push_job(random_job(4'd3), ACQ_DETECTED);
    wait_all_records();

    finish_test();
  end

  // ---------------------------------------------------------------------------
  // Sleep entry stop
  // ---------------------------------------------------------------------------
  // While the stop is high, idle may only be seen with nothing left to end,
  // no capture running and no record waiting for the host.
  logic        idle_watch = 1'b0;
  int unsigned idle_errors = 0;

  always @(posedge clk) begin
    if (rst_n && idle_watch && acq_idle) begin
      if (snap_status.capturing || record.valid || expected.size() != 0) begin
        idle_errors++;
        if (idle_errors <= 5) begin
          fail($sformatf(
               "idle with capturing %0b, record waiting %0b, %0d jobs outstanding",
               snap_status.capturing,
               record.valid,
               expected.size()
               ));
        end
      end
    end
  end

  // A job that is pushed whatever the queue says, for the cycle the stop rises
  task automatic push_now(input acq_job_t job_in);
    acq_job_t job;
    job = job_in;
    job.tag = 8'(next_tag);
    next_tag = next_tag == 255 ? 1 : next_tag + 1;
    expected[job.tag] = expected_record(job, newest_snapshot, ACQ_ABORTED);
    check_body[job.tag] = 1'b0;
    pushed_at[job.tag] = cycle;
    minimum_cycles[job.tag] = 0;
    host_job  <= job;
    host_push <= 1'b1;
    @(posedge clk);
    host_push <= 1'b0;
  endtask

  function automatic acq_job_t short_job();
    acq_job_t job;
    job = random_job(4'd3);
    job.bin_count = 8'd1;
    job.doppler_centre = signal_doppler(job.g2_init);
    job.segment_length = 15'd256;
    job.segment_count = 8'd1;
    job.checkpoint_spacing = 8'd0;
    job.threshold_coarse = 16'h0200;
    return job;
  endfunction

  // Raise the stop, wait for idle, check the record order and release
  task automatic stop_and_release(input int first_tag, input int count, input string what);
    int unsigned waited;
    waited = 0;
    while (!(acq_idle && expected.size() == 0) && waited < 200_000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200_000) begin
      fail($sformatf("%s: idle not reached, %0d jobs outstanding", what, expected.size()));
    end
    wait_cycles(50);
    if (!acq_idle || status.busy || status.queue_level != 0 || pass.valid || record.valid) begin
      fail($sformatf(
           "%s: idle %0b busy %0b level %0d with the stop held",
           what,
           acq_idle,
           status.busy,
           status.queue_level
           ));
    end
    if (record_order.size() != count) begin
      fail($sformatf("%s: %0d records, expected %0d", what, record_order.size(), count));
    end
    for (int index = 0; index < record_order.size() && index < count; index++) begin
      if (record_order[index] != (first_tag + index - 1) % 255 + 1) begin
        fail($sformatf(
             "%s: record %0d is job %0d, expected %0d",
             what,
             index,
             record_order[index],
             (first_tag + index - 1) % 255 + 1
             ));
      end
    end
    @(posedge clk);
    idle_watch <= 1'b0;
    acq_stop   <= 1'b0;
    wait_cycles(10);
  endtask

  task automatic run_stop();
    acq_job_t        job;
    int              first_tag;
    longint unsigned started;
    longint unsigned end_delay;
    snap_cfg.retain <= 1'b1;
    host_capture_now();
    wait (!snap_status.capturing);

    // A running job and three queued ones, and a push in the stop cycle
    $display("[%0d] stop with a job running and three queued", cycle);
    job = random_job(4'd0);
    job.bin_count = 8'd4;
    push_job(job, ACQ_DETECTED);
    first_tag = tag_of_last_push();
    for (int count = 0; count < 3; count++) begin
      push_job(random_job(4'd1), ACQ_DETECTED);
    end
    wait_first_pass(job.g2_init);
    wait_cycles(1500);
    for (int tag = first_tag; tag < first_tag + 4; tag++) begin
      expect_aborted(tag);
    end
    record_order.delete();
    acq_stop   <= 1'b1;
    idle_watch <= 1'b1;
    if (!host_full) begin
      push_now(random_job(4'd2));
      stop_and_release(first_tag, 5, "running and queued");
    end else begin
      stop_and_release(first_tag, 4, "running and queued");
    end

    // Normal operation after the stop
    job = random_job(4'd3);
    push_job(job, ACQ_DETECTED);
    push_job(random_job(4'd1), ACQ_DETECTED);
    wait_all_records();

    // A capture running at the stop keeps idle low until it ends
    $display("[%0d] stop with a capture running", cycle);
    host_capture_now();
    captured_snapshot = newest_snapshot;
    job = short_job();
    push_job(job, ACQ_DETECTED);
    first_tag = tag_of_last_push();
    expect_aborted(first_tag);
    record_order.delete();
    wait_cycles(20);
    if (!snap_status.capturing) begin
      fail("capture over before the stop");
    end
    acq_stop   <= 1'b1;
    idle_watch <= 1'b1;
    stop_and_release(first_tag, 1, "capture running");
    push_job(short_job(), ACQ_DETECTED);
    wait_all_records();

    // The stop swept across the end of a short job with one queued behind it.
    // The first run measures the end, then the stop comes from 40 cycles
    // before it to 2 after.
    $display("[%0d] stop around the end of a job", cycle);
    job = short_job();
    push_job(job, ACQ_DETECTED);
    wait_first_pass(job.g2_init);
    started = cycle;
    wait (record.valid);
    end_delay = cycle - started;
    wait_all_records();
    for (int offset = -40; offset <= 2; offset++) begin
      job = short_job();
      push_job(job, ACQ_DETECTED);
      first_tag = tag_of_last_push();
      may_abort[first_tag] = 1'b1;
      push_job(short_job(), ACQ_DETECTED);
      expect_aborted(tag_of_last_push());
      record_order.delete();
      wait_first_pass(job.g2_init);
      started = cycle;
      while (longint'(cycle) < longint'(started + end_delay) + longint'(offset)) begin
        @(posedge clk);
      end
      acq_stop   <= 1'b1;
      idle_watch <= 1'b1;
      stop_and_release(first_tag, 2, $sformatf("stop %0d cycles from the end", offset));
    end
    $display(
        "stop around the end: %0d jobs aborted, %0d completed, end %0d cycles after the first pass",
        stop_aborted, stop_completed, end_delay);
    if (stop_aborted == 0 || stop_completed == 0) begin
      fail("the sweep did not cross the end of the job");
    end
    if (idle_errors != 0) begin
      fail($sformatf("%0d idle errors", idle_errors));
    end
    push_job(random_job(4'd3), ACQ_DETECTED);
    wait_all_records();
  endtask

  task automatic finish_test();
    string name;
    if (!$value$plusargs("test=%s", name)) begin
      name = "tb_acqctl";
    end
    $display("passes started %0d, records %0d, captures %0d", passes_started, records_seen,
             captures_seen);
    if (errors == 0) begin
      $display("TEST PASSED %s", name);
    end else begin
      $display("TEST FAILED %s: %0d errors", name, errors);
    end
    $finish;
  endtask

  // Two-step and fold jobs of every surface kind, thresholds that pass and
  // fail, checkpoint spacings from none to every segment, and aborts in
  // each step
  task automatic run_steps();
    acq_job_t job;
    int       first_tag;
    snap_cfg.retain <= 1'b1;
    host_capture_now();
    replay_ready_percent = 80;
    sample_stall_percent = 5;

    $display("[%0d] two-step searches", cycle);
    for (int count = 0; count < 24; count++) begin
      job = random_job(4'(count % 4));
      job.mode = ACQ_MODE_TWO_STEP;
      job.bin_count = 8'($urandom_range(15, 1));
      job.segment_length = 15'($urandom_range(600, 256));
      job.segment_count = 8'($urandom_range(2, 1));
      job.checkpoint_spacing = 8'(count % 3);
      job.threshold_coarse = 16'($urandom_range(1024, 200));
      job.threshold_fine = 16'($urandom_range(1024, 200));
      if (count % 4 == 3) begin
        job.doppler_centre = signal_doppler(job.g2_init);
      end
      push_job(job, ACQ_DETECTED);
    end
    wait_all_records();

    job = random_job(4'd3);
    job.mode = ACQ_MODE_TWO_STEP;
    job.bin_count = 8'd3;
    job.threshold_coarse = 16'hFFFF;
    push_job(job, ACQ_DETECTED);
    job = random_job(4'd3);
    job.mode = ACQ_MODE_TWO_STEP;
    job.bin_count = 8'd3;
    job.checkpoint_spacing = 8'd1;
    job.threshold_coarse = 16'd256;
    job.threshold_fine = 16'hFFFF;
    push_job(job, ACQ_DETECTED);
    wait_all_records();

    // Wide peaks placed so that the coarse test passes up to two bins below
    // the signal's own, in it, in the last bin, or below a signal above the
    // last bin. The coarse test passes once the peak reaches 32 times the
    // noise, and the fine test always passes.
    $display("[%0d] coarse extensions", cycle);
    replay_ready_percent = 100;
    sample_stall_percent = 0;
    extension_watch = 1'b1;
    for (int count = 0; count < 6; count++) begin
      job = random_job(4'd7);
      job.mode = ACQ_MODE_TWO_STEP;
      job.bin_count = count == 5 ? 8'd9 : 8'd41;
      job.doppler_centre = signal_doppler(job.g2_init) +
          32'(EXTENSION_OFFSETS[count]) * job.doppler_step;
      job.segment_length = 15'd512;
      job.segment_count = 8'(1 + count % 2);
      job.checkpoint_spacing = 8'(count % 3);
      job.threshold_coarse = 16'h2000;
      job.threshold_fine = 16'h0100;
      push_job(job, ACQ_DETECTED);
    end
    wait_all_records();
    extension_watch = 1'b0;
    foreach (extended_bins[extent]) begin
      $display("   %0d coarse steps extended by %0d bins", extended_bins[extent], extent);
    end
    if (!extended_bins.exists(1) || !extended_bins.exists(2) && !extended_bins.exists(3)) begin
      fail("no coarse step extended by one bin and by more than one");
    end
    $display("   %0d cycles of extension passes, %0d of them idle with passes left to issue",
             extension_cycles, extension_idle);
    if (extension_cycles == 0 || extension_idle != 0) begin
      fail("extension passes not streamed back to back");
    end
    replay_ready_percent = 80;
    sample_stall_percent = 5;

    $display("[%0d] fold searches", cycle);
    for (int count = 0; count < 16; count++) begin
      job = random_job(4'(count % 4));
      job.mode = ACQ_MODE_FOLD;
      job.fold_ratio = count % 2 == 0 ? 3'd2 : 3'd4;
      job.bin_count = 8'($urandom_range(9, 1));
      job.threshold_coarse = 16'($urandom_range(1024, 200));
      job.threshold_fine = 16'($urandom_range(1024, 200));
      push_job(job, ACQ_DETECTED);
    end
    wait_all_records();

    $display("[%0d] mixed modes back to back", cycle);
    for (int count = 0; count < 9; count++) begin
      job = random_job(4'd3);
      job.mode = acq_mode_e'(count % 3);
      job.fold_ratio = 3'd2;
      job.bin_count = 8'($urandom_range(6, 1));
      job.threshold_coarse = 16'd512;
      job.threshold_fine = 16'd512;
      push_job(job, ACQ_DETECTED);
    end
    wait_all_records();

    $display("[%0d] aborts in the steps", cycle);
    for (int count = 0; count < 6; count++) begin
      job = random_job(4'd3);
      job.mode = count < 4 ? ACQ_MODE_TWO_STEP : ACQ_MODE_FOLD;
      job.fold_ratio = 3'd4;
      job.bin_count = 8'd9;
      job.segment_length = 15'd512;
      job.segment_count = 8'd2;
      job.checkpoint_spacing = 8'd1;
      push_job(job, ACQ_DETECTED);
      first_tag = tag_of_last_push();
      push_job(random_job(4'd3), ACQ_DETECTED);
      wait_first_pass(job.g2_init);
      wait_cycles(200 + 3000 * count);
      if (expected.exists(first_tag)) begin
        expect_aborted(first_tag);
        strobe_abort(1'b1, 1'b0);
      end
      wait_all_records();
    end
  endtask

  `include "tb_acqctl_capture_abort.svh"

endmodule
