// =============================================================================
// mnm_fe.sv : front-end sample crossing and slot pipeline
// =============================================================================

module mnm_fe
  import mnm_pkg::*;
(
    input  logic                          fe_clk,
    input  logic                          fe_rst_n,
    input  logic                          core_clk,
    input  logic                          core_rst_n,
    input  logic                          fe_i_sign,
    input  logic                          fe_i_mag,
    input  logic                          fe_q_sign,
    input  logic                          fe_q_mag,
    input  logic                          fe_valid,
    output logic                          fe_enable,
    input  logic                          pwr_fe_disable,
    input  logic                          tbase_slot,
    input  rxtime_t                       tbase_rxtime,
    input  fe_cfg_t                       host_fe_cfg,
    output fe_status_t                    fe_host_status,
    output sample_strobe_t                fe_trk_sample,
    output logic           [RXTIME_W-3:0] fe_trk_index,
    output sample_strobe_t                fe_snap_sample,
    output logic           [RXTIME_W-4:0] fe_snap_index,
    input  logic                          scan_en
);

  localparam int unsigned FIFO_DEPTH_LOG2 = 3;
  localparam int unsigned REFILL_LEVEL = 4;
  localparam int unsigned DROP_GRAY_W = 4;
  localparam int unsigned COUNT_W = 32;

  // ---------------------------------------------------------------------------
  // fe_clk side
  // ---------------------------------------------------------------------------
  sample_strobe_t                   capture_q;
  logic                             fe_side_up_q;
  logic                             fifo_wr_ready;
  logic                             fifo_ready_seen_q;
  logic                             fifo_drop;
  logic           [DROP_GRAY_W-1:0] drop_bin_q;
  logic           [DROP_GRAY_W-1:0] drop_bin_next;
  logic           [DROP_GRAY_W-1:0] drop_gray_q;
  logic                             fe_disabled;
  logic                             fifo_wr_valid;
  logic                             fifo_wr_rst_n;

  // The power unit drives the disable from a flop, so the level can cross
  mnm_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_disable_sync (
      .clk   (fe_clk),
      .rst_n (fe_rst_n),
      .sync_d(pwr_fe_disable),
      .sync_q(fe_disabled)
  );

  assign fifo_wr_valid = fe_side_up_q && !fe_disabled;

  // The write valid clears at once in an fe reset and doubles as the reset
  // flag that the core side synchronizes.
  always_ff @(posedge fe_clk or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      capture_q    <= '0;
      fe_side_up_q <= 1'b0;
    end else begin
      capture_q.valid         <= fe_valid;
      capture_q.sample.i_sign <= fe_i_sign;
      capture_q.sample.i_mag  <= fe_i_mag;
      capture_q.sample.q_sign <= fe_q_sign;
      capture_q.sample.q_mag  <= fe_q_mag;
      fe_side_up_q            <= 1'b1;
    end
  end

  // A core reset also holds the FIFO write side in reset, and a write refused
  // then is no overflow. The drop count therefore takes the FIFO's own write
  // reset, and a refused write only counts once the FIFO has been ready.
  always_ff @(posedge fe_clk or negedge fifo_wr_rst_n) begin
    if (!fifo_wr_rst_n) begin
      fifo_ready_seen_q <= 1'b0;
    end else if (fifo_wr_ready) begin
      fifo_ready_seen_q <= 1'b1;
    end
  end

  assign fifo_drop     = fifo_wr_valid && !fifo_wr_ready && fifo_ready_seen_q;
  assign drop_bin_next = drop_bin_q + DROP_GRAY_W'(fifo_drop);

  always_ff @(posedge fe_clk or negedge fifo_wr_rst_n) begin
    if (!fifo_wr_rst_n) begin
      drop_bin_q  <= '0;
      drop_gray_q <= '0;
    end else begin
      drop_bin_q  <= drop_bin_next;
      drop_gray_q <= drop_bin_next ^ (drop_bin_next >> 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Sample FIFO
  // ---------------------------------------------------------------------------
  logic                               fifo_rd_valid;
  logic                               fifo_rd_ready;
  sample_strobe_t                     fifo_rd_data;
  logic           [FIFO_DEPTH_LOG2:0] fifo_rd_level;

  mnm_async_fifo #(
      .WIDTH     ($bits(sample_strobe_t)),
      .DEPTH_LOG2(FIFO_DEPTH_LOG2)
  ) u_fifo (
      .wr_clk       (fe_clk),
      .wr_rst_n     (fe_rst_n),
      .wr_valid     (fifo_wr_valid),
      .wr_ready     (fifo_wr_ready),
      .wr_data      (capture_q),
      .wr_side_rst_n(fifo_wr_rst_n),
      .rd_clk       (core_clk),
      .rd_rst_n     (core_rst_n),
      .rd_valid     (fifo_rd_valid),
      .rd_ready     (fifo_rd_ready),
      .rd_data      (fifo_rd_data),
      .rd_level     (fifo_rd_level),
      .scan_en      (scan_en)
  );

  // ---------------------------------------------------------------------------
  // Crossings into core_clk
  // ---------------------------------------------------------------------------
  logic                   fe_side_up;
  logic [DROP_GRAY_W-1:0] drop_gray_sync;
  logic [DROP_GRAY_W-1:0] drop_gray_d1_q;
  logic [DROP_GRAY_W-1:0] drop_gray_d2_q;
  logic [DROP_GRAY_W-1:0] drop_seen_bin;
  logic [DROP_GRAY_W-1:0] drop_last_bin_q;
  logic [DROP_GRAY_W-1:0] drop_delta;
  logic [    COUNT_W-1:0] overflow_count_q;
  logic [      COUNT_W:0] overflow_sum;

  mnm_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_fe_up_sync (
      .clk   (core_clk),
      .rst_n (core_rst_n),
      .sync_d(fe_side_up_q),
      .sync_q(fe_side_up)
  );

  mnm_sync2 #(
      .WIDTH      (DROP_GRAY_W),
      .RESET_VALUE('0)
  ) u_drop_sync (
      .clk   (core_clk),
      .rst_n (core_rst_n),
      .sync_d(drop_gray_q),
      .sync_q(drop_gray_sync)
  );

  // The drop counter clears asynchronously in an fe reset, which can show a
  // torn value for a cycle. Two extra stages make the reset flag arrive
  // first, and the count is frozen while the fe side is down.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      drop_gray_d1_q <= '0;
      drop_gray_d2_q <= '0;
    end else begin
      drop_gray_d1_q <= drop_gray_sync;
      drop_gray_d2_q <= drop_gray_d1_q;
    end
  end

  always_comb begin
    drop_seen_bin[DROP_GRAY_W-1] = drop_gray_d2_q[DROP_GRAY_W-1];
    for (int bit_index = DROP_GRAY_W - 2; bit_index >= 0; bit_index--) begin
      drop_seen_bin[bit_index] = drop_seen_bin[bit_index+1] ^ drop_gray_d2_q[bit_index];
    end
  end

  assign drop_delta   = drop_seen_bin - drop_last_bin_q;
  assign overflow_sum = {1'b0, overflow_count_q} + (COUNT_W + 1)'(drop_delta);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      drop_last_bin_q  <= '0;
      overflow_count_q <= '0;
    end else if (!fe_side_up) begin
      drop_last_bin_q <= '0;
    end else begin
      drop_last_bin_q  <= drop_seen_bin;
      overflow_count_q <= overflow_sum[COUNT_W] ? '1 : overflow_sum[COUNT_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Receiver time jump
  // ---------------------------------------------------------------------------
  // A slot that does not follow the one before marks a set of receiver time
  // after sleep. Entries queued before it belong to no known slot.
  rxtime_t time_expected_q;
  logic    time_known_q;
  logic    slot_jump;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      time_expected_q <= '0;
      time_known_q    <= 1'b0;
    end else if (tbase_slot) begin
      time_expected_q <= tbase_rxtime + 1'b1;
      time_known_q    <= 1'b1;
    end
  end

  assign slot_jump = tbase_slot && time_known_q && tbase_rxtime != time_expected_q;

  // ---------------------------------------------------------------------------
  // Pop and refill
  // ---------------------------------------------------------------------------
  logic                  refill_q;
  logic                  discard_q;
  logic                  start_pending_q;
  logic                  slot_pop;
  logic                  slot_gap;
  rxtime_t               start_time_q;
  logic    [COUNT_W-1:0] gap_count_q;

  assign slot_pop      = tbase_slot && !refill_q && !slot_jump && fifo_rd_valid;
  assign fifo_rd_ready = slot_pop || (discard_q && fifo_rd_valid);
  assign slot_gap      = !slot_pop || !fifo_rd_data.valid;

  // After a jump every entry is popped unused, one per cycle, until the FIFO
  // is seen empty, and the refill then waits for four new entries
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      discard_q <= 1'b0;
    end else if (slot_jump) begin
      discard_q <= 1'b1;
    end else if (!fifo_rd_valid) begin
      discard_q <= 1'b0;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      refill_q        <= 1'b1;
      start_pending_q <= 1'b1;
    end else begin
      if (!fe_side_up || slot_jump || (tbase_slot && !refill_q && !fifo_rd_valid)) begin
        refill_q        <= 1'b1;
        start_pending_q <= 1'b1;
      end else if (refill_q && !discard_q &&
                   fifo_rd_level >= (FIFO_DEPTH_LOG2 + 1)'(REFILL_LEVEL)) begin
        refill_q <= 1'b0;
      end

      if (slot_pop && start_pending_q) begin
        start_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      start_time_q <= '0;
    end else if (slot_pop && start_pending_q) begin
      start_time_q <= tbase_rxtime;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      gap_count_q <= '0;
    end else if (tbase_slot && slot_gap && gap_count_q != '1) begin
      gap_count_q <= gap_count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot capture
  // ---------------------------------------------------------------------------
  // Each stage below is written once per slot and read by the next stage
  // within the same five-cycle slot. The time and flags of stage 1 therefore
  // serve the whole pipeline.
  logic    s1_valid_q;
  logic    s1_gap_q;
  logic    s1_jump_q;
  sample_t s1_sample_q;
  rxtime_t s1_time_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= tbase_slot;
    end
  end

  always_ff @(posedge core_clk) begin
    if (tbase_slot) begin
      s1_gap_q           <= slot_gap;
      s1_jump_q          <= slot_jump;
      s1_sample_q.i_sign <= fifo_rd_data.sample.i_sign;
      s1_sample_q.q_sign <= fifo_rd_data.sample.q_sign;
      s1_sample_q.i_mag  <= fifo_rd_data.sample.i_mag && host_fe_cfg.mode_2bit;
      s1_sample_q.q_mag  <= fifo_rd_data.sample.q_mag && host_fe_cfg.mode_2bit;
      s1_time_q          <= tbase_rxtime;
    end
  end

  // ---------------------------------------------------------------------------
  // Mix by fs/4
  // ---------------------------------------------------------------------------
  logic signed [2:0] s1_i_value;
  logic signed [2:0] s1_q_value;
  logic signed [2:0] mixed_i;
  logic signed [2:0] mixed_q;
  logic              s1_high;
  logic              s2_valid_q;
  logic              s2_gap_q;
  logic signed [2:0] s2_i_q;
  logic signed [2:0] s2_q_q;

  function automatic logic signed [2:0] sample_value(input logic sign, input logic mag,
                                                     input logic gap);
    logic signed [2:0] magnitude;
    magnitude = mag ? 3'sd3 : 3'sd1;
    if (gap) begin
      return 3'sd0;
    end
    return sign ? -magnitude : magnitude;
  endfunction

  assign s1_i_value = sample_value(s1_sample_q.i_sign, s1_sample_q.i_mag, s1_gap_q);
  assign s1_q_value = sample_value(s1_sample_q.q_sign, s1_sample_q.q_mag, s1_gap_q);
  assign s1_high    = !s1_gap_q && (s1_sample_q.i_mag || s1_sample_q.q_mag);

  always_comb begin
    mixed_i = s1_i_value;
    mixed_q = s1_q_value;
    unique case (host_fe_cfg.mix)
      MIX_UP: begin
        unique case (s1_time_q[1:0])
          2'd1: begin
            mixed_i = -s1_q_value;
            mixed_q = s1_i_value;
          end
          2'd2: begin
            mixed_i = -s1_i_value;
            mixed_q = -s1_q_value;
          end
          2'd3: begin
            mixed_i = s1_q_value;
            mixed_q = -s1_i_value;
          end
          default: ;
        endcase
      end
      MIX_DOWN: begin
        unique case (s1_time_q[1:0])
          2'd1: begin
            mixed_i = s1_q_value;
            mixed_q = -s1_i_value;
          end
          2'd2: begin
            mixed_i = -s1_i_value;
            mixed_q = -s1_q_value;
          end
          2'd3: begin
            mixed_i = -s1_q_value;
            mixed_q = s1_i_value;
          end
          default: ;
        endcase
      end
      default: ;
    endcase
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge core_clk) begin
    if (s1_valid_q) begin
      s2_gap_q <= s1_gap_q;
      s2_i_q   <= mixed_i;
      s2_q_q   <= mixed_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Pulse blanking
  // ---------------------------------------------------------------------------
  logic                      blank_active;
  logic                      s2_blank;
  logic                      s3_valid_q;
  logic signed [        2:0] s3_i_q;
  logic signed [        2:0] s3_q_q;
  logic        [COUNT_W-1:0] blank_count_q;

  assign blank_active = host_fe_cfg.blank_enable && host_fe_cfg.mode_2bit;

  mnm_fe_blank u_blank (
      .clk         (core_clk),
      .rst_n       (core_rst_n),
      .active      (blank_active),
      .window_m1   (host_fe_cfg.blank_window_m1),
      .threshold   (host_fe_cfg.blank_threshold),
      .hold        (host_fe_cfg.blank_hold),
      .slot_valid  (s1_valid_q),
      .slot_high   (s1_high),
      .decide_valid(s2_valid_q),
      .blank       (s2_blank)
  );

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge core_clk) begin
    if (s2_valid_q) begin
      s3_i_q <= s2_blank ? 3'sd0 : s2_i_q;
      s3_q_q <= s2_blank ? 3'sd0 : s2_q_q;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      blank_count_q <= '0;
    end else if (s2_valid_q && s2_blank && !s2_gap_q && blank_count_q != '1) begin
      blank_count_q <= blank_count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // AGC statistics
  // ---------------------------------------------------------------------------
  mnm_fe_agc u_agc (
      .clk        (core_clk),
      .rst_n      (core_rst_n),
      .window     (host_fe_cfg.agc_window),
      .restart    (host_fe_cfg.agc_restart),
      .slot_strobe(tbase_slot),
      .slot_valid (s3_valid_q),
      .i_value    (s3_i_q),
      .q_value    (s3_q_q),
      .i_mag_count(fe_host_status.agc_i_mag),
      .i_pos_count(fe_host_status.agc_i_pos),
      .q_mag_count(fe_host_status.agc_q_mag),
      .q_pos_count(fe_host_status.agc_q_pos),
      .done       (fe_host_status.agc_done)
  );

  // ---------------------------------------------------------------------------
  // Decimators
  // ---------------------------------------------------------------------------
  mnm_fe_decim #(
      .FACTOR_LOG2(2),
      .INDEX_W    (RXTIME_W - 2),
      .THRESHOLD_W(4)
  ) u_decim_trk (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .slot_valid(s3_valid_q),
      .slot_time (s1_time_q),
      .restart   (s1_jump_q),
      .i_value   (s3_i_q),
      .q_value   (s3_q_q),
      .threshold (host_fe_cfg.dec4_threshold),
      .out_sample(fe_trk_sample),
      .out_index (fe_trk_index)
  );

  mnm_fe_decim #(
      .FACTOR_LOG2(3),
      .INDEX_W    (RXTIME_W - 3),
      .THRESHOLD_W(5)
  ) u_decim_snap (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .slot_valid(s3_valid_q),
      .slot_time (s1_time_q),
      .restart   (s1_jump_q),
      .i_value   (s3_i_q),
      .q_value   (s3_q_q),
      .threshold (host_fe_cfg.dec8_threshold),
      .out_sample(fe_snap_sample),
      .out_index (fe_snap_index)
  );

  // ---------------------------------------------------------------------------
  // Front-end enable
  // ---------------------------------------------------------------------------
  logic fe_enable_q;

  // The pin leaves the block to the front end, so it is driven from a flop
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fe_enable_q <= 1'b0;
    end else begin
      fe_enable_q <= host_fe_cfg.enable && !pwr_fe_disable;
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign fe_enable                     = fe_enable_q;
  assign fe_host_status.gap_count      = gap_count_q;
  assign fe_host_status.overflow_count = overflow_count_q;
  assign fe_host_status.blank_count    = blank_count_q;
  assign fe_host_status.start_time     = start_time_q;
  assign fe_host_status.running        = !refill_q;

endmodule
