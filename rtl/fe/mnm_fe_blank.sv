// =============================================================================
// mnm_fe_blank.sv : pulse blanking by sliding window count
// =============================================================================

module mnm_fe_blank (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        active,
    input  logic [ 4:0] window_m1,
    input  logic [ 5:0] threshold,
    input  logic [15:0] hold,
    input  logic        slot_valid,
    input  logic        slot_high,
    input  logic        decide_valid,
    output logic        blank
);

  localparam int unsigned HISTORY_LEN = 32;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_LEN = HISTORY_LEN / GROUPS;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_LEN + 1);
  localparam int unsigned COUNT_W = $clog2(HISTORY_LEN + 1);

  logic [  HISTORY_LEN-2:0] history_q;
  logic [  HISTORY_LEN-1:0] history_next;
  logic [  HISTORY_LEN-1:0] window_mask;
  logic [  HISTORY_LEN-1:0] in_window;
  logic [GROUP_COUNT_W-1:0] group_count  [GROUPS];
  logic [GROUP_COUNT_W-1:0] group_count_q[GROUPS];
  logic [      COUNT_W-1:0] high_count;
  logic                     trigger;
  logic [             15:0] hold_left_q;

  // ---------------------------------------------------------------------------
  // History and partial counts
  // ---------------------------------------------------------------------------
  // Bit 0 is the newest slot. The history is cleared while blanking is off,
  // because those slots count as not high.
  assign history_next = {history_q, slot_high};

  always_comb begin
    for (int position = 0; position < HISTORY_LEN; position++) begin
      window_mask[position] = position <= int'(window_m1);
    end
  end

  assign in_window = history_next & window_mask;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_count[group] = '0;
      for (int position = 0; position < GROUP_LEN; position++) begin
        group_count[group] = group_count[group] +
            GROUP_COUNT_W'(in_window[group*GROUP_LEN+position]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (!active) begin
      history_q <= '0;
    end else if (slot_valid) begin
      history_q <= history_next[HISTORY_LEN-2:0];
    end
  end

  always_ff @(posedge clk) begin
    if (slot_valid) begin
      for (int group = 0; group < GROUPS; group++) begin
        group_count_q[group] <= group_count[group];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Trigger and hold
  // ---------------------------------------------------------------------------
  always_comb begin
    high_count = '0;
    for (int group = 0; group < GROUPS; group++) begin
      high_count = high_count + COUNT_W'(group_count_q[group]);
    end
  end

  assign trigger = active && threshold != '0 && 6'(high_count) >= threshold;
  assign blank   = trigger || (active && hold_left_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_left_q <= '0;
    end else if (!active) begin
      hold_left_q <= '0;
    end else if (decide_valid) begin
      if (trigger) begin
        hold_left_q <= hold;
      end else if (hold_left_q != '0) begin
        hold_left_q <= hold_left_q - 1'b1;
      end
    end
  end

endmodule
