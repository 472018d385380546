// =============================================================================
// mnm_host_loop_regs.sv : loop register page at 0x400 to 0x47F
// =============================================================================

module mnm_host_loop_regs
  import mnm_pkg::*;
  import mnm_host_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                reg_write,
    input  logic         [11:0] reg_addr,
    input  logic         [31:0] pwdata,
    output logic         [31:0] read_value,
    output logic                reg_mapped,
    output logic                reg_read_only,
    output logic                reg_refused,
    output loop_cfg_t           host_loop_cfg,
    output post_cfg_t           host_post_cfg,
    input  post_status_t        post_host_status
);

  localparam logic [3:0] MAX_CN0_LOG = 4'd8;

  loop_cfg_t loop_q;
  post_cfg_t cfg_q;

  // ---------------------------------------------------------------------------
  // Loop filters and lock detectors
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_q <= LOOP_CFG_RESET;
    end else if (reg_write) begin
      unique case (reg_addr)
        REG_LOOP_CTRL: begin
          loop_q.fll_enable <= pwdata[0];
          loop_q.dll_order2 <= pwdata[1];
          loop_q.bit_update <= pwdata[2];
          loop_q.lock_shift <= pwdata[11:8];
          loop_q.cn0_log    <= pwdata[19:16];
        end
        REG_PLL_K1: loop_q.pll_k1 <= coef(pwdata[20:0]);
        REG_PLL_K2: loop_q.pll_k2 <= coef(pwdata[20:0]);
        REG_PLL_K3: loop_q.pll_k3 <= coef(pwdata[20:0]);
        REG_FLL_K1: loop_q.fll_k1 <= coef(pwdata[20:0]);
        REG_FLL_K2: loop_q.fll_k2 <= coef(pwdata[20:0]);
        REG_DLL_K1: loop_q.dll_k1 <= coef(pwdata[20:0]);
        REG_DLL_K2: loop_q.dll_k2 <= coef(pwdata[20:0]);
        REG_CODE_AID: loop_q.code_aid <= coef(pwdata[20:0]);
        REG_PLOCK_THR: begin
          loop_q.phase_lock_on  <= pwdata[7:0];
          loop_q.phase_lock_off <= pwdata[23:16];
        end
        REG_CLOCK_THR: begin
          loop_q.code_lock_on  <= pwdata[11:0];
          loop_q.code_lock_off <= pwdata[27:16];
        end
        REG_PLL_BIT_K1: loop_q.pll_bit_k1 <= coef(pwdata[20:0]);
        REG_PLL_BIT_K2: loop_q.pll_bit_k2 <= coef(pwdata[20:0]);
        REG_PLL_BIT_K3: loop_q.pll_bit_k3 <= coef(pwdata[20:0]);
        REG_FLL_BIT_K1: loop_q.fll_bit_k1 <= coef(pwdata[20:0]);
        REG_FLL_BIT_K2: loop_q.fll_bit_k2 <= coef(pwdata[20:0]);
        default: ;
      endcase
    end
  end

  function automatic loop_coef_t coef(logic [20:0] value);
    return '{shift: value[20:16], mantissa: value[15:0]};
  endfunction

  function automatic logic [31:0] coef_word(loop_coef_t value);
    return {11'd0, value.shift, value.mantissa};
  endfunction

  assign host_loop_cfg = loop_q;

  // ---------------------------------------------------------------------------
  // Write checks
  // ---------------------------------------------------------------------------
  always_comb begin
    unique case (reg_addr)
      REG_LOOP_CTRL: reg_refused = pwdata[19:16] > MAX_CN0_LOG;
      REG_PLOCK_THR: reg_refused = pwdata[23:16] > pwdata[7:0];
      REG_CLOCK_THR: reg_refused = pwdata[27:16] > pwdata[11:0];
      default:       reg_refused = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Bit and lock stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q.bsync_count            <= 6'd8;
      cfg_q.bsync_margin           <= 6'd4;
      cfg_q.bsync_plock_req        <= 1'b0;
      cfg_q.loss_cn0_min           <= 16'h1900;
      cfg_q.loss_count             <= 16'd100;
      cfg_q.reacq_step             <= 32'h0010_0400;
      cfg_q.reacq_bins             <= 8'd5;
      cfg_q.reacq_segment_length   <= 15'd2046;
      cfg_q.reacq_segment_count    <= 8'd1;
      cfg_q.reacq_energy_shift     <= '0;
      cfg_q.reacq_checkpoint       <= '0;
      cfg_q.reacq_threshold_coarse <= 16'h0200;
      cfg_q.reacq_threshold_fine   <= 16'h0200;
      cfg_q.count_clear            <= 1'b0;
    end else begin
      // The clear strobe follows the write by one cycle, as other strobes do
      cfg_q.count_clear <= reg_write && reg_addr == REG_POST_CLEAR;
      if (reg_write) begin
        unique case (reg_addr)
          REG_BSYNC_CFG: begin
            cfg_q.bsync_count     <= pwdata[5:0];
            cfg_q.bsync_margin    <= pwdata[13:8];
            cfg_q.bsync_plock_req <= pwdata[16];
          end
          REG_LOSS_CFG: begin
            cfg_q.loss_cn0_min <= pwdata[15:0];
            cfg_q.loss_count   <= pwdata[31:16];
          end
          REG_REACQ_STEP: cfg_q.reacq_step <= pwdata;
          REG_REACQ_BINS: cfg_q.reacq_bins <= pwdata[ACQ_BIN_W-1:0];
          REG_REACQ_SEGMENT: begin
            cfg_q.reacq_segment_length <= pwdata[ACQ_SEG_W-1:0];
            cfg_q.reacq_segment_count  <= pwdata[23:16];
          end
          REG_REACQ_CONTROL: begin
            cfg_q.reacq_energy_shift <= pwdata[11:8];
            cfg_q.reacq_checkpoint   <= pwdata[23:16];
          end
          REG_REACQ_THRESHOLD: begin
            cfg_q.reacq_threshold_coarse <= pwdata[15:0];
            cfg_q.reacq_threshold_fine   <= pwdata[31:16];
          end
          default: ;
        endcase
      end
    end
  end

  assign host_post_cfg = cfg_q;

  // ---------------------------------------------------------------------------
  // Read-back
  // ---------------------------------------------------------------------------
  always_comb begin
    reg_mapped    = 1'b1;
    reg_read_only = 1'b0;
    read_value    = '0;
    unique case (reg_addr)
      REG_LOOP_CTRL: begin
        read_value = {
          12'd0,
          loop_q.cn0_log,
          4'd0,
          loop_q.lock_shift,
          5'd0,
          loop_q.bit_update,
          loop_q.dll_order2,
          loop_q.fll_enable
        };
      end
      REG_PLL_K1: read_value = coef_word(loop_q.pll_k1);
      REG_PLL_K2: read_value = coef_word(loop_q.pll_k2);
      REG_PLL_K3: read_value = coef_word(loop_q.pll_k3);
      REG_FLL_K1: read_value = coef_word(loop_q.fll_k1);
      REG_FLL_K2: read_value = coef_word(loop_q.fll_k2);
      REG_DLL_K1: read_value = coef_word(loop_q.dll_k1);
      REG_DLL_K2: read_value = coef_word(loop_q.dll_k2);
      REG_CODE_AID: read_value = coef_word(loop_q.code_aid);
      REG_PLOCK_THR: read_value = {8'd0, loop_q.phase_lock_off, 8'd0, loop_q.phase_lock_on};
      REG_CLOCK_THR: read_value = {4'd0, loop_q.code_lock_off, 4'd0, loop_q.code_lock_on};
      REG_PLL_BIT_K1: read_value = coef_word(loop_q.pll_bit_k1);
      REG_PLL_BIT_K2: read_value = coef_word(loop_q.pll_bit_k2);
      REG_PLL_BIT_K3: read_value = coef_word(loop_q.pll_bit_k3);
      REG_FLL_BIT_K1: read_value = coef_word(loop_q.fll_bit_k1);
      REG_FLL_BIT_K2: read_value = coef_word(loop_q.fll_bit_k2);
      REG_BSYNC_CFG: begin
        read_value = {
          15'd0, cfg_q.bsync_plock_req, 2'd0, cfg_q.bsync_margin, 2'd0, cfg_q.bsync_count
        };
      end
      REG_LOSS_CFG: read_value = {cfg_q.loss_count, cfg_q.loss_cn0_min};
      REG_REACQ_STEP: read_value = cfg_q.reacq_step;
      REG_REACQ_BINS: read_value = 32'(cfg_q.reacq_bins);
      REG_REACQ_SEGMENT: begin
        read_value = {8'd0, cfg_q.reacq_segment_count, 1'b0, cfg_q.reacq_segment_length};
      end
      REG_REACQ_CONTROL: begin
        read_value = {8'd0, cfg_q.reacq_checkpoint, 4'd0, cfg_q.reacq_energy_shift, 8'd0};
      end
      REG_REACQ_THRESHOLD: begin
        read_value = {cfg_q.reacq_threshold_fine, cfg_q.reacq_threshold_coarse};
      end
      REG_BSYNC_STATUS: begin
        read_value    = 32'(post_host_status.synced);
        reg_read_only = 1'b1;
      end
      REG_LOST_STATUS: begin
        read_value    = 32'(post_host_status.lost);
        reg_read_only = 1'b1;
      end
      REG_REACQ_PENDING: begin
        read_value    = 32'(post_host_status.reacq_pending);
        reg_read_only = 1'b1;
      end
      REG_REACQ_PUSHED: begin
        read_value    = post_host_status.reacq_pushed;
        reg_read_only = 1'b1;
      end
      REG_REACQ_REFUSED: begin
        read_value    = post_host_status.reacq_refused;
        reg_read_only = 1'b1;
      end
      REG_REACQ_CANCELLED: begin
        read_value    = post_host_status.reacq_cancelled;
        reg_read_only = 1'b1;
      end
      REG_POST_DROPS: begin
        read_value    = post_host_status.record_drops;
        reg_read_only = 1'b1;
      end
      REG_POST_CLEAR: read_value = '0;
      default: reg_mapped = 1'b0;
    endcase
  end

  // The loss pulse goes to the interrupt logic instead
  logic unused_status;
  assign unused_status = post_host_status.loss_event;

endmodule
