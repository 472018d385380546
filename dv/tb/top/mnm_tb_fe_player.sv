// =============================================================================
// mnm_tb_fe_player.sv : front-end sample file playback on fe_clk
// =============================================================================

module mnm_tb_fe_player (
  input  logic fe_clk,
  input  logic fe_rst_n,
  output logic fe_i_sign,
  output logic fe_i_mag,
  output logic fe_q_sign,
  output logic fe_q_mag,
  output logic fe_valid
);

  // One byte per slot: bit 0 I sign, 1 I magnitude, 2 Q sign, 3 Q magnitude, 4 valid
  byte unsigned samples[];
  int unsigned  position;
  logic         playing;
  logic         repeat_file;
  int unsigned  gap_remaining;
  byte unsigned next_value;

  // With edge_period set, edges missed while fe_clk was stopped advance the
  // file, so the sky's time runs on through a stop.
  longint unsigned edge_period = 0;
  longint unsigned last_edge = 0;
  longint unsigned skipped_edges = 0;

  // With gap_advances set, a gap drives invalid entries without pausing the file.
  bit gap_advances = 1'b0;

  // File read in 64 KiB chunks
  localparam int unsigned CHUNK_BYTES = 1 << 16;

  byte unsigned chunk[CHUNK_BYTES];

  function automatic int load(string path);
    int fd;
    int size;
    int total;
    int count;
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      $display("fe_player: cannot open %s", path);
      return -1;
    end
    void'($fseek(fd, 0, 2));
    size = $ftell(fd);
    void'($fseek(fd, 0, 0));
    samples = new[size];
    total   = 0;
    while (total < size) begin
      count = $fread(chunk, fd);
      if (count <= 0) break;
      for (int i = 0; i < count && total + i < size; i++) samples[total+i] = chunk[i];
      total += count;
    end
    $fclose(fd);
    if (total != size) begin
      $display("fe_player: read %0d of %0d bytes of %s", total, size, path);
      return -1;
    end
    position = 0;
    return size;
  endfunction

  task automatic start(bit loop_file = 0);
    position    = 0;
    repeat_file = loop_file;
    playing     = 1'b1;
  endtask

  task automatic stop();
    playing = 1'b0;
  endtask

  // Drive invalid entries for a number of fe_clk cycles, pausing the file.
  task automatic insert_gap(int unsigned cycles);
    gap_remaining = cycles;
  endtask

  initial begin
    playing       = 1'b0;
    repeat_file   = 1'b0;
    gap_remaining = 0;
    next_value    = 8'h00;
  end

  // The entry is chosen at the rising edge and driven at the falling one,
  // where the DUT sees it at the next rising edge as before. A delayed
  // assignment after the edge would cost a time step of its own.
  always @(posedge fe_clk) begin
    if (edge_period != 0 && last_edge != 0 && $time > last_edge + edge_period + edge_period / 2) begin
      longint unsigned missed;
      missed = ($time - last_edge + edge_period / 2) / edge_period - 1;
      skipped_edges = skipped_edges + missed;
      if (playing) begin
        position = position + int'(missed);
        if (repeat_file && samples.size() != 0) position = position % samples.size();
      end
    end
    last_edge  = $time;
    next_value = 8'h00;
    if (gap_remaining != 0) begin
      gap_remaining = gap_remaining - 1;
      if (gap_advances && playing && position < samples.size()) position = position + 1;
    end else if (playing && position < samples.size()) begin
      next_value = samples[position];
      position   = position + 1;
      if (position == samples.size() && repeat_file) position = 0;
    end
  end

  always @(negedge fe_clk) begin
    fe_i_sign <= next_value[0];
    fe_i_mag  <= next_value[1];
    fe_q_sign <= next_value[2];
    fe_q_mag  <= next_value[3];
    fe_valid  <= next_value[4];
  end

endmodule
