// =============================================================================
// mnm_async_fifo_fv.sv : dual-clock FIFO order against a watched entry
// =============================================================================

module mnm_async_fifo_fv #(
    parameter int unsigned WIDTH      = 2,
    parameter int unsigned DEPTH_LOG2 = 2
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_valid,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_ready,
    input logic             env_watch
);

  localparam int unsigned DEPTH = 2 ** DEPTH_LOG2;
  localparam int unsigned COUNT_W = DEPTH_LOG2 + 1;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                wr_ready;
  logic                rd_valid;
  logic [   WIDTH-1:0] rd_data;
  logic [DEPTH_LOG2:0] rd_level;

  mnm_async_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_fifo (
      .wr_clk(wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data(wr_data),
      .wr_side_rst_n(),
      .rd_clk(rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data(rd_data),
      .rd_level(rd_level),
      .scan_en(1'b0)
  );

  // ===========================================================================
  // Reference counts and the watched entry
  // ===========================================================================
  // Either reset flushes the FIFO. Entries are numbered by pushes and pops
  // modulo 2 * DEPTH, which tells every level from 0 to DEPTH apart.
  logic               flush_n;
  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] push_count_q;
  logic [COUNT_W-1:0] pop_count_q;
  logic [COUNT_W-1:0] held;
  logic               watch_q;
  logic [COUNT_W-1:0] watch_index_q;
  logic [  WIDTH-1:0] watch_data_q;
  logic               watch_left_q;
  logic               watch_pop;

  assign flush_n   = wr_rst_n && rd_rst_n;
  assign push      = wr_valid && wr_ready;
  assign pop       = rd_valid && rd_ready;
  assign held      = push_count_q - pop_count_q;
  assign watch_pop = pop && watch_q && !watch_left_q && pop_count_q == watch_index_q;

  always_ff @(posedge wr_clk or negedge flush_n) begin
    if (!flush_n) begin
      push_count_q  <= '0;
      watch_q       <= 1'b0;
      watch_index_q <= '0;
      watch_data_q  <= '0;
    end else if (push) begin
      push_count_q <= push_count_q + 1'b1;
      if (env_watch && !watch_q) begin
        watch_q       <= 1'b1;
        watch_index_q <= push_count_q;
        watch_data_q  <= wr_data;
      end
    end
  end

  always_ff @(posedge rd_clk or negedge flush_n) begin
    if (!flush_n) begin
      pop_count_q  <= '0;
      watch_left_q <= 1'b0;
    end else if (pop) begin
      pop_count_q <= pop_count_q + 1'b1;
      if (watch_pop) begin
        watch_left_q <= 1'b1;
      end
    end
  end

`ifdef FORMAL
  // ===========================================================================
  // Environment
  // ===========================================================================
  // Both resets are asserted until the first read clock edge, then free
  logic init_q = 1'b1;

  always_ff @(posedge rd_clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!wr_rst_n && !rd_rst_n);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Every property is checked at every step of the global clock, not only
  // at clock edges
  always_comb begin
    // Nothing is popped that was not written, and no more than DEPTH entries
    // are held
    a_pop_written : assert (!pop || held != '0);
    a_held_bound : assert (held <= COUNT_W'(DEPTH));
    a_push_room : assert (!push || held < COUNT_W'(DEPTH));

    // The read side never reports more entries than are held
    a_level_held : assert (COUNT_W'(rd_level) <= held);

    // The watched entry leaves once, in its place, unchanged
    a_watch_order : assert (!watch_pop || rd_data == watch_data_q);
  end

  // ===========================================================================
  // Induction invariants
  // ===========================================================================
  // Each reset synchronizer releases in order, each pointer synchronizer
  // holds older copies of the other side's pointer, the registered flags
  // agree with the copies, and the watched entry sits in its word until it
  // leaves
  function automatic logic [COUNT_W-1:0] to_bin(input logic [COUNT_W-1:0] gray);
    logic [COUNT_W-1:0] bin;
    bin[COUNT_W-1] = gray[COUNT_W-1];
    for (int bit_index = COUNT_W - 2; bit_index >= 0; bit_index--) begin
      bin[bit_index] = bin[bit_index+1] ^ gray[bit_index];
    end
    return bin;
  endfunction

  logic [COUNT_W-1:0] rd_copy_meta;
  logic [COUNT_W-1:0] rd_copy;
  logic [COUNT_W-1:0] wr_copy_meta;
  logic [COUNT_W-1:0] wr_copy;
  logic               watch_held;

  assign rd_copy_meta = to_bin(u_fifo.u_rd_ptr_sync.meta_q);
  assign rd_copy      = to_bin(u_fifo.u_rd_ptr_sync.stable_q);
  assign wr_copy_meta = to_bin(u_fifo.u_wr_ptr_sync.meta_q);
  assign wr_copy      = to_bin(u_fifo.u_wr_ptr_sync.stable_q);
  assign watch_held   = watch_q && !watch_left_q;

  always_comb begin
    h_reset :
    assert ((!u_fifo.u_wr_rst_sync.release_q || u_fifo.u_wr_rst_sync.meta_q)
                      && (!u_fifo.u_rd_rst_sync.release_q || u_fifo.u_rd_rst_sync.meta_q));
    h_wr_ptr :
    assert (u_fifo.wr_bin_q == push_count_q
                       && u_fifo.wr_gray_q == (push_count_q ^ (push_count_q >> 1)));
    h_rd_ptr :
    assert (u_fifo.rd_bin_q == pop_count_q
                       && u_fifo.rd_gray_q == (pop_count_q ^ (pop_count_q >> 1)));
    h_rd_copy :
    assert (COUNT_W'(rd_copy_meta - rd_copy) <= COUNT_W'(pop_count_q - rd_copy)
                        && COUNT_W'(pop_count_q - rd_copy) <= COUNT_W'(push_count_q - rd_copy)
                        && COUNT_W'(push_count_q - rd_copy) <= COUNT_W'(DEPTH));
    h_wr_copy :
    assert (COUNT_W'(wr_copy - pop_count_q) <= COUNT_W'(wr_copy_meta - pop_count_q)
                        && COUNT_W'(wr_copy_meta - pop_count_q) <= held);
    h_level :
    assert (COUNT_W'(u_fifo.rd_level_q) <= COUNT_W'(wr_copy - pop_count_q)
                      && u_fifo.rd_valid_q == (u_fifo.rd_level_q != '0));
    h_ready : assert (!u_fifo.wr_ready_q || COUNT_W'(push_count_q - rd_copy) < COUNT_W'(DEPTH));
    h_watch :
    assert (!watch_held || (COUNT_W'(watch_index_q - pop_count_q) < held
                      && u_fifo.mem_q[watch_index_q[DEPTH_LOG2-1:0]] == watch_data_q));
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================
  // The watched entry leaves from a full FIFO
  c_watch_full :
  cover property (@(posedge rd_clk) watch_pop && held == COUNT_W'(DEPTH));
`endif

endmodule
