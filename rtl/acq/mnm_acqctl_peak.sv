// =============================================================================
// mnm_acqctl_peak.sv : five-peak list, one cell per cycle
// =============================================================================

module mnm_acqctl_peak
  import mnm_pkg::*;
  import mnm_acqctl_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       peak_clear,
    input  logic       peak_restore,
    input  peak_list_t peak_restore_list,
    input  logic       cell_valid,
    input  cell_t      cell_data,
    output peak_list_t peaks
);

  localparam int unsigned PHASE_DIFF_W = ACQ_PHASE_W + 1;
  localparam int unsigned BIN_DIFF_W = ACQ_BIN_W + 1;
  localparam int unsigned NEAR_PHASES = 2;
  localparam int unsigned NEAR_BINS = 1;

  peak_list_t                 peaks_q;
  peak_list_t                 peaks_next;
  logic       [ACQ_PEAKS-1:0] neighbour;
  logic       [ACQ_PEAKS-1:0] not_below;
  logic       [ACQ_PEAKS-1:0] first_neighbour;
  logic       [ACQ_PEAKS-1:0] up_to_neighbour;
  logic       [ACQ_PEAKS-1:0] keeps_rank;
  logic       [ACQ_PEAKS-1:0] keeps_above;
  peak_list_t                 peaks_down;
  logic                       any_neighbour;
  logic                       takes_cell;

  // ---------------------------------------------------------------------------
  // Neighbour test
  // ---------------------------------------------------------------------------
  // Phases wrap at 2046, so a distance of 2044 or 2045 one way is 2 or 1 the
  // other way. Bins do not wrap.
  function automatic logic phase_near(input logic [ACQ_PHASE_W-1:0] a,
                                      input logic [ACQ_PHASE_W-1:0] b);
    logic [PHASE_DIFF_W-1:0] difference;
    logic [PHASE_DIFF_W-1:0] distance;
    difference = {1'b0, a} - {1'b0, b};
    distance   = difference[PHASE_DIFF_W-1] ? -difference : difference;
    return distance <= PHASE_DIFF_W'(NEAR_PHASES) || distance >= PHASE_DIFF_W'(ACQ_PHASES - NEAR_PHASES);
  endfunction

  function automatic logic bin_near(input logic [ACQ_BIN_W-1:0] a, input logic [ACQ_BIN_W-1:0] b);
    logic [BIN_DIFF_W-1:0] difference;
    logic [BIN_DIFF_W-1:0] distance;
    difference = {1'b0, a} - {1'b0, b};
    distance   = difference[BIN_DIFF_W-1] ? -difference : difference;
    return distance <= BIN_DIFF_W'(NEAR_BINS);
  endfunction

  always_comb begin
    for (int unsigned rank = 0; rank < ACQ_PEAKS; rank++) begin
      neighbour[rank] = peaks_q[rank].valid && phase_near(cell_data.phase, peaks_q[rank].phase) &&
          bin_near(cell_data.bin, peaks_q[rank].bin);
      not_below[rank] = peaks_q[rank].valid && peaks_q[rank].energy >= cell_data.energy;
    end
  end

  // ---------------------------------------------------------------------------
  // Placement
  // ---------------------------------------------------------------------------
  // The list is kept sorted, so not_below is a run of ones from entry 0. A
  // neighbour cell removes its highest-ranked neighbour and a new cell removes
  // the fifth entry. Either way it lands below every entry of greater or equal
  // energy above the removed one, and the entries between move down by one.
  always_comb begin
    any_neighbour = |neighbour;
    for (int unsigned rank = 0; rank < ACQ_PEAKS; rank++) begin
      up_to_neighbour[rank] = 1'b1;
      for (int unsigned above = 0; above < rank; above++) begin
        if (neighbour[above]) begin
          up_to_neighbour[rank] = 1'b0;
        end
      end
      first_neighbour[rank] = neighbour[rank] && up_to_neighbour[rank];
      keeps_rank[rank] = up_to_neighbour[rank] && !neighbour[rank] && not_below[rank];
    end

    takes_cell = cell_valid && (any_neighbour ? !(|(first_neighbour & not_below)) : !not_below[ACQ_PEAKS-1]);
  end

  assign keeps_above = {keeps_rank[ACQ_PEAKS-2:0], 1'b1};
  assign peaks_down  = {peaks_q[ACQ_PEAKS-2:0], peak_t'('0)};

  always_comb begin
    peaks_next = peaks_q;
    if (takes_cell) begin
      for (int unsigned rank = 0; rank < ACQ_PEAKS; rank++) begin
        if (up_to_neighbour[rank] && !keeps_rank[rank]) begin
          if (keeps_above[rank]) begin
            peaks_next[rank] = '{
                valid: 1'b1,
                phase: cell_data.phase,
                bin: cell_data.bin,
                energy: cell_data.energy
            };
          end else begin
            peaks_next[rank] = peaks_down[rank];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // List
  // ---------------------------------------------------------------------------
  // A cell that arrives with the clear opens the new list. It is the first
  // cell of the next job, which can follow the last cell of a job directly.
  // A restore puts back the list as a test saw it. Cells of the flushed
  // passes may have entered while the test ran, and none arrives with it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peaks_q <= '0;
    end else if (peak_clear) begin
      peaks_q <= '0;
      peaks_q[0] <= '{
          valid: cell_valid,
          phase: cell_data.phase,
          bin: cell_data.bin,
          energy: cell_data.energy
      };
    end else if (peak_restore) begin
      peaks_q <= peak_restore_list;
    end else begin
      peaks_q <= peaks_next;
    end
  end

  assign peaks = peaks_q;

endmodule
