// =============================================================================
// mnm_acqctl_intake_chk.sv : job queue intake order stamp assertions
// =============================================================================

`ifndef SYNTHESIS

module mnm_acqctl_intake_chk #(
    parameter int unsigned STAMP_W     = 4,
    parameter int unsigned REACQ_DEPTH = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               host_valid,
    input logic               reacq_valid,
    input logic [STAMP_W-1:0] host_stamp,
    input logic [STAMP_W-1:0] reacq_stamp,
    input logic               reacq_push,
    input logic               host_acq_flush,
    input logic               flush_active
);

  logic [STAMP_W-1:0] stamp_gap;

  assign stamp_gap = host_stamp - reacq_stamp;

  // The host head was pushed at most REACQ_DEPTH reacquisition pushes after
  // the reacquisition head and never before it, so the comparison of the
  // two stamps cannot wrap
  a_stamp_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_valid && reacq_valid |-> stamp_gap <= STAMP_W'(REACQ_DEPTH))
  else
    $error("%m: host head stamp %0d against reacquisition head stamp %0d", host_stamp, reacq_stamp);

  // Nothing is taken between the ACQ_ABORT write and the end of its flush
  a_flush_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) host_acq_flush || flush_active |-> !reacq_push)
  else $error("%m: reacquisition job taken during a flush");

endmodule

bind mnm_acqctl_intake mnm_acqctl_intake_chk #(
    .STAMP_W    (STAMP_W),
    .REACQ_DEPTH(REACQ_DEPTH)
) u_acqctl_intake_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .host_valid    (host_valid),
    .reacq_valid   (reacq_valid),
    .host_stamp    (host_head.stamp),
    .reacq_stamp   (reacq_head.stamp),
    .reacq_push    (reacq_push),
    .host_acq_flush(host_acq_flush),
    .flush_active  (flush_active)
);

`endif
