// =============================================================================
// mnm_loop_post_advance.sv : bit index and bit count advance over a sleep
// =============================================================================

module mnm_loop_post_advance
  import mnm_pkg::*;
(
    input  logic                    core_clk,
    input  logic                    load,
    input  logic                    step,
    input  logic [PROP_COUNT_W-1:0] epochs,
    input  logic [ BIT_PHASE_W-1:0] index,
    input  logic [ BIT_PHASE_W-1:0] period,
    output logic [ BIT_PHASE_W-1:0] first_index,
    output logic [            31:0] bits_passed
);

  localparam int unsigned DIVIDEND_W = PROP_COUNT_W + 1;

  logic [ DIVIDEND_W-1:0] dividend_q;
  logic [BIT_PHASE_W-1:0] remainder_q;
  logic [  BIT_PHASE_W:0] trial;
  logic                   fits;

  // The first dump after wake lies index + E + 2 code periods after the
  // start of the bit of the last dump. Restoring division by the period,
  // one quotient bit per step, gives its index and the bits passed.
  assign trial = {remainder_q, dividend_q[DIVIDEND_W-1]};
  assign fits  = trial >= {1'b0, period};

  always_ff @(posedge core_clk) begin
    if (load) begin
      dividend_q  <= DIVIDEND_W'(epochs) + DIVIDEND_W'(index) + DIVIDEND_W'(2);
      remainder_q <= '0;
    end else if (step) begin
      dividend_q  <= {dividend_q[DIVIDEND_W-2:0], fits};
      remainder_q <= fits ? BIT_PHASE_W'(trial - {1'b0, period}) : trial[BIT_PHASE_W-1:0];
    end
  end

  assign first_index = remainder_q;
  assign bits_passed = dividend_q[31:0];

  logic unused_quotient;
  assign unused_quotient = dividend_q[DIVIDEND_W-1];

endmodule
