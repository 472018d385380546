// =============================================================================
// RM_IHPSG13_1P_512x32_c2_bm_bist.sv : simulation model of the 512 x 32 single-port SRAM
// =============================================================================

`ifndef SYNTHESIS

module RM_IHPSG13_1P_512x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 8:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 8:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM
);

  localparam int unsigned WORDS = 512;
  localparam int unsigned BITS = 32;
  localparam int unsigned ADDR_WIDTH = 9;

  logic [BITS-1:0] unused_port_b_dout;

  mnm_sram_model #(
      .WORDS(WORDS),
      .BITS (BITS),
      .DUAL (1'b0)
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
      .b_clk    (A_CLK),
      .b_men    (1'b0),
      .b_wen    (1'b0),
      .b_ren    (1'b0),
      .b_addr   ('0),
      .b_din    ('0),
      .b_bm     ('0),
      .b_dly    (1'b1),
      .b_bist_en(1'b0),
      .b_dout   (unused_port_b_dout)
  );

  // The BIST port is not modelled. The core checks that it stays disabled.
  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN, A_BIST_BM};

  task automatic backdoor_write(input logic [ADDR_WIDTH-1:0] backdoor_addr,
                                input logic [BITS-1:0] backdoor_data);
    u_core.backdoor_write(backdoor_addr, backdoor_data);
  endtask

  function automatic logic [BITS-1:0] backdoor_read(input logic [ADDR_WIDTH-1:0] backdoor_addr);
    return u_core.backdoor_read(backdoor_addr);
  endfunction

endmodule

`endif
