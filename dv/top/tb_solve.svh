// Bit-accurate MMSE-IRC solver of one segment

typedef logic signed [127:0] wide_t;

// Solver modes, strongest last
localparam int SOLVE_MRC = 0;
localparam int SOLVE_MMSE = 1;
localparam int SOLVE_IRC = 2;

// Inputs of one segment record
typedef struct {
  longint h_re[MAX_LAYERS][MAX_ANT];
  longint h_im[MAX_LAYERS][MAX_ANT];
  int     h_exp;
  bit     valid[MAX_LAYERS];
  longint noise_mant;
  int     noise_exp;
  longint cov_re[36];
  longint cov_im[36];
  int     cov_exp;
  int     mode;
} tb_solve_in_t;

// Weights, noise and fallback of one segment
typedef struct {
  logic signed [15:0] w_re[MAX_LAYERS][MAX_ANT];
  logic signed [15:0] w_im[MAX_LAYERS][MAX_ANT];
  int                 w_exp;
  int                 nv_mant[MAX_LAYERS];
  int                 nv_exp[MAX_LAYERS];
  bit                 fallback;
  bit                 fell_back[MAX_LAYERS];
  int                 candidate;
} tb_solution_t;

class tb_solver;
  int unsigned na;
  wide_t       seed_table[64];

  function new();
    na = TCE_CFG.num_antennas;
    for (int i = 16; i < 64; i++) seed_table[i] = isqrt((wide_t'(1) <<< 51) / wide_t'(2 * i + 1));
  endfunction

  // ------------------------------------------------------------------
  // Integer helpers
  // ------------------------------------------------------------------
  static function wide_t isqrt(wide_t value);
    wide_t root = wide_t'(longint'($floor($sqrt(real'(value)))));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  static function wide_t rnd(wide_t value, int bits);
    if (bits <= 0) return value <<< (-bits);
    if (bits > 126) bits = 126;
    return (value + (wide_t'(1) <<< (bits - 1))) >>> bits;
  endfunction

  static function int bitlen(wide_t value);
    int length = 0;
    for (int i = 0; i < 127; i++) if (value[i]) length = i + 1;
    return value < 0 ? 127 : length;
  endfunction

  static function wide_t sat(wide_t value, int width);
    wide_t high = (wide_t'(1) <<< (width - 1)) - 1;
    wide_t low = -(wide_t'(1) <<< (width - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  static function wide_t mag(wide_t value);
    return value < 0 ? -value : value;
  endfunction

  static function wide_t max_of(wide_t a, wide_t b);
    return a > b ? a : b;
  endfunction

  // Reciprocal square root of a pivot, 1 / sqrt(d) close to y 2^(-23-h)
  function void rsq(wide_t d, output wide_t y, output int h);
    int    b = bitlen(d);
    int    e = ((b - 1) % 2 == 0) ? b - 1 : b - 2;
    wide_t x;
    h = e / 2;
    x = rnd(d, e - 22);
    if (x > (wide_t'(1) <<< 24) - 1) x = (wide_t'(1) <<< 24) - 1;
    y = seed_table[int'(x>>>18)];
    for (int step = 0; step < 2; step++) begin
      wide_t s = rnd(y * y, 23);
      wide_t q = rnd(x * s, 22);
      wide_t t = 3 * (wide_t'(1) <<< 23) - q;
      y = rnd(y * t, 24);
      if (y < 0) y = 0;
      if (y > (wide_t'(1) <<< 24) - 1) y = (wide_t'(1) <<< 24) - 1;
    end
  endfunction

  // ------------------------------------------------------------------
  // Cholesky factor in Q.22 of a Hermitian matrix in Q.44, 0 when a pivot fails
  // ------------------------------------------------------------------
  function bit factor(int n, ref wide_t mr[8][8], ref wide_t mi[8][8], ref wide_t lr[8][8],
                      ref wide_t li[8][8], ref wide_t y[8], ref int h[8]);
    for (int i = 0; i < 8; i++) begin
      for (int j = 0; j < 8; j++) begin
        lr[i][j] = 0;
        li[i][j] = 0;
      end
    end
    for (int j = 0; j < n; j++) begin
      wide_t pr[8];
      wide_t pi[8];
      wide_t d;
      for (int i = j; i < n; i++) begin
        pr[i] = mr[i][j];
        pi[i] = mi[i][j];
        for (int k = 0; k < j; k++) begin
          pr[i] -= lr[i][k] * lr[j][k] + li[i][k] * li[j][k];
          pi[i] -= li[i][k] * lr[j][k] - lr[i][k] * li[j][k];
        end
      end
      d = pr[j];
      if (d < (wide_t'(1) <<< 14) || (d <<< 14) < mr[j][j]) return 1'b0;
      rsq(d, y[j], h[j]);
      for (int i = j; i < n; i++) begin
        lr[i][j] = sat(rnd(pr[i] * y[j], 23 + h[j]), 24);
        li[i][j] = sat(rnd(pi[i] * y[j], 23 + h[j]), 24);
      end
    end
    return 1'b1;
  endfunction

  // Inverse of the factor in Q.16
  function void invert(int n, ref wide_t lr[8][8], ref wide_t li[8][8], ref wide_t y[8],
                       ref int h[8], ref wide_t kr[8][8], ref wide_t ki[8][8]);
    for (int i = 0; i < 8; i++) begin
      for (int j = 0; j < 8; j++) begin
        kr[i][j] = 0;
        ki[i][j] = 0;
      end
    end
    for (int i = 0; i < n; i++) kr[i][i] = sat(rnd(y[i], h[i] - 15), 32);
    for (int i = 1; i < n; i++) begin
      for (int j = 0; j < i; j++) begin
        wide_t nr = 0;
        wide_t ni = 0;
        for (int k = j; k < i; k++) begin
          nr += lr[i][k] * kr[k][j] - li[i][k] * ki[k][j];
          ni += lr[i][k] * ki[k][j] + li[i][k] * kr[k][j];
        end
        kr[i][j] = sat(rnd(-(nr * y[i]), 23 + h[i]), 32);
        ki[i][j] = sat(rnd(-(ni * y[i]), 23 + h[i]), 32);
      end
    end
  endfunction

  // ------------------------------------------------------------------
  // One candidate: pass 0 or 1 with its loading, or the MRC candidate (kind 2)
  // ------------------------------------------------------------------
  function bit candidate(int kind, tb_solve_in_t in, ref wide_t hn_re[MAX_ANT][MAX_LAYERS],
                         ref wide_t hn_im[MAX_ANT][MAX_LAYERS], input int eh, input wide_t nm,
                         input int ne, output tb_solution_t sol, output bit dead[MAX_LAYERS]);
    wide_t rr [8][8];
    wide_t ri [8][8];
    wide_t lr [8][8];
    wide_t li [8][8];
    wide_t kr [8][8];
    wide_t ki [8][8];
    wide_t y  [8];
    int    h  [8];
    int    er = 0;
    wide_t ar [8][8];
    wide_t ai [8][8];
    wide_t mr [8][8];
    wide_t mi [8][8];
    wide_t lmr[8][8];
    wide_t lmi[8][8];
    wide_t kmr[8][8];
    wide_t kmi[8][8];
    wide_t ym [8];
    int    hm [8];
    wide_t zr [8][8];
    wide_t zi [8][8];
    wide_t vr [8][8];
    wide_t vi [8][8];
    wide_t ur [8][8];
    wide_t ui [8][8];
    wide_t top;
    int    sa;
    int    ea;
    int    g;
    int    gp;
    int    q;
    int    km;
    int    em;
    int    sz;
    int    sv;
    int    eu;
    wide_t mu = 0;

    foreach (dead[l]) dead[l] = 1'b0;
    for (int i = 0; i < 8; i++) begin
      for (int j = 0; j < 8; j++) begin
        rr[i][j] = 0;
        ri[i][j] = 0;
        mr[i][j] = 0;
        mi[i][j] = 0;
      end
    end

    // Covariance inverse factor, or the identity of the MRC candidate
    if (kind == 2) begin
      for (int i = 0; i < 8; i++) begin
        for (int j = 0; j < 8; j++) begin
          kr[i][j] = (i == j) ? (wide_t'(1) <<< 16) : 0;
          ki[i][j] = 0;
        end
      end
    end else begin
      int    ef;
      wide_t load;
      wide_t largest = 0;
      int    kr_shift;
      if (in.mode == SOLVE_IRC) begin
        ef = in.cov_exp;
        for (int i = 0; i < int'(na); i++) begin
          for (int j = i; j < int'(na); j++) begin
            int k = 8 * i - i * (i - 1) / 2 + (j - i);
            if (i == j) begin
              rr[i][i] = in.cov_re[k] > 0 ? in.cov_re[k] : 0;
            end else begin
              rr[i][j] = in.cov_re[k];
              ri[i][j] = in.cov_im[k];
              rr[j][i] = in.cov_re[k];
              ri[j][i] = -in.cov_im[k];
            end
          end
        end
        load = rnd(nm, in.cov_exp - ne + ((kind == 0) ? 4 : -3));
        if (load > (wide_t'(1) <<< 40)) load = wide_t'(1) <<< 40;
      end else begin
        ef = ne;
        for (int i = 0; i < int'(na); i++) rr[i][i] = nm;
        load = (kind == 0) ? 0 : 8 * nm;
      end
      for (int i = 0; i < int'(na); i++) begin
        rr[i][i] += load;
        largest = max_of(largest, rr[i][i]);
      end
      q = bitlen(largest);
      if (q == 0) return 1'b0;
      kr_shift = (((ef + q) % 2) == 0) ? q - 44 : q - 43;
      for (int i = 0; i < int'(na); i++) begin
        for (int j = 0; j < int'(na); j++) begin
          rr[i][j] = sat(rnd(rr[i][j], kr_shift), 48);
          ri[i][j] = sat(rnd(ri[i][j], kr_shift), 48);
        end
      end
      er = ef + kr_shift + 44;
      if (!factor(na, rr, ri, lr, li, y, h)) return 1'b0;
      invert(na, lr, li, y, h, kr, ki);
    end

    // Whitened channel
    top = 0;
    for (int a = 0; a < int'(na); a++) begin
      for (int l = 0; l < int'(MAX_LAYERS); l++) begin
        ar[a][l] = 0;
        ai[a][l] = 0;
        for (int k = 0; k <= a; k++) begin
          ar[a][l] += kr[a][k] * hn_re[k][l] - ki[a][k] * hn_im[k][l];
          ai[a][l] += kr[a][k] * hn_im[k][l] + ki[a][k] * hn_re[k][l];
        end
        top = max_of(top, max_of(mag(ar[a][l]), mag(ai[a][l])));
      end
    end
    sa = bitlen(top) - 23;
    if (sa < 0) sa = 0;
    for (int a = 0; a < int'(na); a++) begin
      for (int l = 0; l < int'(MAX_LAYERS); l++) begin
        ar[a][l] = sat(rnd(ar[a][l], sa), 24);
        ai[a][l] = sat(rnd(ai[a][l], sa), 24);
      end
    end
    ea = sa - 16 + eh - er / 2;

    // Gram matrix plus identity, or its diagonal
    g  = 2 * ea;
    gp = (kind < 2 && g < -40) ? -40 : g;
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      for (int m = 0; m < int'(MAX_LAYERS); m++) begin
        wide_t gr = 0;
        wide_t gi = 0;
        for (int a = 0; a < int'(na); a++) begin
          gr += ar[a][l] * ar[a][m] + ai[a][l] * ai[a][m];
          gi += ar[a][l] * ai[a][m] - ai[a][l] * ar[a][m];
        end
        if (kind < 2 && g < -40) begin
          gr = rnd(gr, -40 - g);
          gi = rnd(gi, -40 - g);
        end
        if (kind == 2 && l != m) begin
          gr = 0;
          gi = 0;
        end
        mr[l][m] = gr <<< 16;
        mi[l][m] = gi <<< 16;
      end
      if (kind < 2) mr[l][l] += rnd(wide_t'(1) <<< 16, gp);
    end
    top = 0;
    for (int l = 0; l < int'(MAX_LAYERS); l++) if (in.valid[l]) top = max_of(top, mr[l][l]);
    q = bitlen(top);
    if (kind < 2 && q == 0) return 1'b0;
    km = (((gp + q) % 2) == 0) ? q - 44 : q - 43;
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      for (int m = 0; m < int'(MAX_LAYERS); m++) begin
        mr[l][m] = sat(rnd(mr[l][m], km), 48);
        mi[l][m] = sat(rnd(mi[l][m], km), 48);
      end
    end
    em = gp - 16 + km + 44;

    // Replace the rows of invalid and dead layers
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      if (kind == 2 && in.valid[l] && mr[l][l] < (wide_t'(1) <<< 14)) dead[l] = 1'b1;
      if (!in.valid[l] || dead[l]) begin
        for (int m = 0; m < int'(MAX_LAYERS); m++) begin
          mr[l][m] = 0;
          mi[l][m] = 0;
          mr[m][l] = 0;
          mi[m][l] = 0;
        end
        mr[l][l] = wide_t'(1) <<< 43;
      end
    end
    if (!factor(MAX_LAYERS, mr, mi, lmr, lmi, ym, hm) && kind < 2) return 1'b0;
    invert(MAX_LAYERS, lmr, lmi, ym, hm, kmr, kmi);

    // Weights
    top = 0;
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      for (int a = 0; a < int'(na); a++) begin
        zr[l][a] = 0;
        zi[l][a] = 0;
        for (int i = a; i < int'(na); i++) begin
          zr[l][a] += ar[i][l] * kr[i][a] + ai[i][l] * ki[i][a];
          zi[l][a] += ar[i][l] * ki[i][a] - ai[i][l] * kr[i][a];
        end
        top = max_of(top, max_of(mag(zr[l][a]), mag(zi[l][a])));
      end
    end
    sz = bitlen(top) - 23;
    if (sz < 0) sz = 0;
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      for (int a = 0; a < int'(na); a++) begin
        zr[l][a] = sat(rnd(zr[l][a], sz), 24);
        zi[l][a] = sat(rnd(zi[l][a], sz), 24);
      end
    end
    top = 0;
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      for (int a = 0; a < int'(na); a++) begin
        vr[l][a] = 0;
        vi[l][a] = 0;
        for (int k = 0; k <= l; k++) begin
          vr[l][a] += kmr[l][k] * zr[k][a] - kmi[l][k] * zi[k][a];
          vi[l][a] += kmr[l][k] * zi[k][a] + kmi[l][k] * zr[k][a];
        end
        top = max_of(top, max_of(mag(vr[l][a]), mag(vi[l][a])));
      end
    end
    sv = bitlen(top) - 23;
    if (sv < 0) sv = 0;
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      for (int a = 0; a < int'(na); a++) begin
        vr[l][a] = sat(rnd(vr[l][a], sv), 24);
        vi[l][a] = sat(rnd(vi[l][a], sv), 24);
      end
    end
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      for (int a = 0; a < int'(na); a++) begin
        ur[l][a] = 0;
        ui[l][a] = 0;
        for (int k = l; k < int'(MAX_LAYERS); k++) begin
          ur[l][a] += kmr[k][l] * vr[k][a] + kmi[k][l] * vi[k][a];
          ui[l][a] += kmr[k][l] * vi[k][a] - kmi[k][l] * vr[k][a];
        end
        if (in.valid[l] && !dead[l]) mu = max_of(mu, max_of(mag(ur[l][a]), mag(ui[l][a])));
      end
    end
    eu = sz + sv - 48 - em + ea - er / 2;
    sol.w_exp = 0;
    if (mu > 0) begin
      sol.w_exp = eu + bitlen(mu) - 14;
      if (sol.w_exp > 63) sol.w_exp = 63;
      if (sol.w_exp < -64) sol.w_exp = -64;
    end
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      for (int a = 0; a < int'(MAX_ANT); a++) begin
        bit used = mu > 0 && in.valid[l] && !dead[l] && a < int'(na);
        sol.w_re[l][a] = used ? 16'(sat(rnd(ur[l][a], sol.w_exp - eu), 16)) : '0;
        sol.w_im[l][a] = used ? 16'(sat(rnd(ui[l][a], sol.w_exp - eu), 16)) : '0;
      end
    end

    // Post-equalization noise of each layer
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      wide_t s = 0;
      wide_t v;
      int    ev;
      sol.nv_mant[l] = 0;
      sol.nv_exp[l]  = 0;
      if (!in.valid[l]) continue;
      if (dead[l]) begin
        sol.nv_mant[l] = 65535;
        sol.nv_exp[l]  = 63;
        continue;
      end
      for (int k = l; k < int'(MAX_LAYERS); k++) s += kmr[k][l] * kmr[k][l] + kmi[k][l] * kmi[k][l];
      if (kind < 2) begin
        v  = s;
        ev = -32 - em;
      end else begin
        int s1 = bitlen(s) - 16;
        if (s1 < 0) s1 = 0;
        v  = rnd(s, s1) * nm;
        ev = s1 - 32 - em + ne;
      end
      if (v != 0) begin
        int    shift = bitlen(v) - 16;
        wide_t m = rnd(v, shift);
        if (m == (wide_t'(1) <<< 16)) begin
          m = wide_t'(1) <<< 15;
          shift++;
        end
        if (ev + shift > 63) begin
          sol.nv_mant[l] = 65535;
          sol.nv_exp[l]  = 63;
        end else if (ev + shift >= -64) begin
          sol.nv_mant[l] = int'(m);
          sol.nv_exp[l]  = ev + shift;
        end
      end
    end
    return 1'b1;
  endfunction

  // ------------------------------------------------------------------
  // Solve one segment: normalization, then the first candidate that passes
  // ------------------------------------------------------------------
  function tb_solution_t solve_segment(tb_solve_in_t in);
    tb_solution_t sol;
    wide_t        hn_re              [   MAX_ANT] [MAX_LAYERS];
    wide_t        hn_im              [   MAX_ANT] [MAX_LAYERS];
    wide_t        hmax = 0;
    int           sh = 0;
    int           eh;
    int           floor_exp;
    wide_t        nm = in.noise_mant;
    int           ne = in.noise_exp;
    bit           any = 1'b0;
    bit           dead               [MAX_LAYERS];
    bit           passed = 1'b0;

    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      sol.nv_mant[l]   = 0;
      sol.nv_exp[l]    = 0;
      sol.fell_back[l] = 1'b0;
      for (int a = 0; a < int'(MAX_ANT); a++) begin
        sol.w_re[l][a] = '0;
        sol.w_im[l][a] = '0;
      end
      if (!in.valid[l]) continue;
      any = 1'b1;
      for (int a = 0; a < int'(na); a++) begin
        hmax = max_of(hmax, max_of(mag(in.h_re[l][a]), mag(in.h_im[l][a])));
      end
    end
    sol.w_exp     = 0;
    sol.fallback  = 1'b0;
    sol.candidate = -1;
    if (!any) return sol;

    // Normalize the channel and floor the noise
    if (hmax > 0 && 15 - bitlen(hmax) > 0) sh = 15 - bitlen(hmax);
    for (int a = 0; a < int'(MAX_ANT); a++) begin
      for (int l = 0; l < int'(MAX_LAYERS); l++) begin
        bit used = in.valid[l] && a < int'(na);
        hn_re[a][l] = used ? wide_t'(in.h_re[l][a]) <<< sh : 0;
        hn_im[a][l] = used ? wide_t'(in.h_im[l][a]) <<< sh : 0;
      end
    end
    eh = in.h_exp - sh;
    floor_exp = 2 * eh - 10;
    if (nm == 0 || (floor_exp - ne > 0 && bitlen(nm) <= floor_exp - ne)) begin
      nm = 1;
      ne = floor_exp;
    end

    // Take pass 0, pass 1 or the MRC candidate
    if (in.mode != SOLVE_MRC) begin
      passed = candidate(0, in, hn_re, hn_im, eh, nm, ne, sol, dead);
      sol.candidate = 0;
      if (!passed) begin
        passed = candidate(1, in, hn_re, hn_im, eh, nm, ne, sol, dead);
        sol.candidate = 1;
      end
    end
    if (!passed) begin
      void'(candidate(2, in, hn_re, hn_im, eh, nm, ne, sol, dead));
      sol.candidate = 2;
      for (int l = 0; l < int'(MAX_LAYERS); l++) begin
        sol.fell_back[l] = in.valid[l] && (dead[l] || in.mode != SOLVE_MRC);
        if (sol.fell_back[l]) sol.fallback = 1'b1;
      end
    end
    return sol;
  endfunction
endclass
