// =============================================================================
// tb_wrappers_ram.sv : RAM wrappers, macro models and backdoor
// =============================================================================

module tb_wrappers_ram (
    input logic enable
);

  // Macro-mapped and flip-flop sizes of both wrappers
  localparam int unsigned NUM_1P = 3;
  localparam int unsigned DEPTHS_1P[NUM_1P] = '{1024, 512, 64};
  localparam int unsigned WIDTHS_1P[NUM_1P] = '{32, 32, 16};
  localparam int unsigned NUM_2P = 4;
  localparam int unsigned DEPTHS_2P[NUM_2P] = '{256, 512, 1024, 16};
  localparam int unsigned WIDTHS_2P[NUM_2P] = '{32, 32, 32, 8};

  logic        clk = 1'b0;
  int unsigned traffic_cycles;
  logic        done_1p        [NUM_1P];
  logic        done_2p        [NUM_2P];

  initial begin
    if (!$value$plusargs("cycles=%d", traffic_cycles)) begin
      traffic_cycles = 20000;
    end
    wait (enable);
    forever #5 clk = ~clk;
  end

  mnm_tb_watchdog u_watchdog (
      .clk   (clk),
      .enable(enable)
  );

  // ---------------------------------------------------------------------------
  // Single port
  // ---------------------------------------------------------------------------
  for (genvar ram = 0; ram < NUM_1P; ram++) begin : g_1p
    localparam int unsigned DEPTH = DEPTHS_1P[ram];
    localparam int unsigned WIDTH = WIDTHS_1P[ram];
    localparam int unsigned ADDR_WIDTH = $clog2(DEPTH);

    logic                  ram_en = 1'b0;
    logic                  ram_we = 1'b0;
    logic [ADDR_WIDTH-1:0] ram_addr = '0;
    logic [     WIDTH-1:0] ram_wdata = '0;
    logic [     WIDTH-1:0] ram_rdata;
    logic [     WIDTH-1:0] model          [DEPTH];

    mnm_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk      (clk),
        .ram_en   (ram_en),
        .ram_we   (ram_we),
        .ram_addr (ram_addr),
        .ram_wdata(ram_wdata),
        .ram_rdata(ram_rdata)
    );

    function automatic logic [WIDTH-1:0] random_word();
      return WIDTH'({$urandom(), $urandom()});
    endfunction

    initial begin
      logic                         read_pending;
      logic                         data_held;
      logic        [     WIDTH-1:0] read_word;
      logic        [ADDR_WIDTH-1:0] addr;
      int unsigned                  reads;
      done_1p[ram] = 1'b0;
      wait (enable);

      // Backdoor fill, front-door read back
      for (int unsigned index = 0; index < DEPTH; index++) begin
        model[index] = random_word();
        u_dut.backdoor_write(ADDR_WIDTH'(index), model[index]);
      end
      for (int unsigned index = 0; index < DEPTH; index++) begin
        @(negedge clk);
        ram_en   <= 1'b1;
        ram_we   <= 1'b0;
        ram_addr <= ADDR_WIDTH'(index);
        @(negedge clk);
        ram_en <= 1'b0;
        mnm_tb_pkg::check(ram_rdata == model[index], $sformatf(
                          "1p %0dx%0d: backdoor word %0d read 0x%0h, expected 0x%0h",
                          DEPTH,
                          WIDTH,
                          index,
                          ram_rdata,
                          model[index]
                          ));
      end

      // Random traffic. Read data is checked the cycle after the read and
      // while the RAM stays idle.
      read_pending = 1'b0;
      data_held    = 1'b0;
      read_word    = '0;
      reads        = 0;
      repeat (traffic_cycles) begin
        @(negedge clk);
        if (read_pending || data_held) begin
          mnm_tb_pkg::check(
              ram_rdata == read_word, $sformatf(
              "1p %0dx%0d: read data 0x%0h, expected 0x%0h", DEPTH, WIDTH, ram_rdata, read_word));
        end
        data_held    = read_pending || data_held;
        read_pending = 1'b0;
        addr         = ADDR_WIDTH'($urandom_range(DEPTH - 1));
        case ($urandom_range(
            9
        ))
          0, 1: begin
            ram_en <= 1'b0;
          end
          2, 3, 4, 5: begin
            ram_en   <= 1'b1;
            ram_we   <= 1'b0;
            ram_addr <= addr;
            read_word    = model[addr];
            read_pending = 1'b1;
            data_held    = 1'b0;
            reads++;
          end
          default: begin
            ram_en   <= 1'b1;
            ram_we   <= 1'b1;
            ram_addr <= addr;
            model[addr] = random_word();
            ram_wdata <= model[addr];
            data_held = 1'b0;
          end
        endcase
      end
      @(negedge clk);
      ram_en <= 1'b0;
      @(negedge clk);

      // Front-door writes seen through the backdoor
      for (int unsigned index = 0; index < DEPTH; index++) begin
        mnm_tb_pkg::check(u_dut.backdoor_read(ADDR_WIDTH'(index)) == model[index], $sformatf(
                          "1p %0dx%0d: backdoor read of word %0d", DEPTH, WIDTH, index));
      end
      mnm_tb_pkg::check(reads > traffic_cycles / 4, "too few reads");
      done_1p[ram] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // One read and one write port
  // ---------------------------------------------------------------------------
  for (genvar ram = 0; ram < NUM_2P; ram++) begin : g_2p
    localparam int unsigned DEPTH = DEPTHS_2P[ram];
    localparam int unsigned WIDTH = WIDTHS_2P[ram];
    localparam int unsigned ADDR_WIDTH = $clog2(DEPTH);

    logic                  rd_en = 1'b0;
    logic [ADDR_WIDTH-1:0] rd_addr = '0;
    logic [     WIDTH-1:0] rd_data;
    logic                  wr_en = 1'b0;
    logic [ADDR_WIDTH-1:0] wr_addr = '0;
    logic [     WIDTH-1:0] wr_data = '0;
    logic [     WIDTH-1:0] model        [DEPTH];

    mnm_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );

    function automatic logic [WIDTH-1:0] random_word();
      return WIDTH'({$urandom(), $urandom()});
    endfunction

    initial begin
      logic                         read_seen;
      logic                         read_enable;
      logic                         write_enable;
      logic        [     WIDTH-1:0] read_word;
      logic        [ADDR_WIDTH-1:0] read_addr;
      logic        [ADDR_WIDTH-1:0] write_addr;
      int unsigned                  reads;
      int unsigned                  read_after_write;
      logic                         last_write;
      logic        [ADDR_WIDTH-1:0] last_write_addr;
      done_2p[ram] = 1'b0;
      wait (enable);

      for (int unsigned index = 0; index < DEPTH; index++) begin
        model[index] = random_word();
        u_dut.backdoor_write(ADDR_WIDTH'(index), model[index]);
      end

      // Random traffic on both ports, never on one address in one cycle
      read_seen        = 1'b0;
      read_word        = '0;
      reads            = 0;
      read_after_write = 0;
      last_write       = 1'b0;
      last_write_addr  = '0;
      repeat (traffic_cycles) begin
        @(negedge clk);
        if (read_seen) begin
          mnm_tb_pkg::check(
              rd_data == read_word, $sformatf(
              "2p %0dx%0d: read data 0x%0h, expected 0x%0h", DEPTH, WIDTH, rd_data, read_word));
        end
        read_addr  = ADDR_WIDTH'($urandom_range(DEPTH - 1));
        write_addr = ADDR_WIDTH'($urandom_range(DEPTH - 1));
        if ($urandom_range(3) == 0 && last_write) begin
          read_addr = last_write_addr;
        end
        read_enable  = 1'($urandom_range(1));
        write_enable = 1'($urandom_range(1));
        if (read_enable && write_enable && read_addr == write_addr) begin
          write_addr = write_addr + 1'b1;
        end
        rd_en   <= read_enable;
        rd_addr <= read_addr;
        wr_en   <= write_enable;
        wr_addr <= write_addr;
        if (read_enable) begin
          read_word = model[read_addr];
          read_seen = 1'b1;
          reads++;
          if (last_write && read_addr == last_write_addr) begin
            read_after_write++;
          end
        end
        last_write      = write_enable;
        last_write_addr = write_addr;
        if (write_enable) begin
          model[write_addr] = random_word();
          wr_data <= model[write_addr];
        end
      end
      @(negedge clk);
      rd_en <= 1'b0;
      wr_en <= 1'b0;
      @(negedge clk);

      for (int unsigned index = 0; index < DEPTH; index++) begin
        mnm_tb_pkg::check(u_dut.backdoor_read(ADDR_WIDTH'(index)) == model[index], $sformatf(
                          "2p %0dx%0d: backdoor read of word %0d", DEPTH, WIDTH, index));
      end
      mnm_tb_pkg::check(reads > traffic_cycles / 4, "too few reads");
      mnm_tb_pkg::check(read_after_write > traffic_cycles / 40,
                        "too few reads right after a write");
      done_2p[ram] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // End
  // ---------------------------------------------------------------------------
  initial begin
    logic all_done;
    wait (enable);
    do begin
      @(negedge clk);
      all_done = 1'b1;
      foreach (done_1p[ram]) all_done &= done_1p[ram];
      foreach (done_2p[ram]) all_done &= done_2p[ram];
    end while (!all_done);
    mnm_tb_pkg::finish();
  end

endmodule
