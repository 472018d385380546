// =============================================================================
// tb_acq_path.sv : snapshot, correlator and control searched against a reference
// =============================================================================

module tb_acq_path;

  import mnm_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // The raw resets fall just after time 0, so that flops starting from
  // random values see a reset edge
  initial begin
    #1;
    rst_n = 1'b0;
  end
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
      $display("TEST FAILED tb_acq_path: time-out");
      $fatal(1, "time-out");
    end
  end

  function automatic void fail(input string message);
    errors++;
    $display("[%0d] ERROR %s", cycle, message);
    if (errors > 20) begin
      $display("TEST FAILED tb_acq_path: too many errors");
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic sample_t sample_of(input longint unsigned index);
    logic [31:0] mixed;
    mixed = 32'(index) * 32'h9E37_79B1;
    mixed = mixed ^ (mixed >> 13);
    return mixed[11:8];
  endfunction

  // ---------------------------------------------------------------------------
  // Reference search
  // ---------------------------------------------------------------------------
  typedef struct {
    int          phase;
    int          bin;
    logic [31:0] energy;
  } peak_t;

  const int COS_TABLE[16] = '{4, 3, 2, 1, -1, -2, -3, -4, -4, -3, -2, -1, 1, 2, 3, 4};
  const int SIN_TABLE[16] = '{1, 2, 3, 4, 4, 3, 2, 1, -1, -2, -3, -4, -4, -3, -2, -1};

  // C/A code of a G2 initial state, chip 0 first
  function automatic void gold_code(input logic [9:0] g2_init, output bit chips[1023]);
    logic [10:1] g1;
    logic [10:1] g2;
    logic        feedback1;
    logic        feedback2;
    g1 = '1;
    for (int stage = 1; stage <= 10; stage++) begin
      g2[stage] = g2_init[10-stage];
    end
    for (int chip = 0; chip < 1023; chip++) begin
      chips[chip] = g1[10] ^ g2[10];
      feedback1 = g1[3] ^ g1[10];
      feedback2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
      g1 = {g1[9:1], feedback1};
      g2 = {g2[9:1], feedback2};
    end
  endfunction

  function automatic int phase_distance(input int a, input int b);
    int d;
    d = a > b ? a - b : b - a;
    return d < 2046 - d ? d : 2046 - d;
  endfunction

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
                                              input longint unsigned base);
    record_t        record;
    peak_t          list    [   $];
    bit             chips   [1023];
    int             wiped_i [  ];
    int             wiped_q [  ];
    int             samples;
    logic    [63:0] left;
    logic    [63:0] right;

    gold_code(job.g2_init, chips);
    samples = int'(job.segment_length) * int'(job.segment_count);
    wiped_i = new[samples];
    wiped_q = new[samples];
    for (int bin = 0; bin < int'(job.bin_count); bin++) begin
      logic [31:0] doppler;
      logic [31:0] theta;
      doppler = job.doppler_centre + 32'(bin - int'(job.bin_count) / 2) * job.doppler_step;
      theta   = '0;
      for (int m = 0; m < samples; m++) begin
        sample_t value;
        int      i_value;
        int      q_value;
        int      p;
        value      = sample_of(base + longint'(m));
        i_value    = (value.i_mag ? 3 : 1) * (value.i_sign ? -1 : 1);
        q_value    = (value.q_mag ? 3 : 1) * (value.q_sign ? -1 : 1);
        p          = int'(theta[31:28]);
        wiped_i[m] = i_value * COS_TABLE[p] + q_value * SIN_TABLE[p];
        wiped_q[m] = q_value * COS_TABLE[p] - i_value * SIN_TABLE[p];
        theta      = theta + doppler;
      end
      for (int phase = 0; phase < 2046; phase++) begin
        logic  [31:0] total;
        peak_t        entry;
        total = '0;
        for (int segment = 0; segment < int'(job.segment_count); segment++) begin
          longint sum_i;
          longint sum_q;
          logic [63:0] energy;
          logic [32:0] running;
          sum_i = 0;
          sum_q = 0;
          for (
              int m = segment * int'(job.segment_length);
              m < (segment + 1) * int'(job.segment_length);
              m++
          ) begin
            if (chips[((m+phase)/2)%1023]) begin
              sum_i -= wiped_i[m];
              sum_q -= wiped_q[m];
            end else begin
              sum_i += wiped_i[m];
              sum_q += wiped_q[m];
            end
          end
          energy = 64'(sum_i * sum_i + sum_q * sum_q) >> job.energy_shift;
          if (energy > 64'hFFFF_FFFF) begin
            energy = 64'hFFFF_FFFF;
          end
          running = 33'(total) + 33'(energy[31:0]);
          total   = running[32] ? 32'hFFFF_FFFF : running[31:0];
        end
        entry.phase = phase;
        entry.bin = bin;
        entry.energy = total;
        peak_insert(list, entry);
      end
    end

    record = '0;
    record[7:0] = REC_ACQ;
    record[23:16] = job.tag;
    record[71:64] = snapshot;
    left = 64'(list[0].energy) * 256;
    right = list.size() == 5 ? 64'(job.threshold_coarse) * 64'(list[4].energy) : 0;
    record[15:13] = left >= right ? ACQ_DETECTED : ACQ_NOT_DETECTED;
    record[42:32] = 11'(list[0].phase);
    record[50:43] = 8'(list[0].bin);
    record[58:51] = job.segment_count;
    for (int rank = 0; rank < list.size(); rank++) begin
      record[96+32*rank+:32] = list[rank].energy;
    end
    return record;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference two-step and fold searches
  // ---------------------------------------------------------------------------
  // Wiped samples of a pass whose NCOs all wipe the same sample
  function automatic void wipe(input longint unsigned base, input int samples,
                               input logic [31:0] words[$], output int wiped_i[],
                               output int wiped_q[]);
    wiped_i = new[samples];
    wiped_q = new[samples];
    for (int m = 0; m < samples; m++) begin
      sample_t value;
      int      i_value;
      int      q_value;
      value      = sample_of(base + longint'(m));
      i_value    = (value.i_mag ? 3 : 1) * (value.i_sign ? -1 : 1);
      q_value    = (value.q_mag ? 3 : 1) * (value.q_sign ? -1 : 1);
      wiped_i[m] = 0;
      wiped_q[m] = 0;
      foreach (words[nco]) begin
        logic [31:0] theta;
        int          p;
        theta = 32'(m) * words[nco];
        p = int'(theta[31:28]);
        wiped_i[m] += i_value * COS_TABLE[p] + q_value * SIN_TABLE[p];
        wiped_q[m] += q_value * COS_TABLE[p] - i_value * SIN_TABLE[p];
      end
    end
  endfunction

  // Running noncoherent energy of one code phase after each segment
  function automatic void running_energy(
      input bit chips[1023], input int wiped_i[], input int wiped_q[], input int phase,
      input int length, input int count, input int shift, output logic [31:0] energies[]);
    logic [31:0] total;
    energies = new[count];
    total = '0;
    for (int segment = 0; segment < count; segment++) begin
      longint sum_i;
      longint sum_q;
      logic [63:0] energy;
      logic [32:0] sum;
      sum_i = 0;
      sum_q = 0;
      for (int m = segment * length; m < (segment + 1) * length; m++) begin
        if (chips[((m+phase)/2)%1023]) begin
          sum_i -= wiped_i[m];
          sum_q -= wiped_q[m];
        end else begin
          sum_i += wiped_i[m];
          sum_q += wiped_q[m];
        end
      end
      energy = 64'(sum_i * sum_i + sum_q * sum_q) >> shift;
      if (energy > 64'hFFFF_FFFF) begin
        energy = 64'hFFFF_FFFF;
      end
      sum = 33'(total) + 33'(energy[31:0]);
      total = sum[32] ? 32'hFFFF_FFFF : sum[31:0];
      energies[segment] = total;
    end
  endfunction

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

  // One centred pass around a phase, cells at the last segment only
  function automatic void centred_pass(ref peak_t list[$], input bit chips[1023],
                                       input acq_job_t job, input longint unsigned base,
                                       input logic [31:0] doppler, input int centre, input int bin);
    logic [31:0] words   [ $];
    int          wiped_i [];
    int          wiped_q [];
    logic [31:0] energies[];
    words.push_back(doppler);
    wipe(base, int'(job.segment_length) * int'(job.segment_count), words, wiped_i, wiped_q);
    for (int lane = 0; lane < 256; lane++) begin
      peak_t entry;
      entry.phase = (centre - 128 + lane + 2046) % 2046;
      entry.bin   = bin;
      running_energy(chips, wiped_i, wiped_q, entry.phase, int'(job.segment_length),
                     int'(job.segment_count), int'(job.energy_shift), energies);
      entry.energy = energies[energies.size()-1];
      peak_insert(list, entry);
    end
  endfunction

  function automatic record_t two_step_record(input acq_job_t job, input logic [7:0] snapshot,
                                              input longint unsigned base);
    record_t record;
    peak_t   list            [   $];
    bit      chips           [1023];
    int      dwell;
    int      segments_tested;
    gold_code(job.g2_init, chips);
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
      factor = 2 * half;
      coarse_bins = (int'(job.bin_count) - 1 + half) / factor + 2;
      coarse_length = (2046 + factor - 1) / factor;
      coarse_count = (dwell + coarse_length - 1) / coarse_length;
      first_centre = job.doppler_centre - 32'((coarse_bins - 1) * half) * job.doppler_step;
      passed = 1'b0;
      newest = 0;
      list.delete();
      for (int bin = 0; bin < coarse_bins && !passed; bin++) begin
        logic [31:0] words[$];
        int wiped_i[];
        int wiped_q[];
        newest = bin;
        words.push_back(first_centre + 32'(bin * factor) * job.doppler_step);
        wipe(base, coarse_length * coarse_count, words, wiped_i, wiped_q);
        for (int block = 0; block < 8 && !passed; block++) begin
          logic [31:0] energies[256][];
          int lanes;
          lanes = block == 7 ? 254 : 256;
          for (int lane = 0; lane < lanes; lane++) begin
            running_energy(chips, wiped_i, wiped_q, 256 * block + lane, coarse_length, coarse_count,
                           int'(job.energy_shift), energies[lane]);
          end
          for (int segment = 0; segment < coarse_count && !passed; segment++) begin
            if (segment != coarse_count - 1
                && (job.checkpoint_spacing == 0 || (segment + 1) % int'(job.checkpoint_spacing) != 0)) begin
              continue;
            end
            for (int lane = 0; lane < lanes; lane++) begin
              peak_t entry;
              entry.phase = 256 * block + lane;
              entry.bin = bin;
              entry.energy = energies[lane][segment];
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
      while (list[0].bin == newest && newest < coarse_bins - 1) begin
        logic [31:0] words[$];
        int wiped_i[];
        int wiped_q[];
        newest++;
        words.push_back(first_centre + 32'(newest * factor) * job.doppler_step);
        wipe(base, coarse_length * segments_tested, words, wiped_i, wiped_q);
        for (int block = 0; block < 8; block++) begin
          for (int lane = 0; lane < (block == 7 ? 254 : 256); lane++) begin
            logic [31:0] energies[];
            peak_t entry;
            entry.phase = 256 * block + lane;
            entry.bin   = newest;
            running_energy(chips, wiped_i, wiped_q, entry.phase, coarse_length, segments_tested,
                           int'(job.energy_shift), energies);
            entry.energy = energies[segments_tested-1];
            peak_insert(list, entry);
          end
        end
      end

      winner_phase = list[0].phase;
      winner_bin   = list[0].bin;
      list.delete();
      for (int bin = 0; bin < factor + 3; bin++) begin
        centred_pass(list, chips, job, base,
                     first_centre + 32'(winner_bin * factor + bin - half - 1) * job.doppler_step,
                     winner_phase, bin);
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

  function automatic record_t fold_record(input acq_job_t job, input logic [7:0] snapshot,
                                          input longint unsigned base);
    record_t record;
    peak_t   list          [   $];
    bit      chips         [1023];
    int      ratio;
    int      groups;
    int      group;
    int      winner_phase;
    int      bins_in_group;
    gold_code(job.g2_init, chips);
    record = '0;
    record[7:0] = REC_ACQ;
    record[23:16] = job.tag;
    record[71:64] = snapshot;
    ratio = int'(job.fold_ratio);
    groups = (int'(job.bin_count) + ratio - 1) / ratio;
    for (int index = 0; index < groups; index++) begin
      logic [31:0] words[$];
      int wiped_i[];
      int wiped_q[];
      for (int nco = 0; nco < ratio && index * ratio + nco < int'(job.bin_count); nco++) begin
        words.push_back(
            job.doppler_centre + 32'(index * ratio + nco - int'(job.bin_count) / 2) * job.doppler_step);
      end
      wipe(base, int'(job.segment_length) * int'(job.segment_count), words, wiped_i, wiped_q);
      for (int phase = 0; phase < 2046; phase++) begin
        peak_t entry;
        logic [31:0] energies[];
        running_energy(chips, wiped_i, wiped_q, phase, int'(job.segment_length),
                       int'(job.segment_count), int'(job.energy_shift), energies);
        entry.phase = phase;
        entry.bin = index;
        entry.energy = energies[energies.size()-1];
        peak_insert(list, entry);
      end
    end
    if (!list_passes(list, job.threshold_coarse, 4)) begin
      fill_record(record, list, ACQ_NOT_DETECTED, list[0].bin, job.segment_count, 1, ratio / 2);
      return record;
    end

    group = list[0].bin;
    winner_phase = list[0].phase;
    bins_in_group = int'(job.bin_count) - group * ratio < ratio ? int'(job.bin_count) - group * ratio : ratio;
    list.delete();
    for (int bin = 0; bin < bins_in_group; bin++) begin
      centred_pass(list, chips, job, base,
                   job.doppler_centre + 32'(group * ratio + bin - int'(job.bin_count) / 2) * job.doppler_step,
                   winner_phase, bin);
    end
    fill_record(record, list, list_passes(list, job.threshold_fine, 2
                ) ? ACQ_DETECTED : ACQ_NOT_DETECTED, group * ratio + list[0].bin, job.segment_count,
                2, ratio / 2);
    return record;
  endfunction

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  sample_strobe_t                fe_snap_sample;
  logic           [RXTIME_W-4:0] fe_snap_index;
  rxtime_t                       rxtime;
  acq_job_t                      host_job;
  logic                          host_push;
  logic                          host_full;
  logic                          host_abort;
  logic                          host_flush;
  logic                          host_capture;
  logic                          host_capture_abort;
  snap_cfg_t                     snap_cfg;
  logic                          capture_refuse;
  acq_status_t                   status;
  capture_req_t                  capture_req;
  snap_status_t                  snap_status;
  replay_req_t                   replay_req;
  logic                          replay_ready;
  logic                          snap_flush;
  logic                          snap_hold;
  replay_sample_t                replay_sample;
  logic                          sample_ready;
  logic                          sample_ready_raw;
  acq_pass_t                     pass;
  logic                          pass_ready;
  logic                          pass_ready_raw;
  logic                          abort;
  logic           [        15:0] abort_mask;
  acq_drain_t                    drain;
  acq_drain_t                    drain_raw;
  logic                          corr_idle;
  logic                          corr_idle_raw;
  logic                          snap_want;
  logic                          snap_ready;
  logic                          acq_want;
  logic                          acq_ready;
  logic                          acq_rst_n = 1'b1;
  record_req_t                   acq_record;
  logic                          acq_record_ready;
  record_req_t                   snap_record;
  logic                          snap_abort;
  logic                          snap_record_ready;

  mnm_snap u_snap (
      .core_clk                (clk),
      .core_rst_n              (rst_n),
      .fe_snap_sample          (fe_snap_sample),
      .fe_snap_index           (fe_snap_index),
      .tbase_rxtime            (rxtime),
      .acqctl_snap_capture     (capture_req),
      .acqctl_snap_abort       (snap_abort),
      .snap_acqctl_status      (snap_status),
      .acqctl_snap_replay      (replay_req),
      .snap_acqctl_replay_ready(replay_ready),
      .acqctl_snap_flush       (snap_flush),
      .acqctl_snap_hold        (snap_hold),
      .host_snap_cfg           (snap_cfg),
      .snap_acqcorr_sample     (replay_sample),
      .acqcorr_snap_ready      (sample_ready),
      .snap_pwr_want           (snap_want),
      .pwr_snap_ready          (snap_ready),
      .snap_host_record        (snap_record),
      .host_snap_record_ready  (snap_record_ready)
  );

  mnm_acqcorr u_acqcorr (
      .acq_clk                  (clk),
      .acq_rst_n                (acq_rst_n),
      .acqctl_acqcorr_pass      (pass),
      .acqcorr_acqctl_pass_ready(pass_ready_raw),
      .acqctl_acqcorr_abort     (abort),
      .acqctl_acqcorr_abort_mask(abort_mask),
      .snap_acqcorr_sample      (replay_sample),
      .acqcorr_snap_ready       (sample_ready_raw),
      .acqcorr_acqctl_drain     (drain_raw),
      .acqcorr_acqctl_idle      (corr_idle_raw)
  );

  // ACQ outputs are clamped while the domain is off
  assign pass_ready   = acq_ready && pass_ready_raw;
  assign sample_ready = acq_ready && sample_ready_raw;
  assign drain        = acq_ready ? drain_raw : '0;
  assign corr_idle    = acq_ready ? corr_idle_raw : 1'b1;

  mnm_acqctl u_acqctl (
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
      .pwr_acq_stop             (1'b0),
      .acqctl_pwr_idle          (),
      .acq_host_record          (acq_record),
      .host_acq_record_ready    (acq_record_ready)
  );

  // ---------------------------------------------------------------------------
  // Front end at a sample every two cycles
  // ---------------------------------------------------------------------------
  longint unsigned next_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_snap_sample <= '0;
      next_index     <= 1000;
      rxtime         <= rxtime_t'(8 * 1000 - 8);
    end else begin
      fe_snap_sample.valid <= !fe_snap_sample.valid;
      if (!fe_snap_sample.valid) begin
        fe_snap_sample.sample <= sample_of(next_index);
        fe_snap_index         <= (RXTIME_W - 3)'(next_index);
        rxtime                <= rxtime_t'(8 * next_index);
        next_index            <= next_index + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Power
  // ---------------------------------------------------------------------------
  // ACQ comes up with its reset held for four cycles before the clamps open.
  // Its reset is declared high, so that it falls with the raw reset and the
  // correlator's flops see a reset edge from any random start value.
  int unsigned snap_delay;
  int unsigned acq_delay;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_ready <= 1'b0;
      snap_delay <= 0;
    end else if (snap_want != snap_ready) begin
      snap_delay <= snap_delay + 1;
      if (snap_delay == 12) begin
        snap_ready <= snap_want;
        snap_delay <= 0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_ready <= 1'b0;
      acq_rst_n <= 1'b0;
      acq_delay <= 0;
    end else if (acq_want && !acq_ready) begin
      acq_delay <= acq_delay + 1;
      if (acq_delay == 10) begin
        acq_rst_n <= 1'b1;
      end
      if (acq_delay == 14) begin
        acq_ready <= 1'b1;
        acq_delay <= 0;
      end
    end else if (!acq_want && acq_ready) begin
      acq_ready <= 1'b0;
      acq_rst_n <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  record_t         expected        [int];
  logic            check_body      [int];
  longint unsigned least_cycles    [int];
  longint unsigned snapshot_base   [int];
  int unsigned     acq_records = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_record_ready  <= 1'b0;
      snap_record_ready <= 1'b0;
    end else begin
      acq_record_ready  <= $urandom_range(3, 0) == 0;
      snap_record_ready <= $urandom_range(3, 0) == 0;
      if (snap_record.valid && snap_record_ready) begin
        snapshot_base[int'(snap_record.record[135:128])] = {snap_record.record[111:96], snap_record.record[95:64]} / 8;
      end
      if (acq_record.valid && acq_record_ready) begin
        int      tag;
        record_t got;
        tag = int'(acq_record.record[23:16]);
        got = acq_record.record;
        acq_records <= acq_records + 1;
        if (!expected.exists(tag)) begin
          fail($sformatf("record for job %0d, which is not outstanding", tag));
        end else begin
          if (check_body[tag] && longint'(got[95:72]) < least_cycles[tag]) begin
            fail($sformatf("job %0d used %0d cycles, fewer than its passes", tag, got[95:72]));
          end
          got[95:72] = '0;
          if (!check_body[tag]) begin
            got[63:32]  = '0;
            got[255:96] = '0;
          end
          if (got != expected[tag]) begin
            fail($sformatf("job %0d record\n   got  %h\n   want %h", tag, got, expected[tag]));
          end else begin
            $display("[%0d] job %0d record matches (status %0d, step %0d, factor %0d)", cycle, tag,
                     got[15:13], got[60:59], got[63:61]);
          end
          expected.delete(tag);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // The expected record needs the snapshot base, so it is computed once the
  // capture record has been read.
  task automatic push_job(input acq_job_t job, input logic [7:0] snapshot, input logic aborted);
    @(posedge clk);
    while (host_full) begin
      @(posedge clk);
    end
    host_job  <= job;
    host_push <= 1'b1;
    @(posedge clk);
    host_push <= 1'b0;
    if (!aborted) begin
      wait (snapshot_base.exists(int'(snapshot)));
    end
    check_body[job.tag] = !aborted;
    least_cycles[job.tag] = job.mode != ACQ_MODE_EXHAUSTIVE ? 0
        : longint'(job.bin_count) * 8 * job.segment_length * job.segment_count;
    if (aborted) begin
      expected[job.tag] = '0;
      expected[job.tag][7:0] = REC_ACQ;
      expected[job.tag][15:13] = ACQ_ABORTED;
      expected[job.tag][23:16] = job.tag;
      expected[job.tag][71:64] = snapshot;
    end else if (job.mode == ACQ_MODE_TWO_STEP) begin
      expected[job.tag] = two_step_record(job, snapshot, snapshot_base[int'(snapshot)]);
    end else if (job.mode == ACQ_MODE_FOLD) begin
      expected[job.tag] = fold_record(job, snapshot, snapshot_base[int'(snapshot)]);
    end else begin
      expected[job.tag] = expected_record(job, snapshot, snapshot_base[int'(snapshot)]);
    end
  endtask

  // First pass of a job, found by its code, taken by the correlator
  logic [1023:0] first_pass_taken = '0;

  always @(posedge clk) begin
    if (pass.valid && pass_ready && pass.new_code && !abort) begin
      first_pass_taken[pass.g2_init] <= 1'b1;
    end
  end

  task automatic wait_first_pass(input logic [9:0] g2);
    wait (first_pass_taken[g2]);
    @(posedge clk);
  endtask

  function automatic acq_job_t make_job(input int tag, input int bin_total, input int length,
                                        input int count, input int spacing, input int shift);
    acq_job_t job;
    job = '0;
    job.tag = 8'(tag);
    job.g2_init = 10'(1 + (tag * 263) % 1023);
    job.doppler_centre = 32'($urandom());
    job.doppler_step = 32'h0080_0000 + 32'($urandom_range(65535, 0));
    job.bin_count = 8'(bin_total);
    job.segment_length = 15'(length);
    job.segment_count = 8'(count);
    job.checkpoint_spacing = 8'(spacing);
    job.energy_shift = 4'(shift);
    job.threshold_coarse = 16'($urandom_range(600, 200));
    return job;
  endfunction

  // Two-step and fold jobs searched by the real correlator on the capture
  task automatic run_steps();
    acq_job_t job;
    int       count;
    count = 0;
    for (int index = 0; index < 10; index++) begin
      job = make_job(101 + index, 1 + (index * 3) % 9, 256 + 37 * index, 1 + index % 2, index % 3,
                     index % 4);
      job.doppler_step = 32'h0010_0000 + 32'($urandom_range(65535, 0));
      job.mode = index % 3 == 2 ? ACQ_MODE_FOLD : ACQ_MODE_TWO_STEP;
      job.fold_ratio = index % 2 == 0 ? 3'd2 : 3'd4;
      job.threshold_coarse = 16'($urandom_range(420, 256));
      job.threshold_fine = 16'($urandom_range(420, 256));
      push_job(job, 8'd1, 1'b0);
    end

    // Every coarse factor without a fine step, then every factor with a
    // fine step that fails
    job = make_job(111, 3, 256, 1, 0, 0);
    job.mode = ACQ_MODE_TWO_STEP;
    job.threshold_coarse = 16'hFFFF;
    push_job(job, 8'd1, 1'b0);
    job = make_job(112, 3, 256, 1, 1, 0);
    job.mode = ACQ_MODE_TWO_STEP;
    job.threshold_coarse = 16'd256;
    job.threshold_fine = 16'hFFFF;
    push_job(job, 8'd1, 1'b0);
    wait (expected.size() == 0);
    wait_cycles(50);
    $display("ACQ records %0d", acq_records);
    if (errors == 0 && acq_records == 12) begin
      $display("TEST PASSED acq_path_steps");
    end else begin
      $display("TEST FAILED acq_path_steps: %0d errors, %0d records", errors, acq_records);
    end
    $finish;
  endtask

  // Capture aborts on the real snapshot unit: a timed capture far ahead and
  // a capture in mid-write, each with a job waiting on it, and fresh
  // captures numbered after the aborted ones
  task automatic pulse_capture_abort();
    @(posedge clk);
    host_capture_abort <= 1'b1;
    @(posedge clk);
    host_capture_abort <= 1'b0;
    @(negedge clk);
    if (status.capturing || status.snapshot_valid) begin
      fail("capture still shown after the abort");
    end
  endtask

  task automatic run_capture_abort();
    acq_job_t job;
    @(posedge clk);
    snap_cfg.retain          <= 1'b1;
    snap_cfg.capture_at_time <= 1'b1;
    snap_cfg.capture_time    <= rxtime + 48'd100000;
    host_capture             <= 1'b1;
    @(posedge clk);
    host_capture <= 1'b0;
    push_job(make_job(21, 2, 256, 1, 0, 1), 8'd1, 1'b1);
    wait (status.busy);
    wait_cycles(100);
    if (!status.capturing || snap_status.valid) begin
      fail("timed capture not waiting");
    end
    pulse_capture_abort();
    if (status.snapshot_id != 8'd0) begin
      fail($sformatf("snapshot %0d shown after a dropped capture", status.snapshot_id));
    end
    wait (expected.size() == 0);
    wait_cycles(50);
    if (snapshot_base.exists(1)) begin
      fail("capture record for the dropped capture");
    end

    snap_cfg.capture_at_time <= 1'b0;
    job = make_job(22, 1, 300, 1, 0, 0);
    job.fresh_capture = 1'b1;
    push_job(job, 8'd2, 1'b0);
    wait (expected.size() == 0);

    job = make_job(23, 2, 400, 2, 0, 3);
    job.fresh_capture = 1'b1;
    push_job(job, 8'd3, 1'b1);
    wait (snap_status.valid && snap_status.snapshot_id == 8'd3);
    wait_cycles(3000);
    if (!status.busy || !status.capturing) begin
      fail("job or capture over before the abort");
    end
    pulse_capture_abort();
    if (status.snapshot_id != 8'd3) begin
      fail($sformatf("snapshot %0d shown after a stopped capture", status.snapshot_id));
    end
    wait (expected.size() == 0);

    job = make_job(24, 1, 300, 1, 0, 2);
    job.fresh_capture = 1'b1;
    push_job(job, 8'd4, 1'b0);
    wait (expected.size() == 0);
    wait_cycles(50);
    $display("ACQ records %0d", acq_records);
    if (errors == 0 && acq_records == 4) begin
      $display("TEST PASSED acq_path_capture_abort");
    end else begin
      $display("TEST FAILED acq_path_capture_abort: %0d errors, %0d records", errors, acq_records);
    end
    $finish;
  endtask

  // Timed capture with SNAP_TIME and AT_TIME written while it waits. It must
  // start at the first snapshot sample at or after the time of its request.
  task automatic run_snap_time();
    rxtime_t capture_time;
    rxtime_t expected_time;
    @(posedge clk);
    capture_time  = rxtime + 48'd20003;
    expected_time = (capture_time + 48'd7) & ~48'd7;
    snap_cfg.retain          <= 1'b1;
    snap_cfg.capture_at_time <= 1'b1;
    snap_cfg.capture_time    <= capture_time;
    host_capture             <= 1'b1;
    @(posedge clk);
    host_capture <= 1'b0;

    // An earlier time, then a capture now, both ahead of the request's time
    wait_cycles(200);
    snap_cfg.capture_time <= rxtime + 48'd800;
    wait_cycles(600);
    if (snapshot_base.exists(1) || snap_status.valid) begin
      fail("timed capture started at the time written after its request");
    end
    snap_cfg.capture_at_time <= 1'b0;
    snap_cfg.capture_time    <= '0;
    wait_cycles(600);
    if (snapshot_base.exists(1) || snap_status.valid) begin
      fail("timed capture started after AT_TIME was cleared");
    end

    push_job(make_job(31, 2, 256, 1, 0, 1), 8'd1, 1'b0);
    if (snapshot_base[1] * 8 != longint'(expected_time)) begin
      fail($sformatf("snapshot time %0d, want %0d", snapshot_base[1] * 8, expected_time));
    end
    if (status.snapshot_time != expected_time) begin
      fail($sformatf("SNAP_T0 %0d, want %0d", status.snapshot_time, expected_time));
    end
    wait (expected.size() == 0);
    wait_cycles(50);
    $display("ACQ records %0d", acq_records);
    if (errors == 0 && acq_records == 1) begin
      $display("TEST PASSED acq_path_snap_time");
    end else begin
      $display("TEST FAILED acq_path_snap_time: %0d errors, %0d records", errors, acq_records);
    end
    $finish;
  endtask

  initial begin
    acq_job_t job;
    host_job = '0;
    host_push = 1'b0;
    host_capture_abort = 1'b0;
    host_abort = 1'b0;
    host_flush = 1'b0;
    host_capture = 1'b0;
    snap_cfg = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait_cycles(20);
    if ($test$plusargs("capture_abort")) begin
      run_capture_abort();
    end
    if ($test$plusargs("snap_time")) begin
      run_snap_time();
    end

    // Capture at once, with the jobs searching while it is written
    @(posedge clk);
    snap_cfg.retain <= 1'b1;
    host_capture <= 1'b1;
    @(posedge clk);
    host_capture <= 1'b0;
    wait_cycles(2);
    if ($test$plusargs("steps")) begin
      run_steps();
    end
    push_job(make_job(1, 2, 256, 2, 1, 2), 8'd1, 1'b0);
    push_job(make_job(2, 1, 300, 1, 0, 0), 8'd1, 1'b0);
    push_job(make_job(3, 3, 512, 1, 0, 4), 8'd1, 1'b0);
    push_job(make_job(4, 1, 1023, 3, 2, 6), 8'd1, 1'b0);
    wait (expected.size() == 0);

    // Abort a search, then a fresh capture for the next job
    job = make_job(5, 4, 400, 2, 0, 3);
    push_job(job, 8'd1, 1'b1);
    push_job(make_job(6, 1, 256, 1, 0, 1), 8'd1, 1'b0);
    wait (status.busy);
    wait_cycles(2500);
    @(posedge clk);
    host_abort <= 1'b1;
    @(posedge clk);
    host_abort <= 1'b0;
    job = make_job(7, 2, 256, 1, 0, 2);
    job.fresh_capture = 1'b1;
    push_job(job, 8'd2, 1'b0);
    push_job(make_job(8, 1, 640, 2, 1, 5), 8'd2, 1'b0);
    wait (expected.size() == 0);

    // Abort once the next job has started its passes, which then run again
    push_job(make_job(9, 1, 700, 1, 0, 2), 8'd2, 1'b1);
    job = make_job(10, 2, 256, 1, 0, 1);
    push_job(job, 8'd2, 1'b0);
    wait_first_pass(job.g2_init);
    @(posedge clk);
    host_abort <= 1'b1;
    @(posedge clk);
    host_abort <= 1'b0;
    wait (expected.size() == 0);

    // Flush once the next job has started, then one more search
    push_job(make_job(11, 1, 600, 1, 0, 3), 8'd2, 1'b0);
    job = make_job(12, 1, 256, 2, 1, 0);
    push_job(job, 8'd2, 1'b1);
    push_job(make_job(13, 1, 256, 1, 0, 0), 8'd2, 1'b1);
    wait_first_pass(job.g2_init);
    @(posedge clk);
    host_flush <= 1'b1;
    @(posedge clk);
    host_flush <= 1'b0;
    wait (expected.size() == 0);
    push_job(make_job(14, 2, 300, 1, 0, 2), 8'd2, 1'b0);
    wait (expected.size() == 0);

    wait_cycles(50);
    $display("ACQ records %0d", acq_records);
    if (errors == 0 && acq_records == 14) begin
      $display("TEST PASSED tb_acq_path");
    end else begin
      $display("TEST FAILED tb_acq_path: %0d errors, %0d records", errors, acq_records);
    end
    $finish;
  end

endmodule
