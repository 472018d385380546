// =============================================================================
// mnm_sram_model.sv : behavioural core of the SG13G2 SRAM macro models
// =============================================================================

`ifndef SYNTHESIS

// Both ports are clocked by A_CLK. The wrappers tie B_CLK to the same net, and
// a B_CLK that differs from A_CLK is reported as an error.
module mnm_sram_model #(
    parameter int unsigned WORDS = 1024,
    parameter int unsigned BITS  = 32,
    parameter bit          DUAL  = 1'b0
) (
    input  logic                     a_clk,
    input  logic                     a_men,
    input  logic                     a_wen,
    input  logic                     a_ren,
    input  logic [$clog2(WORDS)-1:0] a_addr,
    input  logic [         BITS-1:0] a_din,
    input  logic [         BITS-1:0] a_bm,
    input  logic                     a_dly,
    input  logic                     a_bist_en,
    output logic [         BITS-1:0] a_dout,
    input  logic                     b_clk,
    input  logic                     b_men,
    input  logic                     b_wen,
    input  logic                     b_ren,
    input  logic [$clog2(WORDS)-1:0] b_addr,
    input  logic [         BITS-1:0] b_din,
    input  logic [         BITS-1:0] b_bm,
    input  logic                     b_dly,
    input  logic                     b_bist_en,
    output logic [         BITS-1:0] b_dout
);

  localparam int unsigned ADDR_WIDTH = $clog2(WORDS);

  logic [BITS-1:0] mem[WORDS];

  // ---------------------------------------------------------------------------
  // Undefined data
  // ---------------------------------------------------------------------------
  function automatic logic [BITS-1:0] undefined_word();
    logic [BITS-1:0] word;
`ifdef VERILATOR
    logic [31:0] chunk;
    chunk = '0;
    for (int unsigned index = 0; index < BITS; index++) begin
      if (index % 32 == 0) begin
        chunk = $urandom();
      end
      word[index] = chunk[index%32];
    end
`else
    word = 'x;
`endif
    return word;
  endfunction

  function automatic logic [BITS-1:0] masked_word(input logic [BITS-1:0] old_word,
                                                  input logic [BITS-1:0] new_word,
                                                  input logic [BITS-1:0] mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  // ---------------------------------------------------------------------------
  // Port operations
  // ---------------------------------------------------------------------------
  always @(posedge a_clk) begin
    logic            a_access;
    logic            b_access;
    logic            collision;
    logic [BITS-1:0] a_word;
    logic [BITS-1:0] b_word;

    a_access  = a_men && (a_wen || a_ren);
    b_access  = DUAL && b_men && (b_wen || b_ren);
    collision = a_access && b_access && (a_wen || b_wen) && a_addr == b_addr;

    if (a_access && (a_dly !== 1'b1 || a_bist_en !== 1'b0)) begin
      $error("%m: A_DLY must be 1 and A_BIST_EN 0 in functional mode");
    end
    if (b_access && (b_dly !== 1'b1 || b_bist_en !== 1'b0)) begin
      $error("%m: B_DLY must be 1 and B_BIST_EN 0 in functional mode");
    end
    if (DUAL && b_clk !== a_clk) begin
      $error("%m: the model needs B_CLK tied to A_CLK");
    end

    // Port A
    if (a_access) begin
      if ($isunknown(a_addr)) begin
        if (a_wen) begin
          for (int unsigned index = 0; index < WORDS; index++) begin
            mem[index] <= 'x;
          end
        end
        a_word = 'x;
      end else if (a_wen) begin
        a_word = masked_word(mem[a_addr], a_din, a_bm);
        mem[a_addr] <= a_word;
      end else begin
        a_word = mem[a_addr];
      end
      if (a_ren) begin
        a_dout <= collision ? undefined_word() : a_word;
      end
    end

    // Port B
    if (b_access) begin
      if ($isunknown(b_addr)) begin
        if (b_wen) begin
          for (int unsigned index = 0; index < WORDS; index++) begin
            mem[index] <= 'x;
          end
        end
        b_word = 'x;
      end else if (b_wen) begin
        b_word = masked_word(mem[b_addr], b_din, b_bm);
        mem[b_addr] <= b_word;
      end else begin
        b_word = mem[b_addr];
      end
      if (b_ren) begin
        b_dout <= collision ? undefined_word() : b_word;
      end
    end

    // Two writes to one word leave it undefined. This assignment is scheduled
    // last, so it overrides both port writes.
    if (collision && a_wen && b_wen) begin
      mem[a_addr] <= undefined_word();
    end
  end

  // ---------------------------------------------------------------------------
  // Backdoor
  // ---------------------------------------------------------------------------
  task automatic backdoor_write(input logic [ADDR_WIDTH-1:0] backdoor_addr,
                                input logic [BITS-1:0] backdoor_data);
    mem[backdoor_addr] = backdoor_data;
  endtask

  function automatic logic [BITS-1:0] backdoor_read(input logic [ADDR_WIDTH-1:0] backdoor_addr);
    return mem[backdoor_addr];
  endfunction

endmodule

`endif
