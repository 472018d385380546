// =============================================================================
// mnm_trkeng_time_fv.sv : block timing of the tracking engines
// =============================================================================

module mnm_trkeng_time_fv
  import mnm_pkg::*;
  import mnm_trk_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input logic                              clk,
    input logic                              rst_n,
    input sample_strobe_t                    fe_trk_sample,
    input logic            [   RXTIME_W-3:0] fe_trk_index,
    input rxtime_t                           tbase_rxtime,
    input latch_t                            tbase_trk_latch,
    input commit_req_t                       host_trk_commit,
    input loop_update_t                      loop_trk_update,
    input sleep_trk_ctrl_t                   pwr_trk_sleep,
    input prop_rsp_t                         loop_trk_prop,
    input codegen_out_t    [NUM_ENGINES-1:0] env_codegen_out
);

  localparam int unsigned TIME_W = 11;
  localparam int unsigned COUNT_W = 6;
  localparam logic [TIME_W-1:0] TIME_MAX = '1;

  // Processed block boundaries are 64 tracking samples of 20 core cycles apart
  localparam int unsigned BLOCK_CYCLES = 1280;

  // The first sample is issued at most 32 cycles after the boundary, each
  // channel takes 64, and the last write-back takes up to 2 cycles a word
  localparam int unsigned FIRST_ISSUE = 32;
  localparam int unsigned CHANNEL_CYCLES = 64;
  localparam int unsigned FETCH_WORDS = CTX_WORDS;
  localparam int unsigned IDLE_MARGIN = FIRST_ISSUE + 2 * FETCH_WORDS + 4;

  `include "mnm_trkeng_fv_dut.svh"

  // ===========================================================================
  // Cycles since the block boundary
  // ===========================================================================
  logic                   init_q = 1'b1;
  logic                   block_begin;
  logic                   block_start;
  logic [NUM_ENGINES-1:0] engine_idle;
  logic [     TIME_W-1:0] elapsed_q;

  assign block_begin = u_trkeng.sched_prop_boundary && !u_trkeng.prop_sched_skip;
  assign block_start = trk_tbase_mask.valid;
  assign engine_idle = u_trkeng.ctl_prop_idle;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_q <= TIME_MAX;
    end else if (block_begin) begin
      elapsed_q <= '0;
    end else if (elapsed_q != TIME_MAX) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  // ===========================================================================
  // Engine progress
  // ===========================================================================
  // Per engine, the channels whose issue has begun in this block and the age
  // of the running fetch
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_progress
    logic [ COUNT_W-1:0] issued_q;
    logic [  TIME_W-1:0] age_q;
    logic [CHANNELS-1:0] mask_q;
    logic [ COUNT_W-1:0] scheduled;
    logic [ COUNT_W-1:0] begun;
    logic                fetch_begin;
    logic                issue_first;

    assign fetch_begin = u_trkeng.g_engine[engine].u_ctl.fetch_begin;
    assign issue_first = u_trkeng.g_engine[engine].u_ctl.issue_first;

    always_comb begin
      scheduled = '0;
      begun     = '0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        scheduled = scheduled + COUNT_W'(mask_q[channel]);
        begun = begun + COUNT_W'(mask_q[channel] &&
                                 !u_trkeng.g_engine[engine].u_ctl.remaining_q[channel]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issued_q <= '0;
        age_q    <= '0;
        mask_q   <= '0;
      end else begin
        if (u_trkeng.sched_ctl_start) begin
          issued_q <= '0;
          mask_q   <= u_trkeng.sched_ctl_mask[engine];
        end else if (issue_first) begin
          issued_q <= issued_q + 1'b1;
        end
        if (fetch_begin) begin
          age_q <= TIME_W'(1);
        end else if (age_q != TIME_MAX) begin
          age_q <= age_q + 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  // ===========================================================================
  // Environment
  // ===========================================================================
  always_comb begin
    assume (rst_n == !init_q);
  end

  always_comb begin
    if (host_trk_commit.valid) begin
      assume (host_trk_commit.channel < channel_t'(CHANNELS));
      assume (2'(host_trk_commit.kind) != 2'd3);
      assume (host_trk_commit.kind != COMMIT_RATE ||
              trk_host_status.enabled[host_trk_commit.channel]);
    end
    if (loop_trk_update.valid) begin
      assume (loop_trk_update.channel < channel_t'(CHANNELS));
    end
  end

  // A processed boundary comes a whole block after the one before it. The
  // blocks around a receiver time jump are skipped, so the rule holds there.
  always_comb begin
    if (block_begin) begin
      assume (elapsed_q >= TIME_W'(BLOCK_CYCLES - 1));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Both engines are idle at every processed block boundary
  a_idle_at_boundary :
  assert property (@(posedge clk) !rst_n || !block_begin || (&engine_idle && !block_start));

  // Each engine is idle 64 cycles per channel after the boundary, plus 62
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_bound
    a_idle_bound :
    assert property (@(posedge clk) !rst_n || engine_idle[engine] ||
                     32'(elapsed_q) <= IDLE_MARGIN + CHANNEL_CYCLES *
                     32'(g_progress[engine].scheduled));
  end

  // ===========================================================================
  // Auxiliary invariants
  // ===========================================================================
  // These bound the elapsed cycles by the phase of each engine, so that the
  // properties above become inductive.
  a_start_fresh :
  assert property (@(posedge clk) !rst_n || !block_start || (elapsed_q == '0 && &engine_idle));

  // Channels are dealt alternately, so engine 0 has at most one more
  a_dealt :
  assert property (@(posedge clk) !rst_n ||
                   ((g_progress[0].mask_q & g_progress[1].mask_q) == '0 &&
                    (g_progress[0].scheduled == g_progress[1].scheduled ||
                     g_progress[0].scheduled == g_progress[1].scheduled + 1'b1)));

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_aux
    logic               fetching;
    logic               reading;
    logic               ready;
    logic               issuing;
    logic [        5:0] position;
    logic [COUNT_W-1:0] issued;
    logic [ TIME_W-1:0] age;
    logic [       31:0] issue_time;
    logic               favoured_read;
    logic               favoured_write;

    assign reading = u_trkeng.g_engine[engine].u_ctl.fetch_state_q == FETCH_READ;
    assign ready = u_trkeng.g_engine[engine].u_ctl.fetch_state_q == FETCH_READY;
    assign fetching = reading || ready;
    assign issuing = u_trkeng.g_engine[engine].u_ctl.issuing_q;
    assign position = u_trkeng.g_engine[engine].u_ctl.position_q;
    assign issued = g_progress[engine].issued_q;
    assign age = g_progress[engine].age_q;
    assign favoured_read = u_trkeng.u_ctxarb.rd_last_q != 1'(engine);
    assign favoured_write = u_trkeng.u_ctxarb.wr_last_q != 1'(engine);

    // Elapsed cycles at the first sample of the channel now being issued
    assign issue_time = FIRST_ISSUE + CHANNEL_CYCLES * 32'(issued) -
        (position == '0 ? 32'd0 : CHANNEL_CYCLES);

    // Channel counts
    a_begun :
    assert property (@(posedge clk) !rst_n || block_start ||
                     g_progress[engine].begun == issued + COUNT_W'(fetching));

    a_remaining_scheduled :
    assert property (@(posedge clk) !rst_n ||
                     (u_trkeng.g_engine[engine].u_ctl.remaining_q &
                      ~g_progress[engine].mask_q) == '0);

    a_issued_positive :
    assert property (@(posedge clk) !rst_n || !issuing || position == '0 || issued != '0);

    // Fetch, one word every other cycle at worst, or word 0 and the jump
    a_read_words :
    assert property (@(posedge clk) !rst_n || !reading ||
                     u_trkeng.g_engine[engine].u_ctl.jump_state_q != JUMP_IDLE ||
                     (u_trkeng.g_engine[engine].u_ctl.fetch_word_q == ctx_word_t'(FETCH_WORDS) ?
                      32'(age) <= 2 * FETCH_WORDS + 2 :
                      32'(age) <= 2 * 32'(u_trkeng.g_engine[engine].u_ctl.fetch_word_q) + 1 +
                      32'(favoured_read)));

    a_read_jump :
    assert property (@(posedge clk) !rst_n ||
                     u_trkeng.g_engine[engine].u_ctl.jump_state_q == JUMP_IDLE ||
                     (reading && u_trkeng.g_engine[engine].u_ctl.fetch_word_q ==
                      ctx_word_t'(FETCH_WORDS) &&
                      32'(age) <= 32'(u_trkeng.g_engine[engine].u_ctl.jump_state_q) + 2 +
                      (u_trkeng.g_engine[engine].u_ctl.jump_state_q == JUMP_WAIT ?
                       32'(g_codegen[engine].u_jump.step_q) : 32'd0)));

    a_jump_engine :
    assert property (@(posedge clk) !rst_n ||
                     (u_trkeng.g_engine[engine].u_ctl.jump_state_q == JUMP_WAIT ?
                      (g_codegen[engine].u_jump.busy_q ?
                       32'(g_codegen[engine].u_jump.step_q) <= JUMP_STEPS :
                       32'(g_codegen[engine].u_jump.step_q) == JUMP_STEPS + 1) :
                      !g_codegen[engine].u_jump.busy_q));

    a_ready_age :
    assert property (@(posedge clk) !rst_n || !ready || issuing ||
                     32'(age) <= 2 * FETCH_WORDS + 3 +
                     32'(u_trkeng.g_engine[engine].u_ctl.start_q));

    a_start_first :
    assert property (@(posedge clk) !rst_n || !u_trkeng.g_engine[engine].u_ctl.start_q ||
                     (ready && !issuing && issued == '0));

    // Only the first fetch of a block runs while no channel is issued, and it
    // starts in the cycle after the boundary
    a_fetch_outside :
    assert property (@(posedge clk) !rst_n || issuing || !fetching || issued == '0);

    a_first_fetch :
    assert property (@(posedge clk) !rst_n || !fetching || issued != '0 ||
                     32'(elapsed_q) == 32'(age) + 1);

    a_idle_fetch :
    assert property (@(posedge clk) !rst_n || issuing ||
                     u_trkeng.g_engine[engine].u_ctl.fetch_state_q != FETCH_IDLE ||
                     u_trkeng.g_engine[engine].u_ctl.remaining_q == '0 ||
                     (elapsed_q == TIME_W'(1) && issued == '0));

    // Later fetches start at position 16 and are ready before the last one
    a_issue_fetch :
    assert property (@(posedge clk) !rst_n || !issuing || !fetching ||
                     (ready && position == '0) ||
                     32'(position) == 32'(age) + 16);

    a_issue_wait :
    assert property (@(posedge clk) !rst_n || !issuing ||
                     u_trkeng.g_engine[engine].u_ctl.fetch_state_q != FETCH_IDLE ||
                     u_trkeng.g_engine[engine].u_ctl.remaining_q == '0 || position <= 6'd16);

    a_loaded :
    assert property (@(posedge clk) !rst_n ||
                     u_trkeng.g_engine[engine].u_ctl.fetch_state_q != FETCH_LOADED ||
                     (issuing && position != '0 && position <= 6'd2));

    // Issue runs without a gap, 64 cycles per channel
    a_issue_time :
    assert property (@(posedge clk) !rst_n || !issuing ||
                     32'(elapsed_q) <= issue_time + 32'(position));

    // Tail of the last channel
    a_tail_pipeline :
    assert property (@(posedge clk) !rst_n || issuing ||
                     !(u_trkeng.g_engine[engine].u_ctl.s0_valid_q ||
                       u_trkeng.g_engine[engine].u_ctl.s1_valid_q) ||
                     (u_trkeng.g_engine[engine].u_ctl.fetch_state_q == FETCH_IDLE &&
                      u_trkeng.g_engine[engine].u_ctl.remaining_q == '0 &&
                      32'(elapsed_q) <= FIRST_ISSUE + CHANNEL_CYCLES * 32'(issued) +
                      (u_trkeng.g_engine[engine].u_ctl.s0_valid_q ? 32'd0 : 32'd1)));

    a_tail_writeback :
    assert property (@(posedge clk) !rst_n || issuing ||
                     u_trkeng.g_engine[engine].u_ctl.s0_valid_q ||
                     u_trkeng.g_engine[engine].u_ctl.s1_valid_q ||
                     !(u_trkeng.g_engine[engine].u_ctl.writeback_active_q ||
                       u_trkeng.g_engine[engine].u_ctl.dump_q.valid ||
                       u_trkeng.g_engine[engine].u_ctl.report_q.valid) ||
                     (u_trkeng.g_engine[engine].u_ctl.fetch_state_q == FETCH_IDLE &&
                      u_trkeng.g_engine[engine].u_ctl.remaining_q == '0 &&
                      32'(elapsed_q) <= FIRST_ISSUE + CHANNEL_CYCLES * 32'(issued) + 2 +
                      (u_trkeng.g_engine[engine].u_ctl.writeback_active_q ?
                       2 * 32'(u_trkeng.g_engine[engine].u_ctl.writeback_word_q) +
                       32'(favoured_write) : 32'd0)));

    // Write-back of a channel ends long before that of the next one starts
    a_writeback_pace :
    assert property (@(posedge clk) !rst_n || !issuing ||
                     !u_trkeng.g_engine[engine].u_ctl.writeback_active_q ||
                     32'(position) + 32'(!favoured_write) <=
                     2 * 32'(u_trkeng.g_engine[engine].u_ctl.writeback_word_q) + 3);

    // Issue pipeline and write-back counters
    a_pipeline_s0 :
    assert property (@(posedge clk) !rst_n || !issuing || position == '0 ||
                     (u_trkeng.g_engine[engine].u_ctl.s0_valid_q &&
                      u_trkeng.g_engine[engine].u_ctl.s0_position_q == position - 1'b1));

    a_pipeline_s1 :
    assert property (@(posedge clk) !rst_n || !u_trkeng.g_engine[engine].u_ctl.s0_valid_q ||
                     u_trkeng.g_engine[engine].u_ctl.s0_position_q == '0 ||
                     (u_trkeng.g_engine[engine].u_ctl.s1_valid_q &&
                      u_trkeng.g_engine[engine].u_ctl.s1_position_q ==
                      u_trkeng.g_engine[engine].u_ctl.s0_position_q - 1'b1));

    a_pipeline_flags :
    assert property (@(posedge clk) !rst_n ||
                     ((!u_trkeng.g_engine[engine].u_ctl.s0_valid_q ||
                       (u_trkeng.g_engine[engine].u_ctl.s0_first_q ==
                        (u_trkeng.g_engine[engine].u_ctl.s0_position_q == '0) &&
                        u_trkeng.g_engine[engine].u_ctl.s0_last_q ==
                        (u_trkeng.g_engine[engine].u_ctl.s0_position_q == '1))) &&
                      (!u_trkeng.g_engine[engine].u_ctl.s1_valid_q ||
                       (u_trkeng.g_engine[engine].u_ctl.s1_first_q ==
                        (u_trkeng.g_engine[engine].u_ctl.s1_position_q == '0) &&
                        u_trkeng.g_engine[engine].u_ctl.s1_last_q ==
                        (u_trkeng.g_engine[engine].u_ctl.s1_position_q == '1)))));

    a_pipeline_drain :
    assert property (@(posedge clk) !rst_n ||
                     ((issuing || !u_trkeng.g_engine[engine].u_ctl.s0_valid_q ||
                       u_trkeng.g_engine[engine].u_ctl.s0_last_q) &&
                      (u_trkeng.g_engine[engine].u_ctl.s0_valid_q ||
                       !u_trkeng.g_engine[engine].u_ctl.s1_valid_q ||
                       u_trkeng.g_engine[engine].u_ctl.s1_last_q)));

    a_counters :
    assert property (@(posedge clk) !rst_n ||
                     (32'(u_trkeng.g_engine[engine].u_ctl.fetch_word_q) <= FETCH_WORDS &&
                      (!u_trkeng.g_engine[engine].u_ctl.writeback_active_q ||
                       32'(u_trkeng.g_engine[engine].u_ctl.writeback_word_q) < FETCH_WORDS)));

    a_results :
    assert property (@(posedge clk) !rst_n ||
                     ((!u_trkeng.g_engine[engine].u_ctl.dump_q.valid ||
                       u_trkeng.g_engine[engine].u_ctl.report_q.valid) &&
                      (!u_trkeng.g_engine[engine].u_ctl.report_q.valid ||
                       (u_trkeng.g_engine[engine].u_ctl.writeback_active_q &&
                        u_trkeng.g_engine[engine].u_ctl.writeback_word_q == '0))));

    a_issued_scheduled :
    assert property (@(posedge clk) !rst_n || issued <= g_progress[engine].scheduled);
  end
`endif

endmodule
