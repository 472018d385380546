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
  logic [1:0]  error_resp       = 2'b10;  // SLVERR, or EXOKAY as 2'b01
  bit          b_gate           = 1'b0;   // when set, one response per credit
  int unsigned b_credits        = 0;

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

  typedef struct {
    logic [31:0] data;
    logic [3:0]  strb;
    logic        last;
  } beat_t;

  burst_t aw_queue[$];
  burst_t b_queue[$];
  beat_t  w_queue[$];
  int unsigned b_wait;
  int unsigned w_beat;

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
      w_queue.delete();
      w_beat = 0;
      b_wait <= 0;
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

      // data, which may be accepted before its address
      if (wvalid && wready) w_queue.push_back('{data: wdata, strb: wstrb, last: wlast});
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        burst_t current;
        beat_t  beat;
        current = aw_queue[0];
        beat    = w_queue.pop_front();
        if (!current.error) mem[current.addr + 4 * w_beat] = beat.data;
        if (beat.strb != 4'hF) protocol_errors++;
        if (beat.last != (w_beat == current.len)) begin
          $display("[%0t] axi_mem: wlast on beat %0d of %0d", $time, w_beat, current.len + 1);
          protocol_errors++;
        end
        beat_count++;
        if (w_beat == current.len) begin
          void'(aw_queue.pop_front());
          b_queue.push_back(current);
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      wready <= (stall_cycles == 0) && ($urandom_range(99) < w_ready_percent);

      // response
      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && b_queue.size() != 0 && stall_cycles == 0 && (!b_gate || b_credits != 0)) begin
        if (b_wait == 0) begin
          burst_t done;
          done   = b_queue.pop_front();
          if (b_gate) b_credits = b_credits - 1;
          bvalid <= 1'b1;
          bid    <= done.id;
          bresp  <= done.error ? error_resp : 2'b00;
          b_wait <= (b_delay_max == 0) ? 0 : $urandom_range(b_delay_max);
        end else begin
          b_wait <= b_wait - 1;
        end
      end
    end
  end

endmodule
