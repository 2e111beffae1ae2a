// Transaction-level reference model

// One expected channel estimate
typedef struct {
  int unsigned user;
  int unsigned port;
  int unsigned pidx;
  int unsigned sym;
  int unsigned sc;
  bit          first;
  bit          last;
  cplx16_t     h[MAX_ANT];
  int          cls;
  bit          optional;
} tb_est_t;

// One expected output beat
typedef struct {
  int unsigned slot;
  int unsigned user;
  int unsigned sym;
  int unsigned first_sc;
  int unsigned lanes;
  bit          last;
  cplx_t       ideal[LANES];
  cplx16_t     exact[LANES];
  logic [7:0]  noise[LANES];
  bit          fallback;
  bit          missing;
} tb_beat_t;

// Position classes of an estimate
// Layers a PRB may carry in this release (doc/interface.rst, validation)
localparam int unsigned LAYER_SUPPORT = TCE_CFG.num_layers;

localparam int EST_AT_PILOT = 0;
localparam int EST_INTERP = 1;
localparam int EST_EXTRAP = 2;

typedef class tb_fsmooth_model;

class tb_model;
  bit                    have_previous;
  int unsigned           previous_slot;
  int unsigned           num_antennas;

  // Receivers and estimators of this release
  bit                    irc_support    = 1'b1;
  logic            [7:0] est_support    = 8'b0001_1111;
  tb_fsmooth_model       fsmooth;

  // Estimator choice and the estimators besides linear interpolation
  tb_est                 est;

  function new();
    num_antennas = TCE_CFG.num_antennas;
    fsmooth      = new();
    est          = new();
  endfunction

  function void forget_previous();
    have_previous = 1'b0;
  endfunction

  // ------------------------------------------------------------------
  // Validation
  // ------------------------------------------------------------------
  static function bit orthogonal(int unsigned a, int unsigned b);
    return (a % 2) == (b % 2) && a != b;
  endfunction

  function int unsigned count_bits(logic [13:0] mask);
    int unsigned count = 0;
    foreach (mask[i]) if (mask[i]) count++;
    return count;
  endfunction

  // Decide the job and each user, as the job unit must
  function void validate(tb_slot slot);
    int unsigned store_used = 0;
    slot.job_valid  = 1'b1;
    slot.job_reject = 0;
    if (slot.num_users_field == 0 || slot.num_users_field > TCE_CFG.max_users) slot.job_reject = 1;
    else if (slot.carrier_prb == 0 || slot.carrier_prb > TCE_CFG.max_prb) slot.job_reject = 2;
    else if (slot.pilot_mask == 0 || count_bits(slot.pilot_mask) > MAX_PILOT_SYMS)
      slot.job_reject = 3;
    else if (have_previous && ((slot.slot - previous_slot) % 256 < 1 ||
                               (slot.slot - previous_slot) % 256 > 127))
      slot.job_reject = 4;
    else if (first_pilot(slot.pilot_mask) + 2 > TCE_CFG.ring_symbols) slot.job_reject = 6;
    if (slot.job_reject != 0) begin
      slot.job_valid = 1'b0;
      foreach (slot.users[u]) slot.users[u].accepted = 1'b0;
      return;
    end
    have_previous = 1'b1;
    previous_slot = slot.slot;
    slot.causal_used = slot.causal || ring_need(slot.pilot_mask) > TCE_CFG.ring_symbols;

    foreach (slot.users[u]) begin
      tb_user user = slot.users[u];
      user.reject      = check_own(slot, user);
      user.pilot_count = 0;
      user.pilot_base  = 0;
      if (user.reject == REJ_NONE) begin
        for (int k = 0; k < u; k++) begin
          if (!slot.users[k].accepted) continue;
          user.reject = check_pair(user, slot.users[k]);
          if (user.reject != REJ_NONE) break;
        end
      end
      if (user.reject == REJ_NONE) user.reject = check_load(slot, user, u);
      if (user.reject == REJ_NONE) user.reject = check_group(slot, user, u);
      if (user.reject == REJ_NONE) begin
        int unsigned count = pilot_count(user);
        if (store_used + count > PILOT_STORE_WORDS) user.reject = REJ_PILOT_COUNT;
        else begin
          user.pilot_count = count;
          user.pilot_base  = store_used;
          store_used += count;
        end
      end
      user.accepted = (user.reject == REJ_NONE) && (u < int'(slot.num_users_field));
      if (u >= int'(slot.num_users_field)) user.reject = REJ_NONE;
    end

    // Several ports on a comb group, of one user or of users that overlap
    foreach (slot.users[u]) begin
      tb_user user = slot.users[u];
      user.group_multi = user.accepted && user.layers > 1;
      foreach (slot.users[k]) begin
        tb_user other = slot.users[k];
        if (k == u || !user.accepted || !other.accepted) continue;
        if (other.comb == user.comb && other.comb_offset == user.comb_offset &&
            user.prb_start < other.prb_start + other.prb_count &&
            other.prb_start < user.prb_start + user.prb_count) begin
          user.group_multi = 1'b1;
        end
      end
    end
  endfunction

  // Ring symbols a job needs at its peak without causal interpolation
  // The data symbols before the first pilot, or those between the first and
  // the last, wait together with a pilot symbol and the arriving symbol
  function int unsigned ring_need(logic [13:0] mask);
    int first = -1;
    int last = -1;
    int gap;
    foreach (mask[s]) begin
      if (!mask[s]) continue;
      if (first < 0 || s < first) first = s;
      if (s > last) last = s;
    end
    if (first < 0) return 0;
    gap = last - first + 1 - int'(count_bits(mask));
    return ((first > gap) ? first : gap) + 2;
  endfunction

  function int unsigned first_pilot(logic [13:0] mask);
    for (int s = 0; s < 14; s++) if (mask[s]) return s;
    return 0;
  endfunction

  function int unsigned pilot_count(tb_user user);
    int unsigned d = user.comb_factor();
    int unsigned shift = (d == 8 && user.prb_start % 2 == 1) ? 4 : 0;
    int unsigned first = (user.comb_offset + d - shift) % d;
    return (12 * user.prb_count - first + d - 1) / d;
  endfunction

  function reject_e check_own(tb_slot slot, tb_user user);
    logic [13:0] in_range = '0;
    if (user.prb_count == 0) return REJ_ZERO_PRB;
    if (user.prb_start + user.prb_count > slot.carrier_prb) return REJ_PRB_RANGE;
    if (user.layers == 0 || user.layers > LAYER_SUPPORT) return REJ_LAYERS;
    if (user.sym_first > user.sym_last || user.sym_last > 13) return REJ_SYM_RANGE;
    if (user.comb == 3 || user.comb_offset >= user.comb_factor()) return REJ_UNSUPPORTED;
    if (user.rx_mode == 3 || (user.rx_mode == RX_MMSE_IRC && !(irc_support && TCE_CFG.en_irc))) begin
      return REJ_UNSUPPORTED;
    end
    if (user.est_policy > 7 || !est_support[user.est_policy]) return REJ_UNSUPPORTED;
    if (user.est_policy == EST_LMMSE && !TCE_CFG.en_lmmse) return REJ_UNSUPPORTED;
    for (int p = 0; p < int'(user.layers); p++) if (user.cshift[p] > 7) return REJ_UNSUPPORTED;
    for (int p = 0; p < int'(user.layers); p++) begin
      for (int q = p + 1; q < int'(user.layers); q++) begin
        if (user.cshift[p] == user.cshift[q] && user.cover_code[p] == user.cover_code[q])
          return REJ_PORT_COLLIDE;
      end
    end
    for (int p = 0; p < int'(user.layers); p++) begin
      for (int q = p + 1; q < int'(user.layers); q++) begin
        if (!orthogonal(user.shift(p), user.shift(q))) return REJ_NOT_ORTHO;
      end
    end
    for (int s = int'(user.sym_first); s <= int'(user.sym_last); s++)
    in_range[s] = slot.pilot_mask[s];
    if (in_range == 0) return REJ_NO_PILOT;
    return REJ_NONE;
  endfunction

  function reject_e check_pair(tb_user user, tb_user other);
    bit overlap = user.prb_start < other.prb_start + other.prb_count &&
                  other.prb_start < user.prb_start + user.prb_count;
    int unsigned dmin = (user.comb_factor() < other.comb_factor()) ? user.comb_factor() : other.comb_factor();
    bit meet = (user.comb_offset % dmin) == (other.comb_offset % dmin);
    bit group = user.comb == other.comb && user.comb_offset == other.comb_offset;
    if (!overlap) return REJ_NONE;
    if (user.sym_first != other.sym_first || user.sym_last != other.sym_last) return REJ_SYM_RANGE;
    if (meet && (!group || user.prb_start != other.prb_start || user.prb_count != other.prb_count)) begin
      return REJ_PORT_COLLIDE;
    end
    if (group) begin
      for (int p = 0; p < int'(user.layers); p++) begin
        for (int q = 0; q < int'(other.layers); q++) begin
          if (user.cshift[p] == other.cshift[q] && user.cover_code[p] == other.cover_code[q])
            return REJ_PORT_COLLIDE;
        end
      end
      for (int p = 0; p < int'(user.layers); p++) begin
        for (int q = 0; q < int'(other.layers); q++) begin
          if (!orthogonal(user.shift(p), other.shift(q))) return REJ_NOT_ORTHO;
        end
      end
    end
    return REJ_NONE;
  endfunction

  // Refuse a comb group of several ports under four pilots, which tce_ls cannot despread
  function reject_e check_group(tb_slot slot, tb_user user, int index);
    bit joins = 1'b0;
    if (pilot_count(user) >= 4) return REJ_NONE;
    for (int k = 0; k < index; k++) begin
      tb_user other = slot.users[k];
      if (!other.accepted || other.comb != user.comb || other.comb_offset != user.comb_offset) continue;
      if (user.prb_start < other.prb_start + other.prb_count &&
          other.prb_start < user.prb_start + user.prb_count)
        joins = 1'b1;
    end
    return (user.layers > 1 || joins) ? REJ_UNSUPPORTED : REJ_NONE;
  endfunction

  // Largest layer count on one PRB of a user, with the accepted users below it
  function reject_e check_load(tb_slot slot, tb_user user, int index);
    for (int prb = int'(user.prb_start); prb < int'(user.prb_start + user.prb_count); prb++) begin
      int unsigned load = user.layers;
      for (int k = 0; k < index; k++) begin
        tb_user other = slot.users[k];
        if (other.accepted && other.covers(12 * prb)) load += other.layers;
      end
      if (load > LAYER_SUPPORT) return REJ_LAYERS;
    end
    return REJ_NONE;
  endfunction

  // Whether user v precedes user u in the ownership order of shared REs
  static function bit precedes(tb_user v, tb_user u);
    if (v.prb_start != u.prb_start) return v.prb_start < u.prb_start;
    if (v.prb_count != u.prb_count) return v.prb_count > u.prb_count;
    return v.index < u.index;
  endfunction

  // First PRB that a user owns, or its end when it owns none
  function int unsigned own_first(tb_slot slot, tb_user user);
    int unsigned first = user.prb_start;
    int unsigned last = user.prb_start + user.prb_count;
    foreach (slot.users[v]) begin
      tb_user other = slot.users[v];
      int unsigned other_end = other.prb_start + other.prb_count;
      if (other == user || !other.accepted || !precedes(other, user)) continue;
      if (other_end > first) first = other_end;
    end
    return (first < last) ? first : last;
  endfunction

  // ------------------------------------------------------------------
  // Fixed-point helpers of the team rounding rule
  // ------------------------------------------------------------------
  static function longint rnd(longint value, int bits);
    if (bits <= 0) return value <<< (-bits);
    return (value + (longint'(1) <<< (bits - 1))) >>> bits;
  endfunction

  static function logic signed [15:0] sat16(longint value);
    if (value > 32767) return 16'sd32767;
    if (value < -32768) return -16'sd32768;
    return 16'(value);
  endfunction

  static function cplx16_t code16(int unsigned m);
    cplx16_t value;
    case (m % 8)
      0: begin
        value.re = 32767;
        value.im = 0;
      end
      1: begin
        value.re = 23170;
        value.im = 23170;
      end
      2: begin
        value.re = 0;
        value.im = 32767;
      end
      3: begin
        value.re = -23170;
        value.im = 23170;
      end
      4: begin
        value.re = -32767;
        value.im = 0;
      end
      5: begin
        value.re = -23170;
        value.im = -23170;
      end
      6: begin
        value.re = 0;
        value.im = -32767;
      end
      default: begin
        value.re = 23170;
        value.im = -23170;
      end
    endcase
    return value;
  endfunction

  // Cosine and sine of a ramp angle from the quarter-wave table
  static function int quarter_sine(int j);
    return int'($floor(32767.0 * $sin(2.0 * 3.14159265358979323846 * real'(j) / 1024.0) + 0.5));
  endfunction

  static function void ramp_cs(int theta, output longint c, output longint s);
    int index = (((theta & 16'hFFFF) + 32) >> 6) & 1023;
    int rest = index & 255;
    case (index >> 8)
      0: begin
        c = quarter_sine(256 - rest);
        s = quarter_sine(rest);
      end
      1: begin
        c = -quarter_sine(rest);
        s = quarter_sine(256 - rest);
      end
      2: begin
        c = -quarter_sine(256 - rest);
        s = -quarter_sine(rest);
      end
      default: begin
        c = quarter_sine(rest);
        s = -quarter_sine(256 - rest);
      end
    endcase
  endfunction

  // Angle of a port's ramp at a carrier subcarrier
  static function int ramp_angle(int step, int unsigned sc);
    return (step * int'(sc)) & 16'hFFFF;
  endfunction

  // Rotate an estimate back by its port's ramp
  static function cplx16_t ramp_remove(cplx16_t h, int step, int unsigned sc);
    longint  c;
    longint  s;
    cplx16_t out;
    ramp_cs(ramp_angle(step, sc), c, s);
    out.re = sat16((longint'(h.re) * c + longint'(h.im) * s + 16384) >>> 15);
    out.im = sat16((longint'(h.im) * c - longint'(h.re) * s + 16384) >>> 15);
    return out;
  endfunction

  // Rotate a pilot value forward by a ramp
  static function cplx16_t ramp_apply(cplx16_t v, int step, int unsigned sc);
    longint  c;
    longint  s;
    cplx16_t out;
    ramp_cs(ramp_angle(step, sc), c, s);
    out.re = sat16((longint'(v.re) * c - longint'(v.im) * s + 16384) >>> 15);
    out.im = sat16((longint'(v.im) * c + longint'(v.re) * s + 16384) >>> 15);
    return out;
  endfunction

  // Lowest accepted user of a user's comb group, whose ramp comes off before despreading
  static function tb_user first_user(tb_slot slot, tb_user user);
    foreach (slot.users[u]) begin
      tb_user other = slot.users[u];
      if (!other.accepted) continue;
      if (other.comb != user.comb || other.comb_offset != user.comb_offset) continue;
      if (other.prb_start != user.prb_start || other.prb_count != user.prb_count) continue;
      return other;
    end
    return user;
  endfunction

  // Ramp of a user relative to the first user of its group, wrapped to 16 bits signed
  static function int relative_step(tb_slot slot, tb_user user);
    logic signed [15:0] g = 16'(user.phase_step[0] - first_user(slot, user).phase_step[0]);
    return int'(g);
  endfunction

  static function int unsigned recip(int unsigned n);
    return (2 * 65536 / n + 1) / 2;
  endfunction

  // Linear interpolation of one component
  static function logic signed [15:0] interp16(logic signed [15:0] h0, logic signed [15:0] h1,
                                               int p0, int p1, int sc);
    longint t = sc - p0;
    longint f = t * longint'(recip(p1 - p0));
    longint d = longint'(h1) - longint'(h0);
    longint r = (d * f + 32768) >>> 16;
    return sat16(longint'(h0) + r);
  endfunction

  // ------------------------------------------------------------------
  // LS estimates of one port in one pass
  // ------------------------------------------------------------------

  // Conjugate product and code removal of one sample, exact
  static function void code_product(cplx16_t y, cplx16_t p, int unsigned m, output longint qr,
                                    output longint qi);
    cplx16_t w = code16(m);
    longint  zr = sat16(rnd(longint'(y.re) * p.re + longint'(y.im) * p.im, 15));
    longint  zi = sat16(rnd(longint'(y.im) * p.re - longint'(y.re) * p.im, 15));
    qr = zr * w.re + zi * w.im;
    qi = zi * w.re - zr * w.im;
  endfunction

  // LS estimate of one sample, rounded
  static function cplx16_t ls_single(cplx16_t y, cplx16_t p, int unsigned m);
    longint  qr;
    longint  qi;
    cplx16_t h;
    code_product(y, p, m, qr, qi);
    h.re = sat16(rnd(qr, 15));
    h.im = sat16(rnd(qi, 15));
    return h;
  endfunction

  // Full pilot value of a port at a pilot index
  static function cplx16_t full_pilot(cplx16_t p, int unsigned m);
    cplx16_t w = code16(m);
    cplx16_t value;
    value.re = sat16(rnd(longint'(p.re) * w.re - longint'(p.im) * w.im, 15));
    value.im = sat16(rnd(longint'(p.re) * w.im + longint'(p.im) * w.re, 15));
    return value;
  endfunction

  // Positions and values of the estimates without the ramp removed, and the
  // estimate that applies at each pilot
  function void ls_port(tb_slot slot, tb_user user, int unsigned port, int unsigned sym,
                        ref int positions[$], ref cplx16_t values[$][MAX_ANT],
                        ref int applicable[$], input bit estimation = 1'b1);
    int unsigned d = user.comb_factor();
    int unsigned f = user.first_pilot_sc();
    int unsigned rel = slot.pilot_index(sym) - slot.first_pilot_index(user);
    int          count = int'(user.pilot_count);
    int          lead_step = estimation ? first_user(slot, user).phase_step[0] : 0;
    longint      qr                                                         [$][MAX_ANT];
    longint      qi                                                         [$][MAX_ANT];
    positions.delete();
    values.delete();
    applicable.delete();
    for (int k = 0; k < count; k++) begin
      longint  row_re[MAX_ANT];
      longint  row_im[MAX_ANT];
      cplx16_t pilot = (lead_step == 0) ? user.pilots[rel][k] :
          ramp_apply(user.pilots[rel][k], lead_step, f + k * d);
      for (int ant = 0; ant < int'(MAX_ANT); ant++) begin
        cplx16_t y = (ant < int'(num_antennas)) ? slot.rx[sym][(f+k*d)*MAX_ANT+ant] : '0;
        if (estimation && ant == 0 && int'(sym) == slot.erased_sym && int'(f + k * d) == slot.erased_sc)
          y = '0;
        code_product(y, pilot, (user.shift(port) * k) % 8, row_re[ant], row_im[ant]);
      end
      qr.push_back(row_re);
      qi.push_back(row_im);
    end
    if (!user.group_multi) begin
      for (int k = 0; k < count; k++) begin
        cplx16_t row[MAX_ANT];
        for (int ant = 0; ant < int'(MAX_ANT); ant++) begin
          row[ant].re = sat16(rnd(qr[k][ant], 15));
          row[ant].im = sat16(rnd(qi[k][ant], 15));
        end
        positions.push_back(int'(f + k * d));
        values.push_back(row);
        applicable.push_back(k);
      end
    end else begin
      int last = (count - 1) / 4;
      for (int b = 0; b <= last; b++) begin
        int      k0 = (b < last) ? 4 * b : count - 4;
        cplx16_t row                                 [MAX_ANT];
        for (int ant = 0; ant < int'(MAX_ANT); ant++) begin
          longint sr = 0;
          longint si = 0;
          for (int k = k0; k < k0 + 4; k++) begin
            sr += qr[k][ant];
            si += qi[k][ant];
          end
          row[ant].re = sat16(rnd(sr, 17));
          row[ant].im = sat16(rnd(si, 17));
        end
        positions.push_back(int'(f + k0 * d + 3 * d / 2));
        values.push_back(row);
      end
      for (int k = 0; k < count; k++) applicable.push_back((k < 4 * last) ? k / 4 : last);
    end
  endfunction

  // Estimates of the estimation pass: the first user's ramp came off the pilots, and the
  // relative ramp of another user of the group comes off after despreading
  function void ls_removed(tb_slot slot, tb_user user, int unsigned port, int unsigned sym,
                           ref int positions[$], ref cplx16_t values[$][MAX_ANT],
                           ref int applicable[$]);
    int g = relative_step(slot, user);
    ls_port(slot, user, port, sym, positions, values, applicable);
    if (g == 0) return;
    foreach (values[i]) begin
      for (int ant = 0; ant < int'(MAX_ANT); ant++) begin
        values[i][ant] = ramp_remove(values[i][ant], g, positions[i]);
      end
    end
  endfunction

  // ------------------------------------------------------------------
  // Estimate stream of one port and pilot symbol
  // ------------------------------------------------------------------
  function void predict_estimates(tb_slot slot, tb_user user, int unsigned port, int unsigned sym,
                                  ref tb_est_t out[$]);
    int unsigned a = user.first_sc();
    int unsigned b = user.end_sc() - 1;
    int unsigned pidx = slot.pilot_index(sym);
    int          positions                    [$];
    cplx16_t     ls                           [$] [MAX_ANT];
    int          applicable                   [$];
    int          kind;
    if (est.dft_smoothed(this, slot, user, sym)) begin
      fsmooth.predict(slot, user, port, sym, out);
      return;
    end
    ls_removed(slot, user, port, sym, positions, ls, applicable);

    // Shape the LS estimates by the user's estimator
    kind = est.estimator_of(this, slot, user, sym);
    if (kind == EST_AVERAGING) est.average(positions, ls);
    if (kind == EST_LMMSE) begin
      est.lmmse(this, slot, user, sym, positions, ls, out);
      return;
    end
    for (int sc = int'(a); sc <= int'(b); sc++) begin
      tb_est_t est;
      int i1;
      est.user  = user.index;
      est.port  = port;
      est.pidx  = pidx;
      est.sym   = sym;
      est.sc    = sc;
      est.first = (sc == int'(a));
      est.last  = (sc == int'(b));
      if (positions.size() == 1) begin
        est.h   = ls[0];
        est.cls = (sc == positions[0]) ? EST_AT_PILOT : EST_EXTRAP;
      end else begin
        // Pick the pair that the unit uses for this subcarrier
        i1 = 1;
        while (i1 < positions.size() - 1 && sc >= positions[i1]) i1++;
        for (int ant = 0; ant < int'(MAX_ANT); ant++) begin
          est.h[ant].re =
              interp16(ls[i1-1][ant].re, ls[i1][ant].re, positions[i1-1], positions[i1], sc);
          est.h[ant].im =
              interp16(ls[i1-1][ant].im, ls[i1][ant].im, positions[i1-1], positions[i1], sc);
        end
        if (sc == positions[i1-1] || sc == positions[i1]) est.cls = EST_AT_PILOT;
        else if (sc < positions[0] || sc > positions[positions.size()-1]) est.cls = EST_EXTRAP;
        else est.cls = EST_INTERP;
      end
      out.push_back(est);
    end
  endfunction

  // Pilot symbols and coefficient of the time interpolation
  static function void choose_pilots(logic [13:0] mask, bit causal, int unsigned t, output int t0,
                                     output int t1, output real coef);
    int below = -1;
    int above = -1;
    int lowest = -1;
    for (int s = 0; s < 14; s++) begin
      if (!mask[s]) continue;
      if (lowest < 0) lowest = s;
      if (s < int'(t)) below = s;
      if (s > int'(t) && above < 0) above = s;
    end
    coef = 0.0;
    if (causal) begin
      t0 = (below >= 0) ? below : lowest;
      t1 = t0;
    end else if (below >= 0 && above >= 0) begin
      t0   = below;
      t1   = above;
      coef = real'(int'(t) - t0) * real'(recip(t1 - t0)) / 65536.0;
    end else if (below < 0) begin
      t0 = lowest;
      t1 = t0;
    end else begin
      t0 = below;
      t1 = t0;
    end
  endfunction
endclass
