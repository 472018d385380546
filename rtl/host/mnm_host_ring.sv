// =============================================================================
// mnm_host_ring.sv : record FIFO of one ring
// =============================================================================

module mnm_host_ring
  import mnm_pkg::*;
  import mnm_host_pkg::*;
#(
    parameter int unsigned SLOTS     = 16,
    parameter int unsigned RAM_WORDS = SLOTS * RECORD_WORDS
) (
    input logic clk,
    input logic rst_n,

    // Word writer
    input  logic                  wr_en,
    input  logic [WORD_SEL_W-1:0] wr_word,
    input  logic [AXI_DATA_W-1:0] wr_data,
    input  logic                  wr_acq,
    output logic                  full,

    // Issue
    output logic                     head_valid,
    output logic [$clog2(SLOTS)-1:0] head_slot,
    output logic                     head_acq,
    input  logic                     head_pop,

    // Word reader
    input  logic                     rd_en,
    input  logic [$clog2(SLOTS)-1:0] rd_slot,
    input  logic [   WORD_SEL_W-1:0] rd_word,
    output logic [   AXI_DATA_W-1:0] rd_data,
    input  logic                     slot_free
);

  localparam int unsigned INDEX_W = $clog2(SLOTS);
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_WORDS);
  localparam logic [WORD_SEL_W-1:0] LAST_WORD = WORD_SEL_W'(RECORD_WORDS - 1);

  // Pointers carry one wrap bit
  logic [INDEX_W:0] wr_ptr_q;
  logic [INDEX_W:0] head_ptr_q;
  logic [INDEX_W:0] free_ptr_q;
  logic [SLOTS-1:0] acq_q;

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------
  // A slot is committed after its last word and released after the reader has
  // taken its last word or dropped it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q   <= '0;
      head_ptr_q <= '0;
      free_ptr_q <= '0;
    end else begin
      if (wr_en && wr_word == LAST_WORD) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (head_pop) begin
        head_ptr_q <= head_ptr_q + 1'b1;
      end
      if (slot_free) begin
        free_ptr_q <= free_ptr_q + 1'b1;
      end
    end
  end

  assign full = wr_ptr_q[INDEX_W] != free_ptr_q[INDEX_W]
             && wr_ptr_q[INDEX_W-1:0] == free_ptr_q[INDEX_W-1:0];
  assign head_valid = head_ptr_q != wr_ptr_q;
  assign head_slot = head_ptr_q[INDEX_W-1:0];

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // ACQ record flags
  always_ff @(posedge clk) begin
    if (wr_en && wr_word == '0) begin
      acq_q[wr_ptr_q[INDEX_W-1:0]] <= wr_acq;
    end
  end

  assign head_acq = acq_q[head_slot];

  // A slot is read only once committed and written only once released, so the
  // two ports never meet on one word
  mnm_ram_2p #(
      .DEPTH(RAM_WORDS),
      .WIDTH(AXI_DATA_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(RAM_ADDR_W'({rd_slot, rd_word})),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(RAM_ADDR_W'({wr_ptr_q[INDEX_W-1:0], wr_word})),
      .wr_data(wr_data)
  );

endmodule
