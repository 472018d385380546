// =============================================================================
// tb_trkeng.sv : tracking engines and code generators against the model
// =============================================================================

module tb_trkeng;

  import mnm_pkg::*;

  localparam longint unsigned SLOTS_PER_BLOCK  = 256;
  localparam longint unsigned DUMP_SPACING     = 64;
  localparam longint unsigned COMMIT_LIMIT     = 2 * 1280;
  localparam longint unsigned BOUNDARY_SLACK   = 2;
  localparam int unsigned     MAX_SAMPLE_DELAY = 8;
  localparam int unsigned     STREAM_MAX       = 1 << 20;
  localparam longint unsigned HELD_LIMIT       = 3 * 1280;
  localparam longint unsigned PROP_LIMIT       = 24 * 294 + 2;
  localparam int unsigned     ANSWER_LIMIT     = 256;

  // ---------------------------------------------------------------------------
  // Clock, reset and engine clock gates
  // ---------------------------------------------------------------------------
  logic                   core_clk = 1'b0;
  logic                   core_rst_n = 1'b1;
  logic [NUM_ENGINES-1:0] eng_clk_en;
  logic                   eng0_clk;
  logic                   eng1_clk;
  bit                     gate_enable = 1'b1;

  always #6.11 core_clk = ~core_clk;

  sample_strobe_t                      fe_trk_sample;
  logic                 [RXTIME_W-3:0] fe_trk_index;
  rxtime_t                             tbase_rxtime;
  latch_t                              tbase_trk_latch;
  commit_req_t                         host_trk_commit;
  trk_status_t                         trk_host_status;
  dump_t                               trk_loop_dump      [NUM_ENGINES];
  loop_update_t                        loop_trk_update;
  block_report_t                       trk_tbase_report   [NUM_ENGINES];
  block_mask_t                         trk_tbase_mask;
  logic                 [NUM_ENGINES-1:0] trk_pwr_eng_busy;
  mnm_trk_pkg::codegen_ctrl_t          trkeng_codegen_ctrl[NUM_ENGINES];
  mnm_trk_pkg::codegen_out_t           codegen_trkeng_out [NUM_ENGINES];
  sleep_trk_ctrl_t                     pwr_trk_sleep;
  sleep_trk_status_t                   trk_pwr_sleep;
  prop_req_t                           trk_loop_prop;
  prop_rsp_t                           loop_trk_prop;
  prop_report_t                        trk_tbase_prop;

  // Registered enable, as the power unit gives it with GATE_EN set
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      eng_clk_en <= '0;
    end else begin
      eng_clk_en <= gate_enable ? trk_pwr_eng_busy : '1;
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

  // ---------------------------------------------------------------------------
  // Engines and code generators, connected as in mnm_top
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
    .pwr_trk_sleep      (pwr_trk_sleep),
    .trk_pwr_sleep      (trk_pwr_sleep),
    .trk_loop_prop      (trk_loop_prop),
    .loop_trk_prop      (loop_trk_prop),
    .trk_tbase_prop     (trk_tbase_prop),
    .trkeng_codegen_ctrl(trkeng_codegen_ctrl),
    .codegen_trkeng_out (codegen_trkeng_out)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  string           test_name;
  string           work_dir;
  string           case_path;
  int unsigned     check_count = 0;
  int unsigned     busy_limit = 0;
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
  // A sleep moves receiver time on by jump_slots at one slot, as the power
  // unit sets it at wake.
  logic [2:0]      slot_phase;
  logic            slot_strobe;
  logic            slot_first;
  longint unsigned jump_slots = 0;
  bit              jump_done = 1'b0;

  always @(posedge core_clk or negedge core_rst_n) begin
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
        if (!slot_first) tbase_rxtime <= tbase_rxtime + 1 + rxtime_t'(jump_slots);
        if (jump_slots != 0) begin
          jump_slots = 0;
          jump_done  = 1'b1;
        end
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
  logic [3:0]          stream[STREAM_MAX];
  int unsigned         stream_length;
  int                  sample_wait;
  logic [RXTIME_W-3:0] sample_index;
  int unsigned         fixed_delay;
  bit                  random_delay;

  function automatic int unsigned next_delay();
    return random_delay ? $urandom_range(MAX_SAMPLE_DELAY, 1) : fixed_delay;
  endfunction

  // A delay of d cycles puts the sample strobe in the d-th cycle after the
  // cycle of the slot strobe.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sample_wait   <= -1;
      sample_index  <= '0;
      fe_trk_sample <= '0;
      fe_trk_index  <= '0;
    end else begin
      int unsigned delay;
      logic        emit;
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
        delay = next_delay();
        index = tbase_rxtime[RXTIME_W-1:2];
        sample_index <= index;
        if (delay == 1) emit = 1'b1;
        else sample_wait <= int'(delay) - 2;
      end
      if (emit) begin
        fe_trk_sample.valid  <= 1'b1;
        fe_trk_sample.sample <= sample_t'(index < (RXTIME_W-2)'(stream_length) ? stream[index[19:0]] : 4'h0);
        fe_trk_index         <= index;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus file
  // ---------------------------------------------------------------------------
  typedef struct {
    byte             tag;
    longint unsigned slot;
    int              channel;
    int              kind;
    longint          values[8];
  } event_t;

  event_t commit_events[$];
  event_t update_events[$];
  event_t latch_events[$];
  event_t sleep_events[$];
  longint unsigned end_slot;

  task automatic read_stimulus(input string path);
    int     fd;
    int     count;
    string  line;
    event_t item;
    fd = $fopen(path, "r");
    check(fd != 0, {"cannot open ", path});
    if (fd == 0) return;
    while ($fgets(line, fd) != 0) begin
      byte    tag;
      longint v[11];
      foreach (v[i]) v[i] = 0;
      if ($sscanf(line, "%c %d", tag, v[0]) != 2) continue;
      case (tag)
        "C": count = $sscanf(line, "%c %d %d %d %d %d %d %d %d %d %d %d", tag, v[0], v[1], v[2], v[3], v[4], v[5],
                             v[6], v[7], v[8], v[9], v[10]);
        "U": count = $sscanf(line, "%c %d %d %d %d %d %d", tag, v[0], v[1], v[2], v[3], v[4], v[5]);
        "L": count = $sscanf(line, "%c %d %d %d", tag, v[0], v[1], v[2]);
        "S": count = $sscanf(line, "%c %d %d %d %d", tag, v[0], v[1], v[2], v[3]);
        default: count = 2;
      endcase
      check(count == 12 || (tag == "U" && count == 7) || (tag == "L" && count == 4) || (tag == "S" && count == 5) ||
            tag == "E",
            {"bad stimulus line ", line});
      item.tag     = tag;
      item.slot    = v[0];
      item.channel = int'(v[1]);
      item.kind    = int'(v[2]);
      for (int i = 0; i < 8; i++) item.values[i] = v[3+i];
      case (tag)
        "C": commit_events.push_back(item);
        "U": update_events.push_back(item);
        "L": latch_events.push_back(item);
        "S": sleep_events.push_back(item);
        "E": end_slot = item.slot;
        default: check(0, {"bad stimulus line ", line});
      endcase
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Logs for the model comparison
  // ---------------------------------------------------------------------------
  int log_commits;
  int log_updates;
  int log_dumps;
  int log_reports;
  int log_masks;
  int log_busy;
  int log_sleeps;
  int log_props;
  int log_prop_reports;
  int log_prop_writes;

  function automatic int open_log(input string name);
    int fd;
    fd = $fopen({work_dir, "/", name}, "w");
    check(fd != 0, {"cannot write ", work_dir, "/", name});
    return fd;
  endfunction

  // ---------------------------------------------------------------------------
  // Commit driver
  // ---------------------------------------------------------------------------
  channel_mask_t   model_enabled = '0;
  bit              mask_seen = 1'b0;
  block_t          mask_block;
  bit              commit_outstanding = 1'b0;
  event_t          commit_current;
  longint unsigned commit_cycle;
  longint unsigned commit_slot;
  bit              commit_to_enabled;
  longint unsigned mask_cycles[longint unsigned];
  longint unsigned last_strobe_cycle = 0;
  int unsigned     commits_done = 0;

  function automatic channel_shadow_t shadow_of(input event_t item);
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
    return shadow;
  endfunction

  task automatic drive_commits();
    while (commit_events.size() != 0) begin
      event_t item;
      item = commit_events.pop_front();
      do @(posedge core_clk);
      while (now() < item.slot || commit_outstanding || trk_host_status.pending ||
             cycle < last_strobe_cycle + 2);
      host_trk_commit.valid   <= 1'b1;
      host_trk_commit.channel <= channel_t'(item.channel);
      host_trk_commit.kind    <= commit_kind_e'(item.kind);
      host_trk_commit.shadow  <= shadow_of(item);
      commit_current     = item;
      commit_outstanding = 1'b1;
      commit_cycle       = cycle + 1;
      commit_slot        = now();
      commit_to_enabled  = model_enabled[item.channel];
      @(posedge core_clk);
      host_trk_commit.valid <= 1'b0;
      last_strobe_cycle = cycle;
    end
  endtask

  // Status rules: pending from the cycle after the strobe until done, done
  // within two block periods, the block of effect next to the write.
  longint unsigned done_cycle = 0;
  bit              done_seen = 1'b0;
  bit              sleep_active = 1'b0;
  longint unsigned sleep_end_cycle = 0;

  always @(posedge core_clk) begin
    if (core_rst_n && commit_outstanding && cycle > commit_cycle) begin
      if (done_seen && cycle == done_cycle + 1) begin
        longint unsigned block;
        block = longint'(trk_host_status.commit_block);
        if (commit_current.kind == int'(COMMIT_FULL)) model_enabled[commit_current.channel] = 1'b1;
        if (commit_current.kind == int'(COMMIT_DISABLE)) model_enabled[commit_current.channel] = 1'b0;
        if (commit_to_enabled || commit_current.kind == int'(COMMIT_FULL)) begin
          check(mask_cycles.exists(block) && mask_cycles[block] + BOUNDARY_SLACK >= commit_cycle &&
                (!mask_cycles.exists(block - 1) || mask_cycles[block - 1] <= commit_cycle + BOUNDARY_SLACK),
                $sformatf("commit to channel %0d in cycle %0d took effect at block %0d, not the first to start after",
                          commit_current.channel, commit_cycle, block));
        end
        $fdisplay(log_commits, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", block, commit_current.channel,
                  commit_current.kind, commit_current.values[0], commit_current.values[1],
                  commit_current.values[2], commit_current.values[3], commit_current.values[4],
                  commit_current.values[5], commit_current.values[6], commit_current.values[7], commit_slot);
        commits_done++;
        done_seen = 1'b0;
        commit_outstanding = 1'b0;
      end else if (!done_seen) begin
        if (trk_host_status.done) begin
          done_seen  = 1'b1;
          done_cycle = cycle;
        end else begin
          check(trk_host_status.pending, $sformatf("PENDING low before DONE, commit to channel %0d",
                                                   commit_current.channel));
          if (cycle > commit_cycle + COMMIT_LIMIT && cycle > sleep_end_cycle + COMMIT_LIMIT && !sleep_active) begin
            check(0, $sformatf("commit to channel %0d not done within %0d cycles", commit_current.channel,
                               COMMIT_LIMIT));
            commit_outstanding = 1'b0;
          end
        end
      end
    end else if (core_rst_n && !commit_outstanding && cycle > last_strobe_cycle + 2) begin
      if (trk_host_status.pending) check(0, "PENDING high with no commit outstanding");
      if (trk_host_status.done) check(0, "DONE with no commit outstanding");
      if (cycle == done_cycle + 3) begin
        check(trk_host_status.enabled == model_enabled,
              $sformatf("enabled mask %06h, expected %06h", trk_host_status.enabled, model_enabled));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Loop updates, with the generation of the channel's latest report
  // ---------------------------------------------------------------------------
  logic [GEN_W-1:0] reported_generation[NUM_CHANNELS];

  task automatic drive_updates();
    while (update_events.size() != 0) begin
      event_t           item;
      logic [GEN_W-1:0] generation;
      item = update_events.pop_front();
      do @(posedge core_clk); while (now() < item.slot);
      generation = reported_generation[item.channel] - GEN_W'(item.kind);
      loop_trk_update.valid        <= 1'b1;
      loop_trk_update.channel      <= channel_t'(item.channel);
      loop_trk_update.generation   <= generation;
      loop_trk_update.target_block <= block_t'(item.values[0]);
      loop_trk_update.carr_freq    <= item.values[1][NCO_W-1:0];
      loop_trk_update.code_rate    <= item.values[2][NCO_W-1:0];
      $fdisplay(log_updates, "%0d %0d %0d %0d %0d %0d", item.channel, generation, item.values[0],
                item.values[1], item.values[2], tbase_rxtime);
      @(posedge core_clk);
      loop_trk_update.valid <= 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Latch, moved on once the previous latch block is done
  // ---------------------------------------------------------------------------
  task automatic drive_latches();
    while (latch_events.size() != 0) begin
      event_t item;
      item = latch_events.pop_front();
      do @(posedge core_clk); while (now() < item.slot);
      tbase_trk_latch.valid    <= (item.channel >= 0);
      tbase_trk_latch.block    <= item.channel < 0 ? '0 : block_t'(item.channel);
      tbase_trk_latch.position <= BLOCK_POS_W'(item.kind);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Power unit: hold, receiver time set, start and resume
  // ---------------------------------------------------------------------------
  // Last samples of blocks, to find the block whose boundary follows a hold
  longint unsigned block_end_cycle[longint unsigned];
  longint unsigned prop_answer_max = ANSWER_LIMIT;
  bit              prop_answer_fixed = 1'b0;
  int unsigned     sleep_count = 0;
  longint unsigned sleep_resume = 0;

  always @(posedge core_clk) begin
    if (core_rst_n && fe_trk_sample.valid && fe_trk_index[BLOCK_POS_W-1:0] == '1) begin
      block_end_cycle[longint'(fe_trk_index[RXTIME_W-3:BLOCK_POS_W])] = cycle;
    end
  end

  // The stop block is the first whose last sample is strobed in or after the
  // cycle before the hold is seen.
  function automatic longint unsigned expected_stop(input longint unsigned hold_cycle);
    longint unsigned best;
    bit              found;
    found = 1'b0;
    best  = 0;
    foreach (block_end_cycle[block]) begin
      if (block_end_cycle[block] + 1 >= hold_cycle && (!found || block < best)) begin
        best  = block;
        found = 1'b1;
      end
    end
    return found ? best : 0;
  endfunction

  task automatic wait_held(input longint unsigned hold_cycle, output longint unsigned stop);
    do @(posedge core_clk);
    while (!trk_pwr_sleep.held && cycle < hold_cycle + HELD_LIMIT);
    check(trk_pwr_sleep.held, $sformatf("held not raised within %0d cycles of the hold", HELD_LIMIT));
    stop = longint'(trk_pwr_sleep.stop_block);
  endtask

  // One wake: receiver time moves on by jump slots, then start with R
  task automatic wake(input longint unsigned stop, input longint unsigned jump, input longint unsigned hold_cycle,
                      input longint unsigned held_cycle, output longint unsigned resume);
    longint unsigned start_cycle;
    longint unsigned start_slot;
    longint unsigned done_at;
    jump_done  = 1'b0;
    jump_slots = jump == 0 ? 1 : jump;
    do @(posedge core_clk); while (!jump_done);
    @(posedge core_clk);
    start_slot = now();
    resume     = start_slot / SLOTS_PER_BLOCK + 8;
    pwr_trk_sleep.start        <= 1'b1;
    pwr_trk_sleep.resume_block <= block_t'(resume);
    @(posedge core_clk);
    start_cycle = cycle;
    pwr_trk_sleep.start <= 1'b0;
    do @(posedge core_clk); while (!trk_pwr_sleep.done && cycle < start_cycle + PROP_LIMIT);
    check(trk_pwr_sleep.done, $sformatf("propagation not done within %0d cycles", PROP_LIMIT));
    done_at = cycle;
    check(!mask_cycles.exists(resume), "resume block processed before propagation was done");
    pwr_trk_sleep.hold <= 1'b0;
    $fdisplay(log_sleeps, "%0d %0d %0d %0d %0d %0d %0d", stop, resume, start_slot, hold_cycle, held_cycle,
              start_cycle, done_at);
    $display("sleep %0d: stop block %0d, resume block %0d, propagation %0d cycles", sleep_count, stop, resume,
             done_at - start_cycle);
  endtask

  task automatic run_sleep(input event_t item);
    longint unsigned hold_cycle;
    longint unsigned held_cycle;
    longint unsigned stop;
    longint unsigned resume;
    prop_answer_max   = item.values[0] == 0 ? ANSWER_LIMIT : longint'(item.values[0] < 0 ? -item.values[0] :
                                                                       item.values[0]);
    prop_answer_fixed = item.values[0] < 0;
    sleep_active    = 1'b1;
    pwr_trk_sleep.hold <= 1'b1;
    @(posedge core_clk);
    hold_cycle = cycle;
    wait_held(hold_cycle, stop);
    held_cycle = cycle;
    check(stop == expected_stop(hold_cycle), $sformatf("stop block %0d, expected %0d", stop,
                                                       expected_stop(hold_cycle)));
    check(mask_cycles.exists(stop - 1) && !mask_cycles.exists(stop), $sformatf(
          "block %0d not the first block left unprocessed", stop));
    wake(stop, longint'(item.channel), hold_cycle, held_cycle, resume);
    sleep_count++;

    // A second sleep asked for before block R stops the engines at R
    if (item.kind != 0) begin
      repeat (item.kind) @(posedge core_clk);
      check(!mask_cycles.exists(resume), "resume block reached before the second hold");
      pwr_trk_sleep.hold <= 1'b1;
      @(posedge core_clk);
      hold_cycle = cycle;
      wait_held(hold_cycle, stop);
      held_cycle = cycle;
      check(stop == resume, $sformatf("second stop at block %0d, expected the resume block %0d", stop, resume));
      wake(stop, longint'(item.channel), hold_cycle, held_cycle, resume);
      sleep_count++;
    end

    sleep_resume = resume;
    do @(posedge core_clk); while (!mask_cycles.exists(resume));
    sleep_active    = 1'b0;
    sleep_end_cycle = cycle;
  endtask

  task automatic drive_sleeps();
    while (sleep_events.size() != 0) begin
      event_t item;
      item = sleep_events.pop_front();
      do @(posedge core_clk); while (now() < item.slot);
      run_sleep(item);
    end
  endtask

  // No block between a stop and its resume block is processed
  always @(posedge core_clk) begin
    if (core_rst_n && trk_tbase_mask.valid && sleep_active && trk_pwr_sleep.held) begin
      check(0, $sformatf("block %0d processed while the engines are held", trk_tbase_mask.block));
    end
  end

  // ---------------------------------------------------------------------------
  // Loop unit: propagation arithmetic of the specification, one at a time
  // ---------------------------------------------------------------------------
  // Phases advance at the request's rates. A hardware-loop channel is answered
  // with rates moved off them, standing in for its filter rates, so that the
  // context must take the answer's rates and not keep its own.
  // The answer comes 1 to prop_answer_max cycles after the request cycle, or
  // exactly prop_answer_max cycles after it when the case asks for that.
  bit              answer_busy = 1'b0;
  int unsigned     answer_wait;
  prop_rsp_t       answer;
  int unsigned     prop_count = 0;

  function automatic prop_rsp_t propagate(input prop_req_t request);
    prop_rsp_t       result;
    longint          carrier;
    longint unsigned code;
    longint unsigned carries;
    longint unsigned chips;
    carrier = longint'(request.carr_phase) + longint'(signed'(request.carr_freq)) * longint'(request.samples);
    code    = longint'(request.code_frac) + longint'(request.code_rate) * longint'(request.samples);
    carries = code >> 32;
    chips   = longint'(request.code_chip) + carries;
    result             = '0;
    result.channel     = request.channel;
    result.carr_freq   = request.carr_freq;
    result.code_rate   = request.code_rate;
    if (!request.host_loop) begin
      result.carr_freq = request.carr_freq + NCO_W'(64 * (int'(request.channel) + 1));
      result.code_rate = request.code_rate + NCO_W'(int'(request.channel) + 1);
    end
    result.carr_phase  = carrier[31:0];
    result.carr_cycles = carrier[63:32];
    result.code_frac   = code[31:0];
    result.code_chip   = CHIP_W'(chips % CHIPS_PER_CODE);
    result.chip_steps  = CHIP_W'(carries % CHIPS_PER_CODE);
    result.code_epochs = PROP_COUNT_W'(chips / CHIPS_PER_CODE);
    return result;
  endfunction

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      loop_trk_prop <= '0;
      answer_busy = 1'b0;
    end else begin
      loop_trk_prop.valid <= 1'b0;
      if (trk_loop_prop.valid) begin
        prop_req_t r;
        r = trk_loop_prop;
        check(!answer_busy, $sformatf("request for channel %0d before the previous answer", r.channel));
        answer      = propagate(r);
        answer_wait = (prop_answer_fixed ? int'(prop_answer_max) : $urandom_range(int'(prop_answer_max), 1)) - 1;
        answer_busy = answer_wait != 0;
        if (answer_wait == 0) begin
          loop_trk_prop       <= answer;
          loop_trk_prop.valid <= 1'b1;
        end
        prop_count++;
        $fdisplay(log_props, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                  r.channel,
                  r.samples, r.carr_phase, r.carr_freq, r.code_chip, r.code_frac, r.code_rate, r.start_epoch,
                  answer.carr_phase, answer.code_chip, answer.code_frac, answer.chip_steps,
                  sx(answer.carr_cycles, 32), answer.code_epochs, cycle, r.host_loop, r.generation,
                  answer.carr_freq, answer.code_rate);
      end else if (answer_busy) begin
        answer_wait--;
        if (answer_wait == 0) begin
          loop_trk_prop       <= answer;
          loop_trk_prop.valid <= 1'b1;
          answer_busy = 1'b0;
        end
      end
      if (trk_tbase_prop.valid) begin
        $fdisplay(log_prop_reports, "%0d %0d %0d %0d", trk_tbase_prop.channel, sx(trk_tbase_prop.carr_cycles, 32),
                  trk_tbase_prop.code_epochs, cycle);
      end
      if (u_trkeng.prop_arb_wr_req && u_trkeng.arb_prop_wr_grant) begin
        $fdisplay(log_prop_writes, "%0d %0d %0d", u_trkeng.prop_arb_wr_addr[CHANNEL_W-1:0],
                  u_trkeng.prop_arb_wr_addr[CHANNEL_W+:4], u_trkeng.prop_arb_wr_data);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Dumps, reports, masks and engine clock
  // ---------------------------------------------------------------------------
  longint unsigned last_dump_cycle  [NUM_ENGINES];
  longint unsigned last_report_cycle[NUM_ENGINES];
  longint unsigned window_busy[NUM_ENGINES];
  longint unsigned busy_total [NUM_ENGINES];
  longint unsigned en_total   [NUM_ENGINES];
  longint unsigned span_cycles = 0;
  int unsigned     dump_count = 0;
  int unsigned     report_count = 0;

  always @(posedge core_clk) begin
    if (core_rst_n) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        dump_t         d;
        block_report_t r;
        d = trk_loop_dump[e];
        r = trk_tbase_report[e];
        if (d.valid) begin
          check(cycle >= last_dump_cycle[e] + DUMP_SPACING,
                $sformatf("engine %0d dumps %0d cycles apart", e, cycle - last_dump_cycle[e]));
          last_dump_cycle[e] = cycle;
          dump_count++;
          $fdisplay(log_dumps, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", e, d.channel,
                    d.generation, d.block, d.position, d.host_loop, sx(32'(d.p_i), ACC_W), sx(32'(d.p_q), ACC_W), sx(32'(d.e_i), ACC_W),
                    sx(32'(d.e_q), ACC_W), sx(32'(d.l_i), ACC_W), sx(32'(d.l_q), ACC_W), sx(32'(d.ve_i), ACC_W), sx(32'(d.ve_q), ACC_W),
                    sx(32'(d.vl_i), ACC_W), sx(32'(d.vl_q), ACC_W), cycle);
        end
        if (r.valid) begin
          check(cycle >= last_report_cycle[e] + DUMP_SPACING,
                $sformatf("engine %0d reports %0d cycles apart", e, cycle - last_report_cycle[e]));
          check(mask_seen && r.block == mask_block,
                $sformatf("report of block %0d while block %0d is processed", r.block, mask_block));
          last_report_cycle[e] = cycle;
          reported_generation[r.channel] = r.generation;
          report_count++;
          $fdisplay(log_reports, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", e, r.block,
                    r.channel, r.generation, r.restart, sx(32'(r.wraps), 8), r.epoch, r.latch, sx(32'(r.wraps_after), 8),
                    r.epoch_after, r.latch_carr_phase, r.latch_chip, r.latch_code_frac, r.latch_carr_freq, cycle);
        end
      end

      if (trk_tbase_mask.valid) begin
        if (mask_seen) $fdisplay(log_busy, "%0d %0d %0d", mask_block, window_busy[0], window_busy[1]);
        $fdisplay(log_masks, "%0d %0d %0d", trk_tbase_mask.block, trk_tbase_mask.channels, cycle);
        mask_cycles[longint'(trk_tbase_mask.block)] = cycle;
        mask_seen  = 1'b1;
        mask_block = trk_tbase_mask.block;
        foreach (window_busy[e]) window_busy[e] = 0;
      end
      if (mask_seen) begin
        for (int e = 0; e < NUM_ENGINES; e++) window_busy[e] += trk_pwr_eng_busy[e];
      end
      if (mask_seen && commit_events.size() == 0 && !commit_outstanding) begin
        span_cycles++;
        for (int e = 0; e < NUM_ENGINES; e++) begin
          busy_total[e] += trk_pwr_eng_busy[e];
          en_total[e]   += eng_clk_en[e];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  task automatic run_model(input string arguments, input string what);
    int status;
    status = $system({"python3 dv/tb/trkeng/trk_case.py ", arguments});
    check(status == 0, $sformatf("%s failed with status %0d", what, status));
  endtask

  task automatic close_logs();
    $fclose(log_commits);
    $fclose(log_updates);
    $fclose(log_dumps);
    $fclose(log_reports);
    $fclose(log_masks);
    $fclose(log_busy);
    $fclose(log_sleeps);
    $fclose(log_props);
    $fclose(log_prop_reports);
    $fclose(log_prop_writes);
  endtask

  // Stimulus queues, logs and testbench state for a run from time 0
  task automatic start_run();
    commit_events.delete();
    update_events.delete();
    latch_events.delete();
    sleep_events.delete();
    read_stimulus({work_dir, "/stimulus.txt"});
    log_commits = open_log("commits.log");
    log_updates = open_log("updates.log");
    log_dumps   = open_log("dumps.log");
    log_reports = open_log("reports.log");
    log_masks   = open_log("masks.log");
    log_busy    = open_log("busy.log");
    log_sleeps       = open_log("sleeps.log");
    log_props        = open_log("props.log");
    log_prop_reports = open_log("prop_reports.log");
    log_prop_writes  = open_log("prop_writes.log");
    host_trk_commit    = '0;
    loop_trk_update    = '0;
    tbase_trk_latch    = '0;
    pwr_trk_sleep      = '0;
    sleep_active       = 1'b0;
    answer_busy        = 1'b0;
    model_enabled      = '0;
    commit_outstanding = 1'b0;
    done_seen          = 1'b0;
    mask_seen          = 1'b0;
    last_strobe_cycle  = cycle;
    span_cycles        = 0;
    dump_count         = 0;
    report_count       = 0;
    commits_done       = 0;
    mask_cycles.delete();
    block_end_cycle.delete();
    foreach (reported_generation[i]) reported_generation[i] = '0;
    foreach (last_dump_cycle[e]) begin
      last_dump_cycle[e]   = 0;
      last_report_cycle[e] = 0;
      window_busy[e]       = 0;
      busy_total[e]        = 0;
      en_total[e]          = 0;
    end
  endtask

  initial begin
    int              fd;
    int              gate_value;
    longint unsigned reset_slot;
    test_name = mnm_tb_pkg::test_name();
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 0;
    if (!$value$plusargs("case=%s", case_path)) case_path = {"dv/tests/cases/", test_name, ".txt"};
    if (!$value$plusargs("work=%s", work_dir)) work_dir = {"build/tests/trk/", test_name};
    if ($value$plusargs("gate=%d", gate_value)) gate_enable = (gate_value != 0);
    if (!$value$plusargs("busy_limit=%d", busy_limit)) busy_limit = 0;
    random_delay = !$value$plusargs("sample_delay=%d", fixed_delay);
    if (max_cycles == 0) mnm_tb_pkg::fail("no cycle budget, run with +max_cycles=<n>");

    // Stimulus from the model
    // +reuse keeps the stimulus already in the work folder
    void'($system({"mkdir -p ", work_dir, " && rm -f ", work_dir, "/*.log"}));
    if (!$test$plusargs("reuse")) begin
      run_model({"engine-prep --case ", case_path, " --out ", work_dir}, "stimulus preparation");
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
    start_run();

    // Reset falls after time 0 so that random state sees an edge
    #1;
    core_rst_n = 1'b0;
    repeat (4) @(posedge core_clk);
    core_rst_n <= 1'b1;

    fork
      drive_commits();
      drive_updates();
      drive_latches();
      drive_sleeps();
    join_none

    // Core reset in mid-traffic, then the whole stimulus again from time 0
    if ($value$plusargs("reset_at=%d", reset_slot)) begin
      do @(posedge core_clk); while (now() < reset_slot);
      disable fork;
      #3.7;
      core_rst_n = 1'b0;
      host_trk_commit.valid = 1'b0;
      loop_trk_update.valid = 1'b0;
      pwr_trk_sleep         = '0;
      jump_slots            = 0;
      repeat (3) begin
        @(posedge core_clk);
        check(!trk_host_status.pending && !trk_tbase_mask.valid && !trk_loop_dump[0].valid &&
              !trk_loop_dump[1].valid && !trk_tbase_report[0].valid && !trk_tbase_report[1].valid,
              "engine output active in reset");
      end
      core_rst_n <= 1'b1;
      close_logs();
      start_run();
      repeat (2) @(posedge core_clk);
      check(trk_host_status.enabled == '0, $sformatf("channels %06h enabled after reset",
                                                     trk_host_status.enabled));
      fork
        drive_commits();
        drive_updates();
        drive_latches();
        drive_sleeps();
      join_none
    end

    do @(posedge core_clk); while (now() < end_slot);
    check(commit_events.size() == 0 && !commit_outstanding, "commits left unissued at the end of the run");
    check(update_events.size() == 0, "loop updates left unissued at the end of the run");
    check(sleep_events.size() == 0 && !sleep_active, "sleeps left unfinished at the end of the run");
    check(dump_count > 0, "no dump seen");
    check(report_count > 0, "no block report seen");

    // Engine clock after the last commit
    check(span_cycles > 0, "no cycles after the last commit");
    foreach (busy_total[e]) begin
      real fraction;
      fraction = 100.0 * en_total[e] / (span_cycles == 0 ? 1 : span_cycles);
      $display("figure: %s engine %0d busy %.1f %% and clock enabled %.1f %% of %0d cycles", test_name, e,
               100.0 * busy_total[e] / (span_cycles == 0 ? 1 : span_cycles), fraction, span_cycles);
      if (busy_limit != 0) begin
        check(fraction <= busy_limit, $sformatf("engine %0d clock enabled %.1f %%, limit %0d %%", e, fraction,
                                                busy_limit));
      end
    end
    close_logs();
    run_model({"engine-check --dir ", work_dir}, "comparison with the model");

    if (check_count == 0) mnm_tb_pkg::fail("no check ran");
    $display("checks: %0d, commits %0d, dumps %0d, reports %0d, sleeps %0d, propagations %0d", check_count,
             commits_done, dump_count, report_count, sleep_count, prop_count);
    mnm_tb_pkg::finish();
  end

endmodule
