// =============================================================================
// mnm_tb_pwr_ctrl.sv : SoC power controller model with random delays
// =============================================================================

module mnm_tb_pwr_ctrl #(
  parameter string NAME = "pwr"
) (
  input  logic clk,
  input  logic rst_n,
  input  logic req,
  output logic ack
);

  int unsigned delay_max = 20;
  bit          hold      = 1'b0;
  int unsigned switch_count;
  int unsigned protocol_errors;
  int unsigned wait_cycles;
  logic        req_seen;

  // The acknowledge follows the request after 1 to delay_max cycles, and
  // keeps its level while hold is set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack         <= 1'b0;
      wait_cycles <= 0;
      req_seen    <= 1'b0;
    end else begin
      req_seen <= req;
      if (req != ack) begin
        if (req != req_seen && req_seen != ack) begin
          $display("[%0t] %s: request changed before its acknowledge", $time, NAME);
          protocol_errors++;
        end
        if (hold) begin
          wait_cycles <= 0;
        end else if (wait_cycles == 0) begin
          wait_cycles <= 1 + $urandom_range(delay_max);
        end else if (wait_cycles == 1) begin
          ack          <= req;
          wait_cycles  <= 0;
          switch_count <= switch_count + 1;
        end else begin
          wait_cycles <= wait_cycles - 1;
        end
      end else begin
        wait_cycles <= 0;
      end
    end
  end

endmodule
