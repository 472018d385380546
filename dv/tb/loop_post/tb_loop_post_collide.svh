// =============================================================================
// tb_loop_post_collide.svh : POST_CLEAR held against the counts
// =============================================================================

// With +clear_stall, POST_CLEAR is held high through the stall, so it meets
// the drops of the full record buffer and any refusal or cancellation in the
// same cycles. The clear must win, so every count reads 0 when it falls, and
// the final counts hold only what happened after it.
longint cleared_pushed = 0;
longint cleared_refused = 0;
longint cleared_cancelled = 0;
longint cleared_drops = 0;

task automatic clear_through_stall();
  if (stall && !cfg.count_clear) begin
    cfg.count_clear = 1'b1;
  end else if (!stall && cfg.count_clear) begin
    mnm_tb_pkg::check(
        status.reacq_pushed == 0 && status.reacq_refused == 0 &&
        status.reacq_cancelled == 0 && status.record_drops == 0,
        "counts not held at 0 by POST_CLEAR");
    cfg.count_clear   = 1'b0;
    cleared_pushed    = expected_pushed;
    cleared_refused   = expected_refused;
    cleared_cancelled = expected_cancelled;
    cleared_drops     = expected_drops;
  end
endtask
