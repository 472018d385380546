// =============================================================================
// mnm_host_rec_fv.sv : host record path against a free environment
// =============================================================================

module mnm_host_rec_fv
  import mnm_pkg::*;
  import mnm_host_pkg::*;
#(
    parameter int unsigned FIFO_SLOTS     = 2,
    parameter int unsigned ACTIVE_SOURCES = 2,
    parameter int unsigned MAX_RING_SIZE  = 4,
    parameter int unsigned DATA_BITS      = 3,
    parameter bit          FULL_PATH      = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Record sources and sleep block
    input logic [ACTIVE_SOURCES-1:0]                                  env_valid,
    input logic [ACTIVE_SOURCES-1:0]                                  env_ring,
    input logic [ACTIVE_SOURCES-1:0][RECORD_WORDS-1:0][DATA_BITS-1:0] env_data,
    input logic                                                       env_block,

    // FIFO heads when the arbiter and FIFOs are left out
    input logic  [NUM_RINGS-1:0]                 env_head_valid,
    input logic  [NUM_RINGS-1:0]                 env_head_acq,
    input slot_t [NUM_RINGS-1:0]                 env_head_slot,
    input logic  [NUM_RINGS-1:0][AXI_DATA_W-1:0] env_rd_data,

    // Accepted ring register writes
    input logic [NUM_RINGS-1:0] env_reg_write,
    input logic [          2:0] env_reg_field,
    input logic [         31:0] env_pwdata,

    // AXI slave
    input logic       awready,
    input logic       wready,
    input logic [1:0] bresp,
    input logic       bvalid
);

  localparam int unsigned SLOT_INDEX_W = $clog2(FIFO_SLOTS);
  localparam int unsigned OUT_W = 3;
  localparam int unsigned SMALL_W = 3;
  localparam int unsigned WATCH_W = 3;
  localparam int unsigned COUNT_W = WATCH_W + 1;
  localparam logic [WORD_SEL_W-1:0] LAST_WORD = WORD_SEL_W'(RECORD_WORDS - 1);
  localparam ring_ptr_t MIN_RING_SIZE = ring_ptr_t'(2);

  // ===========================================================================
  // Design under test
  // ===========================================================================
  ring_cfg_t   [  NUM_RINGS-1:0]                   ring_cfg;
  logic        [  NUM_RINGS-1:0]                   ring_restart;
  logic        [  NUM_RINGS-1:0]                   ring_resume;
  ring_ptr_t   [  NUM_RINGS-1:0]                   ring_wptr;
  logic        [  NUM_RINGS-1:0]                   ring_run;
  logic        [  NUM_RINGS-1:0]                   ring_fifo_drop;
  logic        [  NUM_RINGS-1:0]                   ring_stop_drop;
  logic        [  NUM_RINGS-1:0]                   ring_full_drop;
  logic        [  NUM_RINGS-1:0]                   ring_lost;
  logic        [  NUM_RINGS-1:0]                   ring_error;
  logic        [  NUM_RINGS-1:0]                   ring_okay;
  logic        [  NUM_RINGS-1:0][             3:0] ring_flags;
  logic        [  NUM_RINGS-1:0][DROP_COUNT_W-1:0] ring_drops;
  logic                                            acq_done;
  logic                                            arb_busy;
  logic                                            axi_idle;

  record_req_t [NUM_SOURCES-1:0]                   source_record;
  logic        [NUM_SOURCES-1:0]                   source_ready;
  logic        [  NUM_RINGS-1:0]                   fifo_full;
  logic        [  NUM_RINGS-1:0]                   fifo_wr_en;
  logic        [ WORD_SEL_W-1:0]                   fifo_wr_word;
  logic        [ AXI_DATA_W-1:0]                   fifo_wr_data;
  logic                                            fifo_wr_acq;
  logic        [  NUM_RINGS-1:0]                   head_valid;
  slot_t       [  NUM_RINGS-1:0]                   head_slot;
  logic        [  NUM_RINGS-1:0]                   head_acq;
  logic        [  NUM_RINGS-1:0]                   head_pop;
  logic        [  NUM_RINGS-1:0]                   fifo_rd_en;
  slot_t                                           fifo_rd_slot;
  logic        [ WORD_SEL_W-1:0]                   fifo_rd_word;
  logic        [  NUM_RINGS-1:0][  AXI_DATA_W-1:0] fifo_rd_data;
  logic        [  NUM_RINGS-1:0]                   slot_free;

  logic        [   AXI_ID_W-1:0]                   awid;
  logic        [ AXI_ADDR_W-1:0]                   awaddr;
  logic        [            7:0]                   awlen;
  logic        [            2:0]                   awsize;
  logic        [            1:0]                   awburst;
  logic                                            awlock;
  logic        [            3:0]                   awcache;
  logic        [            2:0]                   awprot;
  logic                                            awvalid;
  logic        [ AXI_DATA_W-1:0]                   wdata;
  logic        [            3:0]                   wstrb;
  logic                                            wlast;
  logic                                            wvalid;
  logic                                            bready;

  // Ring registers
  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring_regs
    mnm_host_ring_regs u_ring_regs (
        .clk         (clk),
        .rst_n       (rst_n),
        .reg_write   (env_reg_write[ring]),
        .reg_field   (env_reg_field),
        .pwdata      (env_pwdata),
        .fifo_drop   (ring_fifo_drop[ring]),
        .stop_drop   (ring_stop_drop[ring]),
        .full_drop   (ring_full_drop[ring]),
        .lost_drop   (ring_lost[ring]),
        .error       (ring_error[ring]),
        .ring_cfg    (ring_cfg[ring]),
        .ring_restart(ring_restart[ring]),
        .ring_resume (ring_resume[ring]),
        .ring_flags  (ring_flags[ring]),
        .ring_drops  (ring_drops[ring])
    );
  end

  // Sources, the unused ones idle. The design never looks at record data
  // beyond the type, so a few free bits per word tell the words apart.
  record_req_t [ACTIVE_SOURCES-1:0] env_record;

  always_comb begin
    for (int source = 0; source < ACTIVE_SOURCES; source++) begin
      env_record[source]       = '0;
      env_record[source].valid = env_valid[source];
      env_record[source].ring  = ring_e'(env_ring[source]);
      for (int word = 0; word < RECORD_WORDS; word++) begin
        env_record[source].record[word*AXI_DATA_W+:DATA_BITS] = env_data[source][word];
      end
    end
  end

  always_comb begin
    source_record = '0;
    for (int source = 0; source < ACTIVE_SOURCES; source++) begin
      source_record[source] = env_record[source];
    end
  end

  if (FULL_PATH) begin : g_path
    mnm_host_rec_arb u_rec_arb (
        .clk          (clk),
        .rst_n        (rst_n),
        .source_record(source_record),
        .source_ready (source_ready),
        .block        (env_block),
        .busy         (arb_busy),
        .ring_run     (ring_run),
        .fifo_full    (fifo_full),
        .fifo_wr_en   (fifo_wr_en),
        .fifo_wr_word (fifo_wr_word),
        .fifo_wr_data (fifo_wr_data),
        .fifo_wr_acq  (fifo_wr_acq),
        .fifo_drop    (ring_fifo_drop),
        .stop_drop    (ring_stop_drop)
    );

    // Record FIFOs at the reduced depth
    for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_fifo
      logic [SLOT_INDEX_W-1:0] fifo_head_slot;

      mnm_host_ring #(
          .SLOTS(FIFO_SLOTS)
      ) u_fifo (
          .clk       (clk),
          .rst_n     (rst_n),
          .wr_en     (fifo_wr_en[ring]),
          .wr_word   (fifo_wr_word),
          .wr_data   (fifo_wr_data),
          .wr_acq    (fifo_wr_acq),
          .full      (fifo_full[ring]),
          .head_valid(head_valid[ring]),
          .head_slot (fifo_head_slot),
          .head_acq  (head_acq[ring]),
          .head_pop  (head_pop[ring]),
          .rd_en     (fifo_rd_en[ring]),
          .rd_slot   (fifo_rd_slot[SLOT_INDEX_W-1:0]),
          .rd_word   (fifo_rd_word),
          .rd_data   (fifo_rd_data[ring]),
          .slot_free (slot_free[ring])
      );

      assign head_slot[ring] = SLOT_W'(fifo_head_slot);
    end
  end else begin : g_heads
    // The issue logic sees FIFO heads straight from the environment
    assign source_ready   = '0;
    assign arb_busy       = 1'b0;
    assign fifo_wr_en     = '0;
    assign fifo_wr_word   = '0;
    assign fifo_wr_data   = '0;
    assign fifo_wr_acq    = 1'b0;
    assign ring_fifo_drop = '0;
    assign ring_stop_drop = '0;
    assign fifo_full      = '0;
    assign head_valid     = env_head_valid;
    assign head_acq       = env_head_acq;
    assign head_slot      = env_head_slot;
    assign fifo_rd_data   = env_rd_data;
  end

  // The sleep drain hold is left out of this environment
  mnm_host_axi u_axi (
      .clk         (clk),
      .rst_n       (rst_n),
      .hold        (1'b0),
      .ring_cfg    (ring_cfg),
      .ring_restart(ring_restart),
      .ring_resume (ring_resume),
      .ring_wptr   (ring_wptr),
      .ring_run    (ring_run),
      .head_valid  (head_valid),
      .head_slot   (head_slot),
      .head_acq    (head_acq),
      .head_pop    (head_pop),
      .rd_en       (fifo_rd_en),
      .rd_slot     (fifo_rd_slot),
      .rd_word     (fifo_rd_word),
      .rd_data     (fifo_rd_data),
      .slot_free   (slot_free),
      .full_drop   (ring_full_drop),
      .ring_error  (ring_error),
      .ring_okay   (ring_okay),
      .ring_lost   (ring_lost),
      .acq_done    (acq_done),
      .idle        (axi_idle),
      .awid        (awid),
      .awaddr      (awaddr),
      .awlen       (awlen),
      .awsize      (awsize),
      .awburst     (awburst),
      .awlock      (awlock),
      .awcache     (awcache),
      .awprot      (awprot),
      .awvalid     (awvalid),
      .awready     (awready),
      .wdata       (wdata),
      .wstrb       (wstrb),
      .wlast       (wlast),
      .wvalid      (wvalid),
      .wready      (wready),
      .bid         ('0),
      .bresp       (bresp),
      .bvalid      (bvalid),
      .bready      (bready)
  );

  // ===========================================================================
  // Observed events
  // ===========================================================================
  logic                   aw_fire;
  logic                   w_fire;
  logic                   b_fire;
  logic                   w_start;
  logic [  NUM_RINGS-1:0] issue;
  logic [  NUM_RINGS-1:0] accept;
  logic [NUM_SOURCES-1:0] handshake;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign issue   = head_pop & ~ring_full_drop;
  assign accept  = fifo_wr_en & {NUM_RINGS{fifo_wr_word == '0}};

  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_handshake
    assign handshake[source] = source_record[source].valid && source_ready[source];
  end

  // Reset for the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // Free constants of the watched record
  logic                  watch_ring_q;
  logic [   WATCH_W-1:0] watch_index_q;
  logic [WORD_SEL_W-1:0] watch_word_q;

  always_ff @(posedge clk) begin
    watch_ring_q  <= watch_ring_q;
    watch_index_q <= watch_index_q;
    watch_word_q  <= watch_word_q;
  end

  // ===========================================================================
  // Reference state
  // ===========================================================================
  // Bursts, beats and responses
  logic [     OUT_W-1:0] out_count_q;
  logic [     OUT_W-1:0] done_count_q;
  logic [       OUT_W:0] aw_lead_q;
  logic [WORD_SEL_W-1:0] w_beat_q;

  assign w_start = w_fire && w_beat_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q  <= '0;
      done_count_q <= '0;
      aw_lead_q    <= '0;
      w_beat_q     <= '0;
    end else begin
      out_count_q  <= out_count_q + OUT_W'(aw_fire) - OUT_W'(b_fire);
      done_count_q <= done_count_q + OUT_W'(w_fire && wlast) - OUT_W'(b_fire);
      aw_lead_q    <= aw_lead_q + (OUT_W + 1)'(aw_fire) - (OUT_W + 1)'(w_start);
      if (w_fire) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
    end
  end

  // Previous-cycle copies
  logic                             awvalid_q;
  logic                             aw_open_q;
  logic        [    AXI_ADDR_W-1:0] awaddr_q;
  logic                             w_open_q;
  logic        [    AXI_DATA_W-1:0] wdata_q;
  logic                             wlast_q;
  logic                             b_open_q;
  logic        [               1:0] bresp_q;
  logic        [     NUM_RINGS-1:0] enable_q;
  ring_cfg_t   [     NUM_RINGS-1:0] ring_cfg_q;
  logic        [   NUM_SOURCES-1:0] source_open_q;
  record_req_t [ACTIVE_SOURCES-1:0] env_record_q;

  always_ff @(posedge clk) begin
    awvalid_q     <= awvalid;
    aw_open_q     <= awvalid && !awready;
    awaddr_q      <= awaddr;
    w_open_q      <= wvalid && !wready;
    wdata_q       <= wdata;
    wlast_q       <= wlast;
    b_open_q      <= bvalid && !bready;
    bresp_q       <= bresp;
    ring_cfg_q    <= ring_cfg;
    source_open_q <= {NUM_SOURCES{rst_n}} & ~source_ready;
    env_record_q  <= env_record;
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      enable_q[ring] <= ring_cfg[ring].enable;
    end
  end

  // Outstanding bursts in address order, as the specification describes them
  typedef struct packed {
    logic      ring;
    ring_ptr_t index;
    logic      live;
  } burst_t;

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);

  burst_t    [QUEUE_DEPTH-1:0]            burst_q;
  logic      [QUEUE_PTR_W-1:0]            burst_head_q;
  logic      [QUEUE_PTR_W-1:0]            burst_tail_q;
  burst_t                                 burst_head;
  logic                                   b_live;
  logic                                   b_okay;
  logic      [  NUM_RINGS-1:0]            kill;
  logic      [  NUM_RINGS-1:0]            kill_q;
  logic      [  NUM_RINGS-1:0]            stopped_q;
  logic      [  NUM_RINGS-1:0]            stopped_at_issue_q;
  logic      [  NUM_RINGS-1:0]            cfg_change;
  ring_ptr_t [  NUM_RINGS-1:0]            wptr_q;
  logic      [  NUM_RINGS-1:0][OUT_W-1:0] live_count;

  logic                                   aw_ring;
  logic                                   aw_new;
  logic                                   aw_dead;
  logic                                   aw_dead_q;
  ring_ptr_t                              aw_index;
  ring_ptr_t                              aw_expected;
  ring_ptr_t                              aw_next;

  assign burst_head = burst_q[burst_head_q];
  assign b_live     = b_fire && burst_head.live && !ring_restart[burst_head.ring];
  assign b_okay     = b_live && bresp == AXI_RESP_OKAY;

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring_ref
    assign kill[ring] = ring_restart[ring] || (b_live && !b_okay && burst_head.ring == ring);
    assign cfg_change[ring] = ring_cfg[ring].base != ring_cfg_q[ring].base
                           || ring_cfg[ring].size != ring_cfg_q[ring].size;

    always_comb begin
      live_count[ring] = '0;
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (QUEUE_PTR_W'(entry - int'(burst_head_q)) < QUEUE_PTR_W'(out_count_q)
            && burst_q[entry].live && burst_q[entry].ring == ring) begin
          live_count[ring] = live_count[ring] + 1'b1;
        end
      end
    end

    // WPTR moves to 0 on a restart and by one on each OKAY of a live burst
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wptr_q[ring]    <= '0;
        stopped_q[ring] <= 1'b0;
      end else begin
        if (ring_restart[ring]) begin
          wptr_q[ring] <= '0;
        end else if (b_okay && burst_head.ring == ring) begin
          wptr_q[ring] <= wptr_q[ring] == ring_cfg[ring].size - 1'b1 ? '0 : wptr_q[ring] + 1'b1;
        end
        if (b_live && !b_okay && burst_head.ring == ring) begin
          stopped_q[ring] <= 1'b1;
        end else if (ring_resume[ring]) begin
          stopped_q[ring] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    kill_q             <= kill;
    stopped_at_issue_q <= stopped_q;
  end

  // A burst is discarded by an error or restart of its ring between its issue
  // and its response. The issue cycle is the one before AWVALID rises.
  // Ring arithmetic runs on three bits, enough for a ring of four records
  // and four bursts outstanding
  typedef logic [SMALL_W-1:0] small_t;

  function automatic small_t ring_wrap(input small_t value, input ring_ptr_t size);
    small_t result;
    result = value;
    for (int step = 0; step < 3; step++) begin
      if (result >= small_t'(size) && size != '0) begin
        result = result - small_t'(size);
      end
    end
    return result;
  endfunction

  assign aw_ring = awaddr[AXI_ADDR_W-1];
  assign aw_new = awvalid && !aw_open_q;
  assign aw_dead = (aw_new ? kill_q[aw_ring] : aw_dead_q) || kill[aw_ring] || cfg_change[aw_ring];
  assign aw_index = ring_ptr_t'(awaddr[8:5]);
  assign aw_expected = ring_ptr_t'(ring_wrap(
      small_t'(wptr_q[aw_ring]) + small_t'(live_count[aw_ring]), ring_cfg[aw_ring].size
  ));
  assign aw_next = ring_ptr_t'(ring_wrap(small_t'(aw_index) + 1'b1, ring_cfg[aw_ring].size));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_dead_q <= 1'b0;
    end else begin
      aw_dead_q <= awvalid && !aw_fire && aw_dead;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_head_q <= '0;
      burst_tail_q <= '0;
    end else begin
      if (aw_fire) begin
        burst_tail_q <= burst_tail_q + 1'b1;
      end
      if (b_fire) begin
        burst_head_q <= burst_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (kill[burst_q[entry].ring]) begin
        burst_q[entry].live <= 1'b0;
      end
    end
    if (aw_fire) begin
      burst_q[burst_tail_q] <= '{ring: aw_ring, index: aw_index, live: !aw_dead};
    end
  end

  // Slots popped and not yet released, per ring in pop order
  slot_t [NUM_RINGS-1:0][QUEUE_DEPTH-1:0] popped_slot_q;
  logic  [NUM_RINGS-1:0][QUEUE_PTR_W-1:0] popped_head_q;
  logic  [NUM_RINGS-1:0][  QUEUE_PTR_W:0] popped_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_head_q  <= '0;
      popped_count_q <= '0;
    end else begin
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        if (slot_free[ring]) begin
          popped_head_q[ring] <= popped_head_q[ring] + 1'b1;
        end
        popped_count_q[ring] <= popped_count_q[ring] + (QUEUE_PTR_W + 1)'(head_pop[ring])
                              - (QUEUE_PTR_W + 1)'(slot_free[ring]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      if (head_pop[ring]) begin
        popped_slot_q[ring][QUEUE_PTR_W'(popped_head_q[ring] + QUEUE_PTR_W'(popped_count_q[ring]))]
            <= head_slot[ring];
      end
    end
  end

  // Records: the last one taken from a source, and the accepted count per ring
  record_t                       pending_record_q;
  logic                          pending_ring_q;
  logic    [ NUM_RINGS-1:0][7:0] seq_q;
  logic    [AXI_DATA_W-1:0]      fifo_expected;

  always_ff @(posedge clk) begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (handshake[source]) begin
        pending_record_q <= source_record[source].record;
        pending_ring_q   <= source_record[source].ring;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else begin
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        if (accept[ring]) begin
          seq_q[ring] <= seq_q[ring] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    fifo_expected = pending_record_q[fifo_wr_word*AXI_DATA_W+:AXI_DATA_W];
    if (fifo_wr_word == '0) begin
      fifo_expected[31:24] = seq_q[pending_ring_q];
    end
  end

  // Watched record: the one accepted as number watch_index_q into its ring
  typedef enum logic [2:0] {
    WATCH_WAIT,
    WATCH_HELD,
    WATCH_QUEUED,
    WATCH_ON_W,
    WATCH_DONE
  } watch_e;

  logic   [ NUM_RINGS-1:0][COUNT_W-1:0] accept_count_q;
  logic   [ NUM_RINGS-1:0][COUNT_W-1:0] pop_count_q;
  logic   [ NUM_RINGS-1:0][COUNT_W-1:0] writing_index_q;
  logic   [       OUT_W:0]              w_lag_q;
  logic   [       OUT_W:0]              watch_wait_q;
  logic   [AXI_DATA_W-1:0]              watch_data_q;
  logic                                 watch_captured_q;
  watch_e                               watch_state_q;
  logic   [   COUNT_W-1:0]              fifo_wr_index;
  logic                                 watch_write;
  logic                                 watch_pop;

  assign fifo_wr_index = fifo_wr_word == '0 ? accept_count_q[watch_ring_q]
                                            : writing_index_q[watch_ring_q];
  assign watch_write   = fifo_wr_en[watch_ring_q] && fifo_wr_word == watch_word_q
                      && fifo_wr_index == COUNT_W'(watch_index_q);
  assign watch_pop = head_pop[watch_ring_q] && pop_count_q[watch_ring_q] == COUNT_W'(watch_index_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_count_q   <= '0;
      pop_count_q      <= '0;
      writing_index_q  <= '0;
      w_lag_q          <= '0;
      watch_wait_q     <= '0;
      watch_captured_q <= 1'b0;
      watch_state_q    <= WATCH_WAIT;
    end else begin
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        if (accept[ring]) begin
          writing_index_q[ring] <= accept_count_q[ring];
          if (accept_count_q[ring] != '1) begin
            accept_count_q[ring] <= accept_count_q[ring] + 1'b1;
          end
        end
        if (head_pop[ring] && pop_count_q[ring] != '1) begin
          pop_count_q[ring] <= pop_count_q[ring] + 1'b1;
        end
      end
      w_lag_q <= w_lag_q + (OUT_W + 1)'(|issue) - (OUT_W + 1)'(w_start);

      if (watch_write) begin
        watch_captured_q <= 1'b1;
      end

      unique case (watch_state_q)
        WATCH_WAIT: begin
          if (watch_pop) begin
            watch_state_q <= ring_full_drop[watch_ring_q] ? WATCH_DONE : WATCH_QUEUED;
            watch_wait_q  <= w_lag_q - (OUT_W + 1)'(w_start);
          end
        end
        WATCH_QUEUED: begin
          if (w_start) begin
            if (watch_wait_q == '0) begin
              watch_state_q <= WATCH_ON_W;
            end else begin
              watch_wait_q <= watch_wait_q - 1'b1;
            end
          end
        end
        WATCH_ON_W: begin
          if (w_fire && wlast) begin
            watch_state_q <= WATCH_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (watch_write) begin
      watch_data_q <= fifo_wr_data;
    end
  end

  logic watch_beat;

  assign watch_beat = w_fire && w_beat_q == watch_word_q
                   && (watch_state_q == WATCH_ON_W || (watch_state_q == WATCH_QUEUED && w_start
                                                        && watch_wait_q == '0));

`ifdef FORMAL
  // ===========================================================================
  // Environment
  // ===========================================================================
  always_comb begin
    assume (rst_n == !init_q);
  end

  // Sources hold valid and data until ready
  for (genvar source = 0; source < ACTIVE_SOURCES; source++) begin : g_source_env
    always_comb begin
      if (!init_q && source_open_q[source] && env_record_q[source].valid) begin
        assume (env_record[source] == env_record_q[source]);
      end
    end
  end

  // Register writes follow the refusal rules of the register file and the
  // software rule that RPTR moves forward up to WPTR. Each ring's base
  // carries its index in bit 26, so that the burst address names the ring,
  // and is 16 records aligned, so that address bits 8:5 are the index.
  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_reg_env
    ring_ptr_t new_value;
    ring_ptr_t new_distance;
    ring_ptr_t wptr_distance;

    assign new_value = env_pwdata[15:0];
    assign new_distance = ring_ptr_t'(ring_wrap(
        small_t'(new_value + ring_cfg[ring].size - ring_cfg[ring].rptr), ring_cfg[ring].size
    ));
    assign wptr_distance = ring_ptr_t'(ring_wrap(
        small_t'(ring_wptr[ring] + ring_cfg[ring].size - ring_cfg[ring].rptr), ring_cfg[ring].size
    ));

    always_comb begin
      if (env_reg_write[ring]) begin
        unique case (env_reg_field)
          RING_BASE: begin
            assume (!ring_cfg[ring].enable);
            assume (env_pwdata[31] == 1'(ring) && env_pwdata[30:13] == '0 && env_pwdata[8:5] == '0);
          end
          RING_SIZE: begin
            assume (!ring_cfg[ring].enable);
            assume (new_value >= MIN_RING_SIZE && new_value <= ring_ptr_t'(MAX_RING_SIZE));
            assume (new_value > ring_cfg[ring].rptr);
          end
          RING_RPTR: begin
            assume (new_value < ring_cfg[ring].size);
            assume (new_distance <= wptr_distance || !ring_run[ring]);
          end
          RING_CTRL: begin
            assume (!env_pwdata[0] || ring_cfg[ring].base[RING_BASE_W-1] == 1'(ring));
          end
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    assume (!(&env_reg_write));
  end

  // A FIFO head stays until it is popped
  logic  [NUM_RINGS-1:0] head_open_q;
  slot_t [NUM_RINGS-1:0] head_slot_q;
  logic  [NUM_RINGS-1:0] head_acq_q;

  always_ff @(posedge clk) begin
    head_open_q <= {NUM_RINGS{rst_n}} & head_valid & ~head_pop;
    head_slot_q <= head_slot;
    head_acq_q  <= head_acq;
  end

  if (!FULL_PATH) begin : g_head_env
    for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring
      always_comb begin
        if (!init_q && head_open_q[ring]) begin
          assume (env_head_valid[ring] && env_head_slot[ring] == head_slot_q[ring]
                  && env_head_acq[ring] == head_acq_q[ring]);
        end
      end
    end
  end

  // The slave answers only bursts whose address and last beat it has taken,
  // and holds a response until it is taken. The pointer proofs let it answer
  // once the address is taken, which admits more traces and reaches the
  // responses at a third of the depth.
  always_comb begin
    if (bvalid) begin
      assume (out_count_q != '0);
`ifndef FV_WPTR
      assume (done_count_q != '0);
`endif
    end
    if (!init_q && b_open_q) begin
      assume (bvalid && bresp == bresp_q);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
`ifdef FV_AXI
  // At most four bursts from issue to response
  a_outstanding :
  assert property (@(posedge clk) !rst_n || out_count_q + OUT_W'(awvalid) <= OUT_W'(MAX_OUTSTANDING));

  // The address of a burst is presented no later than its first beat
  a_aw_before_w :
  assert property (@(posedge clk) !rst_n || !(wvalid && w_beat_q == '0) || aw_lead_q != '0 || awvalid);

  a_wlast :
  assert property (@(posedge clk) !rst_n || !wvalid || wlast == (w_beat_q == LAST_WORD));

  a_free_in_pop_order_meas :
  assert property (@(posedge clk) !rst_n || !slot_free[0]
                   || (popped_count_q[0] != '0 && fifo_rd_slot == popped_slot_q[0][popped_head_q[0]]));

  a_free_in_pop_order_bits :
  assert property (@(posedge clk) !rst_n || !slot_free[1]
                   || (popped_count_q[1] != '0 && fifo_rd_slot == popped_slot_q[1][popped_head_q[1]]));

  a_aw_stable :
  assert property (@(posedge clk) init_q || !rst_n || !aw_open_q || (awvalid && awaddr == awaddr_q));

  a_w_stable :
  assert property (@(posedge clk) init_q || !rst_n || !w_open_q || (wvalid && wlast == wlast_q));

`endif

`ifdef FV_WPTR
  // WPTR follows the OKAY responses of live bursts in issue order
  a_wptr_meas :
  assert property (@(posedge clk) !rst_n || ring_wptr[0] == wptr_q[0]);

  a_wptr_bits :
  assert property (@(posedge clk) !rst_n || ring_wptr[1] == wptr_q[1]);

  a_okay_at_wptr :
  assert property (@(posedge clk) !rst_n || !b_live || burst_head.index == wptr_q[burst_head.ring]);

  // A live burst is written at the next free record and never over RPTR
  a_aw_address :
  assert property (@(posedge clk) !rst_n || !aw_fire || aw_dead || aw_index == aw_expected);

  a_aw_base :
  assert property (@(posedge clk) !rst_n || !aw_fire || aw_dead
                   || awaddr[AXI_ADDR_W-1:9] == ring_cfg[aw_ring].base[RING_BASE_W-1:4]);

  a_no_overwrite :
  assert property (@(posedge clk) !rst_n || !aw_fire || aw_dead || aw_next != ring_cfg[aw_ring].rptr);

  // A stopped or disabled ring issues nothing
  a_issue_running :
  assert property (@(posedge clk) init_q || !rst_n || !aw_new
                   || (!stopped_at_issue_q[aw_ring] && enable_q[aw_ring]));

`endif

`ifdef FV_DATA
  // Records enter the FIFO as the sources gave them, word 0 with SEQ
  a_fifo_ring :
  assert property (@(posedge clk) !rst_n || !(|fifo_wr_en) || fifo_wr_en[pending_ring_q]);

  a_fifo_data :
  assert property (@(posedge clk) !rst_n || !(|fifo_wr_en) || fifo_wr_data == fifo_expected);

  // The watched record leaves on W once, in FIFO order, with the data it had
  a_watch_written :
  assert property (@(posedge clk) !rst_n || !watch_pop || watch_captured_q);

  a_watch_data :
  assert property (@(posedge clk) !rst_n || !watch_beat || wdata == watch_data_q);
`endif

`ifdef FV_COVER
  // ===========================================================================
  // Reachability of the cases the properties are about
  // ===========================================================================
  logic [NUM_RINGS-1:0] resumed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resumed_q <= '0;
    end else begin
      resumed_q <= resumed_q | (ring_resume & stopped_q);
    end
  end

  c_four_outstanding :
  cover property (@(posedge clk) rst_n && out_count_q == 3'd4);

  c_wptr_wrap :
  cover property (@(posedge clk) rst_n && b_okay && wptr_q[burst_head.ring] == ring_cfg[burst_head.ring].size - 1'b1);

  c_full_drop :
  cover property (@(posedge clk) rst_n && |ring_full_drop);

  c_resume_after_error :
  cover property (@(posedge clk) rst_n && aw_fire && !aw_dead && resumed_q[aw_ring]);

`endif

`ifdef FV_COVER_DATA
  c_first_beat :
  cover property (@(posedge clk) rst_n && w_fire);

  c_watch_on_w :
  cover property (@(posedge clk) rst_n && watch_beat);

  c_second_record_on_w :
  cover property (@(posedge clk) rst_n && watch_beat && watch_index_q == 3'd1);
`endif
`endif

endmodule
