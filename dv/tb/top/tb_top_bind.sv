// =============================================================================
// tb_top_bind.sv : protocol checkers on the top-level ports
// =============================================================================

// -----------------------------------------------------------------------------
// APB slave
// -----------------------------------------------------------------------------
bind mnm_top mnm_chk_apb_slave #(
    .ADDR_WIDTH(12),
    .DATA_WIDTH(32)
) u_chk_top_apb (
    .pclk   (core_clk),
    .presetn(core_rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pready (pready),
    .prdata (prdata),
    .pslverr(pslverr)
);

// -----------------------------------------------------------------------------
// AXI4 write master
// -----------------------------------------------------------------------------
// The address may be accepted after the first data beat, as long as it was
// presented no later than that beat, so W_AFTER_AW stays off here.
bind mnm_top mnm_chk_axi_wr_master #(
    .ADDR_WIDTH     (32),
    .DATA_WIDTH     (32),
    .ID_WIDTH       (4),
    .MAX_OUTSTANDING(4),
    .W_AFTER_AW     (1'b0)
) u_chk_top_axi (
    .aclk   (core_clk),
    .aresetn(core_rst_n),
    .awvalid(awvalid),
    .awready(awready),
    .awid   (awid),
    .awaddr (awaddr),
    .awlen  (awlen),
    .awsize (awsize),
    .awburst(awburst),
    .wvalid (wvalid),
    .wready (wready),
    .wdata  (wdata),
    .wstrb  (wstrb),
    .wlast  (wlast),
    .bvalid (bvalid),
    .bready (bready),
    .bid    (bid),
    .bresp  (bresp)
);
