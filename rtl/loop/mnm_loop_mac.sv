// =============================================================================
// mnm_loop_mac.sv : multiplier-accumulator and product normaliser
// =============================================================================

module mnm_loop_mac
  import mnm_pkg::*;
  import mnm_loop_pkg::*;
(
    input  logic                      clk,
    input  logic                      issue,
    input  logic signed [MUL_A_W-1:0] operand_a,
    input  logic signed [MUL_B_W-1:0] operand_b,
    input  logic                      multiply,
    input  logic                      accumulate,
    input  logic                      negate,
    input  logic                      clear,
    input  mac_dest_e                 dest,
    input  logic                      norm_find,
    input  logic                      norm_shift,
    output cordic_in_t                cross_product,
    output cordic_in_t                dot_product,
    output logic signed [MUL_P_W-1:0] product
);

  typedef logic signed [MUL_P_W-1:0] product_t;
  typedef logic signed [MAC_W-1:0] mac_t;

  logic signed [MUL_A_W-1:0] operand_a_q;
  logic signed [MUL_B_W-1:0] operand_b_q;
  product_t                  product_q;
  mac_t                      cross_q;
  mac_t                      dot_q;
  mac_t                      sum_in;
  mac_t                      sum;
  logic        [SHIFT_W-1:0] shift_q;
  logic        [SHIFT_W-1:0] shift;
  logic        [  MAC_W-2:0] sign_change;

  // ---------------------------------------------------------------------------
  // Multiply
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (issue) begin
      operand_a_q <= operand_a;
      operand_b_q <= operand_b;
    end
  end

  always_ff @(posedge clk) begin
    if (multiply) begin
      product_q <= operand_a_q * operand_b_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulate
  // ---------------------------------------------------------------------------
  always_comb begin
    if (clear) begin
      sum_in = '0;
    end else if (dest == MAC_DOT) begin
      sum_in = dot_q;
    end else begin
      sum_in = cross_q;
    end
    sum = negate ? sum_in - MAC_W'(product_q) : sum_in + MAC_W'(product_q);
  end

  // ---------------------------------------------------------------------------
  // Normalise
  // ---------------------------------------------------------------------------
  // Bit i is set where bit i + 1 of either sum differs from bit i. The highest
  // such bit above 18 gives the shift that brings both into 20 bits.
  assign sign_change = (cross_q[MAC_W-1:1] ^ cross_q[MAC_W-2:0]) | (dot_q[MAC_W-1:1] ^ dot_q[MAC_W-2:0]);

  always_comb begin
    shift = '0;
    for (int b = CORDIC_IN_W - 1; b < MAC_W - 1; b++) begin
      if (sign_change[b]) begin
        shift = SHIFT_W'(b - (CORDIC_IN_W - 2));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (norm_find) begin
      shift_q <= shift;
    end
  end

  always_ff @(posedge clk) begin
    if (accumulate && dest == MAC_CROSS) begin
      cross_q <= sum;
    end else if (norm_shift) begin
      cross_q <= cross_q >>> shift_q;
    end
  end

  always_ff @(posedge clk) begin
    if (accumulate && dest == MAC_DOT) begin
      dot_q <= sum;
    end else if (norm_shift) begin
      dot_q <= dot_q >>> shift_q;
    end
  end

  assign product       = product_q;
  assign cross_product = cross_q[CORDIC_IN_W-1:0];
  assign dot_product   = dot_q[CORDIC_IN_W-1:0];

  logic unused_sign_bits;
  assign unused_sign_bits = ^sign_change[CORDIC_IN_W-2:0];

endmodule
