// =============================================================================
// mnm_iso_clamp.sv : isolation clamp for outputs of a switched domain
// =============================================================================

module mnm_iso_clamp #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] CLAMP_VALUE = '0
) (
    input  logic             iso_en,
    input  logic [WIDTH-1:0] iso_d,
    output logic [WIDTH-1:0] iso_q
);

  assign iso_q = iso_en ? CLAMP_VALUE : iso_d;

endmodule
