// =============================================================================
// mnm_fe_agc.sv : AGC magnitude and sign counts per window
// =============================================================================

module mnm_fe_agc (
    input  logic               clk,
    input  logic               rst_n,
    input  logic        [23:0] window,
    input  logic               restart,
    input  logic               slot_strobe,
    input  logic               slot_valid,
    input  logic signed [ 2:0] i_value,
    input  logic signed [ 2:0] q_value,
    output logic        [23:0] i_mag_count,
    output logic        [23:0] i_pos_count,
    output logic        [23:0] q_mag_count,
    output logic        [23:0] q_pos_count,
    output logic               done
);

  localparam int unsigned COUNT_W = 24;
  localparam int unsigned EVENTS = 4;

  typedef logic [COUNT_W-1:0] count_t;

  logic   [EVENTS-1:0] slot_events;
  count_t              slots_q;
  count_t              slots_next;
  count_t              running_q         [EVENTS];
  count_t              running_next      [EVENTS];
  count_t              latched_q         [EVENTS];
  logic                window_end;
  logic                done_q;
  logic                restart_pending_q;
  logic                window_start_q;
  count_t              window_q;
  logic                count_slot;

  // ---------------------------------------------------------------------------
  // Slot tags
  // ---------------------------------------------------------------------------
  // A window starts at the first slot whose strobe follows the restart pulse.
  // Each slot carries the window length of its strobe cycle, so a slot still
  // in the pipeline at a write finishes the old window.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_pending_q <= 1'b0;
      window_start_q    <= 1'b0;
      window_q          <= '0;
    end else begin
      restart_pending_q <= restart || (restart_pending_q && !slot_strobe);
      if (slot_strobe) begin
        window_start_q <= restart_pending_q;
        window_q       <= window;
      end
    end
  end

  assign count_slot = slot_valid && window_q != '0;

  // ---------------------------------------------------------------------------
  // Events of one slot
  // ---------------------------------------------------------------------------
  assign slot_events[0] = i_value == 3'sd3 || i_value == -3'sd3;
  assign slot_events[1] = i_value > 3'sd0;
  assign slot_events[2] = q_value == 3'sd3 || q_value == -3'sd3;
  assign slot_events[3] = q_value > 3'sd0;

  // ---------------------------------------------------------------------------
  // Window counters
  // ---------------------------------------------------------------------------
  assign slots_next = (window_start_q ? '0 : slots_q) + 1'b1;
  assign window_end = slots_next == window_q;

  always_comb begin
    for (int event_index = 0; event_index < EVENTS; event_index++) begin
      running_next[event_index] = (window_start_q ? '0 : running_q[event_index]) +
          COUNT_W'(slot_events[event_index]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_q <= '0;
      for (int event_index = 0; event_index < EVENTS; event_index++) begin
        running_q[event_index] <= '0;
      end
    end else if (slot_valid && (window_q == '0 || window_end)) begin
      slots_q <= '0;
      for (int event_index = 0; event_index < EVENTS; event_index++) begin
        running_q[event_index] <= '0;
      end
    end else if (count_slot) begin
      slots_q <= slots_next;
      for (int event_index = 0; event_index < EVENTS; event_index++) begin
        running_q[event_index] <= running_next[event_index];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      for (int event_index = 0; event_index < EVENTS; event_index++) begin
        latched_q[event_index] <= '0;
      end
    end else begin
      done_q <= count_slot && window_end;
      if (count_slot && window_end) begin
        for (int event_index = 0; event_index < EVENTS; event_index++) begin
          latched_q[event_index] <= running_next[event_index];
        end
      end
    end
  end

  assign i_mag_count = latched_q[0];
  assign i_pos_count = latched_q[1];
  assign q_mag_count = latched_q[2];
  assign q_pos_count = latched_q[3];
  assign done        = done_q;

endmodule
