// Bit-accurate model of segments, statistics, solver and equalizer

// Segment record after the solver, one per segment and pilot symbol
typedef struct {
  int                 sym;
  logic signed [15:0] w_re[MAX_LAYERS][MAX_ANT];
  logic signed [15:0] w_im[MAX_LAYERS][MAX_ANT];
  int                 w_exp[MAX_LAYERS];
  int                 nv_mant[MAX_LAYERS];
  int                 nv_exp[MAX_LAYERS];
  logic signed [15:0] phase_step[MAX_LAYERS];
  bit                 fallback;
  bit                 fell_back[MAX_LAYERS];
  bit                 layer_fault;
  longint             h_re[MAX_LAYERS][MAX_ANT];
  longint             h_im[MAX_LAYERS][MAX_ANT];
  int                 h_exp;
} tb_weights_t;

// One expected output lane
typedef struct {
  int unsigned sc;
  int unsigned layer;
  cplx16_t     value;
  logic [7:0]  noise;
  bit          fallback;
  bit          missing;
} tb_lane_t;

// Segment table entry: PRBs and the (user, port) of each layer
typedef struct {
  int prb_first;
  int prb_count;
  int layers;
  int user[MAX_LAYERS];
  int port[MAX_LAYERS];
} tb_segment_t;

// Estimates of one port in one pass, kept while a slot is modelled
class tb_port_est;
  int      positions [$];
  cplx16_t values    [$] [MAX_ANT];
  int      applicable[$];
  tb_est_t ests      [$];
endclass

