// =============================================================================
// mnm_tbase_pps.sv : pulse per second generator
// =============================================================================

module mnm_tbase_pps
  import mnm_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           enable,
    input  rxtime_t        first_time,
    input  logic    [31:0] period,
    input  logic    [23:0] width,
    input  logic    [ 2:0] offset,
    input  logic    [ 2:0] phase,
    input  rxtime_t        rxtime,
    input  rxtime_t        rxtime_next,
    output logic           pps
);

  localparam logic [2:0] LAST_PHASE = 3'd4;

  logic           tick;
  logic    [ 2:0] tick_phase;
  rxtime_t        tick_slot;
  rxtime_t        target_q;
  rxtime_t        target_next_q;
  logic           armed_q;
  logic           due_q;
  logic           passed_q;
  logic    [23:0] width_left_q;
  logic           pps_q;

  // ---------------------------------------------------------------------------
  // Offset tick
  // ---------------------------------------------------------------------------
  // The pulse edges fall OFFSET cycles after a slot strobe and the register
  // is loaded one cycle earlier. With OFFSET 0 that is the last cycle of the
  // slot before, whose successor is rxtime_next.
  assign tick_phase = offset == '0 ? LAST_PHASE : offset - 1'b1;
  assign tick       = phase == tick_phase;

  // The slot of the coming tick is known one cycle ahead, which lets the
  // wide compares be registered.
  assign tick_slot  = offset <= 3'd1 ? rxtime_next : rxtime;

  always_ff @(posedge clk) begin
    due_q         <= tick_slot == target_q;
    passed_q      <= tick_slot > target_q;
    target_next_q <= target_q + RXTIME_W'(period);
  end

  // ---------------------------------------------------------------------------
  // Pulse
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q     <= '0;
      armed_q      <= 1'b0;
      width_left_q <= '0;
      pps_q        <= 1'b0;
    end else if (!enable) begin
      target_q     <= first_time;
      armed_q      <= 1'b1;
      width_left_q <= '0;
      pps_q        <= 1'b0;
    end else if (tick) begin
      if (pps_q) begin
        width_left_q <= width_left_q - 1'b1;
        if (width_left_q == 24'd1) begin
          pps_q <= 1'b0;
        end
      end

      if (armed_q && (due_q || passed_q)) begin
        if (due_q) begin
          pps_q        <= 1'b1;
          width_left_q <= width == '0 ? 24'd1 : width;
        end
        if (period == '0) begin
          armed_q <= 1'b0;
        end else begin
          target_q <= target_next_q;
        end
      end
    end
  end

  assign pps = pps_q;

endmodule
