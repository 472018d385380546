// =============================================================================
// mnm_tb_fw_loop.svh : host-firmware carrier and code loops
// =============================================================================

// The arithmetic repeats the floating-point host loop of the reference model
// operation for operation, in the same order, so that both give the same
// NCO words from the same discriminators.
localparam real FW_PERIOD_S        = 1.0e-3;
localparam real FW_PLL_NATURAL     = 15.0 / 0.53;
localparam real FW_PLL_DAMPING     = 1.414;
localparam real FW_FLL_GAIN        = 4.0 * 10.0;
localparam real FW_DLL_GAIN        = 4.0 * 1.0;
localparam real FW_EARLY_SPACING   = 2.0 * 0.5;
localparam real FW_CHIP_RATE_HZ    = 1.023e6;
localparam real FW_CARRIER_PER_CHIP = 1540.0;
localparam real FW_WORD_PER_HZ     = 4294967296.0 / 4092000.0;
localparam int  FW_FLL_HOLD_DUMPS  = 100;

typedef struct {
  bit  active;
  real velocity_hz;
  real carrier_hz;
  real chip_rate_hz;
  int  updates;
} fw_loop_t;

fw_loop_t fw_loops[NUM_CHANNELS];

function automatic logic [31:0] fw_word(input real frequency_hz);
  longint value;
  value = longint'($floor(frequency_hz * FW_WORD_PER_HZ + 0.5));
  return value[31:0];
endfunction

function automatic void fw_loop_start(input int channel, input real carrier_hz);
  fw_loops[channel].active       = 1'b1;
  fw_loops[channel].velocity_hz  = carrier_hz;
  fw_loops[channel].carrier_hz   = carrier_hz;
  fw_loops[channel].chip_rate_hz = FW_CHIP_RATE_HZ + carrier_hz / FW_CARRIER_PER_CHIP;
  fw_loops[channel].updates      = 0;
endfunction

// One update from a DISC record: new carrier and code NCO words
function automatic void fw_loop_update(input int channel, input int pll, input int fll, input bit fll_valid,
                                       input int dll, output logic [31:0] carr_freq,
                                       output logic [31:0] code_rate);
  real phase_error;
  real frequency_error;
  real code_error;
  phase_error     = pll / 65536.0;
  frequency_error = 0.0;
  if (fll_valid && fw_loops[channel].updates < FW_FLL_HOLD_DUMPS) begin
    frequency_error = fll / 65536.0 / FW_PERIOD_S;
  end
  code_error = dll / 32768.0 * (2.0 - FW_EARLY_SPACING) / 2.0;

  fw_loops[channel].velocity_hz = fw_loops[channel].velocity_hz +
      FW_PERIOD_S * (FW_PLL_NATURAL * FW_PLL_NATURAL * phase_error + FW_FLL_GAIN * frequency_error);
  fw_loops[channel].carrier_hz = fw_loops[channel].velocity_hz + FW_PLL_DAMPING * FW_PLL_NATURAL * phase_error;
  fw_loops[channel].chip_rate_hz = FW_CHIP_RATE_HZ + fw_loops[channel].carrier_hz / FW_CARRIER_PER_CHIP +
      FW_DLL_GAIN * code_error;
  fw_loops[channel].updates++;

  carr_freq = fw_word(fw_loops[channel].carrier_hz);
  code_rate = fw_word(fw_loops[channel].chip_rate_hz);
endfunction
