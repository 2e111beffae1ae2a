// DFT smoothing testbench

// The model computes in int, longint and real and passes narrow values as int
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off REALCVT */
/* verilator lint_off VARHIDDEN */

package tb_fsmooth_pkg;
  import tce_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam int SMALL_PRIMES[3] = '{2, 3, 5};

  // Sub-band plan of one allocation, count 0 for the fallback
  typedef struct {
    int count;
    int points;
    int start[4];
    int split[3];
  } fs_plan_t;
  localparam int MAX_TAPS = 6;

  // Random numbers
  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gaussian();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
  endfunction

  function automatic int round_int(real value);
    return (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
  endfunction

  function automatic int sat16(int value);
    return (value > 32767) ? 32767 : ((value < -32768) ? -32768 : value);
  endfunction

  // Wrap a phase step difference to signed 16 bits
  function automatic int wrap16(int value);
    return ((value + 32768) & 16'hFFFF) - 32768;
  endfunction

  // One user of a pass, with the channel of each port
  class fs_user;
    int  user;
    int  prb_start;
    int  prb_count;
    int  comb;
    int  offset;
    int  layers;
    int  cshift    [       4];
    int  cover_bit [       4];
    int  phase_step[       4];
    int  num_taps;
    real tap_delay [MAX_TAPS];
    real gain_re   [       4] [MAX_TAPS][MAX_ANT];
    real gain_im   [       4] [MAX_TAPS][MAX_ANT];

    function new(int user, int prb_start, int prb_count, int comb, int offset, int layers);
      this.user      = user;
      this.prb_start = prb_start;
      this.prb_count = prb_count;
      this.comb      = comb;
      this.offset    = offset;
      this.layers    = layers;
      for (int p = 0; p < 4; p++) begin
        cshift[p]     = 0;
        cover_bit[p]  = 0;
        phase_step[p] = 0;
      end
      random_channel(0.25);
    endfunction

    // Draw a short multipath channel, taps in samples of 1/4096 symbol
    function void random_channel(real amplitude);
      real power [MAX_TAPS];
      real total;
      num_taps = 4;
      tap_delay[0] = 0.0;
      tap_delay[1] = 13.5;
      tap_delay[2] = 23.3;
      tap_delay[3] = 50.0;
      power[0] = 1.0;
      power[1] = 0.2;
      power[2] = 0.1;
      power[3] = 0.05;
      total = 1.35;
      for (int p = 0; p < 4; p++) begin
        for (int t = 0; t < num_taps; t++) begin
          for (int a = 0; a < MAX_ANT; a++) begin
            real scale;
            scale = amplitude * $sqrt(power[t] / total / 2.0);
            gain_re[p][t][a] = scale * gaussian();
            gain_im[p][t][a] = scale * gaussian();
          end
        end
      end
    endfunction

    // Make the channel flat and equal on every antenna
    function void flat_channel(real amplitude);
      num_taps = 1;
      tap_delay[0] = 0.0;
      for (int p = 0; p < 4; p++) begin
        for (int a = 0; a < MAX_ANT; a++) begin
          gain_re[p][0][a] = amplitude;
          gain_im[p][0][a] = 0.0;
        end
      end
    endfunction

    // Pedestrian-A taps (0, 110, 190 and 410 ns at 0, -9.7, -19.2 and -22.8 dB)
    function void pedestrian_a(real amplitude);
      real power [MAX_TAPS];
      real total;
      num_taps = 4;
      tap_delay[0] = 0.0;
      tap_delay[1] = 13.5;
      tap_delay[2] = 23.3;
      tap_delay[3] = 50.4;
      power[0] = 1.0;
      power[1] = 0.1072;
      power[2] = 0.0120;
      power[3] = 0.0052;
      total = 1.1244;
      for (int p = 0; p < 4; p++) begin
        for (int t = 0; t < num_taps; t++) begin
          for (int a = 0; a < MAX_ANT; a++) begin
            real scale;
            scale = amplitude * $sqrt(power[t] / total / 2.0);
            gain_re[p][t][a] = scale * gaussian();
            gain_im[p][t][a] = scale * gaussian();
          end
        end
      end
    endfunction

    // Make the channel flat with a random phase on every port and antenna
    function void flat_phases(real amplitude);
      num_taps = 1;
      tap_delay[0] = 0.0;
      for (int p = 0; p < 4; p++) begin
        for (int a = 0; a < MAX_ANT; a++) begin
          real angle;
          angle = 2.0 * PI * uniform();
          gain_re[p][0][a] = amplitude * $cos(angle);
          gain_im[p][0][a] = amplitude * $sin(angle);
        end
      end
    endfunction

    function int shift(int p);
      return (cshift[p] + 4 * cover_bit[p]) % 8;
    endfunction

    // Ramp-free channel of a port at one subcarrier, full scale 1.0
    function void channel(int p, int a, int sc, output real re, output real im);
      re = 0.0;
      im = 0.0;
      for (int t = 0; t < num_taps; t++) begin
        real angle;
        angle = -2.0 * PI * real'(sc) * tap_delay[t] / 4096.0;
        re += gain_re[p][t][a] * $cos(angle) - gain_im[p][t][a] * $sin(angle);
        im += gain_re[p][t][a] * $sin(angle) + gain_im[p][t][a] * $cos(angle);
      end
    endfunction

    function user_cfg_t make_cfg();
      user_cfg_t cfg;
      cfg = '0;
      cfg.valid = 1'b1;
      cfg.reject = REJ_NONE;
      cfg.prb_start = prb_t'(prb_start);
      cfg.prb_count = prb_t'(prb_count);
      cfg.layers = 3'(layers);
      cfg.comb = (comb == 2) ? COMB_2 : ((comb == 4) ? COMB_4 : COMB_8);
      cfg.comb_offset = 3'(offset);
      for (int p = 0; p < 4; p++) begin
        cfg.cshift[p] = 4'(cshift[p]);
        cfg.cover_code[p] = cover_bit[p][0];
      end
      cfg.est_policy  = EST_DFT;
      cfg.pilot_count = (SC_W + 1)'(pilot_count());
      return cfg;
    endfunction

    function int first_pilot();
      int alloc_first;
      alloc_first = 12 * prb_start;
      return alloc_first + (((offset - alloc_first) % comb) + comb) % comb;
    endfunction

    function int pilot_count();
      int alloc_end;
      alloc_end = 12 * (prb_start + prb_count);
      return (alloc_end - first_pilot() + comb - 1) / comb;
    endfunction
  endclass

  // Comb group: users on the same PRBs and comb offset
  class fs_group;
    fs_user users       [ $];
    int     mask;
    int     comb;
    int     offset;
    int     alloc_first;
    int     alloc_end;
    int     first_sc;
    int     pilots;
    int     z_re        [ ]  [MAX_ANT];
    int     z_im        [ ]  [MAX_ANT];
    bit     fault       [];
  endclass

  // Expected estimate of one subcarrier
  typedef struct {
    int  sc;
    bit  first;
    bit  last;
    bit  fault;
    bit  at_edge;
    real re[MAX_ANT];
    real im[MAX_ANT];
    real true_re[MAX_ANT];
    real true_im[MAX_ANT];
  } fs_expect_t;

  // One pass: its users, groups and input beats
  class fs_pass;
    int        ctx;
    int        pidx;
    int        sym;
    int        window;
    real       noise;
    fs_user    users    [$];
    fs_group   groups   [$];
    comb_seq_t beats    [$];
    int        fault_sc;

    function new(int ctx, int window);
      this.ctx    = ctx;
      this.pidx   = 1;
      this.sym    = 5;
      this.window = window;
      this.noise  = 0.0;
      this.fault_sc = -1;
    endfunction

    // Group the users and generate the comb sequences
    function void build();
      groups.delete();
      foreach (users[i]) begin
        fs_group found;
        found = null;
        foreach (groups[g]) begin
          if (groups[g].comb == users[i].comb && groups[g].offset == users[i].offset
              && groups[g].alloc_first == 12 * users[i].prb_start
              && groups[g].alloc_end == 12 * (users[i].prb_start + users[i].prb_count)) begin
            found = groups[g];
          end
        end
        if (found == null) begin
          found             = new();
          found.mask        = 0;
          found.comb        = users[i].comb;
          found.offset      = users[i].offset;
          found.alloc_first = 12 * users[i].prb_start;
          found.alloc_end   = 12 * (users[i].prb_start + users[i].prb_count);
          found.first_sc    = users[i].first_pilot();
          found.pilots      = users[i].pilot_count();
          groups.push_back(found);
        end
        found.users.push_back(users[i]);
        found.mask |= 1 << users[i].user;
      end
      foreach (groups[g]) begin
        groups[g].users.sort() with (item.user);
        groups[g].z_re  = new[groups[g].pilots];
        groups[g].z_im  = new[groups[g].pilots];
        groups[g].fault = new[groups[g].pilots];
        for (int k = 0; k < groups[g].pilots; k++) begin
          int sc;
          sc = groups[g].first_sc + k * groups[g].comb;
          groups[g].fault[k] = (sc == fault_sc);
          for (int a = 0; a < MAX_ANT; a++) begin
            real re;
            real im;
            re = noise / $sqrt(2.0) * gaussian();
            im = noise / $sqrt(2.0) * gaussian();
            foreach (groups[g].users[i]) begin
              fs_user u;
              u = groups[g].users[i];
              for (int p = 0; p < u.layers; p++) begin
                real h_re;
                real h_im;
                real angle;
                real r_re;
                real r_im;
                u.channel(p, a, sc, h_re, h_im);
                // The producer removes the ramp of port 0 of the lowest user
                angle = 2.0 * PI * (real'(u.phase_step[p] - groups[g].users[0].phase_step[0])
                                    * real'(sc) / 65536.0
                                    + real'(((u.shift(p) - groups[g].users[0].shift(0)) * k) & 7) /
                    8.0);
                r_re = h_re * $cos(angle) - h_im * $sin(angle);
                r_im = h_re * $sin(angle) + h_im * $cos(angle);
                re += r_re;
                im += r_im;
              end
            end
            groups[g].z_re[k][a] = sat16(round_int(re * 32768.0));
            groups[g].z_im[k][a] = sat16(round_int(im * 32768.0));
          end
        end
      end
      make_beats();
    endfunction

    // Interleave the groups in subcarrier order, one pilot RE a beat
    function void make_beats();
      int last_index;
      beats.delete();
      for (int sc = 0; sc < MAX_SC; sc++) begin
        foreach (groups[g]) begin
          int k;
          if (sc >= groups[g].first_sc && sc < groups[g].alloc_end
              && ((sc - groups[g].first_sc) % groups[g].comb) == 0) begin
            comb_seq_t beat;
            k          = (sc - groups[g].first_sc) / groups[g].comb;
            beat       = '0;
            beat.ctx   = ctx_t'(ctx);
            beat.pidx  = pidx_t'(pidx);
            beat.sym   = sym_t'(sym);
            beat.users = MAX_USERS'(groups[g].mask);
            beat.sc    = sc_t'(sc);
            beat.first = (k == 0);
            beat.last  = (k == groups[g].pilots - 1);
            beat.fault = groups[g].fault[k];
            for (int a = 0; a < MAX_ANT; a++) begin
              beat.z[a].re = 16'(groups[g].z_re[k][a]);
              beat.z[a].im = 16'(groups[g].z_im[k][a]);
            end
            beats.push_back(beat);
          end
        end
      end
      last_index = beats.size() - 1;
      beats[last_index].pass_last = 1'b1;
    endfunction

    function ctx_cfg_t make_ctx();
      ctx_cfg_t cfg;
      cfg = '0;
      cfg.valid = 1'b1;
      cfg.loaded = 1'b1;
      cfg.carrier_prb = prb_t'(MAX_PRB);
      cfg.num_users = 5'(users.size());
      foreach (users[i]) begin
        cfg.users[users[i].user] = users[i].make_cfg();
      end
      return cfg;
    endfunction

    function port_timing_tab_t add_timing(port_timing_tab_t timing);
      foreach (users[i]) begin
        for (int p = 0; p < users[i].layers; p++) begin
          timing[ctx][users[i].user][p].valid = 1'b1;
          timing[ctx][users[i].user][p].phase_step = phase_t'(users[i].phase_step[p]);
        end
      end
      return timing;
    endfunction
  endclass

  // Double-precision model of the smoothing, written from the design page
  class fs_model;
    fs_expect_t expected[int]       [$];
    int         fallback_masks  [$];
    real        noise_term;
    int         noise_points;
    int         clear_overflows;
    int         near_limit;
    int         plan_errors;

    function fs_expect_t take(int key);
      return expected[key].pop_front();
    endfunction

    function int take_fallback();
      return fallback_masks.pop_front();
    endfunction

    function int comb_log2(int comb);
      return (comb == 2) ? 1 : ((comb == 4) ? 2 : 3);
    endfunction

    // Check a forward size against the engine and the sub-band cap
    function bit size_allowed(int points, int comb);
      int rest;
      if (points % 24 != 0 || points * comb > 1152) return 0;
      rest = points / 24;
      foreach (SMALL_PRIMES[i]) begin
        while (rest % SMALL_PRIMES[i] == 0) rest /= SMALL_PRIMES[i];
      end
      return rest == 1;
    endfunction

    // Check that every split keeps its guard pilots for every comb offset
    function bit guards_kept(fs_plan_t plan, int comb, int prb_count, int guard);
      for (int b = 0; b + 1 < plan.count; b++) begin
        if (plan.split[b] <= 0 || plan.split[b] >= 12 * prb_count) return 0;
        if (b > 0 && plan.split[b] <= plan.split[b-1]) return 0;
        for (int offset = 0; offset < comb; offset++) begin
          if (plan.split[b] - offset < (plan.start[b+1] + guard) * comb) return 0;
          if (plan.split[b] - 1 - offset >= (plan.start[b] + plan.points - guard) * comb) return 0;
        end
      end
      for (int offset = 0; offset < comb; offset++) begin
        if (plan.start[0] > -guard) return 0;
        if ((plan.start[plan.count-1] + plan.points) * comb + offset
            < 12 * prb_count + guard * comb - comb) begin
          return 0;
        end
      end
      return 1;
    endfunction

    // Plan the sub-bands of an allocation by the rule of the design page
    function fs_plan_t plan(int comb, int prb_count);
      fs_plan_t result;
      int pilots;
      int guard;
      int span;
      result = '{default: 0};
      if (12 * prb_count / comb < 12) return result;
      pilots = (12 * prb_count + comb - 1) / comb;
      guard  = 24 / comb;
      span   = pilots + 2 * guard;
      for (int count = 1; count <= 4; count++) begin
        for (int points = 24; points * comb <= 1152; points += 24) begin
          fs_plan_t candidate;
          if (!size_allowed(points, comb)) continue;
          if (count * points < span + 2 * guard * (count - 1)) continue;
          candidate = '{default: 0};
          candidate.count = count;
          candidate.points = points;
          if (count == 1) begin
            candidate.start[0] = -guard - (points - span) / 2;
          end else begin
            int stride;
            int excess;
            stride = (span - points + count - 2) / (count - 1);
            excess = (count - 1) * stride + points - span;
            for (int b = 0; b < count; b++) begin
              candidate.start[b] = -guard - excess / 2 + b * stride;
            end
            for (int b = 0; b + 1 < count; b++) begin
              candidate.split[b] = (candidate.start[b] + candidate.start[b+1] + points) * comb / 2
                  / 12 * 12;
            end
          end
          if (guards_kept(candidate, comb, prb_count, guard)) return candidate;
        end
      end
      $display("ERROR: no sub-band plan for comb %0d and %0d PRBs", comb, prb_count);
      plan_errors++;
      return result;
    endfunction

    function int mirror(int k, int pilots);
      int index;
      if (k < 0) begin
        index = -k;
        if (index > pilots - 1) index = pilots - 1;
      end else if (k > pilots - 1) begin
        index = 2 * (pilots - 1) - k;
        if (index < 0) index = 0;
      end else begin
        index = k;
      end
      return index;
    endfunction

    // Saturate as the output does
    function real clamp(real value);
      if (value > 32767.0 + 16.0 || value < -32768.0 - 16.0) clear_overflows++;
      if (value > 32767.0 - 16.0 || value < -32768.0 + 16.0) near_limit++;
      return (value > 32767.0) ? 32767.0 : ((value < -32768.0) ? -32768.0 : value);
    endfunction

    function int round16(longint value);
      return int'((value + 32768) >>> 16);
    endfunction

    function void run(fs_pass pass);
      expected.delete();
      fallback_masks.delete();
      noise_term      = 0.0;
      noise_points    = 0;
      clear_overflows = 0;
      near_limit      = 0;
      plan_errors     = 0;
      foreach (pass.groups[g]) begin
        model_group(pass, pass.groups[g]);
      end
    endfunction

    function void model_group(fs_pass pass, fs_group group);
      fs_plan_t band;
      int    comb_shift;
      int    idft_points;
      int    fwd_points;
      int    spacing;
      int    window;
      int    length;
      int    pre;
      int    shifts[$];
      band       = plan(group.comb, (group.alloc_end - group.alloc_first) / 12);
      comb_shift = comb_log2(group.comb);
      if (band.count == 0) begin
        fallback_masks.push_back(group.mask);
        return;
      end
      idft_points = band.points;
      fwd_points  = idft_points * group.comb;
      foreach (group.users[i]) begin
        for (int p = 0; p < group.users[i].layers; p++) begin
          shifts.push_back(group.users[i].shift(p));
        end
      end
      spacing = 8;
      foreach (shifts[i]) begin
        foreach (shifts[j]) begin
          if (j > i) begin
            int distance;
            distance = ((shifts[i] - shifts[j]) % 8 + 8) % 8;
            if (distance < spacing) spacing = distance;
            if (8 - distance < spacing) spacing = 8 - distance;
          end
        end
      end
      if (spacing == 0) spacing = 1;
      window = (512 * spacing) >> comb_shift;
      if (pass.window < window) window = pass.window;
      length = (fwd_points * window) >> 12;
      if (length < 1) length = 1;
      pre = length >> 2;
      noise_term = real'(length) / real'(idft_points);

      // Check that the kept ranges cover the allocation once
      begin
        int kept[];
        kept = new[group.alloc_end - group.alloc_first];
        for (int b = 0; b < band.count; b++) begin
          int low;
          int high;
          low  = (b > 0) ? band.split[b-1] : 0;
          high = (b == band.count - 1) ? group.alloc_end - group.alloc_first : band.split[b];
          for (int offset = low; offset < high && offset < kept.size(); offset++) kept[offset]++;
        end
        foreach (kept[offset]) begin
          if (kept[offset] != 1) begin
            $display("ERROR: subcarrier %0d kept by %0d sub-bands", group.alloc_first + offset,
                     kept[offset]);
            plan_errors++;
          end
        end
      end

      for (int b = 0; b < band.count; b++) begin
        int start;
        int keep_first;
        int keep_end;
        int first_sc;
        real h_re[][MAX_ANT];
        real h_im[][MAX_ANT];
        real tw_re[];
        real tw_im[];
        start = band.start[b];
        keep_first = group.alloc_first + ((b > 0) ? band.split[b-1] : 0);
        keep_end = (b == band.count - 1) ? group.alloc_end : group.alloc_first + band.split[b];
        first_sc = group.first_sc + start * group.comb;

        // Extend at both edges and take the IDFT of every antenna
        h_re = new[idft_points];
        h_im = new[idft_points];
        tw_re = new[idft_points];
        tw_im = new[idft_points];
        for (int m = 0; m < idft_points; m++) begin
          tw_re[m] = $cos(2.0 * PI * m / idft_points);
          tw_im[m] = $sin(2.0 * PI * m / idft_points);
        end
        for (int m = 0; m < idft_points; m++) begin
          for (int a = 0; a < MAX_ANT; a++) begin
            h_re[m][a] = 0.0;
            h_im[m][a] = 0.0;
          end
        end
        for (int i = 0; i < idft_points; i++) begin
          int  k;
          real x_re[MAX_ANT];
          real x_im[MAX_ANT];
          k = start + i;
          if (shifts.size() > 1 && (k < 0 || k > group.pilots - 1)) begin
            extension_point(group, k, x_re, x_im);
          end else begin
            k = mirror(k, group.pilots);
            for (int a = 0; a < MAX_ANT; a++) begin
              x_re[a] = group.z_re[k][a];
              x_im[a] = group.z_im[k][a];
            end
          end
          for (int m = 0; m < idft_points; m++) begin
            int w;
            w = int'((longint'(i) * m) % idft_points);
            for (int a = 0; a < MAX_ANT; a++) begin
              h_re[m][a] += x_re[a] * tw_re[w] - x_im[a] * tw_im[w];
              h_im[m][a] += x_re[a] * tw_im[w] + x_im[a] * tw_re[w];
            end
          end
        end

        // Window each port and transform it back
        begin
          int port_index;
          port_index = 0;
          foreach (group.users[i]) begin
            fs_user u;
            u = group.users[i];
            for (int p = 0; p < u.layers; p++) begin
              model_port(u, p, group, idft_points, fwd_points, comb_shift, length, pre, first_sc,
                         keep_first, keep_end, h_re, h_im);
            end
          end
        end
      end
    endfunction

    // Despread each port over the edge block, continue it beyond the edge and sum
    function void extension_point(fs_group group, int k, output real x_re[MAX_ANT],
                                  output real x_im[MAX_ANT]);
      int j;
      int first;
      int distance;
      j = mirror(k, group.pilots);
      if (k < 0) begin
        first = 4 * (j / 4);
        if (first > group.pilots - 4) first = group.pilots - 4;
      end else begin
        first = group.pilots - 4 - 4 * ((group.pilots - 1 - j) / 4);
        if (first < 0) first = 0;
      end
      distance = group.comb * (k - first) - 3 * group.comb / 2;
      for (int a = 0; a < MAX_ANT; a++) begin
        x_re[a] = 0.0;
        x_im[a] = 0.0;
      end
      foreach (group.users[i]) begin
        fs_user u;
        u = group.users[i];
        for (int p = 0; p < u.layers; p++) begin
          int  shift;
          int  step;
          real spread;
          real ramp;
          shift = (u.shift(p) - group.users[0].shift(0)) & 7;
          step  = wrap16(u.phase_step[p] - group.users[0].phase_step[0]);
          ramp  = 0.0;
          if (step != 0) begin
            ramp = 2.0 * PI * real'((((step * distance) & 16'hFFFF) + 32) >> 6 & 10'h3FF) / 1024.0;
          end
          spread = 2.0 * PI * real'((shift * k) & 7) / 8.0;
          for (int a = 0; a < MAX_ANT; a++) begin
            real a_re;
            real a_im;
            real angle;
            a_re = 0.0;
            a_im = 0.0;
            for (int n = first; n < first + 4; n++) begin
              real code;
              code = -2.0 * PI * real'((shift * n) & 7) / 8.0;
              a_re += group.z_re[n][a] * $cos(code) - group.z_im[n][a] * $sin(code);
              a_im += group.z_re[n][a] * $sin(code) + group.z_im[n][a] * $cos(code);
            end
            angle = ramp + spread;
            x_re[a] += (a_re * $cos(angle) - a_im * $sin(angle)) / 4.0;
            x_im[a] += (a_re * $sin(angle) + a_im * $cos(angle)) / 4.0;
          end
        end
      end
      for (int a = 0; a < MAX_ANT; a++) begin
        void'(clamp(x_re[a]));
        void'(clamp(x_im[a]));
        if (x_re[a] > 32767.0) x_re[a] = 32767.0;
        if (x_re[a] < -32768.0) x_re[a] = -32768.0;
        if (x_im[a] > 32767.0) x_im[a] = 32767.0;
        if (x_im[a] < -32768.0) x_im[a] = -32768.0;
      end
    endfunction

    function void model_port(fs_user u, int p, fs_group group, int idft_points, int fwd_points,
                             int comb_shift, int length, int pre, int first_sc, int keep_first,
                             int keep_end, ref real h_re[][MAX_ANT], ref real h_im[][MAX_ANT]);
      int step;
      int neg_step;
      int neg_comb_step;
      int fwd_delay;
      int inv_delay;
      int code_bins;
      int code_phase;
      int window_start;
      int inv_base;
      int key;
      real fw_re[];
      real fw_im[];
      bit any_fault;
      step = wrap16(u.phase_step[p] - group.users[0].phase_step[0]);
      code_phase = (((u.shift(p) - group.users[0].shift(0)) & 7) *
                    ((first_sc - group.first_sc) / group.comb)) & 7;
      neg_step = (-step) & 16'hFFFF;
      neg_comb_step = ((-step) << comb_shift) & 16'hFFFF;
      fwd_delay = round16(longint'(fwd_points) * neg_step);
      if (fwd_delay >= fwd_points) fwd_delay = 0;
      inv_delay = round16(longint'(idft_points) * neg_comb_step);
      if (inv_delay >= idft_points) inv_delay = 0;
      code_bins    = ((u.shift(p) - group.users[0].shift(0)) & 7) * (idft_points / 8);
      window_start = fwd_delay - pre;
      if (window_start < 0) window_start += fwd_points;
      inv_base = inv_delay - pre - code_bins;
      while (inv_base < 0) inv_base += idft_points;
      key = u.user * 4 + p;
      any_fault = 0;
      foreach (group.fault[k]) any_fault |= group.fault[k];
      fw_re = new[fwd_points];
      fw_im = new[fwd_points];
      for (int m = 0; m < fwd_points; m++) begin
        fw_re[m] = $cos(2.0 * PI * m / fwd_points);
        fw_im[m] = -$sin(2.0 * PI * m / fwd_points);
      end
      for (int n = 0; n < fwd_points; n++) begin
        int sc;
        fs_expect_t item;
        sc = first_sc + n;
        if (sc < keep_first || sc >= keep_end) continue;
        item.sc    = sc;
        item.first = (sc == group.alloc_first);
        item.last  = (sc == group.alloc_end - 1);
        item.fault = any_fault;
        item.at_edge = (sc < group.alloc_first + 2 * 12) || (sc >= group.alloc_end - 2 * 12);
        for (int a = 0; a < MAX_ANT; a++) begin
          real sum_re;
          real sum_im;
          real angle;
          int  phase;
          int  index;
          sum_re = 0.0;
          sum_im = 0.0;
          for (int d = 0; d < length; d++) begin
            int position;
            int delay;
            int w;
            position = (window_start + d) % fwd_points;
            delay    = (inv_base + d) % idft_points;
            w        = int'((longint'(position) * n) % fwd_points);
            sum_re += h_re[delay][a] * fw_re[w] - h_im[delay][a] * fw_im[w];
            sum_im += h_re[delay][a] * fw_im[w] + h_im[delay][a] * fw_re[w];
          end
          sum_re = sum_re / idft_points;
          sum_im = sum_im / idft_points;
          phase = int'((longint'(step) * sc + 8192 * longint'(code_phase)) & 16'hFFFF);
          index = ((phase + 32) >> 6) % 1024;
          angle = 2.0 * PI * index / 1024.0;
          item.re[a] = clamp(sum_re * $cos(angle) + sum_im * $sin(angle));
          item.im[a] = clamp(sum_im * $cos(angle) - sum_re * $sin(angle));
          begin
            real t_re;
            real t_im;
            u.channel(p, a, sc, t_re, t_im);
            item.true_re[a] = t_re * 32768.0;
            item.true_im[a] = t_im * 32768.0;
          end
        end
        expected[key].push_back(item);
      end
    endfunction
  endclass

