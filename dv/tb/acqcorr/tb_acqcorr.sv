// =============================================================================
// tb_acqcorr.sv : pass, replay and drain tests of mnm_acqcorr
// =============================================================================

module tb_acqcorr #(
    parameter int unsigned LANES = mnm_pkg::ACQ_LANES
);
  import mnm_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned SETTLE_CYCLES = 600;
  localparam int unsigned TAGS = 16;
  localparam int unsigned MAX_RUNS = 8;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic acq_clk = 1'b0;
  logic acq_rst_n = 1'b1;

  always #6.11 acq_clk = ~acq_clk;

  acq_pass_t      pass_desc;
  logic           pass_ready;
  logic           abort;
  logic [15:0]    abort_mask;
  replay_sample_t sample;
  logic           sample_ready;
  acq_drain_t     drain;
  logic           idle;

  mnm_acqcorr #(
    .LANES(LANES)
  ) dut (
    .acq_clk                  (acq_clk),
    .acq_rst_n                (acq_rst_n),
    .acqctl_acqcorr_pass      (pass_desc),
    .acqcorr_acqctl_pass_ready(pass_ready),
    .acqctl_acqcorr_abort     (abort),
    .acqctl_acqcorr_abort_mask(abort_mask),
    .snap_acqcorr_sample      (sample),
    .acqcorr_snap_ready       (sample_ready),
    .acqcorr_acqctl_drain     (drain),
    .acqcorr_acqctl_idle      (idle)
  );

  mnm_tb_watchdog watchdog (
    .clk   (acq_clk),
    .enable(1'b1)
  );

  // ---------------------------------------------------------------------------
  // Case tables
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [31:0] doppler;
    int          code_block;
    int          g2_init;
    bit          new_code;
    int          length;
    int          count;
    int          checkpoint;
    int          shift;
    int          stall;
    bit          wait_idle;
    int          run;
    int          abort_at;
    bit          abort_next;
    int          reset_at;
    int          entries;
    int          base;
    int          fold;
    logic [31:0] fold_step;
  } pass_info_t;

  typedef struct {
    int              pass_index;
    int              checkpoint;
    bit              last;
    int              lane;
    longint unsigned energy;
  } entry_t;

  pass_info_t  passes[$];
  entry_t      expected[$];
  logic [3:0]  snapshot[SNAP_SAMPLES];

  string       test;
  string       case_name;
  string       work_dir;
  int unsigned check_count = 0;
  int unsigned abort_offers = 0;
  int unsigned abort_entries = 0;

  function automatic void check(input bit condition, input string message);
    check_count++;
    mnm_tb_pkg::check(condition, message);
  endfunction

  task automatic prepare();
    string command;
    int    status;
    int    fd;
    int    fields;
    test = mnm_tb_pkg::test_name();
    if (!$value$plusargs("case=%s", case_name)) case_name = test;
    if (!$value$plusargs("work=%s", work_dir)) work_dir = {"build/tests/acq/", test};
    command = $sformatf("mkdir -p %s && PYTHONPATH=dv/model python3 -m mnm_model.acq corr --case dv/tests/cases/%s.txt --out %s --lanes %0d > %s/model.log 2>&1",
                        work_dir, case_name, work_dir, LANES, work_dir);
    status = $system(command);
    if (status != 0) mnm_tb_pkg::fail($sformatf("model failed (%0d), see %s/model.log", status, work_dir));

    $readmemh({work_dir, "/samples.hex"}, snapshot);

    fd = $fopen({work_dir, "/passes.txt"}, "r");
    if (fd == 0) mnm_tb_pkg::fail("no passes.txt");
    while (!$feof(fd)) begin
      pass_info_t info;
      int new_code, wait_idle, abort_next;
      fields = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n", info.doppler,
                       info.code_block, info.g2_init, new_code, info.length, info.count, info.checkpoint,
                       info.shift, info.stall, wait_idle, info.run, info.abort_at, abort_next, info.reset_at,
                       info.entries, info.base, info.fold, info.fold_step);
      if (fields != 18) break;
      info.new_code   = new_code != 0;
      info.wait_idle  = wait_idle != 0;
      info.abort_next = abort_next != 0;
      passes.push_back(info);
    end
    $fclose(fd);

    fd = $fopen({work_dir, "/drain.txt"}, "r");
    if (fd == 0) mnm_tb_pkg::fail("no drain.txt");
    while (!$feof(fd)) begin
      entry_t entry;
      int last;
      fields = $fscanf(fd, "%d %d %d %d %d\n", entry.pass_index, entry.checkpoint, last, entry.lane,
                       entry.energy);
      if (fields != 5) break;
      entry.last = last != 0;
      expected.push_back(entry);
    end
    $fclose(fd);
    if (passes.size() == 0 || expected.size() == 0) mnm_tb_pkg::fail("empty case");
    $display("%s: %0d passes, %0d drain entries, %0d lanes", case_name, passes.size(), expected.size(), LANES);
  endtask

  // ---------------------------------------------------------------------------
  // Pass state
  // ---------------------------------------------------------------------------
  longint          cycle = 0;
  int              present_ptr;
  int              feed_ptr;
  int              tag_next;
  bit              hold;
  bit              in_reset;
  int              reset_left;
  int              purge_from;
  int              purge_to;
  bit              purge_pending;
  int              tags[];
  bit              presented[];
  bit              accepted[];
  longint          accept_cycle[];
  bit              dropped[];
  int              fed[];
  longint          first_sample_cycle[];
  longint          last_entry_cycle[];
  int              seen_entries[];
  longint          run_first[MAX_RUNS];
  longint          run_last[MAX_RUNS];
  longint unsigned run_samples[MAX_RUNS];
  int              run_lane[MAX_RUNS];
  int              last_entry_lane[];

  function automatic int pass_samples(input int index);
    return passes[index].length * passes[index].count;
  endfunction

  function automatic bit fed_out(input int index);
    return dropped[index] || fed[index] == pass_samples(index);
  endfunction

  function automatic acq_pass_t descriptor(input int index);
    acq_pass_t desc;
    desc                    = '0;
    desc.valid              = 1'b1;
    desc.doppler            = passes[index].doppler;
    desc.code_block         = 3'(passes[index].code_block);
    desc.code_base          = ACQ_PHASE_W'(passes[index].base);
    desc.g2_init            = CHIP_W'(passes[index].g2_init);
    desc.new_code           = passes[index].new_code;
    desc.segment_length     = ACQ_SEG_W'(passes[index].length);
    desc.segment_count      = 8'(passes[index].count);
    desc.checkpoint_spacing = 8'(passes[index].checkpoint);
    desc.energy_shift       = 4'(passes[index].shift);
    desc.fold               = 2'(passes[index].fold);
    desc.fold_step          = passes[index].fold_step;
    desc.pass_tag           = 4'(tags[index]);
    return desc;
  endfunction

  // Expected entries of passes from .. to leave the queue.
  function automatic void purge(input int from, input int to);
    entry_t kept[$];
    foreach (expected[i]) begin
      if (expected[i].pass_index < from || expected[i].pass_index > to) kept.push_back(expected[i]);
    end
    expected = kept;
  endfunction

  // ---------------------------------------------------------------------------
  // Drain check
  // ---------------------------------------------------------------------------
  task automatic check_drain();
    entry_t want;
    if (!drain.valid) return;

    // The control drops an entry of a flushed pass in its abort cycle
    if (abort && abort_mask[drain.pass_tag]) begin
      abort_entries++;
      return;
    end

    if (expected.size() == 0) begin
      check(1'b0, $sformatf("drain entry with no entry expected: tag %0d lane %0d checkpoint %0d last %0d energy %0d",
                            drain.pass_tag, drain.lane, drain.checkpoint, drain.last, drain.energy));
      return;
    end
    want = expected.pop_front();
    check(drain.pass_tag == 4'(tags[want.pass_index]) && drain.lane == 8'(want.lane)
          && drain.checkpoint == 8'(want.checkpoint) && drain.last == want.last
          && drain.energy == 32'(want.energy),
          $sformatf("pass %0d: expected tag %0d lane %0d checkpoint %0d last %0d energy %0d, seen tag %0d lane %0d checkpoint %0d last %0d energy %0d",
                    want.pass_index, tags[want.pass_index], want.lane, want.checkpoint, want.last, want.energy,
                    drain.pass_tag, drain.lane, drain.checkpoint, drain.last, drain.energy));
    last_entry_cycle[want.pass_index] = cycle;
    last_entry_lane[want.pass_index]  = want.lane;
    seen_entries[want.pass_index]++;
  endtask

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  function automatic bit may_present(input int index);
    if (index >= passes.size() || hold || in_reset) return 1'b0;
    if (!passes[index].wait_idle) return 1'b1;
    if (!idle) return 1'b0;
    for (int previous = 0; previous < index; previous++) begin
      if (!fed_out(previous)) return 1'b0;
    end
    return expected.size() == 0 || expected[0].pass_index >= index;
  endfunction

  function automatic void advance_feed();
    while (feed_ptr < passes.size() && fed_out(feed_ptr)) feed_ptr++;
  endfunction

  task automatic start_abort(input int index);
    int last_index;
    logic [15:0] mask;
    last_index = passes[index].abort_next ? index + 1 : index;
    mask = '0;
    for (int aborted = index; aborted <= last_index; aborted++) begin
      mask[tags[aborted]] = 1'b1;
      dropped[aborted]    = 1'b1;
    end
    // The next sample stays on offer through the abort cycle, as the
    // snapshot unit may leave it, and is dropped after it
    sample        <= '{valid: 1'b1, sample: sample_t'(snapshot[fed[index]])};
    abort         <= 1'b1;
    abort_mask    <= mask;
    purge_from    = index;
    purge_to      = last_index;
    purge_pending = 1'b1;
    hold          = 1'b0;
    $display("[%0d] abort of passes %0d to %0d after %0d samples, mask %04h", cycle, index, last_index,
             fed[index], mask);
  endtask

  task automatic start_reset(input int index, input bit desc_pending);
    $display("[%0d] ACQ reset in pass %0d after %0d samples", cycle, index, fed[index]);
    for (int other = 0; other < passes.size(); other++) begin
      if (presented[other]) dropped[other] = 1'b1;
    end
    if (desc_pending) present_ptr++;
    purge(0, present_ptr - 1);
    pass_desc  <= '0;
    sample     <= '0;
    in_reset   = 1'b1;
    reset_left = RESET_CYCLES;
    hold       = 1'b0;
    #3 acq_rst_n = 1'b0;
  endtask

  task automatic step();
    bit desc_taken;
    bit desc_pending;
    bit sample_taken;
    int index;

    // Handshakes at this edge
    desc_taken   = pass_desc.valid && pass_ready;
    desc_pending = pass_desc.valid && !pass_ready;
    if (desc_taken) begin
      check(!in_reset, "descriptor accepted in reset");
      accepted[present_ptr]     = 1'b1;
      accept_cycle[present_ptr] = cycle;
      present_ptr++;
      pass_desc <= '0;
    end
    // Ready is ignored in an abort cycle
    sample_taken = sample.valid && sample_ready && !abort;
    if (abort && sample.valid && sample_ready) abort_offers++;
    if (sample_taken) begin
      index = feed_ptr;
      if (accepted[index] && accept_cycle[index] < cycle) check(!idle, "idle while a pass is in flight");
      if (fed[index] == 0) first_sample_cycle[index] = cycle;
      fed[index]++;
      sample <= '0;
      if (fed[index] == pass_samples(index) && passes[index].abort_at != 0) begin
        check(1'b0, $sformatf("pass %0d ended before its abort, the next descriptor was not taken", index));
        hold = 1'b0;
      end
      advance_feed();
    end
    if (abort) begin
      abort      <= 1'b0;
      abort_mask <= '0;
      sample     <= '0;
    end

    // Reset in progress
    if (in_reset) begin
      check(!pass_ready && !sample_ready && !drain.valid, "transfer offered while the ACQ domain is in reset");
      if (reset_left != 0) begin
        reset_left--;
        return;
      end
      acq_rst_n <= 1'b1;
      in_reset = 1'b0;
      advance_feed();
    end

    // Abort or reset at its sample count, with no sample on offer
    if (feed_ptr < passes.size() && !abort && !(sample.valid && !sample_taken)) begin
      index = feed_ptr;
      if (passes[index].reset_at != 0 && fed[index] == passes[index].reset_at) begin
        start_reset(index, desc_pending);
        advance_feed();
        return;
      end
      if (passes[index].abort_at != 0 && fed[index] >= passes[index].abort_at
          && (!passes[index].abort_next || accepted[index + 1])) begin
        start_abort(index);
        advance_feed();
        return;
      end
    end

    // Next descriptor
    if (!desc_pending && !presented[present_ptr] && may_present(present_ptr)) begin
      tags[present_ptr]      = tag_next;
      tag_next               = (tag_next + 1) % TAGS;
      presented[present_ptr] = 1'b1;
      pass_desc <= descriptor(present_ptr);
      if (passes[present_ptr].reset_at != 0) hold = 1'b1;
      if (passes[present_ptr].abort_at != 0 && !passes[present_ptr].abort_next) hold = 1'b1;
      if (present_ptr > 0 && passes[present_ptr - 1].abort_next) hold = 1'b1;
    end

    // Next sample, held while offered and not taken
    if (!(sample.valid && !sample_taken) && feed_ptr < passes.size() && presented[feed_ptr]) begin
      index = feed_ptr;
      if ($urandom_range(99) >= passes[index].stall) begin
        sample <= '{valid: 1'b1, sample: sample_t'(snapshot[fed[index]])};
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Timing runs
  // ---------------------------------------------------------------------------
  // Run 1 is a single pass that measures the pipeline depth, and every later
  // run must take exactly its samples plus that depth. The depth is counted
  // from the lane of the last entry, because block 7 ends at lane 253.
  task automatic check_runs();
    longint depth;
    bit     measured;
    measured = 1'b0;
    for (int run = 0; run < MAX_RUNS; run++) begin
      run_first[run]   = -1;
      run_last[run]    = -1;
      run_samples[run] = 0;
    end
    foreach (passes[index]) begin
      int run;
      run = passes[index].run;
      if (run == 0) continue;
      if (run_first[run] < 0) run_first[run] = first_sample_cycle[index];
      run_last[run] = last_entry_cycle[index];
      run_lane[run] = last_entry_lane[index];
      run_samples[run] += longint'(pass_samples(index));
    end
    for (int run = 1; run < MAX_RUNS; run++) begin
      if (run_first[run] < 0) continue;
      if (!measured) begin
        depth    = run_last[run] - run_first[run] - longint'(run_samples[run]) - longint'(run_lane[run]);
        measured = 1'b1;
        $display("pipeline depth %0d cycles after the last lane (run %0d)", depth, run);
        check(depth >= 0, "pipeline depth measured");
      end else begin
        $display("run %0d: %0d cycles for %0d samples", run, run_last[run] - run_first[run], run_samples[run]);
        check(run_last[run] - run_first[run] == longint'(run_samples[run]) + longint'(run_lane[run]) + depth,
              $sformatf("run %0d took %0d cycles, expected %0d samples, %0d lanes and depth %0d", run,
                        run_last[run] - run_first[run], run_samples[run], run_lane[run], depth));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int n;
    pass_desc  = '0;
    sample     = '0;
    abort      = 1'b0;
    abort_mask = '0;
    prepare();

    n                  = passes.size();
    tags               = new[n + 1];
    presented          = new[n + 1];
    accepted           = new[n + 1];
    accept_cycle       = new[n + 1];
    dropped            = new[n + 1];
    fed                = new[n + 1];
    first_sample_cycle = new[n + 1];
    last_entry_cycle   = new[n + 1];
    seen_entries       = new[n + 1];
    last_entry_lane    = new[n + 1];
    present_ptr = 0;
    feed_ptr    = 0;
    tag_next    = 0;

    // Reset from random state. The edge at 1 ns starts the asynchronous
    // reset before the first clock edge, as a reset held from time 0 would
    // not.
    #1 acq_rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge acq_clk);
    acq_rst_n <= 1'b1;

    forever begin
      @(posedge acq_clk);
      cycle++;
      check_drain();
      if (purge_pending) begin
        purge(purge_from, purge_to);
        purge_pending = 1'b0;
      end
      step();
      if (feed_ptr >= n && present_ptr >= n && expected.size() == 0 && !pass_desc.valid) break;
    end

    // Nothing more may come out
    repeat (SETTLE_CYCLES) begin
      @(posedge acq_clk);
      cycle++;
      check_drain();
    end
    check(idle, "idle after the last pass");

    foreach (passes[index]) begin
      if (!dropped[index]) begin
        check(seen_entries[index] == passes[index].entries,
              $sformatf("pass %0d gave %0d of %0d entries", index, seen_entries[index], passes[index].entries));
      end
    end
    check_runs();
    $display("%0d samples refused and %0d entries dropped in abort cycles", abort_offers, abort_entries);
    $display("%0d checks, %0d cycles", check_count, cycle);
    if (check_count == 0) mnm_tb_pkg::fail("no check ran");
    mnm_tb_pkg::finish();
  end

endmodule
