// =============================================================================
// mnm_trkeng_ctxarb.sv : context RAM and its two-engine arbiter
// =============================================================================

module mnm_trkeng_ctxarb
  import mnm_pkg::*;
  import mnm_trk_pkg::*;
(
    input  logic                   core_clk,
    input  logic                   core_rst_n,
    input  logic                   ctl_arb_rd_req         [NUM_ENGINES],
    input  ctx_addr_t              ctl_arb_rd_addr        [NUM_ENGINES],
    output logic                   arb_ctl_rd_grant       [NUM_ENGINES],
    output logic      [WORD_W-1:0] arb_ctl_rd_data,
    input  logic                   ctl_arb_wr_req         [NUM_ENGINES],
    input  ctx_addr_t              ctl_arb_wr_addr        [NUM_ENGINES],
    input  logic      [WORD_W-1:0] ctl_arb_wr_data        [NUM_ENGINES],
    output logic                   arb_ctl_wr_grant       [NUM_ENGINES],
    input  logic                   prop_arb_rd_req,
    input  ctx_addr_t              prop_arb_rd_addr,
    output logic                   arb_prop_rd_grant,
    input  logic                   prop_arb_wr_req,
    input  ctx_addr_t              prop_arb_wr_addr,
    input  logic      [WORD_W-1:0] prop_arb_wr_data,
    output logic                   arb_prop_wr_grant,
    output logic                   arb_sched_fetch_start,
    output logic                   arb_sched_fetch_engine,
    output channel_t               arb_sched_fetch_channel
);

  logic                   rd_last_q;
  logic                   wr_last_q;
  logic                   rd_pick;
  logic                   wr_pick;
  logic                   engine_rd_en;
  logic                   engine_wr_en;
  logic                   rd_en;
  logic                   wr_en;
  ctx_addr_t              engine_rd_addr;
  ctx_addr_t              rd_addr;
  ctx_addr_t              wr_addr;
  logic      [WORD_W-1:0] wr_data;

  // ---------------------------------------------------------------------------
  // Round robin
  // ---------------------------------------------------------------------------
  // Engine 1 wins a tie when engine 0 had the previous grant
  assign rd_pick = ctl_arb_rd_req[1] && (!ctl_arb_rd_req[0] || !rd_last_q);
  assign wr_pick = ctl_arb_wr_req[1] && (!ctl_arb_wr_req[0] || !wr_last_q);
  assign engine_rd_en = ctl_arb_rd_req[0] || ctl_arb_rd_req[1];
  assign engine_wr_en = ctl_arb_wr_req[0] || ctl_arb_wr_req[1];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rd_last_q <= 1'b1;
      wr_last_q <= 1'b1;
    end else begin
      if (engine_rd_en) begin
        rd_last_q <= rd_pick;
      end
      if (engine_wr_en) begin
        wr_last_q <= wr_pick;
      end
    end
  end

  assign arb_ctl_rd_grant[0] = engine_rd_en && !rd_pick;
  assign arb_ctl_rd_grant[1] = engine_rd_en && rd_pick;
  assign arb_ctl_wr_grant[0] = engine_wr_en && !wr_pick;
  assign arb_ctl_wr_grant[1] = engine_wr_en && wr_pick;
  assign engine_rd_addr = ctl_arb_rd_addr[rd_pick];

  // Word 0 is read first, so its grant marks the start of a fetch
  assign arb_sched_fetch_start   = engine_rd_en &&
      engine_rd_addr[CTX_ADDR_W-1-:CTX_WORD_INDEX_W] == '0;
  assign arb_sched_fetch_engine = rd_pick;
  assign arb_sched_fetch_channel = engine_rd_addr[CHANNEL_W-1:0];

  // ---------------------------------------------------------------------------
  // Propagation access
  // ---------------------------------------------------------------------------
  // Propagation runs only while the engines are stopped, and it yields to
  // them in any case.
  assign arb_prop_rd_grant = prop_arb_rd_req && !engine_rd_en;
  assign arb_prop_wr_grant = prop_arb_wr_req && !engine_wr_en;
  assign rd_en = engine_rd_en || prop_arb_rd_req;
  assign wr_en = engine_wr_en || prop_arb_wr_req;
  assign rd_addr = engine_rd_en ? engine_rd_addr : prop_arb_rd_addr;
  assign wr_addr = engine_wr_en ? ctl_arb_wr_addr[wr_pick] : prop_arb_wr_addr;
  assign wr_data = engine_wr_en ? ctl_arb_wr_data[wr_pick] : prop_arb_wr_data;

  // ---------------------------------------------------------------------------
  // Context RAM
  // ---------------------------------------------------------------------------
  mnm_ram_2p #(
      .DEPTH(CTX_DEPTH),
      .WIDTH(WORD_W)
  ) u_ctx_ram (
      .clk    (core_clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(arb_ctl_rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

endmodule
