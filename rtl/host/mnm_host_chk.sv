// =============================================================================
// mnm_host_chk.sv : host interface protocol and ring checks
// =============================================================================

`ifndef SYNTHESIS

module mnm_host_chk
  import mnm_pkg::*;
  import mnm_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB slave
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [          31:0] pwdata,
    input logic [          31:0] prdata,
    input logic                  pready,
    input logic                  pslverr,

    // AXI4 write master
    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic                  awlock,
    input logic [           3:0] awcache,
    input logic [           2:0] awprot,
    input logic                  awvalid,
    input logic                  awready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [           3:0] wstrb,
    input logic                  wlast,
    input logic                  wvalid,
    input logic                  wready,
    input logic [  AXI_ID_W-1:0] bid,
    input logic [           1:0] bresp,
    input logic                  bvalid,
    input logic                  bready,
    input logic                  irq,

    // Record sources
    input record_req_t [NUM_SOURCES-1:0] source_record,
    input logic        [NUM_SOURCES-1:0] source_ready,
    input logic                          pwr_host_drain,
    input logic                          host_pwr_drained,

    // Unit configuration
    input tbase_cfg_t  host_tbase_cfg,
    input pwr_cfg_t    host_pwr_cfg,
    input logic        host_acq_push,
    input logic        host_acq_capture,
    input snap_cfg_t   host_snap_cfg,
    input logic        snap_capture,
    input commit_req_t host_trk_commit,
    input loop_cfg_t   host_loop_cfg,

    // Internal state
    input ring_cfg_t [ NUM_RINGS-1:0]                  ring_cfg,
    input logic      [ NUM_RINGS-1:0]                  ring_restart,
    input ring_ptr_t [ NUM_RINGS-1:0]                  ring_wptr,
    input logic      [ NUM_RINGS-1:0]                  ring_okay,
    input logic      [ NUM_RINGS-1:0]                  ring_lost,
    input logic      [ NUM_RINGS-1:0]                  fifo_wr_en,
    input logic      [WORD_SEL_W-1:0]                  fifo_wr_word,
    input logic      [ NUM_RINGS-1:0]                  head_valid,
    input logic      [ NUM_RINGS-1:0]                  head_pop,
    input logic      [ NUM_RINGS-1:0]                  slot_free,
    input logic      [   NUM_IRQ-1:0]                  irq_status,
    input logic      [   NUM_IRQ-1:0]                  irq_enable,
    input logic                                        beat_push,
    input logic                                        beat_push_ready,
    input ring_ptr_t [ NUM_RINGS-1:0]                  issue_index,
    input logic      [ NUM_RINGS-1:0][RING_BASE_W-1:0] issue_addr,

    // Record path
    input logic  [ NUM_RINGS-1:0] ring_resume,
    input logic  [ NUM_RINGS-1:0] ring_full_drop,
    input logic  [AXI_DATA_W-1:0] fifo_wr_data,
    input slot_t [ NUM_RINGS-1:0] head_slot,
    input slot_t                  fifo_rd_slot
);

  localparam int unsigned READY_LIMIT = 48;
  localparam int unsigned BURST_BEATS = RECORD_WORDS;

  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;

  // ---------------------------------------------------------------------------
  // Generic protocol checkers
  // ---------------------------------------------------------------------------
  mnm_chk_apb_slave #(
      .ADDR_WIDTH(APB_ADDR_W),
      .DATA_WIDTH(32)
  ) u_chk_apb (
      .pclk   (clk),
      .presetn(rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

  mnm_chk_axi_wr_master #(
      .ADDR_WIDTH     (AXI_ADDR_W),
      .DATA_WIDTH     (AXI_DATA_W),
      .ID_WIDTH       (AXI_ID_W),
      .MAX_OUTSTANDING(MAX_OUTSTANDING),
      .W_AFTER_AW     (1'b0)
  ) u_chk_axi (
      .aclk   (clk),
      .aresetn(rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (bresp)
  );

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  // An access cycle is a cycle of the access phase without pready, from the
  // first clock edge after reset on, and the ready cycle follows it
  logic reset_done_q;
  logic apb_access;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_done_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
    end
  end

  assign apb_access = psel && penable && !pready && reset_done_q;

  a_apb_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access |=> pready)
  else $error("%m: no ready cycle after the access cycle");

  a_apb_ready_after_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable && $past(
      apb_access
  ))
  else $error("%m: pready without an access cycle before it");

  a_apb_error_in_access :
  assert property (@(posedge clk) pslverr |-> psel && penable && pready)
  else $error("%m: pslverr outside an access phase");

  a_apb_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pwrite |-> !$isunknown(
      {prdata, pslverr}
  ))
  else $error("%m: unknown read response");

  // ---------------------------------------------------------------------------
  // Register refusals
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_CAL_WINDOW_LOG2 = 20;

  logic                 apb_write;
  logic                 access_refused;
  logic [         11:0] apb_reg;
  logic [CHANNEL_W+1:0] commit_fields;
  logic [         16:0] meas_ctrl_fields;
  logic [         27:0] pps_ctrl_fields;
  logic [         10:0] loop_ctrl_fields;
  logic [         39:0] lock_threshold_fields;
  logic [          9:0] pwr_ctrl_fields;
  logic [         39:0] sleep_length_fields;
  logic [NUM_RINGS-1:0] ring_refused;
  logic                 unused_fields;

  // Refusals are decided in the access cycle and seen in the ready cycle
  assign apb_write = apb_access && pwrite;
  assign access_refused = pready && pwrite && pslverr;
  assign apb_reg = {paddr[11:2], 2'b00};

  // Fields behind each register that can refuse a write
  assign commit_fields = {host_trk_commit.channel, host_trk_commit.kind};
  assign meas_ctrl_fields = {host_tbase_cfg.meas_enable, host_tbase_cfg.meas_period_ms};
  assign pps_ctrl_fields = {
    host_tbase_cfg.pps_enable, host_tbase_cfg.pps_offset, host_tbase_cfg.pps_width
  };
  assign loop_ctrl_fields = {
    host_loop_cfg.fll_enable,
    host_loop_cfg.dll_order2,
    host_loop_cfg.bit_update,
    host_loop_cfg.lock_shift,
    host_loop_cfg.cn0_log
  };
  assign lock_threshold_fields = {
    host_loop_cfg.phase_lock_on,
    host_loop_cfg.phase_lock_off,
    host_loop_cfg.code_lock_on,
    host_loop_cfg.code_lock_off
  };
  assign pwr_ctrl_fields = {
    host_pwr_cfg.gate_enable,
    host_pwr_cfg.acq_keep,
    host_pwr_cfg.cal_enable,
    host_pwr_cfg.cal_k,
    host_pwr_cfg.cal_avg_log2
  };
  assign sleep_length_fields = {host_pwr_cfg.sleep_ticks, host_pwr_cfg.wake_ms};

  // Only the fields of registers that refuse writes are checked
  assign unused_fields = ^{host_tbase_cfg, host_pwr_cfg, host_loop_cfg};

  // Field conditions
  a_lock_threshold_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_write && ((apb_reg == REG_PLOCK_THR && pwdata[23:16] > pwdata[7:0]) ||
                    (apb_reg == REG_CLOCK_THR && pwdata[27:16] > pwdata[11:0])) |=> pslverr)
  else $error("%m: lock threshold 0x%08h with OFF above ON accepted", pwdata);

  a_cal_window_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_write && apb_reg == REG_PWR_CTRL &&
      int'(pwdata[15:12]) + int'(pwdata[18:16]) > MAX_CAL_WINDOW_LOG2 |=> pslverr)
  else $error("%m: PWR_CTRL 0x%08h with CAL_K + CAL_AVG above 20 accepted", pwdata);

  // Stored values that no accepted write can leave
  a_lock_threshold_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_loop_cfg.phase_lock_off <= host_loop_cfg.phase_lock_on &&
      host_loop_cfg.code_lock_off <= host_loop_cfg.code_lock_on)
  else $error("%m: lock threshold OFF above ON");

  a_cal_window_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(host_pwr_cfg.cal_k) + int'(host_pwr_cfg.cal_avg_log2) <= MAX_CAL_WINDOW_LOG2)
  else $error("%m: CAL_K %0d with CAL_AVG %0d", host_pwr_cfg.cal_k, host_pwr_cfg.cal_avg_log2);

  // A refused write leaves every field it would have written, so each
  // field in its ready cycle equals the field in its access cycle
  a_shadow_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_refused && apb_reg inside {REG_CH_PRN, REG_CH_CODE_CHIP, REG_CH_CODE_FRAC,
      REG_CH_CODE_RATE, REG_CH_CARR_PHASE, REG_CH_CARR_FREQ, REG_CH_SPACING, REG_CH_MODE}
      |-> $stable(
      host_trk_commit.shadow
  ))
  else $error("%m: shadow register changed by a refused write");

  a_commit_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_refused && apb_reg == REG_CH_COMMIT
      |-> !host_trk_commit.valid && $stable(
      commit_fields
  ))
  else $error("%m: commit made by a refused CH_COMMIT");

  a_job_push_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_refused && apb_reg == REG_JOB_PUSH |-> !host_acq_push)
  else $error("%m: job pushed by a refused JOB_PUSH");

  a_capture_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_refused && apb_reg == REG_SNAP_CTRL
      |-> !host_acq_capture && $stable(
      snap_capture
  ) && $stable(
      host_snap_cfg
  ))
  else $error("%m: SNAP_CTRL changed by a refused write");

  a_meas_ctrl_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_refused && apb_reg == REG_MEAS_CTRL |-> $stable(
      meas_ctrl_fields
  ))
  else $error("%m: MEAS_CTRL changed by a refused write");

  a_pps_ctrl_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_refused && apb_reg == REG_PPS_CTRL |-> $stable(
      pps_ctrl_fields
  ))
  else $error("%m: PPS_CTRL changed by a refused write");

  a_loop_ctrl_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_refused && apb_reg == REG_LOOP_CTRL |-> $stable(
      loop_ctrl_fields
  ))
  else $error("%m: LOOP_CTRL changed by a refused write");

  a_lock_threshold_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_refused && apb_reg inside {REG_PLOCK_THR, REG_CLOCK_THR}
      |-> $stable(
      lock_threshold_fields
  ))
  else $error("%m: lock threshold changed by a refused write");

  a_pwr_ctrl_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_refused && apb_reg == REG_PWR_CTRL |-> $stable(
      pwr_ctrl_fields
  ))
  else $error("%m: PWR_CTRL changed by a refused write");

  a_sleep_request_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_refused && apb_reg == REG_SLEEP_REQ |-> !host_pwr_cfg.sleep_request)
  else $error("%m: sleep requested by a refused SLEEP_REQ");

  a_sleep_length_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_refused && apb_reg inside {REG_SLEEP_TICKS, REG_WAKE_MS}
      |-> $stable(
      sleep_length_fields
  ))
  else $error("%m: SLEEP_TICKS or WAKE_MS changed by a refused write");

  // Rings, where SIZE 0 with RPTR 0 is the reset state
  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring_refusal
    localparam logic [11:0] BASE_ADDR = {RING_PAGE, 1'(ring), RING_BASE, 2'b00};
    localparam logic [11:0] SIZE_ADDR = {RING_PAGE, 1'(ring), RING_SIZE, 2'b00};
    localparam logic [11:0] RPTR_ADDR = {RING_PAGE, 1'(ring), RING_RPTR, 2'b00};

    assign ring_refused[ring] = access_refused && apb_reg inside {BASE_ADDR, SIZE_ADDR, RPTR_ADDR};

    a_ring_size_refused :
    assert property (@(posedge clk) disable iff (!rst_n)
        apb_write && apb_reg == SIZE_ADDR && pwdata[15:0] <= ring_cfg[ring].rptr |=> pslverr)
    else $error("%m: ring %0d SIZE %0d at or below RPTR accepted", ring, pwdata[15:0]);

    a_ring_rptr_below_size :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_cfg[ring].rptr < ring_cfg[ring].size ||
        (ring_cfg[ring].size == '0 && ring_cfg[ring].rptr == '0))
    else
      $error(
          "%m: ring %0d RPTR %0d not below SIZE %0d", ring, ring_cfg[ring].rptr, ring_cfg[ring].size
      );

    a_ring_kept :
    assert property (@(posedge clk) disable iff (!rst_n) ring_refused[ring] |-> $stable(
        ring_cfg[ring]
    ) && !ring_restart[ring])
    else $error("%m: ring %0d configuration changed by a refused write", ring);
  end

  // ---------------------------------------------------------------------------
  // AXI
  // ---------------------------------------------------------------------------
  a_aw_fixed_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awid == '0 && awlen == 8'(BURST_BEATS - 1) && awsize == 3'd2 && awburst == 2'b01
                  && !awlock && awcache == 4'b0011 && awprot == '0 && awaddr[4:0] == '0)
  else $error("%m: write address 0x%0h with wrong burst fields", awaddr);

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == 4'b1111)
  else $error("%m: partial write strobe");

  a_bready_out_of_reset :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> bready)
  else $error("%m: bready low out of reset");

  a_bready_in_reset :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !bready)
  else $error("%m: bready high in reset");

  // Beats, bursts and outstanding responses
  int unsigned w_beat;
  int unsigned aw_count;
  int unsigned w_burst_count;
  int unsigned b_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat        <= 0;
      aw_count      <= 0;
      w_burst_count <= 0;
      b_count       <= 0;
    end else begin
      if (aw_fire) begin
        aw_count <= aw_count + 1;
      end
      if (w_fire) begin
        w_beat <= wlast ? 0 : w_beat + 1;
        if (wlast) begin
          w_burst_count <= w_burst_count + 1;
        end
      end
      if (b_fire) begin
        b_count <= b_count + 1;
      end
    end
  end

  a_wlast_on_eighth :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wlast == (w_beat == BURST_BEATS - 1))
  else $error("%m: wlast %0b on beat %0d", wlast, w_beat);

  // The first beat of a burst waits for its address to be presented
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && w_beat == 0 |-> aw_count > w_burst_count || awvalid)
  else $error("%m: data of burst %0d before its address", w_burst_count);

  a_outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n) aw_count - b_count <= MAX_OUTSTANDING)
  else $error("%m: %0d bursts outstanding", aw_count - b_count);

  a_beat_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_push_ready)
  else $error("%m: beat FIFO overflow");

  // ---------------------------------------------------------------------------
  // Record sources
  // ---------------------------------------------------------------------------
  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_source
    int unsigned wait_cycles;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_cycles <= 0;
      end else if (source_record[source].valid && !source_ready[source] && !pwr_host_drain) begin
        wait_cycles <= wait_cycles + 1;
      end else begin
        wait_cycles <= 0;
      end
    end

    a_ready_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) wait_cycles < READY_LIMIT)
    else $error("%m: source %0d waited %0d cycles for ready", source, wait_cycles);

    a_ready_only_with_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        source_ready[source] |-> source_record[source].valid)
    else $error("%m: ready to source %0d without valid", source);

    mnm_chk_handshake #(
        .WIDTH($bits(record_req_t) - 1)
    ) u_chk_source (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(source_record[source].valid),
        .ready(source_ready[source]),
        .data ({source_record[source].ring, source_record[source].record})
    );
  end

  // ---------------------------------------------------------------------------
  // Sleep drain
  // ---------------------------------------------------------------------------
  a_no_record_while_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_host_drain && $past(pwr_host_drain) |-> source_ready == '0)
  else $error("%m: record taken while records are blocked");

  a_drained_no_response_due :
  assert property (@(posedge clk) disable iff (!rst_n) host_pwr_drained |-> aw_count == b_count && !awvalid)
  else $error("%m: drained with %0d bursts awaiting a response", aw_count - b_count);

  // Parked from the cycle after the first drained cycle under the drain level
  logic drain_parked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_parked_q <= 1'b0;
    end else begin
      drain_parked_q <= pwr_host_drain && (drain_parked_q || host_pwr_drained);
    end
  end

  a_parked_no_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_parked_q && pwr_host_drain |-> (head_pop & ~ring_full_drop) == '0 && !awvalid)
  else $error("%m: burst issued after the drain was done");

  a_parked_no_full_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_parked_q && pwr_host_drain |-> ring_full_drop == '0)
  else $error("%m: record dropped for a full ring after the drain was done");

  a_parked_drained :
  assert property (@(posedge clk) disable iff (!rst_n) drain_parked_q && pwr_host_drain |-> host_pwr_drained)
  else $error("%m: host_pwr_drained fell under the drain level");

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  // Every response either moves one ring's WPTR or loses its record
  a_response_counted :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> $onehot(ring_okay | ring_lost))
  else $error("%m: response neither counted nor lost");

  // ---------------------------------------------------------------------------
  // Record FIFOs
  // ---------------------------------------------------------------------------
  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring
    localparam int unsigned SLOTS = ring == 0 ? MRING_SLOTS : BRING_SLOTS;

    int unsigned committed;
    int unsigned issued;
    int unsigned held;
    logic        commit;

    // Committed slots not yet issued, and slots held until their words are read
    assign commit = fifo_wr_en[ring] && fifo_wr_word == WORD_SEL_W'(RECORD_WORDS - 1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        committed <= 0;
        issued    <= 0;
        held      <= 0;
      end else begin
        committed <= committed + int'(commit) - int'(head_pop[ring]);
        issued    <= issued + int'(head_pop[ring]) - int'(slot_free[ring]);
        held      <= held + int'(commit) - int'(slot_free[ring]);
      end
    end

    a_fifo_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) held <= SLOTS)
    else $error("%m: ring %0d FIFO holds %0d records", ring, held);

    a_fifo_head_valid :
    assert property (@(posedge clk) disable iff (!rst_n) head_valid[ring] == (committed != 0))
    else $error("%m: ring %0d head valid with %0d committed", ring, committed);

    a_fifo_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) head_pop[ring] |-> head_valid[ring])
    else $error("%m: ring %0d popped while empty", ring);

    a_fifo_free_after_issue :
    assert property (@(posedge clk) disable iff (!rst_n) slot_free[ring] |-> issued != 0)
    else $error("%m: ring %0d released a slot that was never issued", ring);

    // -------------------------------------------------------------------------
    // Write pointer
    // -------------------------------------------------------------------------
    a_okay_is_response :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_okay[ring] |-> b_fire && bresp == AXI_RESP_OKAY)
    else $error("%m: ring %0d counted a record without an OKAY response", ring);

    a_lost_is_response :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_lost[ring] |-> b_fire && !ring_okay[ring])
    else $error("%m: ring %0d counted a lost record without a response", ring);

    a_wptr_on_okay :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && ring_wptr[ring] != $past(
        ring_wptr[ring]
    ) |-> $past(
        ring_okay[ring]
    ) || $past(
        ring_restart[ring]
    ))
    else $error("%m: ring %0d WPTR moved without an OKAY response", ring);

    a_issue_address :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && !ring_restart[ring] |-> issue_addr[ring] ==
        ring_cfg[ring].base + RING_BASE_W'(issue_index[ring]))
    else $error("%m: ring %0d burst address out of step with IPTR", ring);

    a_wptr_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_cfg[ring].size != '0 && !ring_restart[ring] |-> ring_wptr[ring] < ring_cfg[ring].size)
    else $error("%m: ring %0d WPTR %0d outside SIZE", ring, ring_wptr[ring]);
  end

  // ---------------------------------------------------------------------------
  // Record order and write pointer
  // ---------------------------------------------------------------------------
  // The same rules are proven on a reduced record path in dv/formal. Every
  // record accepted into a ring's FIFO is checked word by word on W, and each
  // burst's address and response against a reference WPTR.
  typedef struct packed {
    logic      ring;
    ring_ptr_t index;
    logic      live;
  } rec_burst_t;

  localparam int unsigned REC_BURST_SLOTS = 8;

  rec_burst_t                        rec_bursts           [REC_BURST_SLOTS];
  int unsigned                       rec_burst_head;
  int unsigned                       rec_burst_tail;
  record_t                           rec_fifo             [      NUM_RINGS] [$];
  record_t                           rec_issued           [              $];
  slot_t                             rec_popped           [      NUM_RINGS] [$];
  logic        [ NUM_RINGS-1:0]      rec_popped_known;
  slot_t       [ NUM_RINGS-1:0]      rec_popped_head;
  record_t     [ NUM_RINGS-1:0]      rec_building;
  record_t                           rec_pending;
  logic                              rec_pending_ring;
  logic        [ NUM_RINGS-1:0][7:0] rec_seq;
  ring_ptr_t   [ NUM_RINGS-1:0]      rec_wptr;
  int unsigned                       rec_live             [      NUM_RINGS];
  logic        [ NUM_RINGS-1:0]      rec_stopped;
  logic        [ NUM_RINGS-1:0]      rec_stopped_at_issue;
  logic        [ NUM_RINGS-1:0]      rec_enable_at_issue;
  logic        [ NUM_RINGS-1:0]      rec_kill;
  logic        [ NUM_RINGS-1:0]      rec_kill_q;
  logic        [ NUM_RINGS-1:0]      rec_cfg_change;
  ring_cfg_t   [ NUM_RINGS-1:0]      rec_cfg_q;
  logic        [ NUM_RINGS-1:0]      rec_issue;
  logic                              rec_issue_ring_q;
  logic                              rec_aw_open_q;
  logic                              rec_aw_dead_q;
  logic                              rec_aw_new;
  logic                              rec_aw_ring;
  logic                              rec_aw_dead;
  ring_ptr_t                         rec_aw_index;
  ring_ptr_t                         rec_aw_expected;
  rec_burst_t                        rec_head;
  logic                              rec_head_known;
  logic                              rec_b_live;
  logic                              rec_b_okay;
  logic        [AXI_DATA_W-1:0]      rec_fifo_expected;
  logic        [AXI_DATA_W-1:0]      rec_w_expected;
  logic                              rec_w_known;
  logic        [ NUM_RINGS-1:0]      rec_fifo_known;
  ring_ptr_t   [ NUM_RINGS-1:0]      rec_iptr;
  ring_ptr_t   [ NUM_RINGS-1:0]      rec_iptr_next;
  ring_ptr_t   [ NUM_RINGS-1:0]      rec_wptr_q;
  logic        [ NUM_RINGS-1:0]      rec_full;
  logic        [ NUM_RINGS-1:0]      rec_issue_checked;
  logic        [ NUM_RINGS-1:0]      rec_rptr_moved;
  logic        [ NUM_RINGS-1:0]      rec_rptr_back;
  logic        [ NUM_RINGS-1:0]      rec_ring_okay;
  logic        [ NUM_RINGS-1:0]      rec_ring_error;
  int unsigned                       rec_span             [      NUM_RINGS];
  int unsigned                       rec_back_left        [      NUM_RINGS];

  assign rec_issue      = head_pop & ~ring_full_drop;
  assign rec_head_known = rec_burst_head != rec_burst_tail;
  assign rec_head       = rec_bursts[rec_burst_head%REC_BURST_SLOTS];
  assign rec_b_live     = b_fire && rec_head_known && rec_head.live && !ring_restart[rec_head.ring];
  assign rec_b_okay     = rec_b_live && bresp == AXI_RESP_OKAY;

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_rec_ring
    assign rec_ring_okay[ring] = rec_b_okay && rec_head.ring == ring;
    assign rec_ring_error[ring] = rec_b_live && !rec_b_okay && rec_head.ring == ring;
    assign rec_kill[ring] = ring_restart[ring] || rec_ring_error[ring];
    assign rec_cfg_change[ring] = ring_cfg[ring].base != rec_cfg_q[ring].base
                               || ring_cfg[ring].size != rec_cfg_q[ring].size;
    assign rec_rptr_moved[ring] = ring_cfg[ring].rptr != rec_cfg_q[ring].rptr;
  end

  // Reference IPTR and the full test at the issue point, against the RPTR
  // in force in that cycle
  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      rec_iptr_next[ring] = '0;
      rec_span[ring]      = 0;
      if (ring_cfg[ring].size != '0) begin
        rec_iptr_next[ring] = ring_ptr_t'((int'(rec_iptr[ring]) + 1) % int'(ring_cfg[ring].size));
        rec_span[ring] = (int'(rec_iptr[ring]) + int'(ring_cfg[ring].size) - int'(rec_wptr[ring]))
                         % int'(ring_cfg[ring].size);
      end
      rec_full[ring] = ring_cfg[ring].size < ring_ptr_t'(2) || rec_iptr_next[ring] == ring_cfg[ring].rptr;
      rec_issue_checked[ring] = head_pop[ring] && !ring_restart[ring] && !rec_cfg_change[ring];
    end
  end

  // An RPTR write that lands past WPTR, on a record whose burst was issued
  // before the write, lets that burst's response move WPTR onto RPTR. The
  // count holds the bursts issued before the write that still await their
  // responses.
  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      int unsigned ahead;
      int unsigned issued;
      ahead  = 0;
      issued = 0;
      if (ring_cfg[ring].size != '0) begin
        ahead = (int'(ring_cfg[ring].rptr) + int'(ring_cfg[ring].size) - int'(rec_wptr_q[ring]))
                % int'(ring_cfg[ring].size);
        issued = (int'(rec_iptr[ring]) + int'(ring_cfg[ring].size) - int'(rec_wptr_q[ring]))
                 % int'(ring_cfg[ring].size);
      end
      rec_rptr_back[ring] = rec_rptr_moved[ring] && !rec_cfg_change[ring] && ahead != 0 && ahead <= issued;
    end
  end

  // A new AW was issued in the previous cycle, by the ring issued last. An
  // error or restart of its ring since then means it will be discarded.
  assign rec_aw_new = awvalid && !rec_aw_open_q;
  assign rec_aw_ring = rec_issue_ring_q;
  assign rec_aw_dead  = (rec_aw_new ? rec_kill_q[rec_aw_ring] : rec_aw_dead_q)
                     || rec_kill[rec_aw_ring] || rec_cfg_change[rec_aw_ring];
  assign rec_aw_index = ring_ptr_t'(awaddr[AXI_ADDR_W-1:5] - ring_cfg[rec_aw_ring].base);

  always_comb begin
    rec_aw_expected = '0;
    if (ring_cfg[rec_aw_ring].size != '0) begin
      rec_aw_expected = ring_ptr_t'((int'(rec_wptr[rec_aw_ring]) + int'(rec_live[rec_aw_ring]))
                                    % int'(ring_cfg[rec_aw_ring].size));
    end
  end

  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      rec_fifo_known[ring]   = rec_fifo[ring].size() != 0;
      rec_popped_known[ring] = rec_popped[ring].size() != 0;
      rec_popped_head[ring]  = '0;
      if (rec_popped_known[ring]) begin
        rec_popped_head[ring] = rec_popped[ring][0];
      end
    end
  end

  always_comb begin
    rec_fifo_expected = rec_pending[fifo_wr_word*AXI_DATA_W+:AXI_DATA_W];
    if (fifo_wr_word == '0) begin
      rec_fifo_expected[31:24] = rec_seq[rec_pending_ring];
    end
  end

  always_comb begin
    rec_w_known    = rec_issued.size() != 0;
    rec_w_expected = '0;
    if (rec_w_known) begin
      rec_w_expected = rec_issued[0][w_beat*AXI_DATA_W+:AXI_DATA_W];
    end
  end

  always_ff @(posedge clk) begin
    rec_kill_q           <= rec_kill;
    rec_cfg_q            <= ring_cfg;
    rec_wptr_q           <= rec_wptr;
    rec_stopped_at_issue <= rec_stopped;
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      rec_enable_at_issue[ring] <= ring_cfg[ring].enable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_burst_head <= 0;
      rec_burst_tail <= 0;
      rec_issued.delete();
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        rec_fifo[ring].delete();
        rec_popped[ring].delete();
        rec_live[ring] <= 0;
      end
      rec_seq          <= '0;
      rec_wptr         <= '0;
      rec_iptr         <= '0;
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        rec_back_left[ring] <= 0;
      end
      rec_stopped      <= '0;
      rec_issue_ring_q <= 1'b0;
      rec_aw_open_q    <= 1'b0;
      rec_aw_dead_q    <= 1'b0;
    end else begin
      rec_aw_open_q <= awvalid && !awready;
      rec_aw_dead_q <= awvalid && !aw_fire && rec_aw_dead;

      // Source to FIFO
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (source_record[source].valid && source_ready[source]) begin
          rec_pending      <= source_record[source].record;
          rec_pending_ring <= source_record[source].ring;
        end
      end
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        if (fifo_wr_en[ring]) begin
          rec_building[ring][fifo_wr_word*AXI_DATA_W+:AXI_DATA_W] <= fifo_wr_data;
          if (fifo_wr_word == '0) begin
            rec_seq[ring] <= rec_seq[ring] + 1'b1;
          end
          if (fifo_wr_word == WORD_SEL_W'(RECORD_WORDS - 1)) begin
            rec_fifo[ring].push_back({fifo_wr_data, rec_building[ring][RECORD_W-AXI_DATA_W-1:0]});
          end
        end
      end

      // FIFO to issue, in FIFO order, and slots released in pop order
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        if (slot_free[ring] && rec_popped_known[ring]) begin
          void'(rec_popped[ring].pop_front());
        end
        if (head_pop[ring]) begin
          rec_popped[ring].push_back(head_slot[ring]);
        end
        if (head_pop[ring] && rec_fifo[ring].size() != 0) begin
          if (rec_issue[ring]) begin
            rec_issued.push_back(rec_fifo[ring][0]);
            rec_issue_ring_q <= 1'(ring);
          end
          void'(rec_fifo[ring].pop_front());
        end
      end
      if (w_fire && wlast && rec_w_known) begin
        void'(rec_issued.pop_front());
      end

      // Bursts and the reference WPTR
      for (int entry = 0; entry < REC_BURST_SLOTS; entry++) begin
        if (rec_kill[rec_bursts[entry].ring]) begin
          rec_bursts[entry].live <= 1'b0;
        end
      end
      if (b_fire && rec_head_known) begin
        rec_burst_head <= rec_burst_head + 1;
      end
      if (aw_fire) begin
        rec_bursts[rec_burst_tail%REC_BURST_SLOTS] <= '{
            ring: rec_aw_ring,
            index: rec_aw_index,
            live: !rec_aw_dead
        };
        rec_burst_tail <= rec_burst_tail + 1;
      end
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        if (rec_kill[ring]) begin
          rec_live[ring] <= 0;
        end else begin
          rec_live[ring] <= rec_live[ring] + int'(aw_fire && !rec_aw_dead && rec_aw_ring == 1'(ring))
                          - int'(rec_b_live && rec_head.ring == 1'(ring));
        end
        if (ring_restart[ring]) begin
          rec_wptr[ring] <= '0;
        end else if (rec_b_okay && rec_head.ring == 1'(ring)) begin
          rec_wptr[ring] <= rec_wptr[ring] == ring_cfg[ring].size - 1'b1 ? '0 : rec_wptr[ring] + 1'b1;
        end
        if (rec_b_live && !rec_b_okay && rec_head.ring == 1'(ring)) begin
          rec_stopped[ring] <= 1'b1;
        end else if (ring_resume[ring]) begin
          rec_stopped[ring] <= 1'b0;
        end

        // An error issues again from WPTR
        if (ring_restart[ring]) begin
          rec_iptr[ring] <= '0;
        end else if (rec_ring_error[ring]) begin
          rec_iptr[ring] <= rec_wptr[ring];
        end else if (rec_issue[ring]) begin
          rec_iptr[ring] <= rec_iptr_next[ring];
        end

        if (rec_kill[ring]) begin
          rec_back_left[ring] <= 0;
        end else if (rec_rptr_back[ring]) begin
          rec_back_left[ring] <= rec_span[ring] - int'(rec_ring_okay[ring]);
        end else if (rec_rptr_moved[ring]) begin
          rec_back_left[ring] <= 0;
        end else if (rec_back_left[ring] != 0 && rec_ring_okay[ring]) begin
          rec_back_left[ring] <= rec_back_left[ring] - 1;
        end
      end
    end
  end

  a_rec_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_count - b_count + int'(awvalid) <= MAX_OUTSTANDING)
  else $error("%m: %0d bursts issued and unanswered", aw_count - b_count + int'(awvalid));

  a_rec_fifo_ring :
  assert property (@(posedge clk) disable iff (!rst_n) |fifo_wr_en |-> fifo_wr_en[rec_pending_ring])
  else $error("%m: record written into the other ring's FIFO");

  a_rec_fifo_data :
  assert property (@(posedge clk) disable iff (!rst_n) |fifo_wr_en |-> fifo_wr_data == rec_fifo_expected)
  else
    $error(
        "%m: FIFO word %0d is 0x%08h, expected 0x%08h",
        fifo_wr_word,
        fifo_wr_data,
        rec_fifo_expected
    );

  a_rec_pop_known :
  assert property (@(posedge clk) disable iff (!rst_n) (head_pop & ~rec_fifo_known) == '0)
  else $error("%m: a record left a FIFO that holds none");

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_rec_free
    a_rec_free_in_pop_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_free[ring] |-> rec_popped_known[ring] && fifo_rd_slot == rec_popped_head[ring])
    else
      $error(
          "%m: ring %0d released slot %0d, expected %0d", ring, fifo_rd_slot, rec_popped_head[ring]
      );
  end

  a_rec_w_data :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> rec_w_known && wdata == rec_w_expected)
  else $error("%m: beat %0d is 0x%08h, expected 0x%08h", w_beat, wdata, rec_w_expected);

  a_rec_okay_at_wptr :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_b_live |-> rec_head.index == rec_wptr[rec_head.ring])
  else
    $error(
        "%m: response for record %0d while WPTR is %0d", rec_head.index, rec_wptr[rec_head.ring]
    );

  a_rec_aw_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire && !rec_aw_dead |-> rec_aw_index == rec_aw_expected)
  else $error("%m: burst to record %0d, expected %0d", rec_aw_index, rec_aw_expected);

  a_rec_aw_base :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire && !rec_aw_dead |-> awaddr[AXI_ADDR_W-1:5] ==
      ring_cfg[rec_aw_ring].base + RING_BASE_W'(rec_aw_index))
  else $error("%m: burst address 0x%08h outside its ring", awaddr);

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_rec_rptr
    a_rec_no_overwrite :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_issue_checked[ring] && !ring_full_drop[ring] |-> !rec_full[ring])
    else
      $error(
          "%m: ring %0d record issued to %0d with RPTR %0d", ring, rec_iptr[ring], ring_cfg[ring].rptr
      );

    a_rec_full_drop :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_issue_checked[ring] && ring_full_drop[ring] |-> rec_full[ring])
    else
      $error(
          "%m: ring %0d record dropped at %0d with RPTR %0d", ring, rec_iptr[ring], ring_cfg[ring].rptr
      );

    // WPTR reaches RPTR only by an RPTR write back onto an issued record
    a_wptr_behind_rptr :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_okay[ring] && !ring_restart[ring] && rec_back_left[ring] == 0
        |=> ring_wptr[ring] != ring_cfg[ring].rptr || ring_restart[ring] || rec_rptr_back[ring])
    else $error("%m: ring %0d WPTR reached RPTR", ring);
  end

  a_rec_issue_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_aw_new |-> !rec_stopped_at_issue[rec_aw_ring] && rec_enable_at_issue[rec_aw_ring])
  else $error("%m: burst issued on a stopped or disabled ring");

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_rec_wptr
    a_rec_wptr :
    assert property (@(posedge clk) disable iff (!rst_n) ring_wptr[ring] == rec_wptr[ring])
    else $error("%m: ring %0d WPTR %0d, expected %0d", ring, ring_wptr[ring], rec_wptr[ring]);
  end

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == |($past(
      irq_status
  ) & $past(
      irq_enable
  )))
  else $error("%m: irq does not follow IRQ_STATUS and IRQ_ENABLE");

  a_irq_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(irq))
  else $error("%m: unknown irq");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic [2:0] records_offered;

  always_comb begin
    records_offered = '0;
    for (int unsigned source = 0; source < NUM_SOURCES; source++) begin
      records_offered = records_offered + 3'(source_record[source].valid);
    end
  end

  c_shadow_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      access_refused && paddr inside {REG_CH_PRN, REG_CH_CODE_FRAC, REG_CH_CODE_RATE,
      REG_CH_CARR_PHASE, REG_CH_CARR_FREQ, REG_CH_SPACING, REG_CH_MODE});

  c_commit_refused :
  cover property (@(posedge clk) disable iff (!rst_n) access_refused && paddr == REG_CH_COMMIT);

  c_job_push_refused :
  cover property (@(posedge clk) disable iff (!rst_n) access_refused && paddr == REG_JOB_PUSH);

  c_capture_refused :
  cover property (@(posedge clk) disable iff (!rst_n) access_refused && paddr == REG_SNAP_CTRL);

  c_sleep_request_refused :
  cover property (@(posedge clk) disable iff (!rst_n) access_refused && paddr == REG_SLEEP_REQ);

  c_records_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) records_offered >= 3'd2);

  c_ring_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
      irq_status[IRQ_MRING_DROP] || irq_status[IRQ_BRING_DROP]);

  c_axi_error :
  cover property (@(posedge clk) disable iff (!rst_n) b_fire && bresp != AXI_RESP_OKAY);

endmodule

bind mnm_host mnm_host_chk u_host_chk (
    .clk             (core_clk),
    .rst_n           (core_rst_n),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr),
    .awid            (awid),
    .awaddr          (awaddr),
    .awlen           (awlen),
    .awsize          (awsize),
    .awburst         (awburst),
    .awlock          (awlock),
    .awcache         (awcache),
    .awprot          (awprot),
    .awvalid         (awvalid),
    .awready         (awready),
    .wdata           (wdata),
    .wstrb           (wstrb),
    .wlast           (wlast),
    .wvalid          (wvalid),
    .wready          (wready),
    .bid             (bid),
    .bresp           (bresp),
    .bvalid          (bvalid),
    .bready          (bready),
    .irq             (irq),
    .source_record   (source_record),
    .source_ready    (source_ready),
    .pwr_host_drain  (pwr_host_drain),
    .host_pwr_drained(host_pwr_drained),
    .host_tbase_cfg  (host_tbase_cfg),
    .host_pwr_cfg    (host_pwr_cfg),
    .host_acq_push   (host_acq_push),
    .host_acq_capture(host_acq_capture),
    .host_snap_cfg   (host_snap_cfg),
    .snap_capture    (u_regs.snap_capture),
    .host_trk_commit (host_trk_commit),
    .host_loop_cfg   (host_loop_cfg),
    .ring_cfg        (ring_cfg),
    .ring_restart    (ring_restart),
    .ring_wptr       (ring_wptr),
    .ring_okay       (ring_okay),
    .ring_lost       (ring_lost),
    .fifo_wr_en      (fifo_wr_en),
    .fifo_wr_word    (fifo_wr_word),
    .head_valid      (head_valid),
    .head_pop        (head_pop),
    .slot_free       (slot_free),
    .irq_status      (irq_status),
    .irq_enable      (irq_enable),
    .beat_push       (u_axi.read_pending_q),
    .beat_push_ready (u_axi.beat_wr_ready),
    .issue_index     (u_axi.iptr_q),
    .issue_addr      (u_axi.addr_q),
    .ring_resume     (ring_resume),
    .ring_full_drop  (ring_full_drop),
    .fifo_wr_data    (fifo_wr_data),
    .head_slot       (head_slot),
    .fifo_rd_slot    (fifo_rd_slot)
);

`endif
