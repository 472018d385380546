// =============================================================================
// mnm_sync_fifo.sv : single-clock flip-flop FIFO of any depth
// =============================================================================

module mnm_sync_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       wr_valid,
    output logic                       wr_ready,
    input  logic [          WIDTH-1:0] wr_data,
    output logic                       rd_valid,
    input  logic                       rd_ready,
    output logic [          WIDTH-1:0] rd_data,
    output logic [$clog2(DEPTH+1)-1:0] level
);

  localparam int unsigned PTR_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned LEVEL_WIDTH = $clog2(DEPTH + 1);
  localparam logic [PTR_WIDTH-1:0] LAST_SLOT = PTR_WIDTH'(DEPTH - 1);
  localparam logic [LEVEL_WIDTH-1:0] FULL_LEVEL = LEVEL_WIDTH'(DEPTH);

  logic [      WIDTH-1:0] mem_q      [DEPTH];
  logic [  PTR_WIDTH-1:0] wr_ptr_q;
  logic [  PTR_WIDTH-1:0] rd_ptr_q;
  logic [LEVEL_WIDTH-1:0] level_q;
  logic [LEVEL_WIDTH-1:0] level_next;
  logic                   wr_ready_q;
  logic                   rd_valid_q;
  logic                   push;
  logic                   pop;

  assign push = wr_valid && wr_ready_q;
  assign pop  = rd_valid_q && rd_ready;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (push) begin
      mem_q[wr_ptr_q] <= wr_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Pointers and level
  // ---------------------------------------------------------------------------
  always_comb begin
    level_next = level_q;
    if (push && !pop) begin
      level_next = level_q + 1'b1;
    end else if (pop && !push) begin
      level_next = level_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (push) begin
      wr_ptr_q <= wr_ptr_q == LAST_SLOT ? '0 : wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (pop) begin
      rd_ptr_q <= rd_ptr_q == LAST_SLOT ? '0 : rd_ptr_q + 1'b1;
    end
  end

  // Ready is low in reset, so nothing is accepted before the first edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q    <= '0;
      wr_ready_q <= 1'b0;
      rd_valid_q <= 1'b0;
    end else begin
      level_q    <= level_next;
      wr_ready_q <= level_next != FULL_LEVEL;
      rd_valid_q <= level_next != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign wr_ready = wr_ready_q;
  assign rd_valid = rd_valid_q;
  assign rd_data  = mem_q[rd_ptr_q];
  assign level    = level_q;

endmodule
