// =============================================================================
// tb_wrappers_sync_fifo.sv : random traffic and resets on mnm_sync_fifo
// =============================================================================

module tb_wrappers_sync_fifo (
    input logic enable
);

  localparam int unsigned WIDTH = 8;
  localparam int unsigned NUM_FIFOS = 6;
  localparam int unsigned DEPTHS[NUM_FIFOS] = '{1, 2, 3, 4, 5, 8};
  localparam int unsigned PHASE_CYCLES = 1500;
  localparam int unsigned PERCENTS[5] = '{5, 30, 50, 90, 100};

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycles = 0;
  int unsigned total_cycles;
  int unsigned write_percent = 50;
  int unsigned read_percent = 50;
  int unsigned resets = 0;

  initial begin
    wait (enable);
    forever #5 clk = ~clk;
  end

  mnm_tb_watchdog u_watchdog (
      .clk   (clk),
      .enable(enable)
  );

  // ---------------------------------------------------------------------------
  // FIFOs under test, each with its own scoreboard
  // ---------------------------------------------------------------------------
  int unsigned pops     [NUM_FIFOS];
  int unsigned full_seen[NUM_FIFOS];
  int unsigned flushed  [NUM_FIFOS];
  int unsigned remaining[NUM_FIFOS];

  for (genvar fifo = 0; fifo < NUM_FIFOS; fifo++) begin : g_fifo
    localparam int unsigned DEPTH = DEPTHS[fifo];
    localparam int unsigned LEVEL_WIDTH = $clog2(DEPTH + 1);

    logic                   wr_valid = 1'b0;
    logic                   wr_ready;
    logic [      WIDTH-1:0] wr_data = '0;
    logic                   rd_valid;
    logic                   rd_ready = 1'b0;
    logic [      WIDTH-1:0] rd_data;
    logic [LEVEL_WIDTH-1:0] level;
    logic [      WIDTH-1:0] expected        [$];
    logic                   first_cycle;
    logic                   edge_in_reset;
    logic                   write_waiting;

    mnm_sync_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk     (clk),
        .rst_n   (rst_n),
        .wr_valid(wr_valid),
        .wr_ready(wr_ready),
        .wr_data (wr_data),
        .rd_valid(rd_valid),
        .rd_ready(rd_ready),
        .rd_data (rd_data),
        .level   (level)
    );

    // Reset flushes the model at once
    always @(negedge rst_n) begin
      if (expected.size() != 0) begin
        flushed[fifo]++;
      end
      expected.delete();
    end

    // Ready may stay low for the first cycle after reset, however short the
    // reset was
    always @(posedge clk or negedge rst_n) begin
      first_cycle <= !rst_n;
    end

    always @(posedge clk) begin
      edge_in_reset <= !rst_n;
      write_waiting <= rst_n && wr_valid && !wr_ready;
    end

    always @(posedge clk) begin
      if (enable && !rst_n) begin
        // From the second edge, as the flops start from random values
        if (edge_in_reset) begin
          mnm_tb_pkg::check(!wr_ready && !rd_valid, $sformatf(
                            "fifo %0d: handshake high in reset", fifo));
        end
      end else if (enable) begin
        mnm_tb_pkg::check(level == LEVEL_WIDTH'(expected.size()), $sformatf(
                          "fifo %0d: level %0d, model %0d", fifo, level, expected.size()));
        mnm_tb_pkg::check(rd_valid == (expected.size() != 0), $sformatf(
                          "fifo %0d: rd_valid %0b with %0d entries", fifo, rd_valid, expected.size()
                          ));
        if (!first_cycle) begin
          mnm_tb_pkg::check(
              wr_ready == (expected.size() < DEPTH), $sformatf(
              "fifo %0d: wr_ready %0b with %0d entries", fifo, wr_ready, expected.size()));
        end
        if (rd_valid && rd_ready && expected.size() != 0) begin
          mnm_tb_pkg::check(rd_data == expected[0], $sformatf(
                            "fifo %0d: read 0x%0h, expected 0x%0h", fifo, rd_data, expected[0]));
          void'(expected.pop_front());
          pops[fifo]++;
        end
        if (wr_valid && wr_ready) begin
          expected.push_back(wr_data);
        end
        if (expected.size() == DEPTH) begin
          full_seen[fifo]++;
        end
        remaining[fifo] = expected.size();
      end
    end

    // Stimulus changes away from the sampling edge. A waiting write keeps its
    // data, as the handshake requires.
    always @(negedge clk) begin
      if (!write_waiting) begin
        wr_valid <= $urandom_range(99) < write_percent;
        wr_data  <= WIDTH'($urandom());
      end
      rd_ready <= $urandom_range(99) < read_percent;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    wait (enable);
    if (!$value$plusargs("cycles=%d", total_cycles)) begin
      total_cycles = 30000;
    end
    foreach (pops[fifo]) begin
      pops[fifo]      = 0;
      full_seen[fifo] = 0;
      flushed[fifo]   = 0;
      remaining[fifo] = 0;
    end

    // Reset with an edge, because the flops start from random values
    #1ps rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (cycles < total_cycles) begin
      @(negedge clk);
      cycles++;
      if (cycles % PHASE_CYCLES == 0) begin
        write_percent = PERCENTS[$urandom_range(4)];
        read_percent  = PERCENTS[$urandom_range(4)];
      end

      // Reset at an arbitrary point of the cycle clear of the clock edges,
      // released after at least one edge as a reset synchronizer would
      if ($urandom_range(999) == 0) begin
        #(500ps + $urandom_range(3500) * 1ps + ($urandom_range(1) != 0 ? 5000ps : 0ps));
        rst_n = 1'b0;
        resets++;
        @(posedge clk);
        repeat ($urandom_range(3, 1)) @(negedge clk);
        rst_n = 1'b1;
      end
    end

    // Drain
    write_percent = 0;
    read_percent  = 100;
    repeat (20) @(negedge clk);

    foreach (pops[fifo]) begin
      mnm_tb_pkg::check(pops[fifo] > total_cycles / 20, $sformatf(
                        "fifo %0d: only %0d reads", fifo, pops[fifo]));
      mnm_tb_pkg::check(full_seen[fifo] != 0, $sformatf("fifo %0d: never full", fifo));
      mnm_tb_pkg::check(remaining[fifo] == 0, $sformatf("fifo %0d: not drained", fifo));
    end
    mnm_tb_pkg::check(resets >= 3, $sformatf("only %0d resets", resets));
    $display("sync fifo: %0d cycles, %0d resets, reads per fifo %p, flushes %p", cycles, resets,
             pops, flushed);
    mnm_tb_pkg::finish();
  end

endmodule
