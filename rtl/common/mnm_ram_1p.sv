// =============================================================================
// mnm_ram_1p.sv : single-port RAM wrapper, macro or flip-flops
// =============================================================================

module mnm_ram_1p #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ram_en,
    input  logic                     ram_we,
    input  logic [$clog2(DEPTH)-1:0] ram_addr,
    input  logic [        WIDTH-1:0] ram_wdata,
    output logic [        WIDTH-1:0] ram_rdata
);

  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH);
  localparam int unsigned ARRAY_BITS = DEPTH * WIDTH;
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  localparam bit USE_FLOPS = ARRAY_BITS <= FLOP_LIMIT_BITS;
  localparam bit USE_1024X32 = !USE_FLOPS && DEPTH == 1024 && WIDTH == 32;
  localparam bit USE_512X32 = !USE_FLOPS && DEPTH == 512 && WIDTH == 32;

  // ---------------------------------------------------------------------------
  // Array
  // ---------------------------------------------------------------------------
  // The array instance is called u_array in every branch, so that the backdoor
  // reaches it by one path.
  if (USE_FLOPS) begin : g_array
    mnm_ram_1p_flops #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_array (
        .clk      (clk),
        .ram_en   (ram_en),
        .ram_we   (ram_we),
        .ram_addr (ram_addr),
        .ram_wdata(ram_wdata),
        .ram_rdata(ram_rdata)
    );
  end else if (USE_1024X32) begin : g_array
    RM_IHPSG13_1P_1024x32_c2_bm_bist u_array (
        .A_CLK      (clk),
        .A_MEN      (ram_en),
        .A_WEN      (ram_we),
        .A_REN      (!ram_we),
        .A_ADDR     (ram_addr),
        .A_DIN      (ram_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (ram_rdata),
        .A_BM       ({WIDTH{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (USE_512X32) begin : g_array
    RM_IHPSG13_1P_512x32_c2_bm_bist u_array (
        .A_CLK      (clk),
        .A_MEN      (ram_en),
        .A_WEN      (ram_we),
        .A_REN      (!ram_we),
        .A_ADDR     (ram_addr),
        .A_DIN      (ram_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (ram_rdata),
        .A_BM       ({WIDTH{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else begin : g_array
    // Elaboration stops here. The array keeps the backdoor path resolvable, so
    // that every tool reports this error rather than a missing scope.
    $error("mnm_ram_1p: no SRAM macro for %0d x %0d bits", DEPTH, WIDTH);

    mnm_ram_1p_flops #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_array (
        .clk      (clk),
        .ram_en   (ram_en),
        .ram_we   (ram_we),
        .ram_addr (ram_addr),
        .ram_wdata(ram_wdata),
        .ram_rdata(ram_rdata)
    );
  end

  // ---------------------------------------------------------------------------
  // Backdoor
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Testbench access to any word, whatever the array maps to
  task automatic backdoor_write(input logic [ADDR_WIDTH-1:0] backdoor_addr,
                                input logic [WIDTH-1:0] backdoor_data);
    g_array.u_array.backdoor_write(backdoor_addr, backdoor_data);
  endtask

  function automatic logic [WIDTH-1:0] backdoor_read(input logic [ADDR_WIDTH-1:0] backdoor_addr);
    return g_array.u_array.backdoor_read(backdoor_addr);
  endfunction
`endif

endmodule
