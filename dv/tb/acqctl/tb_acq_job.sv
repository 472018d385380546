// =============================================================================
// tb_acq_job.sv : jobs of every mode through mnm_acqctl and mnm_acqcorr
// =============================================================================

module tb_acq_job;

  import mnm_pkg::*;

  localparam int unsigned REPLAY_DEPTH = 2;
  localparam int unsigned CAPTURE_DELAY = 40;
  localparam int unsigned ABORT_LIMIT = 64;
  localparam int unsigned STEADY_CYCLES = 600;
  localparam int unsigned MAX_JOBS = 64;
  localparam int unsigned PASS_SPECULATIVE = 2;
  localparam int unsigned PASS_DECIDING = 1;
  localparam int unsigned PASS_EXTENSION = 3;
  localparam int unsigned STEP_COARSE = 1;
  localparam int unsigned TRUTH_BINS = 1;
  localparam int unsigned TRUTH_PHASES = 2;
  localparam int unsigned KIND_FULL = 0;
  localparam int unsigned KIND_ABORTED = 1;
  localparam int unsigned KIND_FLUSHED = 3;
  localparam int unsigned KIND_TAKEN = 4;

  // ---------------------------------------------------------------------------
  // Clock, reset and budget
  // ---------------------------------------------------------------------------
  logic            clk = 1'b0;
  logic            rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #6.11 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  mnm_tb_watchdog watchdog (
      .clk   (clk),
      .enable(1'b1)
  );

  function automatic void check(input bit condition, input string message);
    mnm_tb_pkg::check(condition, $sformatf("[%0d] %s", cycle, message));
  endfunction

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  acq_job_t              host_job;
  logic                  host_push;
  acq_job_req_t          post_job;
  logic                  post_ready;
  logic                  host_full;
  logic                  host_abort;
  logic                  host_flush;
  logic                  host_capture;
  snap_cfg_t             snap_cfg;
  logic                  capture_refuse;
  acq_status_t           status;
  acq_pass_t             pass;
  logic                  pass_ready;
  logic                  pass_ready_raw;
  logic                  abort;
  logic           [15:0] abort_mask;
  acq_drain_t            drain;
  acq_drain_t            drain_raw;
  logic                  corr_idle;
  logic                  corr_idle_raw;
  capture_req_t          capture_req;
  snap_status_t          snap_status;
  replay_req_t           replay_req;
  logic                  replay_ready;
  logic                  snap_flush;
  logic                  snap_hold;
  replay_sample_t        replay_sample;
  logic                  sample_ready;
  logic                  sample_ready_raw;
  logic                  acq_want;
  logic                  acq_ready;
  logic                  acq_rst_n = 1'b1;
  record_req_t           record;
  logic                  record_ready;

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
      .post_acq_job             (post_job),
      .acq_post_job_ready       (post_ready),
      .host_acq_abort           (host_abort),
      .host_acq_flush           (host_flush),
      .host_acq_capture         (host_capture),
      .host_acq_capture_abort   (1'b0),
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
      .acqctl_snap_abort        (),
      .snap_acqctl_status       (snap_status),
      .acqctl_snap_replay       (replay_req),
      .snap_acqctl_replay_ready (replay_ready),
      .acqctl_snap_flush        (snap_flush),
      .acqctl_snap_hold         (snap_hold),
      .acqctl_pwr_acq_want      (acq_want),
      .pwr_acq_ready            (acq_ready),
      .pwr_acq_stop             (1'b0),
      .acqctl_pwr_idle          (),
      .acq_host_record          (record),
      .host_acq_record_ready    (record_ready)
  );

  // ---------------------------------------------------------------------------
  // ACQ power, reset held for four cycles before the clamps open
  // ---------------------------------------------------------------------------
  // The ACQ reset starts high so that the core reset at 1 ns gives it a
  // falling edge, which a reset held from time 0 would not.
  int unsigned acq_delay;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_ready <= 1'b0;
      acq_rst_n <= 1'b0;
      acq_delay <= 0;
    end else if (acq_want && !acq_ready) begin
      acq_delay <= acq_delay + 1;
      if (acq_delay == 10) acq_rst_n <= 1'b1;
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
  // Snapshot, loaded by backdoor, replayed at one sample per cycle
  // ---------------------------------------------------------------------------
  logic        [3:0] snapshot          [SNAP_SAMPLES];
  bit                order_mode = 1'b0;
  string             snapshot_folder;
  int unsigned       captures_started  [           $];
  replay_req_t       requests          [           $];
  bit                stream_active;
  int                stream_index;
  int                stream_end;
  int unsigned       capture_count;
  int unsigned       sample_run = 0;
  logic              abort_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_status   <= '0;
      replay_ready  <= 1'b0;
      replay_sample <= '0;
      capture_count <= 0;
      stream_active = 1'b0;
      requests.delete();
    end else begin
      if (replay_sample.valid && sample_ready && !snap_flush) stream_index++;
      if (stream_active && stream_index == stream_end) stream_active = 1'b0;

      // Like the snapshot unit, a flush drops the request offered with it
      if (snap_flush) begin
        requests.delete();
        stream_active = 1'b0;
      end else if (replay_req.valid && replay_ready) begin
        check(requests.size() < REPLAY_DEPTH, "replay request beyond the queue depth");
        requests.push_back(replay_req);
      end
      if (!stream_active && requests.size() != 0) begin
        replay_req_t request;
        request = requests.pop_front();
        check(int'(request.start) + int'(request.count) <= SNAP_SAMPLES,
              "replay beyond the snapshot");
        stream_index  = int'(request.start);
        stream_end    = int'(request.start) + int'(request.count);
        stream_active = request.count != 0;
      end
      replay_ready <= requests.size() < REPLAY_DEPTH;
      replay_sample <= stream_active ?
      '{valid: 1'b1, sample : sample_t'(snapshot[stream_index])}
      : '0;

      // The capture is complete once it is valid. The order tests load the
      // samples of each snapshot number when its capture starts.
      if (capture_req.valid && order_mode) begin
        $readmemh({snapshot_folder, $sformatf("/snapshot_%0d.hex", capture_req.snapshot_id)},
                    snapshot);
        captures_started.push_back(capture_req.snapshot_id);
        snap_status.written <= '0;
      end
      if (capture_req.valid) begin
        snap_status.capturing   <= 1'b1;
        snap_status.valid       <= 1'b0;
        snap_status.snapshot_id <= capture_req.snapshot_id;
        capture_count           <= CAPTURE_DELAY;
      end else if (capture_count == 1) begin
        snap_status.capturing <= 1'b0;
        snap_status.valid     <= 1'b1;
        snap_status.written   <= 16'(SNAP_SAMPLES);
        capture_count         <= 0;
      end else if (capture_count != 0) begin
        capture_count <= capture_count - 1;
      end
    end
  end

  // Samples offered in every one of the last cycles
  always @(posedge clk) begin
    sample_run <= replay_sample.valid ? sample_run + 1 : 0;
    abort_q    <= abort;
  end

  // ---------------------------------------------------------------------------
  // Model files
  // ---------------------------------------------------------------------------
  typedef struct {
    acq_job_t job;
    int       abort_pass;
    int       abort_delay;
    bit       flush;
    int       first_pass;
    int       pass_count;
  } job_info_t;

  typedef struct {
    int          job;
    int          step;
    int          factor;
    int          bin;
    int          kind;
    bit          coarse;
    logic [31:0] doppler;
    int          base;
    int          block;
    int          length;
    int          count;
    int          checkpoint;
    int          shift;
    int          fold;
    logic [31:0] fold_step;
    int          entries;
    int          required;
    int          first_entry;
  } pass_info_t;

  typedef struct {
    int              checkpoint;
    bit              last;
    int              lane;
    longint unsigned energy;
    bit              optional;
  } entry_t;

  typedef struct {
    int      kind;
    record_t record;
  } expect_t;

  string      test;
  string      case_name;
  string      work_dir;
  job_info_t  jobs        [       $];
  pass_info_t passes      [       $];
  entry_t     entries     [       $];
  expect_t    expected    [       $];
  int         sky_first   [       $];
  int         sky_count   [       $];
  bit         truth_check [MAX_JOBS];
  real        truth_phase [MAX_JOBS];
  real        truth_offset[MAX_JOBS];

  function automatic acq_job_t job_from(input logic [31:0] words[8]);
    acq_job_t job;
    job                    = '0;
    job.g2_init            = CHIP_W'(words[0][9:0]);
    job.tag                = words[0][23:16];
    job.doppler_centre     = words[1];
    job.doppler_step       = words[2];
    job.bin_count          = words[3][7:0];
    job.segment_length     = words[4][14:0];
    job.segment_count      = words[4][23:16];
    job.mode               = acq_mode_e'(words[5][1:0]);
    job.fresh_capture      = words[5][2];
    job.energy_shift       = words[5][11:8];
    job.checkpoint_spacing = words[5][23:16];
    job.threshold_coarse   = words[6][15:0];
    job.threshold_fine     = words[6][31:16];
    job.fold_ratio         = words[7][2:0];
    return job;
  endfunction

  task automatic model(input string command_name, input string arguments);
    int status;
    status = $system(
        $sformatf(
            "mkdir -p %s && PYTHONPATH=dv/model python3 -m mnm_model.acq %s %s > %s/model.log 2>&1",
            work_dir,
            command_name,
            arguments,
            work_dir
        )
    );
    if (status != 0)
      mnm_tb_pkg::fail($sformatf("model failed (%0d), see %s/model.log", status, work_dir));
  endtask

  // Job lists and expected records, also read by the order cases
  task automatic read_job_file(input string folder, ref job_info_t list[$]);
    int fd;
    int fields;
    fd = $fopen({folder, "/jobs.txt"}, "r");
    if (fd == 0) mnm_tb_pkg::fail({"no jobs.txt in ", folder});
    while (!$feof(
        fd
    )) begin
      logic      [31:0] words [8];
      job_info_t        info;
      int               flush;
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %d %d %d %d\n",
          words[0],
          words[1],
          words[2],
          words[3],
          words[4],
          words[5],
          words[6],
          words[7],
          info.abort_pass,
          info.abort_delay,
          flush,
          info.pass_count
      );
      if (fields != 12) break;
      info.job   = job_from(words);
      info.flush = flush != 0;
      list.push_back(info);
    end
    $fclose(fd);
  endtask

  task automatic read_expected_file(input string folder, ref expect_t list[$],
                                    ref int index_list[$]);
    int fd;
    int fields;
    fd = $fopen({folder, "/expected.txt"}, "r");
    if (fd == 0) mnm_tb_pkg::fail({"no expected.txt in ", folder});
    while (!$feof(
        fd
    )) begin
      expect_t        want;
      int             index;
      logic    [31:0] words [8];
      fields = $fscanf(
          fd,
          "%d %d %h %h %h %h %h %h %h %h\n",
          index,
          want.kind,
          words[0],
          words[1],
          words[2],
          words[3],
          words[4],
          words[5],
          words[6],
          words[7]
      );
      if (fields != 10) break;
      for (int word = 0; word < 8; word++) want.record[32*word+:32] = words[word];
      list.push_back(want);
      index_list.push_back(index);
    end
    $fclose(fd);
  endtask

  // Jobs of one folder, and with them passes, entries and records if present
  task automatic read_jobs(input string folder, input bit with_passes);
    int fd;
    int fields;
    int first;
    int expected_index[$];
    jobs.delete();
    read_job_file(folder, jobs);
    if (jobs.size() == 0 || jobs.size() > MAX_JOBS) mnm_tb_pkg::fail({"bad job list in ", folder});
    if (!with_passes) return;

    fd = $fopen({folder, "/passes.txt"}, "r");
    if (fd == 0) mnm_tb_pkg::fail("no passes.txt");
    while (!$feof(
        fd
    )) begin
      pass_info_t info;
      int coarse;
      fields = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          info.job,
          info.step,
          info.factor,
          info.bin,
          info.kind,
          coarse,
          info.doppler,
          info.base,
          info.block,
          info.length,
          info.count,
          info.checkpoint,
          info.shift,
          info.fold,
          info.fold_step,
          info.entries,
          info.required
      );
      if (fields != 17) break;
      info.coarse      = coarse != 0;
      info.first_entry = passes.size() == 0 ? 0 : passes[$].first_entry + passes[$].entries;
      passes.push_back(info);
    end
    $fclose(fd);

    fd = $fopen({folder, "/drain.txt"}, "r");
    if (fd == 0) mnm_tb_pkg::fail("no drain.txt");
    while (!$feof(
        fd
    )) begin
      entry_t entry;
      int pass_index, last, optional;
      fields = $fscanf(
          fd,
          "%d %d %d %d %d %d\n",
          pass_index,
          entry.checkpoint,
          last,
          entry.lane,
          entry.energy,
          optional
      );
      if (fields != 6) break;
      entry.last     = last != 0;
      entry.optional = optional != 0;
      entries.push_back(entry);
    end
    $fclose(fd);
    if (passes.size() != 0 && entries.size() != passes[$].first_entry + passes[$].entries)
      mnm_tb_pkg::fail("drain.txt does not hold the entries of passes.txt");

    read_expected_file(folder, expected, expected_index);
    if (expected.size() != jobs.size()) mnm_tb_pkg::fail("expected.txt does not match jobs.txt");

    // Skies of the case, each with its own run of jobs
    sky_first.delete();
    sky_count.delete();
    fd = $fopen({folder, "/skies.txt"}, "r");
    if (fd == 0) mnm_tb_pkg::fail("no skies.txt");
    while (!$feof(
        fd
    )) begin
      int number;
      int first_job;
      int job_count;
      fields = $fscanf(fd, "%d %d %d\n", number, first_job, job_count);
      if (fields != 3) break;
      if (first_job + job_count > jobs.size())
        mnm_tb_pkg::fail("skies.txt names jobs beyond jobs.txt");
      sky_first.push_back(first_job);
      sky_count.push_back(job_count);
    end
    $fclose(fd);
    if (sky_first.size() == 0) mnm_tb_pkg::fail("skies.txt names no sky");

    // Sky truth of the jobs that check it
    foreach (truth_check[index]) truth_check[index] = 1'b0;
    fd = $fopen({folder, "/truth.txt"}, "r");
    if (fd == 0) mnm_tb_pkg::fail("no truth.txt");
    while (!$feof(
        fd
    )) begin
      int  index;
      real phase;
      real offset;
      fields = $fscanf(fd, "%d %f %f\n", index, phase, offset);
      if (fields != 3) break;
      if (index < 0 || index >= jobs.size()) mnm_tb_pkg::fail("truth.txt names no job");
      truth_check[index]  = 1'b1;
      truth_phase[index]  = phase;
      truth_offset[index] = offset;
    end
    $fclose(fd);

    first = 0;
    foreach (jobs[index]) begin
      jobs[index].first_pass = first;
      first += jobs[index].pass_count;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Pass descriptors against the model's passes
  // ---------------------------------------------------------------------------
  bit              check_passes;
  int              next_pass = 0;
  int              tag_pass          [      16];
  bit              tag_masked        [      16];
  bit              pass_matched      [      ];
  bit              pass_skip_optional[      ];
  int              pass_seen         [      ];
  bit              pass_aliased      [      ];
  int              alias_source      [      ];
  int              tag_alias         [      16];
  bit              job_aborted       [MAX_JOBS];
  int              current_job = 0;
  longint unsigned abort_at = 0;
  bit              abort_flush;
  int              abort_job = -1;
  longint unsigned abort_cycle       [MAX_JOBS];

  function automatic bit descriptor_matches(input acq_pass_t desc, input pass_info_t want);
    bit spacing_ok;
    spacing_ok = want.coarse ? int'(desc.checkpoint_spacing) == want.checkpoint
        : desc.checkpoint_spacing == '0 || int'(desc.checkpoint_spacing) == want.checkpoint;
    return desc.doppler == want.doppler && int'(desc.code_base) == want.base
        && (desc.code_block == 3'd7) == (want.block == 7) && int'(desc.segment_length) == want.length
        && int'(desc.segment_count) == want.count && int'(desc.energy_shift) == want.shift
        && int'(desc.fold) == want.fold && (want.fold == 0 || desc.fold_step == want.fold_step)
        && desc.g2_init == jobs[want.job].job.g2_init && spacing_ok;
  endfunction

  function automatic string describe(input acq_pass_t desc);
    return $sformatf(
        "doppler %08h base %0d block %0d length %0d count %0d checkpoint %0d shift %0d fold %0d step %08h g2 %03h",
        desc.doppler,
        desc.code_base,
        desc.code_block,
        desc.segment_length,
        desc.segment_count,
        desc.checkpoint_spacing,
        desc.energy_shift,
        desc.fold,
        desc.fold_step,
        desc.g2_init
    );
  endfunction

  function automatic void take_descriptor(input acq_pass_t desc);
    int index;
    index = next_pass;
    while (index < passes.size() && !descriptor_matches(
        desc, passes[index]
    )) begin
      if (passes[index].kind != PASS_SPECULATIVE && !pass_aliased[index] && !job_aborted[passes[index].job])
        break;
      index++;
    end
    if (index >= passes.size() || !descriptor_matches(desc, passes[index])) begin
      check(1'b0, $sformatf(
            "descriptor %s, expected pass %0d: doppler %08h base %0d block %0d length %0d count %0d fold %0d",
            describe(
                desc
            ),
            next_pass,
            passes[next_pass].doppler,
            passes[next_pass].base,
            passes[next_pass].block,
            passes[next_pass].length,
            passes[next_pass].count,
            passes[next_pass].fold
            ));
      tag_pass[desc.pass_tag] = -1;
      return;
    end
    tag_pass[desc.pass_tag]   = index;
    tag_alias[desc.pass_tag]  = -1;
    pass_matched[index]       = 1'b1;
    pass_skip_optional[index] = desc.checkpoint_spacing == '0;
    next_pass                 = index + 1;

    // A speculative pass and a later extension pass of the same bin can
    // share one descriptor. The pass counts as the extension pass unless
    // the control flushes its tag.
    if (passes[index].kind == PASS_SPECULATIVE) begin
      for (
          int later = index + 1;
          later < passes.size() && passes[later].job == passes[index].job;
          later++
      ) begin
        if (passes[later].kind == PASS_EXTENSION && !pass_matched[later] && !pass_aliased[later]
            && descriptor_matches(
                desc, passes[later]
            )) begin
          tag_alias[desc.pass_tag] = later;
          pass_aliased[later]      = 1'b1;
          alias_source[later]      = index;
          break;
        end
      end
    end

    // An abort counts from a pass of the job, or from the extension pass
    // that a speculative descriptor may turn out to be
    if (tag_alias[desc.pass_tag] >= 0) index = tag_alias[desc.pass_tag];
    if (passes[index].job < jobs.size() && jobs[passes[index].job].abort_pass >= 0
        && index == jobs[passes[index].job].first_pass + jobs[passes[index].job].abort_pass) begin
      abort_at    = cycle + longint'(jobs[passes[index].job].abort_delay);
      abort_flush = jobs[passes[index].job].flush;
      abort_job   = passes[index].job;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && pass.valid && pass_ready && !abort) begin
      tag_masked[pass.pass_tag] = pass.code_block == 3'd7;
      if (check_passes) take_descriptor(pass);
    end
  end

  // A flushed pass was speculative after all. The mask may also name a pass
  // that has drained its last entry, which the flush cannot touch.
  always @(posedge clk) begin
    if (check_passes && rst_n && abort) begin
      for (int tag = 0; tag < 16; tag++) begin
        if (abort_mask[tag] && tag_alias[tag] >= 0
            && pass_seen[tag_pass[tag]] < passes[tag_pass[tag]].entries) begin
          pass_aliased[tag_alias[tag]] = 1'b0;
          if (tag_alias[tag] < next_pass) next_pass = tag_alias[tag];
          tag_alias[tag] = -1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drain entries against the model
  // ---------------------------------------------------------------------------
  int unsigned drain_count = 0;
  logic [7:0] drain_final_lane;

  assign drain_final_lane = tag_masked[drain.pass_tag] ? 8'd253 : 8'd255;

  function automatic void take_entry();
    int     index;
    int     position;
    entry_t want;
    index = tag_pass[drain.pass_tag];
    if (index < 0) begin
      check(1'b0, $sformatf("drain entry of tag %0d, which has no pass", drain.pass_tag));
      return;
    end
    position = pass_seen[index];
    while (pass_skip_optional[index] && position < passes[index].entries
           && entries[passes[index].first_entry + position].optional) begin
      position++;
    end
    if (position >= passes[index].entries) begin
      check(1'b0, $sformatf(
            "pass %0d: drain entry lane %0d checkpoint %0d beyond the %0d expected",
            index,
            drain.lane,
            drain.checkpoint,
            passes[index].entries
            ));
      return;
    end
    want = entries[passes[index].first_entry+position];
    check(
        int'(drain.lane) == want.lane && int'(drain.checkpoint) == want.checkpoint && drain.last == want.last
          && longint'(drain.energy) == want.energy,
        $sformatf(
        "pass %0d (job %0d step %0d factor %0d bin %0d): expected lane %0d checkpoint %0d last %0d energy %0d, seen lane %0d checkpoint %0d last %0d energy %0d",
        index,
        passes[index].job,
        passes[index].step,
        passes[index].factor,
        passes[index].bin,
        want.lane,
        want.checkpoint,
        want.last,
        want.energy,
        drain.lane,
        drain.checkpoint,
        drain.last,
        drain.energy
        ));
    pass_seen[index] = position + 1;
    drain_count++;
  endfunction

  // Like the control, drop an entry of a flushed pass in its abort cycle
  always @(posedge clk) begin
    if (check_passes && rst_n && drain.valid && !(abort && abort_mask[drain.pass_tag]))
      take_entry();
  end

  // A checkpoint drains lane after lane in consecutive cycles while samples
  // stream, so no lane of it meets another segment end in the drain
  acq_drain_t drain_q;
  logic       drain_next;

  always @(posedge clk) drain_q <= drain;

  assign drain_next = drain.valid && drain.pass_tag == drain_q.pass_tag && drain.lane == drain_q.lane + 8'd1
      && drain.checkpoint == drain_q.checkpoint;

  assert property (@(posedge clk) disable iff (!acq_rst_n || abort || abort_q || sample_run < STEADY_CYCLES)
                   drain.valid && drain.lane != drain_final_lane |=> drain_next);

  // The property must have been tried, or it proves nothing
  int unsigned steady_entries = 0;

  always @(posedge clk) begin
    if (acq_rst_n && !abort && !abort_q && sample_run >= STEADY_CYCLES && drain.valid
        && drain.lane != drain_final_lane) begin
      steady_entries <= steady_entries + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  record_t         records_seen[       $];
  longint unsigned record_cycle[       $];
  longint unsigned pushed_at   [MAX_JOBS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_ready <= 1'b0;
    end else begin
      record_ready <= $urandom_range(3, 0) == 0;
      if (record.valid && record_ready) begin
        check(record.ring == RING_MEAS && record.record[7:0] == REC_ACQ, "record type or ring");
        records_seen.push_back(record.record);
        record_cycle.push_back(cycle);
      end
    end
  end

  // Bit fields of one record against the expected one
  function automatic void compare_record(input int index, input record_t got, input expect_t want,
                                         input longint unsigned used_min,
                                         input longint unsigned used_max);
    record_t mask;
    longint unsigned used;
    string name;
    logic signed [7:0] bin;
    name = $sformatf("job %0d (tag %0d)", index, jobs[index].job.tag);
    used = longint'(got[95:72]);
    mask = '1;
    mask[95:72] = '0;
    if (want.kind == KIND_ABORTED) begin
      // Status, tag, snapshot, step and factor, and SEGMENTS except in a
      // two-step job, where it depends on the cycle of the abort
      mask = '0;
      mask[23:0] = '1;
      mask[71:64] = '1;
      mask[63:59] = '1;
      if (jobs[index].job.mode != ACQ_MODE_TWO_STEP) begin
        mask[58:51] = '1;
      end
    end else if (want.kind != KIND_FULL) begin
      mask = '0;
      mask[23:0] = '1;
      mask[71:64] = '1;
    end
    check((got & mask) == (want.record & mask), $sformatf(
          "%s record\n   got  %h\n   want %h\n   mask %h", name, got, want.record, mask));
    if (want.kind == KIND_FULL && want.record[15:13] <= 3'd1) begin
      check(used >= used_min && used <= used_max, $sformatf(
            "%s used %0d cycles, expected %0d to %0d", name, used, used_min, used_max));
    end
    bin = got[50:43];
    $display("[%0d] %s: status %0d step %0d factor %0d phase %0d bin %0d segments %0d, %0d cycles",
             cycle, name, got[15:13], got[60:59], got[63:61], got[42:32], bin, got[58:51], used);
  endfunction

  // First peak against the sky truth, within one bin and two half chips
  function automatic void compare_truth(input int index, input record_t got);
    acq_job_t          job;
    logic signed [7:0] bin;
    real               offset;
    real               distance;
    bit                known_offset;
    job          = jobs[index].job;
    bin          = got[50:43];
    known_offset = 1'b1;
    if (job.mode == ACQ_MODE_TWO_STEP) begin
      offset = real'(bin);
    end else if (job.mode == ACQ_MODE_FOLD && int'(got[60:59]) == STEP_COARSE) begin
      offset = 0.0;
      known_offset = 1'b0;
    end else begin
      offset = real'(int'(got[50:43]) - int'(job.bin_count) / 2);
    end
    distance = real'(got[42:32]) - truth_phase[index];
    if (distance < 0.0) distance = -distance;
    if (distance > 1023.0) distance = 2046.0 - distance;
    check(
        got[15:13] == ACQ_DETECTED && known_offset && offset - truth_offset[index] <= real'(TRUTH_BINS)
          && truth_offset[index] - offset <= real'(TRUTH_BINS) && distance <= real'(TRUTH_PHASES),
        $sformatf(
        "job %0d (tag %0d): status %0d phase %0d offset %0.0f, the sky has phase %0.2f offset %0.2f",
        index,
        job.tag,
        got[15:13],
        got[42:32],
        offset,
        truth_phase[index],
        truth_offset[index]
        ));
  endfunction

  // ---------------------------------------------------------------------------
  // Host
  // ---------------------------------------------------------------------------
  task automatic strobe_capture();
    @(posedge clk);
    check(!capture_refuse, "capture refused with nothing queued");
    snap_cfg.retain <= 1'b1;
    host_capture    <= 1'b1;
    @(posedge clk);
    host_capture <= 1'b0;
    wait (snap_status.valid);
    @(posedge clk);
  endtask

  task automatic push(input int index);
    @(posedge clk);
    while (host_full) @(posedge clk);
    host_job  <= jobs[index].job;
    host_push <= 1'b1;
    pushed_at[index] = cycle;
    @(posedge clk);
    host_push <= 1'b0;
  endtask

  // Aborts at the cycle that the pass monitor or an order step set
  longint unsigned flush_at = 0;
  bit              flush_queue;
  bit              flush_abort;
  bit              abort_idle = 1'b0;

  always @(posedge clk) begin
    host_abort <= 1'b0;
    host_flush <= 1'b0;
    if (abort_job >= 0 && cycle >= abort_at) begin
      host_abort <= 1'b1;
      host_flush <= abort_flush;
      for (int job = abort_job; job < MAX_JOBS; job++) begin
        if (job == abort_job || abort_flush) job_aborted[job] = 1'b1;
      end
      abort_cycle[abort_job] = cycle + 1;
      $display("[%0d] abort of job %0d%s", cycle + 1, abort_job, abort_flush ? " with flush" : "");
      abort_job = -1;
    end
    if (flush_at != 0 && cycle == flush_at) begin
      host_abort <= flush_abort;
      host_flush <= flush_queue;
      flush_at = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Job test: every descriptor, drain entry and record against the model
  // ---------------------------------------------------------------------------
  task automatic run_case();
    longint unsigned least[MAX_JOBS];
    model("job", $sformatf("--case dv/tests/cases/%s.txt --out %s", case_name, work_dir));
    $readmemh({work_dir, "/samples.hex"}, snapshot);
    read_jobs(work_dir, 1'b1);
    pass_matched       = new[passes.size()];
    pass_skip_optional = new[passes.size()];
    pass_seen          = new[passes.size()];
    pass_aliased       = new[passes.size()];
    alias_source       = new[passes.size()];
    foreach (tag_pass[tag]) tag_pass[tag] = -1;
    foreach (tag_alias[tag]) tag_alias[tag] = -1;
    $display("%s: %0d jobs, %0d passes, %0d drain entries", case_name, jobs.size(), passes.size(),
             entries.size());

    strobe_capture();
    check_passes = 1'b1;

    // A later sky replaces the snapshot by backdoor once every job before it has ended
    fork
      for (int number = 0; number < sky_first.size(); number++) begin
        if (number != 0) begin
          wait (records_seen.size() == sky_first[number]);
          wait (!status.busy && status.queue_level == 0 && corr_idle);
          $readmemh({work_dir, $sformatf("/samples_%0d.hex", number)}, snapshot);
        end
        for (int index = sky_first[number]; index < sky_first[number] + sky_count[number]; index++)
        push(index);
      end
    join_none
    wait (records_seen.size() == jobs.size());
    repeat (STEADY_CYCLES) @(posedge clk);
    check(records_seen.size() == jobs.size(), "one record per job");
    check(corr_idle && !status.busy, "idle after the last record");

    // An extension pass issued under a speculative pass's descriptor
    foreach (passes[index]) begin
      if (pass_aliased[index]) begin
        pass_matched[index]               = 1'b1;
        pass_seen[index]                  = pass_seen[alias_source[index]];
        pass_skip_optional[index]         = pass_skip_optional[alias_source[index]];
        pass_matched[alias_source[index]] = 1'b0;
      end
    end

    // Passes issued and fully drained
    foreach (least[index]) least[index] = 0;
    foreach (passes[index]) begin
      pass_info_t info;
      info = passes[index];
      if (job_aborted[info.job]) continue;
      if (info.kind != PASS_SPECULATIVE) begin
        check(pass_matched[index], $sformatf(
              "pass %0d (job %0d step %0d factor %0d bin %0d) never issued",
              index,
              info.job,
              info.step,
              info.factor,
              info.bin
              ));
        if (info.kind != PASS_DECIDING) least[info.job] += longint'(info.length) * info.count;
      end
      if (pass_matched[index] && info.kind != PASS_SPECULATIVE) begin
        int complete;
        complete = pass_seen[index];
        while (complete < info.entries && pass_skip_optional[index]
               && entries[info.first_entry + complete].optional)
        complete++;
        check(
            info.kind == PASS_DECIDING ? pass_seen[index] >= info.required : complete == info.entries,
            $sformatf(
            "pass %0d (job %0d step %0d) gave %0d of its %0d entries (%0d required)",
            index,
            info.job,
            info.step,
            pass_seen[index],
            info.entries,
            info.required
            ));
      end
    end

    // Records in job order
    foreach (records_seen[index]) begin
      if (index >= jobs.size()) break;
      check(records_seen[index][23:16] == jobs[index].job.tag, $sformatf(
            "record %0d has tag %0d, expected job tag %0d",
            index,
            records_seen[index][23:16],
            jobs[index].job.tag
            ));
      compare_record(index, records_seen[index], expected[index], least[index],
                     record_cycle[index] - pushed_at[index]);
      if (truth_check[index]) compare_truth(index, records_seen[index]);
      if (job_aborted[index] && abort_cycle[index] != 0 && expected[index].kind == KIND_ABORTED) begin
        check(record_cycle[index] >= abort_cycle[index], "aborted job recorded before its abort");
      end
    end
    $display("%0d drain entries checked, %0d of them against the next lane in the next cycle",
             drain_count, steady_entries);
    check(drain_count != 0 && steady_entries != 0, "drain entries seen while samples stream");
  endtask

  // The aborted job offers its record within the abort limit. The record
  // port may then wait for the host.
  longint unsigned abort_since = 0;
  bit              abort_waiting = 1'b0;

  always @(posedge clk) begin
    if (rst_n && host_abort && !abort_idle) begin
      abort_since   <= cycle;
      abort_waiting <= 1'b1;
    end else if (abort_waiting && record.valid) begin
      abort_waiting <= 1'b0;
    end else if (abort_waiting && cycle - abort_since > ABORT_LIMIT) begin
      check(1'b0, "no record within 64 cycles of an abort");
      abort_waiting <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Order test: queue steps of both sources against the model's end order
  // ---------------------------------------------------------------------------
  localparam int unsigned OFFER_RETRY = 8;
  localparam int unsigned OFFER_LIMIT = 4000;
  localparam int unsigned WAIT_LIMIT = 2000000;
  localparam int unsigned FLUSH_LEAD = 3;

  acq_job_t        order_jobs         [$];
  expect_t         order_expected     [$];
  int              order_index        [$];
  int              round_number = -1;
  int              round_seen = 0;
  int              round_expected = 0;
  int              rounds_failed = 0;
  longint unsigned push_seen = 0;
  longint unsigned offer_seen = 0;
  longint unsigned flush_seen = 0;

  int unsigned     order_passes = 0;
  int              flush_end = -1;

  always @(posedge clk) begin
    if (host_push) push_seen <= cycle;
    if (post_job.valid) offer_seen <= cycle;
    if (host_abort || host_flush) flush_seen <= cycle;
    if (!rst_n) order_passes <= 0;
    else if (pass.valid && pass_ready) order_passes <= order_passes + 1;
  end

  // ---------------------------------------------------------------------------
  // Queue places held by flushed jobs
  // ---------------------------------------------------------------------------
  // From the cycle in which a flush acts, QUEUE_LEVEL must be the flushed
  // jobs still without a record plus the jobs taken since, so each flushed
  // record frees exactly one place, in the first cycle in which it is
  // valid at the record port. A push counts from the cycle after its strobe.
  int              places_left = 0;
  int              places_held = 0;
  int              places_kept = 0;
  int              places_shown = 0;
  int              places_taken = 0;
  longint unsigned places_from = 0;
  bit              places_on = 1'b0;
  int unsigned     places_checked = 0;
  int unsigned     places_wrong = 0;
  int unsigned     places_flushes = 0;
  int unsigned     places_freed = 0;

  function automatic void places_start(input longint unsigned from, input int held);
    check(!places_on, "a flush while flushed jobs of the last one remain");
    places_from  = from;
    places_held  = held;
    places_left  = held;
    places_kept  = 0;
    places_on    = held > 0;
    if (held > 0) places_flushes++;
  endfunction

  function automatic void places_end(input string when);
    check(!places_on, $sformatf("%s: %0d of %0d flushed jobs without a record", when, places_left,
                                places_held));
    places_on = 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      places_shown <= 0;
      places_taken <= 0;
    end else begin
      int index;
      int expected_level;
      index = round_expected + places_taken;
      if (places_on && cycle >= places_from) begin
        if (record.valid && places_taken >= places_shown && index < order_expected.size()
            && (order_expected[index].kind == KIND_FLUSHED || order_expected[index].kind == KIND_TAKEN)) begin
          places_left--;
          places_freed++;
        end
        expected_level = places_left + places_kept;
        places_checked++;
        if (int'(status.queue_level) != expected_level) begin
          places_wrong++;
          if (places_wrong <= 8)
            check(1'b0, $sformatf(
                  "QUEUE_LEVEL %0d, expected %0d: %0d of %0d flushed jobs without a record, %0d taken since",
                  status.queue_level,
                  expected_level,
                  places_left,
                  places_held,
                  places_kept
                  ));
        end
        if (places_left == 0) places_on = 1'b0;
        if (host_push && !host_full) places_kept++;
        if (post_job.valid && post_ready) places_kept++;
      end
      if (record.valid && places_taken >= places_shown) places_shown <= places_taken + 1;
      if (record.valid && record_ready) places_taken <= places_taken + 1;
    end
  end

  // Records of this round, counted as the model counts them from the start
  function automatic int order_seen();
    return round_expected + records_seen.size() - round_seen;
  endfunction

  task automatic read_order_files();
    job_info_t order_list[$];
    read_job_file(work_dir, order_list);
    foreach (order_list[index]) order_jobs.push_back(order_list[index].job);

    read_expected_file(work_dir, order_expected, order_index);
    foreach (order_index[record]) begin
      if (order_index[record] < 0 || order_index[record] >= order_jobs.size())
        mnm_tb_pkg::fail("expected.txt names no job");
    end
    if (order_expected.size() != order_jobs.size())
      mnm_tb_pkg::fail("expected.txt does not hold one record per job");
  endtask

  // Records of the round against the model's, in end order. Each round
  // counts one error at most, so that every round of a sweep is reported.
  function automatic void order_compare(input int last);
    int count;
    int wrong;
    count = records_seen.size() - round_seen;
    wrong = 0;
    for (int k = 0; k < count && round_expected + k < last; k++) begin
      record_t mask;
      record_t got;
      expect_t want;
      int      index;
      got         = records_seen[round_seen+k];
      want        = order_expected[round_expected+k];
      index       = order_index[round_expected+k];
      mask        = '1;
      mask[95:72] = '0;
      if (want.kind == KIND_ABORTED) begin
        mask        = '0;
        mask[23:0]  = '1;
        mask[71:64] = '1;
        mask[63:51] = '1;
      end else if (want.kind == KIND_FLUSHED) begin
        mask = '1;
      end else if (want.kind != KIND_FULL && want.kind != KIND_TAKEN) begin
        mask        = '0;
        mask[23:0]  = '1;
        mask[71:64] = '1;
      end
      $display("round %0d record %0d: tag %02h status %0d snapshot %0d phase %0d bin %0d%s",
               round_number, k, got[23:16], got[15:13], got[71:64], got[42:32], got[50:43],
               (got & mask) == (want.record & mask) ? "" : $sformatf
               (", expected job %0d (tag %02h)\n   got  %h\n   want %h\n   mask %h", index,
                order_jobs[index].tag, got, want.record, mask));
      if ((got & mask) != (want.record & mask)) wrong++;
    end
    check(wrong == 0 && count == last - round_expected, $sformatf(
          "round %0d: %0d records, expected %0d, %0d of them differ",
          round_number,
          count,
          last - round_expected,
          wrong
          ));
    if (wrong != 0 || count != last - round_expected) rounds_failed++;
  endfunction

  task automatic order_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    captures_started.delete();
    repeat (20) @(posedge clk);
  endtask

  // A host push. A limit of 0 or more is the model's count of records
  // that must not yet be seen, or the push could change the order.
  task automatic order_push(input acq_job_t job, input int index, input int limit);
    @(posedge clk);
    while (host_full) @(posedge clk);
    if (limit >= 0) begin
      check(order_seen() < limit, $sformatf(
            "job %0d pushed after %0d records, so the case cannot decide its order",
            index,
            order_seen()
            ));
    end
    host_job  <= job;
    host_push <= 1'b1;
    @(posedge clk);
    host_push <= 1'b0;
  endtask

  // An offer taken while flushed jobs remain. The last flushed record is
  // valid at the port from the first cycle in which an offer may be taken.
  function automatic void offer_after_flush(input int index);
    int shown;
    shown = order_seen() + int'(record.valid);
    check(flush_end < 0 || shown >= flush_end, $sformatf(
          "reacquisition job %0d taken with %0d records shown, the flush ends at %0d",
          index,
          shown,
          flush_end
          ));
  endfunction

  // One-cycle reacquisition offers, repeated until the queue takes one
  task automatic order_offer(input acq_job_t job, input int index);
    int refused;
    bit taken;
    refused = 0;
    taken   = 1'b0;
    while (!taken && refused < OFFER_LIMIT) begin
      @(negedge clk);
      post_job.valid = 1'b1;
      post_job.job   = job;
      #1;
      taken = post_ready;
      @(negedge clk);
      post_job = '0;
      if (!taken) begin
        refused++;
        repeat (OFFER_RETRY - 1) @(negedge clk);
      end
    end
    check(taken, $sformatf("reacquisition job %0d refused %0d times", index, refused));
    offer_after_flush(index);
    if (refused != 0)
      $display("[%0d] reacquisition job %0d taken after %0d refusals", cycle, index, refused);
  endtask

  // ACQ_ABORT, with a host push or a reacquisition offer the given number
  // of cycles after it
  // A late flush waits until the running job has offered its last pass.
  task automatic order_abort(input bit flush, input bit abort_running, input bit running,
                             input int records, input int queued, input int passes, input int ended,
                             input int held, input bit timed, input int shift, input bit reacq,
                             input bit refused, input acq_job_t job, input int index);
    longint unsigned base;
    longint unsigned seen;
    bit              taken;
    if (passes >= 0) begin
      while (order_passes < passes) @(posedge clk);
      check(order_passes == passes, $sformatf(
            "%0d passes offered at the late flush, expected %0d", order_passes, passes));
    end
    check(order_seen() == records, $sformatf(
          "%0d records before the abort, expected %0d", order_seen(), records));
    if (running) check(status.busy, "no job running at the abort");
    if (queued == int'(ACQ_QUEUE_DEPTH)) begin
      repeat (2) @(posedge clk);
      check(host_full, $sformatf("queue not full at the abort, level %0d", status.queue_level));
    end
    abort_idle  = !running || !abort_running;
    base        = cycle + FLUSH_LEAD + longint'(shift < 0 ? -shift : 0);
    flush_queue = flush;
    flush_abort = abort_running;
    flush_at    = base;
    places_start(base + 2, flush ? held : 0);
    $display("[%0d] ACQ_ABORT%s%s%s", base + 1, abort_running ? " with ABORT" : "",
             flush ? " with FLUSH" : "", timed ? $sformatf
             (", %s %0d cycles after it", reacq ? "reacquisition offer" : "host push", shift) : "");
    taken = 1'b0;
    if (timed && !reacq) begin
      while (cycle != base + longint'(shift)) @(posedge clk);
      check(!host_full, $sformatf("queue full at the push of job %0d", index));
      host_job  <= job;
      host_push <= 1'b1;
      @(posedge clk);
      host_push <= 1'b0;
    end else if (timed) begin
      while (cycle != base + longint'(shift) + 1) @(negedge clk);
      post_job.valid = 1'b1;
      post_job.job   = job;
      #1;
      taken = post_ready;
      @(negedge clk);
      post_job = '0;
      if (shift < 0)
        check(taken, $sformatf("reacquisition job %0d refused before the flush", index));
      if (refused) check(!taken, $sformatf("reacquisition job %0d taken during the flush", index));
    end
    flush_end = ended;
    if (timed && reacq && taken && shift >= 0) offer_after_flush(index);
    while (cycle <= base + 2) @(posedge clk);
    repeat (2) @(posedge clk);
    if (timed) begin
      seen = reacq ? offer_seen : push_seen;
      check(longint'(seen) - longint'(flush_seen) == longint'(shift), $sformatf(
            "%s %0d cycles after the abort, expected %0d",
            reacq ? "offer" : "push",
            longint'(seen) - longint'(flush_seen),
            shift
            ));
    end
    if (timed && reacq && !taken) order_offer(job, index);
  endtask

  task automatic order_wait_idle(input int records);
    int waited;
    waited = 0;
    while (order_seen() < records && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    while (!(status.queue_level == 0 && !status.busy && corr_idle) && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    check(order_seen() == records && waited < WAIT_LIMIT, $sformatf(
          "round %0d: %0d records at idle, expected %0d", round_number, order_seen(), records));
  endtask

  task automatic order_wait_capture(input int number, input int records);
    int waited;
    bit found;
    waited = 0;
    found  = 1'b0;
    while (!found && waited < WAIT_LIMIT) begin
      foreach (captures_started[k]) if (captures_started[k] == number) found = 1'b1;
      if (!found) begin
        @(posedge clk);
        waited++;
      end
    end
    check(found, $sformatf("round %0d: no capture of snapshot %0d", round_number, number));
    while (order_seen() < records && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(order_seen() == records, $sformatf(
          "round %0d: %0d records when snapshot %0d started, expected %0d",
          round_number,
          order_seen(),
          number,
          records
          ));
  endtask

  task automatic run_order();
    int    fd;
    string line;
    string word;
    model("order", $sformatf("--case dv/tests/cases/%s.txt --out %s", case_name, work_dir));
    snapshot_folder = work_dir;
    order_mode      = 1'b1;
    read_order_files();
    $display("%s: %0d jobs", case_name, order_jobs.size());

    fd = $fopen({work_dir, "/order.txt"}, "r");
    if (fd == 0) mnm_tb_pkg::fail("no order.txt");
    while ($fgets(
        line, fd
    ) != 0) begin
      logic [31:0] words  [ 8];
      int          values [10];
      int          fields;
      fields = $sscanf(line, "%s", word);
      if (fields != 1) continue;
      if (word == "reset") begin
        fields = $sscanf(line, "%s %d", word, values[0]);
        if (round_number >= 0) order_compare(values[0]);
        places_end($sformatf("round %0d", round_number));
        round_number++;
        order_reset();
        round_seen     = records_seen.size();
        round_expected = values[0];
        flush_end      = -1;
      end else if (word == "capture") begin
        fields = $sscanf(line, "%s %d", word, values[0]);
        check(order_seen() == values[0], "records before a host capture");
        strobe_capture();
      end else if (word == "host" || word == "reacq") begin
        fields = $sscanf(
            line,
            "%s %h %h %h %h %h %h %h %h %d %d",
            word,
            words[0],
            words[1],
            words[2],
            words[3],
            words[4],
            words[5],
            words[6],
            words[7],
            values[0],
            values[1]
        );
        if (fields != 11) mnm_tb_pkg::fail({"bad order line: ", line});
        if (word == "host") order_push(job_from(words), values[0], values[1]);
        else order_offer(job_from(words), values[0]);
      end else if (word == "abort") begin
        fields = $sscanf(
            line,
            "%s %d %d %d %d %d %d %d %d",
            word,
            values[0],
            values[1],
            values[2],
            values[3],
            values[4],
            values[5],
            values[6],
            values[7]
        );
        if (fields != 9) mnm_tb_pkg::fail({"bad abort line: ", line});
        order_abort(values[0] != 0, values[1] != 0, values[2] != 0, values[3], values[4], values[5],
                    values[6], values[7], 1'b0, 0, 1'b0, 1'b0, '0, -1);
      end else if (word == "timed") begin
        string push_line;
        string push_word;
        int    index;
        fields = $sscanf(
            line,
            "%s %d %d %d %d %d %d %d %d %d %d",
            word,
            values[0],
            values[1],
            values[2],
            values[3],
            values[4],
            values[5],
            values[6],
            values[7],
            values[8],
            values[9]
        );
        if (fields != 11) mnm_tb_pkg::fail({"bad timed line: ", line});
        if ($fgets(push_line, fd) == 0) mnm_tb_pkg::fail("timed step without its push");
        fields = $sscanf(
            push_line,
            "%s %h %h %h %h %h %h %h %h %d",
            push_word,
            words[0],
            words[1],
            words[2],
            words[3],
            words[4],
            words[5],
            words[6],
            words[7],
            index
        );
        if (fields != 10 || (push_word != "host" && push_word != "reacq"))
          mnm_tb_pkg::fail({"bad timed push: ", push_line});
        order_abort(values[1] != 0, values[2] != 0, values[3] != 0, values[4], values[6], values[7],
                    values[8], values[9], 1'b1, values[0], push_word == "reacq", values[5] != 0,
                    job_from(words), index);
      end else if (word == "started") begin
        fields = $sscanf(line, "%s %d %d", word, values[0], values[1]);
        order_wait_capture(values[0], values[1]);
      end else if (word == "idle") begin
        fields = $sscanf(line, "%s %d", word, values[0]);
        order_wait_idle(values[0]);
      end else begin
        mnm_tb_pkg::fail({"unknown order step: ", line});
      end
    end
    $fclose(fd);
    order_compare(order_expected.size());
    places_end($sformatf("round %0d", round_number));
    $display("%0d rounds, %0d of them with a mismatch, %0d records", round_number + 1,
             rounds_failed, records_seen.size());
    $display("%0d flushed records freed a place, queue level checked in %0d cycles, %0d of them wrong",
             places_freed, places_checked, places_wrong);
    check(places_flushes == 0 || places_freed != 0, "no flushed record seen to free a place");
    check(round_number >= 0 && records_seen.size() != 0, "order steps run");
  endtask

  // ---------------------------------------------------------------------------
  // Detection runs: snapshots swapped by backdoor, records written out
  // ---------------------------------------------------------------------------
  task automatic run_detection(input string folder, input int first, input int count);
    int fd;
    int done;
    fd = $fopen({folder, $sformatf("/records_%0d.txt", first)}, "w");
    if (fd == 0) mnm_tb_pkg::fail({"cannot write records in ", folder});
    strobe_capture();
    done = 0;
    for (int number = first; number < first + count; number++) begin
      string snap_folder;
      snap_folder = $sformatf("%s/snap_%0d", folder, number);
      read_jobs(snap_folder, 1'b0);
      wait (!status.busy && status.queue_level == 0 && corr_idle);
      $readmemh({snap_folder, "/samples.hex"}, snapshot);
      for (int index = 0; index < jobs.size(); index++) push(index);
      wait (records_seen.size() == done + jobs.size());
      for (int index = 0; index < jobs.size(); index++) begin
        $fwrite(fd, "%0d %0d", number, index);
        for (int word = 0; word < 8; word++)
        $fwrite(fd, " %08h", records_seen[done+index][32*word+:32]);
        $fwrite(fd, "\n");
      end
      $fflush(fd);
      done += jobs.size();
    end
    $fclose(fd);
    check(done != 0, "detection records written");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string detect_dir;
    int    detect_first;
    int    detect_count;
    host_job     = '0;
    host_push    = 1'b0;
    host_abort   = 1'b0;
    host_flush   = 1'b0;
    host_capture = 1'b0;
    post_job     = '0;
    snap_cfg     = '0;
    check_passes = 1'b0;
    foreach (abort_cycle[job]) abort_cycle[job] = 0;
    test = mnm_tb_pkg::test_name();
    if (!$value$plusargs("case=%s", case_name)) case_name = test;
    if (!$value$plusargs("work=%s", work_dir)) work_dir = {"build/tests/acq/", test};

    // Reset from random state
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);

    if ($value$plusargs("detect=%s", detect_dir)) begin
      if (!$value$plusargs("first=%d", detect_first)) detect_first = 0;
      if (!$value$plusargs("count=%d", detect_count)) detect_count = 1;
      run_detection(detect_dir, detect_first, detect_count);
    end else if ($test$plusargs("order")) begin
      run_order();
    end else begin
      run_case();
    end
    $display("%0d cycles", cycle);
    mnm_tb_pkg::finish();
  end

endmodule
