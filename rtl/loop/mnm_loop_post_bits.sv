// =============================================================================
// mnm_loop_post_bits.sv : bit sums, record packing and BITS records
// =============================================================================

module mnm_loop_post_bits
  import mnm_pkg::*;
  import mnm_loop_post_pkg::*;
(
    // Row of the channel and the result being applied
    input row_t                       row,
    input logic                       was_synced,
    input logic                       sync_now,
    input logic     [BIT_PHASE_W-1:0] index_next,
    input logic     [BIT_PHASE_W-1:0] period_last,
    input acc_t                       result_sum,
    input logic     [      GEN_W-1:0] result_generation,
    input logic                       result_sbas,
    input channel_t                   channel,
    input logic                       channel_sbas,

    // Row fields after the result
    output bit_fill_t              fill_next,
    output logic      [PACK_W-1:0] packed_next,
    output logic                   discard_now,
    output logic                   bit_done,
    output logic                   record_done,

    // Whole record completed by the result, and the partial record of the row
    output record_t bits_record,
    output record_t partial_record
);

  localparam int unsigned COUNT_FIELD_W = 6;
  localparam logic [COUNT_FIELD_W-1:0] WHOLE_COUNT = COUNT_FIELD_W'(32);

  bit_fill_t        fill;
  logic             bit_start;
  logic             bit_kept;
  logic      [31:0] partial_mask;

  assign fill = bit_fill_t'(row.phase_data);

  // ---------------------------------------------------------------------------
  // Bits
  // ---------------------------------------------------------------------------
  // A bit cut by a sleep still advances the bit number but is not packed
  assign discard_now = was_synced && row.discard;
  assign bit_start = was_synced && index_next == '0;
  assign bit_done = was_synced && index_next == period_last;
  assign bit_kept = bit_done && !discard_now;
  assign record_done = bit_kept && row.packed_count == '1;

  always_comb begin
    fill_next = fill;
    if (sync_now) begin
      fill_next             = '0;
      fill_next.total       = bit_sum_t'(result_sum);
      fill_next.first_epoch = row.last_epoch;
    end else if (was_synced) begin
      fill_next.total = bit_start ? bit_sum_t'(result_sum) : fill.total + bit_sum_t'(result_sum);
      if (bit_start && !discard_now && row.packed_count == '0) begin
        fill_next.first_epoch = row.last_epoch;
      end
      if (bit_kept) begin
        fill_next.buffer[row.packed_count] = fill_next.total[BIT_SUM_W-1];
      end
      if (bit_done) begin
        fill_next.number = fill.number + 32'd1;
      end
    end
  end

  assign packed_next = !was_synced ? '0 :
      bit_kept ? row.packed_count + PACK_W'(1) : row.packed_count;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  function automatic record_t bits_record_of(
      input logic [GEN_W-1:0] generation, input logic sbas, input channel_t record_channel,
      input logic [31:0] first_bit, input epoch_t first_epoch, input logic [31:0] bits,
      input logic [COUNT_FIELD_W-1:0] count);
    record_t record;
    record = '0;
    record[31:0] = {8'h00, generation, 2'b00, sbas, record_channel, REC_BITS};
    record[63:32] = first_bit;
    record[111:64] = {first_epoch, 2'b00};
    record[159:128] = bits;
    record[160+:COUNT_FIELD_W] = count;
    return record;
  endfunction

  assign bits_record = bits_record_of(
      result_generation,
      result_sbas,
      channel,
      fill.number - 32'(row.packed_count),
      fill_next.first_epoch,
      fill_next.buffer,
      WHOLE_COUNT
  );

  // A partial record leaves with the whole bits of the record being filled,
  // and the bits of word 4 past the count are cleared
  assign partial_mask = ~(32'hFFFF_FFFF << row.packed_count);
  assign partial_record = bits_record_of(
      row.generation,
      channel_sbas,
      channel,
      fill.number - 32'(row.packed_count),
      fill.first_epoch,
      fill.buffer & partial_mask,
      COUNT_FIELD_W'(row.packed_count)
  );

  // The row fields of bit sync, loss of lock and the sleep gap are the
  // caller's
  logic unused_row;
  assign unused_row = ^{row.spare, row.gap, row.loss_count, row.cn0_known, row.last_sign, row.index};

endmodule
