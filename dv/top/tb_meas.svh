// SNR, delay spread and Doppler measurements

// Measurement of one user and pilot symbol
typedef struct {
  int  snr;
  int  delay_spread;
  int  snr_state;
  int  ds_state;
  int  port_snr[MAX_PORTS];
  int  port_delay[MAX_PORTS];
  int  port_snr_state[MAX_PORTS];
  int  port_ds_state[MAX_PORTS];
  real snr_double;
  real delay_double;
  bit  has_triple;
} tb_meas_t;

// Measurement states of the statistics page
localparam int TB_STATE_VALID = 0;
localparam int TB_STATE_NONE = 1;
localparam int TB_STATE_LOW = 2;
localparam int TB_STATE_HIGH = 3;

class tb_meas;
  int unsigned num_antennas;
  int          log_table    [ 64];
  int          exp_table    [ 64];
  int          curve_table  [128];

  function new();
    num_antennas = TCE_CFG.num_antennas;
    for (int f = 0; f < 64; f++) begin
      log_table[f] = int'($floor(256.0 * $ln(1.0 + real'(f) / 64.0) / $ln(2.0) + 0.5));
      exp_table[f] = int'($floor(32768.0 * $pow(2.0, real'(f) / 64.0) + 0.5));
    end
    for (int i = 0; i < 128; i++) begin
      real t = $pow(2.0, -real'(16 * i + 8) / 256.0);
      curve_table[i] = int'($floor(256.0 * $ln(-$ln(1.0 - t) / t) / $ln(2.0) + 0.5));
    end
  endfunction

  // Log2 in units of 1/256 from the leading one and six bits below it
  function longint log2_fixed(longint value);
    int b = tb_chain::bitlen(value);
    longint bits = (b >= 7) ? (value >> (b - 7)) : (value << (7 - b));
    return 256 * longint'(b - 1) + longint'(log_table[int'(bits&63)]);
  endfunction

  // Magnitude of a complex sum by the vectoring CORDIC of the timing ramp
  function longint magnitude(longint q_re, longint q_im);
    longint x;
    longint y;
    int k;
    if (q_re == 0 && q_im == 0) return 0;
    k = tb_chain::bitlen(
        tb_chain::abs64(
            q_re
        ) > tb_chain::abs64(
            q_im
        ) ? tb_chain::abs64(
            q_re
        ) : tb_chain::abs64(
            q_im)
    ) - 22;
    if (k < 0) k = 0;
    x = tb_chain::rnd(q_re, k);
    y = tb_chain::rnd(q_im, k);
    if (x < 0) begin
      x = -x;
      y = -y;
    end
    for (int i = 0; i < 16; i++) begin
      longint xs = x >>> i;
      longint ys = y >>> i;
      if (y >= 0) begin
        x = x + ys;
        y = y - xs;
      end else begin
        x = x - ys;
        y = y + xs;
      end
    end
    return tb_chain::rnd(x * 39797, 16) <<< k;
  endfunction

  // Back from a halved log ratio to a linear value, shifted down by extra bits
  function longint exp_fixed(longint scale, longint e, int extra);
    longint v = e >>> 1;
    longint i = -(v >>> 8);
    longint f = (v & 255) >> 2;
    return tb_chain::rnd(scale * exp_table[int'(f)], int'(extra + i));
  endfunction

  // LS estimates of one port's measurement stream, with the port's ramp still on them
  function void stream_estimates(tb_model model, tb_slot slot, tb_user user, int unsigned port,
                                 int unsigned sym, ref int positions[$],
                                 ref cplx16_t h[$][MAX_ANT]);
    int applicable[$];
    model.ls_port(slot, user, port, sym, positions, h, applicable, 1'b0);
  endfunction

  // Correlation sums of one port's measurement stream over its triples
  function void stream_sums(tb_model model, tb_slot slot, tb_user user, int unsigned port,
                            int unsigned sym, output longint p0, output longint pw,
                            output longint b_re, output longint b_im, output longint c_re,
                            output longint c_im, output int triples);
    int positions[$];
    cplx16_t h[$][MAX_ANT];
    int spacing = int'(user.comb_factor()) * (user.group_multi ? 4 : 1);
    int anchor = 0;
    int second = -1;
    bit run = 1'b0;
    p0 = 0;
    pw = 0;
    b_re = 0;
    b_im = 0;
    c_re = 0;
    c_im = 0;
    triples = 0;
    stream_estimates(model, slot, user, port, sym, positions, h);

    // Walk the anchors and close a triple on every product of a run
    for (int k = 1; k < positions.size(); k++) begin
      int step = positions[k] - positions[anchor];
      if (step < spacing) continue;
      if (step > spacing) begin
        anchor = k;
        run = 1'b0;
        continue;
      end
      if (run) begin
        triples++;
        for (int a = 0; a < int'(num_antennas); a++) begin
          longint r0 = h[k][a].re;
          longint i0 = h[k][a].im;
          longint r1 = h[anchor][a].re;
          longint i1 = h[anchor][a].im;
          longint r2 = h[second][a].re;
          longint i2 = h[second][a].im;
          p0 += r0 * r0 + i0 * i0;
          pw += r0 * r0 + i0 * i0 + 4 * (r1 * r1 + i1 * i1) + r2 * r2 + i2 * i2;
          b_re += r0 * r1 + i0 * i1 + r1 * r2 + i1 * i2;
          b_im += i0 * r1 - r0 * i1 + i1 * r2 - r1 * i2;
          c_re += r0 * r2 + i0 * i2;
          c_im += i0 * r2 - r0 * i2;
        end
      end
      second = anchor;
      anchor = k;
      run = 1'b1;
    end
  endfunction

  // SNR and delay spread of one port at one pilot symbol, with their states, in the units of
  // est_meas
  function void measure_port(tb_model model, tb_slot slot, tb_user user, int unsigned port,
                             int unsigned sym, output int snr_value, output int delay_value,
                             output int snr_state, output int ds_state, output real snr_double,
                             output real delay_double, output bit has_triple);
    longint p0;
    longint pw;
    longint b_re;
    longint b_im;
    longint c_re;
    longint c_im;
    int triples;
    longint b;
    longint c;
    longint num;
    longint den;
    longint a1;
    longint a2;
    longint u;
    int multi = user.group_multi ? 1 : 0;
    int log2_spacing = $clog2(user.comb_factor()) + 2 * multi;
    stream_sums(model, slot, user, port, sym, p0, pw, b_re, b_im, c_re, c_im, triples);
    b   = magnitude(b_re, b_im);
    c   = magnitude(c_re, c_im);
    den = pw - 4 * b + 2 * c;
    num = 6 * p0 - den;

    // SNR in 1/16 dB from the second difference, less the despreading gain of a multi-port group
    if (triples == 0) begin
      snr_state = TB_STATE_NONE;
      snr_value = 0;
    end else if (den <= 0) begin
      snr_state = TB_STATE_HIGH;
      snr_value = 800;
    end else if (num <= 0) begin
      snr_state = TB_STATE_LOW;
      snr_value = -320;
    end else begin
      longint d = log2_fixed(num) - log2_fixed(den) - 512 * multi;
      longint snr = tb_chain::rnd(d * 49321, 18);
      if (snr > 800) begin
        snr_state = TB_STATE_HIGH;
        snr_value = 800;
      end else if (snr < -320) begin
        snr_state = TB_STATE_LOW;
        snr_value = -320;
      end else begin
        snr_state = TB_STATE_VALID;
        snr_value = int'(snr);
      end
    end

    // Delay spread in units of 1/4096 of the useful symbol time from lags S and 2S
    a1 = tb_chain::rnd(b, 1);
    a2 = c;
    u  = a1 - a2;
    if (triples == 0) begin
      ds_state    = TB_STATE_NONE;
      delay_value = 0;
    end else if (a1 > 0 && (a2 == 0 || a1 >= 64 * a2)) begin
      ds_state    = TB_STATE_HIGH;
      delay_value = int'(tb_chain::rnd(1085, log2_spacing));
    end else if (u <= 0) begin
      ds_state    = TB_STATE_VALID;
      delay_value = 0;
    end else begin
      longint n;
      ds_state = TB_STATE_VALID;
      if (a1 >= 2 * a2) begin
        longint e2 = log2_fixed(a1) - log2_fixed(a2);
        longint v = log2_fixed(e2) >>> 1;
        longint i = v >>> 8;
        longint f = (v & 255) >> 2;
        n = tb_chain::rnd(443 * longint'(exp_table[int'(f)]), int'(19 - i));
      end else begin
        longint e = log2_fixed(u) - log2_fixed(a1);
        longint index = (-e) >>> 4;
        longint v;
        longint i;
        longint f;
        if (index > 127) index = 127;
        v = (e + curve_table[int'(index)]) >>> 1;
        i = -(v >>> 8);
        f = (v & 255) >> 2;
        n = tb_chain::rnd(532 * longint'(exp_table[int'(f)]), int'(15 + i));
      end
      delay_value = int'(tb_chain::rnd(n, log2_spacing));
    end

    // Same formulas in double precision on the exact sums
    begin
      real b_d = $sqrt(real'(b_re) * real'(b_re) + real'(b_im) * real'(b_im));
      real c_d = $sqrt(real'(c_re) * real'(c_re) + real'(c_im) * real'(c_im));
      real den_d = real'(pw) - 4.0 * b_d + 2.0 * c_d;
      real num_d = 6.0 * real'(p0) - den_d;
      real a1_d = b_d / 2.0;
      has_triple = triples > 0 && num_d > 0.0 && den_d > 0.0;
      snr_double = has_triple ? 10.0 * $log10(num_d / den_d) - 6.0206 * real'(multi) : 0.0;
      delay_double = (triples > 0 && a1_d > c_d && c_d > 0.0) ? 4096.0 *
          $sqrt($ln(a1_d / c_d) / 3.0) / ($sqrt(2.0) * TB_PI) / real'(1 << log2_spacing) : 0.0;
    end
  endfunction

  // Measurement of a user over its ports: the lowest valid SNR and the largest valid delay
  // spread, with the states ranked as the statistics page gives
  function tb_meas_t measure(tb_model model, tb_slot slot, tb_user user, int unsigned sym);
    tb_meas_t result;
    bit       any_snr         [4];
    bit       any_ds          [4];
    int       best_snr = 0;
    int       best_ds = 0;
    bit       have_snr = 1'b0;
    bit       have_ds = 1'b0;
    foreach (result.port_snr[p]) begin
      result.port_snr[p]       = 0;
      result.port_delay[p]     = 0;
      result.port_snr_state[p] = TB_STATE_NONE;
      result.port_ds_state[p]  = TB_STATE_NONE;
    end
    foreach (any_snr[k]) begin
      any_snr[k] = 1'b0;
      any_ds[k]  = 1'b0;
    end
    for (int p = 0; p < int'(user.layers); p++) begin
      real snr_double;
      real delay_double;
      bit  has_triple;
      measure_port(model, slot, user, p, sym, result.port_snr[p], result.port_delay[p],
                   result.port_snr_state[p], result.port_ds_state[p], snr_double, delay_double,
                   has_triple);
      any_snr[result.port_snr_state[p]] = 1'b1;
      any_ds[result.port_ds_state[p]]   = 1'b1;
      if (result.port_snr_state[p] == TB_STATE_VALID && (!have_snr || result.port_snr[p] < best_snr)) begin
        best_snr = result.port_snr[p];
        have_snr = 1'b1;
      end
      if (result.port_ds_state[p] == TB_STATE_VALID && (!have_ds || result.port_delay[p] > best_ds)) begin
        best_ds = result.port_delay[p];
        have_ds = 1'b1;
      end
      if (p == 0) begin
        result.snr_double   = snr_double;
        result.delay_double = delay_double;
        result.has_triple   = has_triple;
      end
    end

    // Rank the states of the ports
    if (any_snr[TB_STATE_NONE]) result.snr_state = TB_STATE_NONE;
    else if (any_snr[TB_STATE_LOW]) result.snr_state = TB_STATE_LOW;
    else if (any_snr[TB_STATE_VALID]) result.snr_state = TB_STATE_VALID;
    else result.snr_state = TB_STATE_HIGH;
    case (result.snr_state)
      TB_STATE_NONE: result.snr = 0;
      TB_STATE_LOW:  result.snr = -320;
      TB_STATE_HIGH: result.snr = 800;
      default:       result.snr = best_snr;
    endcase
    if (any_ds[TB_STATE_NONE]) result.ds_state = TB_STATE_NONE;
    else if (any_ds[TB_STATE_HIGH]) result.ds_state = TB_STATE_HIGH;
    else result.ds_state = TB_STATE_VALID;
    case (result.ds_state)
      TB_STATE_NONE: result.delay_spread = 0;
      TB_STATE_HIGH:
      result.delay_spread =
          int'(tb_chain::rnd(1085, $clog2(user.comb_factor()) + 2 * (user.group_multi ? 1 : 0)));
      default: result.delay_spread = best_ds;
    endcase
    return result;
  endfunction

  // Mean mantissa of one segment as the Doppler table keeps it
  static function longint sat10(longint value);
    if (value > 511) return 511;
    if (value < -512) return -512;
    return value;
  endfunction

  // Add a term with its exponent to a block floating-point sum
  static function void bfp_add(ref longint sum_re, ref longint sum_im, ref int sum_exp,
                               ref bit used, input longint q_re, input longint q_im, input int t);
    if (!used) begin
      sum_re  = q_re;
      sum_im  = q_im;
      sum_exp = t;
      used    = 1'b1;
    end else if (sum_exp <= t) begin
      sum_re  = tb_chain::rnd(sum_re, t - sum_exp) + q_re;
      sum_im  = tb_chain::rnd(sum_im, t - sum_exp) + q_im;
      sum_exp = t;
    end else begin
      sum_re = sum_re + tb_chain::rnd(q_re, sum_exp - t);
      sum_im = sum_im + tb_chain::rnd(q_im, sum_exp - t);
    end
  endfunction

  // Correlation of a user's segment means between consecutive pilot symbols over its layers,
  // and whether it could be formed
  function int doppler_rho(ref tb_weights_t weights[int][int], input int previous,
                           input int current, input int layers, output bit valid);
    longint dc_re = 0;
    longint dc_im = 0;
    longint d0 = 0;
    longint d1 = 0;
    longint zero = 0;
    int     xc = 0;
    int     x0 = 0;
    int     x1 = 0;
    bit     used_c = 1'b0;
    bit     used_0 = 1'b0;
    bit     used_1 = 1'b0;
    longint e;
    valid = 1'b0;
    foreach (weights[prb]) begin
      longint cross_re = 0;
      longint cross_im = 0;
      longint old_power = 0;
      longint new_power = 0;
      longint none = 0;
      int     xp;
      int     xq;
      if (!weights[prb].exists(previous) || !weights[prb].exists(current)) continue;
      xp = weights[prb][previous].h_exp + 6;
      xq = weights[prb][current].h_exp + 6;
      for (int l = 0; l < layers; l++) begin
        for (int a = 0; a < int'(num_antennas); a++) begin
          longint pr = sat10(tb_chain::rnd(weights[prb][previous].h_re[l][a], 6));
          longint pi = sat10(tb_chain::rnd(weights[prb][previous].h_im[l][a], 6));
          longint cr = sat10(tb_chain::rnd(weights[prb][current].h_re[l][a], 6));
          longint ci = sat10(tb_chain::rnd(weights[prb][current].h_im[l][a], 6));
          cross_re += cr * pr + ci * pi;
          cross_im += ci * pr - cr * pi;
          old_power += pr * pr + pi * pi;
          new_power += cr * cr + ci * ci;
        end
      end
      bfp_add(dc_re, dc_im, xc, used_c, cross_re, cross_im, xq + xp);
      bfp_add(d0, zero, x0, used_0, old_power, none, 2 * xp);
      bfp_add(d1, zero, x1, used_1, new_power, none, 2 * xq);
    end
    if ((dc_re == 0 && dc_im == 0) || d0 == 0 || d1 == 0) return 0;
    valid = 1'b1;
    e = 2 * log2_fixed(magnitude(dc_re, dc_im)) - log2_fixed(d0) - log2_fixed(d1) +
        256 * longint'(2 * xc - x0 - x1);
    if ((e >>> 1) > 0) return 32767;
    begin
      longint rho = exp_fixed(1, e, 0);
      return (rho > 32767) ? 32767 : int'(rho);
    end
  endfunction

  // True SNR per pilot RE and RMS delay spread of a user's channel, in dB and
  // units of 1/4096 of the useful symbol time
  function void truth(tb_slot slot, tb_user user, output real snr_db, output real delay_units);
    real power = 0.0;
    real mean_delay = 0.0;
    real mean_square = 0.0;
    foreach (user.taps[t]) begin
      real tap_power = 0.0;
      for (int a = 0; a < int'(num_antennas); a++) tap_power += c_abs2(user.taps[t].gain[0][a]);
      tap_power /= real'(num_antennas);
      power += tap_power;
      mean_delay += tap_power * user.taps[t].delay;
      mean_square += tap_power * user.taps[t].delay * user.taps[t].delay;
    end
    snr_db = (slot.noise_sigma > 0.0 && power > 0.0) ? 10.0 * $log10(
        power * slot.amplitude * slot.amplitude / (slot.noise_sigma * slot.noise_sigma)) : 0.0;
    if (power > 0.0) begin
      mean_delay /= power;
      mean_square /= power;
    end
    delay_units = $sqrt(mean_square - mean_delay * mean_delay > 0.0 ?
                        mean_square - mean_delay * mean_delay : 0.0) * SC_SPACING * 4096.0;
  endfunction
endclass
