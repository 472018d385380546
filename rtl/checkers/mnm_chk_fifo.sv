// =============================================================================
// mnm_chk_fifo.sv : FIFO scoreboard, level and handshake checks
// =============================================================================

module mnm_chk_fifo #(
    parameter int unsigned WIDTH       = 8,
    parameter int unsigned DEPTH       = 4,
    parameter int unsigned LEVEL_WIDTH = 3,
    parameter bit          SAME_CLOCK  = 1'b1
) (
    input logic                   wr_clk,
    input logic                   wr_rst_n,
    input logic                   wr_valid,
    input logic                   wr_ready,
    input logic [      WIDTH-1:0] wr_data,
    input logic                   rd_clk,
    input logic                   rd_rst_n,
    input logic                   rd_valid,
    input logic                   rd_ready,
    input logic [      WIDTH-1:0] rd_data,
    input logic [LEVEL_WIDTH-1:0] level
);

  // Entries accepted and not yet read, oldest first
  logic [WIDTH-1:0] expected[$];

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  function automatic void check_push();
    if (wr_valid && wr_ready) begin
      expected.push_back(wr_data);
      if (expected.size() > DEPTH) begin
        $error("%m: overflow, %0d entries in a FIFO of %0d", expected.size(), DEPTH);
      end
    end
  endfunction

  // Level is the value before this edge, so it is compared before the pop
  function automatic void check_pop();
    logic [WIDTH-1:0] oldest;
    if (int'(level) > int'(DEPTH)) begin
      $error("%m: level %0d above depth %0d", level, DEPTH);
    end
    if (SAME_CLOCK && int'(level) != expected.size()) begin
      $error("%m: level %0d, scoreboard holds %0d", level, expected.size());
    end
    if (!SAME_CLOCK && int'(level) > expected.size()) begin
      $error("%m: read side sees %0d entries, scoreboard holds %0d", level, expected.size());
    end
    if (rd_valid != (level != '0)) begin
      $error("%m: rd_valid %0b with level %0d", rd_valid, level);
    end
    if (rd_valid && rd_ready) begin
      if (expected.size() == 0) begin
        $error("%m: underflow, read from an empty FIFO");
      end else begin
        oldest = expected.pop_front();
        if (rd_data !== oldest) begin
          $error("%m: read 0x%0h, expected 0x%0h", rd_data, oldest);
        end
      end
    end
  endfunction

  if (SAME_CLOCK) begin : g_same_clock
    // Ready may stay low for the first cycle after reset
    logic first_cycle;

    always @(posedge wr_clk or negedge wr_rst_n) begin
      if (!wr_rst_n) begin
        expected.delete();
        first_cycle <= 1'b1;
      end else begin
        check_pop();
        check_push();
        if (!first_cycle && wr_ready != (level != LEVEL_WIDTH'(DEPTH))) begin
          $error("%m: wr_ready %0b with level %0d", wr_ready, level);
        end
        first_cycle <= 1'b0;
      end
    end
  end else begin : g_two_clocks
    // Either reset flushes both sides, and both side resets assert together
    always @(posedge wr_clk or negedge wr_rst_n) begin
      if (!wr_rst_n) begin
        expected.delete();
      end else begin
        check_push();
      end
    end

    always @(posedge rd_clk or negedge rd_rst_n) begin
      if (rd_rst_n) begin
        check_pop();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watched entry
  // ---------------------------------------------------------------------------
  // The properties of the formal proof of the sample FIFO. Entries are
  // numbered by pushes and pops, and the next push is watched whenever no
  // watched entry is waiting, so that every depth of the FIFO is reached in
  // turn.
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1) + 1;

  // The counts start at random values in simulation, so the checks wait
  // until both sides have been seen in reset at a clock edge
  logic wr_reset_seen_q;
  logic rd_reset_seen_q;
  logic counts_valid;

  initial wr_reset_seen_q = 1'b0;
  initial rd_reset_seen_q = 1'b0;

  always @(posedge wr_clk) if (!wr_rst_n) wr_reset_seen_q <= 1'b1;
  always @(posedge rd_clk) if (!rd_rst_n) rd_reset_seen_q <= 1'b1;

  assign counts_valid = wr_reset_seen_q && rd_reset_seen_q;

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] push_count_q;
  logic [COUNT_W-1:0] pop_count_q;
  logic [COUNT_W-1:0] held;
  logic               watch_armed_q;
  logic               watch_turn_q;
  logic               watch_done_turn_q;
  logic [COUNT_W-1:0] watch_index_q;
  logic [  WIDTH-1:0] watch_data_q;
  logic               watch_waiting;
  logic               watch_pop;

  assign push          = wr_valid && wr_ready;
  assign pop           = rd_valid && rd_ready;
  assign held          = push_count_q - pop_count_q;
  assign watch_waiting = watch_armed_q && watch_turn_q != watch_done_turn_q;
  assign watch_pop     = pop && watch_waiting && pop_count_q == watch_index_q;

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      push_count_q  <= '0;
      watch_armed_q <= 1'b0;
      watch_turn_q  <= 1'b0;
      watch_index_q <= '0;
      watch_data_q  <= '0;
    end else if (push) begin
      push_count_q <= push_count_q + 1'b1;
      if (!watch_waiting) begin
        watch_armed_q <= 1'b1;
        watch_turn_q  <= !watch_done_turn_q;
        watch_index_q <= push_count_q;
        watch_data_q  <= wr_data;
      end
    end
  end

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      pop_count_q       <= '0;
      watch_done_turn_q <= 1'b0;
    end else if (pop) begin
      pop_count_q <= pop_count_q + 1'b1;
      if (watch_pop) begin
        watch_done_turn_q <= watch_turn_q;
      end
    end
  end

  a_pop_written :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !counts_valid) pop |-> held != '0)
  else $error("%m: pop with no entry held");

  a_held_bound :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !counts_valid)
      held <= COUNT_W'(DEPTH))
  else $error("%m: %0d entries held in a FIFO of %0d", held, DEPTH);

  a_push_room :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !counts_valid)
      push |-> held < COUNT_W'(DEPTH))
  else $error("%m: push into a full FIFO");

  a_level_held :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !counts_valid)
      COUNT_W'(level) <= held)
  else $error("%m: level %0d above the %0d entries held", level, held);

  a_watch_order :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !counts_valid)
      watch_pop |-> rd_data == watch_data_q)
  else
    $error(
        "%m: watched entry %0d left as 0x%0h, written as 0x%0h",
        watch_index_q,
        rd_data,
        watch_data_q
    );

  // ---------------------------------------------------------------------------
  // Reset and handshake
  // ---------------------------------------------------------------------------
  // The reset checks start at the second edge in reset, because flops that
  // start from random values in simulation see no reset edge at time zero
  // and keep those values until the first clock edge. The registers that
  // mark an edge already seen in reset start at zero to avoid a random
  // start arming the check at the first edge.
  logic wr_in_reset;
  logic rd_in_reset;
  logic wr_in_reset_q;
  logic rd_in_reset_q;

  assign wr_in_reset = !wr_rst_n;
  assign rd_in_reset = !rd_rst_n;

  initial wr_in_reset_q = 1'b0;
  initial rd_in_reset_q = 1'b0;

  always @(posedge wr_clk) wr_in_reset_q <= wr_in_reset;
  always @(posedge rd_clk) rd_in_reset_q <= rd_in_reset;

  a_wr_ready_in_reset :
  assert property (@(posedge wr_clk) wr_in_reset && wr_in_reset_q |-> !wr_ready)
  else $error("%m: wr_ready high in reset");

  a_rd_valid_in_reset :
  assert property (@(posedge rd_clk) rd_in_reset && rd_in_reset_q |-> !rd_valid)
  else $error("%m: rd_valid high in reset");

  a_flags_known :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) !$isunknown({wr_ready, wr_valid}))
  else $error("%m: unknown write handshake");

  a_rd_valid_held :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_valid && !rd_ready |=> rd_valid)
  else $error("%m: rd_valid dropped without a read");

  a_rd_data_stable :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_valid && !rd_ready |=> $stable(
      rd_data
  ))
  else $error("%m: rd_data changed while waiting");

endmodule
