// =============================================================================
// mnm_chk_ram.sv : RAM port collision and address checks
// =============================================================================

module mnm_chk_ram #(
    parameter int unsigned ADDR_WIDTH      = 8,
    parameter bit          CHECK_COLLISION = 1'b1
) (
    input logic                  clk,
    input logic                  rd_en,
    input logic [ADDR_WIDTH-1:0] rd_addr,
    input logic                  wr_en,
    input logic [ADDR_WIDTH-1:0] wr_addr
);

  // The two-port macro has no conflict handling, so the unit must bypass
  if (CHECK_COLLISION) begin : g_collision
    a_no_collision :
    assert property (@(posedge clk) rd_en && wr_en |-> rd_addr != wr_addr)
    else $error("%m: read and write of address 0x%0h in one cycle", rd_addr);
  end

  a_rd_addr_known :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr))
  else $error("%m: read with unknown address");

  a_wr_addr_known :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr))
  else $error("%m: write with unknown address");

endmodule
