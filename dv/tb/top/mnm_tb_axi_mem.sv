// =============================================================================
// mnm_tb_axi_mem.sv : AXI4 write-only memory with backpressure and errors
// =============================================================================

module mnm_tb_axi_mem (
  input  logic        clk,
  input  logic        rst_n,
  input  logic [3:0]  awid,
  input  logic [31:0] awaddr,
  input  logic [7:0]  awlen,
  input  logic [2:0]  awsize,
  input  logic [1:0]  awburst,
  input  logic        awvalid,
  output logic        awready,
  input  logic [31:0] wdata,
  input  logic [3:0]  wstrb,
  input  logic        wlast,
  input  logic        wvalid,
  output logic        wready,
  output logic [3:0]  bid,
  output logic [1:0]  bresp,
  output logic        bvalid,
  input  logic        bready
);

  // ---------------------------------------------------------------------------
  // Settings, changed by the test at any time
  // ---------------------------------------------------------------------------
  int unsigned aw_ready_percent = 100;
  int unsigned w_ready_percent  = 100;
  int unsigned b_delay_max      = 0;
  int unsigned stall_cycles     = 0;   // all channels held off for this many cycles
  int unsigned error_burst      = 0;   // 1-based burst number to answer with SLVERR, 0 none
  logic [31:0] error_addr_lo    = '1;  // bursts starting in [lo, hi] get SLVERR
  logic [31:0] error_addr_hi    = '0;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic [31:0] mem[logic [31:0]];
  int unsigned burst_count;
  int unsigned beat_count;
  int unsigned protocol_errors;

  typedef struct {
    logic [31:0] addr;
    logic [7:0]  len;
    logic [3:0]  id;
    logic        error;
  } burst_t;

  burst_t aw_queue[$];
  burst_t b_queue[$];
  int unsigned b_wait;
  int unsigned w_beat;
  burst_t w_burst;
  logic w_active;

  function automatic logic [31:0] read_word(logic [31:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return 32'hDEAD_BEEF;
  endfunction

  function automatic void clear();
    mem.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
      aw_queue.delete();
      b_queue.delete();
      w_active <= 1'b0;
      w_beat   <= 0;
      b_wait   <= 0;
    end else begin
      if (stall_cycles != 0) stall_cycles <= stall_cycles - 1;

      // address
      if (awvalid && awready) begin
        burst_t burst;
        burst.addr  = awaddr;
        burst.len   = awlen;
        burst.id    = awid;
        burst_count = burst_count + 1;
        burst.error = (burst_count == error_burst) ||
                      (awaddr >= error_addr_lo && awaddr <= error_addr_hi);
        if (awsize != 3'd2 || awburst != 2'd1) protocol_errors++;
        aw_queue.push_back(burst);
      end
      awready <= (stall_cycles == 0) && ($urandom_range(99) < aw_ready_percent);

      // data
      if (wvalid && wready) begin
        burst_t current;
        if (!w_active) begin
          if (aw_queue.size() == 0) begin
            $display("[%0t] axi_mem: W beat without an address", $time);
            protocol_errors++;
            current = '{addr: 32'h0, len: 8'd0, id: 4'd0, error: 1'b1};
          end else begin
            current = aw_queue.pop_front();
          end
          w_burst  <= current;
          w_active <= 1'b1;
          w_beat   <= 0;
        end else begin
          current = w_burst;
        end
        begin
          int unsigned beat;
          beat = w_active ? w_beat : 0;
          if (!current.error) mem[current.addr + 4 * beat] = wdata;
          if (wstrb != 4'hF) protocol_errors++;
          if (wlast != (beat == current.len)) begin
            $display("[%0t] axi_mem: wlast on beat %0d of %0d", $time, beat, current.len + 1);
            protocol_errors++;
          end
          beat_count++;
          if (beat == current.len) begin
            w_active <= 1'b0;
            b_queue.push_back(current);
          end else begin
            w_beat <= beat + 1;
          end
        end
      end
      wready <= (stall_cycles == 0) && ($urandom_range(99) < w_ready_percent);

      // response
      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && b_queue.size() != 0 && stall_cycles == 0) begin
        if (b_wait == 0) begin
          burst_t done;
          done   = b_queue.pop_front();
          bvalid <= 1'b1;
          bid    <= done.id;
          bresp  <= done.error ? 2'b10 : 2'b00;
          b_wait <= (b_delay_max == 0) ? 0 : $urandom_range(b_delay_max);
        end else begin
          b_wait <= b_wait - 1;
        end
      end
    end
  end

endmodule
