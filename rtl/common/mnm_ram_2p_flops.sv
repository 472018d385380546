// =============================================================================
// mnm_ram_2p_flops.sv : one-read one-write flip-flop array for small RAMs
// =============================================================================

module mnm_ram_2p_flops #(
    parameter int unsigned DEPTH = 16,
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

  logic [WIDTH-1:0] mem_q     [DEPTH];
  logic [WIDTH-1:0] rd_data_q;

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem_q[wr_addr] <= wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data_q <= mem_q[rd_addr];
    end
  end

`ifdef SYNTHESIS
  assign rd_data = rd_data_q;
`else
  // ---------------------------------------------------------------------------
  // Collision model
  // ---------------------------------------------------------------------------
  // The flops would return the old word on a collision, but the macros give no
  // defined value. Scramble it here as well so that no unit relies on it.
  logic             collision_q;
  logic [WIDTH-1:0] garbage_q;

  function automatic logic [WIDTH-1:0] garbage_word();
    logic [WIDTH-1:0] word;
`ifdef VERILATOR
    logic [31:0] chunk;
    chunk = '0;
    for (int unsigned index = 0; index < WIDTH; index++) begin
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

  always_ff @(posedge clk) begin
    if (rd_en) begin
      collision_q <= wr_en && wr_addr == rd_addr;
    end
    if (rd_en && wr_en && wr_addr == rd_addr) begin
      garbage_q <= garbage_word();
    end
  end

  assign rd_data = collision_q ? garbage_q : rd_data_q;

  // ---------------------------------------------------------------------------
  // Backdoor
  // ---------------------------------------------------------------------------
  task automatic backdoor_write(input logic [ADDR_WIDTH-1:0] backdoor_addr,
                                input logic [WIDTH-1:0] backdoor_data);
    mem_q[backdoor_addr] = backdoor_data;
  endtask

  function automatic logic [WIDTH-1:0] backdoor_read(input logic [ADDR_WIDTH-1:0] backdoor_addr);
    return mem_q[backdoor_addr];
  endfunction
`endif

endmodule
