// =============================================================================
// mnm_loop_model_pkg.sv : behavioural discriminators, loops and records
// =============================================================================

package mnm_loop_model_pkg;

  import mnm_pkg::*;

  typedef struct {
    longint p_i;
    longint p_q;
    longint e_i;
    longint e_q;
    longint l_i;
    longint l_q;
    longint ve_i;
    longint ve_q;
    longint vl_i;
    longint vl_q;
  } sums_t;

  typedef struct {
    int unsigned pll;
    int unsigned fll;
    bit          fll_valid;
    int unsigned dll;
    longint      magnitude;
  } disc_t;

  typedef logic [31:0] words_t[8];

  // ---------------------------------------------------------------------------
  // CORDIC
  // ---------------------------------------------------------------------------
  function automatic int unsigned angle_step(int i);
    real pi;
    pi = 3.14159265358979323846;
    return int'($floor(65536.0 * $atan(2.0 ** (-i)) / (2.0 * pi) + 0.5));
  endfunction

  // Two-quadrant vectoring, angle in 2^-16 cycle, magnitude with the gain
  function automatic void cordic(input longint x_in, input longint y_in,
                                 output int unsigned angle, output longint magnitude);
    longint x, y, x_next, y_next, z;
    x = x_in;
    y = y_in;
    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
    end
    x = x * 4;
    y = y * 4;
    for (int i = 0; i < 14; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
        z      = z + longint'(angle_step(i));
      end else begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
        z      = z - longint'(angle_step(i));
      end
      x = x_next;
      y = y_next;
    end
    angle     = int'(z) & 'hFFFF;
    magnitude = x >>> 2;
  endfunction

  function automatic bit fits_20(longint value);
    return value >= -(64'sd1 <<< 19) && value <= (64'sd1 <<< 19) - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Discriminators
  // ---------------------------------------------------------------------------
  function automatic disc_t discriminate(sums_t sums, bit have_previous, longint prev_i,
                                         longint prev_q);
    disc_t  result;
    longint cross_sum, dot_sum, early, late, sum, difference, quotient, unused_magnitude;
    int     shift;
    int unsigned angle;

    cordic(sums.p_i, sums.p_q, result.pll, result.magnitude);

    result.fll_valid = have_previous;
    result.fll       = 0;
    if (have_previous) begin
      cross_sum = prev_i * sums.p_q - prev_q * sums.p_i;
      dot_sum   = prev_i * sums.p_i + prev_q * sums.p_q;
      shift     = 0;
      while (!(fits_20(cross_sum >>> shift) && fits_20(dot_sum >>> shift))) begin
        shift++;
      end
      cordic(dot_sum >>> shift, cross_sum >>> shift, angle, unused_magnitude);
      result.fll = angle;
    end

    cordic(sums.e_i, sums.e_q, angle, early);
    cordic(sums.l_i, sums.l_q, angle, late);
    sum        = early + late;
    difference = early - late;
    if (sum == 0) begin
      quotient = 0;
    end else if (difference < 0) begin
      quotient = -(((-difference) * 32768) / sum);
    end else begin
      quotient = (difference * 32768) / sum;
      if (quotient > 32767) quotient = 32767;
    end
    result.dll = int'(quotient) & 'hFFFF;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Hardware loops
  // ---------------------------------------------------------------------------
  localparam longint UPDATE_DELAY_BLOCKS = 10;
  localparam int FLL_HOLD_DUMPS = 64;

  typedef struct {
    bit     fll_enable;
    bit     dll_order2;
    bit     bit_update;
    int     lock_shift;
    int     cn0_log;
    longint mantissa[13];
    int     shift[13];
    longint phase_on;
    longint phase_off;
    longint code_on;
    longint code_off;
  } loop_config_t;

  typedef enum int {
    K_PLL1 = 0,
    K_PLL2 = 1,
    K_PLL3 = 2,
    K_FLL1 = 3,
    K_FLL2 = 4,
    K_DLL1 = 5,
    K_DLL2 = 6,
    K_AID  = 7,
    K_PLL_BIT1 = 8,
    K_PLL_BIT2 = 9,
    K_PLL_BIT3 = 10,
    K_FLL_BIT1 = 11,
    K_FLL_BIT2 = 12
  } coef_index_e;

  typedef struct {
    bit     first;
    disc_t  disc;
    bit     send;
    longint target_block;
    longint carr_freq;
    longint code_rate;
    bit     phase_lock;
    bit     code_lock;
    bit     cn0_valid;
    longint cn0;
  } loop_out_t;

  typedef struct {
    bit     valid;
    int     generation;
    longint rate;
    longint fll_rate;
    longint frequency;
    longint code;
    longint carr_base;
    longint code_base;
    longint power;
    longint excess;
    longint noise;
    longint sum_power;
    longint sum_noise;
    int     count;
    bit     phase_lock;
    bit     code_lock;
    int     hold;
    bit     was_locked;
    longint cn0;
    bit     prev_valid;
    bit     prev_long;
    longint prev_i;
    longint prev_q;
    int     bit_count;
    longint bit_sums[6];
  } channel_loop_t;

  // Reset values of LOOP_CTRL to FLL_BIT_K2
  function automatic loop_config_t reset_config();
    loop_config_t settings;
    logic [31:0] words[13];
    words               = '{32'h000DC3E1, 32'h0006AA09, 32'h0000939A, 32'h0007BAD4, 32'h0001DACE,
                            32'h00038333, 32'h000EEF24, 32'h000AAA39, 32'h0012E828, 32'h00099724,
                            32'h0002C4CD, 32'h000CEF24, 32'h0003AF0B};
    settings.fll_enable   = 1'b1;
    settings.dll_order2   = 1'b0;
    settings.bit_update   = 1'b0;
    settings.lock_shift   = 5;
    settings.cn0_log      = 6;
    foreach (words[k]) begin
      settings.mantissa[k] = longint'(words[k][15:0]);
      settings.shift[k]    = int'(words[k][20:16]);
    end
    settings.phase_on  = 'h80;
    settings.phase_off = 'h4D;
    settings.code_on   = 'h300;
    settings.code_off  = 'h19A;
    return settings;
  endfunction

  function automatic longint wrap_bits(longint value, int bits);
    return (value <<< (64 - bits)) >>> (64 - bits);
  endfunction

  function automatic longint signed16(int unsigned value);
    return wrap_bits(longint'(value), 16);
  endfunction

  function automatic longint gain(loop_config_t settings, int k, longint x);
    return (settings.mantissa[k] * x) >>> settings.shift[k];
  endfunction

  // Leading-one logarithm in 2^-8 of an octave
  function automatic longint log_value(longint x);
    int     e;
    int     f;
    real    table_value;
    e = 0;
    for (int b = 0; b < 63; b++) begin
      if (x[b]) e = b;
    end
    f = e >= 5 ? int'((x >> (e - 5)) & 31) : int'((x << (5 - e)) & 31);
    table_value = 256.0 * $ln(1.0 + (real'(f) + 0.5) / 32.0) / $ln(2.0);
    return 256 * longint'(e) + longint'($floor(table_value + 0.5));
  endfunction

  class loop_model;
    channel_loop_t channels[NUM_CHANNELS];
    loop_config_t  settings;
    int unsigned   bit_intervals = 0;
    int unsigned   fll_resumed = 0;

    function new();
      settings = reset_config();
      reset();
    endfunction

    function void reset();
      foreach (channels[c]) begin
        channels[c].valid = 1'b0;
      end
    endfunction

    // After a sleep the next dump has no previous prompt and starts no bit
    // from the sums before the sleep
    function void resume(int channel);
      channels[channel].prev_valid = 1'b0;
      channels[channel].bit_count  = 0;
    endfunction

    function loop_out_t step(int channel, sums_t sums, int generation, bit host_loop,
                             longint carr_freq, longint code_rate, longint block, bit sbas,
                             bit synced, int bit_phase);
      loop_out_t     out;
      channel_loop_t st;
      longint p, q, n, window, signal, cn0;
      longint e_p, e_g, e_d, offset, frequency, difference, code_sum;
      bit     phase_before, code_before, assist;
      longint raw[6];
      longint inputs[6];
      sums_t  interval;
      int     periods, shift, count_before, gain_set;
      bit     bit_mode, restart, extend, close;
      disc_t  disc;

      st        = channels[channel];
      out.first = !st.valid || st.generation != generation;
      if (out.first) begin
        st.valid      = 1'b1;
        st.generation = generation;
        st.rate       = 0;
        st.fll_rate   = 0;
        st.frequency  = wrap_bits(wrap_bits(carr_freq, 32) <<< 16, 48);
        st.code       = 0;
        st.carr_base  = wrap_bits(carr_freq, 32);
        st.code_base  = code_rate & 64'hFFFF_FFFF;
        st.phase_lock = 1'b0;
        st.code_lock  = 1'b0;
        st.hold       = FLL_HOLD_DUMPS;
        st.was_locked = 1'b0;
        st.sum_power  = 0;
        st.sum_noise  = 0;
        st.count      = 0;
        st.cn0        = 0;
        st.prev_valid = 1'b0;
        st.prev_long  = 1'b0;
        st.bit_count  = 0;
      end

      // Update interval
      raw      = '{sums.p_i, sums.p_q, sums.e_i, sums.e_q, sums.l_i, sums.l_q};
      periods  = sbas ? 2 : 20;
      shift    = sbas ? 4 : 7;
      bit_mode = !host_loop && settings.bit_update && synced && !out.first;
      count_before = st.bit_count;
      restart  = bit_mode && bit_phase == 0;
      extend   = bit_mode && !restart && count_before != 0 && count_before == bit_phase;
      inputs   = raw;
      close    = 1'b1;
      if (restart || extend) begin
        foreach (raw[k]) begin
          longint rounded;
          rounded = (raw[k] + (longint'(1) <<< (shift - 1))) >>> shift;
          st.bit_sums[k] = restart ? rounded : st.bit_sums[k] + rounded;
        end
        st.bit_count = restart ? 1 : count_before + 1;
        close = st.bit_count == periods;
        if (close) begin
          inputs       = st.bit_sums;
          st.bit_count = 0;
          bit_intervals++;
        end
      end else begin
        st.bit_count = 0;
        periods      = 1;
      end
      interval      = sums;
      interval.p_i  = inputs[0];
      interval.p_q  = inputs[1];
      interval.e_i  = inputs[2];
      interval.e_q  = inputs[3];
      interval.l_i  = inputs[4];
      interval.l_q  = inputs[5];
      disc = discriminate(interval, st.prev_valid && st.prev_long == (periods > 1), st.prev_i,
                          st.prev_q);
      out.disc = disc;
      if (close) begin
        st.prev_valid = 1'b1;
        st.prev_long  = periods > 1;
        st.prev_i     = interval.p_i;
        st.prev_q     = interval.p_q;
      end
      phase_before = st.phase_lock;
      code_before  = st.code_lock;
      assist       = settings.fll_enable && st.hold == FLL_HOLD_DUMPS;

      // Lock filters
      p = (sums.p_i * sums.p_i + sums.p_q * sums.p_q) >>> 12;
      q = (sums.p_i * sums.p_i - sums.p_q * sums.p_q) >>> 12;
      n = (sums.ve_i * sums.ve_i + sums.ve_q * sums.ve_q + sums.vl_i * sums.vl_i
           + sums.vl_q * sums.vl_q) >>> 13;
      if (out.first) begin
        st.power  = p * 256;
        st.excess = q * 256;
        st.noise  = n * 256;
      end else begin
        st.power  = st.power + ((p * 256 - st.power) >>> settings.lock_shift);
        st.excess = st.excess + ((q * 256 - st.excess) >>> settings.lock_shift);
        st.noise  = st.noise + ((n * 256 - st.noise) >>> settings.lock_shift);
      end
      st.phase_lock = st.excess >= (st.power >>> 8) * (phase_before ? settings.phase_off
                                                                    : settings.phase_on);
      st.code_lock = st.power >= (st.noise >>> 8) * (code_before ? settings.code_off
                                                                 : settings.code_on);
      st.hold = st.phase_lock ? 0 : st.hold == FLL_HOLD_DUMPS ? st.hold : st.hold + 1;
      st.was_locked |= st.phase_lock;

      // C/N0 window, with the noise of the quadrature arms only
      st.sum_power += p;
      st.sum_noise += (sums.ve_q * sums.ve_q + sums.vl_q * sums.vl_q) >>> 12;
      st.count++;
      window        = longint'(1) << settings.cn0_log;
      out.cn0_valid = longint'(st.count) >= window;
      if (out.cn0_valid) begin
        signal = st.sum_power - st.sum_noise;
        if (signal <= 0 || st.sum_noise == 0) begin
          cn0 = 0;
        end else begin
          cn0 = (((log_value(signal) - log_value(st.sum_noise)) * 771) >>> 8) + 8128;
          if (cn0 < 0) cn0 = 0;
          if (cn0 > 65535) cn0 = 65535;
        end
        st.cn0       = cn0;
        st.sum_power = 0;
        st.sum_noise = 0;
        st.count     = 0;
      end

      out.send      = close && !host_loop;
      out.carr_freq = carr_freq & 64'hFFFF_FFFF;
      out.code_rate = 0;
      out.target_block = (block + UPDATE_DELAY_BLOCKS) & ((longint'(1) << BLOCK_W) - 1);
      out.phase_lock   = st.phase_lock;
      out.code_lock    = st.code_lock;
      out.cn0          = st.cn0;
      if (!close) begin
        channels[channel] = st;
        return out;
      end

      // Carrier loop
      e_p        = signed16(disc.pll);
      e_d        = signed16(disc.dll);
      offset     = wrap_bits(carr_freq - (st.frequency >>> 16), 32);
      if (offset > (longint'(1) <<< 20) - 1) offset = (longint'(1) <<< 20) - 1;
      if (offset < -(longint'(1) <<< 20)) offset = -(longint'(1) <<< 20);
      e_g        = disc.fll_valid ? signed16(disc.fll) + periods * ((offset * 4092) >>> 16) : 0;
      if (assist && st.was_locked && !host_loop) fll_resumed++;
      gain_set   = periods > 1 ? K_PLL_BIT1 : K_PLL1;
      st.rate    = wrap_bits(st.rate + gain(settings, gain_set, periods * e_p), 32);
      st.fll_rate = assist ? wrap_bits(st.fll_rate + gain(settings, gain_set + 3, e_g), 32) : 0;
      st.frequency = wrap_bits(st.frequency + periods * (st.rate + st.fll_rate)
                               + gain(settings, gain_set + 1, periods * e_p)
                               + (assist ? gain(settings, gain_set + 4, e_g) : 0), 48);
      frequency  = (wrap_bits(st.frequency + gain(settings, gain_set + 2, e_p), 48) >>> 16)
                   & 64'hFFFF_FFFF;

      // Code loop
      if (settings.dll_order2) begin
        st.code = wrap_bits(st.code + gain(settings, K_DLL2, periods * e_d), 32);
      end
      difference = wrap_bits(frequency - st.carr_base, 32);
      if (difference > (longint'(1) <<< 25) - 1) difference = (longint'(1) <<< 25) - 1;
      if (difference < -(longint'(1) <<< 25)) difference = -(longint'(1) <<< 25);
      code_sum = wrap_bits((st.code_base <<< 16) + st.code + gain(settings, K_DLL1, e_d)
                           + gain(settings, K_AID, difference), 48);

      out.carr_freq    = host_loop ? (carr_freq & 64'hFFFF_FFFF) : frequency;
      out.code_rate    = (code_sum >>> 16) & 64'hFFFF_FFFF;
      channels[channel] = st;
      return out;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  function automatic words_t dump_words(sums_t sums, int channel, int generation, longint block,
                                        int position);
    words_t words;
    logic [191:0] packed_sums;
    longint values[10];
    values = '{
        sums.p_i,
        sums.p_q,
        sums.e_i,
        sums.e_q,
        sums.l_i,
        sums.l_q,
        sums.ve_i,
        sums.ve_q,
        sums.vl_i,
        sums.vl_q
    };
    packed_sums = '0;
    foreach (values[k]) begin
      packed_sums[18*k+:18] = values[k][17:0];
    end
    words[0] = 32'h01 | (channel << 8) | (generation << 16);
    words[1] = 32'(block & 'hFFFF) | (position << 16);
    for (int w = 0; w < 6; w++) begin
      words[2+w] = packed_sums[32*w+:32];
    end
    return words;
  endfunction

  function automatic words_t disc_words(disc_t disc, int channel, int generation, longint block,
                                        int position);
    words_t words;
    words[0] = 32'h02 | (channel << 8) | (int'(disc.fll_valid) << 13) | (generation << 16);
    words[1] = 32'(block & 'hFFFF) | (position << 16);
    words[2] = disc.pll | (disc.fll << 16);
    words[3] = disc.dll;
    words[4] = 32'(disc.magnitude);
    words[5] = '0;
    words[6] = '0;
    words[7] = '0;
    return words;
  endfunction

endpackage
