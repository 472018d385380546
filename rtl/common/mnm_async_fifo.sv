// =============================================================================
// mnm_async_fifo.sv : dual-clock FIFO with Gray-coded pointers
// =============================================================================

module mnm_async_fifo #(
    parameter int unsigned WIDTH      = 8,
    parameter int unsigned DEPTH_LOG2 = 3
) (
    input  logic                wr_clk,
    input  logic                wr_rst_n,
    input  logic                wr_valid,
    output logic                wr_ready,
    input  logic [   WIDTH-1:0] wr_data,
    output logic                wr_side_rst_n,
    input  logic                rd_clk,
    input  logic                rd_rst_n,
    output logic                rd_valid,
    input  logic                rd_ready,
    output logic [   WIDTH-1:0] rd_data,
    output logic [DEPTH_LOG2:0] rd_level,
    input  logic                scan_en
);

  localparam int unsigned DEPTH = 2 ** DEPTH_LOG2;
  localparam int unsigned PTR_WIDTH = DEPTH_LOG2 + 1;
  localparam logic [PTR_WIDTH-1:0] FULL_LEVEL = PTR_WIDTH'(DEPTH);

  logic                 both_rst_n;
  logic                 rd_side_rst_n;
  logic [    WIDTH-1:0] mem_q           [DEPTH];
  logic [PTR_WIDTH-1:0] wr_bin_q;
  logic [PTR_WIDTH-1:0] wr_bin_next;
  logic [PTR_WIDTH-1:0] wr_gray_q;
  logic [PTR_WIDTH-1:0] rd_gray_wr_sync;
  logic [PTR_WIDTH-1:0] rd_bin_wr_sync;
  logic                 wr_ready_q;
  logic                 push;
  logic [PTR_WIDTH-1:0] rd_bin_q;
  logic [PTR_WIDTH-1:0] rd_bin_next;
  logic [PTR_WIDTH-1:0] rd_gray_q;
  logic [PTR_WIDTH-1:0] wr_gray_rd_sync;
  logic [PTR_WIDTH-1:0] wr_bin_rd_sync;
  logic [PTR_WIDTH-1:0] rd_level_q;
  logic                 rd_valid_q;
  logic                 pop;

  // ---------------------------------------------------------------------------
  // Gray code
  // ---------------------------------------------------------------------------
  function automatic logic [PTR_WIDTH-1:0] bin_to_gray(input logic [PTR_WIDTH-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PTR_WIDTH-1:0] gray_to_bin(input logic [PTR_WIDTH-1:0] gray);
    logic [PTR_WIDTH-1:0] bin;
    bin[PTR_WIDTH-1] = gray[PTR_WIDTH-1];
    for (int bit_index = PTR_WIDTH - 2; bit_index >= 0; bit_index--) begin
      bin[bit_index] = bin[bit_index+1] ^ gray[bit_index];
    end
    return bin;
  endfunction

  // ---------------------------------------------------------------------------
  // Side resets
  // ---------------------------------------------------------------------------
  // A reset on either side resets both sides at once, so the two pointers are
  // never left pointing into different histories. Each side leaves reset two
  // of its own clock edges after both reset inputs are released, or with them
  // while scan_en is high.
  assign both_rst_n = wr_rst_n && rd_rst_n;

  mnm_rst_sync u_wr_rst_sync (
      .clk      (wr_clk),
      .rst_n_in (both_rst_n),
      .scan_en  (scan_en),
      .rst_n_out(wr_side_rst_n)
  );

  mnm_rst_sync u_rd_rst_sync (
      .clk      (rd_clk),
      .rst_n_in (both_rst_n),
      .scan_en  (scan_en),
      .rst_n_out(rd_side_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  assign push        = wr_valid && wr_ready_q;
  assign wr_bin_next = wr_bin_q + PTR_WIDTH'(push);

  always_ff @(posedge wr_clk) begin
    if (push) begin
      mem_q[wr_bin_q[DEPTH_LOG2-1:0]] <= wr_data;
    end
  end

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (push) begin
      wr_bin_q  <= wr_bin_next;
      wr_gray_q <= bin_to_gray(wr_bin_next);
    end
  end

  // Ready is low in reset, so nothing is accepted before the first edge
  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_ready_q <= 1'b0;
    end else begin
      wr_ready_q <= (wr_bin_next - rd_bin_wr_sync) != FULL_LEVEL;
    end
  end

  mnm_sync2 #(
      .WIDTH(PTR_WIDTH)
  ) u_rd_ptr_sync (
      .clk   (wr_clk),
      .rst_n (wr_side_rst_n),
      .sync_d(rd_gray_q),
      .sync_q(rd_gray_wr_sync)
  );

  assign rd_bin_wr_sync = gray_to_bin(rd_gray_wr_sync);

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  assign pop            = rd_valid_q && rd_ready;
  assign rd_bin_next    = rd_bin_q + PTR_WIDTH'(pop);

  mnm_sync2 #(
      .WIDTH(PTR_WIDTH)
  ) u_wr_ptr_sync (
      .clk   (rd_clk),
      .rst_n (rd_side_rst_n),
      .sync_d(wr_gray_q),
      .sync_q(wr_gray_rd_sync)
  );

  assign wr_bin_rd_sync = gray_to_bin(wr_gray_rd_sync);

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (pop) begin
      rd_bin_q  <= rd_bin_next;
      rd_gray_q <= bin_to_gray(rd_bin_next);
    end
  end

  // Level and valid follow the synchronized write pointer every cycle
  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_level_q <= '0;
      rd_valid_q <= 1'b0;
    end else begin
      rd_level_q <= wr_bin_rd_sync - rd_bin_next;
      rd_valid_q <= wr_bin_rd_sync != rd_bin_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The word under the read pointer was written at least two read edges ago
  // and stays unchanged until it is popped.
  assign wr_ready = wr_ready_q;
  assign rd_valid = rd_valid_q;
  assign rd_data  = mem_q[rd_bin_q[DEPTH_LOG2-1:0]];
  assign rd_level = rd_level_q;

endmodule
