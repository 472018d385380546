// =============================================================================
// mnm_pwr_cal.sv : tick count crossing and core clock calibration
// =============================================================================

module mnm_pwr_cal #(
    parameter int unsigned TICK_W = 32
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [TICK_W-1:0] aon_tick_gray,
    input  logic              aon_up,
    input  logic              cal_enable,
    input  logic              cal_restart,
    input  logic [       3:0] cal_k,
    input  logic [       2:0] cal_avg_log2,
    output logic [TICK_W-1:0] tick_count,
    output logic              tick_step,
    output logic              cal_valid,
    output logic [      31:0] cal_value,
    output logic [       4:0] cal_shift
);

  localparam int unsigned WINDOW_LOG2_MAX = 15 + 7;
  localparam int unsigned TICKS_W = WINDOW_LOG2_MAX + 1;
  localparam int unsigned CYCLES_W = 32;

  typedef enum logic [1:0] {
    IDLE,
    WAIT_EDGE,
    COUNT
  } state_e;

  logic   [  TICK_W-1:0] tick_gray_sync;
  logic   [  TICK_W-1:0] tick_bin;
  logic   [  TICK_W-1:0] tick_count_q;
  logic   [  TICK_W-1:0] tick_prev_q;
  logic                  aon_up_sync;
  logic                  tick_moved;
  logic                  tick_jump;

  state_e                state_q;
  logic   [ TICKS_W-1:0] window_ticks;
  logic   [ TICKS_W-1:0] ticks_left_q;
  logic   [CYCLES_W-1:0] cycles_q;
  logic   [CYCLES_W-1:0] cycles_done;
  logic                  cal_valid_q;
  logic   [CYCLES_W-1:0] cal_value_q;
  logic   [         4:0] window_log2;
  logic   [         4:0] window_shift_q;
  logic   [         4:0] cal_shift_q;

  // ---------------------------------------------------------------------------
  // Tick count crossing
  // ---------------------------------------------------------------------------
  mnm_sync2 #(
      .WIDTH      (TICK_W),
      .RESET_VALUE('0)
  ) u_tick_sync (
      .clk   (clk),
      .rst_n (rst_n),
      .sync_d(aon_tick_gray),
      .sync_q(tick_gray_sync)
  );

  mnm_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_aon_up_sync (
      .clk   (clk),
      .rst_n (rst_n),
      .sync_d(aon_up),
      .sync_q(aon_up_sync)
  );

  always_comb begin
    tick_bin[TICK_W-1] = tick_gray_sync[TICK_W-1];
    for (int bit_index = TICK_W - 2; bit_index >= 0; bit_index--) begin
      tick_bin[bit_index] = tick_bin[bit_index+1] ^ tick_gray_sync[bit_index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
      tick_prev_q  <= '0;
    end else begin
      tick_count_q <= tick_bin;
      tick_prev_q  <= tick_count_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Tick edges
  // ---------------------------------------------------------------------------
  // An AON reset clears the counter all at once, which shows up here as a
  // jump rather than a step of one and ends any running window.
  assign tick_moved = tick_count_q != tick_prev_q;
  assign tick_step = tick_moved && tick_count_q == tick_prev_q + 1'b1;
  assign tick_jump = (tick_moved && !tick_step) || !aon_up_sync;

  // ---------------------------------------------------------------------------
  // Calibration window
  // ---------------------------------------------------------------------------
  assign window_log2 = 5'(cal_k) + 5'(cal_avg_log2);
  assign window_ticks = TICKS_W'(1) << window_log2;
  assign cycles_done = cycles_q == '1 ? cycles_q : cycles_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= IDLE;
      ticks_left_q   <= '0;
      cycles_q       <= '0;
      cal_valid_q    <= 1'b0;
      cal_value_q    <= '0;
      cal_shift_q    <= '0;
      window_shift_q <= '0;
    end else if (!cal_enable) begin
      state_q <= IDLE;
    end else if (tick_jump || cal_restart) begin
      state_q <= WAIT_EDGE;
    end else begin
      unique case (state_q)
        IDLE:    state_q <= WAIT_EDGE;
        WAIT_EDGE: begin
          if (tick_step) begin
            state_q        <= COUNT;
            ticks_left_q   <= window_ticks;
            window_shift_q <= window_log2;
            cycles_q       <= '0;
          end
        end
        COUNT: begin
          cycles_q <= cycles_done;
          if (tick_step) begin
            ticks_left_q <= ticks_left_q - 1'b1;
            if (ticks_left_q == TICKS_W'(1)) begin
              cal_value_q    <= cycles_done;
              cal_shift_q    <= window_shift_q;
              cal_valid_q    <= 1'b1;
              ticks_left_q   <= window_ticks;
              window_shift_q <= window_log2;
              cycles_q       <= '0;
            end
          end
        end
        default: state_q <= IDLE;
      endcase
    end
  end

  assign tick_count = tick_count_q;
  assign cal_valid  = cal_valid_q;
  assign cal_value  = cal_value_q;
  assign cal_shift  = cal_shift_q;

endmodule
