// =============================================================================
// tb_wrappers_checkers.sv : legal APB and AXI traffic through the checkers
// =============================================================================

module tb_wrappers_checkers (
    input logic enable
);

  localparam int unsigned ID_WIDTH = 4;
  localparam int unsigned MAX_OUTSTANDING = 4;

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  int unsigned transfers;
  int unsigned apb_done = 0;
  int unsigned axi_bursts = 0;
  int unsigned axi_responses = 0;
  int unsigned data_first = 0;

  initial begin
    wait (enable);
    forever #5 clk = ~clk;
  end

  mnm_tb_watchdog u_watchdog (
      .clk   (clk),
      .enable(enable)
  );

  // ---------------------------------------------------------------------------
  // APB requester and completer with random wait states
  // ---------------------------------------------------------------------------
  logic               psel = 1'b0;
  logic               penable = 1'b0;
  logic               pwrite = 1'b0;
  logic        [11:0] paddr = '0;
  logic        [31:0] pwdata = '0;
  logic               pready;
  logic        [31:0] prdata;
  logic               pslverr;
  int unsigned        wait_states = 0;

  mnm_chk_apb_slave #(
      .ADDR_WIDTH(12),
      .DATA_WIDTH(32)
  ) u_chk_apb (
      .pclk   (clk),
      .presetn(rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_states <= 0;
    end else if (psel && !penable) begin
      wait_states <= $urandom_range(3);
    end else if (psel && penable && wait_states != 0) begin
      wait_states <= wait_states - 1;
    end
  end

  assign pready  = rst_n && psel && penable && wait_states == 0;
  assign pslverr = pready && paddr[11];
  assign prdata  = pready && !pwrite ? {20'h0, paddr} : '0;

  initial begin
    wait (enable);
    @(posedge rst_n);
    while (apb_done < transfers) begin
      @(negedge clk);
      if ($urandom_range(3) == 0) begin
        continue;
      end
      psel   <= 1'b1;
      pwrite <= 1'($urandom_range(1));
      paddr  <= 12'($urandom());
      pwdata <= $urandom();
      @(negedge clk);
      penable <= 1'b1;
      do @(posedge clk); while (!pready);
      @(negedge clk);
      psel    <= 1'b0;
      penable <= 1'b0;
      apb_done++;
    end
  end

  // ---------------------------------------------------------------------------
  // AXI write master and memory with random back-pressure
  // ---------------------------------------------------------------------------
  logic                awvalid = 1'b0;
  logic                awready;
  logic [ID_WIDTH-1:0] awid = '0;
  logic [        31:0] awaddr = '0;
  logic [         7:0] awlen = '0;
  logic [         2:0] awsize = 3'd2;
  logic [         1:0] awburst = 2'b01;
  logic                wvalid = 1'b0;
  logic                wready;
  logic [        31:0] wdata = '0;
  logic [         3:0] wstrb = '1;
  logic                wlast = 1'b0;
  logic                bvalid;
  logic                bready = 1'b0;
  logic [ID_WIDTH-1:0] bid;
  logic [         1:0] bresp;

  mnm_chk_axi_wr_master #(
      .ADDR_WIDTH     (32),
      .DATA_WIDTH     (32),
      .ID_WIDTH       (ID_WIDTH),
      .MAX_OUTSTANDING(MAX_OUTSTANDING),
      .MAX_BREADY_WAIT(16),
      .W_AFTER_AW     (1'b0)
  ) u_chk_axi (
      .aclk   (clk),
      .aresetn(rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (bresp)
  );

  mnm_chk_handshake #(
      .WIDTH(33)
  ) u_chk_w (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wvalid),
      .ready(wready),
      .data ({wlast, wdata})
  );

  mnm_chk_handshake #(
      .WIDTH(ID_WIDTH + 40)
  ) u_chk_aw (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(awvalid),
      .ready(awready),
      .data ({awid, awaddr, awlen})
  );

  // Memory side: one response per burst once both its address and its last
  // beat are in, in order
  int unsigned addresses_in = 0;
  int unsigned lasts_in = 0;
  int unsigned responses_out = 0;
  logic        awready_q = 1'b0;
  logic        wready_q = 1'b0;
  logic        bvalid_q = 1'b0;

  assign awready = awready_q;
  assign wready  = wready_q;
  assign bvalid  = bvalid_q;
  assign bid     = '0;
  assign bresp   = 2'b00;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addresses_in  = 0;
      lasts_in      = 0;
      responses_out = 0;
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      bvalid_q  <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        addresses_in++;
      end
      if (wvalid && wready && wlast) begin
        lasts_in++;
      end
      if (bvalid && bready) begin
        responses_out++;
        axi_responses++;
      end
      awready_q <= $urandom_range(2) == 0;
      wready_q  <= $urandom_range(1) == 0;
      if (!(bvalid && !bready)) begin
        bvalid_q <= (addresses_in < lasts_in ? addresses_in : lasts_in) > responses_out
            && $urandom_range(1) == 0;
      end
    end
  end

  always @(negedge clk) begin
    bready <= rst_n && $urandom_range(2) != 0;
  end

  // Master side: bursts of 1 to 16 beats inside a 4 KB page, data sometimes
  // ahead of its address
  task automatic send_address(input logic [7:0] length, input logic [31:0] address);
    @(negedge clk);
    awvalid <= 1'b1;
    awid    <= ID_WIDTH'($urandom());
    awaddr  <= address;
    awlen   <= length;
    do @(posedge clk); while (!awready);
    @(negedge clk);
    awvalid <= 1'b0;
  endtask

  task automatic send_data(input logic [7:0] length);
    for (int beat = 0; beat <= int'(length); beat++) begin
      @(negedge clk);
      wvalid <= 1'b1;
      wdata  <= $urandom();
      wlast  <= beat == int'(length);
      do @(posedge clk); while (!wready);
      @(negedge clk);
      wvalid <= 1'b0;
      wlast  <= 1'b0;
    end
  endtask

  initial begin
    logic [ 7:0] length;
    logic [31:0] address;
    wait (enable);
    @(posedge rst_n);
    while (axi_bursts < transfers) begin
      length  = 8'($urandom_range(15));
      address = {20'($urandom()), 12'($urandom_range(4096 - 4 * (int'(length) + 1))) & 12'hffc};
      while (int'(axi_bursts) - int'(axi_responses) >= int'(MAX_OUTSTANDING)) begin
        @(negedge clk);
      end
      if ($urandom_range(3) == 0) begin
        data_first++;
        send_data(length);
        send_address(length, address);
      end else begin
        fork
          send_address(length, address);
          send_data(length);
        join
      end
      axi_bursts++;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    wait (enable);
    if (!$value$plusargs("transfers=%d", transfers)) begin
      transfers = 2000;
    end
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (apb_done >= transfers && axi_bursts >= transfers);
    wait (axi_responses == axi_bursts);
    repeat (5) @(negedge clk);
    mnm_tb_pkg::check(data_first > transfers / 8, "too few bursts with data ahead of the address");
    $display("checkers: %0d APB transfers, %0d AXI bursts, %0d with data first", apb_done,
             axi_bursts, data_first);
    mnm_tb_pkg::finish();
  end

endmodule
