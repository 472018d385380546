// =============================================================================
// mnm_chk_apb_slave.sv : APB3 protocol rules seen at a slave
// =============================================================================

module mnm_chk_apb_slave #(
    parameter int unsigned ADDR_WIDTH = 12,
    parameter int unsigned DATA_WIDTH = 32
) (
    input logic                  pclk,
    input logic                  presetn,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [ADDR_WIDTH-1:0] paddr,
    input logic [DATA_WIDTH-1:0] pwdata,
    input logic                  pready,
    input logic [DATA_WIDTH-1:0] prdata,
    input logic                  pslverr
);

  logic access;
  logic access_end;
  logic in_reset;

  assign access     = psel && penable;
  assign access_end = access && pready;
  assign in_reset   = !presetn;

  // ---------------------------------------------------------------------------
  // Requester sequence
  // ---------------------------------------------------------------------------
  a_control_known :
  assert property (@(posedge pclk) disable iff (!presetn) !$isunknown({psel, penable}))
  else $error("%m: unknown psel or penable");

  a_enable_needs_select :
  assert property (@(posedge pclk) disable iff (!presetn) penable |-> psel)
  else $error("%m: penable without psel");

  a_setup_then_access :
  assert property (@(posedge pclk) disable iff (!presetn) psel && !penable |=> psel && penable)
  else $error("%m: setup phase not followed by an access phase");

  a_access_held :
  assert property (@(posedge pclk) disable iff (!presetn) access && !pready |=> access && $stable(
      {pwrite, paddr, pwdata}
  ))
  else $error("%m: request changed during wait states");

  a_access_ends :
  assert property (@(posedge pclk) disable iff (!presetn) access_end |=> !penable)
  else $error("%m: penable held after the transfer ended");

  a_request_known :
  assert property (@(posedge pclk) disable iff (!presetn) psel |-> !$isunknown({pwrite, paddr}))
  else $error("%m: unknown address or direction");

  // ---------------------------------------------------------------------------
  // Completer response
  // ---------------------------------------------------------------------------
  // Checked from the second edge in reset, as flops that start from random
  // values in simulation see no reset edge at time zero. The register that
  // marks an edge already seen in reset starts at zero to avoid a random
  // start arming the check at the first edge.
  logic in_reset_q;

  initial in_reset_q = 1'b0;

  always @(posedge pclk) in_reset_q <= in_reset;

  a_ready_in_reset :
  assert property (@(posedge pclk) in_reset && in_reset_q |-> !pready)
  else $error("%m: pready high in reset");

  a_ready_known :
  assert property (@(posedge pclk) disable iff (!presetn) access |-> !$isunknown(pready))
  else $error("%m: unknown pready in an access");

  // Stricter than the protocol, which ignores pslverr outside the last cycle
  a_error_with_ready :
  assert property (@(posedge pclk) disable iff (!presetn) pslverr |-> access_end)
  else $error("%m: pslverr outside the last cycle of a transfer");

  a_read_data_known :
  assert property (@(posedge pclk) disable iff (!presetn)
      access_end && !pwrite && !pslverr |-> !$isunknown(
      prdata
  ))
  else $error("%m: unknown prdata on a read");

endmodule
