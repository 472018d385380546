// =============================================================================
// tb_trk_path.sv : engines and hardware loops closed, against the model
// =============================================================================

module tb_trk_path;

  import mnm_pkg::*;

  localparam longint unsigned COMMIT_LIMIT    = 2 * 1280;
  localparam longint unsigned STATUS_DELAY    = 640;
  localparam int unsigned     HOST_LATENCY    = 48;
  localparam int unsigned     SAMPLE_DELAY    = 8;
  localparam int unsigned     STREAM_MAX      = 1 << 23;

  // ---------------------------------------------------------------------------
  // Clock, reset and clock gates
  // ---------------------------------------------------------------------------
  logic                   core_clk = 1'b0;
  logic                   core_rst_n = 1'b1;
  logic [NUM_ENGINES-1:0] eng_clk_en;
  logic                   loop_clk_en;
  logic                   eng0_clk;
  logic                   eng1_clk;
  logic                   loop_clk;
  bit                     gate_enable = 1'b1;

  always #6.11 core_clk = ~core_clk;

  sample_strobe_t                         fe_trk_sample;
  logic           [RXTIME_W-3:0]          fe_trk_index;
  rxtime_t                                tbase_rxtime;
  latch_t                                 tbase_trk_latch;
  commit_req_t                            host_trk_commit;
  trk_status_t                            trk_host_status;
  dump_t                                  trk_loop_dump      [NUM_ENGINES];
  loop_update_t                           loop_trk_update;
  block_report_t                          trk_tbase_report   [NUM_ENGINES];
  block_mask_t                            trk_tbase_mask;
  logic           [NUM_ENGINES-1:0]       trk_pwr_eng_busy;
  mnm_trk_pkg::codegen_ctrl_t             trkeng_codegen_ctrl[NUM_ENGINES];
  mnm_trk_pkg::codegen_out_t              codegen_trkeng_out [NUM_ENGINES];

  loop_cfg_t                              host_loop_cfg;
  loop_result_t                           loop_post_result;
  bit_state_t                             post_loop_bits;
  loop_status_t                           loop_status;
  logic                                   loop_pwr_busy;
  record_req_t                            loop_host_record;
  logic                                   host_loop_record_ready;
  record_req_t                            post_host_record;
  logic                                   host_post_record_ready;
  acq_job_req_t                           post_acq_job;
  logic                                   acq_post_job_ready;
  post_cfg_t                              host_post_cfg;
  channel_mask_t                          post_tbase_sync;
  post_status_t                           post_host_status;
  prop_req_t                              trk_loop_prop = '0;
  prop_rsp_t                              loop_trk_prop;
  prop_post_t                             loop_post_prop;
  logic                                   post_loop_prop_done;
  logic                                   post_loop_idle;
  logic                                   post_loop_partial_done;
  logic                                   loop_post_drained;
  sleep_trk_status_t                      trk_pwr_sleep;
  logic                                   loop_pwr_idle;

  // Registered enables, as the power unit gives them with GATE_EN set
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      eng_clk_en  <= '0;
      loop_clk_en <= 1'b0;
    end else begin
      eng_clk_en  <= gate_enable ? trk_pwr_eng_busy : '1;
      loop_clk_en <= gate_enable ? loop_pwr_busy : 1'b1;
    end
  end

  mnm_clk_gate u_eng0_clk_gate (
    .clk      (core_clk),
    .clk_en   (eng_clk_en[0]),
    .test_en  (1'b0),
    .clk_gated(eng0_clk)
  );

  mnm_clk_gate u_eng1_clk_gate (
    .clk      (core_clk),
    .clk_en   (eng_clk_en[1]),
    .test_en  (1'b0),
    .clk_gated(eng1_clk)
  );

  mnm_clk_gate u_loop_clk_gate (
    .clk      (core_clk),
    .clk_en   (loop_clk_en),
    .test_en  (1'b0),
    .clk_gated(loop_clk)
  );

  // ---------------------------------------------------------------------------
  // Engines, code generators and loops, connected as in mnm_top
  // ---------------------------------------------------------------------------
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

  mnm_trkeng u_trkeng (
    .core_clk           (core_clk),
    .eng0_clk           (eng0_clk),
    .eng1_clk           (eng1_clk),
    .core_rst_n         (core_rst_n),
    .fe_trk_sample      (fe_trk_sample),
    .fe_trk_index       (fe_trk_index),
    .tbase_rxtime       (tbase_rxtime),
    .tbase_trk_latch    (tbase_trk_latch),
    .host_trk_commit    (host_trk_commit),
    .trk_host_status    (trk_host_status),
    .trk_loop_dump      (trk_loop_dump),
    .loop_trk_update    (loop_trk_update),
    .trk_tbase_report   (trk_tbase_report),
    .trk_tbase_mask     (trk_tbase_mask),
    .trk_pwr_eng_busy   (trk_pwr_eng_busy),
    .pwr_trk_sleep      ('0),
    .trk_pwr_sleep      (trk_pwr_sleep),
    .trk_loop_prop      (),
    .loop_trk_prop      ('0),
    .trk_tbase_prop     (),
    .trkeng_codegen_ctrl(trkeng_codegen_ctrl),
    .codegen_trkeng_out (codegen_trkeng_out)
  );

  mnm_loop u_loop (
    .core_clk              (core_clk),
    .loop_clk              (loop_clk),
    .core_rst_n            (core_rst_n),
    .trk_loop_dump         (trk_loop_dump),
    .trk_loop_mask         (trk_tbase_mask),
    .loop_trk_update       (loop_trk_update),
    .host_loop_cfg         (host_loop_cfg),
    .loop_post_result      (loop_post_result),
    .post_loop_bits        (post_loop_bits),
    .loop_status           (loop_status),
    .loop_pwr_busy         (loop_pwr_busy),
    .loop_host_record      (loop_host_record),
    .host_loop_record_ready(host_loop_record_ready),
    .trk_loop_prop         (trk_loop_prop),
    .loop_trk_prop         (loop_trk_prop),
    .loop_post_prop        (loop_post_prop),
    .post_loop_prop_done   (post_loop_prop_done),
    .post_loop_idle        (post_loop_idle),
    .post_loop_partial_done(post_loop_partial_done),
    .trk_pwr_sleep         (trk_pwr_sleep),
    .loop_post_drained     (loop_post_drained),
    .loop_pwr_idle         (loop_pwr_idle)
  );

  mnm_loop_post u_loop_post (
    .core_clk              (core_clk),
    .core_rst_n            (core_rst_n),
    .loop_post_result      (loop_post_result),
    .post_loop_bits        (post_loop_bits),
    .trk_post_mask         (trk_tbase_mask),
    .post_tbase_sync       (post_tbase_sync),
    .host_trk_commit       (host_trk_commit),
    .host_post_cfg         (host_post_cfg),
    .post_host_status      (post_host_status),
    .post_host_record      (post_host_record),
    .host_post_record_ready(host_post_record_ready),
    .post_acq_job          (post_acq_job),
    .acq_post_job_ready    (acq_post_job_ready),
    .loop_post_prop        (loop_post_prop),
    .post_loop_prop_done   (post_loop_prop_done),
    .trk_pwr_sleep         (trk_pwr_sleep),
    .loop_post_drained     (loop_post_drained),
    .post_loop_idle        (post_loop_idle),
    .post_loop_partial_done(post_loop_partial_done)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  string           test_name;
  string           work_dir;
  string           case_path;
  int unsigned     check_count = 0;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 0;

  // Sign-extend a field. Verilator prints $signed() of a struct member wrongly.
  function automatic int sx(input logic [31:0] value, input int bits);
    return int'(value << (32 - bits)) >>> (32 - bits);
  endfunction

  function automatic void check(input bit condition, input string message);
    check_count++;
    if (!condition) mnm_tb_pkg::error(message);
  endfunction

  always @(posedge core_clk) begin
    cycle <= cycle + 1;
    if (max_cycles != 0 && cycle >= max_cycles) begin
      mnm_tb_pkg::fail($sformatf("cycle budget of %0d exhausted", max_cycles));
    end
  end

  // ---------------------------------------------------------------------------
  // Receiver time
  // ---------------------------------------------------------------------------
  // Slot 0 is strobed in the first cycle after reset, then every five cycles.
  logic [2:0] slot_phase;
  logic       slot_strobe;
  logic       slot_first;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      slot_phase   <= 3'd4;
      slot_first   <= 1'b1;
      slot_strobe  <= 1'b0;
      tbase_rxtime <= '0;
    end else begin
      slot_strobe <= (slot_phase == 3'd4);
      if (slot_phase == 3'd4) begin
        slot_phase <= 3'd0;
        slot_first <= 1'b0;
        if (!slot_first) tbase_rxtime <= tbase_rxtime + 1;
      end else begin
        slot_phase <= slot_phase + 1;
      end
    end
  end

  function automatic longint unsigned now();
    return longint'(tbase_rxtime);
  endfunction

  // ---------------------------------------------------------------------------
  // Tracking samples, 1 to 8 cycles after the strobe of slot 4n+3
  // ---------------------------------------------------------------------------
  logic [3:0]          stream      [STREAM_MAX];
  int unsigned         stream_length;
  int                  sample_wait;
  logic [RXTIME_W-3:0] sample_index;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sample_wait   <= -1;
      sample_index  <= '0;
      fe_trk_sample <= '0;
      fe_trk_index  <= '0;
    end else begin
      int unsigned         delay;
      logic                emit;
      logic [RXTIME_W-3:0] index;
      emit  = 1'b0;
      index = sample_index;
      fe_trk_sample.valid <= 1'b0;
      if (sample_wait == 0) begin
        emit        = 1'b1;
        sample_wait <= -1;
      end else if (sample_wait > 0) begin
        sample_wait <= sample_wait - 1;
      end
      if (slot_strobe && tbase_rxtime[1:0] == 2'd3) begin
        delay = $urandom_range(SAMPLE_DELAY, 1);
        index = tbase_rxtime[RXTIME_W-1:2];
        sample_index <= index;
        if (delay == 1) emit = 1'b1;
        else sample_wait <= int'(delay) - 2;
      end
      if (emit) begin
        fe_trk_sample.valid  <= 1'b1;
        fe_trk_sample.sample <= sample_t'(index < (RXTIME_W-2)'(stream_length) ? stream[index[22:0]] : 4'h0);
        fe_trk_index         <= index;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus file
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned slot;
    int              channel;
    int              kind;
    longint          values[8];
    longint          write_cycle;
  } commit_event_t;

  commit_event_t   commit_events[$];
  commit_event_t   latch_events[$];
  longint unsigned end_slot;
  logic [31:0]     loop_registers[int unsigned];
  int unsigned     record_ready_percent = 100;

  task automatic read_stimulus(input string path);
    int    fd;
    string line;
    fd = $fopen(path, "r");
    check(fd != 0, {"cannot open ", path});
    if (fd == 0) return;
    while ($fgets(line, fd) != 0) begin
      byte           tag;
      longint        v[12];
      int            count;
      commit_event_t item;
      foreach (v[i]) v[i] = 0;
      if ($sscanf(line, "%c %d", tag, v[0]) != 2) continue;
      case (tag)
        "R": count = $sscanf(line, "%c %d %d", tag, v[0], v[1]);
        "K": count = $sscanf(line, "%c %d", tag, v[0]);
        "L": count = $sscanf(line, "%c %d %d %d", tag, v[0], v[1], v[2]);
        "C": count = $sscanf(line, "%c %d %d %d %d %d %d %d %d %d %d %d %d", tag, v[0], v[1], v[2], v[3], v[4],
                             v[5], v[6], v[7], v[8], v[9], v[10], v[11]);
        default: count = 2;
      endcase
      case (tag)
        "R": begin
          check(count == 3, {"bad register line ", line});
          loop_registers[int'(v[0])] = v[1][31:0];
        end
        "K": begin
          check(count == 2, {"bad sink line ", line});
          record_ready_percent = int'(v[0]);
        end
        "C": begin
          check(count == 13, {"bad commit line ", line});
          item.slot        = v[0];
          item.channel     = int'(v[1]);
          item.kind        = int'(v[2]);
          item.write_cycle = v[11];
          for (int i = 0; i < 8; i++) item.values[i] = v[3+i];
          commit_events.push_back(item);
        end
        "L": begin
          check(count == 4, {"bad latch line ", line});
          item.slot    = v[0];
          item.channel = int'(v[1]);
          item.kind    = int'(v[2]);
          latch_events.push_back(item);
        end
        "E": end_slot = v[0];
        default: check(0, {"bad stimulus line ", line});
      endcase
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Loop registers
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] register(input int unsigned offset);
    check(loop_registers.exists(offset), $sformatf("register 0x%03h missing from the stimulus", offset));
    return loop_registers.exists(offset) ? loop_registers[offset] : '0;
  endfunction

  function automatic loop_coef_t coefficient(input int unsigned offset);
    logic [31:0] value;
    value = register(offset);
    return '{shift: value[20:16], mantissa: value[15:0]};
  endfunction

  function automatic loop_cfg_t loop_config();
    loop_cfg_t   cfg;
    logic [31:0] control;
    logic [31:0] phase_threshold;
    logic [31:0] code_threshold;
    control             = register(12'h400);
    phase_threshold     = register(12'h424);
    code_threshold      = register(12'h428);
    cfg.fll_enable      = control[0];
    cfg.dll_order2      = control[1];
    cfg.bit_update      = control[2];
    cfg.lock_shift      = control[11:8];
    cfg.cn0_log         = control[19:16];
    cfg.pll_k1          = coefficient(12'h404);
    cfg.pll_k2          = coefficient(12'h408);
    cfg.pll_k3          = coefficient(12'h40C);
    cfg.fll_k1          = coefficient(12'h410);
    cfg.fll_k2          = coefficient(12'h414);
    cfg.dll_k1          = coefficient(12'h418);
    cfg.dll_k2          = coefficient(12'h41C);
    cfg.code_aid        = coefficient(12'h420);
    cfg.phase_lock_on   = phase_threshold[7:0];
    cfg.phase_lock_off  = phase_threshold[23:16];
    cfg.code_lock_on    = code_threshold[11:0];
    cfg.code_lock_off   = code_threshold[27:16];
    cfg.pll_bit_k1      = coefficient(12'h42C);
    cfg.pll_bit_k2      = coefficient(12'h430);
    cfg.pll_bit_k3      = coefficient(12'h434);
    cfg.fll_bit_k1      = coefficient(12'h438);
    cfg.fll_bit_k2      = coefficient(12'h43C);
    return cfg;
  endfunction

  function automatic post_cfg_t post_config();
    post_cfg_t   cfg;
    logic [31:0] bit_sync;
    logic [31:0] loss;
    logic [31:0] segment;
    logic [31:0] control;
    logic [31:0] threshold;
    bit_sync                     = register(12'h440);
    loss                         = register(12'h444);
    segment                      = register(12'h450);
    control                      = register(12'h454);
    threshold                    = register(12'h458);
    cfg                          = '0;
    cfg.bsync_count              = bit_sync[5:0];
    cfg.bsync_margin             = bit_sync[13:8];
    cfg.bsync_plock_req          = bit_sync[16];
    cfg.loss_cn0_min             = loss[15:0];
    cfg.loss_count               = loss[31:16];
    cfg.reacq_step               = register(12'h448);
    cfg.reacq_bins               = register(12'h44C) & 32'hFF;
    cfg.reacq_segment_length     = segment[14:0];
    cfg.reacq_segment_count      = segment[23:16];
    cfg.reacq_energy_shift       = control[11:8];
    cfg.reacq_checkpoint         = control[23:16];
    cfg.reacq_threshold_coarse   = threshold[15:0];
    cfg.reacq_threshold_fine     = threshold[31:16];
    return cfg;
  endfunction

  // ---------------------------------------------------------------------------
  // Logs for the model comparison
  // ---------------------------------------------------------------------------
  int log_commits;
  int log_dumps;
  int log_updates;
  int log_records;
  int log_status;
  int log_jobs;
  int log_latches;

  function automatic int open_log(input string name);
    int fd;
    fd = $fopen({work_dir, "/", name}, "w");
    check(fd != 0, {"cannot write ", work_dir, "/", name});
    return fd;
  endfunction

  // ---------------------------------------------------------------------------
  // Commit driver
  // ---------------------------------------------------------------------------
  bit              commit_outstanding = 1'b0;
  commit_event_t   commit_current;
  longint unsigned commit_cycle;
  longint unsigned last_strobe_cycle = 0;
  int unsigned     commits_done = 0;
  longint unsigned done_cycle = 0;
  bit              done_seen = 1'b0;
  bit              slot_first_seen = 1'b0;

  function automatic channel_shadow_t shadow_of(input commit_event_t item);
    channel_shadow_t shadow;
    shadow.g2_init           = item.values[0][CHIP_W-1:0];
    shadow.code_chip         = item.values[1][CHIP_W-1:0];
    shadow.code_frac         = item.values[2][NCO_W-1:0];
    shadow.code_rate         = item.values[3][NCO_W-1:0];
    shadow.carr_phase        = item.values[4][NCO_W-1:0];
    shadow.carr_freq         = item.values[5][NCO_W-1:0];
    shadow.early_offset      = item.values[6][7:0];
    shadow.very_early_offset = item.values[6][16+:SPACING_W];
    shadow.host_loop         = item.values[7][0];
    shadow.sbas              = item.values[7][1];
    shadow.reacq_enable      = item.values[7][2];
    return shadow;
  endfunction

  // Cycles from the strobe of slot 0, as the model counts them
  longint unsigned slot_zero_cycle = 0;
  longint unsigned commit_seen_cycle = 0;

  always @(posedge core_clk) begin
    if (core_rst_n && slot_strobe && slot_first_seen == 1'b0) begin
      slot_zero_cycle <= cycle;
      slot_first_seen <= 1'b1;
    end
    if (core_rst_n && host_trk_commit.valid) commit_seen_cycle <= cycle - slot_zero_cycle;
  end

  // One commit at a time, as the host does, once the previous one is done.
  // A commit with a commit cycle (not -1) is held to that cycle.
  task automatic drive_commits();
    while (commit_events.size() != 0) begin
      commit_event_t item;
      item = commit_events.pop_front();
      do @(posedge core_clk);
      while (now() < item.slot || commit_outstanding || trk_host_status.pending || cycle < last_strobe_cycle + 2 ||
             (item.write_cycle >= 0 && longint'(cycle + 1 - slot_zero_cycle) < item.write_cycle));
      host_trk_commit.valid   <= 1'b1;
      host_trk_commit.channel <= channel_t'(item.channel);
      host_trk_commit.kind    <= commit_kind_e'(item.kind);
      host_trk_commit.shadow  <= shadow_of(item);
      commit_current     = item;
      commit_outstanding = 1'b1;
      commit_cycle       = cycle + 1;
      @(posedge core_clk);
      host_trk_commit.valid <= 1'b0;
      last_strobe_cycle = cycle;
    end
  endtask

  always @(posedge core_clk) begin
    if (core_rst_n && commit_outstanding && cycle > commit_cycle) begin
      if (done_seen && cycle == done_cycle + 1) begin
        $fdisplay(log_commits, "%0d %0d %0d %0d", trk_host_status.commit_block, commit_current.channel,
                  commit_current.kind, commit_seen_cycle);
        commits_done++;
        done_seen          = 1'b0;
        commit_outstanding = 1'b0;
      end else if (!done_seen) begin
        if (trk_host_status.done) begin
          done_seen  = 1'b1;
          done_cycle = cycle;
        end else if (cycle > commit_cycle + COMMIT_LIMIT) begin
          check(0, $sformatf("commit to channel %0d not done within %0d cycles", commit_current.channel,
                             COMMIT_LIMIT));
          commit_outstanding = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Latch at update target blocks, moved on three blocks after each
  // ---------------------------------------------------------------------------
  task automatic drive_latches();
    while (latch_events.size() != 0) begin
      commit_event_t item;
      item = latch_events.pop_front();
      do @(posedge core_clk); while (now() < item.slot);
      tbase_trk_latch.valid    <= (item.channel >= 0);
      tbase_trk_latch.block    <= item.channel < 0 ? '0 : block_t'(item.channel);
      tbase_trk_latch.position <= BLOCK_POS_W'(item.kind);
    end
  endtask

  always @(posedge core_clk) begin
    if (core_rst_n) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        block_report_t r;
        r = trk_tbase_report[e];
        if (r.valid && r.latch) begin
          $fdisplay(log_latches, "%0d %0d %0d %0d %0d %0d %0d %0d", r.block, r.channel, r.generation,
                    r.latch_carr_phase, r.latch_chip, r.latch_code_frac, r.latch_carr_freq, cycle);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record and job sinks
  // ---------------------------------------------------------------------------
  assign acq_post_job_ready = core_rst_n;

  // Ready is drawn each cycle, and forced once a record has waited
  // HOST_LATENCY - 1 cycles, as the host promises.
  int unsigned     record_wait[2];
  record_req_t     record_held[2];
  int unsigned     record_count = 0;
  int unsigned     job_count = 0;

  function automatic bit draw(input int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      host_loop_record_ready <= 1'b0;
      host_post_record_ready <= 1'b0;
    end else begin
      host_loop_record_ready <= draw(record_ready_percent) || record_wait[0] >= HOST_LATENCY - 2;
      host_post_record_ready <= draw(record_ready_percent) || record_wait[1] >= HOST_LATENCY - 2;
    end
  end

  task automatic take_record(input int source, input record_req_t request, input logic ready);
    if (!request.valid) begin
      record_wait[source] = 0;
      return;
    end
    if (record_wait[source] != 0) begin
      check(request == record_held[source], $sformatf("record of source %0d changed while waiting", source));
    end
    if (ready) begin
      $fwrite(log_records, "%0d %0d", source, request.ring);
      for (int word = 0; word < RECORD_WORDS; word++) begin
        $fwrite(log_records, " %0d", request.record[32*word+:32]);
      end
      $fdisplay(log_records, " %0d", cycle);
      record_count++;
      record_wait[source] = 0;
    end else begin
      record_held[source] = request;
      record_wait[source]++;
    end
  endtask

  always @(posedge core_clk) begin
    if (core_rst_n) begin
      take_record(0, loop_host_record, host_loop_record_ready);
      take_record(1, post_host_record, host_post_record_ready);
      // The queue has room for every offer, so each one is taken
      if (post_acq_job.valid) begin
        acq_job_t job;
        job = post_acq_job.job;
        $fdisplay(log_jobs, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", job.bin_count,
                  job.checkpoint_spacing, job.doppler_centre, job.doppler_step, job.energy_shift, job.fresh_capture,
                  job.g2_init, job.mode, job.segment_count, job.segment_length, job.tag, job.threshold_coarse,
                  job.threshold_fine, cycle);
        job_count++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Dumps, updates and loop status
  // ---------------------------------------------------------------------------
  bit              mask_seen = 1'b0;
  block_t          mask_block;
  longint unsigned mask_cycle;
  int unsigned     dump_count = 0;
  int unsigned     update_count = 0;
  int unsigned     status_count = 0;

  always @(posedge core_clk) begin
    if (core_rst_n) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        dump_t d;
        d = trk_loop_dump[e];
        if (d.valid) begin
          dump_count++;
          $fdisplay(log_dumps, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                    e, d.channel, d.generation, d.block, d.position, d.host_loop, d.sbas, d.reacq_enable,
                    d.carr_freq, d.code_rate, sx(32'(d.p_i), ACC_W), sx(32'(d.p_q), ACC_W),
                    sx(32'(d.e_i), ACC_W), sx(32'(d.e_q), ACC_W), sx(32'(d.l_i), ACC_W), sx(32'(d.l_q), ACC_W),
                    sx(32'(d.ve_i), ACC_W), sx(32'(d.ve_q), ACC_W), sx(32'(d.vl_i), ACC_W),
                    sx(32'(d.vl_q), ACC_W), cycle);
        end
      end

      // The block being processed when the update arrives
      if (loop_trk_update.valid) begin
        update_count++;
        $fdisplay(log_updates, "%0d %0d %0d %0d %0d %0d %0d", loop_trk_update.channel, loop_trk_update.generation,
                  loop_trk_update.target_block, loop_trk_update.carr_freq, loop_trk_update.code_rate,
                  mask_seen ? longint'(mask_block) : -1, cycle);
      end

      if (trk_tbase_mask.valid) begin
        mask_seen  = 1'b1;
        mask_block = trk_tbase_mask.block;
        mask_cycle = cycle;
      end

      // Status half a block after the start of processing
      if (mask_seen && cycle == mask_cycle + STATUS_DELAY) begin
        status_count++;
        $fwrite(log_status, "%0d %0d %0d", mask_block, loop_status.phase_lock, loop_status.code_lock);
        for (int c = 0; c < NUM_CHANNELS; c++) $fwrite(log_status, " %0d", loop_status.cn0[c]);
        $fdisplay(log_status, "");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  task automatic run_model(input string arguments, input string what);
    int status;
    status = $system({"python3 dv/tb/trk_path/trk_path_case.py ", arguments});
    check(status == 0, $sformatf("%s failed with status %0d", what, status));
  endtask

  initial begin
    int fd;
    int gate_value;
    test_name = mnm_tb_pkg::test_name();
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 0;
    if (!$value$plusargs("case=%s", case_path)) case_path = {"dv/tests/cases/", test_name, ".txt"};
    if (!$value$plusargs("work=%s", work_dir)) work_dir = {"build/tests/trk_path/", test_name};
    if ($value$plusargs("gate=%d", gate_value)) gate_enable = (gate_value != 0);
    if (max_cycles == 0) mnm_tb_pkg::fail("no cycle budget, run with +max_cycles=<n>");

    // Stimulus and expected values from the model. +reuse keeps the
    // files already in the work folder.
    void'($system({"mkdir -p ", work_dir, " && rm -f ", work_dir, "/*.log"}));
    if (!$test$plusargs("reuse")) begin
      run_model({"prep --case ", case_path, " --out ", work_dir}, "stimulus preparation");
    end
    $readmemh({work_dir, "/tracking.hex"}, stream);
    fd = $fopen({work_dir, "/tracking.hex"}, "r");
    stream_length = 0;
    if (fd != 0) begin
      string line;
      while ($fgets(line, fd) != 0) stream_length++;
      $fclose(fd);
    end
    check(stream_length > 0 && stream_length <= STREAM_MAX, $sformatf("stream of %0d samples", stream_length));
    read_stimulus({work_dir, "/stimulus.txt"});
    log_commits = open_log("commits.log");
    log_dumps   = open_log("dumps.log");
    log_updates = open_log("updates.log");
    log_records = open_log("records.log");
    log_status  = open_log("status.log");
    log_jobs    = open_log("jobs.log");
    log_latches = open_log("latches.log");

    host_trk_commit = '0;
    tbase_trk_latch = '0;
    host_loop_cfg   = loop_config();
    host_post_cfg   = post_config();
    foreach (record_wait[s]) record_wait[s] = 0;

    // Reset falls after time 0 so that random state sees an edge
    #1;
    core_rst_n = 1'b0;
    repeat (4) @(posedge core_clk);
    core_rst_n <= 1'b1;

    fork
      drive_commits();
      drive_latches();
    join_none

    do @(posedge core_clk); while (now() < end_slot);
    check(commit_events.size() == 0 && !commit_outstanding, "commits left unissued at the end of the run");
    check(dump_count > 0, "no dump seen");
    $fclose(log_commits);
    $fclose(log_dumps);
    $fclose(log_updates);
    $fclose(log_records);
    $fclose(log_status);
    $fclose(log_jobs);
    $fclose(log_latches);
    run_model({"check --dir ", work_dir}, "comparison with the model");

    if (check_count == 0) mnm_tb_pkg::fail("no check ran");
    $display("checks: %0d, commits %0d, dumps %0d, updates %0d, records %0d, jobs %0d, status samples %0d",
             check_count, commits_done, dump_count, update_count, record_count, job_count, status_count);
    mnm_tb_pkg::finish();
  end

endmodule
