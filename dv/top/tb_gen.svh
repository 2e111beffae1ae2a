// Slot generator, channel and sample synthesis

class tb_gen;
  tb_rng         rng;
  int unsigned   slot_seq;

  // Knobs
  int            force_comb             = -1;
  int            force_offset           = -1;
  int            force_modulation       = -1;
  int            force_rx_mode          = -1;
  bit            even_prb_start         = 1'b0;
  tb_chan_kind_e chan_kind              = CHAN_FLAT;
  real           max_timing_offset      = 0.0;
  bit            offset_needs_pairs     = 1'b1;
  real           linear_slope           = 0.0;

  // Tapped delay line of the selective channel (delays in seconds, powers in dB)
  real           tap_delay         [$];
  real           tap_power_db      [$];

  // Faded tap gains of a channel file, by realization, symbol, tap and antenna
  string         faded_path;
  real           faded_delay       [$];
  cplx_t         faded_gain        [$];
  int unsigned   faded_antennas;
  int unsigned   faded_count;
  int unsigned   faded_next;

  function new(tb_rng rng);
    this.rng = rng;
  endfunction

  // Split a total into parts, positive unless zero is allowed
  function void split(int unsigned total, int unsigned parts, bit allow_zero, ref int sizes[$]);
    int cuts[$];
    sizes.delete();
    if (allow_zero) begin
      for (int i = 0; i < int'(parts) - 1; i++) cuts.push_back(rng.range(0, total));
    end else begin
      int pool[$];
      for (int i = 1; i < int'(total); i++) pool.push_back(i);
      for (int i = 0; i < int'(parts) - 1; i++) begin
        int pick = rng.range(0, pool.size() - 1);
        cuts.push_back(pool[pick]);
        pool.delete(pick);
      end
    end
    cuts.sort();
    cuts.push_front(0);
    cuts.push_back(total);
    for (int i = 0; i < int'(parts); i++) sizes.push_back(cuts[i+1] - cuts[i]);
  endfunction

  function cplx_t gauss_cplx(real variance);
    real sigma = $sqrt(variance / 2.0);
    return c_make(sigma * rng.gauss(), sigma * rng.gauss());
  endfunction

  // Draw a QPSK pilot value of unit modulus
  function cplx16_t qpsk16();
    cplx16_t value;
    value.re = rng.chance(50) ? 16'sd23170 : -16'sd23170;
    value.im = rng.chance(50) ? 16'sd23170 : -16'sd23170;
    return value;
  endfunction

  // Draw a unit-power square QAM symbol
  function cplx_t qam(int unsigned bits);
    int  levels = 1 << (bits / 2);
    real norm = $sqrt(2.0 * real'(levels * levels - 1) / 3.0);
    int  i_level = rng.range(0, levels - 1);
    int  q_level = rng.range(0, levels - 1);
    return c_make(real'(2 * i_level - levels + 1) / norm, real'(2 * q_level - levels + 1) / norm);
  endfunction

  // Make a slot with random users on disjoint PRBs
  function tb_slot make_slot(int unsigned slot, int unsigned carrier_prb, int unsigned num_users,
                             logic [13:0] pilot_mask);
    tb_slot result = new();
    int sizes[$];
    int gaps[$];
    int unsigned prb = 0;
    result.slot            = slot;
    result.carrier_prb     = carrier_prb;
    result.pilot_mask      = pilot_mask;
    result.job_id          = 32'h1000 + slot_seq;
    result.num_users_field = num_users;
    result.desc_addr       = addr_t'(40'h00_1000_0000 + (slot_seq % 64) * 40'h400);
    if (num_users > carrier_prb) num_users = carrier_prb;
    split(rng.range(num_users, carrier_prb), num_users, 1'b0, sizes);
    begin
      int used = 0;
      foreach (sizes[i]) used += sizes[i];
      split(carrier_prb - used, num_users + 1, 1'b1, gaps);
    end
    for (int u = 0; u < int'(num_users); u++) begin
      tb_user user = new();
      prb += gaps[u];
      if (!user.randomize()) tb_error("user randomize failed");
      if (force_comb >= 0) user.comb = force_comb;
      if (force_offset >= 0) user.comb_offset = force_offset % user.comb_factor();
      else if (user.comb_offset >= user.comb_factor()) user.comb_offset = 0;
      if (force_modulation >= 0) user.modulation = force_modulation;
      if (force_rx_mode >= 0) user.rx_mode = force_rx_mode;
      user.index       = u;
      user.prb_start   = prb;
      user.prb_count   = sizes[u];
      user.pilot_addr  = addr_t'(40'h00_2000_0000 + (slot_seq % 64) * 40'h10_0000 + u * 40'h1_0000);
      user.report_addr = addr_t'(40'h00_4000_0000 + (slot_seq % 64) * 40'h10_0000 + u * 40'h8000);
      if (even_prb_start && user.prb_start % 2 == 1 && user.comb == 2) begin
        user.comb_offset = (user.comb_offset + 4) % 8;
      end
      prb += sizes[u];
      make_channel(user);
      result.users.push_back(user);
    end
    slot_seq++;
    return result;
  endfunction

  // Make a slot without users, to which a test adds its own
  function tb_slot empty_slot(int unsigned slot, int unsigned carrier_prb, logic [13:0] pilot_mask);
    tb_slot result = new();
    result.slot            = slot;
    result.carrier_prb     = carrier_prb;
    result.pilot_mask      = pilot_mask;
    result.job_id          = 32'h1000 + slot_seq;
    result.num_users_field = 0;
    result.desc_addr       = addr_t'(40'h00_1000_0000 + (slot_seq % 64) * 40'h400);
    slot_seq++;
    return result;
  endfunction

  // Add a user on given PRBs, comb and ports, with cyclic shift and cover of each port
  function tb_user add_user(tb_slot slot, int unsigned prb_start, int unsigned prb_count,
                            int unsigned comb, int unsigned offset, int unsigned layers,
                            int shifts[4], logic [3:0] covers, int unsigned rx_mode);
    tb_user user = new();
    int unsigned seq = int'((slot.desc_addr - 40'h00_1000_0000) / 40'h400);
    user.comb        = comb;
    user.comb_offset = offset;
    user.sym_first   = 0;
    user.sym_last    = 13;
    user.modulation  = (force_modulation >= 0) ? force_modulation : 4;
    user.layers      = layers;
    user.cover_code  = covers;
    user.cshift      = '0;
    for (int p = 0; p < 4; p++) user.cshift[p] = 4'(shifts[p]);
    user.rx_mode     = rx_mode;
    user.index       = slot.users.size();
    user.prb_start   = prb_start;
    user.prb_count   = prb_count;
    user.pilot_addr  = addr_t'(40'h00_2000_0000 + seq * 40'h10_0000 + user.index * 40'h1_0000);
    user.report_addr = addr_t'(40'h00_4000_0000 + user.index * 40'h1000);
    make_channel(user);
    slot.users.push_back(user);
    slot.num_users_field = slot.users.size();
    return user;
  endfunction

  function void make_channel(tb_user user);
    user.chan_kind = chan_kind;
    user.taps.delete();
    user.timing_offset = (max_timing_offset > 0.0) ? (2.0 * rng.uniform() - 1.0) * max_timing_offset : 0.0;
    // Keep the offset only where the allocation holds two estimates at the measurement spacing
    if (offset_needs_pairs && (12 * user.prb_count < 5 * user.comb_factor()))
      user.timing_offset = 0.0;
    if (chan_kind == CHAN_FADED) begin
      assign_faded(user);
    end else if (chan_kind == CHAN_TAPS) begin
      real total = 0.0;
      foreach (tap_power_db[t]) total += $pow(10.0, tap_power_db[t] / 10.0);
      foreach (tap_delay[t]) begin
        tb_tap_t tap;
        tap.delay = tap_delay[t];
        for (int p = 0; p < int'(MAX_LAYERS); p++) begin
          for (int a = 0; a < int'(MAX_ANT); a++) begin
            tap.gain[p][a] = gauss_cplx($pow(10.0, tap_power_db[t] / 10.0) / total);
          end
        end
        user.taps.push_back(tap);
      end
    end else begin
      tb_tap_t tap;
      tap.delay = 0.0;
      for (int p = 0; p < int'(MAX_LAYERS); p++) begin
        for (int a = 0; a < int'(MAX_ANT); a++) begin
          tap.gain[p][a]   = gauss_cplx(1.0);
          user.slope[p][a] = gauss_cplx(linear_slope * linear_slope);
        end
      end
      user.taps.push_back(tap);
    end
  endfunction

  // Read the tap gains of a channel file written by dv/model/make_cases.py
  function void load_faded(string path);
    int    fd;
    int    taps;
    int    total;
    string key;
    string title;
    faded_path = path;
    faded_delay.delete();
    faded_gain.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open channel file %s", path));
      return;
    end

    // Read the header
    void'($fgets(title, fd));
    void'($fscanf(fd, "%s %d", key, taps));
    void'($fscanf(fd, "%s %d", key, faded_antennas));
    void'($fscanf(fd, "%s %d", key, faded_count));
    void'($fscanf(fd, "%s", key));
    for (int t = 0; t < taps; t++) begin
      real delay;
      void'($fscanf(fd, "%f", delay));
      faded_delay.push_back(delay);
    end

    // Read the gains
    total = int'(faded_count) * int'(SYMS_PER_SLOT) * taps * int'(faded_antennas);
    for (int i = 0; i < total; i++) begin
      real value_re;
      real value_im;
      if ($fscanf(fd, "%f %f", value_re, value_im) != 2) begin
        tb_error($sformatf("channel file %s ends after %0d of %0d gains", path, i, total));
        break;
      end
      faded_gain.push_back(c_make(value_re, value_im));
    end
    $fclose(fd);
    faded_next = 0;
  endfunction

  // Give a user the next realization of the channel file, and each further
  // port the realization after that of the port before
  function void assign_faded(tb_user user);
    int unsigned taps = faded_delay.size();
    if (faded_count == 0) begin
      tb_error("no faded channel loaded");
      return;
    end
    user.realization = int'(faded_next % faded_count);
    faded_next++;
    for (int sym = 0; sym < int'(SYMS_PER_SLOT); sym++) begin
      user.faded_taps[sym].delete();
      for (int t = 0; t < int'(taps); t++) begin
        tb_tap_t tap;
        tap.delay = faded_delay[t];
        for (int p = 0; p < int'(MAX_LAYERS); p++) begin
          int realization = (user.realization + p) % int'(faded_count);
          int base = ((realization * int'(SYMS_PER_SLOT) + sym) * int'(taps) + t) *
              int'(faded_antennas);
          for (int a = 0; a < int'(MAX_ANT); a++) begin
            tap.gain[p][a] = (a < int'(faded_antennas)) ? faded_gain[base+a] : c_make(0.0, 0.0);
          end
        end
        user.faded_taps[sym].push_back(tap);
      end
    end
  endfunction

  // Fill pilot sequences of every user for its pilot symbols. Users of one comb
  // group get the same base sequence, as the host must give them for their
  // cover and shift codes to stay orthogonal.
  function void make_pilots(tb_slot slot);
    foreach (slot.users[u]) begin
      tb_user user = slot.users[u];
      int unsigned d = user.comb_factor();
      int unsigned first = (user.comb_offset + d - (user.first_sc() % d)) % d;
      int group = -1;
      for (int k = 0; k < u; k++) begin
        tb_user other = slot.users[k];
        if (other.comb == user.comb && other.comb_offset == user.comb_offset &&
            other.prb_start == user.prb_start && other.prb_count == user.prb_count) begin
          group = k;
          break;
        end
      end
      user.sequence_count = (12 * user.prb_count + d - 1 - first) / d;
      if (group >= 0) begin
        user.pilots = slot.users[group].pilots;
        continue;
      end
      for (int p = 0; p < int'(MAX_PILOT_SYMS); p++) begin
        user.pilots[p].delete();
        for (int k = 0; k < int'(user.sequence_count); k++) user.pilots[p].push_back(qpsk16());
      end
    end
  endfunction

  // Code value W[m] of the pilot codes
  function cplx16_t code16(int unsigned m);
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

  // Build the received samples of every symbol: every port of every user
  // active in the symbol adds its channel times its pilot or data value
  function void synthesize(tb_slot slot);
    int unsigned nsc = slot.num_sc();
    for (int sym = 0; sym < int'(SYMS_PER_SLOT); sym++) begin
      bit pilot_sym = slot.is_pilot_symbol(sym);
      int unsigned pidx = slot.pilot_index(sym);
      cplx_t sum[];
      bit carries_pilot[];
      sum = new[nsc * MAX_ANT];
      carries_pilot = new[nsc];
      foreach (sum[i]) sum[i] = c_make(0.0, 0.0);
      slot.rx[sym].delete();
      foreach (slot.users[u]) begin
        tb_user user = slot.users[u];
        bit active = sym >= int'(user.sym_first) && sym <= int'(user.sym_last);
        user.data[sym].delete();
        for (int sc = int'(user.first_sc()); sc < int'(user.end_sc()) && sc < int'(nsc); sc++) begin
          for (int p = 0; p < int'(user.layers) && p < int'(MAX_LAYERS); p++) begin
            cplx_t t = c_make(0.0, 0.0);
            if (active && pilot_sym) begin
              int unsigned d = user.comb_factor();
              int unsigned first = user.first_pilot_sc();
              if (sc % d == user.comb_offset && sc >= int'(first)) begin
                int unsigned k = (sc - first) / d;
                int unsigned rel = pidx - slot.first_pilot_index(user);
                if (k < user.sequence_count && rel < MAX_PILOT_SYMS && k < user.pilots[rel].size()) begin
                  cplx_t code = c_expj(TB_PI * real'((user.shift(p) * k) % 8) / 4.0);
                  t = c_scale(c_mul(c_from16(user.pilots[rel][k]), code), slot.amplitude);
                  carries_pilot[sc] = 1'b1;
                end
              end
            end else if (active) begin
              cplx_t x = qam(slot.qam_bits > 0 ? slot.qam_bits : user.modulation);
              user.data[sym].push_back(x);
              t = c_scale(x, slot.amplitude);
            end
            if (t.re == 0.0 && t.im == 0.0) continue;
            for (int a = 0; a < int'(MAX_ANT); a++) begin
              sum[sc*MAX_ANT+a] =
                  c_add(sum[sc*MAX_ANT+a], c_mul(user.response_at(p, sym, a, sc), t));
            end
          end
        end
      end

      // Add the unscheduled interferer, one QPSK symbol an RE on every antenna
      if (slot.interferer_amplitude > 0.0) begin
        for (int sc = 0; sc < int'(nsc); sc++) begin
          cplx_t s = c_scale(c_from16(qpsk16()), slot.interferer_amplitude);
          for (int a = 0; a < int'(MAX_ANT); a++)
          sum[sc*MAX_ANT+a] = c_add(sum[sc*MAX_ANT+a], c_mul(slot.interferer_gain[a], s));
        end
      end
      for (int sc = 0; sc < int'(nsc); sc++) begin
        real phase = (slot.shaped_pilot_noise && pilot_sym) ? 2.0 * TB_PI * rng.uniform() : 0.0;
        for (int a = 0; a < int'(MAX_ANT); a++) begin
          cplx_t y = sum[sc*MAX_ANT+a];
          if (slot.shaped_pilot_noise && pilot_sym) begin
            if (!carries_pilot[sc] && a == 0)
              y = c_add(y, c_scale(c_expj(phase), slot.noise_sigma));
          end else if (slot.noise_sigma > 0.0) begin
            y = c_add(y, gauss_cplx(slot.noise_sigma * slot.noise_sigma));
          end
          slot.rx[sym].push_back(c_to16(y));
        end
      end
    end
  endfunction
endclass
