// Bit-accurate model of statistics, solver and equalizer for single-layer users

// Segment record after the solver, one per segment and pilot symbol
typedef struct {
  int                 sym;
  logic signed [15:0] w_re[MAX_ANT];
  logic signed [15:0] w_im[MAX_ANT];
  int                 w_exp;
  int                 nv_mant;
  int                 nv_exp;
  logic signed [15:0] phase_step;
  bit                 fallback;
  longint             h_re[MAX_ANT];
  longint             h_im[MAX_ANT];
  int                 h_exp;
} tb_weights_t;

// One expected output lane
typedef struct {
  cplx16_t    value;
  logic [7:0] noise;
  bit         fallback;
} tb_lane_t;

class tb_chain;
  int unsigned num_antennas;
  int log2_antennas;

  // Arctangent table in units of 2^-20 turn
  int atan_table[16] = '{
      131072,
      77376,
      40884,
      20753,
      10417,
      5213,
      2607,
      1304,
      652,
      326,
      163,
      81,
      41,
      20,
      10,
      5
  };

  function new();
    num_antennas  = TCE_CFG.num_antennas;
    log2_antennas = $clog2(num_antennas);
  endfunction

  static function longint rnd(longint value, int bits);
    if (bits <= 0) return value <<< (-bits);
    if (bits > 62) return 0;
    return (value + (longint'(1) <<< (bits - 1))) >>> bits;
  endfunction

  static function int bitlen(longint value);
    int length = 0;
    longint magnitude = value;
    while (magnitude > 0) begin
      length++;
      magnitude = magnitude >> 1;
    end
    return length;
  endfunction

  static function longint sat(longint value, int width);
    longint high = (longint'(1) <<< (width - 1)) - 1;
    longint low = -(longint'(1) <<< (width - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  static function longint abs64(longint value);
    return value < 0 ? -value : value;
  endfunction

  static function longint recip_n(longint n);
    return ((longint'(1) << 23) + n) / (2 * n);
  endfunction

  // Vectoring CORDIC angle in units of 2^-16 turn
  function int vector_angle(longint c_re, longint c_im);
    longint x;
    longint y;
    longint z = 0;
    int k;
    int angle;
    if (c_re == 0 && c_im == 0) return 0;
    k = bitlen(abs64(c_re) > abs64(c_im) ? abs64(c_re) : abs64(c_im)) - 22;
    if (k < 0) k = 0;
    x = rnd(c_re, k);
    y = rnd(c_im, k);
    if (x < 0) begin
      x = -x;
      y = -y;
      z = 1 << 19;
    end
    for (int i = 0; i < 16; i++) begin
      longint xs = x >>> i;
      longint ys = y >>> i;
      if (y >= 0) begin
        x = x + ys;
        y = y - xs;
        z = z + atan_table[i];
      end else begin
        x = x - ys;
        y = y + xs;
        z = z - atan_table[i];
      end
    end
    angle = int'(rnd(z, 4)) & 16'hFFFF;
    if (angle >= 32768) angle -= 65536;
    return angle;
  endfunction

  // Phase step of a user from the LS estimates of one pilot symbol
  function int phase_step(tb_model model, tb_slot slot, tb_user user, int unsigned sym);
    int unsigned d = user.comb_factor();
    int unsigned f = user.first_sc() + ((user.comb_offset + d - (user.first_sc() % d)) % d);
    int unsigned rel = slot.pilot_index(sym) - slot.first_pilot_index(user);
    longint c_re = 0;
    longint c_im = 0;
    cplx16_t previous[MAX_ANT];
    for (int k = 0; k < int'(user.pilot_count); k++) begin
      cplx16_t current[MAX_ANT];
      for (int a = 0; a < int'(num_antennas); a++) begin
        current[a] = model.ls_single(slot.rx[sym][(f+k*d)*MAX_ANT+a], user.pilots[rel][k],
                                     (user.shift(0) * k) % 8);
        if (k > 0) begin
          c_re += longint'(current[a].re) * previous[a].re + longint'(current[a].im) * previous[a].im;
          c_im += longint'(current[a].im) * previous[a].re - longint'(current[a].re) * previous[a].im;
        end
      end
      previous = current;
    end
    return int'(rnd(vector_angle(c_re, c_im), $clog2(d)));
  endfunction

  // Normalize to a 24-bit mantissa
  static function void f24(longint value, output longint mant, output int exponent);
    int b = bitlen(value);
    mant = value;
    exponent = 0;
    if (b > 24) begin
      mant = rnd(value, b - 24);
      exponent = b - 24;
      if (mant == (longint'(1) << 24)) begin
        mant = longint'(1) << 23;
        exponent++;
      end
    end
  endfunction

  // Weights of every segment of a user for every pilot symbol in its range
  function void user_weights(tb_model model, tb_slot slot, tb_user user,
                             ref tb_weights_t out[int][int]);
    int step = user.phase_step;
    longint e_acc[int];
    longint d_acc[int];
    for (int sym = int'(user.sym_first); sym <= int'(user.sym_last); sym++) begin
      tb_est_t ests[$];
      if (!slot.pilot_mask[sym]) continue;
      model.predict_estimates(slot, user, sym, ests);
      for (int prb = int'(user.prb_start); prb < int'(user.prb_start + user.prb_count);) begin
        int pc = (prb % 2 == 0 && prb + 1 < int'(user.prb_start + user.prb_count)) ? 2 : 1;
        out[prb][sym] = segment(model, slot, user, sym, prb, pc, ests, step, e_acc, d_acc);
        prb += pc;
      end
    end
  endfunction

  function tb_weights_t segment(tb_model model, tb_slot slot, tb_user user, int unsigned sym,
                                int prb, int pc, ref tb_est_t ests[$], input int step,
                                ref longint e_acc[int], ref longint d_acc[int]);
    int unsigned d = user.comb_factor();
    int unsigned f = user.first_sc() + ((user.comb_offset + d - (user.first_sc() % d)) % d);
    int unsigned rel = slot.pilot_index(sym) - slot.first_pilot_index(user);
    int lo = 12 * prb;
    int hi = lo + 12 * pc;
    longint sh_re[MAX_ANT];
    longint sh_im[MAX_ANT];
    longint ref_re[MAX_ANT];
    longint ref_im[MAX_ANT];
    longint e_port = 0;
    longint e_free = 0;
    int lanes = 0;
    int free_res = 0;
    longint s1_re[MAX_ANT];
    longint s1_im[MAX_ANT];
    longint s2 = 0;
    longint m8_re[MAX_ANT];
    longint m8_im[MAX_ANT];
    int b = 0;
    int sh;
    longint h_re[MAX_ANT];
    longint h_im[MAX_ANT];
    int h_exp;
    longint spread;
    longint terms_q[2];
    int terms_e[2];
    int emax = -1000;
    longint total = 0;
    longint noise_mant = 0;
    int noise_exp = 0;
    tb_weights_t result;

    // Sum the LS estimates of the segment's pilot REs
    foreach (sh_re[a]) begin
      sh_re[a] = 0;
      sh_im[a] = 0;
      s1_re[a] = 0;
      s1_im[a] = 0;
    end
    for (int k = 0; k < int'(user.pilot_count); k++) begin
      int sc = f + k * d;
      if (sc < lo || sc >= hi) continue;
      lanes++;
      for (int a = 0; a < int'(num_antennas); a++) begin
        cplx16_t h = model.ramp_remove(
            model.ls_single(
                slot.rx[sym][sc*MAX_ANT+a], user.pilots[rel][k], (user.shift(0) * k) % 8
            ),
            step,
            sc
        );
        sh_re[a] += h.re;
        sh_im[a] += h.im;
      end
    end
    for (int a = 0; a < int'(num_antennas); a++) begin
      ref_re[a] = sat(rnd(sh_re[a] * recip_n(lanes), 22), 16);
      ref_im[a] = sat(rnd(sh_im[a] * recip_n(lanes), 22), 16);
    end

    // Residual and free energy
    for (int sc = lo; sc < hi; sc++) begin
      bit is_pilot = (sc >= int'(f)) && ((sc - f) % d == 0) && ((sc - f) / d < user.pilot_count);
      if (is_pilot) begin
        int k = (sc - f) / d;
        cplx16_t code = model.code16((user.shift(0) * k) % 8);
        cplx16_t p = user.pilots[rel][k];
        longint pr = sat(rnd(longint'(p.re) * code.re - longint'(p.im) * code.im, 15), 16);
        longint pi = sat(rnd(longint'(p.re) * code.im + longint'(p.im) * code.re, 15), 16);
        longint c;
        longint s;

        // Put the port's ramp back on the reference at this subcarrier
        model.ramp_cs(model.ramp_angle(step, sc), c, s);
        for (int a = 0; a < int'(num_antennas); a++) begin
          cplx16_t y = slot.rx[sym][sc*MAX_ANT+a];
          longint  fr = sat((ref_re[a] * c - ref_im[a] * s + 16384) >>> 15, 16);
          longint  fi = sat((ref_im[a] * c + ref_re[a] * s + 16384) >>> 15, 16);
          longint  rr = longint'(y.re) - rnd(fr * pr - fi * pi, 15);
          longint  ri = longint'(y.im) - rnd(fr * pi + fi * pr, 15);
          e_port += rr * rr + ri * ri;
        end
      end else begin
        free_res++;
        for (int a = 0; a < int'(num_antennas); a++) begin
          cplx16_t y = slot.rx[sym][sc*MAX_ANT+a];
          e_free += longint'(y.re) * y.re + longint'(y.im) * y.im;
        end
      end
    end
    begin
      longint energy = (lanes > 1) ? e_port + e_free : e_free;
      longint dof = (lanes > 1) ? lanes - 1 + free_res : free_res;
      if (!e_acc.exists(lo) || !d_acc.exists(lo) || sym == first_segment_pilot(slot, user)) begin
        e_acc[lo] = 0;
        d_acc[lo] = 0;
      end
      e_acc[lo] += energy;
      d_acc[lo] += dof;
    end

    // Mean channel of the estimates, which carry no ramp
    foreach (ests[i]) begin
      if (int'(ests[i].sc) < lo || int'(ests[i].sc) >= hi) continue;
      for (int a = 0; a < int'(num_antennas); a++) begin
        longint rr = ests[i].h[a].re;
        longint ri = ests[i].h[a].im;
        s1_re[a] += rr;
        s1_im[a] += ri;
        s2 += rr * rr + ri * ri;
      end
    end
    for (int a = 0; a < int'(num_antennas); a++) begin
      m8_re[a] = rnd(s1_re[a] * 5592405, 17 + pc);
      m8_im[a] = rnd(s1_im[a] * 5592405, 17 + pc);
      if (bitlen(abs64(m8_re[a])) > b) b = bitlen(abs64(m8_re[a]));
      if (bitlen(abs64(m8_im[a])) > b) b = bitlen(abs64(m8_im[a]));
    end
    sh = b - 15;
    h_exp = (b == 0) ? -23 : sh - 23;
    spread = 12 * pc * s2;
    for (int a = 0; a < int'(MAX_ANT); a++) begin
      h_re[a] = (b == 0 || a >= int'(num_antennas)) ? 0 : sat(rnd(m8_re[a], sh), 16);
      h_im[a] = (b == 0 || a >= int'(num_antennas)) ? 0 : sat(rnd(m8_im[a], sh), 16);
      if (a < int'(num_antennas)) spread -= s1_re[a] * s1_re[a] + s1_im[a] * s1_im[a];
    end

    // Noise variance
    terms_q[0] = 0;
    terms_q[1] = 0;
    if (d_acc[lo] > 0) begin
      longint m;
      int e;
      f24(e_acc[lo], m, e);
      terms_q[0] = m * recip_n(d_acc[lo]);
      terms_e[0] = e - 22;
    end
    begin
      longint m;
      int e;
      f24(spread, m, e);
      terms_q[1] = m * 7456540;
      terms_e[1] = e - 28 - 2 * pc;
    end
    for (int t = 0; t < 2; t++) if (terms_q[t] > 0 && terms_e[t] > emax) emax = terms_e[t];
    for (int t = 0; t < 2; t++) begin
      if (terms_q[t] > 0 && emax - terms_e[t] <= 63) total += rnd(terms_q[t], emax - terms_e[t]);
    end
    if (total > 0) begin
      int s = bitlen(total) - 16;
      noise_mant = rnd(total, s);
      if (noise_mant == 65536) begin
        noise_mant = 32768;
        s++;
      end
      noise_exp = emax + s - 30 - log2_antennas;
      if (noise_exp > 63) noise_exp = 63;
      if (noise_exp < -64) noise_exp = -64;
    end

    result = solve_layer(h_re, h_im, h_exp, noise_mant, noise_exp, user.rx_mode);
    result.sym = sym;
    result.phase_step = 16'(step);
    result.h_re = h_re;
    result.h_im = h_im;
    result.h_exp = h_exp;
    return result;
  endfunction

  function int first_segment_pilot(tb_slot slot, tb_user user);
    for (int s = int'(user.sym_first); s < 14; s++) if (slot.pilot_mask[s]) return s;
    return -1;
  endfunction

  // Diagonal-noise solver for one layer
  function tb_weights_t solve_layer(longint h_re[MAX_ANT], longint h_im[MAX_ANT], int eh,
                                    longint nm, int ne, int unsigned rx_mode);
    tb_weights_t w;
    longint g = 0;
    longint s;
    longint limit = (longint'(1) << 48) - 1;
    longint d0;
    longint d1;
    longint pivot;
    int p;
    longint m;
    longint y;
    longint r;
    longint v;
    longint hmax = 0;
    int el;
    int cl;
    int ew;
    int alpha = (rx_mode == RX_MRC) ? 0 : 1;
    bit fallback = 1'b0;
    for (int a = 0; a < int'(num_antennas); a++) begin
      g += h_re[a] * h_re[a] + h_im[a] * h_im[a];
      if (abs64(h_re[a]) > hmax) hmax = abs64(h_re[a]);
      if (abs64(h_im[a]) > hmax) hmax = abs64(h_im[a]);
    end
    if (nm == 0) s = 0;
    else if (ne - 2 * eh >= 0) s = (ne - 2 * eh > 48) ? limit : nm << (ne - 2 * eh);
    else s = rnd(nm, 2 * eh - ne);
    if (s > limit || s < 0) s = limit;
    d0 = g + alpha * s;
    d1 = g + (alpha + 8) * s;
    if (d0 > limit) d0 = limit;
    if (d1 > limit) d1 = limit;
    if (d0 > 0 && bitlen(d0) - 1 + 2 * eh >= -40) pivot = d0;
    else if (d1 > 0 && bitlen(d1) - 1 + 2 * eh >= -40) pivot = d1;
    else fallback = 1'b1;
    if (fallback) begin
      r = longint'(1) << 17;
      p = -40 - 2 * eh;
    end else begin
      p = bitlen(pivot) - 1;
      m = rnd(pivot, p - 17);
      if (m == (longint'(1) << 18)) begin
        m = longint'(1) << 17;
        p++;
      end
      begin
        longint i = (m >> 11) & 63;
        y = ((longint'(1) << 25) + 129 + 2 * i) / (2 * (129 + 2 * i));
      end
      for (int n = 0; n < 2; n++) begin
        longint e = rnd(m * y, 17);
        longint t = (longint'(1) << 18) - e;
        y = rnd(y * t, 17);
      end
      r = y;
    end
    v = nm * r;
    w.fallback = fallback;
    if (fallback) begin
      w.nv_mant = 65535;
      w.nv_exp  = 63;
    end else if (v == 0) begin
      w.nv_mant = 0;
      w.nv_exp  = 0;
    end else begin
      int sv = bitlen(v) - 16;
      longint mant = rnd(v, sv);
      if (mant == 65536) begin
        mant = 32768;
        sv++;
      end
      w.nv_mant = int'(mant);
      w.nv_exp  = ne - 17 - p - 2 * eh + sv;
      if (w.nv_exp > 63) begin
        w.nv_mant = 65535;
        w.nv_exp  = 63;
      end else if (w.nv_exp < -64) begin
        w.nv_mant = 0;
        w.nv_exp  = 0;
      end
    end
    el = -eh - 17 - p;
    cl = el + bitlen(hmax * r) - 14;
    ew = (hmax > 0) ? cl : 0;
    if (ew > 63) ew = 63;
    if (ew < -64) ew = -64;
    for (int a = 0; a < int'(MAX_ANT); a++) begin
      int shift = ew - el;
      if (shift > 40) shift = 40;
      w.w_re[a] = (a < int'(num_antennas)) ? 16'(sat(rnd(h_re[a] * r, shift), 16)) : '0;
      w.w_im[a] = (a < int'(num_antennas)) ? 16'(sat(rnd(-h_im[a] * r, shift), 16)) : '0;
    end
    w.w_exp = ew;
    return w;
  endfunction

  // Time interpolation of two mantissas with their exponents
  static function longint blend(longint m0, int e0, longint m1, int e1, longint a, output int e);
    int d0;
    int d1;
    e  = (e0 > e1) ? e0 : e1;
    d0 = e - e0;
    d1 = e - e1;
    if (d0 > 17) d0 = 17;
    if (d1 > 17) d1 = 17;
    if (d0 > 0) m0 = (m0 + (longint'(1) << (d0 - 1))) >>> d0;
    if (d1 > 0) m1 = (m1 + (longint'(1) << (d1 - 1))) >>> d1;
    return m0 + ((a * (m1 - m0) + 32768) >>> 16);
  endfunction

  static function logic [7:0] noise_code(longint m, int e);
    int b;
    int f3;
    int value;
    if (m == 0) return 8'd0;
    b = bitlen(m) - 1;
    f3 = (b >= 3) ? int'((m >> (b - 3)) & 7) : int'((m << (3 - b)) & 7);
    value = 128 + 8 * (b + e) + f3;
    if (value < 0) value = 0;
    if (value > 254) value = 254;
    return 8'(value);
  endfunction

  // Exact output lanes of one user's data symbol
  function void equalize(tb_slot slot, tb_user user, ref tb_weights_t weights[int][int],
                         input int unsigned sym, input int unsigned received, ref tb_lane_t out[$]);
    logic [13:0] mask = '0;
    int t0;
    int t1;
    real coef;
    longint a;
    int e = (user.end_sc() < received) ? user.end_sc() : received;
    for (int s = int'(user.sym_first); s <= int'(user.sym_last); s++) mask[s] = slot.pilot_mask[s];
    tb_model::choose_pilots(mask, slot.causal_used, sym, t0, t1, coef);
    a = (t1 == t0) ? 0 : longint'(sym - t0) * tb_model::recip(t1 - t0);
    for (int sc = int'(user.first_sc()); sc < e; sc++) begin
      int prb = sc / 12;
      int seg = (prb % 2 == 1 && prb - 1 >= int'(user.prb_start)) ? prb - 1 : prb;
      tb_weights_t w0 = weights[seg][t0];
      tb_weights_t w1 = weights[seg][t1];
      longint acc_re = 0;
      longint acc_im = 0;
      int w_exp;
      int nv_exp;
      longint nv;
      longint z_re;
      longint z_im;
      int phi;
      longint c;
      longint s;
      tb_lane_t lane;
      for (int ant = 0; ant < int'(num_antennas); ant++) begin
        longint  wr = blend(w0.w_re[ant], w0.w_exp, w1.w_re[ant], w1.w_exp, a, w_exp);
        longint  wi = blend(w0.w_im[ant], w0.w_exp, w1.w_im[ant], w1.w_exp, a, w_exp);
        cplx16_t y = slot.rx[sym][sc*MAX_ANT+ant];
        acc_re += wr * y.re - wi * y.im;
        acc_im += wr * y.im + wi * y.re;
      end
      nv   = blend(w0.nv_mant, w0.nv_exp, w1.nv_mant, w1.nv_exp, a, nv_exp);
      z_re = sat(rnd(acc_re, 2 - w_exp), 18);
      z_im = sat(rnd(acc_im, 2 - w_exp), 18);
      phi  = (int'(w0.phase_step) * sc) & 16'hFFFF;
      tb_model::ramp_cs(phi, c, s);
      lane.value.re = 16'(sat((z_re * c + z_im * s + 16384) >>> 15, 16));
      lane.value.im = 16'(sat((z_im * c - z_re * s + 16384) >>> 15, 16));
      lane.noise = noise_code(nv, nv_exp);
      lane.fallback = w0.fallback || w1.fallback;
      out.push_back(lane);
    end
  endfunction
endclass
