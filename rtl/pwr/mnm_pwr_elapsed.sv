// =============================================================================
// mnm_pwr_elapsed.sv : elapsed slots over a sleep from the tick calibration
// =============================================================================

module mnm_pwr_elapsed
  import mnm_pkg::*;
#(
    parameter int unsigned TICK_W = 32
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start,
    input  logic    [TICK_W-1:0] ticks,
    input  logic    [      31:0] cal_value,
    input  logic    [       4:0] cal_shift,
    output logic                 busy,
    output logic                 done,
    output rxtime_t              slots
);

  localparam int unsigned CAL_W = 32;
  localparam int unsigned PRODUCT_W = TICK_W + CAL_W;
  localparam int unsigned DIVIDEND_W = PRODUCT_W + 2;
  localparam int unsigned COUNT_W = $clog2(DIVIDEND_W + 1);
  localparam int unsigned REMAINDER_W = 4;
  localparam logic [REMAINDER_W:0] DIVISOR = (REMAINDER_W + 1)'(10);
  localparam logic [DIVIDEND_W-1:0] HALF = DIVIDEND_W'(5);

  typedef enum logic [1:0] {
    IDLE,
    MULTIPLY,
    SCALE,
    DIVIDE
  } state_e;

  state_e                   state_q;
  logic   [    COUNT_W-1:0] count_q;
  logic   [     TICK_W-1:0] multiplier_q;
  logic   [      CAL_W-1:0] multiplicand_q;
  logic   [            4:0] shift_q;
  logic   [  PRODUCT_W-1:0] product_q;
  logic   [ DIVIDEND_W-1:0] dividend_q;
  logic   [ DIVIDEND_W-1:0] quotient_q;
  logic   [REMAINDER_W-1:0] remainder_q;
  logic   [  REMAINDER_W:0] trial;
  logic                     quotient_bit;
  logic   [ DIVIDEND_W-1:0] scaled;
  logic                     done_q;

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  // Rounding to the nearest slot is floor((floor(2P / 2^D) + 5) / 10) with
  // P = ticks x calibration, which needs no fraction bits after the shift.
  assign scaled = (DIVIDEND_W'({product_q, 1'b0}) >> shift_q) + HALF;
  assign trial = {remainder_q, dividend_q[DIVIDEND_W-1]};
  assign quotient_bit = trial >= DIVISOR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= IDLE;
      count_q        <= '0;
      multiplier_q   <= '0;
      multiplicand_q <= '0;
      shift_q        <= '0;
      product_q      <= '0;
      dividend_q     <= '0;
      quotient_q     <= '0;
      remainder_q    <= '0;
      done_q         <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        IDLE: begin
          if (start) begin
            state_q        <= MULTIPLY;
            count_q        <= COUNT_W'(TICK_W);
            multiplier_q   <= ticks;
            multiplicand_q <= cal_value;
            shift_q        <= cal_shift;
            product_q      <= '0;
          end
        end

        // Shift and add, most significant multiplier bit first
        MULTIPLY: begin
          product_q    <= (product_q << 1) + (multiplier_q[TICK_W-1] ? PRODUCT_W'(multiplicand_q) : '0);
          multiplier_q <= multiplier_q << 1;
          count_q <= count_q - 1'b1;
          if (count_q == COUNT_W'(1)) begin
            state_q <= SCALE;
          end
        end

        SCALE: begin
          state_q     <= DIVIDE;
          dividend_q  <= scaled;
          quotient_q  <= '0;
          remainder_q <= '0;
          count_q     <= COUNT_W'(DIVIDEND_W);
        end

        // Restoring division by ten, one quotient bit per cycle
        DIVIDE: begin
          remainder_q <= REMAINDER_W'(quotient_bit ? trial - DIVISOR : trial);
          quotient_q  <= {quotient_q[DIVIDEND_W-2:0], quotient_bit};
          dividend_q  <= dividend_q << 1;
          count_q     <= count_q - 1'b1;
          if (count_q == COUNT_W'(1)) begin
            state_q <= IDLE;
            done_q  <= 1'b1;
          end
        end

        default: state_q <= IDLE;
      endcase
    end
  end

  assign busy  = state_q != IDLE;
  assign done  = done_q;
  assign slots = quotient_q[RXTIME_W-1:0];

  // The quotient is below 2^63, so only its low bits are taken
  logic unused_quotient;
  assign unused_quotient = ^quotient_q[DIVIDEND_W-1:RXTIME_W];

endmodule
