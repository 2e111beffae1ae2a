// DFT engine and DFT smoothing models

// One transform of the engine, points in natural order
class tb_dft_model;
  localparam longint TURN = 93312000;

  static bit     tables_ready;
  static longint t1024_re     [1024];
  static longint t1024_im     [1024];
  static longint t729_re      [ 729];
  static longint t729_im      [ 729];
  static longint t125_re      [ 125];
  static longint t125_im      [ 125];
  static longint inv_a;
  static longint inv_b;
  static longint inv_c;

  static function longint round_table(real value);
    return longint'($floor(value + 0.5));
  endfunction

  // Inverse of a modulo m by search, for the residue rule
  static function longint inverse_mod(longint a, longint m);
    for (longint x = 1; x < m; x++) if ((a * x) % m == 1) return x;
    return 0;
  endfunction

  static function void make_tables();
    if (tables_ready) return;
    for (int i = 0; i < 1024; i++) begin
      t1024_re[i] = round_table(65536.0 * $cos(2.0 * TB_PI * real'(i) / 1024.0));
      t1024_im[i] = round_table(65536.0 * $sin(2.0 * TB_PI * real'(i) / 1024.0));
    end
    for (int i = 0; i < 729; i++) begin
      t729_re[i] = round_table(65536.0 * $cos(2.0 * TB_PI * real'(i) / 729.0));
      t729_im[i] = round_table(65536.0 * $sin(2.0 * TB_PI * real'(i) / 729.0));
    end
    for (int i = 0; i < 125; i++) begin
      t125_re[i] = round_table(65536.0 * $cos(2.0 * TB_PI * real'(i) / 125.0));
      t125_im[i] = round_table(65536.0 * $sin(2.0 * TB_PI * real'(i) / 125.0));
    end
    inv_a = inverse_mod((729 * 125) % 1024, 1024);
    inv_b = inverse_mod((1024 * 125) % 729, 729);
    inv_c = inverse_mod((1024 * 729) % 125, 125);
    tables_ready = 1'b1;
  endfunction

  static function longint mag(longint value);
    return (value >= 0) ? value : -value - 1;
  endfunction

  static function int bitlen(longint value);
    int length = 0;
    while (value > 0) begin
      length++;
      value = value >> 1;
    end
    return length;
  endfunction

  // Divide by 2^n, rounded to nearest with ties to even
  static function longint rhe(longint value, int n);
    longint q = value >>> n;
    longint rest = value - (q <<< n);
    longint half = longint'(1) <<< (n - 1);
    if (rest > half || (rest == half && q[0])) q++;
    return q;
  endfunction

  static function longint scale(longint value, int sh);
    return (sh >= 0) ? (value <<< sh) : rhe(value, -sh);
  endfunction

  // Twiddle of t / d turns by the three-circle residue rule
  static function void twiddle(longint t, longint d, bit inverse, output longint w_re,
                               output longint w_im);
    longint x = ((t % d) * (TURN / d)) % TURN;
    int     a;
    int     b;
    int     c;
    longint p_re;
    longint p_im;
    make_tables();
    a = int'((x * inv_a) % 1024);
    b = int'((x * inv_b) % 729);
    c = int'((x * inv_c) % 125);
    p_re = (t1024_re[a] * t729_re[b] - t1024_im[a] * t729_im[b] + 32768) >>> 16;
    p_im = (t1024_re[a] * t729_im[b] + t1024_im[a] * t729_re[b] + 32768) >>> 16;
    w_re = (p_re * t125_re[c] - p_im * t125_im[c] + 32768) >>> 16;
    w_im = (p_re * t125_im[c] + p_im * t125_re[c] + 32768) >>> 16;
    if (!inverse) w_im = -w_im;
  endfunction

  static function bit supported(int n);
    int rest;
    if (n < 12 || n > 3072 || n % 12 != 0) return 1'b0;
    rest = n / 12;
    while (rest % 2 == 0) rest /= 2;
    while (rest % 3 == 0) rest /= 3;
    while (rest % 5 == 0) rest /= 5;
    return rest == 1;
  endfunction

  // Radices of the six stages
  static function void plan(int n, output int radix[6]);
    int rest = n / 4;
    int s = 0;
    foreach (radix[i]) radix[i] = 1;
    while (rest % 4 == 0) begin
      radix[s++] = 4;
      rest /= 4;
    end
    if (rest % 2 == 0) begin
      radix[s++] = 2;
      rest /= 2;
    end
    while (rest % 3 == 0) begin
      radix[s++] = 3;
      rest /= 3;
    end
    while (rest % 5 == 0) begin
      radix[s++] = 5;
      rest /= 5;
    end
  endfunction

  // Transform of n points, mantissas returned with their block exponent
  static function void transform(int n, bit inverse, ref longint x_re[], ref longint x_im[],
                                 ref longint y_re[], ref longint y_im[], output int exponent);
    int     radix         [ 6];
    int     words = n / 4;
    int     e = 0;
    longint cur_re        [];
    longint cur_im        [];
    longint next_re       [];
    longint next_im       [];
    longint cs            [ 3] [5];
    longint sn            [ 3] [5];
    int     groups = 1;
    longint m_out;
    int     sh;
    make_tables();
    plan(n, radix);
    cur_re = new[n];
    cur_im = new[n];
    for (int i = 0; i < n; i++) begin
      cur_re[i] = x_re[i];
      cur_im[i] = x_im[i];
    end

    // Radix stages
    for (int s = 0; s < 6; s++) begin
      int r = radix[s];
      int stride = words / r;
      longint m_in = 0;
      for (int i = 0; i < n; i++) m_in |= mag(cur_re[i]) | mag(cur_im[i]);
      sh = (r == 1 || m_in == 0) ? 0 : 21 - ((r == 2) ? 2 : 3) - bitlen(m_in);
      for (int i = 0; i < n; i++) begin
        cur_re[i] = scale(cur_re[i], sh);
        cur_im[i] = scale(cur_im[i], sh);
      end
      e -= sh;

      // Butterfly coefficients, sine negated for the forward transform
      for (int k = 0; k < r; k++) begin
        for (int p = 1; p <= 2; p++) begin
          bit has_pair = (r >= 3) && (p == 1 || r == 5);
          cs[p][k] = has_pair ? round_table(65536.0 * $cos(2.0 * TB_PI * p * k / r)) : 0;
          sn[p][k] = has_pair ? round_table(65536.0 * $sin(2.0 * TB_PI * p * k / r)) : 0;
          if (!inverse) sn[p][k] = -sn[p][k];
        end
      end
      next_re = new[n];
      next_im = new[n];
      for (int c = 0; c < stride; c++) begin
        longint group_n = c / groups;
        for (int k = 0; k < r; k++) begin
          longint w_re;
          longint w_im;
          twiddle(group_n * k, words / groups, inverse, w_re, w_im);
          for (int lane = 0; lane < 4; lane++) begin
            longint xr[5];
            longint xi[5];
            longint base_re;
            longint base_im;
            longint s1_re = 0, s1_im = 0, d1_re = 0, d1_im = 0;
            longint s2_re = 0, s2_im = 0, d2_re = 0, d2_im = 0;
            longint a_re, a_im, b_re, b_im;
            longint out_re, out_im;
            for (int j = 0; j < r; j++) begin
              xr[j] = cur_re[4*(c+j*stride)+lane];
              xi[j] = cur_im[4*(c+j*stride)+lane];
            end
            if (r == 2 || r == 4) begin
              base_re = (k % 2 == 0) ? xr[0] + xr[r/2] : xr[0] - xr[r/2];
              base_im = (k % 2 == 0) ? xi[0] + xi[r/2] : xi[0] - xi[r/2];
            end else begin
              base_re = xr[0];
              base_im = xi[0];
            end
            if (r >= 3) begin
              s1_re = xr[1] + xr[r-1];
              s1_im = xi[1] + xi[r-1];
              d1_re = xr[1] - xr[r-1];
              d1_im = xi[1] - xi[r-1];
            end
            if (r == 5) begin
              s2_re = xr[2] + xr[3];
              s2_im = xi[2] + xi[3];
              d2_re = xr[2] - xr[3];
              d2_im = xi[2] - xi[3];
            end
            a_re = cs[1][k] * s1_re + cs[2][k] * s2_re;
            a_im = cs[1][k] * s1_im + cs[2][k] * s2_im;
            b_re = sn[1][k] * d1_re + sn[2][k] * d2_re;
            b_im = sn[1][k] * d1_im + sn[2][k] * d2_im;
            out_re = ((base_re <<< 16) + 32768 + a_re - b_im) >>> 16;
            out_im = ((base_im <<< 16) + 32768 + a_im + b_re) >>> 16;

            // Stage twiddle
            next_re[4*(c*r+k)+lane] = (out_re * w_re - out_im * w_im + 32768) >>> 16;
            next_im[4*(c*r+k)+lane] = (out_re * w_im + out_im * w_re + 32768) >>> 16;
          end
        end
      end
      cur_re = next_re;
      cur_im = next_im;
      groups *= r;
    end

    // Lane stage on digit-reversed words
    y_re = new[n];
    y_im = new[n];
    for (int m = 0; m < words; m++) begin
      int     rest = m;
      int     digit    [6];
      int     q = 0;
      longint z_re     [4];
      longint z_im     [4];
      longint a_re, a_im, b_re, b_im, c_re, c_im, d_re, d_im;
      for (int s = 5; s >= 0; s--) begin
        digit[s] = rest % radix[s];
        rest /= radix[s];
      end
      for (int s = 5; s >= 0; s--) q = q * radix[s] + digit[s];
      for (int lane = 0; lane < 4; lane++) begin
        longint w_re;
        longint w_im;
        longint v_re = cur_re[4*m+lane];
        longint v_im = cur_im[4*m+lane];
        if (lane == 0) begin
          z_re[0] = v_re;
          z_im[0] = v_im;
        end else begin
          twiddle(longint'(lane) * q, n, inverse, w_re, w_im);
          z_re[lane] = (v_re * w_re - v_im * w_im + 32768) >>> 16;
          z_im[lane] = (v_re * w_im + v_im * w_re + 32768) >>> 16;
        end
      end
      a_re = z_re[0] + z_re[2];
      a_im = z_im[0] + z_im[2];
      b_re = z_re[0] - z_re[2];
      b_im = z_im[0] - z_im[2];
      c_re = z_re[1] + z_re[3];
      c_im = z_im[1] + z_im[3];
      d_re = z_re[1] - z_re[3];
      d_im = z_im[1] - z_im[3];
      y_re[q] = a_re + c_re;
      y_im[q] = a_im + c_im;
      y_re[q+2*words] = a_re - c_re;
      y_im[q+2*words] = a_im - c_im;
      if (!inverse) begin
        y_re[q+words]   = b_re + d_im;
        y_im[q+words]   = b_im - d_re;
        y_re[q+3*words] = b_re - d_im;
        y_im[q+3*words] = b_im + d_re;
      end else begin
        y_re[q+words]   = b_re - d_im;
        y_im[q+words]   = b_im + d_re;
        y_re[q+3*words] = b_re + d_im;
        y_im[q+3*words] = b_im - d_re;
      end
    end

    // Output normalization
    m_out = 0;
    for (int i = 0; i < n; i++) m_out |= mag(y_re[i]) | mag(y_im[i]);
    sh = (m_out == 0) ? 0 : 15 - bitlen(m_out);
    for (int i = 0; i < n; i++) begin
      y_re[i] = tb_model::sat16(scale(y_re[i], sh));
      y_im[i] = tb_model::sat16(scale(y_im[i], sh));
    end
    exponent = e - sh;
  endfunction
endclass

// Sub-band plan of one comb factor and PRB count
typedef struct {
  int count;
  int points;
  int start[4];
  int split[3];
  int shift;
  int recip;
} tb_band_plan_t;

// DFT smoothing of the comb groups of a pass
class tb_fsmooth_model;
  int unsigned   num_antennas;
  int unsigned   window_len             = FSMOOTH_WINDOW_RESET;
  tb_est_t       cache[string][int][$];
  tb_band_plan_t plans[int];
  longint        calls;
  longint        transforms;

  function new();
    num_antennas = TCE_CFG.num_antennas;
  endfunction

  static function int ceil_div(int a, int b);
    return (a >= 0) ? (a + b - 1) / b : -((-a) / b);
  endfunction

  static function int floor_div(int a, int b);
    return (a >= 0) ? a / b : -((-a + b - 1) / b);
  endfunction

  static function int modulo(int a, int b);
    int r = a % b;
    return (r < 0) ? r + b : r;
  endfunction

  // Single-port estimate of one sample, the pre-read's first step
  static function cplx16_t single_estimate(cplx16_t y, cplx16_t p, int unsigned m);
    cplx16_t w = tb_model::code16(m);
    longint  zr = tb_model::sat16(tb_model::rnd(longint'(y.re) * p.re + longint'(y.im) * p.im, 15));
    longint  zi = tb_model::sat16(tb_model::rnd(longint'(y.im) * p.re - longint'(y.re) * p.im, 15));
    cplx16_t h;
    h.re = tb_model::sat16(tb_model::rnd(zr * w.re + zi * w.im, 15));
    h.im = tb_model::sat16(tb_model::rnd(zi * w.re - zr * w.im, 15));
    return h;
  endfunction

  static function int wrap16(int value);
    int low = value & 16'hFFFF;
    return (low >= 32768) ? low - 65536 : low;
  endfunction

  static function int log2_int(int value);
    int result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  // Plan the sub-bands of an allocation from the table rule
  function tb_band_plan_t plan(int d, int n);
    tb_band_plan_t result;
    int width = 12 * n;
    int e = 24 / d;
    int total = ceil_div(width, d) + 2 * e;
    int key = d * 1024 + n;
    int sizes[$];
    if (plans.exists(key)) return plans[key];
    result = '{default: 0};
    for (int points = 24; d * points <= 1152; points += 24) begin
      if (tb_dft_model::supported(points) && tb_dft_model::supported(d * points))
        sizes.push_back(points);
    end
    for (int count = 1; count <= 4 && result.count == 0 && width / d >= 12; count++) begin
      foreach (sizes[i]) begin
        int points = sizes[i];
        int start[4] = '{default: 0};
        int split[3] = '{default: 0};
        bit good = 1'b1;
        if (count == 1) begin
          if (points < total) continue;
          start[0] = -e - (points - total) / 2;
        end else begin
          int stride;
          int spare;
          if (count * points < total + 2 * e * (count - 1)) continue;
          stride = ceil_div(total - points, count - 1);
          if (stride > points - 2 * e) continue;
          spare = (count - 1) * stride + points - total;
          for (int b = 0; b < count; b++) start[b] = -e - spare / 2 + b * stride;
          for (int b = 0; b < count - 1 && good; b++) begin
            int low = start[b+1] + e;
            int high = start[b] + points - e;
            split[b] = 12 * (floor_div(floor_div((low + high) * d, 2), 12));
            if (split[b] <= 0 || split[b] >= width || (b > 0 && split[b] <= split[b-1]))
              good = 1'b0;
            for (int f = 0; f < d; f++) begin
              if (split[b] - f < low * d || split[b] - 1 - f >= high * d) good = 1'b0;
            end
          end
          if (!good) continue;
        end
        result.count  = count;
        result.points = points;
        result.start  = start;
        result.split  = split;
        result.shift  = log2_int(points);
        result.recip  = int'(((longint'(1) <<< (15 + result.shift)) + points / 2) / points);
        break;
      end
    end
    plans[key] = result;
    return result;
  endfunction

  // Whether the user's estimates of a pass come from DFT smoothing
  static function bit smoothed(tb_user user);
    return user.est_policy == EST_DFT && user.prb_count >= user.comb_factor();
  endfunction

  // Group sequence at one pilot: the first port's estimate with the first user's ramp taken off
  // its pilot value before the conjugate product
  static function cplx16_t group_sample(cplx16_t y, tb_user lead, cplx16_t pilot, int k, int sc);
    cplx16_t turned = (port_step(
        lead, 0
    ) == 0) ? pilot : tb_model::ramp_apply(
        pilot, port_step(lead, 0), sc
    );
    return single_estimate(y, turned, (lead.shift(0) * k) % 8);
  endfunction

  // Phase step of a port from the timing table
  static function int port_step(tb_user user, int unsigned port);
    return user.phase_step[port];
  endfunction

  // Users of the comb group of a user, lowest first
  function void group_of(tb_slot slot, tb_user user, ref tb_user members[$]);
    members.delete();
    foreach (slot.users[u]) begin
      tb_user other = slot.users[u];
      if (!other.accepted) continue;
      if (other.comb != user.comb || other.comb_offset != user.comb_offset) continue;
      if (other.prb_start != user.prb_start || other.prb_count != user.prb_count) continue;
      members.push_back(other);
    end
  endfunction

  // Estimates of one port of a DFT-smoothed user in one pass
  function void predict(tb_slot slot, tb_user user, int unsigned port, int unsigned sym,
                        ref tb_est_t out[$]);
    tb_user  members                [$];
    tb_user  lead;
    int      d = user.comb_factor();
    int      first;
    int      rel;
    int      pilots;
    cplx16_t z                      [$] [MAX_ANT];
    string   key;
    longint  digest = 0;
    group_of(slot, user, members);
    lead   = members[0];
    first  = lead.first_sc() + ((lead.comb_offset + d - (lead.first_sc() % d)) % d);
    rel    = slot.pilot_index(sym) - slot.first_pilot_index(lead);
    pilots = lead.pilot_count;

    // Take the first port's estimates with its ramp removed as the sequence
    for (int k = 0; k < pilots; k++) begin
      cplx16_t row[MAX_ANT];
      for (int ant = 0; ant < int'(MAX_ANT); ant++) begin
        cplx16_t y = (ant < int'(num_antennas)) ? slot.rx[sym][(first+k*d)*MAX_ANT+ant] : '0;
        row[ant] = group_sample(y, lead, lead.pilots[rel][k], k, first + k * d);
        digest   = digest * 31 + row[ant].re * 7 + row[ant].im;
      end
      z.push_back(row);
    end
    key = $sformatf(
        "%0d/%0d/%0d/%0d/%0d/%0d/%0d",
        slot.job_id,
        slot.slot,
        sym,
        lead.index,
        window_len,
        digest,
        pilots
    );
    foreach (members[i]) begin
      for (int p = 0; p < int'(members[i].layers); p++)
      key = {
        key,
        $sformatf("/%0d:%0d:%0d", members[i].index, members[i].shift(p), port_step(members[i], p))
      };
    end
    if (!cache.exists(key)) begin
      tb_est_t result[int][$];
      smooth_group(slot, members, sym, first, z, result);
      cache[key] = result;
    end
    foreach (cache[key][user.index*4+port][i]) out.push_back(cache[key][user.index*4+port][i]);
  endfunction

  // Multiply by exp(j pi m / 4) for an even m, exactly
  static function void turn_even(int m, longint re, longint im, output longint out_re,
                                 output longint out_im);
    case (modulo(
        m, 8
    ))
      0: begin
        out_re = re;
        out_im = im;
      end
      2: begin
        out_re = -im;
        out_im = re;
      end
      4: begin
        out_re = -re;
        out_im = -im;
      end
      default: begin
        out_re = im;
        out_im = -re;
      end
    endcase
  endfunction

  // Extension point of a multi-port group at pilot index k outside the sequence, with mirror
  // index j: each port despread over the edge block of j, turned by its relative ramp to k and
  // re-spread with its relative code
  function void extension_point(ref cplx16_t z[$][MAX_ANT], input int ant, input int k, input int j,
                                input int pilots, input int d, ref int shifts[$], ref int steps[$],
                                output longint out_re, output longint out_im);
    int block = (k < 0) ? (j >> 2) : ((pilots - 1 - j) >> 2);
    int     f = (k < 0) ? ((4 * block < pilots - 4) ? 4 * block : pilots - 4) :
        ((pilots - 4 - 4 * block > 0) ? pilots - 4 - 4 * block : 0);
    int distance = d * (k - f) - 3 * d / 2;
    longint sum_re = 0;
    longint sum_im = 0;
    foreach (shifts[p]) begin
      int     rel = modulo(shifts[p] - shifts[0], 8);
      int     ps = wrap16(steps[p] - steps[0]);
      longint a_re = 0;
      longint a_im = 0;
      longint r_re;
      longint r_im;
      longint t_re;
      longint t_im;

      // Despread the edge block
      for (int i = f; i < f + 4; i++) begin
        longint v_re;
        longint v_im;
        turn_even(-rel * i, z[i][ant].re, z[i][ant].im, v_re, v_im);
        a_re += v_re;
        a_im += v_im;
      end

      // Turn by the relative ramp to the point and re-spread
      if (ps == 0) begin
        r_re = a_re;
        r_im = a_im;
      end else begin
        longint c;
        longint s;
        tb_model::ramp_cs((ps * distance) & 16'hFFFF, c, s);
        r_re = tb_model::rnd(a_re * c - a_im * s, 15);
        r_im = tb_model::rnd(a_im * c + a_re * s, 15);
      end
      turn_even(rel * k, r_re, r_im, t_re, t_im);
      sum_re += t_re;
      sum_im += t_im;
    end
    out_re = tb_model::sat16(tb_model::rnd(sum_re, 2));
    out_im = tb_model::sat16(tb_model::rnd(sum_im, 2));
  endfunction

  // Smooth every port of a comb group
  function void smooth_group(tb_slot slot, ref tb_user members[$], input int unsigned sym,
                             input int first, ref cplx16_t z[$][MAX_ANT],
                             ref tb_est_t result[int][$]);
    tb_user        lead = members[0];
    int            d = lead.comb_factor();
    int            pilots = z.size();
    int            alloc = lead.first_sc();
    int            width = 12 * lead.prb_count;
    tb_band_plan_t bands = plan(d, lead.prb_count);
    int            points = bands.points;
    int            forward = d * points;
    int            spacing = 8;
    int            window;
    int            length;
    int            lead_in;
    int            shifts                          [$];
    int            steps                           [$];
    int            keys                            [$];
    cplx16_t       values                          [int][$][MAX_ANT];
    calls++;

    // Collect the ports of the group
    foreach (members[i]) begin
      for (int p = 0; p < int'(members[i].layers); p++) begin
        shifts.push_back(members[i].shift(p));
        steps.push_back(port_step(members[i], p));
        keys.push_back(members[i].index * 4 + p);
      end
    end
    foreach (keys[i]) begin
      values[keys[i]] = {};
      for (int s = 0; s < width; s++) begin
        cplx16_t row[MAX_ANT];
        foreach (row[ant]) row[ant] = '0;
        values[keys[i]].push_back(row);
      end
    end

    // Window length from the closest pair of shifts
    foreach (shifts[i]) begin
      for (int j = i + 1; j < shifts.size(); j++) begin
        int gap = modulo(shifts[i] - shifts[j], 8);
        if (8 - gap < gap) gap = 8 - gap;
        if (gap < spacing) spacing = gap;
      end
    end
    window = (512 * spacing) >> log2_int(d);
    if (int'(window_len) < window) window = window_len;
    length = (forward * window) >> 12;
    if (length < 1) length = 1;
    lead_in = length >> 2;

    for (int b = 0; b < bands.count; b++) begin
      int     k0 = bands.start[b];
      int     low = (b == 0) ? 0 : bands.split[b-1];
      int     high = (b == bands.count - 1) ? width : bands.split[b];
      longint u_re                                                   [MAX_ANT] [];
      longint u_im                                                   [MAX_ANT] [];
      int     e1                                                     [MAX_ANT];

      // Extend the sequence, by mirroring for one port and port by port for several, and
      // take it to the delay domain
      for (int ant = 0; ant < int'(num_antennas); ant++) begin
        longint x_re[];
        longint x_im[];
        x_re = new[points];
        x_im = new[points];
        for (int i = 0; i < points; i++) begin
          int k = k0 + i;
          int j = k;
          if (k < 0) j = (-k < pilots - 1) ? -k : pilots - 1;
          else if (k > pilots - 1) j = (2 * (pilots - 1) - k > 0) ? 2 * (pilots - 1) - k : 0;
          if (keys.size() > 1 && j != k) begin
            extension_point(z, ant, k, j, pilots, d, shifts, steps, x_re[i], x_im[i]);
          end else begin
            x_re[i] = z[j][ant].re;
            x_im[i] = z[j][ant].im;
          end
        end
        tb_dft_model::transform(points, 1'b1, x_re, x_im, u_re[ant], u_im[ant], e1[ant]);
        transforms++;
      end

      // Window each port at its shift and offset relative to the first port
      foreach (keys[i]) begin
        int ps = wrap16(steps[i] - steps[0]);
        int shift = modulo(shifts[i] - shifts[0], 8);
        int code = 8192 * modulo(shift * k0, 8);
        int t_forward = int'((longint'(forward) * ((-ps) & 16'hFFFF) + 32768) >>> 16);
        int t_pilot = int'((longint'(points) * ((-d * ps) & 16'hFFFF) + 32768) >>> 16);
        int u0;
        int b0;
        if (t_forward == forward) t_forward = 0;
        if (t_pilot == points) t_pilot = 0;
        u0 = modulo(t_forward - lead_in, forward);
        b0 = modulo(t_pilot - lead_in - shift * points / 8, points);
        for (int ant = 0; ant < int'(num_antennas); ant++) begin
          longint v_re[];
          longint v_im[];
          longint y_re[];
          longint y_im[];
          int     e2;
          v_re = new[forward];
          v_im = new[forward];
          for (int n = 0; n < forward; n++) begin
            int offset = modulo(n - u0, forward);
            v_re[n] = (offset < length) ? u_re[ant][(b0+offset)%points] : 0;
            v_im[n] = (offset < length) ? u_im[ant][(b0+offset)%points] : 0;
          end
          tb_dft_model::transform(forward, 1'b0, v_re, v_im, y_re, y_im, e2);
          transforms++;

          // Keep the sub-band's range, remove the ramp and scale
          for (int n = 0; n < forward; n++) begin
            int     sc = first + k0 * d + n;
            int     drop = 14 + bands.shift - e1[ant] - e2;
            longint c;
            longint s;
            longint cr;
            longint sr;
            if (sc < alloc + low || sc >= alloc + high) continue;
            tb_model::ramp_cs((ps * sc + code) & 16'hFFFF, c, s);
            cr = (c * bands.recip + 32768) >>> 16;
            sr = (s * bands.recip + 32768) >>> 16;
            values[keys[i]][sc-alloc][ant].re =
                tb_model::sat16(tb_model::rnd(y_re[n] * cr + y_im[n] * sr, drop));
            values[keys[i]][sc-alloc][ant].im =
                tb_model::sat16(tb_model::rnd(y_im[n] * cr - y_re[n] * sr, drop));
          end
        end
      end
    end

    // Estimate streams of every port in subcarrier order
    foreach (keys[i]) begin
      result[keys[i]] = {};
      for (int s = 0; s < width; s++) begin
        tb_est_t est;
        est.user     = keys[i] / 4;
        est.port     = keys[i] % 4;
        est.pidx     = slot.pilot_index(sym);
        est.sym      = sym;
        est.sc       = alloc + s;
        est.first    = (s == 0);
        est.last     = (s == width - 1);
        est.h        = values[keys[i]][s];
        est.cls      = EST_INTERP;
        est.optional = 1'b0;
        result[keys[i]].push_back(est);
      end
    end
  endfunction
endclass
