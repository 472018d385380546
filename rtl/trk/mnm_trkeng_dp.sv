// =============================================================================
// mnm_trkeng_dp.sv : carrier NCO, wipeoff and five correlators
// =============================================================================

module mnm_trkeng_dp
  import mnm_pkg::*;
  import mnm_trk_pkg::*;
(
    input  logic     eng_clk,
    input  dp_ctrl_t ctl_dp_ctrl,
    output dp_out_t  dp_ctl_out
);

  typedef logic signed [WIPE_W-1:0] wipe_t;

  dp_ctrl_t             ctrl;
  logic     [NCO_W-1:0] phase_q;
  logic     [NCO_W-1:0] freq_q;
  wrap_t                wrap_q;
  sample_t              sample_q;
  wipe_t                wiped_i_q;
  wipe_t                wiped_q_q;
  replica_t             replica_q;
  acc_set_t             acc_q;

  logic                 phase_carry;
  logic     [NCO_W-1:0] phase_next;
  wrap_t                wrap_next;
  wipe_t                wiped_i;
  wipe_t                wiped_q;
  acc_set_t             acc_base;
  acc_set_t             acc_start;
  acc_set_t             acc_next;

  assign ctrl = ctl_dp_ctrl;

  // ---------------------------------------------------------------------------
  // Carrier NCO
  // ---------------------------------------------------------------------------
  assign {phase_carry, phase_next} = {1'b0, phase_q} + {1'b0, freq_q};

  // A wrap is a carry for a positive step and a missing carry for a negative one
  always_comb begin
    if (!freq_q[NCO_W-1]) begin
      wrap_next = phase_carry ? 2'sd1 : 2'sd0;
    end else begin
      wrap_next = phase_carry ? 2'sd0 : -2'sd1;
    end
  end

  always_ff @(posedge eng_clk) begin
    if (ctrl.issue_valid) begin
      sample_q <= ctrl.issue_sample;
      if (ctrl.issue_first) begin
        phase_q <= ctrl.load_phase;
        freq_q  <= ctrl.load_freq;
        wrap_q  <= ctrl.load_wrap;
      end else begin
        phase_q <= phase_next;
        wrap_q  <= wrap_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wipeoff
  // ---------------------------------------------------------------------------
  function automatic wipe_t sample_value(input logic sign, input logic magnitude);
    wipe_t value;
    value = magnitude ? 6'sd3 : 6'sd1;
    return sign ? -value : value;
  endfunction

  always_comb begin
    wipe_t value_i;
    wipe_t value_q;
    wipe_t cos_value;
    wipe_t sin_value;
    value_i   = sample_value(sample_q.i_sign, sample_q.i_mag);
    value_q   = sample_value(sample_q.q_sign, sample_q.q_mag);
    cos_value = WIPE_W'(WIPE_COS[phase_q[NCO_W-1-:4]]);
    sin_value = WIPE_W'(WIPE_SIN[phase_q[NCO_W-1-:4]]);
    wiped_i   = value_i * cos_value + value_q * sin_value;
    wiped_q   = value_q * cos_value - value_i * sin_value;
  end

  always_ff @(posedge eng_clk) begin
    if (ctrl.s0_valid) begin
      wiped_i_q <= wiped_i;
      wiped_q_q <= wiped_q;
      replica_q <= ctrl.s0_replica;
    end
  end

  // ---------------------------------------------------------------------------
  // Correlators
  // ---------------------------------------------------------------------------
  function automatic acc_t correlate(input acc_t start, input wipe_t value, input logic chip);
    acc_t term;
    term = acc_t'(value);
    return chip ? start - term : start + term;
  endfunction

  assign acc_base  = ctrl.s1_first ? ctrl.load_acc : acc_q;
  assign acc_start = ctrl.s1_epoch ? '0 : acc_base;

  always_comb begin
    acc_next.p_i  = correlate(acc_start.p_i, wiped_i_q, replica_q.prompt);
    acc_next.p_q  = correlate(acc_start.p_q, wiped_q_q, replica_q.prompt);
    acc_next.e_i  = correlate(acc_start.e_i, wiped_i_q, replica_q.early);
    acc_next.e_q  = correlate(acc_start.e_q, wiped_q_q, replica_q.early);
    acc_next.l_i  = correlate(acc_start.l_i, wiped_i_q, replica_q.late);
    acc_next.l_q  = correlate(acc_start.l_q, wiped_q_q, replica_q.late);
    acc_next.ve_i = correlate(acc_start.ve_i, wiped_i_q, replica_q.very_early);
    acc_next.ve_q = correlate(acc_start.ve_q, wiped_q_q, replica_q.very_early);
    acc_next.vl_i = correlate(acc_start.vl_i, wiped_i_q, replica_q.very_late);
    acc_next.vl_q = correlate(acc_start.vl_q, wiped_q_q, replica_q.very_late);
  end

  always_ff @(posedge eng_clk) begin
    if (ctrl.s1_valid) begin
      acc_q <= acc_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign dp_ctl_out.phase      = phase_q;
  assign dp_ctl_out.freq       = freq_q;
  assign dp_ctl_out.wrap       = wrap_q;
  assign dp_ctl_out.next_phase = phase_next;
  assign dp_ctl_out.next_wrap  = wrap_next;
  assign dp_ctl_out.acc_base   = acc_base;
  assign dp_ctl_out.acc_next   = acc_next;

endmodule
