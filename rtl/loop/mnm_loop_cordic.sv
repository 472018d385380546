// =============================================================================
// mnm_loop_cordic.sv : vectoring shift-and-add CORDIC
// =============================================================================

module mnm_loop_cordic
  import mnm_loop_pkg::*;
(
    input  logic                    clk,
    input  logic                    load,
    input  cordic_in_t              x_in,
    input  cordic_in_t              y_in,
    input  logic                    step,
    input  logic       [ITER_W-1:0] index,
    output magnitude_t              magnitude,
    output angle_t                  angle
);

  typedef logic signed [CORDIC_W-1:0] cordic_t;

  cordic_t x_q;
  cordic_t y_q;
  angle_t  z_q;
  cordic_t x_start;
  cordic_t y_start;
  cordic_t x_shifted;
  cordic_t y_shifted;
  angle_t  step_angle;

  // ---------------------------------------------------------------------------
  // Start vector
  // ---------------------------------------------------------------------------
  // Both inputs are negated for x < 0 and the angle is left alone, so the
  // result stays in the right half plane
  always_comb begin
    x_start = CORDIC_W'(x_in);
    y_start = CORDIC_W'(y_in);
    if (x_in < 0) begin
      x_start = -x_start;
      y_start = -y_start;
    end
    x_start = x_start <<< 2;
    y_start = y_start <<< 2;
  end

  // ---------------------------------------------------------------------------
  // Rotation
  // ---------------------------------------------------------------------------
  assign x_shifted  = x_q >>> index;
  assign y_shifted  = y_q >>> index;
  assign step_angle = cordic_angle(index);

  always_ff @(posedge clk) begin
    if (load) begin
      x_q <= x_start;
      y_q <= y_start;
      z_q <= '0;
    end else if (step) begin
      if (!y_q[CORDIC_W-1]) begin
        x_q <= x_q + y_shifted;
        y_q <= y_q - x_shifted;
        z_q <= z_q + step_angle;
      end else begin
        x_q <= x_q - y_shifted;
        y_q <= y_q + x_shifted;
        z_q <= z_q - step_angle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  // x stays positive and below 2^21 for inputs of 18 bits
  assign magnitude = x_q[2+:MAGNITUDE_W];
  assign angle     = z_q;

  logic unused_x_bits;
  assign unused_x_bits = ^{x_q[CORDIC_W-1:MAGNITUDE_W+2], x_q[1:0]};

endmodule