class tb_chain;
  int unsigned num_antennas;
  int log2_antennas;
  tb_solver solver;

  // Segments of MMSE or IRC mode solved by pass 0, pass 1 and the MRC candidate
  int unsigned solved_by[3];

  // Pivot margins over these segments: the largest ratio of a pivot to its
  // threshold at which pass 0 failed, and the smallest of a pass 1 that passed
  real pass0_fail_ratio = 0.0;
  real pass1_pass_ratio = 1.0e30;

  // IRC segments solved from an all-zero covariance, and the widest gap
  // between the weight exponents of two layers of one segment
  int unsigned zero_cov_solves;
  int widest_exp_gap;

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

  tb_port_est cache[int];

  // Estimates of one port and pilot symbol, computed once a slot
  function tb_port_est port_est(tb_model model, tb_slot slot, int u, int p, int unsigned sym);
    int key = (u * 4 + p) * 16 + int'(sym);
    if (!cache.exists(key)) begin
      tb_port_est entry = new();
      model.ls_removed(slot, slot.users[u], p, sym, entry.positions, entry.values,
                       entry.applicable);
      model.predict_estimates(slot, slot.users[u], p, sym, entry.ests);
      cache[key] = entry;
    end
    return cache[key];
  endfunction

  function new();
    num_antennas  = TCE_CFG.num_antennas;
    log2_antennas = $clog2(num_antennas);
    solver        = new();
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

  // Phase step of a user from the estimates of all its ports at its first pilot symbol; every
  // port gets the same value, so the port argument only names the caller's entry
  function int phase_step(tb_model model, tb_slot slot, tb_user user, int unsigned port,
                          int unsigned sym);
    int     spacing = int'(user.comb_factor()) * (user.group_multi ? 4 : 1);
    longint c_re = 0;
    longint c_im = 0;
    for (int p = 0; p < int'(user.layers); p++) begin
      int      positions  [$];
      cplx16_t values     [$] [MAX_ANT];
      int      applicable [$];
      int      anchor = 0;
      model.ls_port(slot, user, p, sym, positions, values, applicable, 1'b0);
      for (int i = 1; i < positions.size(); i++) begin
        if (positions[i] - positions[anchor] == spacing) begin
          for (int a = 0; a < int'(num_antennas); a++) begin
            cplx16_t h = values[i][a];
            cplx16_t g = values[anchor][a];
            c_re += longint'(h.re) * g.re + longint'(h.im) * g.im;
            c_im += longint'(h.im) * g.re - longint'(h.re) * g.im;
          end
          anchor = i;
        end else if (positions[i] - positions[anchor] > spacing) begin
          anchor = i;
        end
      end
    end
    return int'(rnd(vector_angle(c_re, c_im), $clog2(spacing)));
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

  // ------------------------------------------------------------------
  // Segment table of a slot, as the job unit walks the PRBs
  // ------------------------------------------------------------------
  function void segments(tb_slot slot, ref tb_segment_t out[$]);
    bit open = 1'b0;
    out.delete();
    for (int prb = 0; prb < int'(slot.carrier_prb); prb++) begin
      tb_segment_t entry;
      entry.prb_first = prb;
      entry.prb_count = 1;
      entry.layers    = 0;
      foreach (entry.user[l]) begin
        entry.user[l] = -1;
        entry.port[l] = 0;
      end
      foreach (slot.users[u]) begin
        tb_user user = slot.users[u];
        if (!user.accepted || prb < int'(user.prb_start) || prb >= int'(user.prb_start + user.prb_count))
          continue;
        for (int p = 0; p < int'(user.layers) && entry.layers < int'(MAX_LAYERS); p++) begin
          entry.user[entry.layers] = u;
          entry.port[entry.layers] = p;
          entry.layers++;
        end
      end
      if (entry.layers == 0) begin
        open = 1'b0;
        continue;
      end

      // Order the layers by comb offset, then effective shift, whatever the user order
      for (int i = 1; i < entry.layers; i++) begin
        for (
            int j = i; j > 0 && layer_key(slot, entry, j) < layer_key(slot, entry, j - 1); j--
        ) begin
          int user = entry.user[j];
          int port = entry.port[j];
          entry.user[j]   = entry.user[j-1];
          entry.port[j]   = entry.port[j-1];
          entry.user[j-1] = user;
          entry.port[j-1] = port;
        end
      end
      if (open && prb % 2 == 1 && out[$].prb_first == prb - 1 && out[$].prb_count == 1 &&
          out[$].layers == entry.layers && out[$].user == entry.user && out[$].port == entry.port) begin
        out[$].prb_count = 2;
      end else begin
        out.push_back(entry);
      end
      open = 1'b1;
    end
  endfunction

  // Order key of a layer entry: comb offset, then effective shift
  static function int layer_key(tb_slot slot, tb_segment_t entry, int l);
    tb_user user = slot.users[entry.user[l]];
    return int'(user.comb_offset) * 8 + int'(user.shift(entry.port[l]));
  endfunction

  // Pilot symbols of a segment, those of its users' symbol range
  function void segment_pilots(tb_slot slot, tb_segment_t entry, ref int pilots[$]);
    tb_user user = slot.users[entry.user[0]];
    pilots.delete();
    for (int s = int'(user.sym_first); s <= int'(user.sym_last) && s < 14; s++)
    if (slot.pilot_mask[s]) pilots.push_back(s);
  endfunction

  // Weight records of the segments of one user, by first PRB, with the mean
  // channel and noise of the user's first port moved to layer 0 for the
  // report models
  function void user_weights(tb_model model, tb_slot slot, tb_user user,
                             ref tb_weights_t out[int][int]);
    tb_segment_t segs[$];
    tb_weights_t all [int][int];
    segments(slot, segs);
    slot_weights(model, slot, segs, all);
    out.delete();
    foreach (segs[g]) begin
      int layer_of[MAX_LAYERS];
      foreach (layer_of[p]) layer_of[p] = -1;
      for (int l = 0; l < segs[g].layers; l++)
      if (segs[g].user[l] == int'(user.index)) layer_of[segs[g].port[l]] = l;
      if (layer_of[0] < 0) continue;

      // Put the user's layers in port order, port 0 first
      foreach (all[g][sym]) begin
        tb_weights_t w = all[g][sym];
        for (int p = 0; p < int'(user.layers); p++) begin
          foreach (w.h_re[p][a]) begin
            w.h_re[p][a] = (layer_of[p] < 0) ? 0 : all[g][sym].h_re[layer_of[p]][a];
            w.h_im[p][a] = (layer_of[p] < 0) ? 0 : all[g][sym].h_im[layer_of[p]][a];
          end
        end
        w.nv_mant[0] = all[g][sym].nv_mant[layer_of[0]];
        w.nv_exp[0] = all[g][sym].nv_exp[layer_of[0]];
        out[segs[g].prb_first][sym] = w;
      end
    end
  endfunction

  // Weight records of every segment and pilot symbol of a slot
  function void slot_weights(tb_model model, tb_slot slot, ref tb_segment_t segs[$],
                             ref tb_weights_t out[int][int]);
    cache.delete();
    foreach (segs[g]) begin
      int     pilots    [ $];
      longint e_acc = 0;
      longint d_acc = 0;
      longint c_acc_re  [36];
      longint c_acc_im  [36];
      segment_pilots(slot, segs[g], pilots);
      foreach (c_acc_re[k]) begin
        c_acc_re[k] = 0;
        c_acc_im[k] = 0;
      end
      foreach (pilots[i]) begin
        out[g][pilots[i]] =
            segment_record(model, slot, segs[g], pilots[i], e_acc, d_acc, c_acc_re, c_acc_im);
      end
    end
  endfunction

  // ------------------------------------------------------------------
  // Statistics and solver of one segment in one pilot symbol
  // ------------------------------------------------------------------
  function tb_weights_t segment_record(tb_model model, tb_slot slot, tb_segment_t entry,
                                       int unsigned sym, ref longint e_acc, ref longint d_acc,
                                       ref longint c_acc_re[36], ref longint c_acc_im[36]);
    int           lo = 12 * entry.prb_first;
    int           pc = entry.prb_count;
    int           hi = lo + 12 * pc;
    longint       ref_re                    [MAX_LAYERS] [MAX_ANT];
    longint       ref_im                    [MAX_LAYERS] [MAX_ANT];
    longint       s1_re                     [MAX_LAYERS] [MAX_ANT];
    longint       s1_im                     [MAX_LAYERS] [MAX_ANT];
    longint       s2                        [MAX_LAYERS];
    bit           part                      [MAX_LAYERS];
    int           parts = 0;
    longint       e_port = 0;
    longint       e_free = 0;
    longint       c_port_re                 [        36];
    longint       c_port_im                 [        36];
    longint       c_free_re                 [        36];
    longint       c_free_im                 [        36];
    int           with_lanes = 0;
    int           free_res = 0;
    int           b = 0;
    int           sh;
    longint       m8_re                     [MAX_LAYERS] [MAX_ANT];
    longint       m8_im                     [MAX_LAYERS] [MAX_ANT];
    longint       terms_q                   [         $];
    int           terms_e                   [         $];
    int           emax = -1000;
    longint       total = 0;
    longint       noise_mant = 0;
    int           noise_exp = 0;
    int           mode = SOLVE_MRC;
    tb_solve_in_t in;
    tb_solution_t sol;
    tb_weights_t  result;

    // Reference of each layer from the estimates at its pilots in the segment
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      part[l] = 1'b0;
      s2[l]   = 0;
      for (int a = 0; a < int'(MAX_ANT); a++) begin
        ref_re[l][a] = 0;
        ref_im[l][a] = 0;
        s1_re[l][a]  = 0;
        s1_im[l][a]  = 0;
      end
    end
    for (int l = 0; l < entry.layers; l++) begin
      tb_user     user = slot.users[entry.user[l]];
      tb_port_est est = port_est(model, slot, entry.user[l], entry.port[l], sym);
      longint     sh_re                                                          [MAX_ANT];
      longint     sh_im                                                          [MAX_ANT];
      int         count = 0;
      if (mode < solve_mode(user.rx_mode)) mode = solve_mode(user.rx_mode);
      if (user.absent) continue;
      foreach (sh_re[a]) begin
        sh_re[a] = 0;
        sh_im[a] = 0;
      end
      for (int k = 0; k < int'(user.pilot_count); k++) begin
        int sc = int'(user.first_pilot_sc() + k * user.comb_factor());
        if (sc < lo || sc >= hi) continue;
        count++;
        for (int a = 0; a < int'(num_antennas); a++) begin
          sh_re[a] += est.values[est.applicable[k]][a].re;
          sh_im[a] += est.values[est.applicable[k]][a].im;
        end
      end
      if (count == 0) continue;
      part[l] = 1'b1;
      parts++;
      for (int a = 0; a < int'(num_antennas); a++) begin
        ref_re[l][a] = sat(rnd(sh_re[a] * recip_n(count), 22), 16);
        ref_im[l][a] = sat(rnd(sh_im[a] * recip_n(count), 22), 16);
      end

      // Sums of the channel estimates of the layer
      foreach (est.ests[i]) begin
        if (int'(est.ests[i].sc) < lo || int'(est.ests[i].sc) >= hi) continue;
        for (int a = 0; a < int'(num_antennas); a++) begin
          longint hr = est.ests[i].h[a].re;
          longint hi_part = est.ests[i].h[a].im;
          s1_re[l][a] += hr;
          s1_im[l][a] += hi_part;
          s2[l] += hr * hr + hi_part * hi_part;
        end
      end
    end

    foreach (c_port_re[k]) begin
      c_port_re[k] = 0;
      c_port_im[k] = 0;
      c_free_re[k] = 0;
      c_free_im[k] = 0;
    end

    // Residual of every RE of the segment, once, whatever users its lanes belong to
    for (int sc = lo; sc < hi; sc++) begin
      longint r_re         [MAX_ANT];
      longint r_im         [MAX_ANT];
      bit     lanes = 1'b0;
      for (int a = 0; a < int'(num_antennas); a++) begin
        r_re[a] = slot.rx[sym][sc*MAX_ANT+a].re;
        r_im[a] = slot.rx[sym][sc*MAX_ANT+a].im;
      end
      if (int'(sym) == slot.erased_sym && sc == slot.erased_sc) begin
        r_re[0] = 0;
        r_im[0] = 0;
      end
      for (int l = 0; l < entry.layers; l++) begin
        tb_user      user = slot.users[entry.user[l]];
        int          k = user.pilot_at(sc);
        int unsigned rel = slot.pilot_index(sym) - slot.first_pilot_index(user);
        cplx16_t     pilot;
        longint      c;
        longint      s;
        if (k < 0 || !part[l]) continue;
        lanes = 1'b1;
        pilot = model.full_pilot(user.pilots[rel][k], (user.shift(entry.port[l]) * k) % 8);

        // Put the port's ramp back on the reference at this subcarrier
        model.ramp_cs(model.ramp_angle(user.phase_step[entry.port[l]], sc), c, s);
        for (int a = 0; a < int'(num_antennas); a++) begin
          longint fr = sat((ref_re[l][a] * c - ref_im[l][a] * s + 16384) >>> 15, 16);
          longint fi = sat((ref_im[l][a] * c + ref_re[l][a] * s + 16384) >>> 15, 16);
          r_re[a] -= rnd(fr * pilot.re - fi * pilot.im, 15);
          r_im[a] -= rnd(fr * pilot.im + fi * pilot.re, 15);
        end
      end
      for (int a = 0; a < int'(num_antennas); a++) begin
        if (lanes) e_port += r_re[a] * r_re[a] + r_im[a] * r_im[a];
        else e_free += r_re[a] * r_re[a] + r_im[a] * r_im[a];
      end
      if (lanes) with_lanes++;
      else free_res++;

      // Add the residual's outer product to the covariance sums
      for (int i = 0; i < int'(num_antennas); i++) begin
        for (int j = i; j < int'(num_antennas); j++) begin
          int     k = cov_index(i, j);
          longint pr = r_re[i] * r_re[j] + r_im[i] * r_im[j];
          longint pi = r_im[i] * r_re[j] - r_re[i] * r_im[j];
          if (lanes) begin
            c_port_re[k] += pr;
            c_port_im[k] += pi;
          end else begin
            c_free_re[k] += pr;
            c_free_im[k] += pi;
          end
        end
      end
    end

    // Restart the slot sums at the segment's first pilot symbol
    if (is_first_pilot(slot, entry, sym)) begin
      e_acc = 0;
      d_acc = 0;
      foreach (c_acc_re[k]) begin
        c_acc_re[k] = 0;
        c_acc_im[k] = 0;
      end
    end
    if (with_lanes > parts) begin
      e_acc += e_port + e_free;
      d_acc += with_lanes - parts + free_res;
    end else begin
      e_acc += e_free;
      d_acc += free_res;
    end
    foreach (c_acc_re[k]) begin
      c_acc_re[k] += c_free_re[k] + ((with_lanes > parts) ? c_port_re[k] : 0);
      c_acc_im[k] += c_free_im[k] + ((with_lanes > parts) ? c_port_im[k] : 0);
    end

    // Mean channel of the layers that take part
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      for (int a = 0; a < int'(num_antennas); a++) begin
        m8_re[l][a] = rnd(s1_re[l][a] * 5592405, 17 + pc);
        m8_im[l][a] = rnd(s1_im[l][a] * 5592405, 17 + pc);
        if (!part[l]) continue;
        if (bitlen(abs64(m8_re[l][a])) > b) b = bitlen(abs64(m8_re[l][a]));
        if (bitlen(abs64(m8_im[l][a])) > b) b = bitlen(abs64(m8_im[l][a]));
      end
    end
    sh = b - 15;
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      in.valid[l] = l < entry.layers;
      for (int a = 0; a < int'(MAX_ANT); a++) begin
        bit used = b != 0 && part[l] && a < int'(num_antennas);
        in.h_re[l][a] = used ? sat(rnd(m8_re[l][a], sh), 16) : 0;
        in.h_im[l][a] = used ? sat(rnd(m8_im[l][a], sh), 16) : 0;
      end
    end
    in.h_exp = (b == 0) ? -23 : sh - 23;

    // Noise: mean residual power and the spread of every layer that takes part
    if (d_acc > 0) begin
      longint m;
      int e;
      f24(e_acc, m, e);
      terms_q.push_back(m * recip_n(d_acc));
      terms_e.push_back(e - 22);
    end
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      longint spread = 12 * pc * s2[l];
      longint m;
      int e;
      if (!part[l]) continue;
      for (int a = 0; a < int'(num_antennas); a++)
      spread -= s1_re[l][a] * s1_re[l][a] + s1_im[l][a] * s1_im[l][a];
      f24(spread, m, e);
      terms_q.push_back(m * 7456540);
      terms_e.push_back(e - 28 - 2 * pc);
    end
    foreach (terms_q[t]) if (terms_q[t] > 0 && terms_e[t] > emax) emax = terms_e[t];
    foreach (terms_q[t]) begin
      if (terms_q[t] > 0 && emax - terms_e[t] <= 63) total += rnd(terms_q[t], emax - terms_e[t]);
    end
    if (total > 0) begin
      int shift = bitlen(total) - 16;
      noise_mant = rnd(total, shift);
      if (noise_mant == 65536) begin
        noise_mant = 32768;
        shift++;
      end
      noise_exp = emax + shift - 30 - log2_antennas;
      if (noise_exp > 63) noise_exp = 63;
      if (noise_exp < -64) noise_exp = -64;
    end

    // Covariance mantissas with one shift taken from the slot sums
    foreach (in.cov_re[k]) begin
      in.cov_re[k] = 0;
      in.cov_im[k] = 0;
    end
    in.cov_exp = 0;
    if (TCE_CFG.en_irc) begin
      longint recip = recip_n(d_acc);
      int     top = 0;
      int     cov_shift;
      foreach (c_acc_re[k]) begin
        if (bitlen(abs64(c_acc_re[k])) > top) top = bitlen(abs64(c_acc_re[k]));
        if (bitlen(abs64(c_acc_im[k])) > top) top = bitlen(abs64(c_acc_im[k]));
      end
      cov_shift = top + bitlen(recip) - 23;
      if (cov_shift < 0) cov_shift = 0;
      if (top > 0) begin
        foreach (c_acc_re[k]) begin
          in.cov_re[k] = rnd(c_acc_re[k] * recip, cov_shift);
          in.cov_im[k] = rnd(c_acc_im[k] * recip, cov_shift);
        end
        in.cov_exp = cov_shift - 52;
      end
    end

    // Joint solve in the strongest mode of the segment's users
    in.noise_mant = noise_mant;
    in.noise_exp  = noise_exp;
    in.mode       = mode;
    sol           = solver.solve_segment(in);

    // Note the solver cases of the release EVM runs
    if (mode == SOLVE_IRC && !sol.fallback) begin
      bit zero_cov = 1'b1;
      foreach (in.cov_re[k]) if (in.cov_re[k] != 0 || in.cov_im[k] != 0) zero_cov = 1'b0;
      if (zero_cov) zero_cov_solves++;
    end
    for (int l = 0; l < entry.layers; l++) begin
      for (int m = 0; m < entry.layers; m++) begin
        if (sol.w_exp[l] - sol.w_exp[m] > widest_exp_gap)
          widest_exp_gap = sol.w_exp[l] - sol.w_exp[m];
      end
    end
    if (mode != SOLVE_MRC && sol.candidate >= 0) solved_by[sol.candidate]++;
    if (mode != SOLVE_MRC && sol.candidate > 0 && solver.pivot_ratio_of[0] > pass0_fail_ratio)
      pass0_fail_ratio = solver.pivot_ratio_of[0];
    if (mode != SOLVE_MRC && sol.candidate == 1 && solver.pivot_ratio_of[1] < pass1_pass_ratio)
      pass1_pass_ratio = solver.pivot_ratio_of[1];
    result.sym       = sym;
    result.w_re      = sol.w_re;
    result.w_im      = sol.w_im;
    result.w_exp     = sol.w_exp;
    result.nv_mant   = sol.nv_mant;
    result.nv_exp    = sol.nv_exp;
    result.fallback  = sol.fallback;
    result.fell_back = sol.fell_back;
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      result.phase_step[l] = (l < entry.layers) ?
          16'(slot.users[entry.user[l]].phase_step[entry.port[l]]) : '0;
    end
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      for (int a = 0; a < int'(MAX_ANT); a++) begin
        result.h_re[l][a] = in.h_re[l][a];
        result.h_im[l][a] = in.h_im[l][a];
      end
    end
    result.h_exp = in.h_exp;

    // Flag a segment with a valid layer that took no part in the pass
    result.layer_fault = 1'b0;
    for (int l = 0; l < entry.layers; l++) if (!part[l]) result.layer_fault = 1'b1;
    return result;
  endfunction

  // Covariance entry of antennas i <= j in the segment record
  static function int cov_index(int i, int j);
    return 8 * i - i * (i - 1) / 2 + (j - i);
  endfunction

  // First pilot symbol of a segment, which restarts its slot sums
  function bit is_first_pilot(tb_slot slot, tb_segment_t entry, int unsigned sym);
    int pilots[$];
    segment_pilots(slot, entry, pilots);
    return pilots.size() > 0 && pilots[0] == int'(sym);
  endfunction

  // Solver mode of a user's receiver
  static function int solve_mode(int unsigned rx_mode);
    if (rx_mode == RX_MMSE_IRC && TCE_CFG.en_irc) return SOLVE_IRC;
    if (rx_mode == RX_MMSE || rx_mode == RX_MMSE_IRC) return SOLVE_MMSE;
    return SOLVE_MRC;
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

  // Segment of a PRB
  static function int segment_of(ref tb_segment_t segs[$], input int prb);
    foreach (segs[g]) begin
      if (prb >= segs[g].prb_first && prb < segs[g].prb_first + segs[g].prb_count) return g;
    end
    return -1;
  endfunction

  // Exact output lanes of one user's data symbol, subcarrier-major then layer
  function void equalize(tb_slot slot, tb_user user, ref tb_segment_t segs[$],
                         ref tb_weights_t weights[int][int], input int unsigned sym,
                         input int unsigned received, ref tb_lane_t out[$]);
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
      int g = segment_of(segs, sc / 12);
      tb_weights_t w0 = weights[g][t0];
      tb_weights_t w1 = weights[g][t1];
      for (int p = 0; p < int'(user.layers); p++) begin
        int l = -1;
        longint acc_re = 0;
        longint acc_im = 0;
        int w_exp;
        int nv_exp;
        longint nv;
        longint z_re;
        longint z_im;
        longint c;
        longint s;
        tb_lane_t lane;
        for (int k = 0; k < segs[g].layers; k++)
        if (segs[g].user[k] == int'(user.index) && segs[g].port[k] == p) l = k;
        if (l < 0) continue;
        for (int ant = 0; ant < int'(num_antennas); ant++) begin
          longint  wr = blend(w0.w_re[l][ant], w0.w_exp[l], w1.w_re[l][ant], w1.w_exp[l], a, w_exp);
          longint  wi = blend(w0.w_im[l][ant], w0.w_exp[l], w1.w_im[l][ant], w1.w_exp[l], a, w_exp);
          cplx16_t y = slot.rx[sym][sc*MAX_ANT+ant];
          acc_re += wr * y.re - wi * y.im;
          acc_im += wr * y.im + wi * y.re;
        end
        nv   = blend(w0.nv_mant[l], w0.nv_exp[l], w1.nv_mant[l], w1.nv_exp[l], a, nv_exp);
        z_re = sat(rnd(acc_re, 2 - w_exp), 18);
        z_im = sat(rnd(acc_im, 2 - w_exp), 18);
        tb_model::ramp_cs(tb_model::ramp_angle(w0.phase_step[l], sc), c, s);
        lane.sc = sc;
        lane.layer = segs[g].port[l];
        lane.value.re = 16'(sat((z_re * c + z_im * s + 16384) >>> 15, 16));
        lane.value.im = 16'(sat((z_im * c - z_re * s + 16384) >>> 15, 16));
        lane.noise = noise_code(nv, nv_exp);
        lane.fallback = w0.fallback || w1.fallback;
        lane.missing = w0.layer_fault || w1.layer_fault;
        out.push_back(lane);
      end
    end
  endfunction
endclass
