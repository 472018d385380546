// =============================================================================
// mnm_snap.sv : snapshot capture, SRAM banks and SNAP power
// =============================================================================

module mnm_snap
  import mnm_pkg::*;
  import mnm_snap_pkg::*;
(
    input  logic                          core_clk,
    input  logic                          core_rst_n,
    input  sample_strobe_t                fe_snap_sample,
    input  logic           [RXTIME_W-4:0] fe_snap_index,
    input  rxtime_t                       tbase_rxtime,
    input  capture_req_t                  acqctl_snap_capture,
    input  logic                          acqctl_snap_abort,
    output snap_status_t                  snap_acqctl_status,
    input  replay_req_t                   acqctl_snap_replay,
    output logic                          snap_acqctl_replay_ready,
    input  logic                          acqctl_snap_flush,
    input  logic                          acqctl_snap_hold,
    input  snap_cfg_t                     host_snap_cfg,
    output replay_sample_t                snap_acqcorr_sample,
    input  logic                          acqcorr_snap_ready,
    output logic                          snap_pwr_want,
    input  logic                          pwr_snap_ready,
    output record_req_t                   snap_host_record,
    input  logic                          host_snap_record_ready
);

  typedef enum logic [1:0] {
    POWER_OFF,
    POWER_UP,
    POWER_ON,
    POWER_DOWN
  } power_state_e;

  typedef enum logic [1:0] {
    CAPTURE_IDLE,
    CAPTURE_ARM,
    CAPTURE_SEEK,
    CAPTURE_RUN
  } capture_state_e;

  power_state_e                         power_state_q;
  logic                                 power_release;
  logic                                 banks_open;

  logic                                 capture_request;
  logic                                 capture_at_time_q;
  rxtime_t                              capture_time_q;
  logic           [      SNAP_ID_W-1:0] capture_id_q;
  capture_state_e                       capture_state_q;
  logic                                 capturing;
  rxtime_t                              threshold_q;

  logic                                 sample_valid_q;
  sample_t                              sample_q;
  rxtime_t                              sample_slot_q;
  logic                                 capture_start;
  logic                                 capture_take;

  logic           [WORD_W-SAMPLE_W-1:0] assembly_q;
  field_t                               field_q;
  word_index_t                          word_count_q;
  logic                                 write_pending_q;
  logic           [         WORD_W-1:0] write_data_q;
  word_index_t                          write_word_q;
  word_count_t                          words_written_q;

  logic                                 snapshot_valid_q;
  logic           [      SNAP_ID_W-1:0] snapshot_id_q;
  rxtime_t                              snapshot_time_q;

  logic                                 record_valid_q;
  record_t                              record_q;
  logic                                 unused_cfg;

  logic                                 read_valid;
  word_index_t                          read_word;
  logic           [     BANK_SEL_W-1:0] read_bank_q;
  logic           [         WORD_W-1:0] read_data;
  logic           [         WORD_W-1:0] bank_rdata        [SNAP_BANKS];
  logic           [         WORD_W-1:0] bank_rdata_open   [SNAP_BANKS];

  // ---------------------------------------------------------------------------
  // Power
  // ---------------------------------------------------------------------------
  // The banks lose their contents when SNAP power is released, so the
  // snapshot is marked invalid at the same time.
  assign power_release = !acqctl_snap_hold && !capturing && !host_snap_cfg.retain && !capture_request;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      power_state_q <= POWER_OFF;
    end else begin
      unique case (power_state_q)
        POWER_OFF: begin
          if ((capture_request || capture_state_q != CAPTURE_IDLE) && !acqctl_snap_abort) begin
            power_state_q <= POWER_UP;
          end
        end
        POWER_UP: begin
          if (pwr_snap_ready) begin
            power_state_q <= POWER_ON;
          end
        end
        POWER_ON: begin
          if (power_release) begin
            power_state_q <= POWER_DOWN;
          end
        end
        POWER_DOWN: begin
          if (!pwr_snap_ready) begin
            power_state_q <= POWER_OFF;
          end
        end
        default: power_state_q <= POWER_OFF;
      endcase
    end
  end

  assign unused_cfg = ^{host_snap_cfg.capture_now, host_snap_cfg.capture_at_time, host_snap_cfg.capture_time};

  assign snap_pwr_want = power_state_q == POWER_UP || power_state_q == POWER_ON;
  assign banks_open = pwr_snap_ready && power_state_q == POWER_ON;

  // ---------------------------------------------------------------------------
  // Capture request
  // ---------------------------------------------------------------------------
  assign capture_request = acqctl_snap_capture.valid;

  always_ff @(posedge core_clk) begin
    if (capture_request) begin
      capture_at_time_q <= acqctl_snap_capture.at_time;
      capture_time_q    <= acqctl_snap_capture.capture_time;
      capture_id_q      <= acqctl_snap_capture.snapshot_id;
    end
  end

  // Sample input stage
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sample_valid_q <= 1'b0;
    end else begin
      sample_valid_q <= fe_snap_sample.valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (fe_snap_sample.valid) begin
      sample_q      <= fe_snap_sample.sample;
      sample_slot_q <= {fe_snap_index, 3'b000};
    end
  end

  // ---------------------------------------------------------------------------
  // Capture sequence
  // ---------------------------------------------------------------------------
  // A capture at once takes the first sample that starts after the slot in
  // which it is armed, so its threshold is that slot plus one. An abort
  // wins over a request and a start in the same cycle.
  assign capture_start = capture_state_q == CAPTURE_SEEK && sample_valid_q && sample_slot_q >= threshold_q
      && !acqctl_snap_abort;
  assign capture_take = capture_state_q == CAPTURE_RUN && sample_valid_q && !acqctl_snap_abort;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      capture_state_q <= CAPTURE_IDLE;
    end else if (acqctl_snap_abort) begin
      capture_state_q <= CAPTURE_IDLE;
    end else if (capture_request) begin
      capture_state_q <= CAPTURE_ARM;
    end else begin
      unique case (capture_state_q)
        CAPTURE_IDLE: ;
        CAPTURE_ARM: begin
          if (banks_open && !record_valid_q) begin
            capture_state_q <= CAPTURE_SEEK;
          end
        end
        CAPTURE_SEEK: begin
          if (capture_start) begin
            capture_state_q <= CAPTURE_RUN;
          end
        end
        CAPTURE_RUN: begin
          if (capture_take && field_q == LAST_FIELD && word_count_q == LAST_WORD) begin
            capture_state_q <= CAPTURE_IDLE;
          end
        end
        default: capture_state_q <= CAPTURE_IDLE;
      endcase
    end
  end

  assign capturing = capture_state_q != CAPTURE_IDLE || write_pending_q;

  always_ff @(posedge core_clk) begin
    if (capture_state_q == CAPTURE_ARM) begin
      threshold_q <= capture_at_time_q ? capture_time_q : tbase_rxtime + 1'b1;
    end
  end

  // Word assembly
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      field_q      <= '0;
      word_count_q <= '0;
    end else if (capture_request) begin
      field_q      <= '0;
      word_count_q <= '0;
    end else if (capture_start || capture_take) begin
      field_q <= field_q + 1'b1;
      if (field_q == LAST_FIELD) begin
        word_count_q <= word_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if ((capture_start || capture_take) && field_q != LAST_FIELD) begin
      assembly_q[SAMPLE_W*field_q+:SAMPLE_W] <= sample_q;
    end
  end

  // Bank write, one per eight samples, always granted
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      write_pending_q <= 1'b0;
    end else if (capture_request) begin
      write_pending_q <= 1'b0;
    end else begin
      write_pending_q <= capture_take && field_q == LAST_FIELD;
    end
  end

  always_ff @(posedge core_clk) begin
    if (capture_take && field_q == LAST_FIELD) begin
      write_data_q <= {sample_q, assembly_q};
      write_word_q <= word_count_q;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      words_written_q <= '0;
    end else if (capture_request || acqctl_snap_abort || (power_state_q == POWER_ON && power_release)) begin
      words_written_q <= '0;
    end else if (write_pending_q && banks_open) begin
      words_written_q <= words_written_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot status
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      snapshot_valid_q <= 1'b0;
      snapshot_id_q    <= '0;
      snapshot_time_q  <= '0;
    end else if (capture_request || acqctl_snap_abort || (power_state_q == POWER_ON && power_release)) begin
      snapshot_valid_q <= 1'b0;
    end else if (capture_start) begin
      snapshot_valid_q <= 1'b1;
      snapshot_id_q    <= capture_id_q;
      snapshot_time_q  <= sample_slot_q;
    end
  end

  assign snap_acqctl_status = '{
          capturing: capturing,
          valid: snapshot_valid_q,
          snapshot_id: snapshot_id_q,
          snapshot_time: snapshot_time_q,
          written: {words_written_q, FIELD_W'(0)}
      };

  // ---------------------------------------------------------------------------
  // Capture event record
  // ---------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      record_valid_q <= 1'b0;
    end else if (capture_start) begin
      record_valid_q <= 1'b1;
    end else if (host_snap_record_ready) begin
      record_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge core_clk) begin
    if (capture_start) begin
      record_q          <= '0;
      record_q[7:0]     <= REC_EVENT;
      record_q[39:32]   <= EVENT_CAPTURE;
      record_q[95:64]   <= sample_slot_q[31:0];
      record_q[111:96]  <= sample_slot_q[47:32];
      record_q[135:128] <= capture_id_q;
    end
  end

  assign snap_host_record = '{valid: record_valid_q, ring: RING_MEAS, record: record_q};

  // ---------------------------------------------------------------------------
  // Replay
  // ---------------------------------------------------------------------------
  mnm_snap_replay u_replay (
      .clk                     (core_clk),
      .rst_n                   (core_rst_n),
      .acqctl_snap_replay      (acqctl_snap_replay),
      .snap_acqctl_replay_ready(snap_acqctl_replay_ready),
      .acqctl_snap_flush       (acqctl_snap_flush),
      .snap_acqcorr_sample     (snap_acqcorr_sample),
      .acqcorr_snap_ready      (acqcorr_snap_ready),
      .words_written           (words_written_q),
      .banks_open              (banks_open),
      .write_busy              (write_pending_q),
      .write_bank              (write_word_q.bank),
      .read_valid              (read_valid),
      .read_word               (read_word),
      .read_data               (read_data)
  );

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  for (genvar bank = 0; bank < SNAP_BANKS; bank++) begin : g_bank
    logic bank_write;
    logic bank_read;

    assign bank_write = banks_open && write_pending_q && write_word_q.bank == BANK_SEL_W'(bank);
    assign bank_read  = read_valid && read_word.bank == BANK_SEL_W'(bank);

    mnm_ram_1p #(
        .DEPTH(SNAP_BANK_WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk      (core_clk),
        .ram_en   (bank_write || bank_read),
        .ram_we   (bank_write),
        .ram_addr (bank_write ? write_word_q.address : read_word.address),
        .ram_wdata(write_data_q),
        .ram_rdata(bank_rdata[bank])
    );

    // Macro outputs float while SNAP power is off
    mnm_iso_clamp #(
        .WIDTH      (WORD_W),
        .CLAMP_VALUE('0)
    ) u_iso (
        .iso_en(!pwr_snap_ready),
        .iso_d (bank_rdata[bank]),
        .iso_q (bank_rdata_open[bank])
    );
  end

  always_ff @(posedge core_clk) begin
    if (read_valid) begin
      read_bank_q <= read_word.bank;
    end
  end

  always_comb begin
    read_data = '0;
    for (int unsigned bank = 0; bank < SNAP_BANKS; bank++) begin
      if (read_bank_q == BANK_SEL_W'(bank)) begin
        read_data = bank_rdata_open[bank];
      end
    end
  end

endmodule
