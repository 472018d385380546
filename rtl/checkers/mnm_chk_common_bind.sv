// =============================================================================
// mnm_chk_common_bind.sv : checker bindings for the common wrappers
// =============================================================================

`ifndef SYNTHESIS

// -----------------------------------------------------------------------------
// FIFOs
// -----------------------------------------------------------------------------
bind mnm_sync_fifo mnm_chk_fifo #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .LEVEL_WIDTH($clog2(DEPTH + 1)),
    .SAME_CLOCK (1'b1)
) u_chk_fifo (
    .wr_clk  (clk),
    .wr_rst_n(rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data (wr_data),
    .rd_clk  (clk),
    .rd_rst_n(rst_n),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data (rd_data),
    .level   (level)
);

// Each side is checked against its internal reset, which either reset input
// asserts
bind mnm_async_fifo mnm_chk_fifo #(
    .WIDTH      (WIDTH),
    .DEPTH      (2 ** DEPTH_LOG2),
    .LEVEL_WIDTH(DEPTH_LOG2 + 1),
    .SAME_CLOCK (1'b0)
) u_chk_fifo (
    .wr_clk  (wr_clk),
    .wr_rst_n(wr_side_rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data (wr_data),
    .rd_clk  (rd_clk),
    .rd_rst_n(rd_side_rst_n),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data (rd_data),
    .level   (rd_level)
);

// -----------------------------------------------------------------------------
// RAMs
// -----------------------------------------------------------------------------
bind mnm_ram_2p mnm_chk_ram #(
    .ADDR_WIDTH     ($clog2(DEPTH)),
    .CHECK_COLLISION(1'b1)
) u_chk_ram (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);

bind mnm_ram_1p mnm_chk_ram #(
    .ADDR_WIDTH     ($clog2(DEPTH)),
    .CHECK_COLLISION(1'b0)
) u_chk_ram (
    .clk    (clk),
    .rd_en  (ram_en && !ram_we),
    .rd_addr(ram_addr),
    .wr_en  (ram_en && ram_we),
    .wr_addr(ram_addr)
);

`endif
