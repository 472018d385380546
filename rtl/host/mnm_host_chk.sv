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

    // Internal state
    input ring_cfg_t [ NUM_RINGS-1:0]                  ring_cfg,
    input logic      [ NUM_RINGS-1:0]                  ring_restart,
    input ring_ptr_t [ NUM_RINGS-1:0]                  ring_wptr,
    input logic      [ NUM_RINGS-1:0]                  ring_okay,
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
    input logic      [ NUM_RINGS-1:0][RING_BASE_W-1:0] issue_addr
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
  a_apb_zero_wait :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> pready)
  else $error("%m: pready low out of reset");

  a_apb_error_in_access :
  assert property (@(posedge clk) pslverr |-> psel && penable && pready)
  else $error("%m: pslverr outside an access phase");

  a_apb_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pwrite |-> !$isunknown(
      {prdata, pslverr}
  ))
  else $error("%m: unknown read response");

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
  assert property (@(posedge clk) disable iff (!rst_n) pwr_host_drain |-> source_ready == '0)
  else $error("%m: record taken while records are blocked");

  a_drained_no_response_due :
  assert property (@(posedge clk) disable iff (!rst_n) host_pwr_drained |-> aw_count == b_count && !awvalid)
  else $error("%m: drained with %0d bursts awaiting a response", aw_count - b_count);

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

    // Holds for software that only moves RPTR forward up to WPTR
    a_wptr_behind_rptr :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_okay[ring] && !ring_restart[ring]
        |=> ring_wptr[ring] != ring_cfg[ring].rptr || ring_restart[ring])
    else $error("%m: ring %0d WPTR reached RPTR", ring);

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
  logic       access_refused;
  logic [2:0] records_offered;

  assign access_refused = psel && penable && pready && pwrite && pslverr;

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
    .ring_cfg        (ring_cfg),
    .ring_restart    (ring_restart),
    .ring_wptr       (ring_wptr),
    .ring_okay       (ring_okay),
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
    .issue_addr      (u_axi.addr_q)
);

`endif
