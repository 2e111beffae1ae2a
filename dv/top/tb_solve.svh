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
  int                 w_exp[MAX_LAYERS];
  int                 nv_mant[MAX_LAYERS];
  int                 nv_exp[MAX_LAYERS];
  bit                 fallback;
  bit                 fell_back[MAX_LAYERS];
  bit                 saturated;
  int                 candidate;
} tb_solution_t;

// Block floating point matrix: mantissas with an exponent per row or column
typedef struct {
  wide_t re[8][8];
  wide_t im[8][8];
  int    exp[8];
} tb_bfp_t;

class tb_solver;
  int unsigned na;
  wide_t       seed_table    [64];

  // Smallest pivot over its threshold in the factors of the last candidate,
  // taken at the failing pivot when a factor fails
  real         pivot_ratio;
  real         pivot_ratio_of[ 3];

  function new();
    na = TCE_CFG.num_antennas;
    for (int i = 16; i < 64; i++) seed_table[i] = isqrt((wide_t'(1) <<< 37) / wide_t'(2 * i + 1));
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

  static function wide_t mag(wide_t value);
    return value < 0 ? -value : value;
  endfunction

  static function wide_t max_of(wide_t a, wide_t b);
    return a > b ? a : b;
  endfunction

  static function wide_t cmag(wide_t re, wide_t im);
    return max_of(mag(re), mag(im));
  endfunction

  static function int bitlen(wide_t value);
    int length = 0;
    for (int i = 0; i < 127; i++) if (value[i]) length = i + 1;
    return value < 0 ? 127 : length;
  endfunction

  // A right shift past 126 bits and a left shift past 125 give the same result as at
  // those lengths for every value the solver forms, and keep the 128-bit sign intact.
  static function wide_t rnd(wide_t value, int bits);
    if (bits == 0 || value == 0) return value;
    if (bits < 0) begin
      if (bitlen(mag(value)) - bits > 125)
        return value < 0 ? -(wide_t'(1) <<< 125) : wide_t'(1) <<< 125;
      return value <<< (-bits);
    end
    if (bits > 126) bits = 126;
    return (value + (wide_t'(1) <<< (bits - 1))) >>> bits;
  endfunction

  static function wide_t sat(wide_t value, int width);
    wide_t high = (wide_t'(1) <<< (width - 1)) - 1;
    wide_t low = -(wide_t'(1) <<< (width - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  // Take a set of values to 18-bit mantissas with one shared exponent
  static function int normalize(ref wide_t vr[$], ref wide_t vi[$], ref int ve[$]);
    int shared = 0;
    bit any = 1'b0;
    foreach (vr[k]) begin
      wide_t top = cmag(vr[k], vi[k]);
      if (top == 0) continue;
      if (!any || ve[k] + bitlen(top) > shared) shared = ve[k] + bitlen(top);
      any = 1'b1;
    end
    if (!any) return 0;
    shared -= 17;
    foreach (vr[k]) begin
      vr[k] = sat(rnd(vr[k], shared - ve[k]), 18);
      vi[k] = sat(rnd(vi[k], shared - ve[k]), 18);
    end
    return shared;
  endfunction

  static function void clear(ref tb_bfp_t m);
    for (int i = 0; i < 8; i++) begin
      m.exp[i] = 0;
      for (int j = 0; j < 8; j++) begin
        m.re[i][j] = 0;
        m.im[i][j] = 0;
      end
    end
  endfunction

  // Reciprocal square root of a pivot, 1 / sqrt(d) close to y 2^(-16-h)
  function void rsq(wide_t d, output wide_t y, output int h);
    int    b = bitlen(d);
    int    e = ((b - 1) % 2 == 0) ? b - 1 : b - 2;
    wide_t x;
    h = e / 2;
    x = rnd(d, e - 15);
    if (x > (wide_t'(1) <<< 17) - 1) x = (wide_t'(1) <<< 17) - 1;
    y = seed_table[int'(x>>>11)];
    for (int step = 0; step < 2; step++) begin
      wide_t s = rnd(y * y, 16);
      wide_t q = rnd(x * s, 15);
      wide_t t = 3 * (wide_t'(1) <<< 16) - q;
      if (t < 0) t = 0;
      if (t > (wide_t'(1) <<< 18) - 1) t = (wide_t'(1) <<< 18) - 1;
      y = rnd(y * t, 17);
      if (y < 0) y = 0;
      if (y > (wide_t'(1) <<< 17) - 1) y = (wide_t'(1) <<< 17) - 1;
    end
  endfunction

  // ------------------------------------------------------------------
  // Cholesky factor of a matrix of exponent ex, 0 when it fails
  // ------------------------------------------------------------------
  function bit factor(int n, int ex, ref wide_t mr[8][8], ref wide_t mi[8][8], ref tb_bfp_t l,
                      ref wide_t y[8], ref int h[8]);
    clear(l);
    for (int j = 0; j < n; j++) begin
      wide_t pr[8];
      wide_t pi[8];
      wide_t top = 0;
      int    shift;
      wide_t cr[$];
      wide_t ci[$];
      int    ce[$];

      // Subtract the earlier columns, each term rounded to the last bit of the matrix
      for (int i = j; i < n; i++) begin
        pr[i] = mr[i][j];
        pi[i] = mi[i][j];
        for (int k = 0; k < j; k++) begin
          int down = ex - 2 * l.exp[k];
          pr[i] -= rnd(l.re[i][k] * l.re[j][k] + l.im[i][k] * l.im[j][k], down);
          pi[i] -= rnd(l.im[i][k] * l.re[j][k] - l.re[i][k] * l.im[j][k], down);
        end
        top = max_of(top, cmag(pr[i], pi[i]));
      end

      // Test the pivot
      if (mr[j][j] > 0 && real'(pr[j] <<< 14) / real'(mr[j][j]) < pivot_ratio)
        pivot_ratio = real'(pr[j] <<< 14) / real'(mr[j][j]);
      if (real'(pr[j]) / 4096.0 < pivot_ratio) pivot_ratio = real'(pr[j]) / 4096.0;
      if (pr[j] < (wide_t'(1) <<< 12) || (pr[j] <<< 14) < mr[j][j]) return 1'b0;
      rsq(pr[j], y[j], h[j]);

      // Divide the column by the square root of the pivot
      shift = bitlen(top) - 17;
      if (shift < 0) shift = 0;
      for (int i = j; i < n; i++) begin
        cr.push_back(sat(rnd(pr[i], shift), 18) * y[j]);
        ci.push_back(sat(rnd(pi[i], shift), 18) * y[j]);
        ce.push_back(shift - 16 - h[j] + ex / 2);
      end
      l.exp[j] = normalize(cr, ci, ce);
      if (l.exp[j] > ex / 2) return 1'b0;
      for (int i = j; i < n; i++) begin
        l.re[i][j] = cr[i-j];
        l.im[i][j] = ci[i-j];
      end
    end
    return 1'b1;
  endfunction

  // Inverse of the factor, row by row
  function void invert(int n, int ex, ref tb_bfp_t l, ref wide_t y[8], ref int h[8],
                       ref tb_bfp_t k);
    clear(k);
    for (int i = 0; i < n; i++) begin
      wide_t ur[$];
      wide_t ui[$];
      int    ue[$];
      int    shared;
      for (int j = 0; j < i; j++) begin
        int    top = l.exp[j] + k.exp[j];
        wide_t nr = 0;
        wide_t ni = 0;
        for (int m = j; m < i; m++) if (l.exp[m] + k.exp[m] > top) top = l.exp[m] + k.exp[m];
        for (int m = j; m < i; m++) begin
          int down = top - l.exp[m] - k.exp[m];
          nr += rnd(l.re[i][m] * k.re[m][j] - l.im[i][m] * k.im[m][j], down);
          ni += rnd(l.re[i][m] * k.im[m][j] + l.im[i][m] * k.re[m][j], down);
        end
        ur.push_back(-nr);
        ui.push_back(-ni);
        ue.push_back(top);
      end
      ur.push_back(1);
      ui.push_back(0);
      ue.push_back(0);
      shared = normalize(ur, ui, ue);
      for (int j = 0; j <= i; j++) begin
        k.re[i][j] = sat(rnd(ur[j] * y[i], 17), 18);
        k.im[i][j] = sat(rnd(ui[j] * y[i], 17), 18);
      end
      k.exp[i] = shared + 1 - h[i] - ex / 2;
    end
  endfunction

  // ------------------------------------------------------------------
  // One candidate: pass 0 or 1 with its loading, or the MRC candidate (kind 2)
  // ------------------------------------------------------------------
  function bit candidate(int kind, tb_solve_in_t in, ref wide_t hn_re[MAX_ANT][MAX_LAYERS],
                         ref wide_t hn_im[MAX_ANT][MAX_LAYERS], input int eh, input wide_t nm,
                         input int ne, output tb_solution_t sol, output bit dead[MAX_LAYERS]);
    wide_t   rr      [         8] [8];
    wide_t   ri      [         8] [8];
    wide_t   mr      [         8] [8];
    wide_t   mi      [         8] [8];
    tb_bfp_t lc;
    tb_bfp_t kc;
    tb_bfp_t lg;
    tb_bfp_t kg;
    wide_t   y       [         8];
    int      h       [         8];
    wide_t   ar      [         8] [8];
    wide_t   ai      [         8] [8];
    wide_t   zr      [         8] [8];
    wide_t   zi      [         8] [8];
    wide_t   vr      [         8] [8];
    wide_t   vi      [         8] [8];
    wide_t   ur      [         8] [8];
    wide_t   ui      [         8] [8];
    int      u_exp   [         8];
    wide_t   qr      [         $];
    wide_t   qi      [         $];
    int      qe      [         $];
    int      ea      [MAX_LAYERS];
    int      ez;
    int      ev;
    int      bg;
    int      top_exp;
    int      em;
    wide_t   largest;

    foreach (dead[l]) dead[l] = 1'b0;
    sol.saturated = 1'b0;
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
      clear(kc);
      for (int i = 0; i < 8; i++) begin
        kc.re[i][i] = wide_t'(1) <<< 16;
        kc.exp[i]   = -16;
      end
    end else begin
      int    ef;
      int    er;
      int    q;
      int    shift;
      wide_t load;
      wide_t floor;
      largest = 0;
      if (in.mode == SOLVE_IRC) begin
        bit zero_cov = 1'b1;

        // Take a zero covariance at the noise floor's scale
        foreach (in.cov_re[k]) if (in.cov_re[k] != 0 || in.cov_im[k] != 0) zero_cov = 1'b0;
        ef = zero_cov ? ne - 4 : in.cov_exp;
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
        load  = rnd(nm, ef - ne + ((kind == 0) ? 4 : -3));

        // Hold the loading at its floor of 2^-30, or 2^-23 for pass 1
        floor = rnd(1, ef + 30 - ((kind == 0) ? 0 : 7));
        if (floor > load) load = floor;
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
      shift = (((ef + q) % 2) == 0) ? q - 32 : q - 31;
      for (int i = 0; i < int'(na); i++) begin
        for (int j = 0; j < int'(na); j++) begin
          rr[i][j] = sat(rnd(rr[i][j], shift), 36);
          ri[i][j] = sat(rnd(ri[i][j], shift), 36);
        end
      end
      er = ef + shift;
      if (!factor(na, er, rr, ri, lc, y, h)) return 1'b0;
      invert(na, er, lc, y, h, kc);
    end

    // Whitened channel, one exponent a column after normalization
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      qr.delete();
      qi.delete();
      qe.delete();
      for (int a = 0; a < int'(na); a++) begin
        wide_t sr = 0;
        wide_t si = 0;
        for (int k = 0; k <= a; k++) begin
          sr += kc.re[a][k] * hn_re[k][l] - kc.im[a][k] * hn_im[k][l];
          si += kc.re[a][k] * hn_im[k][l] + kc.im[a][k] * hn_re[k][l];
        end
        qr.push_back(sr);
        qi.push_back(si);
        qe.push_back(kc.exp[a] + eh);
      end
      ea[l] = normalize(qr, qi, qe);

      // Floor the column exponent of a pass so that its scaled identity stays within 2^32
      if (kind < 2) begin
        bit any_nonzero = 1'b0;
        foreach (qr[a]) if (qr[a] != 0 || qi[a] != 0) any_nonzero = 1'b1;
        if (!any_nonzero || ea[l] < -16) begin
          ea[l] = -16;
          for (int a = 0; a < int'(na); a++) begin
            wide_t sr = 0;
            wide_t si = 0;
            for (int k = 0; k <= a; k++) begin
              sr += kc.re[a][k] * hn_re[k][l] - kc.im[a][k] * hn_im[k][l];
              si += kc.re[a][k] * hn_im[k][l] + kc.im[a][k] * hn_re[k][l];
            end
            qr[a] = sat(rnd(sr, -16 - kc.exp[a] - eh), 18);
            qi[a] = sat(rnd(si, -16 - kc.exp[a] - eh), 18);
          end
        end
      end
      for (int a = 0; a < int'(na); a++) begin
        ar[a][l] = qr[a];
        ai[a][l] = qi[a];
      end
    end
    qr.delete();
    qi.delete();
    qe.delete();

    // Gram matrix plus identity, or its diagonal
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      for (int m = 0; m < int'(MAX_LAYERS); m++) begin
        wide_t gr = 0;
        wide_t gi = 0;
        for (int a = 0; a < int'(na); a++) begin
          gr += ar[a][l] * ar[a][m] + ai[a][l] * ai[a][m];
          gi += ar[a][l] * ai[a][m] - ai[a][l] * ar[a][m];
        end
        mr[l][m] = gr;
        mi[l][m] = gi;
      end
    end
    largest = 0;
    for (int l = 0; l < int'(MAX_LAYERS); l++) if (in.valid[l]) largest = max_of(largest, mr[l][l]);
    bg = bitlen(largest);
    top_exp = (kind == 2) ? bg : (bg > 33) ? bg : 33;
    em = (top_exp % 2 == 0) ? top_exp - 32 : top_exp - 31;
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      for (int m = 0; m < int'(MAX_LAYERS); m++) begin
        if (kind == 2 && l != m) begin
          mr[l][m] = 0;
          mi[l][m] = 0;
        end else begin
          wide_t one = (kind < 2 && l == m) ? rnd(1, em + 2 * ea[l]) : 0;
          mr[l][m] = sat(rnd(mr[l][m], em) + one, 36);
          mi[l][m] = sat(rnd(mi[l][m], em), 36);
        end
      end
    end

    // Replace the rows of invalid and dead layers
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      if (kind == 2 && in.valid[l] && mr[l][l] < (wide_t'(1) <<< 12)) dead[l] = 1'b1;
      if (!in.valid[l] || dead[l]) begin
        for (int m = 0; m < int'(MAX_LAYERS); m++) begin
          mr[l][m] = 0;
          mi[l][m] = 0;
          mr[m][l] = 0;
          mi[m][l] = 0;
        end
        mr[l][l] = wide_t'(1) <<< 31;
      end
    end
    if (!factor(MAX_LAYERS, em, mr, mi, lg, y, h)) begin
      if (kind < 2) return 1'b0;
      tb_error("solver model: a pivot of the MRC candidate failed");
    end
    invert(MAX_LAYERS, em, lg, y, h, kg);

    // Z = An^H Kr, aligned over the rows of Kr
    qr.delete();
    qi.delete();
    qe.delete();
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      for (int a = 0; a < int'(na); a++) begin
        int    top = kc.exp[a];
        wide_t sr = 0;
        wide_t si = 0;
        for (int i = a; i < int'(na); i++) if (kc.exp[i] > top) top = kc.exp[i];
        for (int i = a; i < int'(na); i++) begin
          int down = top - kc.exp[i];
          sr += rnd(ar[i][l] * kc.re[i][a] + ai[i][l] * kc.im[i][a], down);
          si += rnd(ar[i][l] * kc.im[i][a] - ai[i][l] * kc.re[i][a], down);
        end
        qr.push_back(sr);
        qi.push_back(si);
        qe.push_back(top);
      end
    end
    ez = normalize(qr, qi, qe);
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      for (int a = 0; a < int'(na); a++) begin
        zr[l][a] = qr[l*na+a];
        zi[l][a] = qi[l*na+a];
      end
    end

    // V = Km Zn
    qr.delete();
    qi.delete();
    qe.delete();
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      for (int a = 0; a < int'(na); a++) begin
        wide_t sr = 0;
        wide_t si = 0;
        for (int k = 0; k <= l; k++) begin
          sr += kg.re[l][k] * zr[k][a] - kg.im[l][k] * zi[k][a];
          si += kg.re[l][k] * zi[k][a] + kg.im[l][k] * zr[k][a];
        end
        qr.push_back(sr);
        qi.push_back(si);
        qe.push_back(kg.exp[l] + ez);
      end
    end
    ev = normalize(qr, qi, qe);
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      for (int a = 0; a < int'(na); a++) begin
        vr[l][a] = qr[l*na+a];
        vi[l][a] = qi[l*na+a];
      end
    end

    // U = Km^H Vn, aligned over the rows of Km
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      u_exp[l] = kg.exp[l] + ev;
      for (int k = l; k < int'(MAX_LAYERS); k++)
      if (kg.exp[k] + ev > u_exp[l]) u_exp[l] = kg.exp[k] + ev;
      for (int a = 0; a < int'(na); a++) begin
        ur[l][a] = 0;
        ui[l][a] = 0;
        for (int k = l; k < int'(MAX_LAYERS); k++) begin
          int down = u_exp[l] - kg.exp[k] - ev;
          ur[l][a] += rnd(kg.re[k][l] * vr[k][a] + kg.im[k][l] * vi[k][a], down);
          ui[l][a] += rnd(kg.re[k][l] * vi[k][a] - kg.im[k][l] * vr[k][a], down);
        end
      end

      // Take the column scaling of An out of the row
      u_exp[l] -= ea[l];
    end

    // Weight exponent of each layer from its largest live entry
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      bit any = 1'b0;
      int ew = 0;
      sol.w_exp[l] = 0;
      for (int a = 0; a < int'(MAX_ANT); a++) begin
        sol.w_re[l][a] = '0;
        sol.w_im[l][a] = '0;
      end
      if (!in.valid[l] || dead[l]) continue;
      for (int a = 0; a < int'(na); a++) begin
        wide_t top = cmag(ur[l][a], ui[l][a]);
        if (top == 0) continue;
        if (!any || u_exp[l] + bitlen(top) > ew) ew = u_exp[l] + bitlen(top);
        any = 1'b1;
      end
      if (!any) continue;
      sol.w_exp[l] = ew - 14;
      if (sol.w_exp[l] > 63) begin
        sol.w_exp[l]  = 63;
        sol.saturated = 1'b1;
      end
      if (sol.w_exp[l] < -64) sol.w_exp[l] = -64;

      // Round the layer's row to its exponent
      for (int a = 0; a < int'(na); a++) begin
        wide_t wr = rnd(ur[l][a], sol.w_exp[l] - u_exp[l]);
        wide_t wi = rnd(ui[l][a], sol.w_exp[l] - u_exp[l]);
        if (sat(wr, 16) != wr || sat(wi, 16) != wi) sol.saturated = 1'b1;
        sol.w_re[l][a] = 16'(sat(wr, 16));
        sol.w_im[l][a] = 16'(sat(wi, 16));
      end
    end

    // Post-equalization noise of each layer
    for (int l = 0; l < int'(MAX_LAYERS); l++) begin
      wide_t s = 0;
      wide_t v;
      int    fs = 2 * kg.exp[l];
      int    e;
      sol.nv_mant[l] = 0;
      sol.nv_exp[l]  = 0;
      if (!in.valid[l]) continue;
      if (dead[l]) begin
        sol.nv_mant[l] = 65535;
        sol.nv_exp[l]  = 63;
        continue;
      end
      for (int k = l; k < int'(MAX_LAYERS); k++) if (2 * kg.exp[k] > fs) fs = 2 * kg.exp[k];
      for (int k = l; k < int'(MAX_LAYERS); k++) begin
        s += rnd(kg.re[k][l] * kg.re[k][l] + kg.im[k][l] * kg.im[k][l], fs - 2 * kg.exp[k]);
      end
      fs -= 2 * ea[l];
      if (kind < 2) begin
        v = s;
        e = fs;
      end else begin
        int s1 = bitlen(s) - 17;
        if (s1 < 0) s1 = 0;
        v = rnd(s, s1) * nm;
        e = fs + s1 + ne;
      end
      if (v != 0) begin
        int    shift = bitlen(v) - 16;
        wide_t m = rnd(v, shift);
        if (m == (wide_t'(1) <<< 16)) begin
          m = wide_t'(1) <<< 15;
          shift++;
        end
        if (e + shift > 63) begin
          sol.nv_mant[l] = 65535;
          sol.nv_exp[l]  = 63;
          sol.saturated  = 1'b1;
        end else if (e + shift >= -64) begin
          sol.nv_mant[l] = int'(m);
          sol.nv_exp[l]  = e + shift;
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
      sol.w_exp[l]     = 0;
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
    sol.fallback  = 1'b0;
    sol.saturated = 1'b0;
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
    pivot_ratio_of = '{0.0, 0.0, 0.0};
    if (in.mode != SOLVE_MRC) begin
      pivot_ratio = 1.0e30;
      passed = candidate(0, in, hn_re, hn_im, eh, nm, ne, sol, dead);
      pivot_ratio_of[0] = pivot_ratio;
      sol.candidate = 0;
      if (!passed) begin
        pivot_ratio = 1.0e30;
        passed = candidate(1, in, hn_re, hn_im, eh, nm, ne, sol, dead);
        pivot_ratio_of[1] = pivot_ratio;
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
