// =============================================================================
// mnm_pwr_aon.sv : always-on tick counter, sleep timer and clock request
// =============================================================================

module mnm_pwr_aon
  import mnm_pkg::*;
#(
    parameter int unsigned TICK_W = 32
) (
    input  logic                     aon_clk,
    input  logic                     aon_rst_n,
    output logic [       TICK_W-1:0] tick_gray,
    output logic                     aon_up,
    output logic                     core_clk_req,
    input  logic                     core_clk_ack,
    input  logic                     aon_wake_req,
    input  logic                     core_sleep_req,
    input  logic                     core_sleep_arm,
    input  logic [SLEEP_TICKS_W-1:0] core_sleep_ticks,
    output logic                     aon_sleep_ack,
    output logic                     aon_sleep_woke,
    output logic                     aon_sleep_armed,
    output logic                     aon_sleep_lost
);

  typedef enum logic [1:0] {
    AWAKE,
    ASLEEP,
    WOKEN
  } aon_state_e;

  logic       [       TICK_W-1:0] tick_bin_q;
  logic       [       TICK_W-1:0] tick_bin_next;
  logic       [       TICK_W-1:0] tick_gray_q;
  logic                           aon_up_q;

  logic                           core_clk_ack_sync;
  logic                           sleep_req_sync;
  logic                           sleep_arm_sync;
  logic                           sleep_req_prev_q;
  logic                           armed_q;
  logic                           sleep_start;
  logic                           sleep_end;

  aon_state_e                     state_q;
  logic                           core_clk_req_q;
  logic       [SLEEP_TICKS_W-1:0] timer_q;
  logic                           ack_q;
  logic                           woke_q;
  logic                           lost_q;

  // ---------------------------------------------------------------------------
  // Tick counter
  // ---------------------------------------------------------------------------
  assign tick_bin_next = tick_bin_q + 1'b1;

  always_ff @(posedge aon_clk or negedge aon_rst_n) begin
    if (!aon_rst_n) begin
      tick_bin_q  <= '0;
      tick_gray_q <= '0;
      aon_up_q    <= 1'b0;
    end else begin
      tick_bin_q  <= tick_bin_next;
      tick_gray_q <= tick_bin_next ^ (tick_bin_next >> 1);
      aon_up_q    <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Crossings from the core
  // ---------------------------------------------------------------------------
  mnm_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk   (aon_clk),
      .rst_n (aon_rst_n),
      .sync_d(core_clk_ack),
      .sync_q(core_clk_ack_sync)
  );

  // The request synchronizer resets to 1 so that, with the edge detector
  // below, a request that is already high when the AON domain leaves reset
  // is never taken as a new sleep.
  mnm_sync2 #(
      .WIDTH      (2),
      .RESET_VALUE(2'b01)
  ) u_sleep_sync (
      .clk   (aon_clk),
      .rst_n (aon_rst_n),
      .sync_d({core_sleep_arm, core_sleep_req}),
      .sync_q({sleep_arm_sync, sleep_req_sync})
  );

  always_ff @(posedge aon_clk or negedge aon_rst_n) begin
    if (!aon_rst_n) begin
      sleep_req_prev_q <= 1'b1;
    end else begin
      sleep_req_prev_q <= sleep_req_sync;
    end
  end

  // ---------------------------------------------------------------------------
  // Reset flag
  // ---------------------------------------------------------------------------
  // The arm level clears the flag and is echoed back. The core notes t0 only
  // after the echo has fallen again, so a reset that sets the flag later
  // always falls after t0.
  always_ff @(posedge aon_clk or negedge aon_rst_n) begin
    if (!aon_rst_n) begin
      lost_q  <= 1'b1;
      armed_q <= 1'b0;
    end else begin
      armed_q <= sleep_arm_sync;
      if (sleep_arm_sync) begin
        lost_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sleep timer and core clock request
  // ---------------------------------------------------------------------------
  // The sleep length is held stable by the core from before its request
  // rises until the request falls, so it is sampled here without a
  // synchronizer.
  //
  // A request that rises with the reset flag set is refused, because the
  // core sees the flag in ASLEEP and ends that sleep without a stop.
  assign sleep_start = sleep_req_sync && !sleep_req_prev_q && core_clk_ack_sync && !lost_q;
  assign sleep_end   = !core_clk_ack_sync && (timer_q == '0 || aon_wake_req || !sleep_req_sync);

  // The request resets to 1 because the SoC clock controller needs a
  // glitch-free level from the first edge.
  always_ff @(posedge aon_clk or negedge aon_rst_n) begin
    if (!aon_rst_n) begin
      state_q        <= AWAKE;
      core_clk_req_q <= 1'b1;
      timer_q        <= '0;
      ack_q          <= 1'b0;
      woke_q         <= 1'b0;
    end else begin
      unique case (state_q)
        AWAKE: begin
          if (sleep_start) begin
            state_q        <= ASLEEP;
            core_clk_req_q <= 1'b0;
            timer_q        <= core_sleep_ticks;
            ack_q          <= 1'b1;
          end
        end
        ASLEEP: begin
          if (timer_q != '0) begin
            timer_q <= timer_q - 1'b1;
          end
          if (sleep_end) begin
            state_q        <= WOKEN;
            core_clk_req_q <= 1'b1;
            woke_q         <= 1'b1;
          end
        end
        WOKEN: begin
          if (!sleep_req_sync) begin
            state_q <= AWAKE;
            ack_q   <= 1'b0;
            woke_q  <= 1'b0;
          end
        end
        default: state_q <= AWAKE;
      endcase
    end
  end

  assign tick_gray       = tick_gray_q;
  assign aon_up          = aon_up_q;
  assign core_clk_req    = core_clk_req_q;
  assign aon_sleep_ack   = ack_q;
  assign aon_sleep_woke  = woke_q;
  assign aon_sleep_armed = armed_q;
  assign aon_sleep_lost  = lost_q;

endmodule
