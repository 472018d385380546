// =============================================================================
// mnm_host.sv : APB registers, record rings, AXI4 master, interrupt
// =============================================================================

module mnm_host
  import mnm_pkg::*;
  import mnm_host_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    // APB slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [          31:0] pwdata,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // AXI4 write master
    output logic [  AXI_ID_W-1:0] awid,
    output logic [AXI_ADDR_W-1:0] awaddr,
    output logic [           7:0] awlen,
    output logic [           2:0] awsize,
    output logic [           1:0] awburst,
    output logic                  awlock,
    output logic [           3:0] awcache,
    output logic [           2:0] awprot,
    output logic                  awvalid,
    input  logic                  awready,
    output logic [AXI_DATA_W-1:0] wdata,
    output logic [           3:0] wstrb,
    output logic                  wlast,
    output logic                  wvalid,
    input  logic                  wready,
    input  logic [  AXI_ID_W-1:0] bid,
    input  logic [           1:0] bresp,
    input  logic                  bvalid,
    output logic                  bready,

    output logic irq,

    // Units
    output fe_cfg_t       host_fe_cfg,
    input  fe_status_t    fe_host_status,
    output tbase_cfg_t    host_tbase_cfg,
    input  tbase_status_t tbase_host_status,
    input  rxtime_t       tbase_rxtime,
    output pwr_cfg_t      host_pwr_cfg,
    input  pwr_status_t   pwr_host_status,
    output acq_job_t      host_acq_job,
    output logic          host_acq_push,
    input  logic          acq_host_full,
    output logic          host_acq_abort,
    output logic          host_acq_flush,
    output logic          host_acq_capture_abort,
    output logic          host_acq_capture,
    output snap_cfg_t     host_snap_cfg,
    input  logic          acq_host_capture_refuse,
    input  acq_status_t   acq_host_status,
    output commit_req_t   host_trk_commit,
    input  trk_status_t   trk_host_status,
    output loop_cfg_t     host_loop_cfg,
    output post_cfg_t     host_post_cfg,
    input  post_status_t  post_host_status,
    input  logic          pwr_host_drain,
    output logic          host_pwr_drained,

    // Record sources
    input  record_req_t loop_host_record,
    output logic        host_loop_record_ready,
    input  record_req_t tbase_host_record,
    output logic        host_tbase_record_ready,
    input  record_req_t acq_host_record,
    output logic        host_acq_record_ready,
    input  record_req_t snap_host_record,
    output logic        host_snap_record_ready,
    input  record_req_t post_host_record,
    output logic        host_post_record_ready
);

  // Rings
  ring_cfg_t   [  NUM_RINGS-1:0]                 ring_cfg;
  logic        [  NUM_RINGS-1:0]                 ring_restart;
  logic        [  NUM_RINGS-1:0]                 ring_resume;
  ring_ptr_t   [  NUM_RINGS-1:0]                 ring_wptr;
  logic        [  NUM_RINGS-1:0]                 ring_run;
  logic        [  NUM_RINGS-1:0]                 ring_fifo_drop;
  logic        [  NUM_RINGS-1:0]                 ring_stop_drop;
  logic        [  NUM_RINGS-1:0]                 ring_full_drop;
  logic        [  NUM_RINGS-1:0]                 ring_error;
  logic        [  NUM_RINGS-1:0]                 ring_okay;
  logic        [  NUM_RINGS-1:0]                 ring_lost;
  logic                                          acq_done;
  logic                                          arb_busy;
  logic                                          axi_idle;
  logic                                          park_q;

  // Record FIFOs
  record_req_t [NUM_SOURCES-1:0]                 source_record;
  logic        [NUM_SOURCES-1:0]                 source_ready;
  logic        [  NUM_RINGS-1:0]                 fifo_full;
  logic        [  NUM_RINGS-1:0]                 fifo_wr_en;
  logic        [ WORD_SEL_W-1:0]                 fifo_wr_word;
  logic        [ AXI_DATA_W-1:0]                 fifo_wr_data;
  logic                                          fifo_wr_acq;
  logic        [  NUM_RINGS-1:0]                 head_valid;
  slot_t       [  NUM_RINGS-1:0]                 head_slot;
  logic        [  NUM_RINGS-1:0]                 head_acq;
  logic        [  NUM_RINGS-1:0]                 head_pop;
  logic        [  NUM_RINGS-1:0]                 fifo_rd_en;
  slot_t                                         fifo_rd_slot;
  logic        [ WORD_SEL_W-1:0]                 fifo_rd_word;
  logic        [  NUM_RINGS-1:0][AXI_DATA_W-1:0] fifo_rd_data;
  logic        [  NUM_RINGS-1:0]                 slot_free;

  // Interrupts
  logic        [    NUM_IRQ-1:0]                 irq_enable;
  logic        [            7:0]                 coal_count;
  logic        [           15:0]                 coal_timeout;
  logic                                          irq_clear;
  logic        [    NUM_IRQ-1:0]                 irq_clear_mask;
  logic        [    NUM_IRQ-1:0]                 irq_status;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  mnm_host_regs u_regs (
      .clk                    (core_clk),
      .rst_n                  (core_rst_n),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .pwdata                 (pwdata),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
      .host_fe_cfg            (host_fe_cfg),
      .fe_host_status         (fe_host_status),
      .host_tbase_cfg         (host_tbase_cfg),
      .tbase_host_status      (tbase_host_status),
      .tbase_rxtime           (tbase_rxtime),
      .host_pwr_cfg           (host_pwr_cfg),
      .pwr_host_status        (pwr_host_status),
      .host_acq_job           (host_acq_job),
      .host_acq_push          (host_acq_push),
      .acq_host_full          (acq_host_full),
      .host_acq_abort         (host_acq_abort),
      .host_acq_flush         (host_acq_flush),
      .host_acq_capture_abort (host_acq_capture_abort),
      .host_acq_capture       (host_acq_capture),
      .host_snap_cfg          (host_snap_cfg),
      .acq_host_capture_refuse(acq_host_capture_refuse),
      .acq_host_status        (acq_host_status),
      .host_trk_commit        (host_trk_commit),
      .trk_host_status        (trk_host_status),
      .host_loop_cfg          (host_loop_cfg),
      .host_post_cfg          (host_post_cfg),
      .post_host_status       (post_host_status),
      .ring_cfg               (ring_cfg),
      .ring_restart           (ring_restart),
      .ring_resume            (ring_resume),
      .ring_wptr              (ring_wptr),
      .ring_run               (ring_run),
      .ring_fifo_drop         (ring_fifo_drop),
      .ring_stop_drop         (ring_stop_drop),
      .ring_full_drop         (ring_full_drop),
      .ring_lost              (ring_lost),
      .ring_error             (ring_error),
      .irq_enable             (irq_enable),
      .coal_count             (coal_count),
      .coal_timeout           (coal_timeout),
      .irq_clear              (irq_clear),
      .irq_clear_mask         (irq_clear_mask),
      .irq_status             (irq_status)
  );

  // ---------------------------------------------------------------------------
  // Record arbiter
  // ---------------------------------------------------------------------------
  assign source_record[SOURCE_LOOP] = loop_host_record;
  assign source_record[SOURCE_TBASE] = tbase_host_record;
  assign source_record[SOURCE_ACQ] = acq_host_record;
  assign source_record[SOURCE_SNAP] = snap_host_record;
  assign source_record[SOURCE_POST] = post_host_record;

  assign host_loop_record_ready = source_ready[SOURCE_LOOP];
  assign host_tbase_record_ready = source_ready[SOURCE_TBASE];
  assign host_acq_record_ready = source_ready[SOURCE_ACQ];
  assign host_snap_record_ready = source_ready[SOURCE_SNAP];
  assign host_post_record_ready = source_ready[SOURCE_POST];

  mnm_host_rec_arb u_rec_arb (
      .clk          (core_clk),
      .rst_n        (core_rst_n),
      .source_record(source_record),
      .source_ready (source_ready),
      .block        (pwr_host_drain),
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

  // ---------------------------------------------------------------------------
  // Record FIFOs
  // ---------------------------------------------------------------------------
  logic [$clog2(BRING_SLOTS)-1:0] bring_head_slot;

  mnm_host_ring #(
      .SLOTS(MRING_SLOTS)
  ) u_mring (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .wr_en     (fifo_wr_en[RING_MEAS]),
      .wr_word   (fifo_wr_word),
      .wr_data   (fifo_wr_data),
      .wr_acq    (fifo_wr_acq),
      .full      (fifo_full[RING_MEAS]),
      .head_valid(head_valid[RING_MEAS]),
      .head_slot (head_slot[RING_MEAS]),
      .head_acq  (head_acq[RING_MEAS]),
      .head_pop  (head_pop[RING_MEAS]),
      .rd_en     (fifo_rd_en[RING_MEAS]),
      .rd_slot   (fifo_rd_slot),
      .rd_word   (fifo_rd_word),
      .rd_data   (fifo_rd_data[RING_MEAS]),
      .slot_free (slot_free[RING_MEAS])
  );

  // The bit ring FIFO takes half of the smallest two-port macro, which is
  // about a quarter of the area of the same 4,096 bits in flops
  mnm_host_ring #(
      .SLOTS    (BRING_SLOTS),
      .RAM_WORDS(BRING_RAM_WORDS)
  ) u_bring (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .wr_en     (fifo_wr_en[RING_BITS]),
      .wr_word   (fifo_wr_word),
      .wr_data   (fifo_wr_data),
      .wr_acq    (fifo_wr_acq),
      .full      (fifo_full[RING_BITS]),
      .head_valid(head_valid[RING_BITS]),
      .head_slot (bring_head_slot),
      .head_acq  (head_acq[RING_BITS]),
      .head_pop  (head_pop[RING_BITS]),
      .rd_en     (fifo_rd_en[RING_BITS]),
      .rd_slot   (fifo_rd_slot[$clog2(BRING_SLOTS)-1:0]),
      .rd_word   (fifo_rd_word),
      .rd_data   (fifo_rd_data[RING_BITS]),
      .slot_free (slot_free[RING_BITS])
  );

  assign head_slot[RING_BITS] = SLOT_W'(bring_head_slot);

  // ---------------------------------------------------------------------------
  // Sleep drain
  // ---------------------------------------------------------------------------
  // Once drained, the master issues nothing more until the drain level falls.
  // A ring enabled or resumed by a write in NOTE would otherwise start bursts
  // after the power unit has passed DRAIN, and the clock would stop under them.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      park_q <= 1'b0;
    end else begin
      park_q <= pwr_host_drain && (park_q || (!arb_busy && axi_idle));
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4 write master
  // ---------------------------------------------------------------------------
  mnm_host_axi u_axi (
      .clk         (core_clk),
      .rst_n       (core_rst_n),
      .hold        (park_q),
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
      .bid         (bid),
      .bresp       (bresp),
      .bvalid      (bvalid),
      .bready      (bready)
  );

  assign host_pwr_drained = !arb_busy && axi_idle;

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  mnm_host_irq u_irq (
      .clk           (core_clk),
      .rst_n         (core_rst_n),
      .ring_okay     (ring_okay),
      .ring_error    (ring_error),
      .ring_drop     (ring_fifo_drop | ring_stop_drop | ring_full_drop | ring_lost),
      .acq_done      (acq_done),
      .loss_lock     (post_host_status.loss_event),
      .agc_done      (fe_host_status.agc_done),
      .timemark_event(tbase_host_status.timemark_event),
      .wake_event    (pwr_host_status.wake_event),
      .coal_count    (coal_count),
      .coal_timeout  (coal_timeout),
      .irq_enable    (irq_enable),
      .irq_clear     (irq_clear),
      .irq_clear_mask(irq_clear_mask),
      .irq_status    (irq_status),
      .irq           (irq)
  );

endmodule
