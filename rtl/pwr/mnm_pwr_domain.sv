// =============================================================================
// mnm_pwr_domain.sv : switchable power domain request sequencer
// =============================================================================

module mnm_pwr_domain #(
    parameter bit          HAS_RESET    = 1'b1,
    parameter int unsigned RESET_CYCLES = 4
) (
    input  logic clk,
    input  logic rst_n,
    input  logic want,
    output logic pwr_req,
    input  logic pwr_ack,
    output logic ack_sync,
    output logic iso_en,
    output logic domain_rst_n,
    output logic domain_clk_en,
    output logic ready
);

  localparam int unsigned RESET_COUNT_W = $clog2(RESET_CYCLES);

  typedef enum logic [3:0] {
    OFF,
    UP_REQUEST,
    UP_RESET,
    UP_OPEN,
    ON,
    DOWN_CLAMP,
    DOWN_RESET,
    DOWN_CLOCK,
    DOWN_REQUEST
  } state_e;

  state_e                     state_q;
  logic   [RESET_COUNT_W-1:0] reset_count_q;
  logic                       pwr_req_q;
  logic                       iso_en_q;
  logic                       domain_rst_n_q;
  logic                       domain_clk_en_q;
  logic                       ready_q;
  logic                       ack;

  mnm_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk   (clk),
      .rst_n (rst_n),
      .sync_d(pwr_ack),
      .sync_q(ack)
  );

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // The request only moves while it equals the synchronized acknowledge. A
  // power-up that loses its reason still waits for the acknowledge before
  // the request falls.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= OFF;
      reset_count_q   <= '0;
      pwr_req_q       <= 1'b0;
      iso_en_q        <= 1'b1;
      domain_rst_n_q  <= 1'b0;
      domain_clk_en_q <= 1'b0;
      ready_q         <= 1'b0;
    end else begin
      unique case (state_q)
        OFF: begin
          if (want && !ack) begin
            state_q   <= UP_REQUEST;
            pwr_req_q <= 1'b1;
          end
        end
        UP_REQUEST: begin
          if (ack && !want) begin
            state_q   <= DOWN_REQUEST;
            pwr_req_q <= 1'b0;
          end else if (ack && HAS_RESET) begin
            state_q         <= UP_RESET;
            domain_clk_en_q <= 1'b1;
            reset_count_q   <= '0;
          end else if (ack) begin
            state_q <= UP_OPEN;
          end
        end
        UP_RESET: begin
          reset_count_q <= reset_count_q + 1'b1;
          if (reset_count_q == RESET_COUNT_W'(RESET_CYCLES - 1)) begin
            state_q        <= UP_OPEN;
            domain_rst_n_q <= 1'b1;
          end
        end
        UP_OPEN: begin
          state_q  <= ON;
          iso_en_q <= 1'b0;
          ready_q  <= 1'b1;
        end
        ON: begin
          if (!want) begin
            state_q  <= DOWN_CLAMP;
            iso_en_q <= 1'b1;
            ready_q  <= 1'b0;
          end
        end
        DOWN_CLAMP: begin
          if (HAS_RESET) begin
            state_q        <= DOWN_RESET;
            domain_rst_n_q <= 1'b0;
          end else begin
            state_q   <= DOWN_REQUEST;
            pwr_req_q <= 1'b0;
          end
        end
        DOWN_RESET: begin
          state_q         <= DOWN_CLOCK;
          domain_clk_en_q <= 1'b0;
        end
        DOWN_CLOCK: begin
          state_q   <= DOWN_REQUEST;
          pwr_req_q <= 1'b0;
        end
        DOWN_REQUEST: begin
          if (!ack) begin
            state_q <= OFF;
          end
        end
        default: state_q <= OFF;
      endcase
    end
  end

  assign pwr_req       = pwr_req_q;
  assign ack_sync      = ack;
  assign iso_en        = iso_en_q;
  assign domain_rst_n  = domain_rst_n_q;
  assign domain_clk_en = domain_clk_en_q;
  assign ready         = ready_q;

endmodule
