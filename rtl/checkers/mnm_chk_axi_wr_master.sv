// =============================================================================
// mnm_chk_axi_wr_master.sv : AXI4 write channel rules seen at a master
// =============================================================================

module mnm_chk_axi_wr_master #(
    parameter int unsigned ADDR_WIDTH      = 32,
    parameter int unsigned DATA_WIDTH      = 32,
    parameter int unsigned ID_WIDTH        = 4,
    parameter int unsigned MAX_OUTSTANDING = 8,
    parameter int unsigned MAX_BREADY_WAIT = 256,
    parameter bit          W_AFTER_AW      = 1'b0
) (
    input logic                    aclk,
    input logic                    aresetn,
    input logic                    awvalid,
    input logic                    awready,
    input logic [    ID_WIDTH-1:0] awid,
    input logic [  ADDR_WIDTH-1:0] awaddr,
    input logic [             7:0] awlen,
    input logic [             2:0] awsize,
    input logic [             1:0] awburst,
    input logic                    wvalid,
    input logic                    wready,
    input logic [  DATA_WIDTH-1:0] wdata,
    input logic [DATA_WIDTH/8-1:0] wstrb,
    input logic                    wlast,
    input logic                    bvalid,
    input logic                    bready,
    input logic [    ID_WIDTH-1:0] bid,
    input logic [             1:0] bresp
);

  localparam logic [2:0] MAX_SIZE = 3'($clog2(DATA_WIDTH / 8));
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam int unsigned PAGE_BYTES = 4096;

  logic in_reset;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign in_reset = !aresetn;
  assign aw_fire  = awvalid && awready;
  assign w_fire   = wvalid && wready;
  assign b_fire   = bvalid && bready;

  // ---------------------------------------------------------------------------
  // Channel stability
  // ---------------------------------------------------------------------------
  // Checked from the second edge in reset, as flops that start from random
  // values in simulation see no reset edge at time zero. The register that
  // marks an edge already seen in reset starts at zero to avoid a random
  // start arming the check at the first edge.
  logic in_reset_q;

  initial in_reset_q = 1'b0;

  always @(posedge aclk) in_reset_q <= in_reset;

  a_valid_low_in_reset :
  assert property (@(posedge aclk) in_reset && in_reset_q |-> !awvalid && !wvalid)
  else $error("%m: awvalid or wvalid high in reset");

  a_valid_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown({awvalid, wvalid, bready}))
  else $error("%m: unknown awvalid, wvalid or bready");

  a_aw_held :
  assert property (@(posedge aclk) disable iff (!aresetn)
      awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else $error("%m: write address changed or dropped before awready");

  a_w_held :
  assert property (@(posedge aclk) disable iff (!aresetn) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("%m: write data changed or dropped before wready");

  a_b_held :
  assert property (@(posedge aclk) disable iff (!aresetn) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else $error("%m: write response changed or dropped before bready");

  // ---------------------------------------------------------------------------
  // Burst legality
  // ---------------------------------------------------------------------------
  a_aw_known :
  assert property (@(posedge aclk) disable iff (!aresetn) awvalid |-> !$isunknown(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else $error("%m: unknown write address fields");

  a_burst_type :
  assert property (@(posedge aclk) disable iff (!aresetn) awvalid |-> awburst != 2'b11)
  else $error("%m: reserved burst type");

  a_burst_size :
  assert property (@(posedge aclk) disable iff (!aresetn) awvalid |-> awsize <= MAX_SIZE)
  else $error("%m: awsize %0d wider than the data bus", awsize);

  a_fixed_length :
  assert property (@(posedge aclk) disable iff (!aresetn)
      awvalid && awburst == BURST_FIXED |-> awlen <= 8'd15)
  else $error("%m: fixed burst longer than 16 beats");

  a_wrap_length :
  assert property (@(posedge aclk) disable iff (!aresetn)
      awvalid && awburst == BURST_WRAP |-> awlen inside {8'd1, 8'd3, 8'd7, 8'd15})
  else $error("%m: wrap burst of illegal length");

  a_incr_page :
  assert property (@(posedge aclk) disable iff (!aresetn)
      awvalid && awburst == BURST_INCR
      |-> int'(awaddr[11:0]) + ((int'(awlen) + 1) << awsize) <= PAGE_BYTES)
  else $error("%m: burst at 0x%0h crosses a 4 KB boundary", awaddr);

  // ---------------------------------------------------------------------------
  // Beat counting and responses
  // ---------------------------------------------------------------------------
  // Lengths of accepted bursts whose data is not complete, oldest first, and
  // beat counts of data bursts that completed before their address
  int unsigned aw_open_lengths[$];
  int unsigned w_early_beats  [$];
  int unsigned w_beat;
  int unsigned bursts_done;
  int unsigned aw_count;
  int unsigned b_count;
  int unsigned b_wait;

  // The scoreboard updates its counters in order within one edge
  /* verilator lint_off BLKSEQ */
  always @(posedge aclk or negedge aresetn) begin
    if (!aresetn) begin
      aw_open_lengths.delete();
      w_early_beats.delete();
      w_beat      = 0;
      bursts_done = 0;
      aw_count    = 0;
      b_count     = 0;
      b_wait      = 0;
    end else begin
      // An address accepted in the same cycle as a beat counts as first
      if (aw_fire) begin
        aw_count++;
        if (w_early_beats.size() != 0) begin
          if (w_early_beats[0] != int'(awlen) + 1) begin
            $error("%m: %0d data beats for a burst of awlen %0d", w_early_beats[0], awlen);
          end
          void'(w_early_beats.pop_front());
          bursts_done++;
        end else begin
          aw_open_lengths.push_back(int'(awlen));
        end
      end

      if (w_fire) begin
        if (aw_open_lengths.size() != 0) begin
          if (wlast != (w_beat == aw_open_lengths[0])) begin
            $error("%m: wlast %0b on beat %0d of a burst of awlen %0d", wlast, w_beat,
                   aw_open_lengths[0]);
          end
        end else if (W_AFTER_AW) begin
          $error("%m: data beat before its write address");
        end
        if (wlast) begin
          if (aw_open_lengths.size() != 0) begin
            void'(aw_open_lengths.pop_front());
            bursts_done++;
          end else begin
            w_early_beats.push_back(w_beat + 1);
          end
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end

      if (b_fire) begin
        b_count++;
        if (b_count > bursts_done) begin
          $error("%m: write response before its burst completed");
        end
      end

      if (aw_count - b_count > MAX_OUTSTANDING) begin
        $error("%m: %0d bursts outstanding, limit %0d", aw_count - b_count, MAX_OUTSTANDING);
      end

      b_wait = bvalid && !bready ? b_wait + 1 : 0;
      if (MAX_BREADY_WAIT != 0 && b_wait > MAX_BREADY_WAIT) begin
        $error("%m: bready low for %0d cycles with bvalid high", b_wait);
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
