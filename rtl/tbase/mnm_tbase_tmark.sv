// =============================================================================
// mnm_tbase_tmark.sv : timemark input capture
// =============================================================================

module mnm_tbase_tmark
  import mnm_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          timemark,
    input  rxtime_t       rxtime,
    input  logic    [2:0] phase,
    input  logic          stale,
    output rxtime_t       mark_time,
    output logic    [2:0] mark_phase,
    output logic          mark_seen,
    output logic          mark_event,
    output logic          mark_lost
);

  logic          timemark_sync;
  logic          timemark_prev_q;
  logic          rising;
  logic          rising_q;
  rxtime_t       mark_time_q;
  logic    [2:0] mark_phase_q;
  logic          mark_seen_q;
  logic          mark_event_q;
  logic          mark_lost_q;

  mnm_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_timemark_sync (
      .clk   (clk),
      .rst_n (rst_n),
      .sync_d(timemark),
      .sync_q(timemark_sync)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timemark_prev_q <= 1'b0;
      rising_q        <= 1'b0;
    end else begin
      timemark_prev_q <= timemark_sync;
      rising_q        <= rising;
    end
  end

  assign rising = timemark_sync && !timemark_prev_q;

  // ---------------------------------------------------------------------------
  // Stored value
  // ---------------------------------------------------------------------------
  // The edge is taken in the cycle after the synchronizer shows it, so the
  // stored cycle starts two to three cycles after the pin edge. An edge
  // taken while receiver time is stale is only reported as lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_time_q  <= '0;
      mark_phase_q <= '0;
      mark_seen_q  <= 1'b0;
      mark_event_q <= 1'b0;
      mark_lost_q  <= 1'b0;
    end else begin
      mark_event_q <= rising_q && !stale;
      mark_lost_q  <= rising_q && stale;
      if (rising_q && !stale) begin
        mark_time_q  <= rxtime;
        mark_phase_q <= phase;
        mark_seen_q  <= 1'b1;
      end
    end
  end

  assign mark_time  = mark_time_q;
  assign mark_phase = mark_phase_q;
  assign mark_seen  = mark_seen_q;
  assign mark_event = mark_event_q;
  assign mark_lost  = mark_lost_q;

endmodule
