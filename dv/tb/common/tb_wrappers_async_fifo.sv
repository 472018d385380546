// =============================================================================
// tb_wrappers_async_fifo.sv : unrelated clocks and side resets on mnm_async_fifo
// =============================================================================

module tb_wrappers_async_fifo (
    input logic enable
);

  localparam int unsigned WIDTH = 16;
  localparam int unsigned DEPTH_LOG2 = 3;
  localparam int unsigned DEPTH = 2 ** DEPTH_LOG2;

  // Entries that wait longer than this with rd_valid low are lost. The limits
  // cover the pointer synchronizer and the read side leaving reset.
  localparam int unsigned STALL_LIMIT_WR = 3;
  localparam int unsigned STALL_LIMIT_RD = 8;
  localparam int unsigned PERCENTS[5] = '{10, 40, 70, 95, 100};

  logic                       wr_clk = 1'b0;
  logic                       rd_clk = 1'b0;
  logic                       wr_rst_n = 1'b1;
  logic                       rd_rst_n = 1'b1;
  logic                       scan_en = 1'b0;
  logic                       wr_side_rst_n;
  logic                       wr_valid = 1'b0;
  logic                       wr_ready;
  logic        [   WIDTH-1:0] wr_data = '0;
  logic                       rd_valid;
  logic                       rd_ready = 1'b0;
  logic        [   WIDTH-1:0] rd_data;
  logic        [DEPTH_LOG2:0] rd_level;

  int unsigned                wr_half_ps;
  int unsigned                rd_half_ps;
  realtime                    wr_next_edge = 0;
  realtime                    rd_next_edge = 0;
  int unsigned                total_reads;
  int unsigned                write_percent = 50;
  int unsigned                read_percent = 50;
  int unsigned                reads = 0;
  int unsigned                writes = 0;
  int unsigned                full_seen = 0;
  int unsigned                wr_resets_busy = 0;
  int unsigned                rd_resets_busy = 0;
  int unsigned                first_cycle_attempts = 0;
  int unsigned                resets = 0;
  logic        [   WIDTH-1:0] expected                 [$];
  logic                       write_waiting = 1'b0;
  logic                       wr_was_in_reset = 1'b1;
  logic                       wr_edge_in_reset = 1'b0;
  logic                       rd_edge_in_reset = 1'b0;

  // ---------------------------------------------------------------------------
  // Clocks with unrelated periods and phase
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("wr_half_ps=%d", wr_half_ps)) begin
      wr_half_ps = 30549;
    end
    if (!$value$plusargs("rd_half_ps=%d", rd_half_ps)) begin
      rd_half_ps = 6109;
    end
    wait (enable);
    #($urandom_range(wr_half_ps) * 1ps);
    forever begin
      wr_next_edge = $realtime + wr_half_ps * 1ps;
      #(wr_half_ps * 1ps) wr_clk = ~wr_clk;
    end
  end

  initial begin
    wait (enable);
    #($urandom_range(rd_half_ps) * 1ps);
    forever begin
      rd_next_edge = $realtime + rd_half_ps * 1ps;
      #(rd_half_ps * 1ps) rd_clk = ~rd_clk;
    end
  end

  // Moves a reset off any clock edge due at this very time
  task automatic step_off_edges();
    while ($realtime == wr_next_edge || $realtime == rd_next_edge) begin
      #1ps;
    end
  endtask

  mnm_tb_watchdog u_watchdog (
      .clk   (rd_clk),
      .enable(enable)
  );

  mnm_async_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_dut (
      .wr_clk(wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data(wr_data),
      .wr_side_rst_n(wr_side_rst_n),
      .rd_clk(rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data(rd_data),
      .rd_level(rd_level),
      .scan_en(scan_en)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  // Either reset empties the FIFO the moment it is asserted
  logic any_reset;
  assign any_reset = !wr_rst_n || !rd_rst_n;

  always @(posedge any_reset) begin
    expected.delete();
  end

  // Write side. Nothing is accepted while either side is in reset.
  always @(posedge wr_clk) begin
    if (enable) begin
      // Reset checks start at the second edge, as the flops start from random
      // values
      if (any_reset) begin
        mnm_tb_pkg::check(!wr_edge_in_reset || !wr_ready, "wr_ready high while a side is in reset");
      end else begin
        if (wr_was_in_reset && wr_valid) begin
          first_cycle_attempts++;
        end
        if (wr_valid && wr_ready) begin
          mnm_tb_pkg::check(expected.size() < DEPTH, "write accepted into a full FIFO");
          expected.push_back(wr_data);
          writes++;
        end
      end
      if (expected.size() == DEPTH) begin
        full_seen++;
      end
      write_waiting    <= !any_reset && wr_valid && !wr_ready;
      wr_was_in_reset  <= !wr_rst_n;
      wr_edge_in_reset <= any_reset;
    end
  end

  // Read side
  int unsigned rd_stall = 0;
  int unsigned wr_edges_since_write = 0;

  always @(posedge wr_clk) begin
    wr_edges_since_write <= wr_valid && wr_ready ? 0 : wr_edges_since_write + 1;
  end

  always @(posedge rd_clk) begin
    if (enable) begin
      rd_edge_in_reset <= any_reset;
      if (any_reset) begin
        mnm_tb_pkg::check(!rd_edge_in_reset || !rd_valid, "rd_valid high while a side is in reset");
        rd_stall = 0;
      end else begin
        mnm_tb_pkg::check(int'(rd_level) <= expected.size(), $sformatf(
                          "rd_level %0d with %0d entries", rd_level, expected.size()));
        mnm_tb_pkg::check(!rd_valid || expected.size() != 0, "rd_valid with an empty FIFO");
        if (rd_valid && rd_ready && expected.size() != 0) begin
          mnm_tb_pkg::check(rd_data == expected[0], $sformatf(
                            "read 0x%0h, expected 0x%0h", rd_data, expected[0]));
          void'(expected.pop_front());
          reads++;
        end

        // An entry must show up within the synchronizer latency
        rd_stall = expected.size() != 0 && !rd_valid && wr_edges_since_write >= STALL_LIMIT_WR
            ? rd_stall + 1 : 0;
        mnm_tb_pkg::check(rd_stall <= STALL_LIMIT_RD, "entries present but rd_valid stays low");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // A write is always offered in the first cycle after a write-side reset
  always @(negedge wr_clk) begin
    if (!write_waiting) begin
      wr_valid <= $urandom_range(99) < write_percent || wr_was_in_reset;
      wr_data  <= WIDTH'($urandom());
    end
  end

  always @(negedge rd_clk) begin
    rd_ready <= $urandom_range(99) < read_percent;
  end

  // Assert at any time, release after an edge of the side's own clock, as the
  // reset synchronizer in front of each side would
  task automatic reset_write_side(input int unsigned cycles);
    if (expected.size() != 0) begin
      wr_resets_busy++;
    end
    wr_rst_n = 1'b0;
    repeat (cycles) @(negedge wr_clk);
    wr_rst_n = 1'b1;
  endtask

  task automatic reset_read_side(input int unsigned cycles);
    if (expected.size() != 0) begin
      rd_resets_busy++;
    end
    rd_rst_n = 1'b0;
    repeat (cycles) @(negedge rd_clk);
    rd_rst_n = 1'b1;
  endtask

  // With scan_en high both side resets follow the reset inputs between clock
  // edges, as the domain synchronizers do
  task automatic check_scan_bypass();
    scan_en = 1'b1;
    #1ps;
    step_off_edges();
    rd_rst_n = 1'b0;
    #1ps;
    mnm_tb_pkg::check(!wr_side_rst_n && !u_dut.rd_side_rst_n,
                      "a read-side reset in scan mode does not reach both sides at once");
    step_off_edges();
    rd_rst_n = 1'b1;
    #1ps;
    mnm_tb_pkg::check(wr_side_rst_n && u_dut.rd_side_rst_n,
                      "a reset release in scan mode waits for the side synchronizers");
    step_off_edges();
    wr_rst_n = 1'b0;
    #1ps;
    mnm_tb_pkg::check(!wr_side_rst_n && !u_dut.rd_side_rst_n,
                      "a write-side reset in scan mode does not reach both sides at once");
    step_off_edges();
    wr_rst_n = 1'b1;
    #1ps;
    mnm_tb_pkg::check(wr_side_rst_n && u_dut.rd_side_rst_n,
                      "a reset release in scan mode waits for the side synchronizers");
    scan_en = 1'b0;
  endtask

  initial begin
    int unsigned next_reset;
    int unsigned saved_read_percent;
    int unsigned saved_write_percent;
    wait (enable);
    if (!$value$plusargs("reads=%d", total_reads)) begin
      total_reads = 20000;
    end

    // Reset with an edge, because the flops start from random values
    #1ps;
    fork
      reset_write_side(2);
      reset_read_side(2);
    join
    next_reset = 1000 + $urandom_range(1000);

    while (reads < total_reads) begin
      @(negedge rd_clk);
      if ($urandom_range(299) == 0) begin
        write_percent = PERCENTS[$urandom_range(4)];
        read_percent  = PERCENTS[$urandom_range(4)];
      end

      // Side resets in mid-traffic, at a random point of both clocks, taking
      // the sides in turn and preferring a moment with entries in flight
      if (reads >= next_reset) begin
        next_reset = reads + 1000 + $urandom_range(1000);
        saved_read_percent = read_percent;
        saved_write_percent = write_percent;
        read_percent = 0;
        write_percent = 100;
        repeat (200) begin
          if (expected.size() >= 2) break;
          @(negedge rd_clk);
        end
        read_percent  = saved_read_percent;
        write_percent = saved_write_percent;
        #($urandom_range(2 * wr_half_ps) * 1ps);
        step_off_edges();
        case (resets % 3)
          0: reset_write_side($urandom_range(3, 1));
          1: reset_read_side($urandom_range(3, 1));
          default: begin
            fork
              reset_write_side($urandom_range(3, 1));
              reset_read_side($urandom_range(3, 1));
            join
          end
        endcase
        resets++;
      end
    end

    mnm_tb_pkg::check(full_seen != 0, "FIFO never full");
    mnm_tb_pkg::check(wr_resets_busy >= 2, $sformatf(
                      "%0d write-side resets with data", wr_resets_busy));
    mnm_tb_pkg::check(rd_resets_busy >= 2, $sformatf(
                      "%0d read-side resets with data", rd_resets_busy));
    mnm_tb_pkg::check(first_cycle_attempts != 0,
                      "no write offered in the first cycle after a reset");
    check_scan_bypass();
    $display("async fifo: %0d writes, %0d reads, resets with data %0d write side %0d read side",
             writes, reads, wr_resets_busy, rd_resets_busy);
    mnm_tb_pkg::finish();
  end

endmodule
