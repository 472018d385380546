// =============================================================================
// mnm_host_ring_regs.sv : configuration, flags and drop count of one ring
// =============================================================================

module mnm_host_ring_regs
  import mnm_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Accepted register write
    input logic        reg_write,
    input logic [ 2:0] reg_field,
    input logic [31:0] pwdata,

    // Drop and error events
    input logic fifo_drop,
    input logic stop_drop,
    input logic full_drop,
    input logic lost_drop,
    input logic error,

    output ring_cfg_t                    ring_cfg,
    output logic                         ring_restart,
    output logic                         ring_resume,
    output logic      [             3:0] ring_flags,
    output logic      [DROP_COUNT_W-1:0] ring_drops
);

  logic      [ RING_BASE_W-1:0] base_q;
  ring_ptr_t                    size_q;
  ring_ptr_t                    rptr_q;
  logic                         enable_q;
  logic                         error_flag_q;
  logic                         full_flag_q;
  logic                         stop_flag_q;
  logic                         fifo_flag_q;
  logic      [DROP_COUNT_W-1:0] drops_q;
  logic      [             2:0] drop_events;
  logic                         status_write;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q   <= '0;
      size_q   <= '0;
      rptr_q   <= '0;
      enable_q <= 1'b0;
    end else if (reg_write) begin
      unique case (reg_field)
        RING_BASE: base_q <= pwdata[31:5];
        RING_SIZE: size_q <= pwdata[15:0];
        RING_RPTR: rptr_q <= pwdata[15:0];
        RING_CTRL: enable_q <= pwdata[0];
        default:   ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_restart <= 1'b0;
      ring_resume  <= 1'b0;
    end else begin
      ring_restart <= reg_write && reg_field inside {RING_BASE, RING_SIZE};
      ring_resume  <= reg_write && reg_field == RING_CTRL && pwdata[0];
    end
  end

  assign ring_cfg.base = base_q;
  assign ring_cfg.size = size_q;
  assign ring_cfg.rptr = rptr_q;
  assign ring_cfg.enable = enable_q;

  // ---------------------------------------------------------------------------
  // Sticky flags
  // ---------------------------------------------------------------------------
  // An event in the cycle of a write-one-to-clear keeps its flag set
  assign status_write = reg_write && reg_field == RING_STATUS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_flag_q <= 1'b0;
      full_flag_q  <= 1'b0;
      stop_flag_q  <= 1'b0;
      fifo_flag_q  <= 1'b0;
    end else begin
      error_flag_q <= error || (error_flag_q && !(status_write && pwdata[1]));
      full_flag_q  <= full_drop || (full_flag_q && !(status_write && pwdata[2]));
      stop_flag_q  <= stop_drop || (stop_flag_q && !(status_write && pwdata[3]));
      fifo_flag_q  <= fifo_drop || (fifo_flag_q && !(status_write && pwdata[4]));
    end
  end

  assign ring_flags  = {fifo_flag_q, stop_flag_q, full_flag_q, error_flag_q};

  // ---------------------------------------------------------------------------
  // Drop count
  // ---------------------------------------------------------------------------
  // A writer drop, an issue drop and a lost burst can fall in one cycle
  assign drop_events = 3'(fifo_drop) + 3'(stop_drop) + 3'(full_drop) + 3'(lost_drop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drops_q <= '0;
    end else if (drop_events != '0) begin
      if (drops_q > '1 - DROP_COUNT_W'(drop_events)) begin
        drops_q <= '1;
      end else begin
        drops_q <= drops_q + DROP_COUNT_W'(drop_events);
      end
    end
  end

  assign ring_drops = drops_q;

endmodule
