// =============================================================================
// RM_IHPSG13_2P_256x32_c2_bm_bist.sv : simulation model of the 256 x 32 two-port SRAM
// =============================================================================

`ifndef SYNTHESIS

module RM_IHPSG13_2P_256x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 7:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 7:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);

  localparam int unsigned WORDS = 256;
  localparam int unsigned BITS = 32;
  localparam int unsigned ADDR_WIDTH = 8;

  mnm_sram_model #(
      .WORDS(WORDS),
      .BITS (BITS),
      .DUAL (1'b1)
  ) u_core (
      .a_clk    (A_CLK),
      .a_men    (A_MEN),
      .a_wen    (A_WEN),
      .a_ren    (A_REN),
      .a_addr   (A_ADDR),
      .a_din    (A_DIN),
      .a_bm     (A_BM),
      .a_dly    (A_DLY),
      .a_bist_en(A_BIST_EN),
      .a_dout   (A_DOUT),
      .b_clk    (B_CLK),
      .b_men    (B_MEN),
      .b_wen    (B_WEN),
      .b_ren    (B_REN),
      .b_addr   (B_ADDR),
      .b_din    (B_DIN),
      .b_bm     (B_BM),
      .b_dly    (B_DLY),
      .b_bist_en(B_BIST_EN),
      .b_dout   (B_DOUT)
  );

  // The BIST ports are not modelled. The core checks that they stay disabled.
  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN, A_BIST_BM,
                         B_BIST_CLK, B_BIST_MEN, B_BIST_WEN, B_BIST_REN, B_BIST_ADDR, B_BIST_DIN, B_BIST_BM};

  task automatic backdoor_write(input logic [ADDR_WIDTH-1:0] backdoor_addr,
                                input logic [BITS-1:0] backdoor_data);
    u_core.backdoor_write(backdoor_addr, backdoor_data);
  endtask

  function automatic logic [BITS-1:0] backdoor_read(input logic [ADDR_WIDTH-1:0] backdoor_addr);
    return u_core.backdoor_read(backdoor_addr);
  endfunction

endmodule

`endif
