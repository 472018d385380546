// =============================================================================
// tb_wrappers.sv : testbench top for the common wrappers
// =============================================================================

module tb_wrappers;

  logic run_sync_fifo = 1'b0;
  logic run_async_fifo = 1'b0;
  logic run_ram = 1'b0;
  logic run_rst_sync = 1'b0;
  logic run_clk_gate = 1'b0;
  logic run_iso_clamp = 1'b0;
  logic run_checkers = 1'b0;

  // One part of the bench runs per test, chosen by +part=<name>
  initial begin
    string part;
    if (!$value$plusargs("part=%s", part)) begin
      mnm_tb_pkg::fail("no +part=<name> given");
    end
    case (part)
      "sync_fifo":  run_sync_fifo = 1'b1;
      "async_fifo": run_async_fifo = 1'b1;
      "ram":        run_ram = 1'b1;
      "rst_sync":   run_rst_sync = 1'b1;
      "clk_gate":   run_clk_gate = 1'b1;
      "iso_clamp":  run_iso_clamp = 1'b1;
      "checkers":   run_checkers = 1'b1;
      default:      mnm_tb_pkg::fail($sformatf("unknown part %s", part));
    endcase
  end

  tb_wrappers_sync_fifo u_sync_fifo (.enable(run_sync_fifo));
  tb_wrappers_async_fifo u_async_fifo (.enable(run_async_fifo));
  tb_wrappers_ram u_ram (.enable(run_ram));
  tb_wrappers_rst_sync u_rst_sync (.enable(run_rst_sync));
  tb_wrappers_clk_gate u_clk_gate (.enable(run_clk_gate));
  tb_wrappers_iso_clamp u_iso_clamp (.enable(run_iso_clamp));
  tb_wrappers_checkers u_checkers (.enable(run_checkers));

endmodule
