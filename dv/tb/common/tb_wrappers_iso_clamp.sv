// =============================================================================
// tb_wrappers_iso_clamp.sv : isolation clamp values
// =============================================================================

module tb_wrappers_iso_clamp (
    input logic enable
);

  localparam int unsigned WIDTH = 12;
  localparam logic [WIDTH-1:0] CLAMP_VALUE = 12'ha5c;

  logic             clk = 1'b0;
  logic             iso_en = 1'b0;
  logic [WIDTH-1:0] iso_d = '0;
  logic [WIDTH-1:0] iso_q;
  logic             iso_q_bit;

  initial begin
    wait (enable);
    forever #5 clk = ~clk;
  end

  mnm_tb_watchdog u_watchdog (
      .clk   (clk),
      .enable(enable)
  );

  mnm_iso_clamp #(
      .WIDTH      (WIDTH),
      .CLAMP_VALUE(CLAMP_VALUE)
  ) u_dut (
      .iso_en(iso_en),
      .iso_d (iso_d),
      .iso_q (iso_q)
  );

  // Default clamp is zero
  mnm_iso_clamp u_dut_default (
      .iso_en(iso_en),
      .iso_d (iso_d[0]),
      .iso_q (iso_q_bit)
  );

  int unsigned clamped = 0;

  initial begin
    wait (enable);
    repeat (1000) begin
      @(negedge clk);
      iso_en = 1'($urandom_range(1));
      iso_d  = WIDTH'($urandom());
      #1ps;
      mnm_tb_pkg::check(iso_q == (iso_en ? CLAMP_VALUE : iso_d), $sformatf(
                        "iso_q 0x%0h with iso_en %0b and iso_d 0x%0h", iso_q, iso_en, iso_d));
      mnm_tb_pkg::check(iso_q_bit == (iso_en ? 1'b0 : iso_d[0]), "default clamp is not zero");
      clamped += iso_en;
    end
    mnm_tb_pkg::check(clamped > 100 && clamped < 900, "clamp enable too one-sided");
    mnm_tb_pkg::finish();
  end

endmodule
