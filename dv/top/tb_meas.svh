// SNR, delay spread and Doppler measurements

// Measurement of one user and pilot symbol
typedef struct {
  int  snr;
  int  delay_spread;
  int  port_snr[MAX_PORTS];
  int  port_delay[MAX_PORTS];
  real snr_double;
  real delay_double;
  bit  has_triple;
} tb_meas_t;

class tb_meas;
  int unsigned num_antennas;
  int          log_table    [64];
  int          exp_table    [64];

  function new();
    num_antennas = TCE_CFG.num_antennas;
    for (int f = 0; f < 64; f++) begin
      log_table[f] = int'($floor(256.0 * $ln(1.0 + real'(f) / 64.0) / $ln(2.0) + 0.5));
      exp_table[f] = int'($floor(32768.0 * $pow(2.0, real'(f) / 64.0) + 0.5));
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
                            int unsigned sym, output longint q0, output longint q1_re,
                            output longint q1_im, output longint q2_re, output longint q2_im,
                            output int triples);
    int positions[$];
    cplx16_t h[$][MAX_ANT];
    int spacing = int'(user.comb_factor()) * (user.group_multi ? 4 : 1);
    int anchor = 0;
    int second = -1;
    bit run = 1'b0;
    q0 = 0;
    q1_re = 0;
    q1_im = 0;
    q2_re = 0;
    q2_im = 0;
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
          q0 += r0 * r0 + i0 * i0;
          q1_re += r0 * r1 + i0 * i1;
          q1_im += i0 * r1 - r0 * i1;
          q2_re += r0 * r2 + i0 * i2;
          q2_im += i0 * r2 - r0 * i2;
        end
      end
      second = anchor;
      anchor = k;
      run = 1'b1;
    end
  endfunction

  // SNR and delay spread of one port at one pilot symbol, in the units of est_meas
  function void measure_port(tb_model model, tb_slot slot, tb_user user, int unsigned port,
                             int unsigned sym, output int snr_value, output int delay_value,
                             output real snr_double, output real delay_double,
                             output bit has_triple);
    longint q0;
    longint q1_re;
    longint q1_im;
    longint q2_re;
    longint q2_im;
    int triples;
    longint a1;
    longint a2;
    longint num;
    longint den;
    longint dif;
    int multi = user.group_multi ? 1 : 0;
    int log2_spacing = $clog2(user.comb_factor()) + 2 * multi;
    stream_sums(model, slot, user, port, sym, q0, q1_re, q1_im, q2_re, q2_im, triples);
    a1  = magnitude(q1_re, q1_im);
    a2  = magnitude(q2_re, q2_im);
    num = 4 * a1 - a2;
    den = 3 * q0 - 4 * a1 + a2;
    dif = a1 - a2;

    // SNR in 1/16 dB, less the despreading gain of a multi-port group
    if (num <= 0) snr_value = -2048;
    else if (den <= 0) snr_value = 2047;
    else begin
      longint d = log2_fixed(num) - log2_fixed(den) - 512 * multi;
      longint snr = tb_chain::rnd(d * 49321, 18);
      if (snr > 2047) snr = 2047;
      if (snr < -2048) snr = -2048;
      snr_value = int'(snr);
    end

    // Delay spread in units of 1/4096 of the useful symbol time
    if (num <= 0 || dif <= 0) delay_value = 0;
    else begin
      longint ds = exp_fixed(922, log2_fixed(dif) - log2_fixed(num), 15 + log2_spacing);
      delay_value = (ds > 4095) ? 4095 : int'(ds);
    end

    // Same formulas in double precision on the exact sums
    begin
      real a1_d = $sqrt(real'(q1_re) * real'(q1_re) + real'(q1_im) * real'(q1_im));
      real a2_d = $sqrt(real'(q2_re) * real'(q2_re) + real'(q2_im) * real'(q2_im));
      real num_d = 4.0 * a1_d - a2_d;
      real den_d = 3.0 * real'(q0) - 4.0 * a1_d + a2_d;
      real dif_d = a1_d - a2_d;
      has_triple = triples > 0 && num_d > 0.0 && den_d > 0.0;
      snr_double = has_triple ? 10.0 * $log10(num_d / den_d) - 6.0206 * real'(multi) : 0.0;
      delay_double = (has_triple && dif_d > 0.0) ?
          $sqrt(dif_d / num_d) * 4096.0 / ($sqrt(2.0) * TB_PI) / real'(1 << log2_spacing) : 0.0;
    end
  endfunction

  // Measurement of a user: every port, the lowest SNR and the largest delay spread
  function tb_meas_t measure(tb_model model, tb_slot slot, tb_user user, int unsigned sym);
    tb_meas_t result;
    foreach (result.port_snr[p]) begin
      result.port_snr[p]   = 0;
      result.port_delay[p] = 0;
    end
    for (int p = 0; p < int'(user.layers); p++) begin
      real snr_double;
      real delay_double;
      bit  has_triple;
      measure_port(model, slot, user, p, sym, result.port_snr[p], result.port_delay[p], snr_double,
                   delay_double, has_triple);
      if (p == 0) begin
        result.snr          = result.port_snr[0];
        result.delay_spread = result.port_delay[0];
        result.snr_double   = snr_double;
        result.delay_double = delay_double;
        result.has_triple   = has_triple;
      end else begin
        if (result.port_snr[p] < result.snr) result.snr = result.port_snr[p];
        if (result.port_delay[p] > result.delay_spread) result.delay_spread = result.port_delay[p];
      end
    end
    return result;
  endfunction

  // Mean mantissa of one segment as the Doppler table keeps it
  static function longint sat8(longint value);
    if (value > 127) return 127;
    if (value < -128) return -128;
    return value;
  endfunction

  // Correlation of a user's segment means between consecutive pilot symbols
  function int doppler_rho(ref tb_weights_t weights[int][int], input int previous,
                           input int current);
    longint dc_re = 0;
    longint dc_im = 0;
    longint d0 = 0;
    longint d1 = 0;
    longint e;
    foreach (weights[prb]) begin
      if (!weights[prb].exists(previous) || !weights[prb].exists(current)) continue;
      for (int a = 0; a < int'(num_antennas); a++) begin
        longint pr = sat8(tb_chain::rnd(weights[prb][previous].h_re[0][a], 8));
        longint pi = sat8(tb_chain::rnd(weights[prb][previous].h_im[0][a], 8));
        longint cr = sat8(tb_chain::rnd(weights[prb][current].h_re[0][a], 8));
        longint ci = sat8(tb_chain::rnd(weights[prb][current].h_im[0][a], 8));
        dc_re += cr * pr + ci * pi;
        dc_im += ci * pr - cr * pi;
        d0 += pr * pr + pi * pi;
        d1 += cr * cr + ci * ci;
      end
    end
    if ((dc_re == 0 && dc_im == 0) || d0 == 0 || d1 == 0) return 0;
    e = 2 * log2_fixed(magnitude(dc_re, dc_im)) - log2_fixed(d0) - log2_fixed(d1);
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
