// =============================================================================
// mnm_ram_1p_flops.sv : single-port flip-flop array for small RAMs
// =============================================================================

module mnm_ram_1p_flops #(
    parameter int unsigned DEPTH = 64,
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

  logic [WIDTH-1:0] mem_q       [DEPTH];
  logic [WIDTH-1:0] ram_rdata_q;

  always_ff @(posedge clk) begin
    if (ram_en && ram_we) begin
      mem_q[ram_addr] <= ram_wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_en && !ram_we) begin
      ram_rdata_q <= mem_q[ram_addr];
    end
  end

  assign ram_rdata = ram_rdata_q;

  // ---------------------------------------------------------------------------
  // Backdoor
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  task automatic backdoor_write(input logic [ADDR_WIDTH-1:0] backdoor_addr,
                                input logic [WIDTH-1:0] backdoor_data);
    mem_q[backdoor_addr] = backdoor_data;
  endtask

  function automatic logic [WIDTH-1:0] backdoor_read(input logic [ADDR_WIDTH-1:0] backdoor_addr);
    return mem_q[backdoor_addr];
  endfunction
`endif

endmodule
