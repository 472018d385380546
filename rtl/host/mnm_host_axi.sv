// =============================================================================
// mnm_host_axi.sv : ring write pointers and AXI4 write master
// =============================================================================

module mnm_host_axi
  import mnm_pkg::*;
  import mnm_host_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hold,

    // Ring configuration and state
    input  ring_cfg_t [NUM_RINGS-1:0] ring_cfg,
    input  logic      [NUM_RINGS-1:0] ring_restart,
    input  logic      [NUM_RINGS-1:0] ring_resume,
    output ring_ptr_t [NUM_RINGS-1:0] ring_wptr,
    output logic      [NUM_RINGS-1:0] ring_run,

    // Record FIFO heads
    input  logic  [NUM_RINGS-1:0] head_valid,
    input  slot_t [NUM_RINGS-1:0] head_slot,
    input  logic  [NUM_RINGS-1:0] head_acq,
    output logic  [NUM_RINGS-1:0] head_pop,

    // Record FIFO read port
    output logic  [ NUM_RINGS-1:0]                 rd_en,
    output slot_t                                  rd_slot,
    output logic  [WORD_SEL_W-1:0]                 rd_word,
    input  logic  [ NUM_RINGS-1:0][AXI_DATA_W-1:0] rd_data,
    output logic  [ NUM_RINGS-1:0]                 slot_free,

    // Events
    output logic [NUM_RINGS-1:0] full_drop,
    output logic [NUM_RINGS-1:0] ring_error,
    output logic [NUM_RINGS-1:0] ring_okay,
    output logic [NUM_RINGS-1:0] ring_lost,
    output logic acq_done,
    output logic idle,

    // AXI4 write master
    output logic [  AXI_ID_W-1:0] awid,
    output logic [AXI_ADDR_W-1:0] awaddr,
    output logic [           7:0] awlen,
    output logic [           2:0] awsize,
    output logic [           1:0] awburst,
    output logic                  awlock,
    output logic [           3:0] awcache,
    output logic [           2:0] awprot,
    output logic                  awvalid,
    input  logic                  awready,
    output logic [AXI_DATA_W-1:0] wdata,
    output logic [           3:0] wstrb,
    output logic                  wlast,
    output logic                  wvalid,
    input  logic                  wready,
    input  logic [  AXI_ID_W-1:0] bid,
    input  logic [           1:0] bresp,
    input  logic                  bvalid,
    output logic                  bready
);

  localparam int unsigned RESP_PTR_W = $clog2(MAX_OUTSTANDING);
  localparam int unsigned BEAT_DEPTH = 4;
  localparam int unsigned BEAT_LEVEL_W = $clog2(BEAT_DEPTH + 1);
  localparam logic [WORD_SEL_W-1:0] LAST_WORD = WORD_SEL_W'(RECORD_WORDS - 1);
  localparam ring_ptr_t MIN_RING_SIZE = ring_ptr_t'(2);

  // ---------------------------------------------------------------------------
  // Ring pointers
  // ---------------------------------------------------------------------------
  // WPTR follows the OKAY responses. IPTR is the index of the next burst to
  // issue, so it also counts the bursts still waiting for a response.
  ring_ptr_t       [      NUM_RINGS-1:0]                  wptr_q;
  ring_ptr_t       [      NUM_RINGS-1:0]                  iptr_q;
  ring_ptr_t       [      NUM_RINGS-1:0]                  wptr_next;
  ring_ptr_t       [      NUM_RINGS-1:0]                  iptr_next;
  ring_ptr_t       [      NUM_RINGS-1:0]                  rptr_prev;
  logic            [      NUM_RINGS-1:0][RING_BASE_W-1:0] addr_q;
  logic            [      NUM_RINGS-1:0]                  stop_q;
  logic            [      NUM_RINGS-1:0]                  ring_full;
  logic            [      NUM_RINGS-1:0]                  ring_live;
  logic            [      NUM_RINGS-1:0]                  ring_kill;
  logic            [      NUM_RINGS-1:0]                  candidate;

  // Issue
  logic                                                   issue_ready;
  logic                                                   pick;
  logic                                                   pick_valid;
  logic                                                   issue;
  logic                                                   drop;
  logic                                                   last_ring_q;
  logic                                                   awvalid_q;
  logic            [     AXI_ADDR_W-1:0]                  awaddr_q;

  // Responses
  response_entry_t [MAX_OUTSTANDING-1:0]                  resp_q;
  logic            [MAX_OUTSTANDING-1:0]                  resp_valid_q;
  logic            [     RESP_PTR_W-1:0]                  resp_head_q;
  logic            [     RESP_PTR_W-1:0]                  resp_tail_q;
  response_entry_t                                        resp_head;
  logic                                                   bready_q;
  logic                                                   b_take;
  logic                                                   b_live;
  logic                                                   b_okay;

  // Word reader
  read_job_t                                              job_in;
  read_job_t                                              job;
  logic                                                   job_wr_ready;
  logic                                                   job_valid;
  logic                                                   job_done;
  logic            [       RESP_PTR_W:0]                  job_level;
  logic            [     WORD_SEL_W-1:0]                  word_q;
  logic                                                   read_now;
  logic                                                   read_pending_q;
  logic                                                   read_ring_q;
  logic                                                   read_last_q;
  beat_t                                                  beat_in;
  beat_t                                                  beat_out;
  logic                                                   beat_wr_ready;
  logic            [   BEAT_LEVEL_W-1:0]                  beat_level;
  logic            [   BEAT_LEVEL_W-1:0]                  beat_claimed;

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring
    assign wptr_next[ring] = wptr_q[ring] == ring_cfg[ring].size - 1'b1 ? '0 : wptr_q[ring] + 1'b1;
    assign iptr_next[ring] = iptr_q[ring] == ring_cfg[ring].size - 1'b1 ? '0 : iptr_q[ring] + 1'b1;

    // The ring is full when IPTR + 1 would reach RPTR, which is tested as IPTR
    // against RPTR - 1 to keep the increment out of the issue path. A ring
    // below two records can never take one.
    assign rptr_prev[ring] = ring_cfg[ring].rptr == '0 ? ring_cfg[ring].size - 1'b1
                                                       : ring_cfg[ring].rptr - 1'b1;
    assign ring_full[ring] = ring_cfg[ring].size < MIN_RING_SIZE || iptr_q[ring] == rptr_prev[ring];

    assign candidate[ring] = head_valid[ring] && ring_cfg[ring].enable && !stop_q[ring] && !hold;
    assign ring_kill[ring] = ring_error[ring] || ring_restart[ring];
    assign ring_run[ring] = !stop_q[ring] && (ring_cfg[ring].enable || ring_live[ring]);

    always_comb begin
      ring_live[ring] = 1'b0;
      for (int entry = 0; entry < MAX_OUTSTANDING; entry++) begin
        if (resp_valid_q[entry] && resp_q[entry].ring == ring && !resp_q[entry].discard) begin
          ring_live[ring] = 1'b1;
        end
      end
    end

    // An error leaves WPTR at the failed record and issues again from there.
    // The burst address follows IPTR in its own register.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wptr_q[ring] <= '0;
        iptr_q[ring] <= '0;
        addr_q[ring] <= '0;
      end else if (ring_restart[ring]) begin
        wptr_q[ring] <= '0;
        iptr_q[ring] <= '0;
        addr_q[ring] <= ring_cfg[ring].base;
      end else if (ring_error[ring]) begin
        iptr_q[ring] <= wptr_q[ring];
        addr_q[ring] <= ring_cfg[ring].base + RING_BASE_W'(wptr_q[ring]);
      end else begin
        if (ring_okay[ring]) begin
          wptr_q[ring] <= wptr_next[ring];
        end
        if (issue && pick == ring) begin
          iptr_q[ring] <= iptr_next[ring];
          addr_q[ring] <= iptr_next[ring] == '0 ? ring_cfg[ring].base : addr_q[ring] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stop_q[ring] <= 1'b0;
      end else if (ring_error[ring]) begin
        stop_q[ring] <= 1'b1;
      end else if (ring_resume[ring]) begin
        stop_q[ring] <= 1'b0;
      end
    end
  end

  assign ring_wptr   = wptr_q;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  // A head record that finds its ring full is dropped at the point where it
  // would have been issued, and still passes the reader to release its slot
  assign issue_ready = !(&resp_valid_q) && (!awvalid_q || awready) && job_wr_ready;
  assign pick        = &candidate ? !last_ring_q : candidate[1];
  assign pick_valid  = issue_ready && |candidate;
  assign issue       = pick_valid && !ring_full[pick];
  assign drop        = pick_valid && ring_full[pick];

  always_comb begin
    head_pop        = '0;
    full_drop       = '0;
    head_pop[pick]  = pick_valid;
    full_drop[pick] = drop;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_ring_q <= 1'b0;
    end else if (pick_valid) begin
      last_ring_q <= pick;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
    end else if (issue) begin
      awvalid_q <= 1'b1;
    end else if (awready) begin
      awvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      awaddr_q <= {addr_q[pick], 5'd0};
    end
  end

  assign awid    = '0;
  assign awaddr  = awaddr_q;
  assign awlen   = 8'(RECORD_WORDS - 1);
  assign awsize  = 3'd2;
  assign awburst = 2'b01;
  assign awlock  = 1'b0;
  assign awcache = 4'b0011;
  assign awprot  = 3'b000;
  assign awvalid = awvalid_q;

  // Nothing to issue on a running ring, or issue held, and no burst awaiting
  // its response
  assign idle = !(|candidate) && !(|resp_valid_q);

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  // Bursts of one ID complete in issue order. A burst of a ring that has seen
  // an error or a BASE or SIZE write since it was issued is discarded. The
  // restart strobe comes in the cycle after the write and marks the entries
  // only at its end, so a response in that cycle is discarded by the strobe.
  assign resp_head = resp_q[resp_head_q];
  assign b_take    = bvalid && bready_q && resp_valid_q[resp_head_q];
  assign b_live    = b_take && !resp_head.discard && !ring_restart[resp_head.ring];
  assign b_okay    = b_live && bresp == AXI_RESP_OKAY;

  // A response that does not move WPTR loses its record, whether it failed
  // or was discarded
  always_comb begin
    ring_okay = '0;
    ring_error = '0;
    ring_lost = '0;
    ring_okay[resp_head.ring] = b_okay;
    ring_error[resp_head.ring] = b_live && !b_okay;
    ring_lost[resp_head.ring] = b_take && !b_okay;
  end

  assign acq_done = b_okay && resp_head.acq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_valid_q <= '0;
      resp_head_q  <= '0;
      resp_tail_q  <= '0;
    end else begin
      if (issue) begin
        resp_valid_q[resp_tail_q] <= 1'b1;
        resp_tail_q <= resp_tail_q + 1'b1;
      end
      if (b_take) begin
        resp_valid_q[resp_head_q] <= 1'b0;
        resp_head_q <= resp_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_q <= '0;
    end else begin
      for (int entry = 0; entry < MAX_OUTSTANDING; entry++) begin
        if (ring_kill[resp_q[entry].ring]) begin
          resp_q[entry].discard <= 1'b1;
        end
      end
      if (issue) begin
        resp_q[resp_tail_q].ring    <= pick;
        resp_q[resp_tail_q].acq     <= head_acq[pick];
        resp_q[resp_tail_q].discard <= ring_kill[pick];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign bready = bready_q;

  // ---------------------------------------------------------------------------
  // Word reader
  // ---------------------------------------------------------------------------
  assign job_in = '{ring: pick, slot: head_slot[pick], skip: drop};

  mnm_sync_fifo #(
      .WIDTH($bits(read_job_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_job_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(pick_valid),
      .wr_ready(job_wr_ready),
      .wr_data (job_in),
      .rd_valid(job_valid),
      .rd_ready(job_done),
      .rd_data (job),
      .level   (job_level)
  );

  // Reads stop while the beat FIFO could not take their data
  assign beat_claimed = beat_level + BEAT_LEVEL_W'(read_pending_q);
  assign read_now     = job_valid && !job.skip && beat_claimed < BEAT_LEVEL_W'(BEAT_DEPTH);
  assign job_done     = job_valid && (job.skip || (read_now && word_q == LAST_WORD));

  always_comb begin
    rd_en               = '0;
    slot_free           = '0;
    rd_en[job.ring]     = read_now;
    slot_free[job.ring] = job_done;
  end

  assign rd_slot = job.slot;
  assign rd_word = word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q         <= '0;
      read_pending_q <= 1'b0;
      read_ring_q    <= 1'b0;
      read_last_q    <= 1'b0;
    end else begin
      read_pending_q <= read_now;
      if (read_now) begin
        word_q      <= word_q + 1'b1;
        read_ring_q <= job.ring;
        read_last_q <= word_q == LAST_WORD;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------
  // The beat FIFO registers the RAM output and keeps W streaming across bursts
  assign beat_in = '{last: read_last_q, data: rd_data[read_ring_q]};

  mnm_sync_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(read_pending_q),
      .wr_ready(beat_wr_ready),
      .wr_data (beat_in),
      .rd_valid(wvalid),
      .rd_ready(wready),
      .rd_data (beat_out),
      .level   (beat_level)
  );

  assign wdata = beat_out.data;
  assign wlast = beat_out.last;
  assign wstrb = 4'b1111;

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_inputs;
  assign unused_inputs = ^{bid, beat_wr_ready, job_level};

endmodule