endpackage

module tb_fsmooth;
  import tce_pkg::*;
  import tb_fsmooth_pkg::*;

  localparam longint WATCHDOG_CYCLES = 4000000;
  localparam int MAX_ERROR_LSB = 24;
  localparam real RMS_ERROR_LSB = 4.0;
  localparam real NOISE_TOLERANCE = 0.05;

  logic                            clk;
  logic                            rst_n = 1'b1;
  ctx_cfg_t          [NUM_CTX-1:0] ctx_cfg;
  logic              [NUM_CTX-1:0] ctx_flush;
  port_timing_tab_t                port_timing;
  logic              [       11:0] window_len;
  logic                            seq_valid;
  logic                            seq_ready;
  comb_seq_t                       seq;
  logic                            chan_est_valid;
  logic                            chan_est_ready;
  chan_pair_t                      chan_pair;
  chan_est_t                       chan_est;
  logic                            fallback_valid;
  fsmooth_fallback_t               fallback;
  logic                            sat_event;
  logic              [NUM_CTX-1:0] busy;

  initial clk = 1'b0;
  always #5 clk = !clk;

  tce_fsmooth #(
      .CFG(TCE_CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_cfg       (ctx_cfg),
      .ctx_flush     (ctx_flush),
      .port_timing   (port_timing),
      .window_len    (window_len),
      .seq_valid     (seq_valid),
      .seq_ready     (seq_ready),
      .seq           (seq),
      .chan_est_valid(chan_est_valid),
      .chan_est_ready(chan_est_ready),
      .chan_est      (chan_pair),
      .fallback_valid(fallback_valid),
      .fallback      (fallback),
      .sat_event     (sat_event),
      .busy          (busy)
  );

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  fs_model model;
  string   test_name;
  int      errors;
  int      max_reports = 20;
  int      outputs_seen;
  int      fallbacks_seen;
  longint  cycle = 0;
  longint  pass_start_cycle;
  longint  last_input_cycle;
  longint  first_output_cycle;
  longint  last_output_cycle;
  real     error_sum;
  longint  error_count;
  int      error_peak;
  real     true_error_sum;
  longint  true_error_count;
  real     noise_sum;
  longint  noise_count;
  bit      checking;
  int      ready_percent;
  int      gap_percent;
  int      last_prb_seen;
  bit      quiet_after_flush;
  ctx_t    model_ctx;
  real     edge_error         [int];
  real     edge_power         [int];
  real     inside_error       [int];
  real     inside_power       [int];
  bit      edge_report;
  real     edge_bound_db;
  real     worst_edge_db;
  int      dump_file;
  int      dump_passes;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= max_reports) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // Check every estimate against the model
  always @(posedge clk) begin
    // Check both estimates of a pair in subcarrier order
    if (rst_n && chan_est_valid && chan_est_ready)
      for (int k = 0; k < (chan_pair.two ? 2 : 1); k++) begin
        int key;
        chan_est = chan_pair.est[k];
        key = int'(chan_est.user) * 4 + int'(chan_est.port);
        outputs_seen++;
        if (first_output_cycle < 0) first_output_cycle = cycle;
        last_output_cycle = cycle;
        if (quiet_after_flush) begin
          fail("estimate after the flush or reset");
        end else if (!checking) begin
          fail("estimate when none is expected");
        end else if (!model.expected.exists(key) || model.expected[key].size() == 0) begin
          fail($sformatf(
               "unexpected estimate user %0d port %0d sc %0d",
               chan_est.user,
               chan_est.port,
               chan_est.sc
               ));
        end else begin
          fs_expect_t item;
          int prb;
          item = model.take(key);
          prb  = int'(chan_est.sc) / 12;
          if (dump_file != 0) begin
            $fwrite(dump_file, "est %0d %0d %0d", chan_est.user, chan_est.port, chan_est.sc);
            for (int a = 0; a < MAX_ANT; a++) begin
              int value_re;
              int value_im;
              value_re = int'($signed(chan_est.h[a].re));
              value_im = int'($signed(chan_est.h[a].im));
              $fwrite(dump_file, " %0d %0d", value_re, value_im);
            end
            $fwrite(dump_file, "\n");
          end
          if (prb < last_prb_seen) begin
            fail($sformatf("PRB %0d after PRB %0d", prb, last_prb_seen));
          end
          last_prb_seen = prb;
          if (int'(chan_est.sc) != item.sc || chan_est.first != item.first
            || chan_est.last != item.last || chan_est.fault != item.fault) begin
            fail($sformatf(
                 "user %0d port %0d: sc %0d first %0d last %0d fault %0d, expected %0d %0d %0d %0d",
                 chan_est.user,
                 chan_est.port,
                 chan_est.sc,
                 chan_est.first,
                 chan_est.last,
                 chan_est.fault,
                 item.sc,
                 item.first,
                 item.last,
                 item.fault
                 ));
          end
          if (chan_est.ctx != model_ctx || chan_est.pidx != pidx_t'(1) || chan_est.sym != sym_t'(5))
        begin
            fail("tags differ from the pass");
          end
          for (int a = 0; a < MAX_ANT; a++) begin
            real d_re;
            real d_im;
            d_re = real'($signed(chan_est.h[a].re)) - item.re[a];
            d_im = real'($signed(chan_est.h[a].im)) - item.im[a];
            error_sum += d_re * d_re + d_im * d_im;
            error_count += 2;
            if (d_re > error_peak) error_peak = int'(d_re);
            if (-d_re > error_peak) error_peak = int'(-d_re);
            if (d_im > error_peak) error_peak = int'(d_im);
            if (-d_im > error_peak) error_peak = int'(-d_im);
            if (d_re > MAX_ERROR_LSB || d_re < -MAX_ERROR_LSB || d_im > MAX_ERROR_LSB
              || d_im < -MAX_ERROR_LSB) begin
              fail($sformatf(
                   "user %0d port %0d sc %0d antenna %0d: (%0d, %0d), model (%0.1f, %0.1f)",
                   chan_est.user,
                   chan_est.port,
                   chan_est.sc,
                   a,
                   int'($signed(
                       chan_est.h[a].re
                   )),
                   int'($signed(
                       chan_est.h[a].im
                   )),
                   item.re[a],
                   item.im[a]
                   ));
            end
            d_re = real'($signed(chan_est.h[a].re)) - item.true_re[a];
            d_im = real'($signed(chan_est.h[a].im)) - item.true_im[a];
            true_error_sum += d_re * d_re + d_im * d_im;
            true_error_count++;
            if (item.at_edge) begin
              edge_error[key] += d_re * d_re + d_im * d_im;
              edge_power[key] += item.true_re[a] * item.true_re[a] + item.true_im[a] * item.true_im[a];
            end else begin
              inside_error[key] += d_re * d_re + d_im * d_im;
              inside_power[key] += item.true_re[a] * item.true_re[a]
                  + item.true_im[a] * item.true_im[a];
            end
          end
        end
      end
    if (rst_n && fallback_valid) begin
      fallbacks_seen++;
      if (model.fallback_masks.size() == 0 || model.fallback_masks[0] != int'(fallback.users)) begin
        fail($sformatf("unexpected fallback of users %h", fallback.users));
      end else begin
        void'(model.take_fallback());
      end
    end
  end

  // Count the cycles with a saturated output
  int sat_cycles;
  always @(posedge clk) begin
    if (rst_n && sat_event) sat_cycles++;
  end

  // Drop the output ready now and then
  always @(negedge clk) begin
    chan_est_ready <= ($urandom_range(99) < ready_percent);
  end

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------
  bit stop_driver;

  // Send the beats one subcarrier a cycle at most, as the estimation read does
  task automatic drive(fs_pass pass);
    int first_sc;
    @(negedge clk);
    first_sc = int'(pass.beats[0].sc);
    pass_start_cycle = cycle;
    foreach (pass.beats[i]) begin
      if (stop_driver) break;
      while (cycle < pass_start_cycle + longint'(int'(pass.beats[i].sc) - first_sc)
             || ($urandom_range(
          99
      ) < gap_percent)) begin
        @(negedge clk);
        if (stop_driver) break;
      end
      if (stop_driver) break;
      seq_valid = 1'b1;
      seq       = pass.beats[i];
      @(posedge clk);
      while (!seq_ready) begin
        if (stop_driver) break;
        @(posedge clk);
      end
      last_input_cycle = cycle;
      @(negedge clk);
      seq_valid = 1'b0;
    end
    seq_valid = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Test flow
  // --------------------------------------------------------------------------
  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic load(fs_pass pass);
    pass.build();
    ctx_cfg[pass.ctx] = pass.make_ctx();
    port_timing = pass.add_timing(port_timing);
    window_len = 12'(pass.window);
    model.run(pass);
    if (model.plan_errors != 0) fail($sformatf("%0d sub-band plan errors", model.plan_errors));
    model_ctx = ctx_t'(pass.ctx);
  endtask

  function automatic int pending();
    int count;
    count = 0;
    foreach (model.expected[key]) count += model.expected[key].size();
    return count;
  endfunction

  // Write another window once the pass is open, which must not reach the pass
  task automatic change_window(int window);
    longint start;
    start = cycle;
    while (busy == '0 && cycle < start + WATCHDOG_CYCLES) @(posedge clk);
    @(negedge clk);
    window_len = 12'((window == 64) ? 1024 : 64);
  endtask

  // Run a pass and wait until every estimate has been checked
  // Write the groups of a pass for the NumPy model
  function automatic void dump_pass(fs_pass pass);
    if (dump_file == 0) return;
    $fwrite(dump_file, "pass %0d\n", dump_passes++);
    foreach (pass.groups[g]) begin
      fs_group group;
      group = pass.groups[g];
      $fwrite(dump_file, "group %0d %0d %0d %0d %0d %0d\n", group.comb, group.alloc_first / 12,
              (group.alloc_end - group.alloc_first) / 12, group.first_sc, pass.window,
              group.pilots);
      foreach (group.users[i]) begin
        for (int p = 0; p < group.users[i].layers; p++) begin
          $fwrite(dump_file, "port %0d %0d %0d %0d\n", group.users[i].user, p,
                  group.users[i].shift(p), group.users[i].phase_step[p]);
        end
      end
      for (int k = 0; k < group.pilots; k++) begin
        $fwrite(dump_file, "z");
        for (int a = 0; a < MAX_ANT; a++) begin
          $fwrite(dump_file, " %0d %0d", group.z_re[k][a], group.z_im[k][a]);
        end
        $fwrite(dump_file, "\n");
      end
    end
  endfunction

  task automatic run_pass(fs_pass pass, string label);
    longint start;
    int expected_total;
    load(pass);
    dump_pass(pass);
    expected_total = pending();
    $display("%s: %0d groups, %0d beats, %0d estimates expected", label, pass.groups.size(),
             pass.beats.size(), expected_total);
    first_output_cycle = -1;
    last_prb_seen = 0;
    edge_error.delete();
    edge_power.delete();
    inside_error.delete();
    inside_power.delete();
    sat_cycles = 0;
    checking = 1;
    start = cycle;
    fork
      drive(pass);
      change_window(pass.window);
    join_none
    while ((pending() != 0 || model.fallback_masks.size() != 0 || busy != '0)
           && cycle < start + WATCHDOG_CYCLES) begin
      @(posedge clk);
      if ((cycle - start) % 20000 == 0) begin
        $display("  cycle %0d: %0d estimates pending", cycle - start, pending());
      end
    end
    wait fork;
    if (pending() != 0 || model.fallback_masks.size() != 0) begin
      fail($sformatf(
           "%s: %0d estimates and %0d fallbacks missing after %0d cycles",
           label,
           pending(),
           model.fallback_masks.size(),
           cycle - start
           ));
    end
    checking = 0;
    if (sat_cycles > 0) begin
      $display("%s: sat_event in %0d cycles, %0d model components beyond full scale", label,
               sat_cycles, model.clear_overflows);
    end
    if (model.clear_overflows > 0 && sat_cycles == 0) begin
      fail($sformatf(
           "%s: %0d components beyond full scale and no sat_event", label, model.clear_overflows));
    end
    if (model.near_limit == 0 && sat_cycles != 0) begin
      fail($sformatf(
           "%s: sat_event in %0d cycles with every component inside full scale", label, sat_cycles
           ));
    end
    report_edges(label);
    if (expected_total > 0) begin
      $display(
          "%s: first estimate %0d and last %0d cycles after the first beat, %0d and %0d after the last beat",
          label, first_output_cycle - pass_start_cycle, last_output_cycle - pass_start_cycle,
          first_output_cycle - last_input_cycle, last_output_cycle - last_input_cycle);
    end
  endtask

  // Give each port's error against the channel at its edge PRBs and inside
  function automatic void report_edges(string label);
    foreach (edge_error[key]) begin
      real edge_db;
      real inside_db;
      if (edge_power[key] <= 0.0 || !inside_power.exists(key) || inside_power[key] <= 0.0) continue;
      edge_db   = 10.0 * $log10(edge_error[key] / edge_power[key] + 1e-30);
      inside_db = 10.0 * $log10(inside_error[key] / inside_power[key] + 1e-30);
      if (edge_db > worst_edge_db) worst_edge_db = edge_db;
      if (edge_report) begin
        $display("%s: user %0d port %0d: edge PRBs %0.1f dB, inside %0.1f dB against the channel",
                 label, key / 4, key % 4, edge_db, inside_db);
        if (edge_bound_db < 0.0 && edge_db > edge_bound_db) begin
          fail($sformatf(
               "%s: user %0d port %0d edge EVM %0.1f dB above %0.1f dB",
               label,
               key / 4,
               key % 4,
               edge_db,
               edge_bound_db
               ));
        end
      end
    end
  endfunction

  function automatic void report_errors(string label);
    if (error_count > 0) begin
      $display("%s: error against the model rms %0.2f LSB, peak %0d LSB over %0d components",
               label, $sqrt(error_sum / error_count), error_peak, error_count);
      if ($sqrt(error_sum / error_count) > RMS_ERROR_LSB) begin
        fail($sformatf(
             "rms error %0.2f LSB above %0.1f", $sqrt(error_sum / error_count), RMS_ERROR_LSB));
      end
    end
    if (true_error_count > 0) begin
      $display("%s: mean squared error against the channel %0.1f dB of full scale", label,
               10.0 * $log10(true_error_sum / true_error_count / (32768.0 * 32768.0) + 1e-30));
    end
  endfunction

  // Pass builders
  function automatic fs_pass one_user(int ctx, int prb_start, int prb_count, int comb, int offset);
    fs_pass pass;
    fs_user u;
    pass = new(ctx, FSMOOTH_WINDOW_RESET);
    u = new(0, prb_start, prb_count, comb, offset, 1);
    pass.users.push_back(u);
    return pass;
  endfunction

  task automatic test_basic();
    fs_pass pass;
    pass = one_user(0, 10, 52, 2, 0);
    pass.users[0].phase_step[0] = 300;
    pass.noise = 0.01;
    run_pass(pass, "basic");
  endtask

  task automatic test_full();
    fs_pass pass;
    pass = new(0, FSMOOTH_WINDOW_RESET);
    for (int u = 0; u < 4; u++) begin
      fs_user user;
      user = new(u, 0, MAX_PRB, 4, u, 1);
      user.phase_step[0] = 200 * u - 300;
      pass.users.push_back(user);
    end
    run_pass(pass, "full load, 273 PRBs and four ports on four combs");
  endtask

  task automatic test_single();
    fs_pass pass;
    pass = one_user(0, 0, 256, 2, 0);
    run_pass(pass, "one user on 256 PRBs");
  endtask

  task automatic test_factor(int factor);
    fs_pass pass;
    fs_user wide;
    fs_user narrow;
    pass = new(0, FSMOOTH_WINDOW_RESET);
    if (factor == 7) begin
      wide   = new(0, 0, 259, 2, 0, 1);
      narrow = new(1, 259, 7, 2, 1, 1);
    end else begin
      narrow = new(0, 0, 13, 4, 2, 1);
      wide   = new(1, 13, 260, 2, 1, 1);
    end
    wide.phase_step[0]   = -500;
    narrow.phase_step[0] = 700;
    pass.users.push_back(wide);
    pass.users.push_back(narrow);
    pass.noise = 0.01;
    run_pass(pass, $sformatf("factor %0d", factor));
  endtask

  task automatic test_one_prb();
    fs_pass pass;
    fs_user tiny;
    fs_user other;
    pass  = new(0, FSMOOTH_WINDOW_RESET);
    other = new(0, 0, 24, 2, 0, 1);
    tiny  = new(1, 30, 1, 2, 1, 1);
    pass.users.push_back(other);
    pass.users.push_back(tiny);
    run_pass(pass, "one-PRB fallback");
    if (fallbacks_seen != 1) begin
      fail($sformatf("%0d fallback reports, expected 1", fallbacks_seen));
    end
  endtask

  task automatic test_offset();
    fs_pass pass;
    fs_user first;
    fs_user second;
    pass = new(0, FSMOOTH_WINDOW_RESET);
    first = new(0, 7, 41, 4, 3, 1);
    second = new(1, 60, 33, 8, 5, 1);
    first.phase_step[0] = -800;
    second.phase_step[0] = 900;
    pass.users.push_back(first);
    pass.users.push_back(second);
    pass.noise = 0.005;
    pass.window = 300;
    pass.fault_sc = 805;
    run_pass(pass, "nonzero comb offsets, a short window and a faulty pilot");
  endtask

  task automatic test_two_ports();
    fs_pass pass;
    fs_user first;
    fs_user second;
    pass = new(0, FSMOOTH_WINDOW_RESET);
    first = new(2, 20, 100, 2, 1, 1);
    second = new(5, 20, 100, 2, 1, 1);
    second.cshift[0] = 4;
    first.phase_step[0] = -1966;
    second.phase_step[0] = 1966;
    pass.users.push_back(first);
    pass.users.push_back(second);
    pass.noise = 0.005;
    run_pass(pass, "two shifted ports, +1 us and -1 us");
  endtask

  task automatic test_four_ports();
    fs_pass pass;
    fs_user first;
    fs_user second;
    pass = new(0, FSMOOTH_WINDOW_RESET);
    first = new(3, 40, 96, 2, 0, 2);
    second = new(9, 40, 96, 2, 0, 2);
    first.cshift[0] = 0;
    first.cshift[1] = 4;
    second.cshift[0] = 2;
    second.cshift[1] = 6;
    first.phase_step[0] = 400;
    first.phase_step[1] = -300;
    second.phase_step[0] = 100;
    second.phase_step[1] = -600;
    pass.users.push_back(first);
    pass.users.push_back(second);
    pass.noise = 0.005;
    run_pass(pass, "four ports on one comb");
  endtask

  task automatic test_backpressure();
    fs_pass pass;
    fs_user first;
    fs_user second;
    ready_percent = 40;
    gap_percent = 30;
    pass = new(0, FSMOOTH_WINDOW_RESET);
    first = new(0, 0, 60, 4, 0, 2);
    first.cshift[1] = 4;
    second = new(1, 30, 60, 4, 2, 1);
    pass.users.push_back(first);
    pass.users.push_back(second);
    run_pass(pass, "back-pressure");
    ready_percent = 100;
    gap_percent   = 0;
  endtask

  // Stop a pass in mid-flight by a flush or a reset, then run a clean one
  task automatic test_abort(bit by_reset);
    fs_pass pass;
    fs_pass next;
    longint start;
    pass = one_user(0, 0, 200, 2, 0);
    load(pass);
    checking = 1;
    stop_driver = 0;
    fork
      drive(pass);
    join_none
    repeat (1800) @(posedge clk);
    @(negedge clk);
    stop_driver = 1;
    if (by_reset) begin
      rst_n = 1'b0;
      quiet_after_flush = 1;
      repeat (3) @(posedge clk);
      if (seq_ready || chan_est_valid || fallback_valid || busy != '0) begin
        fail("outputs not quiet in reset");
      end
      @(negedge clk);
      rst_n = 1'b1;
    end else begin
      ctx_flush[0] = 1'b1;
      @(negedge clk);
      ctx_flush[0] = 1'b0;
      quiet_after_flush = 1;
    end
    wait fork;
    start = cycle;
    while (busy[0] && cycle < start + 64) @(posedge clk);
    if (busy[0]) fail("busy still high 64 cycles after the flush");
    repeat (5000) @(posedge clk);
    quiet_after_flush = 0;
    model.expected.delete();
    stop_driver = 0;
    $display("%s: pass stopped, running the next pass", by_reset ? "reset" : "flush");
    next = one_user(1, 5, 50, 4, 1);
    next.users[0].phase_step[0] = -250;
    run_pass(next, "after the stop");
  endtask

  // Flush nine passes in a row while a transform of the second is in an engine
  task automatic test_flush_burst();
    fs_pass pass;
    fs_pass next;
    longint start;
    quiet_after_flush = 1;
    for (int index = 0; index < 9; index++) begin
      pass = one_user(0, 0, 50, 2, 0);
      load(pass);
      stop_driver = 0;
      fork
        drive(pass);
      join_none

      // Wait for the pass to open, and on the second for its first transform
      start = cycle;
      while (!busy[0] && cycle < start + WATCHDOG_CYCLES) @(posedge clk);
      if (index == 1) begin
        while (dut.engine_busy == '0 && cycle < start + WATCHDOG_CYCLES) @(posedge clk);
        repeat (50) @(posedge clk);
      end else begin
        repeat (3) @(posedge clk);
      end
      if (!busy[0]) fail($sformatf("flush %0d: pass did not open", index + 1));
      $display("flush %0d: %0d cycles after the pass was loaded, engines busy %b", index + 1,
               cycle - start, dut.engine_busy);

      // Stop the driver and flush
      @(negedge clk);
      stop_driver  = 1;
      ctx_flush[0] = 1'b1;
      @(negedge clk);
      ctx_flush[0] = 1'b0;
      wait fork;
    end

    repeat (5000) @(posedge clk);
    quiet_after_flush = 0;
    model.expected.delete();
    model.fallback_masks.delete();
    stop_driver = 0;
    $display("flush burst: nine passes stopped, running the next pass");
    next = one_user(1, 5, 50, 4, 1);
    next.users[0].phase_step[0] = -250;
    run_pass(next, "after the burst");
  endtask

  // Draw passes of random regions, comb groups, shifts, timing and windows
  task automatic test_random(int passes);
    for (int index = 0; index < passes; index++) begin
      fs_pass pass;
      int     next_user;
      int     prb;
      int     regions;
      pass = new(index % 2, 64 + $urandom_range(960));
      pass.noise = 0.002 * $urandom_range(10);
      next_user = 0;
      prb = $urandom_range(20);
      regions = 1 + $urandom_range(2);
      for (int region = 0; region < regions && prb < MAX_PRB; region++) begin
        int comb;
        int count;
        int groups;
        int ports_left;
        int offsets[$];
        comb = 2 << $urandom_range(2);
        count = (region == 0 && $urandom_range(3) == 0) ? 1 + $urandom_range(2) :
            1 + $urandom_range(MAX_PRB / 2);
        if (prb + count > MAX_PRB) count = MAX_PRB - prb;
        groups = 1 + $urandom_range(((comb < 4) ? comb : 4) - 1);
        ports_left = 4;
        for (int offset = 0; offset < comb; offset++) offsets.push_back(offset);
        offsets.shuffle();
        for (int group = 0; group < groups && ports_left > 0; group++) begin
          int ports;
          int base_shift;
          int step;
          int placed;
          ports = 1 + $urandom_range(ports_left - 1);
          base_shift = $urandom_range(7);
          step = (ports == 1) ? 0 : ((ports == 2) ? 2 * (1 + $urandom_range(2)) : 2);
          placed = 0;
          while (placed < ports && next_user < MAX_USERS) begin
            fs_user u;
            int layers;
            layers = 1 + $urandom_range(ports - placed - 1);
            u = new(next_user, prb, count, comb, offsets[group], layers);
            for (int p = 0; p < layers; p++) begin
              int shift;
              shift = (base_shift + step * (placed + p)) % 8;
              u.cshift[p] = shift % 4;
              u.cover_bit[p] = shift / 4;
              u.phase_step[p] = $urandom_range(4000) - 2000;
            end
            pass.users.push_back(u);
            next_user++;
            placed += layers;
          end
          ports_left -= ports;
        end
        prb += count + $urandom_range(10);
      end
      ready_percent = 50 + $urandom_range(50);
      gap_percent   = $urandom_range(30);
      run_pass(pass, $sformatf("random pass %0d", index));
    end
    ready_percent = 100;
    gap_percent   = 0;
  endtask

  // Groups of two to four ports of one user, every relative shift set on every
  // shift of port 0, one group on each of eight PRB regions
  task automatic test_ports(int comb);
    int sets[7][4] = '{
        '{0, 2, 0, 0},
        '{0, 4, 0, 0},
        '{0, 6, 0, 0},
        '{0, 2, 4, 0},
        '{0, 2, 6, 0},
        '{0, 4, 6, 0},
        '{0, 2, 4, 6}
    };
    int sizes[7] = '{2, 2, 2, 3, 3, 3, 4};
    edge_report = 1;
    for (int set = 0; set < 7; set++) begin
      for (int flat = 1; flat >= 0; flat--) begin
        fs_pass pass;
        pass = new((2 * set + flat) % 2, FSMOOTH_WINDOW_RESET);
        for (int base = 0; base < 8; base++) begin
          fs_user u;
          u = new(base, 2 + 33 * base, 30, comb, base % comb, sizes[set]);
          for (int p = 0; p < sizes[set]; p++) begin
            int shift;
            shift = (base + sets[set][p]) % 8;
            u.cshift[p] = shift % 4;
            u.cover_bit[p] = shift / 4;
            u.phase_step[p] = 150 * (base - 4);
          end
          if (flat == 1) u.flat_phases(0.2);
          else u.pedestrian_a(0.15);
          pass.users.push_back(u);
        end
        edge_bound_db = (flat == 1) ? -40.0 : 0.0;
        run_pass(pass, $sformatf(
                 "D=%0d, %0d ports at relative shifts %0d %0d %0d %0d, %s",
                 comb,
                 sizes[set],
                 sets[set][0],
                 sets[set][1],
                 sets[set][2],
                 sets[set][3],
                 (flat == 1) ? "flat" : "Pedestrian-A"
                 ));
      end
    end
    edge_bound_db = 0.0;
    $display("ports D=%0d: worst edge EVM %0.1f dB", comb, worst_edge_db);
  endtask

  // Two users on one comb-2 group whose timing offsets differ
  task automatic test_ports_users();
    int offsets[2] = '{491, 1966};
    edge_report = 1;
    foreach (offsets[o]) begin
      for (int flat = 1; flat >= 0; flat--) begin
        fs_pass pass;
        fs_user first;
        fs_user second;
        pass = new(o % 2, FSMOOTH_WINDOW_RESET);
        first = new(1, 30, 48, 2, 1, 1);
        second = new(4, 30, 48, 2, 1, 2);
        second.cshift[0] = 2;
        second.cshift[1] = 2;
        second.cover_bit[1] = 1;
        first.phase_step[0] = 200;
        second.phase_step[0] = 200 - offsets[o];
        second.phase_step[1] = 200 - offsets[o];
        if (flat == 1) begin
          first.flat_phases(0.2);
          second.flat_phases(0.2);
        end else begin
          first.pedestrian_a(0.15);
          second.pedestrian_a(0.15);
        end
        pass.users.push_back(first);
        pass.users.push_back(second);
        run_pass(pass, $sformatf(
                 "two users, relative phase step %0d, %s",
                 -offsets[o],
                 (flat == 1) ? "flat" : "Pedestrian-A"
                 ));
      end
    end
  endtask

  // The widest edges of the table, four ports on 77 PRBs at D = 2 and 45 at D = 4
  task automatic test_ports_wide();
    int combs [2] = '{2, 4};
    int counts[2] = '{77, 45};
    edge_report = 1;
    foreach (combs[c]) begin
      fs_pass pass;
      fs_user u;
      pass = new(c, FSMOOTH_WINDOW_RESET);
      u = new(6, 100, counts[c], combs[c], 0, 4);
      for (int p = 0; p < 4; p++) begin
        u.cshift[p] = (1 + 2 * p) % 4;
        u.cover_bit[p] = ((1 + 2 * p) % 8) / 4;
        u.phase_step[p] = -700;
      end
      u.flat_phases(0.2);
      pass.users.push_back(u);
      edge_bound_db = -40.0;
      run_pass(pass, $sformatf("four ports on %0d PRBs at D=%0d", counts[c], combs[c]));
    end
    edge_bound_db = 0.0;
  endtask

  // Noise-only estimates on a flat channel against the term L/M
  task automatic test_noise(int realizations);
    fs_pass pass;
    real    mse;
    real    noise_power;
    real    ratio;
    for (int r = 0; r < realizations; r++) begin
      pass = one_user(0, 20, 100, 2, 0);
      pass.users[0].flat_channel(0.25);
      pass.noise = 0.05;
      true_error_sum = 0.0;
      true_error_count = 0;
      run_pass(pass, $sformatf("noise realization %0d", r));
      noise_sum += true_error_sum;
      noise_count += true_error_count;
    end
    noise_power = (0.05 * 32768.0) * (0.05 * 32768.0);
    mse = noise_sum / noise_count;
    ratio = mse / noise_power / model.noise_term;
    $display(
        "noise: mean squared error %0.4f of the input noise, term L/M %0.4f, ratio %0.4f over %0d realizations",
        mse / noise_power, model.noise_term, ratio, realizations);
    if (ratio > 1.0 + NOISE_TOLERANCE || ratio < 1.0 - NOISE_TOLERANCE) begin
      fail($sformatf("noise term ratio %0.4f outside 5%%", ratio));
    end
  endtask

  initial begin
    int seed;
    int realizations;
    int comb_arg;
    string dump_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("realizations=%d", realizations)) realizations = 8;
    if (!$value$plusargs("reports=%d", max_reports)) max_reports = 20;
    if (!$value$plusargs("comb=%d", comb_arg)) comb_arg = 2;
    dump_file   = 0;
    dump_passes = 0;
    // Check the multi-port runs against the NumPy model too
    if (test_name.substr(0, 4) == "ports") begin
      dump_name = $sformatf("build/fsmooth/%s_%0d_dump.txt", test_name, seed);
    end
    void'($value$plusargs("dump=%s", dump_name));
    if (dump_name != "") begin
      dump_file = $fopen(dump_name, "w");
      if (dump_file == 0) fail($sformatf("cannot open %s", dump_name));
      else $display("tb_fsmooth: writing the passes and estimates to %s", dump_name);
    end
    void'($urandom(seed));
    model = new();
    errors = 0;
    outputs_seen = 0;
    fallbacks_seen = 0;
    error_sum = 0.0;
    error_count = 0;
    error_peak = 0;
    true_error_sum = 0.0;
    true_error_count = 0;
    noise_sum = 0.0;
    noise_count = 0;
    checking = 0;
    ready_percent = 100;
    gap_percent = 0;
    quiet_after_flush = 0;
    stop_driver = 0;
    edge_report = 0;
    edge_bound_db = 0.0;
    worst_edge_db = -400.0;
    ctx_cfg = '0;
    ctx_flush = '0;
    port_timing = '0;
    window_len = FSMOOTH_WINDOW_RESET;
    seq_valid = 1'b0;
    seq = '0;
    model_ctx = '0;
    $display("tb_fsmooth: test %s, seed %0d", test_name, seed);
    reset_dut();
    case (test_name)
      "basic": test_basic();
      "full": test_full();
      "single": test_single();
      "factor7": test_factor(7);
      "factor13": test_factor(13);
      "one_prb": test_one_prb();
      "offset": test_offset();
      "two_ports": test_two_ports();
      "four_ports": test_four_ports();
      "backpressure": test_backpressure();
      "flush": test_abort(0);
      "reset": test_abort(1);
      "flush_burst": test_flush_burst();
      "random": test_random(6);
      "ports": test_ports(comb_arg);
      "ports_users": test_ports_users();
      "ports_wide": test_ports_wide();
      "noise": begin
        if (realizations > 8) begin
          $display("noise: long count of %0d realizations, a run outside make test", realizations);
        end
        test_noise(realizations);
      end
      default: fail($sformatf("no test named %s", test_name));
    endcase
    report_errors(test_name);
    if (dump_file != 0) begin
      int status;
      $fclose(dump_file);
      $display("python3 dv/unit/fsmooth/edge_model.py --check %s", dump_name);
      status = $system($sformatf("python3 dv/unit/fsmooth/edge_model.py --check %s", dump_name));
      if (status != 0) fail("the NumPy model check of the estimates failed");
    end
    if (errors == 0) begin
      $display("PASS tb_fsmooth %s: %0d estimates checked", test_name, outputs_seen);
    end else begin
      $display("FAIL tb_fsmooth %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
