// =============================================================================
// mnm_host_irq.sv : interrupt causes and ring coalescing
// =============================================================================

module mnm_host_irq
  import mnm_pkg::*;
  import mnm_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Causes
    input logic [NUM_RINGS-1:0] ring_okay,
    input logic [NUM_RINGS-1:0] ring_error,
    input logic [NUM_RINGS-1:0] ring_drop,
    input logic                 acq_done,
    input logic                 loss_lock,
    input logic                 agc_done,
    input logic                 timemark_event,
    input logic                 wake_event,

    // Registers
    input  logic [        7:0] coal_count,
    input  logic [       15:0] coal_timeout,
    input  logic [NUM_IRQ-1:0] irq_enable,
    input  logic               irq_clear,
    input  logic [NUM_IRQ-1:0] irq_clear_mask,
    output logic [NUM_IRQ-1:0] irq_status,

    output logic irq
);

  logic [   NUM_RINGS-1:0] coal_fire;
  logic [     NUM_IRQ-1:0] status_set;
  logic [     NUM_IRQ-1:0] status_q;
  logic                    irq_q;
  logic [             7:0] count_threshold;
  logic [COAL_TIMER_W-1:0] timeout_cycles;

  // ---------------------------------------------------------------------------
  // Coalescing
  // ---------------------------------------------------------------------------
  assign count_threshold = coal_count == '0 ? 8'd1 : coal_count;
  assign timeout_cycles  = {coal_timeout, 10'd0};

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_coal
    logic [             7:0] count_q;
    logic [COAL_TIMER_W-1:0] timer_q;
    logic                    count_hit;
    logic                    timer_hit;

    // The timer runs from the first counted record, and >= keeps a lowered
    // COUNT or TIMEOUT from being passed over
    assign count_hit = ring_okay[ring] && 9'(count_q) + 9'd1 >= 9'(count_threshold);
    assign timer_hit = coal_timeout != '0 && count_q != '0 && timer_q >= timeout_cycles;
    assign coal_fire[ring] = count_hit || timer_hit;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
        timer_q <= '0;
      end else if (coal_fire[ring]) begin
        count_q <= '0;
        timer_q <= '0;
      end else begin
        if (ring_okay[ring]) begin
          count_q <= count_q + 1'b1;
        end
        if (ring_okay[ring] && count_q == '0) begin
          timer_q <= COAL_TIMER_W'(1);
        end else if (count_q != '0 && timer_q != '1) begin
          timer_q <= timer_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status and output
  // ---------------------------------------------------------------------------
  always_comb begin
    status_set                 = '0;
    status_set[IRQ_MRING]      = coal_fire[RING_MEAS];
    status_set[IRQ_BRING]      = coal_fire[RING_BITS];
    status_set[IRQ_MRING_ERR]  = ring_error[RING_MEAS];
    status_set[IRQ_BRING_ERR]  = ring_error[RING_BITS];
    status_set[IRQ_MRING_DROP] = ring_drop[RING_MEAS];
    status_set[IRQ_BRING_DROP] = ring_drop[RING_BITS];
    status_set[IRQ_ACQ_DONE]   = acq_done;
    status_set[IRQ_LOSS_LOCK]  = loss_lock;
    status_set[IRQ_AGC]        = agc_done;
    status_set[IRQ_TIMEMARK]   = timemark_event;
    status_set[IRQ_WAKE]       = wake_event;
  end

  // A cause set in the cycle of its clear stays set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= status_set | (status_q & ~(irq_clear ? irq_clear_mask : '0));
      irq_q    <= |(status_q & irq_enable);
    end
  end

  assign irq_status = status_q;
  assign irq        = irq_q;

endmodule
