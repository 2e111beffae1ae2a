// DFT smoothing tests

class tb_dft_suite extends tb_suite;
  function new(tb_env env);
    super.new(env);
  endfunction

  // Slot with no users yet, placed by hand afterwards
  function tb_slot empty_dft_slot(int unsigned carrier_prb, logic [13:0] mask);
    tb_slot slot = env.gen.make_slot(env.next_slot, carrier_prb, 1, mask);
    slot.users.delete();
    slot.num_users_field = 0;
    return slot;
  endfunction

  // Add a single-layer user to a slot
  function tb_user place_user(tb_slot slot, int unsigned prb_start, int unsigned prb_count,
                              int unsigned comb, int unsigned offset, int unsigned policy,
                              int unsigned cshift = 0);
    tb_user user = new();
    int unsigned serial = slot.job_id - 32'h1000;
    if (!user.randomize()) tb_error("user randomize failed");
    user.comb        = comb;
    user.comb_offset = offset;
    user.cover0      = 1'b0;
    user.cshift0     = cshift;
    user.post_randomize();
    user.index = slot.users.size();
    user.prb_start = prb_start;
    user.prb_count = prb_count;
    user.est_policy = policy;
    user.pilot_addr  = addr_t'(40'h00_2000_0000 + (serial % 64) * 40'h10_0000 +
                              user.index * 40'h1_0000);
    user.report_addr = addr_t'(40'h00_4000_0000 + user.index * 40'h1000);
    env.gen.make_channel(user);
    slot.users.push_back(user);
    slot.num_users_field = slot.users.size();
    return user;
  endfunction

  // Finish a hand-made slot and queue it
  function void launch(tb_slot slot, real noise);
    slot.noise_sigma = noise;
    env.prepare(slot);
    env.plan(slot);
    foreach (slot.users[u]) begin
      tb_user user = slot.users[u];
      string  policy = (user.est_policy == EST_DFT) ? "DFT" : "linear";
      string  outcome = user.accepted ? "accepted" : "rejected";
      if (user.accepted && user.est_policy == EST_DFT && !tb_fsmooth_model::smoothed(user))
        outcome = "accepted, linear fallback";
      env.progress($sformatf(
                   "slot %0d user %0d: PRBs %0d+%0d, D=%0d offset %0d, %s, %s",
                   slot.slot,
                   u,
                   user.prb_start,
                   user.prb_count,
                   user.comb_factor(),
                   user.comb_offset,
                   policy,
                   outcome
                   ));
    end
  endfunction

  // Random users on disjoint PRBs, every second one DFT-smoothed
  function tb_slot mixed_slot(int unsigned carrier_prb, int unsigned users, logic [13:0] mask,
                              real noise);
    tb_slot slot = env.gen.make_slot(env.next_slot, carrier_prb, users, mask);
    foreach (slot.users[u]) slot.users[u].est_policy = (u % 2 == 0) ? EST_DFT : EST_LINEAR;
    launch(slot, noise);
    return slot;
  endfunction

  task set_window(int unsigned samples);
    env.axil.wr(REG_FSMOOTH_WINDOW, samples);
    env.model.fsmooth.window_len = samples;
    env.progress($sformatf("FSMOOTH_WINDOW %0d samples", samples));
  endtask

  // Fail a run whose users validation would refuse in this release
  function void require_accepted(tb_slot slot);
    foreach (slot.users[u]) begin
      if (!slot.users[u].accepted)
        tb_error($sformatf("slot %0d user %0d is rejected, the run needs it accepted", slot.slot, u
                 ));
    end
  endfunction

  function void report_model();
    env.progress($sformatf(
                 "smoothing model: %0d comb group passes, %0d transforms",
                 env.model.fsmooth.calls,
                 env.model.fsmooth.transforms
                 ));
  endfunction

  // ----------------------------------------------------------------------
  // Estimator per user
  // ----------------------------------------------------------------------
  task test_dft_mixed();
    env.gen.chan_kind         = CHAN_TAPS;
    env.gen.tap_delay         = '{0.0, 0.11e-6, 0.19e-6, 0.41e-6};
    env.gen.tap_power_db      = '{0.0, -9.7, -19.2, -22.8};
    env.gen.max_timing_offset = 1.0e-6;
    setup(48);
    for (int i = 0; i < 3; i++) begin
      void'(mixed_slot(48, env.rng.range(3, 6), pilot_patterns[i], 0.002));
    end
    env.run_planned();
    finish_checks();
    report_model();
  endtask

  // Sub-bands: 259 and 260 PRBs beside 7 and 13
  task test_dft_factor(int unsigned factor);
    tb_slot slot;
    int unsigned big = (factor == 7) ? 259 : 260;
    env.gen.chan_kind    = CHAN_TAPS;
    env.gen.tap_delay    = '{0.0, 0.3e-6, 0.7e-6};
    env.gen.tap_power_db = '{0.0, -3.0, -6.0};
    setup(TCE_CFG.max_prb);
    slot = empty_dft_slot(TCE_CFG.max_prb, 14'b00_1000_0000_0100);
    void'(place_user(slot, 0, big, 0, 1, EST_DFT));
    void'(place_user(slot, big, factor, 1, 2, EST_DFT));
    if (big + 2 * factor <= TCE_CFG.max_prb)
      void'(place_user(slot, big + factor, factor, 0, 0, EST_LINEAR));
    launch(slot, 0.002);
    slot = empty_dft_slot(TCE_CFG.max_prb, 14'b00_0000_0000_1000);
    void'(place_user(slot, 0, factor, 1, 3, EST_DFT));
    void'(place_user(slot, factor, big, 2, 5, EST_DFT));
    launch(slot, 0.002);
    env.run_planned();
    finish_checks();
    report_model();
  endtask

  // Allocations below the comb factor, which fall back to linear interpolation
  task test_dft_one_prb();
    tb_slot slot;
    setup(32);
    slot = empty_dft_slot(32, 14'b00_1001_0010_0100);
    void'(place_user(slot, 0, 1, 0, 1, EST_DFT));
    void'(place_user(slot, 1, 1, 1, 2, EST_DFT));
    void'(place_user(slot, 2, 1, 2, 5, EST_DFT));
    void'(place_user(slot, 3, 3, 1, 0, EST_DFT));
    void'(place_user(slot, 6, 7, 2, 3, EST_DFT));
    void'(place_user(slot, 13, 2, 0, 0, EST_DFT));
    void'(place_user(slot, 15, 4, 1, 1, EST_DFT));
    void'(place_user(slot, 19, 8, 2, 6, EST_DFT));
    void'(place_user(slot, 27, 1, 0, 0, EST_LINEAR));
    launch(slot, 0.002);
    env.run_planned();
    finish_checks();
    report_model();
  endtask

  // Comb offsets that leave the first and last pilots inside the allocation
  task test_dft_offset();
    tb_slot slot;
    env.gen.chan_kind         = CHAN_TAPS;
    env.gen.tap_delay         = '{0.0, 0.2e-6, 0.8e-6};
    env.gen.tap_power_db      = '{0.0, -4.0, -8.0};
    env.gen.max_timing_offset = 0.5e-6;
    setup(64);
    set_window(300);
    slot = empty_dft_slot(64, 14'b00_1000_0001_0000);
    void'(place_user(slot, 1, 19, 1, 1, EST_DFT));
    void'(place_user(slot, 21, 23, 2, 5, EST_DFT));
    void'(place_user(slot, 45, 17, 1, 2, EST_DFT));
    launch(slot, 0.002);
    env.run_planned();
    finish_checks();
    report_model();
  endtask

  // ----------------------------------------------------------------------
  // Smoothing noise term against L / P_t
  // ----------------------------------------------------------------------
  task test_dft_noise(int unsigned realizations);
    real sigma = 0.01;
    int unsigned per_slot = 4 * 4 * TCE_CFG.num_antennas;
    int unsigned count = (realizations + per_slot - 1) / per_slot;
    tb_band_plan_t bands = env.model.fsmooth.plan(2, 32);
    int unsigned length = (2 * bands.points * FSMOOTH_WINDOW_RESET) >> 12;
    real expected = real'(length) / real'(bands.points);
    real measured;
    env.measure_mse = 1'b1;
    setup(128);
    env.progress($sformatf(
                 "D=2, 32 PRBs a user, P_t %0d, L %0d: %0d slots of 4 users, %0d realizations",
                 bands.points,
                 length,
                 count,
                 count * per_slot
                 ));
    // Run in batches, because descriptors and pilots of more than 64 queued
    // slots would overwrite each other in the memory model
    for (int i = 0; i < int'(count); i++) begin
      tb_slot slot = empty_dft_slot(128, 14'b00_1001_0010_0001);
      slot.amplitude = 0.125;
      for (int u = 0; u < 4; u++) void'(place_user(slot, 32 * u, 32, 0, u % 2, EST_DFT));
      slot.noise_sigma = sigma;
      env.prepare(slot);
      env.plan(slot);
      if (i % 32 == 31 && i + 1 < int'(count)) begin
        env.run_planned();
        env.progress($sformatf("%0d of %0d slots done", i + 1, count));
      end
    end
    env.run_planned();
    finish_checks();
    if (env.mse_count[0][EST_INTERP] == 0) begin
      tb_error("no smoothed estimates measured");
      return;
    end
    measured = env.mse_sum[0][EST_INTERP] / real'(env.mse_count[0][EST_INTERP]) / (sigma * sigma);
    env.progress($sformatf(
                 "smoothing noise term %0.6f of sigma^2, L/P_t %0.6f, ratio %0.4f over %0d samples",
                 measured,
                 expected,
                 measured / expected,
                 env.mse_count[0][EST_INTERP]
                 ));
    if (measured / expected > 1.05 || measured / expected < 0.95)
      tb_error("smoothing noise term off L/P_t by more than 5%");
  endtask

  // ----------------------------------------------------------------------
  // Smoothed estimates against the double-precision model
  // ----------------------------------------------------------------------
  task test_dft_numpy();
    tb_slot slot;
    env.gen.chan_kind         = CHAN_TAPS;
    env.gen.tap_delay         = '{0.0, 0.31e-6, 0.71e-6, 1.09e-6, 1.73e-6, 2.51e-6};
    env.gen.tap_power_db      = '{0.0, -1.0, -9.0, -10.0, -15.0, -20.0};
    env.gen.max_timing_offset = 1.5e-6;
    setup(96);
    slot = empty_dft_slot(96, 14'b00_1000_0010_0100);
    void'(place_user(slot, 0, 40, 0, 1, EST_DFT));
    void'(place_user(slot, 40, 33, 1, 2, EST_DFT, 6));
    void'(place_user(slot, 73, 23, 2, 7, EST_DFT, 3));
    launch(slot, 0.004);
    env.run_planned();
    finish_checks();
    check_double(slot);
  endtask

  // Dump the smoothed groups of a slot and check them in double precision
  task check_double(tb_slot slot);
    string dump = $sformatf("build/top/%s_dump.txt", env.name);
    int    status;
    void'($value$plusargs("dump=%s", dump));
    write_dump(slot, dump);
    env.progress($sformatf("python3 dv/model/check_dft.py %s", dump));
    status = $system($sformatf("python3 dv/model/check_dft.py %s", dump));
    if (status != 0) tb_error("the double-precision check of the smoothed estimates failed");
  endtask

  // Write the sequences, parameters, true channels and seen estimates of
  // every smoothed comb group and pass
  function void write_dump(tb_slot slot, string name);
    int fd;
    for (int i = name.len() - 1; i > 0; i--) begin
      if (name[i] == "/") begin
        void'($system($sformatf("mkdir -p %s", name.substr(0, i - 1))));
        break;
      end
    end
    fd = $fopen(name, "w");
    if (fd == 0) begin
      tb_error($sformatf("cannot write %s", name));
      return;
    end
    $fwrite(fd, "# smoothed comb groups of a %s run\n", env.name);
    foreach (slot.users[u]) begin
      tb_user lead = slot.users[u];
      tb_user members[$];
      int d = lead.comb_factor();
      int first = lead.first_sc() + ((lead.comb_offset + d - (lead.first_sc() % d)) % d);
      int ports = 0;
      if (!lead.accepted || !tb_fsmooth_model::smoothed(lead)) continue;
      env.model.fsmooth.group_of(slot, lead, members);
      if (members[0] != lead) continue;
      foreach (members[m]) ports += members[m].layers;
      for (int s = 0; s < 14; s++) begin
        int rel = slot.pilot_index(s) - slot.first_pilot_index(lead);
        int index = 0;
        if (!slot.pilot_mask[s] || s < int'(lead.sym_first) || s > int'(lead.sym_last)) continue;
        $fwrite(fd, "group %0d %0d %0d %0d %0d %0d %0d %0d\n", s, d, lead.prb_start,
                lead.prb_count, first, lead.pilot_count, env.model.fsmooth.window_len, ports);
        foreach (members[m]) begin
          for (int p = 0; p < int'(members[m].layers); p++) begin
            $fwrite(fd, "port %0d %0d %0d %0d %0d\n", index++, members[m].index, p,
                    tb_fsmooth_model::port_step(members[m], p), members[m].shift(p));
          end
        end
        for (int k = 0; k < int'(lead.pilot_count); k++) begin
          $fwrite(fd, "z %0d", k);
          for (int ant = 0; ant < int'(TCE_CFG.num_antennas); ant++) begin
            cplx16_t z = tb_fsmooth_model::group_sample(
                slot.rx[s][(first+k*d)*MAX_ANT+ant], lead, lead.pilots[rel][k], k, first + k * d
            );
            int re = z.re;
            int im = z.im;
            $fwrite(fd, " %0d %0d", re, im);
          end
          $fwrite(fd, "\n");
        end
        index = 0;
        foreach (members[m]) begin
          for (int p = 0; p < int'(members[m].layers); p++) begin
            dump_port(fd, slot, members[m], p, s, index);
            index++;
          end
        end
      end
    end
    $fclose(fd);
  endfunction

  // True channel and estimates of one port in one pass, in LSB of Q1.15
  function void dump_port(int fd, tb_slot slot, tb_user user, int unsigned port, int unsigned sym,
                          int index);
    int seen = 0;
    int step = tb_fsmooth_model::port_step(user, port);
    for (int sc = int'(user.first_sc()); sc < int'(user.end_sc()); sc++) begin
      real angle = -2.0 * TB_PI * real'(tb_model::ramp_angle(step, sc)) / 65536.0;
      $fwrite(fd, "truth %0d %0d", index, sc);
      for (int ant = 0; ant < int'(TCE_CFG.num_antennas); ant++) begin
        cplx_t truth = c_scale(
            c_mul(user.response(port, ant, sc), c_expj(angle)), slot.amplitude * 32768.0
        );
        $fwrite(fd, " %0.3f %0.3f", truth.re, truth.im);
      end
      $fwrite(fd, "\n");
    end

    // Dump the model's own estimates instead, to check the model alone
    if ($test$plusargs("dump_model")) begin
      tb_est_t ests[$];
      env.model.predict_estimates(slot, user, port, sym, ests);
      foreach (ests[i]) begin
        $fwrite(fd, "est %0d %0d", index, ests[i].sc);
        for (int ant = 0; ant < int'(TCE_CFG.num_antennas); ant++) begin
          cplx16_t value = ests[i].h[ant];
          int      re = value.re;
          int      im = value.im;
          $fwrite(fd, " %0d %0d", re, im);
        end
        $fwrite(fd, "\n");
        seen++;
      end
    end else begin
      foreach (env.est_mon.seen[i]) begin
        chan_est_t got = env.est_mon.seen[i].est;
        tb_slot    owner = null;

        // Take an estimate for the last slot whose tick came before it
        foreach (env.slots[k]) begin
          if (env.iq.tick_cycle[env.slots[k].slot] <= env.est_mon.seen[i].cycle)
            owner = env.slots[k];
        end
        if (owner != slot) continue;
        if (got.user != user_t'(user.index) || got.port != port_t'(port) || got.sym != sym_t'(sym))
          continue;
        $fwrite(fd, "est %0d %0d", index, got.sc);
        for (int ant = 0; ant < int'(TCE_CFG.num_antennas); ant++) begin
          cplx16_t value = got.h[ant];
          int      re = value.re;
          int      im = value.im;
          $fwrite(fd, " %0d %0d", re, im);
        end
        $fwrite(fd, "\n");
        seen++;
      end
    end
    if (seen != 12 * int'(user.prb_count))
      tb_error(
          $sformatf(
          "user %0d port %0d sym %0d: %0d estimates seen for the dump", user.index, port, sym, seen
          ));
  endfunction

  // ----------------------------------------------------------------------
  // Noiseless 256-QAM EVM with every user smoothed
  // ----------------------------------------------------------------------
  task test_dft_evm(real max_offset);
    real evm;
    env.gen.force_modulation  = 8;
    env.gen.max_timing_offset = max_offset;
    setup(24);
    for (int i = 0; i < 2; i++) begin
      tb_slot slot = env.gen.make_slot(env.next_slot, 24, env.rng.range(2, 4), pilot_patterns[i]);
      foreach (slot.users[u]) begin
        slot.users[u].est_policy = EST_DFT;
        env.progress($sformatf(
                     "slot %0d user %0d D=%0d offset %0.3f us",
                     slot.slot,
                     u,
                     slot.users[u].comb_factor(),
                     slot.users[u].timing_offset * 1.0e6
                     ));
      end
      launch(slot, 0.0);
    end
    env.run_planned();
    finish_checks();
    report_model();
    evm = to_db(env.err_ideal_power / env.ideal_power);
    env.progress($sformatf("EVM %0.2f dB against -40 dB", evm));
    if (env.lanes_checked == 0 || evm > -40.0) tb_error("EVM above -40 dB");
  endtask

  // ----------------------------------------------------------------------
  // Estimation pass timing at full carrier
  // ----------------------------------------------------------------------

  // Cycles after each pilot symbol's last beat at which its first segment
  // is complete and its last estimate leaves
  function void report_pass_times(tb_slot slot);
    for (int s = 0; s < 14; s++) begin
      longint unsigned end_beat;
      longint unsigned first_done = 0;
      longint unsigned last_done = 0;
      int lowest = -1;
      int k = int'(slot.slot) * 16 + s;
      if (!slot.pilot_mask[s] || !env.iq.sym_end_cycle.exists(k)) continue;
      end_beat = env.iq.sym_end_cycle[k];
      foreach (env.est_mon.seen[i]) begin
        chan_est_t got = env.est_mon.seen[i].est;
        if (got.sym != sym_t'(s) || env.est_mon.seen[i].cycle < end_beat) continue;
        if (lowest < 0 || int'(got.sc) / 24 < lowest) lowest = int'(got.sc) / 24;
      end
      foreach (env.est_mon.seen[i]) begin
        chan_est_t got = env.est_mon.seen[i].est;
        longint unsigned cycle = env.est_mon.seen[i].cycle;
        if (got.sym != sym_t'(s) || cycle < end_beat) continue;
        if (int'(got.sc) / 24 == lowest && cycle > first_done) first_done = cycle;
        if (cycle > last_done) last_done = cycle;
      end
      env.progress($sformatf(
                   "pilot symbol %0d: first segment estimated %0d cycles, last estimate %0d cycles after its last beat",
                   s,
                   first_done - end_beat,
                   last_done - end_beat
                   ));
    end
  endfunction

  task run_full_carrier(tb_slot slot);
    longint unsigned last_in;
    longint unsigned last_out = 0;
    env.run_planned();
    last_in = env.iq.sym_end_cycle[int'(slot.slot)*16+13];
    foreach (env.sink.beats[i]) begin
      if (env.sink.beats[i].user.slot == slot_t'(slot.slot) && env.sink.beats[i].cycle > last_out)
        last_out = env.sink.beats[i].cycle;
    end
    report_pass_times(slot);
    env.progress($sformatf(
                 "pilots %b: %0d beats, last output %0d cycles after the last input beat (target 53000)",
                 slot.pilot_mask,
                 env.sink.count,
                 last_out - last_in
                 ));
    if (last_out < last_in || last_out - last_in > 53000) tb_error("latency above 53,000 cycles");
    finish_checks();
    report_model();
  endtask

  task setup_full_carrier();
    env.symbol_period = 6552 * ((TCE_CFG.num_antennas > GROUP_ANT) ? 2 : 1) / 2 + 400;
    env.late_margin   = 1000;
    env.hard_reset();
    env.configure();
  endtask

  // One user on 256 PRBs
  task test_dft_single();
    tb_slot slot;
    setup_full_carrier();
    slot = empty_dft_slot(TCE_CFG.max_prb, 14'b10_0000_0000_0111);
    void'(place_user(slot, 0, 256, 0, 0, EST_DFT));
    launch(slot, 0.002);
    require_accepted(slot);
    run_full_carrier(slot);
  endtask

  // Four users on the four combs of D = 4 over the whole carrier
  task test_dft_full();
    tb_slot slot;
    setup_full_carrier();
    slot = empty_dft_slot(TCE_CFG.max_prb, 14'b10_0000_0000_0111);
    for (int u = 0; u < 4; u++) void'(place_user(slot, 0, TCE_CFG.max_prb, 1, u, EST_DFT));
    launch(slot, 0.002);
    require_accepted(slot);
    run_full_carrier(slot);
  endtask

  // ----------------------------------------------------------------------
  // Cyclic-shifted ports on one comb
  // ----------------------------------------------------------------------

  // Two users on one comb, shifts 0 and 4, timing offsets of +1 us and -1 us
  task test_dft_two_ports();
    tb_slot slot;
    tb_user user;
    setup(32);
    slot = empty_dft_slot(32, 14'b00_1000_0000_0100);
    user = place_user(slot, 4, 24, 0, 1, EST_DFT, 0);
    user.timing_offset = 1.0e-6;
    user = place_user(slot, 4, 24, 0, 1, EST_DFT, 4);
    user.timing_offset = -1.0e-6;
    launch(slot, 0.002);
    require_accepted(slot);
    env.run_planned();
    finish_checks();
    report_model();
    check_double(slot);
  endtask

  // Two users on one comb whose delay spread runs past the shift spacing
  task test_dft_overrun();
    tb_slot slot;
    env.gen.chan_kind    = CHAN_TAPS;
    env.gen.tap_delay    = '{0.0, 1.0e-6, 3.0e-6, 6.0e-6};
    env.gen.tap_power_db = '{0.0, -2.0, -4.0, -6.0};
    setup(32);
    slot = empty_dft_slot(32, 14'b00_1000_0000_0100);
    void'(place_user(slot, 2, 24, 1, 0, EST_DFT, 0));
    void'(place_user(slot, 2, 24, 1, 0, EST_DFT, 4));
    launch(slot, 0.002);
    require_accepted(slot);
    env.run_planned();
    finish_checks();
    report_model();
    check_double(slot);
  endtask

  // ----------------------------------------------------------------------
  // Per-user timing ramp on comb groups of several ports
  // ----------------------------------------------------------------------

  // Largest offset that a multi-port group measures, a quarter turn over its 4D spacing
  static function real offset_limit(int unsigned d);
    return 1.0 / (16.0 * real'(d) * SC_SPACING);
  endfunction

  // Estimate error of every port of the slot's users at the two PRBs at each edge of the
  // allocation and inside it, from the model's estimates, which the scoreboard holds equal to
  // the block's, against the true channel with the measured ramp removed
  function void edge_errors(tb_slot slot, real bound, ref int failures);
    foreach (slot.users[u]) begin
      tb_user user = slot.users[u];
      if (!user.accepted) continue;
      for (int p = 0; p < int'(user.layers); p++) begin
        real err  [2] = '{0.0, 0.0};
        real power[2] = '{0.0, 0.0};
        real nmse [2];
        for (int s = 0; s < 14; s++) begin
          tb_est_t ests[$];
          if (!slot.pilot_mask[s] || s < int'(user.sym_first) || s > int'(user.sym_last)) continue;
          env.model.predict_estimates(slot, user, p, s, ests);
          foreach (ests[e]) begin
            int at_edge = (ests[e].sc < int'(user.first_sc()) + 24 || ests[e].sc >= int'(user.end_sc()) - 24);
            for (int a = 0; a < int'(TCE_CFG.num_antennas); a++) begin
              cplx_t truth = removed_truth(slot, user, p, a, ests[e].sc);
              cplx_t value = c_make(real'(ests[e].h[a].re), real'(ests[e].h[a].im));
              err[at_edge] += c_abs2(c_sub(value, truth));
              power[at_edge] += c_abs2(truth);
            end
          end
        end
        foreach (nmse[k]) nmse[k] = (power[k] > 0.0) ? to_db(err[k] / power[k] + 1.0e-30) : -300.0;
        env.progress($sformatf(
                     "slot %0d user %0d port %0d (shift %0d, D=%0d, %0d ports, offset %0.3f us): estimate NMSE %0.1f dB inside, %0.1f dB at the edge PRBs",
                     slot.slot,
                     u,
                     p,
                     user.shift(
                         p
                     ),
                     user.comb_factor(),
                     user.layers,
                     user.timing_offset * 1.0e6,
                     nmse[0],
                     nmse[1]
                     ));
        if (nmse[1] > bound || nmse[0] > bound) failures++;
      end
    end
  endfunction

  // Groups of two, three and four ports of one user at comb 2, 4 and 8, one slot per
  // rotation of the combs, every effective shift as port 0 over the run, offsets from half
  // the limit of the group to just below it
  task test_timing_ports(int unsigned policy, bit selective);
    tb_slot slots        [3];
    int     failures = 0;
    real    evm;
    env.gen.force_modulation = 8;
    if (selective) begin
      env.gen.chan_kind    = CHAN_TAPS;
      env.gen.tap_delay    = '{0.0, 0.11e-6, 0.19e-6, 0.41e-6};
      env.gen.tap_power_db = '{0.0, -9.7, -19.2, -22.8};
    end
    setup(72);
    foreach (slots[i]) begin
      slots[i] = empty_dft_slot(72, (i == 1) ? 14'b00_1000_0000_0100 : 14'b00_1001_0010_0100);
      for (int u = 0; u < 3; u++) begin
        int unsigned       comb = (i + u) % 3;
        int unsigned       ports = u + 2;
        int unsigned       base = (3 * i + u + (selective ? 4 : 0)) % 8;
        int                spacing = (ports == 2) ? 4 : 2;
        int                shifts                                       [4] = '{0, 0, 0, 0};
        logic        [3:0] covers = '0;
        tb_user            user;
        real               limit = offset_limit(2 << comb);
        for (int p = 0; p < int'(ports); p++) begin
          int s = (int'(base) + spacing * p) % 8;

          // Give odd users their upper shifts by the cover code
          if (u % 2 == 1 && s >= 4) begin
            covers[p] = 1'b1;
            s -= 4;
          end
          shifts[p] = s;
        end
        user = env.gen.add_user(
            slots[i],
            24 * u,
            24,
            comb,
            env.rng.range(
                0, (2 << comb) - 1
            ),
            ports,
            shifts,
            covers,
            RX_MMSE
        );
        user.est_policy = policy;
        user.timing_offset = ((env.rng.range(0, 1) == 0) ? -1.0 : 1.0) * limit *
            (0.5 + 0.49 * env.rng.uniform());
      end
      launch(slots[i], 0.0);
      require_accepted(slots[i]);
    end
    env.run_planned();
    finish_checks();
    report_model();
    foreach (slots[i]) edge_errors(slots[i], selective ? 0.0 : -40.0, failures);
    if (policy == EST_DFT) foreach (slots[i]) check_double(slots[i]);
    if (failures > 0) tb_error($sformatf("%0d ports with an estimate NMSE above -40 dB", failures));
    evm = to_db(env.err_ideal_power / env.ideal_power);
    env.progress($sformatf("EVM %0.2f dB%s", evm, selective ? "" : " against -40 dB"));
    if (env.lanes_checked == 0 || (!selective && evm > -40.0)) tb_error("EVM above -40 dB");
  endtask

  // Two users of different offsets on one group: one port each at shifts 0 and 4, and two
  // ports each at shifts 0 and 4 and 2 and 6, with the relative offsets of the -30 dB row of
  // the leakage limit
  task test_timing_users(int unsigned policy);
    tb_slot slot;
    tb_user first;
    tb_user second;
    int     failures = 0;
    int     one          [4] = '{0, 0, 0, 0};
    int     four         [4] = '{4, 0, 0, 0};
    int     pair_a       [4] = '{0, 4, 0, 0};
    int     pair_b       [4] = '{2, 6, 0, 0};
    env.gen.force_modulation = 8;
    setup(72);
    slot = empty_dft_slot(72, 14'b00_1000_0000_0100);
    first = env.gen.add_user(slot, 0, 36, 0, 1, 1, one, 4'b0000, RX_MMSE);
    second = env.gen.add_user(slot, 0, 36, 0, 1, 1, four, 4'b0000, RX_MMSE);
    first.timing_offset = 0.4e-6;
    second.timing_offset = 0.4e-6 - 116.0e-9;
    first = env.gen.add_user(slot, 36, 36, 1, 2, 2, pair_a, 4'b0000, RX_MMSE);
    second = env.gen.add_user(slot, 36, 36, 1, 2, 2, pair_b, 4'b0000, RX_MMSE);
    first.timing_offset = -0.2e-6;
    second.timing_offset = -0.2e-6 + 38.0e-9;
    foreach (slot.users[u]) slot.users[u].est_policy = policy;
    launch(slot, 0.0);
    require_accepted(slot);
    env.run_planned();
    finish_checks();
    report_model();
    edge_errors(slot, 0.0, failures);
    if (policy == EST_DFT) check_double(slot);
    env.progress($sformatf("EVM %0.2f dB", to_db(env.err_ideal_power / env.ideal_power)));
    if (env.lanes_checked == 0) tb_error("no lane was checked");
  endtask

  task run_test(string test);
    int unsigned realizations = 2048;
    void'($value$plusargs("realizations=%d", realizations));
    case (test)
      "dft_mixed":                 test_dft_mixed();
      "dft_factor7":               test_dft_factor(7);
      "dft_factor13":              test_dft_factor(13);
      "dft_one_prb":               test_dft_one_prb();
      "dft_offset":                test_dft_offset();
      "dft_noise":                 test_dft_noise(realizations);
      "dft_numpy":                 test_dft_numpy();
      "dft_single":                test_dft_single();
      "dft_full":                  test_dft_full();
      "dft_two_ports":             test_dft_two_ports();
      "dft_overrun":               test_dft_overrun();
      "dft_evm":                   test_dft_evm(0.0);
      "dft_evm_timing":            test_dft_evm(2.0e-6);
      "timing_ports_linear":       test_timing_ports(EST_LINEAR, 1'b0);
      "timing_ports_dft":          test_timing_ports(EST_DFT, 1'b0);
      "timing_ports_ped_a_linear": test_timing_ports(EST_LINEAR, 1'b1);
      "timing_ports_ped_a_dft":    test_timing_ports(EST_DFT, 1'b1);
      "timing_users_linear":       test_timing_users(EST_LINEAR);
      "timing_users_dft":          test_timing_users(EST_DFT);
      default:                     super.run_test(test);
    endcase
  endtask
endclass
