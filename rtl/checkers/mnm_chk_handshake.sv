// =============================================================================
// mnm_chk_handshake.sv : valid and ready handshake rules
// =============================================================================

module mnm_chk_handshake #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("%m: valid is unknown out of reset");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("%m: valid dropped before ready");

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data))
  else $error("%m: data changed while valid waited for ready");

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(data))
  else $error("%m: data is unknown while valid");

endmodule
