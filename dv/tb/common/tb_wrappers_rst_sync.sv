// =============================================================================
// tb_wrappers_rst_sync.sv : reset synchronizer and two-flop synchronizer
// =============================================================================

module tb_wrappers_rst_sync (
    input logic enable
);

  localparam int unsigned SYNC_WIDTH = 4;
  localparam logic [SYNC_WIDTH-1:0] SYNC_RESET_VALUE = 4'b1010;

  logic                         clk = 1'b0;
  logic                         rst_n_in = 1'b0;
  logic                         scan_en = 1'b0;
  logic                         rst_n_out;
  logic        [SYNC_WIDTH-1:0] sync_d = '0;
  logic        [SYNC_WIDTH-1:0] sync_q;
  int unsigned                  trials;

  initial begin
    wait (enable);
    forever #5 clk = ~clk;
  end

  mnm_tb_watchdog u_watchdog (
      .clk   (clk),
      .enable(enable)
  );

  mnm_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .scan_en  (scan_en),
      .rst_n_out(rst_n_out)
  );

  mnm_sync2 #(
      .WIDTH      (SYNC_WIDTH),
      .RESET_VALUE(SYNC_RESET_VALUE)
  ) u_sync2 (
      .clk   (clk),
      .rst_n (rst_n_out),
      .sync_d(sync_d),
      .sync_q(sync_q)
  );

  // ---------------------------------------------------------------------------
  // Two-flop synchronizer model
  // ---------------------------------------------------------------------------
  // Input sampled at one edge appears after the next edge
  logic [SYNC_WIDTH-1:0] stage              [2];
  logic                  model_valid = 1'b0;

  always @(posedge clk or negedge rst_n_out) begin
    if (!rst_n_out) begin
      stage[0] <= SYNC_RESET_VALUE;
      stage[1] <= SYNC_RESET_VALUE;
      model_valid <= 1'b1;
    end else begin
      stage[0] <= sync_d;
      stage[1] <= stage[0];
    end
  end

  always @(negedge clk) begin
    if (enable && model_valid) begin
      mnm_tb_pkg::check(sync_q == stage[1], $sformatf(
                        "sync_q 0x%0h, expected 0x%0h", sync_q, stage[1]));
    end
    sync_d <= SYNC_WIDTH'($urandom());
  end

  // ---------------------------------------------------------------------------
  // Reset assertion and release
  // ---------------------------------------------------------------------------
  // Delay from a falling edge that stays 500 ps clear of both clock edges
  function automatic realtime off_edge_delay();
    int unsigned delay_ps;
    delay_ps = 500 + $urandom_range(8000);
    if (delay_ps > 4500 && delay_ps < 5500) begin
      delay_ps += 1000;
    end
    return delay_ps * 1ps;
  endfunction

  initial begin
    int unsigned edges;
    wait (enable);
    if (!$value$plusargs("trials=%d", trials)) begin
      trials = 200;
    end
    repeat (3) @(negedge clk);

    repeat (trials) begin
      // Release at a random point of a cycle away from the rising edge, then
      // count rising edges
      @(negedge clk);
      #(off_edge_delay());
      rst_n_in = 1'b1;
      edges    = 0;
      while (!rst_n_out) begin
        @(posedge clk);
        edges++;
        #1ps;
      end
      mnm_tb_pkg::check(edges == 2, $sformatf("reset released after %0d edges", edges));

      // Assertion reaches the output without a clock edge
      repeat ($urandom_range(20, 1)) @(negedge clk);
      #(off_edge_delay());
      rst_n_in = 1'b0;
      #1ps;
      mnm_tb_pkg::check(!rst_n_out, "reset assertion waited for a clock edge");
      repeat ($urandom_range(3)) @(negedge clk);
    end

    // Scan mode passes the reset input straight through
    scan_en = 1'b1;
    repeat (20) begin
      @(negedge clk);
      #(off_edge_delay());
      rst_n_in = !rst_n_in;
      #1ps;
      mnm_tb_pkg::check(rst_n_out == rst_n_in, "scan_en does not bypass the synchronizer");
    end

    mnm_tb_pkg::finish();
  end

endmodule
