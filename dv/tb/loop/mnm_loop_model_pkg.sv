// =============================================================================
// mnm_loop_model_pkg.sv : behavioural discriminators and loop records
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
