// =============================================================================
// mnm_ram_2p_free.sv : RAM wrapper with a free read word
// =============================================================================

// The proofs take this module in place of the shipped wrapper. The read word
// is left undriven, so SymbiYosys makes it a free input in every cycle and
// the proof covers any contents the RAM could hold.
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

  logic unused_inputs;
  assign unused_inputs = ^{clk, rd_en, rd_addr, wr_en, wr_addr, wr_data};

endmodule
