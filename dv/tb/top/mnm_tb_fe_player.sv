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

  function automatic int load(string path);
    int fd;
    int count;
    byte unsigned buffer[$];
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      $display("fe_player: cannot open %s", path);
      return -1;
    end
    while (!$feof(fd)) begin
      int value;
      value = $fgetc(fd);
      if (value < 0) break;
      buffer.push_back(byte'(value));
    end
    $fclose(fd);
    samples = new[buffer.size()];
    foreach (buffer[i]) samples[i] = buffer[i];
    count = buffer.size();
    position = 0;
    return count;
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
  end

  always @(posedge fe_clk) begin
    byte unsigned value;
    value = 8'h00;
    if (gap_remaining != 0) begin
      gap_remaining = gap_remaining - 1;
    end else if (playing && position < samples.size()) begin
      value    = samples[position];
      position = position + 1;
      if (position == samples.size() && repeat_file) position = 0;
    end
    fe_i_sign <= #1 value[0];
    fe_i_mag  <= #1 value[1];
    fe_q_sign <= #1 value[2];
    fe_q_mag  <= #1 value[3];
    fe_valid  <= #1 value[4];
  end

endmodule
