// =============================================================================
// mnm_acqcorr_code.sv : code registers, Gold generator and code lines
// =============================================================================

module mnm_acqcorr_code
  import mnm_pkg::*;
  import mnm_acqcorr_pkg::*;
(
    input  logic                               acq_clk,
    input  logic                               acq_rst_n,
    input  logic                               fill_start,
    input  logic                               fill_start_sel,
    input  logic [     CHIP_W-1:0]             fill_start_g2,
    input  logic                               fill_cancel,
    output logic                               fill_busy,
    output logic                               fill_sel,
    output logic [     CHIP_W-1:0]             fill_g2,
    output logic [  CODE_REGS-1:0]             code_full,
    output logic [  CODE_REGS-1:0][CHIP_W-1:0] code_g2,
    input  logic [      LINES-1:0]             line_load,
    input  logic                               line_load_sel,
    input  logic [ACQ_PHASE_W-1:0]             line_load_base,
    input  logic                               line_shift,
    output logic [      LINES-1:0]             line_code_sel,
    input  logic [LANE_GROUPS-1:0]             group_shift,
    output logic [LANE_GROUPS-1:0][ LINES-1:0] group_chip
);

  localparam int unsigned LAST_CHIP = CHIPS_PER_CODE - 1;

  logic                                  fill_busy_q;
  logic                                  fill_sel_q;
  logic [        CHIP_W-1:0]             fill_g2_q;
  logic [        CHIP_W-1:0]             fill_count_q;
  logic [        CHIP_W-1:0]             g1_q;
  logic [        CHIP_W-1:0]             g2_q;
  logic [     CODE_REGS-1:0]             full_q;
  logic [     CODE_REGS-1:0][CHIP_W-1:0] tag_q;
  logic [CHIPS_PER_CODE-1:0]             code_q       [CODE_REGS];

  logic                                  chip;
  logic                                  fill_last;
  logic                                  g1_feedback;
  logic                                  g2_feedback;

  logic [         LINES-1:0]             line_sel_q;
  logic [         LINES-1:0][CHIP_W-1:0] line_index_q;
  logic [         LINES-1:0]             line_half_q;
  logic [         LINES-1:0]             line_chip;

  // ---------------------------------------------------------------------------
  // Gold generator
  // ---------------------------------------------------------------------------
  // Registers are held with bit 0 as stage 10, the order of G2_INIT
  assign chip        = g1_q[0] ^ g2_q[0];
  assign g1_feedback = g1_q[7] ^ g1_q[0];
  assign g2_feedback = g2_q[8] ^ g2_q[7] ^ g2_q[4] ^ g2_q[2] ^ g2_q[1] ^ g2_q[0];
  assign fill_last   = fill_count_q == CHIP_W'(LAST_CHIP);

  always_ff @(posedge acq_clk or negedge acq_rst_n) begin
    if (!acq_rst_n) begin
      fill_busy_q  <= 1'b0;
      fill_sel_q   <= 1'b0;
      fill_g2_q    <= '0;
      fill_count_q <= '0;
      full_q       <= '0;
      tag_q        <= '0;
    end else if (fill_start) begin
      fill_busy_q            <= 1'b1;
      fill_sel_q             <= fill_start_sel;
      fill_g2_q              <= fill_start_g2;
      fill_count_q           <= '0;
      full_q[fill_start_sel] <= 1'b0;
      tag_q[fill_start_sel]  <= fill_start_g2;
    end else if (fill_cancel) begin
      fill_busy_q <= 1'b0;
    end else if (fill_busy_q) begin
      fill_count_q <= fill_count_q + 1'b1;
      if (fill_last) begin
        fill_busy_q        <= 1'b0;
        full_q[fill_sel_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge acq_clk) begin
    if (fill_start) begin
      g1_q <= '1;
      g2_q <= fill_start_g2;
    end else if (fill_busy_q) begin
      g1_q <= {g1_feedback, g1_q[CHIP_W-1:1]};
      g2_q <= {g2_feedback, g2_q[CHIP_W-1:1]};
    end
  end

  // Chip 0 enters first and reaches bit 0 after the last step
  for (genvar reg_index = 0; reg_index < CODE_REGS; reg_index++) begin : g_code
    always_ff @(posedge acq_clk) begin
      if (fill_busy_q && !fill_cancel && fill_sel_q == reg_index) begin
        code_q[reg_index] <= {chip, code_q[reg_index][CHIPS_PER_CODE-1:1]};
      end
    end
  end

  assign fill_busy = fill_busy_q;
  assign fill_sel  = fill_sel_q;
  assign fill_g2   = fill_g2_q;
  assign code_full = full_q;
  assign code_g2   = tag_q;

  // ---------------------------------------------------------------------------
  // Code lines
  // ---------------------------------------------------------------------------
  // The index leads the lanes by one shift, because the chip is registered
  // into every group before it is used.
  for (genvar line = 0; line < LINES; line++) begin : g_line
    always_ff @(posedge acq_clk or negedge acq_rst_n) begin
      if (!acq_rst_n) begin
        line_sel_q[line]   <= 1'b0;
        line_index_q[line] <= '0;
        line_half_q[line]  <= 1'b0;
      end else if (line_load[line]) begin
        line_sel_q[line]   <= line_load_sel;
        line_index_q[line] <= line_load_base[ACQ_PHASE_W-1:1];
        line_half_q[line]  <= line_load_base[0];
      end else if (line_shift) begin
        line_half_q[line] <= !line_half_q[line];
        if (line_half_q[line]) begin
          line_index_q[line] <= line_index_q[line] == CHIP_W'(LAST_CHIP) ? '0
                                : line_index_q[line] + 1'b1;
        end
      end
    end

    assign line_chip[line] = code_q[line_sel_q[line]][line_index_q[line]];
  end

  assign line_code_sel = line_sel_q;

  // Each group has its own copy to keep the broadcast fan-out to a sixteenth
  // of the lanes
  for (genvar group = 0; group < LANE_GROUPS; group++) begin : g_group
    (* keep *) logic [LINES-1:0] chip_q;

    always_ff @(posedge acq_clk) begin
      if (group_shift[group]) begin
        chip_q <= line_chip;
      end
    end

    assign group_chip[group] = chip_q;
  end

endmodule
