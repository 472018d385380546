// =============================================================================
// mnm_ram_2p.sv : one-read one-write RAM wrapper, macro or flip-flops
// =============================================================================

module mnm_ram_2p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data
);

  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH);
  localparam int unsigned ARRAY_BITS = DEPTH * WIDTH;
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  localparam bit USE_FLOPS = ARRAY_BITS <= FLOP_LIMIT_BITS;
  localparam bit USE_256X32 = !USE_FLOPS && DEPTH == 256 && WIDTH == 32;
  localparam bit USE_512X32 = !USE_FLOPS && DEPTH == 512 && WIDTH == 32;
  localparam bit USE_1024X32 = !USE_FLOPS && DEPTH == 1024 && WIDTH == 32;

  // ---------------------------------------------------------------------------
  // Array
  // ---------------------------------------------------------------------------
  // Port A of a macro writes and port B reads. The array instance is called
  // u_array in every branch, so that the backdoor reaches it by one path.
  if (USE_FLOPS) begin : g_array
    mnm_ram_2p_flops #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_array (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );
  end else if (USE_256X32) begin : g_array
    logic [WIDTH-1:0] unused_write_port_dout;

    RM_IHPSG13_2P_256x32_c2_bm_bist u_array (
        .A_CLK      (clk),
        .A_MEN      (wr_en),
        .A_WEN      (1'b1),
        .A_REN      (1'b0),
        .A_ADDR     (wr_addr),
        .A_DIN      (wr_data),
        .A_DLY      (1'b1),
        .A_DOUT     (unused_write_port_dout),
        .A_BM       ({WIDTH{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (clk),
        .B_MEN      (rd_en),
        .B_WEN      (1'b0),
        .B_REN      (1'b1),
        .B_ADDR     (rd_addr),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (rd_data),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end else if (USE_512X32) begin : g_array
    logic [WIDTH-1:0] unused_write_port_dout;

    RM_IHPSG13_2P_512x32_c2_bm_bist u_array (
        .A_CLK      (clk),
        .A_MEN      (wr_en),
        .A_WEN      (1'b1),
        .A_REN      (1'b0),
        .A_ADDR     (wr_addr),
        .A_DIN      (wr_data),
        .A_DLY      (1'b1),
        .A_DOUT     (unused_write_port_dout),
        .A_BM       ({WIDTH{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (clk),
        .B_MEN      (rd_en),
        .B_WEN      (1'b0),
        .B_REN      (1'b1),
        .B_ADDR     (rd_addr),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (rd_data),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end else if (USE_1024X32) begin : g_array
    logic [WIDTH-1:0] unused_write_port_dout;

    RM_IHPSG13_2P_1024x32_c2_bm_bist u_array (
        .A_CLK      (clk),
        .A_MEN      (wr_en),
        .A_WEN      (1'b1),
        .A_REN      (1'b0),
        .A_ADDR     (wr_addr),
        .A_DIN      (wr_data),
        .A_DLY      (1'b1),
        .A_DOUT     (unused_write_port_dout),
        .A_BM       ({WIDTH{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (clk),
        .B_MEN      (rd_en),
        .B_WEN      (1'b0),
        .B_REN      (1'b1),
        .B_ADDR     (rd_addr),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (rd_data),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end else begin : g_array
    // Elaboration stops here. The array keeps the backdoor path resolvable, so
    // that every tool reports this error rather than a missing scope.
    $error("mnm_ram_2p: no SRAM macro for %0d x %0d bits", DEPTH, WIDTH);

    mnm_ram_2p_flops #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_array (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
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
