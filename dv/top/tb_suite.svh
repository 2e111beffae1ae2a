// Top-level tests

class tb_suite;
  tb_env            env;
  virtual tce_tb_if vif;

  function new(tb_env env);
    this.env = env;
    this.vif = env.vif;
  endfunction


  logic [13:0] pilot_patterns[8] = '{
      14'b00_1001_0010_0100,
      14'b00_1000_0000_0100,
      14'b00_0000_0000_1000,
      14'b10_0000_0000_0111,
      14'b01_1110_0000_0000,
      14'b00_1100_0000_1100,
      14'b11_1100_0000_0000,
      14'b00_0000_0000_1111
  };

  // Ring symbols a job holds at its peak: the data symbols before the first
  // pilot, or the ring need of validation when it runs bracketed
  function int unsigned ring_peak(logic [13:0] mask);
    int first = 0;
    int unsigned need = env.model.ring_need(mask);
    while (first < 13 && !mask[first]) first++;
    if (need > TCE_CFG.ring_symbols) need = 0;
    return (int'(need) > first + 2) ? need : first + 2;
  endfunction

  // Draw a pilot pattern that the build's ring holds with two symbols to spare.
  // The spare covers output back-pressure, and the default ring holds every pattern.
  function logic [13:0] pick_pattern();
    logic [13:0] mask = pilot_patterns[env.rng.range(0, 7)];
    while (ring_peak(mask) + 2 > TCE_CFG.ring_symbols) mask = pilot_patterns[env.rng.range(0, 7)];
    return mask;
  endfunction

  // Symbol period of a test carrier, far shorter than the air interface's 13,166 cycles.
  // A ring below 20 symbols gets four times the beats, so that back-to-back pilot
  // passes and their equalization keep up with arrival as they do at air timing.
  function int unsigned period_for(int unsigned carrier_prb);
    int unsigned beats = SC_PER_PRB * carrier_prb * ((TCE_CFG.num_antennas > GROUP_ANT) ? 2 : 1);
    if (TCE_CFG.ring_symbols < 20) return 4 * beats + 64;
    return beats + beats / 4 + 64;
  endfunction

  task setup(int unsigned carrier_prb);
    env.symbol_period = period_for(carrier_prb);
    env.late_margin   = env.symbol_period / 4;
    env.hard_reset();
    env.configure();
  endtask

  // Expected records by code, slot and user, with their summed count (-1 for any)
  longint expected_records[string];

  function string record_tag(rec_code_e code, int unsigned slot, int unsigned user);
    return $sformatf("%s/%0d/%0d", code.name(), slot, user);
  endfunction

  function void expect_record(rec_code_e code, int unsigned slot, int unsigned user = 0,
                              longint count = -1);
    string tag = record_tag(code, slot, user);
    if (expected_records.exists(tag) && expected_records[tag] >= 0 && count >= 0) begin
      expected_records[tag] += count;
    end else begin
      expected_records[tag] = count;
    end
  endfunction

  // Records that a test allows without requiring them
  bit allowed_records[string];

  function void allow_record(rec_code_e code, int unsigned slot, int unsigned user = 0);
    allowed_records[record_tag(code, slot, user)] = 1'b1;
  endfunction

  // Allow the count records of a flushed slot
  function void mark_flushed(tb_slot slot);
    slot.flushed = 1'b1;
    foreach (slot.users[u]) allow_record(REC_COUNT_FLUSHED, slot.slot, u);
  endfunction

  // Compare the records written with those expected
  task check_records();
    longint seen[string];
    foreach (env.rec_mon.records[i]) begin
      record_t rec = env.rec_mon.records[i].rec;
      string   tag = record_tag(rec.code, rec.slot, rec.all_users ? 0 : rec.user);
      if (!seen.exists(tag)) seen[tag] = 0;
      seen[tag] += rec.count;
    end
    foreach (expected_records[tag]) begin
      if (!seen.exists(tag)) tb_error($sformatf("record %s missing", tag));
      else if (expected_records[tag] >= 0 && seen[tag] != expected_records[tag]) begin
        tb_error($sformatf(
                 "record %s counts %0d, expected %0d", tag, seen[tag], expected_records[tag]));
      end
    end
    foreach (seen[tag]) begin
      if (!expected_records.exists(tag) && !allowed_records.exists(tag))
        tb_error($sformatf("unexpected record %s (count %0d)", tag, seen[tag]));
    end
  endtask

  // Print the latency of every fault record against the 2,000-cycle bound
  // Stimulus events that settle a fault, by record code and slot: an absolute
  // cycle (mode 0), the first beat (mode 1) or the last beat (mode 2) of a symbol
  typedef struct {
    rec_code_e       code;
    int unsigned     slot;
    int              mode;
    int unsigned     sym;
    longint unsigned extra;
  } tb_settle_t;

  tb_settle_t settles[$];

  function void expect_settle(rec_code_e code, int unsigned slot, int mode, int unsigned sym,
                              longint unsigned extra);
    tb_settle_t entry;
    entry.code  = code;
    entry.slot  = slot;
    entry.mode  = mode;
    entry.sym   = sym;
    entry.extra = extra;
    settles.push_back(entry);
  endfunction

  function longint unsigned settle_cycle(tb_settle_t entry);
    int k = int'(entry.slot) * 16 + int'(entry.sym);
    case (entry.mode)
      1: return env.iq.first_beat_cycle.exists(k) ? env.iq.first_beat_cycle[k] + entry.extra : 0;
      2: return env.iq.sym_end_cycle.exists(k) ? env.iq.sym_end_cycle[k] + entry.extra : 0;
      3: return env.iq.misplaced_cycle.exists(k) ? env.iq.misplaced_cycle[k] + entry.extra : 0;
      default: return entry.extra;
    endcase
  endfunction

  // Print the latency of every fault record against the 2,000-cycle bound, from
  // the design's detection stamp and, where the test knows it, from the stimulus
  // event that settles the fault, which the specification decides within 20 cycles
  function void report_record_latency();
    foreach (env.rec_mon.records[i]) begin
      tb_rec_obs_t obs = env.rec_mon.records[i];
      longint unsigned detected = env.reset_release + 2 + longint'(obs.rec.cycle);
      longint latency = longint'(obs.cycle) - longint'(detected);
      if (obs.rec.code >= REC_COUNT_NO_JOB) continue;
      env.progress($sformatf(
                   "record %s slot %0d user %0d written %0d cycles after detection",
                   obs.rec.code.name(),
                   obs.rec.slot,
                   obs.rec.user,
                   latency
                   ));
      if (latency > 2000 && check_latency)
        tb_error($sformatf("record %s later than 2,000 cycles", obs.rec.code.name()));
      foreach (settles[j]) begin
        longint unsigned event_cycle;
        if (settles[j].code != obs.rec.code || slot_t'(settles[j].slot) != obs.rec.slot) continue;
        event_cycle = settle_cycle(settles[j]);
        if (event_cycle == 0) continue;
        env.progress($sformatf(
                     "record %s slot %0d detected %0d and written %0d cycles after its stimulus event",
                     obs.rec.code.name(),
                     obs.rec.slot,
                     longint'(detected) - longint'(event_cycle),
                     longint'(obs.cycle) - longint'(event_cycle)
                     ));
        if (detected > event_cycle + 20)
          tb_error(
              $sformatf(
              "record %s detected more than 20 cycles after its stimulus event", obs.rec.code.name()
              ));
        if (obs.cycle > event_cycle + 2020)
          tb_error($sformatf(
                   "record %s written more than 2,020 cycles after its stimulus event",
                   obs.rec.code.name()
                   ));
      end
    end
  endfunction

  // Fallback records of the model's segments; disturbed users may lose theirs
  function void expect_fallbacks();
    foreach (env.fallbacks[k]) begin
      if (env.user_disturbed.exists(k)) allow_record(REC_FALLBACK, k / 16, k % 16);
      else expect_record(REC_FALLBACK, k / 16, k % 16, env.fallbacks[k]);
    end
  endfunction

  function void expect_rejects();
    foreach (env.slots[i]) begin
      tb_slot slot = env.slots[i];
      if (!slot.has_job) continue;
      if (!slot.job_valid) begin
        expect_record(REC_JOB_INVALID, slot.record_slot >= 0 ? slot.record_slot : slot.slot, 0, 1);
        if (!expected_records.exists(record_tag(REC_NO_JOB, slot.slot, 0))) begin
          expect_record(REC_NO_JOB, slot.slot, 0, 1);
          expect_record(REC_COUNT_NO_JOB, slot.slot, 0);
        end
        continue;
      end
      foreach (slot.users[u]) begin
        if (u < int'(slot.num_users_field) && !slot.users[u].accepted) begin
          expect_record(REC_USER_INVALID, slot.slot, u, 1);
        end
      end
    end
  endfunction

  // Subcarriers inside the allocation of a user active in a symbol
  function void active_map(tb_slot slot, int unsigned sym, ref bit covered[]);
    covered = new[slot.num_sc()];
    foreach (slot.users[u]) begin
      tb_user user = slot.users[u];
      if (!eligible(user, sym)) continue;
      for (
          int sc = int'(user.first_sc()); sc < int'(user.end_sc()) && sc < int'(slot.num_sc()); sc++
      )
      covered[sc] = 1'b1;
    end
  endfunction

  // Samples of a symbol inside active allocations, all of them or those of its first copy that arrived
  function longint unsigned inside_samples(tb_slot slot, int unsigned sym, bit arrived);
    bit covered[];
    longint unsigned total = 0;
    int unsigned groups = env.iq.groups;
    int unsigned beats = env.iq.expected_beats(slot);
    if (arrived && slot.sym_fault[sym] == SYMF_MISSING) return 0;
    if (arrived && slot.sym_fault[sym] == SYMF_SHORT) beats = slot.fault_arg[sym];
    active_map(slot, sym, covered);
    foreach (covered[sc]) begin
      if (!covered[sc]) continue;
      if (sc < int'(beats / groups)) total += TCE_CFG.num_antennas;
      else if (sc == int'(beats / groups) && beats % groups != 0) total += GROUP_ANT;
    end
    return total;
  endfunction

  // Slot of the accounting scope that carries a slot number
  function tb_slot accounted_slot(int unsigned number);
    tb_slot found = null;
    foreach (env.slots[i]) begin
      if (env.slots[i].accounted && env.slots[i].slot == number) found = env.slots[i];
    end
    return found;
  endfunction

  // Check that every input sample is accounted for, over the run and per slot
  task check_accounting(longint unsigned extra_samples = 0);
    logic            [31:0] idle;
    logic            [31:0] dropped;
    longint unsigned        pilots = 0;
    longint unsigned        counted = 0;
    longint unsigned        never_sent = 0;
    longint unsigned        equalized = 0;
    longint unsigned        beyond = 0;
    longint unsigned        sent = env.iq.samples_sent - env.account_samples + extra_samples;
    longint unsigned        total;
    int unsigned            packet_lanes                                                     [int];
    bit                     res                                                              [int];
    longint unsigned        slot_equalized                                                   [int];
    longint unsigned        slot_counted                                                     [int];
    env.axil.rd(REG_CNT_IDLE, idle);
    env.axil.rd(REG_CNT_DROPPED, dropped);

    // Equalized samples: every RE that at least one lane carries, counted once
    for (int i = int'(env.account_beat); i < env.sink.beats.size(); i++) begin
      tb_eq_beat_t beat = env.sink.beats[i];
      tb_slot      slot = accounted_slot(beat.user.slot);
      int          packet = (int'(beat.user.slot) * 16 + int'(beat.id)) * 16 + int'(beat.user.sym);
      int unsigned layers = 1;
      int unsigned first = 0;
      if (beat.user.aborted) continue;
      if (slot != null && beat.id < slot.users.size()) begin
        layers = slot.users[beat.id].layers;
        first  = slot.users[beat.id].first_sc();
      end
      if (!packet_lanes.exists(packet)) packet_lanes[packet] = 0;
      for (int lane = 0; lane < $countones(beat.keep) / 4; lane++) begin
        int unsigned sc = first + (packet_lanes[packet] + lane) / layers;
        res[(int'(beat.user.slot)<<16)|(int'(beat.user.sym)<<12)|int'(sc)] = 1'b1;
      end
      packet_lanes[packet] += $countones(beat.keep) / 4;
    end
    foreach (res[k]) begin
      equalized += TCE_CFG.num_antennas;
      if (!slot_equalized.exists(k >> 16)) slot_equalized[k>>16] = 0;
      slot_equalized[k>>16] += TCE_CFG.num_antennas;
    end

    // Count records; those of slots without a job count CNT_DROPPED samples again.
    // REC_SYM_LONG counts the samples of the beats beyond a symbol's length.
    for (int i = int'(env.account_record); i < env.rec_mon.records.size(); i++) begin
      record_t rec = env.rec_mon.records[i].rec;
      if (rec.code == REC_SYM_LONG) beyond += rec.count;
      if (rec.code <= REC_COUNT_NO_JOB) continue;
      counted += rec.count;
      if (!slot_counted.exists(rec.slot)) slot_counted[rec.slot] = 0;
      slot_counted[rec.slot] += rec.count;
    end

    foreach (env.slots[i]) begin
      tb_slot slot = env.slots[i];
      longint unsigned lost = 0;
      longint unsigned seen;
      if (!slot.accounted || !slot.has_job || !slot.job_valid) continue;
      for (int s = 0; s < int'(SYMS_PER_SLOT); s++) begin
        if (slot.pilot_mask[s]) begin
          // Pilot samples, whether or not the symbol was stored
          pilots += inside_samples(slot, s, 1'b1);
        end else begin
          // Data samples are equalized or counted, those never sent included
          never_sent += inside_samples(slot, s, 1'b0) - inside_samples(slot, s, 1'b1);
          lost += inside_samples(slot, s, 1'b0);
        end
      end
      seen = (slot_equalized.exists(slot.slot) ? slot_equalized[slot.slot] : 0) +
          (slot_counted.exists(slot.slot) ? slot_counted[slot.slot] : 0);
      env.progress($sformatf(
                   "slot %0d: %0d data samples in active allocations, %0d equalized or counted",
                   slot.slot,
                   lost,
                   seen
                   ));
      if (seen != lost) begin
        tb_error($sformatf(
                 "sample accounting of slot %0d: %0d samples equalized or counted, expected %0d",
                 slot.slot,
                 seen,
                 lost
                 ));
      end
    end

    total = equalized + pilots + idle + dropped + counted + beyond;
    env.progress($sformatf(
                 "samples in %0d (and %0d never sent): equalized %0d, pilots %0d, idle %0d, dropped %0d, count records %0d, long symbols %0d",
                 sent,
                 never_sent,
                 equalized,
                 pilots,
                 idle,
                 dropped,
                 counted,
                 beyond
                 ));
    if (total != sent + never_sent) begin
      tb_error($sformatf(
               "sample accounting: %0d accounted for, %0d sent and %0d never sent",
               total,
               sent,
               never_sent
               ));
    end
  endtask

  // Make, prepare and plan a slot of random users
  function tb_slot random_slot(int unsigned carrier_prb, int unsigned users, logic [13:0] mask,
                               real noise = 0.002);
    tb_slot slot = env.gen.make_slot(env.next_slot, carrier_prb, users, mask);
    slot.noise_sigma = noise;
    env.prepare(slot);
    return slot;
  endfunction

  task finish_checks();
    if (env.check_estimates) env.check_estimates_stream();
    if (env.check_estimates) env.check_choices();
    env.check_outputs();
    expect_rejects();
    expect_fallbacks();
    check_records();
    report_record_latency();
    check_accounting();
    env.report_figures();
  endtask

  // ----------------------------------------------------------------------
  // Clean traffic
  // ----------------------------------------------------------------------
  task test_clean(int unsigned count, int unsigned carrier_prb);
    setup(carrier_prb);
    for (int i = 0; i < int'(count); i++) begin
      tb_slot slot = random_slot(carrier_prb, env.rng.range(1, 8), pick_pattern());
      env.plan(slot);
      env.progress($sformatf(
                   "slot %0d: %0d users, pilots %b", slot.slot, slot.users.size(), slot.pilot_mask
                   ));
    end
    env.run_planned();
    finish_checks();
  endtask

  // Input at 1.5 times full scale, so that most samples clip and the LS
  // products and weights run into their limits on every RE
  task test_saturate();
    logic [31:0] saturated;
    setup(16);
    for (int i = 0; i < 2; i++) begin
      tb_slot slot = env.gen.make_slot(env.next_slot, 16, env.rng.range(4, 8), pick_pattern());
      int unsigned clipped = 0;
      int unsigned samples = 0;
      slot.amplitude   = 1.5;
      slot.noise_sigma = 0.002;
      env.prepare(slot);

      // Count the clipped input samples
      foreach (slot.rx[sym]) begin
        foreach (slot.rx[sym][k]) begin
          int re = int'(slot.rx[sym][k].re);
          int im = int'(slot.rx[sym][k].im);
          samples++;
          if (re >= 32767 || re <= -32768 || im >= 32767 || im <= -32768) clipped++;
        end
      end
      env.plan(slot);
      env.progress($sformatf(
                   "slot %0d: %0d users, pilots %b, %0d of %0d samples clipped",
                   slot.slot,
                   slot.users.size(),
                   slot.pilot_mask,
                   clipped,
                   samples
                   ));
    end
    env.run_planned();
    finish_checks();
    env.axil.rd(REG_CNT_SATURATE, saturated);
    env.progress($sformatf("CNT_SATURATE %0d, no record expected", saturated));
    if (saturated == 0) tb_error("CNT_SATURATE is 0 after input beyond full scale");
  endtask

  // Pilots {2, 11}, which need causal hold when the ring is too small for them
  task test_pilots_2_11();
    setup(32);
    for (int i = 0; i < 2; i++) begin
      tb_slot slot = random_slot(32, env.rng.range(2, 8), 14'b00_1000_0000_0100);
      env.plan(slot);
      env.progress($sformatf(
                   "slot %0d: %0d users, ring need %0d of %0d symbols, %s time interpolation",
                   slot.slot,
                   slot.users.size(),
                   env.model.ring_need(
                       slot.pilot_mask
                   ),
                   TCE_CFG.ring_symbols,
                   slot.causal_used ? "causal" : "bracketed"
                   ));
    end
    env.run_planned();
    finish_checks();
  endtask

  // Pilot patterns that start late in the slot, so data symbols wait before the first pilot
  task test_late_pilots();
    setup(32);
    for (int i = 0; i < 2; i++) begin
      tb_slot slot = random_slot(32, env.rng.range(2, 8), pilot_patterns[4+2*i]);
      env.plan(slot);
      env.progress($sformatf(
                   "slot %0d: pilots %b, ring need %0d, peak %0d of %0d symbols",
                   slot.slot,
                   slot.pilot_mask,
                   env.model.ring_need(
                       slot.pilot_mask
                   ),
                   ring_peak(
                       slot.pilot_mask
                   ),
                   TCE_CFG.ring_symbols
                   ));
    end
    env.run_planned();
    finish_checks();
  endtask

  task test_backpressure();
    env.sink.ready_percent = 60;
    env.sink.stall_every   = 3000;
    env.sink.stall_length  = 700;
    env.slot_gap           = 2000;
    test_clean(3, 24);
  endtask

  // Frequency-selective Pedestrian-A taps on every user and antenna, from Table A.1 of
  // the Pilot-based uplink OFDMA channel estimation study
  task test_selective();
    env.gen.chan_kind = CHAN_TAPS;
    env.gen.tap_delay = '{0.0, 0.11e-6, 0.19e-6, 0.41e-6};
    env.gen.tap_power_db = '{0.0, -9.7, -19.2, -22.8};
    test_clean(2, 24);
  endtask

  // Noiseless channel linear in frequency: every estimate on the line
  // Channel of a port at a subcarrier in the estimates' frame, with its measured
  // ramp removed, in LSB
  function cplx_t removed_truth(tb_slot slot, tb_user user, int unsigned port, int unsigned ant,
                                int unsigned sc);
    real angle = -2.0 * TB_PI * real'(env.model.ramp_angle(user.phase_step[port], sc)) / 65536.0;
    return c_mul(c_scale(user.response(port, ant, sc), slot.amplitude * 32768.0), c_expj(angle));
  endfunction

  // Linear interpolation of that channel between the two pilots around a
  // subcarrier, extended past the edge pilots, as the estimator forms it
  function cplx_t line_reference(tb_slot slot, tb_user user, int unsigned port, int unsigned ant,
                                 int unsigned sc);
    int unsigned d = user.comb_factor();
    int unsigned first = user.first_pilot_sc();
    int          count = int'(user.pilot_count);
    int          k;
    int unsigned p0;
    int unsigned p1;
    cplx_t       h0;
    cplx_t       h1;
    if (count < 2) return removed_truth(slot, user, port, ant, first);
    k = (sc < first) ? 0 : int'((sc - first) / d);
    if (k > count - 2) k = count - 2;
    p0 = first + k * d;
    p1 = p0 + d;
    h0 = removed_truth(slot, user, port, ant, p0);
    h1 = removed_truth(slot, user, port, ant, p1);
    return c_add(h0, c_scale(c_sub(h1, h0), (real'(sc) - real'(p0)) / real'(d)));
  endfunction

  task test_linear();
    real worst = 0.0;
    env.gen.chan_kind    = CHAN_LINEAR;
    env.gen.linear_slope = 0.004;
    setup(24);
    for (int i = 0; i < 2; i++) begin
      tb_slot slot = random_slot(24, env.rng.range(2, 6), pilot_patterns[i], 0.0);
      slot.amplitude = 0.05;
      env.gen.synthesize(slot);
      env.plan(slot);
    end
    env.run_planned();
    env.measure_timing();
    foreach (env.est_mon.seen[i]) begin
      chan_est_t got = env.est_mon.seen[i].est;
      tb_slot slot = null;

      // Take the last slot whose tick came before the estimate
      foreach (env.slots[s]) begin
        if (env.iq.tick_cycle[env.slots[s].slot] <= env.est_mon.seen[i].cycle) slot = env.slots[s];
      end
      if (slot == null || got.user >= slot.users.size()) continue;
      // Compare with the line through the truth at the two nearest pilots, in the
      // frame of the estimates, since the ramp removal bends the line between pilots
      for (int ant = 0; ant < int'(TCE_CFG.num_antennas); ant++) begin
        cplx16_t sample = got.h[ant];
        cplx_t   truth = line_reference(slot, slot.users[got.user], got.port, ant, got.sc);
        real     err = $sqrt(c_abs2(c_sub(c_make(real'(sample.re), real'(sample.im)), truth)));
        // Allow the ramp table's angle error of up to pi/1024 at each pilot, which
        // extrapolation past the edge pilots can double
        real     table_err = 2.0 * $sqrt(c_abs2(truth)) * TB_PI / 1024.0;
        if (err - table_err > worst) worst = err - table_err;
      end
    end
    env.progress(
        $sformatf(
        "largest estimate error against the line beyond the ramp table step %0.2f LSB", worst));
    if (worst > 4.0) tb_error("interpolation does not reproduce the linear channel");
    finish_checks();
  endtask

  // Offsets that leave subcarriers beyond the first and last pilots
  task test_comb_offset();
    setup(24);
    for (int i = 0; i < 2; i++) begin
      tb_slot slot;
      env.gen.force_comb     = (i == 0) ? 1 : 2;
      env.gen.force_offset   = (i == 0) ? 1 : 3;
      env.gen.even_prb_start = 1'b1;
      slot                   = random_slot(24, env.rng.range(2, 6), pilot_patterns[i]);
      env.plan(slot);
    end
    env.run_planned();
    finish_checks();
  endtask

  // One-PRB users of every comb factor
  task test_one_prb();
    setup(16);
    for (int i = 0; i < 3; i++) begin
      tb_slot slot = random_slot(16, 16, pilot_patterns[i]);
      env.plan(slot);
    end
    env.run_planned();
    finish_checks();
  endtask

  // ----------------------------------------------------------------------
  // Noise-only estimate MSE
  // ----------------------------------------------------------------------
  task test_mse(int unsigned comb, int unsigned realizations);
    real sigma = 0.01;
    real amplitude = 0.125;
    int unsigned per_slot = 16 * 4 * TCE_CFG.num_antennas;
    int unsigned count = (realizations + per_slot - 1) / per_slot;
    int unsigned d = 2 << comb;
    real expect_ratio[3];
    string names[3] = '{"pilot", "interpolated", "extrapolated"};
    env.gen.force_comb     = comb;
    env.gen.force_offset   = 0;
    env.gen.even_prb_start = 1'b1;
    env.measure_mse        = 1'b1;
    setup(32);
    env.progress($sformatf(
                 "D=%0d, %0d slots of 16 users, 4 pilot symbols, %0d realizations",
                 d,
                 count,
                 count * per_slot
                 ));
    for (int i = 0; i < int'(count); i++) begin
      tb_slot slot = env.gen.make_slot(env.next_slot, 32, 16, 14'b00_1001_0010_0001);
      slot.noise_sigma = sigma;
      slot.amplitude   = amplitude;
      foreach (slot.users[u]) begin
        slot.users[u].prb_start   = 2 * u;
        slot.users[u].prb_count   = 2;
        slot.users[u].comb_offset = 0;
      end
      env.prepare(slot);
      env.plan(slot);
    end
    env.run_planned();
    finish_checks();
    expect_ratio[EST_AT_PILOT] = 1.0;
    expect_ratio[EST_INTERP]   = real'(2 * d - 1) / real'(3 * d);
    expect_ratio[EST_EXTRAP]   = real'(8 * d - 1) / real'(3 * d);
    for (int cls = 0; cls < 3; cls++) begin
      real measured;
      if (env.mse_count[comb][cls] == 0) begin
        tb_error($sformatf("no %s estimates measured", names[cls]));
        continue;
      end
      measured = env.mse_sum[comb][cls] / real'(env.mse_count[comb][cls]) / (sigma * sigma);
      env.progress($sformatf(
                   "D=%0d %s MSE / (sigma^2/A^2) = %0.4f, theory %0.4f, ratio %0.3f over %0d samples",
                   d,
                   names[cls],
                   measured,
                   expect_ratio[cls],
                   measured / expect_ratio[cls],
                   env.mse_count[comb][cls]
                   ));
      if (measured / expect_ratio[cls] > 1.05 || measured / expect_ratio[cls] < 0.95) begin
        tb_error($sformatf("D=%0d %s MSE off by more than 5%%", d, names[cls]));
      end
    end
  endtask

  // ----------------------------------------------------------------------
  // Noiseless 256-QAM EVM
  // ----------------------------------------------------------------------
  task test_evm(real max_offset, bit offset_needs_pairs = 1'b1);
    real evm;
    env.gen.offset_needs_pairs = offset_needs_pairs;
    env.gen.force_modulation   = 8;
    env.gen.max_timing_offset  = max_offset;
    setup(24);
    for (int i = 0; i < 2; i++) begin
      tb_slot slot = random_slot(24, env.rng.range(2, 6), pilot_patterns[i], 0.0);
      env.plan(slot);
      foreach (slot.users[u]) begin
        env.progress($sformatf(
                     "slot %0d user %0d D=%0d offset %0.3f us",
                     slot.slot,
                     u,
                     slot.users[u].comb_factor(),
                     slot.users[u].timing_offset * 1.0e6
                     ));
      end
    end
    env.run_planned();
    finish_checks();
    evm = to_db(env.err_ideal_power / env.ideal_power);
    env.progress($sformatf("EVM %0.2f dB against -40 dB", evm));
    if (env.lanes_checked == 0 || evm > -40.0) tb_error("EVM above -40 dB");
  endtask

  // 30 dB SNR with timing offsets up to 2 us in MMSE: the noise codes must
  // match the model, and their mean must agree with the measured error power
  task test_noise_timing();
    real noise = 0.0;
    real error;
    int unsigned lanes = 0;
    env.gen.force_modulation  = 4;
    env.gen.max_timing_offset = 2.0e-6;
    setup(24);
    for (int i = 0; i < 2; i++) begin
      tb_slot slot = env.gen.make_slot(env.next_slot, 24, env.rng.range(2, 6), pilot_patterns[i]);
      slot.noise_sigma = 0.125 / 31.62;
      foreach (slot.users[u]) slot.users[u].rx_mode = RX_MMSE;
      env.prepare(slot);
      env.plan(slot);
    end
    env.run_planned();
    finish_checks();
    foreach (env.sink.beats[i]) begin
      tb_eq_beat_t beat = env.sink.beats[i];
      for (int lane = 0; lane < $countones(beat.keep) / 4; lane++) begin
        int code = beat.user.noise_scale[lane];
        if (code == 0 || code == 255) continue;
        noise += (1.0 + real'(code % 8) / 8.0) * $pow(2.0, real'((code - 128) >>> 3));
        lanes++;
      end
    end
    if (lanes == 0 || env.lanes_checked == 0) begin
      tb_error("no equalized lane to measure");
      return;
    end
    noise = noise / real'(lanes);
    error = env.err_ideal_power / real'(env.lanes_checked);
    env.progress($sformatf(
                 "mean noise scale %0.2f dB, measured error power %0.2f dB per lane",
                 to_db(
                     noise
                 ),
                 to_db(
                     error
                 )
                 ));
    if (to_db(noise) - to_db(error) > 3.0 || to_db(error) - to_db(noise) > 3.0)
      tb_error("the noise scale and the measured error differ by more than 3 dB");
  endtask

  // ----------------------------------------------------------------------
  // Estimate MSE on faded channels against the double-precision model
  // ----------------------------------------------------------------------
  task test_faded();
    string       channel = "dv/tests/cases/faded_ped_a_3.txt";
    string       dump = "build/faded.dump";
    string       policy = "linear";
    real         snr_first = -5.0;
    real         snr_step = 5.0;
    int          snr_count = 8;
    int          slots_per_snr = 1;
    int          carrier = 24;
    int          users = 3;
    int          status;
    string       results = "";
    real         max_offset = 0.0;
    string       banks = "dv/tests/cases/lmmse_banks.txt";
    int          group_ports = 1;
    string       command;
    real         snr_db                                       [$];
    est_policy_e policy_code;
    void'($value$plusargs("channel=%s", channel));
    void'($value$plusargs("dump=%s", dump));
    void'($value$plusargs("policy=%s", policy));
    void'($value$plusargs("snr_first=%f", snr_first));
    void'($value$plusargs("snr_step=%f", snr_step));
    void'($value$plusargs("snr_count=%d", snr_count));
    void'($value$plusargs("slots_per_snr=%d", slots_per_snr));
    void'($value$plusargs("results=%s", results));
    void'($value$plusargs("max_offset=%f", max_offset));
    void'($value$plusargs("banks=%s", banks));
    void'($value$plusargs("group_ports=%d", group_ports));
    if (group_ports > 1) begin
      carrier = 32;
      users   = 4;
    end
    case (policy)
      "averaging": policy_code = EST_AVERAGING;
      "dft":       policy_code = EST_DFT;
      "lmmse":     policy_code = EST_LMMSE;
      "adaptive":  policy_code = EST_ADAPTIVE;
      default:     policy_code = EST_LINEAR;
    endcase

    // Load the channel and set up the carrier
    env.gen.load_faded(channel);
    env.gen.chan_kind         = CHAN_FADED;
    env.gen.max_timing_offset = max_offset;
    setup(carrier);
    if (policy_code == EST_LMMSE || policy_code == EST_ADAPTIVE) load_banks(banks);
    env.progress($sformatf(
                 "%s, %0d realizations, policy %s, %0d SNR points from %0.1f dB",
                 channel,
                 env.gen.faded_count,
                 policy,
                 snr_count,
                 snr_first
                 ));

    // Plan one slot per SNR point and repeat
    for (int point = 0; point < snr_count; point++) begin
      for (int repeat_index = 0; repeat_index < slots_per_snr; repeat_index++) begin
        real snr = snr_first + snr_step * real'(point);
        real ratio = $pow(10.0, snr / 10.0);
        tb_slot slot = env.gen.make_slot(env.next_slot, carrier, users, pilot_patterns[0]);

        // Keep the total received power near 0.1 of full scale at every SNR
        slot.amplitude   = 0.1 / $sqrt(1.0 + 1.0 / ratio);
        slot.noise_sigma = slot.amplitude / $sqrt(ratio);
        foreach (slot.users[u]) begin
          tb_user user = slot.users[u];
          user.prb_start   = u * carrier / users;
          user.prb_count   = carrier / users;
          user.comb        = u % 3;
          user.comb_offset = env.rng.range(0, int'(user.comb_factor()) - 1);
          user.est_policy  = policy_code;

          // Give the fourth user, at comb 2, a group of several ports on orthogonal shifts
          if (u == 3) begin
            int base = env.rng.range(0, 7);
            int spacing = (group_ports == 2) ? 4 : 2;
            user.layers     = group_ports;
            user.rx_mode    = RX_MMSE;
            user.cover_code = '0;
            for (int p = 0; p < 4; p++) user.cshift[p] = 4'((base + spacing * p) % 8);
          end
        end
        env.prepare(slot);
        env.plan(slot);
        snr_db.push_back(snr);
      end
    end
    env.run_planned();
    finish_checks();

    // Hand the estimates to the model
    write_faded_dump(dump, snr_db, policy);
    command = $sformatf("python3 dv/model/check_faded.py %s", dump);
    if (results != "") command = {command, " --results ", results};
    if ($test$plusargs("target3")) command = {command, " --target3"};
    env.progress(command);
    status = $system(command);
    if (status != 0) tb_error("estimate MSE not within 0.25 dB of the double-precision model");
  endtask

  // Load the LMMSE banks of the double-precision model into the block
  task load_banks(string path);
    int            fd;
    int            count = 0;
    string         title;
    logic  [127:0] beat;
    logic  [ 31:0] status = '0;
    addr_t         base = 40'h00_5000_0000;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open bank image %s", path));
      return;
    end

    // Copy the image into memory
    void'($fgets(title, fd));
    while (!$feof(
        fd
    )) begin
      if ($fscanf(fd, "%h", beat) != 1) break;
      env.mem.write_line(base + addr_t'(16 * count), beat);
      count++;
    end
    $fclose(fd);

    // Start the load and wait for it
    env.axil.wr(REG_BANK_ADDR_LO, base[31:0]);
    env.axil.wr(REG_BANK_ADDR_HI, 32'(base[39:32]));
    env.axil.wr(REG_BANK_CTRL, 32'd1);
    for (int poll = 0; poll < 100 && !status[1]; poll++) begin
      repeat (200) @(posedge vif.clk);
      env.axil.rd(REG_BANK_STATUS, status);
    end
    env.progress($sformatf("%0d bank image beats from %s, BANK_STATUS 0x%0h", count, path, status));
    if (!status[1]) tb_error("LMMSE banks not loaded");
    else env.model.est.loaded_from(env.mem, base);
  endtask

  // Write what the double-precision model needs: users, pilots, received pilot REs, estimates
  function void write_faded_dump(string path, real snr_db[$], string policy);
    cplx16_t sample;
    int      fd = $fopen(path, "w");
    if (fd == 0) begin
      tb_error($sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(fd, "channel %s", env.gen.faded_path);
    $fdisplay(fd, "policy %s", policy);
    $fdisplay(fd, "antennas %0d", TCE_CFG.num_antennas);
    foreach (env.slots[i]) begin
      tb_slot slot = env.slots[i];
      $fdisplay(fd, "slot %0d %0d %0.4f %0.12f %0.12f %0d", i, slot.slot, snr_db[i],
                slot.amplitude, slot.noise_sigma, slot.pilot_mask);

      // Users and their host pilot values
      foreach (slot.users[u]) begin
        tb_user user = slot.users[u];
        $fdisplay(fd, "user %0d %0d %0d %0d %0d %0d %0d %0d %0d %0.6e %0d %0d %0d %0d %0d", u,
                  user.realization, user.prb_start, user.prb_count, user.comb_factor(),
                  user.comb_offset, user.shift(0), user.phase_step[0], user.accepted,
                  user.timing_offset, user.layers, user.shift(0), user.shift(1), user.shift(2),
                  user.shift(3));
        for (int p = 0; p < $countones(slot.pilot_mask) && p < int'(MAX_PILOT_SYMS); p++) begin
          foreach (user.pilots[p][k]) begin
            sample = user.pilots[p][k];
            $fdisplay(fd, "pilot %0d %0d %0d %0d %0d", u, p, k, int'(sample.re), int'(sample.im));
          end
        end
      end

      // Received samples at the pilot symbols inside the allocations
      for (int sym = 0; sym < int'(SYMS_PER_SLOT); sym++) begin
        if (!slot.pilot_mask[sym]) continue;
        for (int sc = 0; sc < int'(slot.num_sc()); sc++) begin
          string line;
          bit    allocated = 1'b0;
          foreach (slot.users[u]) if (slot.users[u].covers(sc)) allocated = 1'b1;
          if (!allocated) continue;
          line = $sformatf("rx %0d %0d", sym, sc);
          for (int a = 0; a < int'(TCE_CFG.num_antennas); a++) begin
            sample = slot.rx[sym][sc*MAX_ANT+a];
            line   = {line, $sformatf(" %0d %0d", int'(sample.re), int'(sample.im))};
          end
          $fdisplay(fd, "%s", line);
        end
      end
    end

    // Estimates, each given to the last slot whose tick came before it
    foreach (env.est_mon.seen[i]) begin
      chan_est_t got = env.est_mon.seen[i].est;
      string line;
      int owner = -1;
      foreach (env.slots[s]) begin
        if (env.iq.tick_cycle[env.slots[s].slot] <= env.est_mon.seen[i].cycle) owner = s;
      end
      if (owner < 0) continue;
      line = $sformatf("est %0d %0d %0d %0d %0d %0d", owner, got.user, got.port, got.pidx, got.sym,
                       got.sc);
      for (int a = 0; a < int'(TCE_CFG.num_antennas); a++) begin
        sample = got.h[a];
        line   = {line, $sformatf(" %0d %0d", int'(sample.re), int'(sample.im))};
      end
      $fdisplay(fd, "%s", line);
    end
    $fclose(fd);
  endfunction

  // ----------------------------------------------------------------------
  // Latency at full carrier
  // ----------------------------------------------------------------------
  task test_latency(logic [13:0] mask);
    tb_slot slot;
    longint unsigned last_in;
    longint unsigned last_out = 0;
    env.symbol_period = 6552 * ((TCE_CFG.num_antennas > GROUP_ANT) ? 2 : 1) / 2 + 400;
    env.late_margin   = 1000;
    env.hard_reset();
    env.configure();
    slot = env.gen.make_slot(env.next_slot, TCE_CFG.max_prb, 16, mask);
    slot.noise_sigma = 0.002;
    env.prepare(slot);
    env.plan(slot);
    env.run_planned();
    last_in = env.iq.sym_end_cycle[int'(slot.slot)*16+13];
    foreach (env.sink.beats[i]) begin
      if (env.sink.beats[i].user.slot == slot_t'(slot.slot) && env.sink.beats[i].cycle > last_out)
        last_out = env.sink.beats[i].cycle;
    end
    env.progress($sformatf(
                 "pilots %b: last output %0d cycles after the last input beat (target 53000)",
                 mask,
                 last_out - last_in
                 ));
    if (last_out < last_in || last_out - last_in > 53000) tb_error("latency above 53,000 cycles");
    finish_checks();
  endtask

  // ----------------------------------------------------------------------
  // Faults, each on the second of three slots with the same samples
  // ----------------------------------------------------------------------

  // Copy a slot under the next slot number, with its own descriptor
  function tb_slot twin_of(tb_slot slot, addr_t pilot_shift = 0);
    tb_slot twin = new slot;
    twin.users.delete();
    foreach (slot.users[u]) begin
      tb_user copy = new slot.users[u];
      copy.pilot_addr = slot.users[u].pilot_addr + pilot_shift;
      copy.report_addr = addr_t'(40'h00_4000_0000 + (env.gen.slot_seq % 64) * 40'h10_0000 + u * 40'h8000);
      twin.users.push_back(copy);
    end
    twin.slot      = env.next_slot;
    twin.job_id    = slot.job_id + 1;
    twin.accounted = 1'b1;
    twin.flushed   = 1'b0;
    twin.desc_addr = addr_t'(40'h00_1000_0000 + (env.gen.slot_seq % 64) * 40'h400);
    env.gen.slot_seq++;
    foreach (twin.sym_fault[s]) begin
      twin.sym_fault[s]  = SYMF_NONE;
      twin.fault_arg[s]  = 0;
      twin.wrong_slot[s] = 1'b0;
      twin.open_end[s]   = 1'b0;
    end
    return twin;
  endfunction

  function bit eligible(tb_user user, int unsigned sym);
    return user.accepted && sym >= user.sym_first && sym <= user.sym_last;
  endfunction

  // Subcarriers that a user owns, from low up to its end
  function int unsigned owned_low(tb_slot slot, tb_user user);
    return 12 * env.model.own_first(slot, user);
  endfunction

  // Samples of one input beat
  function int unsigned beat_samples();
    return (env.iq.groups == 2) ? GROUP_ANT : TCE_CFG.num_antennas;
  endfunction

  // Records of a data symbol lost whole for every owner
  function void expect_symbol_lost(tb_slot slot, int unsigned sym, rec_code_e code);
    expect_record(code, slot.slot, 0, 1);
    foreach (slot.users[u]) begin
      tb_user user = slot.users[u];
      int unsigned low = owned_low(slot, user);
      if (eligible(user, sym) && user.end_sc() > low) begin
        expect_record(REC_COUNT_SYMBOL, slot.slot, u, (user.end_sc() - low) * TCE_CFG.num_antennas);
      end
    end
  endfunction

  // Records of a pilot symbol lost for every user
  function void expect_pilot_lost(tb_slot slot, int unsigned sym, rec_code_e code);
    expect_record(code, slot.slot, 0, 1);
    foreach (slot.users[u]) begin
      if (eligible(slot.users[u], sym)) begin
        expect_record(REC_PILOT_LOST, slot.slot, u, 1);
        expect_record(REC_COUNT_ABORTED, slot.slot, u);
        env.user_disturbed[env.key(slot.slot, u)] = 1'b1;
      end
    end
  endfunction

  function int first_data_symbol(tb_slot slot, int unsigned from = 1);
    for (int s = int'(from); s < 13; s++) if (!slot.pilot_mask[s]) return s;
    return -1;
  endfunction

  function int first_pilot_symbol(tb_slot slot, int unsigned from = 0);
    for (int s = int'(from); s < 14; s++) if (slot.pilot_mask[s]) return s;
    return -1;
  endfunction

  // Cycle at which a symbol of a planned slot starts
  function longint unsigned symbol_start(tb_slot slot, int unsigned sym);
    return env.iq.tick_cycle[slot.slot] + longint'(sym) * env.symbol_period;
  endfunction

  task wait_cycle(longint unsigned cycle);
    while (vif.cycle < cycle) @(posedge vif.clk);
  endtask

  bit     check_latency    = 1'b1;
  tb_slot fault_reference;
  tb_slot fault_slot;
  tb_slot fault_after;

  // Plan three slots: fault-free, the one a test breaks, and fault-free again
  task plan_fault_slots(int unsigned carrier_prb, int unsigned users, logic [13:0] mask,
                        int unsigned period_scale = 3);
    env.symbol_period = period_for(carrier_prb) * period_scale;
    env.late_margin   = period_for(carrier_prb) / 2;
    env.hard_reset();
    env.configure();
    fault_reference = random_slot(carrier_prb, users, mask);
    env.plan(fault_reference);
    fault_slot = twin_of(fault_reference, 40'h8000);
  endtask

  task finish_fault_test();
    fault_after = twin_of(fault_reference);
    env.prepare(fault_after, 1'b0);
    env.plan(fault_after);
    env.run_planned();
    finish_checks();
    env.compare_twins(fault_reference, fault_slot);
    env.compare_twins(fault_reference, fault_after);
  endtask

  task test_symbol_fault(tb_sym_fault_e kind, bit on_pilot);
    int sym;
    plan_fault_slots(16, 4, 14'b00_1000_0000_0100);
    sym = on_pilot ? first_pilot_symbol(fault_slot, 3) : first_data_symbol(fault_slot, 4);
    fault_slot.sym_fault[sym] = kind;
    case (kind)
      SYMF_SHORT, SYMF_GROUP: fault_slot.fault_arg[sym] = env.iq.expected_beats(fault_slot) / 2 + 1;
      SYMF_LONG: fault_slot.fault_arg[sym] = 7;
      SYMF_LATE: fault_slot.fault_arg[sym] = env.late_margin / 2;
      default: fault_slot.fault_arg[sym] = 0;
    endcase
    env.prepare(fault_slot, 1'b0);
    env.plan(fault_slot);
    env.progress($sformatf(
                 "slot %0d: %s on %s symbol %0d",
                 fault_slot.slot,
                 kind.name(),
                 on_pilot ? "pilot" : "data",
                 sym
                 ));
    if (on_pilot && kind != SYMF_LONG) begin
      case (kind)
        SYMF_MISSING:           expect_pilot_lost(fault_slot, sym, REC_SYM_MISSING);
        SYMF_SHORT, SYMF_GROUP: expect_pilot_lost(fault_slot, sym, REC_SYM_SHORT);
        SYMF_LATE:              expect_pilot_lost(fault_slot, sym, REC_SYM_LATE);
        default:                expect_pilot_lost(fault_slot, sym, REC_SYM_DUP);
      endcase
    end else begin
      case (kind)
        SYMF_MISSING: expect_symbol_lost(fault_slot, sym, REC_SYM_MISSING);
        SYMF_LATE: expect_symbol_lost(fault_slot, sym, REC_SYM_LATE);
        SYMF_DUPLICATE: expect_record(REC_SYM_DUP, fault_slot.slot, 0, 1);
        SYMF_LONG:
        expect_record(REC_SYM_LONG, fault_slot.slot, 0, fault_slot.fault_arg[sym] * beat_samples());
        SYMF_SHORT, SYMF_GROUP: begin
          int unsigned kept = fault_slot.fault_arg[sym] / env.iq.groups;
          expect_record(REC_SYM_SHORT, fault_slot.slot, 0, 1);
          foreach (fault_slot.users[u]) begin
            tb_user user = fault_slot.users[u];
            int unsigned low = owned_low(fault_slot, user);
            int unsigned high = user.end_sc();
            int unsigned boundary = (kept < low) ? low : (kept > high ? high : kept);
            if (eligible(user, sym) && high > boundary) begin
              expect_record(REC_COUNT_SYMBOL, fault_slot.slot, u,
                            (high - boundary) * TCE_CFG.num_antennas);
            end
          end
        end
        default: ;
      endcase
    end

    // Record the beat that settles the fault
    begin
      rec_code_e code;
      case (kind)
        SYMF_MISSING:           code = REC_SYM_MISSING;
        SYMF_SHORT, SYMF_GROUP: code = REC_SYM_SHORT;
        SYMF_LONG:              code = REC_SYM_LONG;
        SYMF_LATE:              code = REC_SYM_LATE;
        default:                code = REC_SYM_DUP;
      endcase
      for (int pass = 0; pass < 2; pass++) begin
        if (pass == 1) begin
          if (!on_pilot || kind == SYMF_LONG) break;
          code = REC_PILOT_LOST;
        end
        case (kind)
          SYMF_MISSING: expect_settle(code, fault_slot.slot, 1, sym + 1, 0);
          SYMF_SHORT: expect_settle(code, fault_slot.slot, 2, sym, 0);
          SYMF_GROUP: expect_settle(code, fault_slot.slot, 3, sym, 0);
          SYMF_LONG: expect_settle(code, fault_slot.slot, 2, sym, 0);
          SYMF_LATE:
          expect_settle(code, fault_slot.slot, 0, sym, symbol_start(fault_slot, sym + 1
                        ) + env.late_margin + 1);
          default: expect_settle(code, fault_slot.slot, 1, sym, 0);
        endcase
      end
    end
    finish_fault_test();
  endtask

  // A data symbol missing mid-slot, then new allocation sizes in the next slot
  task test_missing_then_resize();
    tb_slot next;
    int sym;
    plan_fault_slots(16, 4, 14'b00_1000_0000_0100);
    sym = first_data_symbol(fault_slot, 6);
    fault_slot.sym_fault[sym] = SYMF_MISSING;
    env.prepare(fault_slot, 1'b0);
    env.plan(fault_slot);
    expect_symbol_lost(fault_slot, sym, REC_SYM_MISSING);
    next = random_slot(16, 3, 14'b00_1000_0000_0100);
    env.plan(next);
    env.progress($sformatf(
                 "slot %0d misses symbol %0d, slot %0d has %0d users of new sizes",
                 fault_slot.slot,
                 sym,
                 next.slot,
                 next.users.size()
                 ));
    env.run_planned();
    finish_checks();
    env.compare_twins(fault_reference, fault_slot);
  endtask

  // A slot with no job
  task test_no_job();
    plan_fault_slots(16, 4, 14'b00_1000_0000_0100);
    env.plan(fault_slot, 1'b0);
    expect_record(REC_NO_JOB, fault_slot.slot, 0, 1);
    expect_record(REC_COUNT_NO_JOB, fault_slot.slot, 0,
                  14 * fault_slot.num_sc() * TCE_CFG.num_antennas);
    finish_fault_test();
  endtask

  // Descriptor, pilot or record bursts that fail
  task test_dma_error(string target, logic [1:0] resp, int failures);
    int victim;
    bit permanent = failures < 0;
    plan_fault_slots(16, 4, 14'b00_1000_0000_0100);
    env.prepare(fault_slot, 1'b0);
    victim = fault_slot.users.size() - 1;
    case (target)
      "descriptor": begin
        env.mem.add_fault(fault_slot.desc_addr, fault_slot.desc_addr + DESC_BYTES - 1, 1'b1, 1'b0,
                          resp, failures);
        if (permanent) begin
          fault_slot.has_job = 1'b0;
          // Every beat of the descriptor fails, so beat 0 does not arrive and the slot field reads 0
          expect_record(REC_DESC_ERROR, 0, 0, 1);
          expect_record(REC_NO_JOB, fault_slot.slot, 0, 1);
          expect_record(REC_COUNT_NO_JOB, fault_slot.slot, 0,
                        14 * fault_slot.num_sc() * TCE_CFG.num_antennas);
        end
      end
      "pilot": begin
        tb_user user = fault_slot.users[victim];
        env.mem.add_fault(user.pilot_addr, user.pilot_addr + 40'h7FFF, 1'b1, 1'b0, resp, failures);
        if (permanent) begin
          expect_record(REC_PILOT_ERROR, fault_slot.slot, victim, 1);
          expect_record(REC_COUNT_ABORTED, fault_slot.slot, victim);
          env.user_disturbed[env.key(fault_slot.slot, victim)] = 1'b1;
        end
      end
      default: begin
        int sym = first_data_symbol(fault_slot, 4);
        fault_slot.sym_fault[sym] = SYMF_MISSING;
        expect_symbol_lost(fault_slot, sym, REC_SYM_MISSING);
        env.mem.add_fault(env.rec_mon.base, env.rec_mon.base + 40'hFFFF, 1'b0, 1'b1, resp,
                          failures);
      end
    endcase
    env.progress($sformatf(
                 "slot %0d: %s %s responses on the %s",
                 fault_slot.slot,
                 permanent ? "persistent" : $sformatf(
                     "%0d", failures
                 ),
                 resp == AXI_RESP_SLVERR ? "SLVERR" : "DECERR",
                 target
                 ));
    if (target == "descriptor" && permanent) begin
      env.plan(fault_slot, 1'b0);
      env.pending_jobs.push_back(fault_slot);
    end else begin
      env.plan(fault_slot);
    end

    // Let the failing record writes through again after the slot
    if (target == "record" && permanent) begin
      check_latency = 1'b0;
      fork
        begin
          wait_cycle(symbol_start(fault_slot, 13));
          env.progress("record ring writable again");
          env.mem.clear_faults();
        end
      join_none
    end
    finish_fault_test();
  endtask

  // The pilot fetch of the last user for the second pilot symbol arrives late
  task test_pilot_late();
    tb_user      user;
    int unsigned beats;
    plan_fault_slots(16, 4, 14'b00_1000_0000_0100);
    env.prepare(fault_slot, 1'b0);
    env.plan(fault_slot);
    user  = fault_slot.users[fault_slot.users.size()-1];
    beats = (user.sequence_count + 3) / 4;

    // Hold the read until just after the second pilot symbol starts
    env.mem.add_fault(user.pilot_addr + 16 * beats, user.pilot_addr + 32 * beats - 1, 1'b1, 1'b0,
                      AXI_RESP_OKAY, 1, int'(symbol_start(fault_slot, 11) + 200 - vif.cycle));
    expect_record(REC_PILOT_LATE, fault_slot.slot, user.index, 1);
    expect_settle(REC_PILOT_LATE, fault_slot.slot, 1, 11, 0);
    expect_record(REC_COUNT_ABORTED, fault_slot.slot, user.index);
    env.user_disturbed[env.key(fault_slot.slot, user.index)] = 1'b1;
    finish_fault_test();
  endtask

  // Software abort of one user or of the whole slot in mid-slot
  task test_sw_abort(bit whole_slot);
    int victim;
    plan_fault_slots(16, 4, 14'b00_1000_0000_0100);
    env.prepare(fault_slot, 1'b0);
    env.plan(fault_slot);
    victim = 1;
    if (whole_slot) begin
      expect_record(REC_SW_ABORT_SLOT, fault_slot.slot, 0, 1);
      mark_flushed(fault_slot);
      foreach (fault_slot.users[u]) env.user_disturbed[env.key(fault_slot.slot, u)] = 1'b1;
    end else begin
      expect_record(REC_SW_ABORT_USER, fault_slot.slot, victim, 1);
      expect_record(REC_COUNT_ABORTED, fault_slot.slot, victim);
      env.user_disturbed[env.key(fault_slot.slot, victim)] = 1'b1;
    end
    fork
      begin
        wait_cycle(symbol_start(fault_slot, 6) + 100);
        env.progress($sformatf(
                     "abort of slot %0d %s", fault_slot.slot, whole_slot ? "whole" : "user 1"));
        env.axil.wr(REG_ABORT,
                    whole_slot ? (32'h100 | fault_slot.slot) : ((32'h1 << (16 + victim)) | fault_slot.slot));
        expect_settle(whole_slot ? REC_SW_ABORT_SLOT : REC_SW_ABORT_USER, fault_slot.slot, 0, 0,
                      vif.cycle);
      end
    join_none
    finish_fault_test();
  endtask

  // Two-bit error on a data RE or a pilot RE
  // Two-bit error on a data RE, or on a pilot RE in the main copy or in both copies
  task test_ecc(bit on_pilot, bit both_copies = 1'b1, bit want_record = 1'b0);
    int sym;
    tb_user user;
    int unsigned sc;
    logic [31:0] count;
    logic [31:0] corrected;
    bit lost = !on_pilot || both_copies;
    plan_fault_slots(16, 4, 14'b00_1000_0000_0100);
    env.prepare(fault_slot, 1'b0);
    env.plan(fault_slot);
    user = fault_slot.users[0];
    sym = on_pilot ? first_pilot_symbol(fault_slot, 3) : first_data_symbol(fault_slot, 4);
    sc = user.first_sc() + ((user.comb_offset + user.comb_factor() - (user.first_sc() % user.comb_factor())) % user.comb_factor());
    if (lost) env.user_disturbed[env.key(fault_slot.slot, user.index)] = 1'b1;
    if (lost && on_pilot) env.missing_exempt[env.key(fault_slot.slot, user.index)] = 1'b1;
    if (on_pilot && both_copies) begin
      expect_record(REC_ECC_PILOT, fault_slot.slot, user.index, 1);
      expect_record(REC_COUNT_ABORTED, fault_slot.slot, user.index);
    end
    if (!on_pilot) foreach (fault_slot.users[u]) allow_record(REC_ECC_DATA, fault_slot.slot, u);
    fork
      begin
        wait_cycle(symbol_start(fault_slot, sym) - 16);
        env.progress($sformatf(
                     "two-bit error armed for sc %0d of symbol %0d, %s",
                     sc,
                     sym,
                     on_pilot && !both_copies ? "main copy" : "both copies"
                     ));
        env.axil.wr(REG_ECC_INJECT, (32'(sc) << 16) | (both_copies ? 32'h20 : 32'h0) | 32'h6);
      end
    join_none
    finish_fault_test();
    env.axil.rd(REG_CNT_ECC_UNCORR, count);
    env.axil.rd(REG_CNT_ECC_CORR, corrected);
    env.progress($sformatf("CNT_ECC_UNCORR %0d, CNT_ECC_CORR %0d", count, corrected));
    if (lost && count != 1) tb_error("uncorrectable count is not 1");
    if (!lost && (count != 0 || corrected != 1))
      tb_error("a two-bit error in the main copy of a pilot RE is not corrected from the mirror");
    if (!on_pilot) begin
      int flagged = 0;
      foreach (env.sink.beats[i]) begin
        tb_eq_beat_t beat = env.sink.beats[i];
        if (beat.user.slot != slot_t'(fault_slot.slot) || beat.id != user.index || beat.user.sym != sym_t'(sym))
          continue;
        if (beat.user.erasure) begin
          flagged++;
          if (beat.user.first_sc > sc_t'(sc) || beat.user.first_sc + 3 < sc_t'(sc) ||
            beat.user.noise_scale[sc - beat.user.first_sc] != NOISE_SCALE_ERASURE) begin
            tb_error("erasure flagged on the wrong lane");
          end
        end
      end
      env.progress($sformatf("%0d beats flagged as erasure", flagged));
      if (flagged != 1) tb_error("the erased RE is not flagged exactly once");
      if (want_record && env.rec_mon.count_code(REC_ECC_DATA, fault_slot.slot) != 1) begin
        tb_error($sformatf(
                 "%0d REC_ECC_DATA records for slot %0d, expected 1",
                 env.rec_mon.count_code(
                     REC_ECC_DATA, fault_slot.slot
                 ),
                 fault_slot.slot
                 ));
      end
    end
  endtask

  // One error at a pilot RE that the block takes back whole, counted once in
  // CNT_ECC_CORR: a one-bit error under DFT smoothing, which the pre-read and
  // the normal read both read, or a two-bit error in the mirror copy alone
  task test_ecc_counted(bit dft);
    int sym;
    int pick = -1;
    tb_user user;
    int unsigned sc;
    logic [31:0] corrected;
    logic [31:0] uncorrected;
    string what;
    string copy;
    env.symbol_period = period_for(16) * 3;
    env.late_margin   = period_for(16) / 2;
    env.hard_reset();
    env.configure();
    if (dft) begin
      tb_user smoothed_user;
      fault_reference = env.gen.empty_slot(env.next_slot, 16, 14'b00_1000_0000_0100);
      smoothed_user =
          env.gen.add_user(fault_reference, 0, 12, 0, 0, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE);
      smoothed_user.est_policy = EST_DFT;
      void'(env.gen.add_user(fault_reference, 12, 4, 0, 1, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE));
    end else begin
      fault_reference = env.gen.make_slot(env.next_slot, 16, 4, 14'b00_1000_0000_0100);
    end
    fault_reference.noise_sigma = 0.002;
    env.prepare(fault_reference);
    env.plan(fault_reference);
    fault_slot = twin_of(fault_reference, 40'h8000);
    env.prepare(fault_slot, 1'b0);
    env.plan(fault_slot);

    // Take a user whose pilot REs the pre-read reads when smoothing is on
    foreach (fault_slot.users[u]) begin
      if (pick < 0 && fault_slot.users[u].accepted && (!dft || tb_fsmooth_model::smoothed(
              fault_slot.users[u]
          )))
        pick = u;
    end
    if (pick < 0) begin
      tb_error("no accepted user for the injection");
      return;
    end
    user = fault_slot.users[pick];
    sym = first_pilot_symbol(fault_slot, 3);
    sc = user.first_sc() + ((user.comb_offset + user.comb_factor() -
                            (user.first_sc() % user.comb_factor())) % user.comb_factor());
    what = "two-bit error";
    copy = "mirror copy";
    if (dft) begin
      what = "one-bit error";
      copy = "main copy, DFT smoothing";
    end
    fork
      begin
        wait_cycle(symbol_start(fault_slot, sym) - 16);
        env.progress($sformatf(
                     "%s armed for sc %0d of symbol %0d, user %0d, %s", what, sc, sym, pick, copy));
        env.axil.wr(REG_ECC_INJECT, (32'(sc) << 16) | (dft ? 32'h5 : 32'h16));
      end
    join_none
    finish_fault_test();
    env.axil.rd(REG_CNT_ECC_CORR, corrected);
    env.axil.rd(REG_CNT_ECC_UNCORR, uncorrected);
    env.progress($sformatf("CNT_ECC_CORR %0d, CNT_ECC_UNCORR %0d", corrected, uncorrected));
    if (corrected != 1 || uncorrected != 0) tb_error("the error is not counted exactly once");
  endtask

  // Users on disjoint PRBs with different symbol ranges
  task test_symbol_ranges();
    tb_slot slot;
    setup(16);
    slot = env.gen.make_slot(env.next_slot, 16, 3, 14'b00_1000_1000_0100);
    slot.users[0].sym_first = 0;
    slot.users[0].sym_last = 13;
    slot.users[1].sym_first = 2;
    slot.users[1].sym_last = 7;
    slot.users[2].sym_first = 7;
    slot.users[2].sym_last = 12;
    slot.noise_sigma = 0.002;
    env.prepare(slot);
    env.plan(slot);
    env.run_planned();
    finish_checks();
  endtask

  // Output stalled until the ring runs out of slots
  task test_ring_full();
    tb_slot slots[3];
    setup(16);
    env.sink.enabled = 1'b0;
    for (int i = 0; i < 3; i++) begin
      slots[i] = random_slot(16, 3, 14'b11_0000_0000_0000);
      env.plan(slots[i]);
    end
    fork
      begin
        wait_cycle(symbol_start(slots[2], 0));
        env.progress("output released");
        env.sink.enabled = 1'b1;
      end
    join_none
    expect_record(REC_RING_FULL, slots[0].slot, 0);
    mark_flushed(slots[0]);
    mark_flushed(slots[1]);
    foreach (slots[0].users[u]) env.user_disturbed[env.key(slots[0].slot, u)] = 1'b1;
    foreach (slots[1].users[u]) env.user_disturbed[env.key(slots[1].slot, u)] = 1'b1;
    env.run_planned();
    finish_checks();
  endtask

  // Invalid jobs and users, one validation rule at a time
  task test_invalid();
    tb_slot slot;
    tb_slot good;
    logic [31:0] status;
    string rules[$] = '{
        "users_zero",
        "users_many",
        "carrier_zero",
        "carrier_big",
        "mask_zero",
        "mask_five",
        "slot_order",
        "user_rules"
    };
    // Use a small ring so that the records wrap around it
    env.rec_mon.size = 64;
    setup(16);
    good = random_slot(16, 2, 14'b00_1000_0000_0100);
    env.plan(good);
    foreach (rules[r]) begin
      slot = env.gen.make_slot(env.next_slot, 16, 16, 14'b00_1000_0000_0100);
      slot.noise_sigma = 0.002;
      case (rules[r])
        "users_zero":   slot.num_users_field = 0;
        "users_many":   slot.num_users_field = 17;
        "carrier_zero": slot.carrier_prb = 0;
        "carrier_big":  slot.carrier_prb = TCE_CFG.max_prb + 1;
        "mask_zero":    slot.pilot_mask = 0;
        "mask_five":    slot.pilot_mask = 14'b01_0101_0101_0100;
        "slot_order":   slot.slot = (slot.slot + 200) % 256;
        default: begin
          // User u breaks rule u, users above 12 stay valid
          slot.users[0].prb_count = 0;
          slot.users[1].prb_count = 20;
          slot.users[2].layers = 0;
          slot.users[3].layers = 5;
          slot.users[4].sym_first = 9;
          slot.users[4].sym_last = 3;
          slot.users[5].comb = 3;
          slot.users[6].comb = 0;
          slot.users[6].comb_offset = 2;
          slot.users[7].rx_mode = RX_MMSE_IRC;
          slot.users[8].est_policy = 5;
          slot.users[9].cshift[0] = 4'd9;
          slot.users[10].layers = 2;
          slot.users[10].cshift[1] = slot.users[10].cshift[0];
          slot.users[10].cover_code[1] = slot.users[10].cover_code[0];
          slot.users[11].layers = 2;
          slot.users[11].cshift[1] = (slot.users[11].cshift[0] + 1) % 8;
          slot.users[12].sym_first = 12;
          slot.users[12].sym_last = 13;
          slot.users[13].prb_start = slot.users[12].prb_start;
          slot.users[13].prb_count = slot.users[12].prb_count;
          slot.users[13].sym_first = 0;
          slot.users[13].sym_last = 4;
        end
      endcase
      if (rules[r] == "carrier_zero" || rules[r] == "carrier_big") begin
        int unsigned carrier = slot.carrier_prb;
        env.prepare(slot);
        slot.carrier_prb = 16;
        env.gen.synthesize(slot);
        slot.carrier_prb = carrier;
      end else begin
        env.prepare(slot);
      end
      if (rules[r] == "slot_order") begin
        slot.record_slot = slot.slot;
        slot.slot        = env.next_slot;
      end
      env.progress(
          $sformatf(
          "slot %0d: %s, job %s", slot.slot, rules[r], slot.job_valid ? "valid" : "rejected"));
      env.plan(slot);
      if (!slot.job_valid) begin
        expect_record(REC_NO_JOB, slot.slot, 0, 1);
        expect_record(REC_COUNT_NO_JOB, slot.slot, 0, 14 * 16 * 12 * TCE_CFG.num_antennas);
      end
    end
    env.run_planned();
    finish_checks();
  endtask

  // ----------------------------------------------------------------------
  // Users that share PRBs
  // ----------------------------------------------------------------------

  // Fail a test whose point is lost when validation rejects one of its users
  function void require_accepted(tb_slot slot);
    foreach (slot.users[u]) begin
      if (!slot.users[u].accepted)
        tb_error($sformatf(
                 "slot %0d user %0d rejected (reason %s)", slot.slot, u, slot.users[u].reject.name()
                 ));
    end
  endfunction

  // One comb with two covers, a two-port user starting on an odd PRB, two combs
  // on the same PRBs, and a one-port user on one PRB at comb 8, offset 4
  function tb_slot shared_slot(int unsigned rx_mode, logic [13:0] mask);
    tb_slot slot = env.gen.empty_slot(env.next_slot, 24, mask);
    void'(env.gen.add_user(slot, 0, 8, 1, 1, 1, '{0, 0, 0, 0}, 4'b0000, rx_mode));
    void'(env.gen.add_user(slot, 0, 8, 1, 1, 1, '{0, 0, 0, 0}, 4'b0001, rx_mode));
    void'(env.gen.add_user(slot, 9, 5, 0, 0, 2, '{0, 2, 0, 0}, 4'b0000, rx_mode));
    void'(env.gen.add_user(slot, 15, 5, 0, 0, 1, '{0, 0, 0, 0}, 4'b0000, rx_mode));
    void'(env.gen.add_user(slot, 15, 5, 0, 1, 1, '{0, 0, 0, 0}, 4'b0000, rx_mode));
    void'(env.gen.add_user(slot, 22, 1, 2, 4, 1, '{0, 0, 0, 0}, 4'b0000, rx_mode));
    slot.noise_sigma = 0.002;
    return slot;
  endfunction

  // Copy a slot with its users in another order in the descriptor
  function tb_slot reordered(tb_slot slot, int order[$]);
    tb_slot twin = twin_of(slot);
    tb_user users[$];
    foreach (order[i]) begin
      tb_user user = twin.users[order[i]];
      user.origin = order[i];
      user.index  = i;
      users.push_back(user);
    end
    twin.users = users;
    return twin;
  endfunction

  // Every beat of each user of the reordered slot equals that of the same user before
  function void compare_reordered(tb_slot first, tb_slot second);
    tb_eq_beat_t a[int][$];
    tb_eq_beat_t b[int][$];
    int compared = 0;
    foreach (env.sink.beats[i]) begin
      tb_eq_beat_t beat = env.sink.beats[i];
      if (beat.user.slot == slot_t'(first.slot)) a[beat.id].push_back(beat);
      if (beat.user.slot == slot_t'(second.slot)) b[beat.id].push_back(beat);
    end
    foreach (second.users[u]) begin
      int origin = second.users[u].origin;
      if (!a.exists(origin) || !b.exists(u) || a[origin].size() != b[u].size()) begin
        tb_error($sformatf(
                 "user %0d of slot %0d and user %0d of slot %0d differ in beat count",
                 origin,
                 first.slot,
                 u,
                 second.slot
                 ));
        continue;
      end
      foreach (a[origin][i]) begin
        eq_tuser_t x = a[origin][i].user;
        eq_tuser_t y = b[u][i].user;
        x.slot = '0;
        y.slot = '0;
        if (a[origin][i].data != b[u][i].data || a[origin][i].keep != b[u][i].keep ||
            a[origin][i].last != b[u][i].last || x != y) begin
          tb_error($sformatf("user %0d beat %0d differs after the users were reordered", origin, i
                   ));
          break;
        end
        compared++;
      end
    end
    env.progress($sformatf(
                 "reordered slot %0d against slot %0d: %0d beats identical",
                 second.slot,
                 first.slot,
                 compared
                 ));

    // Say whether the specified arithmetic itself gives the same lanes in both orders
    compared = 0;
    foreach (second.users[u]) begin
      int ka = env.key(first.slot, second.users[u].origin);
      int kb = env.key(second.slot, u);
      if (!env.predicted.exists(ka) || !env.predicted.exists(kb)) continue;
      foreach (env.predicted[ka][i]) begin
        if (i < env.predicted[kb].size() && env.predicted[ka][i].exact == env.predicted[kb][i].exact)
          compared++;
      end
    end
    env.progress($sformatf("the model gives %0d identical beats in the two orders", compared));
  endfunction

  // Users sharing PRBs, checked against the model, then the same slot reordered
  task test_shared(int unsigned rx_mode);
    tb_slot first;
    tb_slot second;
    setup(24);
    first = shared_slot(rx_mode, 14'b00_1000_0000_0100);
    env.prepare(first);
    require_accepted(first);
    env.plan(first);
    second = reordered(first, '{5, 3, 4, 1, 0, 2});
    env.prepare(second, 1'b0);
    env.plan(second);
    foreach (first.users[u]) begin
      env.progress($sformatf(
                   "user %0d: PRB %0d+%0d, D=%0d offset %0d, %0d layers, %s",
                   u,
                   first.users[u].prb_start,
                   first.users[u].prb_count,
                   first.users[u].comb_factor(),
                   first.users[u].comb_offset,
                   first.users[u].layers,
                   first.users[u].accepted ? "accepted" : "rejected"
                   ));
    end
    env.run_planned();
    finish_checks();
    compare_reordered(first, second);
  endtask

  // Four ports on one offset at comb 8, and one-port users on one PRB at comb 8
  task test_four_layer();
    setup(16);
    for (int i = 0; i < 2; i++) begin
      tb_slot slot = env.gen.empty_slot(
          env.next_slot, 16, i == 0 ? 14'b00_1000_0000_0100 : 14'b10_0000_0000_0111
      );
      void'(env.gen.add_user(slot, 0, 6, 2, 0, 4, '{0, 2, 4, 6}, 4'b0000, RX_MMSE));
      void'(env.gen.add_user(slot, 8, 1, 2, 4, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE));
      void'(env.gen.add_user(slot, 11, 1, 2, 4, 1, '{0, 0, 0, 0}, 4'b0000, RX_MRC));
      void'(env.gen.add_user(slot, 12, 4, 1, 2, 2, '{1, 3, 0, 0}, 4'b0000, RX_MMSE));
      slot.noise_sigma = 0.002;
      env.prepare(slot);
      require_accepted(slot);
      env.plan(slot);
      foreach (slot.users[u]) begin
        env.progress($sformatf(
                     "slot %0d user %0d: %0d layers, %s",
                     slot.slot,
                     u,
                     slot.users[u].layers,
                     slot.users[u].accepted ? "accepted" : "rejected"
                     ));
      end
    end
    env.run_planned();
    finish_checks();
  endtask

  // Two users on one comb group whose channels are nearly collinear, at an SNR
  // where pass 1 passes and at one where the segment falls back to MRC
  task test_collinear();
    setup(16);
    for (int i = 0; i < 2; i++) begin
      tb_slot slot = env.gen.empty_slot(env.next_slot, 16, 14'b00_1000_0000_0100);
      int unsigned mode = (env.model.irc_support && TCE_CFG.en_irc) ? RX_MMSE_IRC : RX_MMSE;
      tb_user first = env.gen.add_user(slot, 0, 8, 0, 0, 1, '{0, 0, 0, 0}, 4'b0000, mode);
      tb_user second = env.gen.add_user(slot, 0, 8, 0, 0, 1, '{0, 0, 0, 0}, 4'b0001, mode);
      void'(env.gen.add_user(slot, 8, 8, 0, 0, 2, '{0, 2, 0, 0}, 4'b0000, RX_MMSE));

      // Give the second user the first one's channel of unit gain, disturbed by 60 dB
      for (int a = 0; a < int'(MAX_ANT); a++) begin
        first.taps[0].gain[0][a]  = c_expj(2.0 * TB_PI * env.rng.uniform());
        second.taps[0].gain[0][a] = c_add(first.taps[0].gain[0][a], env.gen.gauss_cplx(1.0e-6));
      end
      slot.noise_sigma = (i == 0) ? 0.001 : 0.0002;
      env.prepare(slot);
      require_accepted(slot);
      env.plan(slot);
      foreach (slot.users[u]) begin
        env.progress($sformatf(
                     "slot %0d user %0d: %s, noise sigma %0.4f",
                     slot.slot,
                     u,
                     slot.users[u].accepted ? "accepted" : "rejected",
                     slot.noise_sigma
                     ));
      end
    end
    env.run_planned();
    finish_checks();
    env.progress($sformatf(
                 "segments solved by pass 0: %0d, by pass 1: %0d, by the MRC candidate: %0d",
                 env.chain.solved_by[0],
                 env.chain.solved_by[1],
                 env.chain.solved_by[2]
                 ));
    if (env.chain.solved_by[1] == 0) tb_error("no segment was solved by pass 1");
    if (env.chain.solved_by[2] == 0) tb_error("no segment fell back to the MRC candidate");
  endtask

  // Full load: four layers on every PRB of the carrier, in eight pairs of a
  // three-layer and a one-layer user whose ranges start on odd PRBs
  function tb_slot full_load_slot(logic [13:0] mask, bit collinear);
    tb_slot slot = env.gen.empty_slot(env.next_slot, TCE_CFG.max_prb, mask);
    int unsigned starts[9] = '{0, 35, 69, 103, 137, 171, 205, 239, 273};
    int unsigned mode = (collinear && env.model.irc_support && TCE_CFG.en_irc) ? RX_MMSE_IRC : RX_MMSE;
    for (int i = 0; i < 8; i++) begin
      int unsigned last = (starts[i+1] < TCE_CFG.max_prb) ? starts[i+1] : TCE_CFG.max_prb;
      tb_user three;
      tb_user one;
      if (starts[i] >= last) break;
      three = env.gen.add_user(slot, starts[i], last - starts[i], 0, 0, 3, '{0, 2, 4, 0}, 4'b0000,
                               mode);
      one = env.gen.add_user(slot, starts[i], last - starts[i], 0, 0, 1, '{6, 0, 0, 0}, 4'b0000,
                             mode);

      // Give every layer a flat channel of unit gain on each antenna and the
      // one-layer user exactly the first layer's channel
      if (collinear) begin
        for (int a = 0; a < int'(MAX_ANT); a++) begin
          for (int p = 0; p < 3; p++)
          three.taps[0].gain[p][a] = c_expj(2.0 * TB_PI * env.rng.uniform());
          one.taps[0].gain[0][a] = three.taps[0].gain[0][a];
        end
      end
    end

    // Give the collinear load exact estimates and noise on the free pilot REs
    // of antenna 0 alone. Antennas 1 to 7 then carry only the loading, which
    // divides the whitened gain by about 120 from pass 0 to pass 1, so the
    // collinear layer's relative pivot, about 2 over that gain, lies near 0.03
    // of 2^-14 with the normal loading and near 3 with the heavier one. The
    // gain of pass 0 sits just above 2^20, where the first pivot's reciprocal
    // square root is most exact, because its rounding moves the computed
    // collinear pivot by up to about one threshold.
    slot.noise_sigma        = collinear ? 0.00412 : 0.002;
    slot.shaped_pilot_noise = collinear;
    return slot;
  endfunction

  // Full load as target 1 names it: one three-layer user on every PRB and the
  // fourth layer split among 15 one-layer users on the other comb-2 offset,
  // whose ranges meet at odd PRBs, every user on one estimator
  function tb_slot full_load_split_slot(logic [13:0] mask, int unsigned policy);
    tb_slot slot = env.gen.empty_slot(env.next_slot, TCE_CFG.max_prb, mask);
    int unsigned bounds[16] = '{
        0,
        19,
        37,
        55,
        73,
        91,
        109,
        127,
        145,
        163,
        181,
        199,
        217,
        235,
        253,
        273
    };
    int unsigned mode = (env.model.irc_support && TCE_CFG.en_irc) ? RX_MMSE_IRC : RX_MMSE;
    void'(env.gen.add_user(slot, 0, TCE_CFG.max_prb, 0, 0, 3, '{0, 2, 4, 0}, 4'b0000, mode));
    for (int i = 0; i < 15; i++) begin
      int unsigned last = (bounds[i+1] < TCE_CFG.max_prb) ? bounds[i+1] : TCE_CFG.max_prb;
      if (bounds[i] >= last) break;
      void'(env.gen.add_user(
          slot, bounds[i], last - bounds[i], 0, 1, 1, '{0, 0, 0, 0}, 4'b0000, mode
      ));
    end
    foreach (slot.users[u]) slot.users[u].est_policy = policy;

    // Put the three-layer user on an estimator of its own
    if ($test$plusargs("first_policy=")) slot.users[0].est_policy = policy_arg("first_policy");
    slot.noise_sigma = 0.002;
    return slot;
  endfunction

  // Estimator of a run from +policy, linear when it is not given
  function int unsigned policy_arg(string name = "policy");
    string policy = "linear";
    void'($value$plusargs({name, "=%s"}, policy));
    case (policy)
      "averaging": return EST_AVERAGING;
      "dft":       return EST_DFT;
      "lmmse":     return EST_LMMSE;
      "adaptive":  return EST_ADAPTIVE;
      default:     return EST_LINEAR;
    endcase
  endfunction

  bit full_load_split;

  // One or two full-load slots back to back, each timed from its last input beat
  task test_full_load(logic [13:0] mask, logic [13:0] next_mask = '0, bit collinear = 1'b0,
                      bit air_timing = 1'b0);
    tb_slot slots[$];
    env.symbol_period = air_timing ? 13166 : 6552 * ((TCE_CFG.num_antennas > GROUP_ANT) ? 2 : 1) / 2 + 400;
    env.late_margin = 1000;

    // Keep the watchdog out of the way, so that a slot that misses the target
    // still finishes and its real latency is measured
    env.deadline = 200000;
    env.hard_reset();
    env.configure();

    // Plan each slot before drawing the next, which takes the next slot number
    for (int i = 0; i < ((next_mask != 0) ? 2 : 1); i++) begin
      if (full_load_split) begin
        slots.push_back(full_load_split_slot((i == 0) ? mask : next_mask, policy_arg()));
      end else begin
        slots.push_back(full_load_slot((i == 0) ? mask : next_mask, collinear));
      end
      env.prepare(slots[i]);
      env.progress($sformatf(
                   "slot %0d: %0d users, estimator %0d, %0d segments",
                   slots[i].slot,
                   slots[i].users.size(),
                   slots[i].users[0].est_policy,
                   count_segments(
                       slots[i]
                   )
                   ));
      require_accepted(slots[i]);
      env.plan(slots[i]);
    end

    // Break the main copy of a pilot RE in the last pilot symbol of a run of
    // eight, which the mirror must still hold
    if (next_mask != 0) begin
      fork
        begin
          wait_cycle(symbol_start(slots[1], 3) - 16);
          env.progress("two-bit error armed for sc 100 of symbol 3 of the second slot, main copy");
          env.axil.wr(REG_ECC_INJECT, (32'd100 << 16) | 32'h6);
        end
      join_none
    end
    env.run_planned();
    foreach (slots[i]) begin
      longint unsigned last_in = env.iq.sym_end_cycle[int'(slots[i].slot)*16+13];
      longint unsigned last_out = 0;
      int unsigned     beats = 0;
      foreach (env.sink.beats[n]) begin
        if (env.sink.beats[n].user.slot != slot_t'(slots[i].slot)) continue;
        beats++;
        if (env.sink.beats[n].cycle > last_out) last_out = env.sink.beats[n].cycle;
      end
      env.progress($sformatf(
                   "full load, slot %0d, pilots %b: %0d beats, last output %0d cycles after the last input beat (target 53000)",
                   slots[i].slot,
                   slots[i].pilot_mask,
                   beats,
                   last_out - last_in
                   ));
      if (last_out < last_in || last_out - last_in > 53000) tb_error("latency above 53,000 cycles");
    end
    finish_checks();
    env.progress($sformatf(
                 "segments solved by pass 0: %0d, by pass 1: %0d, by the MRC candidate: %0d",
                 env.chain.solved_by[0],
                 env.chain.solved_by[1],
                 env.chain.solved_by[2]
                 ));
    if (collinear) begin
      env.progress($sformatf(
                   "pivot over threshold: pass 0 failed at up to %0.3f, pass 1 passed at %0.3f or more",
                   env.chain.pass0_fail_ratio,
                   env.chain.pass1_pass_ratio
                   ));
      if (env.chain.solved_by[0] != 0 || env.chain.solved_by[2] != 0)
        tb_error("a segment of the collinear full load was not solved by pass 1");
      if (env.chain.solved_by[1] == 0) tb_error("no segment of the collinear full load was solved");
    end
    if (next_mask != 0) begin
      logic [31:0] corrected;
      logic [31:0] uncorrected;
      logic [31:0] missed;

      // Print each pilot symbol's arrival end and the span of its estimates
      foreach (slots[i]) begin
        for (int sym = 0; sym < int'(SYMS_PER_SLOT); sym++) begin
          longint unsigned first = 0;
          longint unsigned last = 0;
          if (!slots[i].pilot_mask[sym]) continue;
          foreach (env.est_mon.seen[n]) begin
            if (env.est_mon.seen[n].est.sym != 4'(sym)) continue;
            if (env.est_mon.seen[n].cycle < env.iq.tick_cycle[slots[i].slot]) continue;
            if (first == 0) first = env.est_mon.seen[n].cycle;
            last = env.est_mon.seen[n].cycle;
          end
          env.progress($sformatf(
                       "slot %0d pilot symbol %0d: last beat at %0d, estimates from %0d to %0d",
                       slots[i].slot,
                       sym,
                       env.iq.sym_end_cycle[int'(slots[i].slot)*16+sym],
                       first,
                       last
                       ));
        end
      end
      env.axil.rd(REG_CNT_ECC_CORR, corrected);
      env.axil.rd(REG_CNT_ECC_UNCORR, uncorrected);
      env.axil.rd(REG_CNT_MIRROR_MISS, missed);
      env.progress($sformatf(
                   "CNT_ECC_CORR %0d, CNT_ECC_UNCORR %0d, CNT_MIRROR_MISS %0d",
                   corrected,
                   uncorrected,
                   missed
                   ));
      if (corrected != 1 || uncorrected != 0 || missed != 0)
        tb_error("the two-bit error of the eighth pilot symbol was not corrected from its mirror");
    end
  endtask

  // Segments of a slot once validated
  function int count_segments(tb_slot slot);
    tb_segment_t segs[$];
    env.chain.segments(slot, segs);
    return segs.size();
  endfunction

  // Users on disjoint comb groups that overlap with different ranges, most of
  // them bounded by odd PRBs, with a one-PRB user at comb 8 and four layers
  // on PRBs 13 to 17
  function tb_slot overlap_slot(logic [13:0] mask, int unsigned policy);
    tb_slot slot = env.gen.empty_slot(env.next_slot, 24, mask);
    void'(env.gen.add_user(slot, 1, 20, 1, 0, 2, '{0, 2, 0, 0}, 4'b0000, RX_MMSE));
    void'(env.gen.add_user(slot, 3, 6, 1, 2, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE));
    void'(env.gen.add_user(slot, 11, 1, 2, 1, 1, '{0, 0, 0, 0}, 4'b0000, RX_MRC));
    void'(env.gen.add_user(slot, 13, 5, 1, 2, 2, '{1, 5, 0, 0}, 4'b0000, RX_MMSE));
    void'(env.gen.add_user(slot, 19, 4, 0, 1, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE));
    void'(env.gen.add_user(slot, 23, 1, 0, 0, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE));
    foreach (slot.users[u]) slot.users[u].est_policy = policy;
    slot.noise_sigma = 0.002;
    return slot;
  endfunction

  // Two overlap slots under output back-pressure, linear and then DFT smoothing,
  // the second missing a data symbol so that every owner gets its count record
  task test_overlap_ranges();
    tb_slot slots[2];
    env.sink.ready_percent = 60;
    env.sink.stall_every   = 3000;
    env.sink.stall_length  = 700;
    env.slot_gap           = 2000;
    setup(24);
    foreach (slots[i]) begin
      tb_segment_t segs[$];
      slots[i] = overlap_slot((i == 0) ? 14'b00_1000_0000_0100 : 14'b10_0000_0000_0111,
                              (i == 0) ? EST_LINEAR : EST_DFT);
      if (i == 1) slots[i].sym_fault[5] = SYMF_MISSING;
      env.prepare(slots[i]);
      require_accepted(slots[i]);
      env.plan(slots[i]);
      env.chain.segments(slots[i], segs);
      foreach (slots[i].users[u]) begin
        tb_user user = slots[i].users[u];
        env.progress($sformatf(
                     "slot %0d user %0d: PRB %0d+%0d, D=%0d offset %0d, %0d layers, owns from PRB %0d",
                     slots[i].slot,
                     u,
                     user.prb_start,
                     user.prb_count,
                     user.comb_factor(),
                     user.comb_offset,
                     user.layers,
                     env.model.own_first(
                         slots[i], user
                     )
                     ));
      end
      foreach (segs[g]) begin
        env.progress($sformatf(
                     "slot %0d segment %0d: PRB %0d+%0d, %0d layers",
                     slots[i].slot,
                     g,
                     segs[g].prb_first,
                     segs[g].prb_count,
                     segs[g].layers
                     ));
      end
    end
    expect_symbol_lost(slots[1], 5, REC_SYM_MISSING);
    env.run_planned();
    finish_checks();

    // Report the ECC counters, which no fault of this run should move
    begin
      logic [31:0] uncorrected;
      logic [31:0] missed;
      env.axil.rd(REG_CNT_ECC_UNCORR, uncorrected);
      env.axil.rd(REG_CNT_MIRROR_MISS, missed);
      env.progress($sformatf("CNT_ECC_UNCORR %0d, CNT_MIRROR_MISS %0d", uncorrected, missed));
      if (uncorrected != 0) tb_error("an uncorrectable ring error without an injection");
    end
  endtask

  // A user that shares PRBs aborted in mid-slot, its pilots on chip, or its
  // pilot fetch failing, so its pilot data is missing
  task test_shared_fault(bit fetch_error);
    tb_user victim;
    env.symbol_period = period_for(24) * 3;
    env.late_margin   = period_for(24) / 2;
    env.hard_reset();
    env.configure();
    fault_reference = shared_slot(RX_MMSE, 14'b00_1000_0000_0100);
    env.prepare(fault_reference);
    require_accepted(fault_reference);
    env.plan(fault_reference);
    fault_slot = twin_of(fault_reference, 40'h8000);
    env.prepare(fault_slot, 1'b0);
    env.plan(fault_slot);
    victim = fault_slot.users[1];
    env.user_disturbed[env.key(fault_slot.slot, victim.index)] = 1'b1;
    if (fetch_error) begin
      victim.absent = 1'b1;
      env.mem.add_fault(victim.pilot_addr, victim.pilot_addr + 40'h7FFF, 1'b1, 1'b0,
                        AXI_RESP_SLVERR, -1);
      expect_record(REC_PILOT_ERROR, fault_slot.slot, victim.index, 1);

      // Flag each user that shares a PRB with the victim once per pilot symbol
      foreach (fault_slot.users[u]) begin
        tb_user user = fault_slot.users[u];
        int events = 0;
        if (u == int'(victim.index) || !user.accepted || !overlaps(user, victim)) continue;
        for (int sym = int'(user.sym_first); sym <= int'(user.sym_last); sym++)
        if (fault_slot.pilot_mask[sym]) events++;
        expect_record(REC_SHARED_FLAGGED, fault_slot.slot, u, events);
        env.twin_exempt[env.key(fault_slot.slot, u)] = 1'b1;
      end
    end else begin
      expect_record(REC_SW_ABORT_USER, fault_slot.slot, victim.index, 1);
      fork
        begin
          wait_cycle(symbol_start(fault_slot, 6) + 100);
          env.progress($sformatf("abort of user %0d of slot %0d", victim.index, fault_slot.slot));
          env.axil.wr(REG_ABORT, (32'h1 << (16 + victim.index)) | fault_slot.slot);
        end
      join_none
    end
    allow_record(REC_COUNT_ABORTED, fault_slot.slot, victim.index);
    finish_fault_test();
    if (fetch_error) check_shared_flagged(fault_slot, victim);
    if (fetch_error && env.missing_beats == 0) tb_error("no beat carries the layer missing flag");
  endtask

  // Match the REC_SHARED_FLAGGED records of each user that shares a PRB with
  // the victim to its pilot symbols in order: a record carries the symbol of
  // its first event, detected at that symbol's first beat, and holds as many
  // events as its count
  function void check_shared_flagged(tb_slot slot, tb_user victim);
    foreach (slot.users[u]) begin
      tb_user user = slot.users[u];
      int     pilots               [$];
      int     next = 0;
      if (u == int'(victim.index) || !user.accepted || !overlaps(user, victim)) continue;
      for (int sym = int'(user.sym_first); sym <= int'(user.sym_last); sym++)
      if (slot.pilot_mask[sym]) pilots.push_back(sym);
      foreach (env.rec_mon.records[i]) begin
        record_t         rec = env.rec_mon.records[i].rec;
        longint unsigned detected = env.reset_release + 2 + longint'(rec.cycle);
        longint unsigned first_beat;
        int              k;
        if (rec.code != REC_SHARED_FLAGGED || rec.slot != slot_t'(slot.slot)) continue;
        if (rec.user != user_t'(u)) continue;
        if (next >= pilots.size()) begin
          tb_error($sformatf(
                   "slot %0d user %0d: REC_SHARED_FLAGGED beyond its %0d pilot symbols",
                   slot.slot,
                   u,
                   pilots.size()
                   ));
          break;
        end
        k = int'(slot.slot) * 16 + pilots[next];
        first_beat = env.iq.first_beat_cycle.exists(k) ? env.iq.first_beat_cycle[k] : 0;
        env.progress($sformatf(
                     "slot %0d user %0d: REC_SHARED_FLAGGED symbol %0d count %0d, detected %0d cycles after the first beat of pilot symbol %0d",
                     slot.slot,
                     u,
                     rec.sym,
                     rec.count,
                     longint'(detected) - longint'(first_beat),
                     pilots[next]
                     ));
        if (rec.sym != sym_t'(pilots[next]))
          tb_error($sformatf(
                   "slot %0d user %0d: REC_SHARED_FLAGGED symbol %0d, expected %0d",
                   slot.slot,
                   u,
                   rec.sym,
                   pilots[next]
                   ));
        if (first_beat == 0 || detected < first_beat || detected > first_beat + 20)
          tb_error($sformatf(
                   "slot %0d user %0d: REC_SHARED_FLAGGED not detected at the first beat of symbol %0d",
                   slot.slot,
                   u,
                   pilots[next]
                   ));
        next += int'(rec.count);
      end
    end
  endfunction

  function bit overlaps(tb_user a, tb_user b);
    return a.prb_start < b.prb_start + b.prb_count && b.prb_start < a.prb_start + a.prb_count;
  endfunction

  // Users that a pilot RE replaced by zero reaches: those that take part in the
  // pilot symbol and whose allocation holds the RE or overlaps the allocation
  // of a user with a pilot port on it
  function void ecc_reach(tb_slot slot, int unsigned sym, int unsigned sc, ref int users[$]);
    users.delete();
    foreach (slot.users[u]) begin
      tb_user user = slot.users[u];
      bit     reached = user.covers(sc);
      if (!eligible(user, sym) || user.absent) continue;
      foreach (slot.users[k]) begin
        tb_user other = slot.users[k];
        if (!eligible(other, sym) || other.absent || other.pilot_at(sc) < 0) continue;
        if (overlaps(user, other)) reached = 1'b1;
      end
      if (reached) users.push_back(u);
    end
  endfunction

  // Two-bit error at a pilot RE of a segment that two users share on two
  // combs, in the main copy only or in both copies, or in both copies of an RE
  // of the one-PRB user's segment that no port occupies
  task test_ecc_shared(bit both_copies, bit free_re = 1'b0);
    tb_user             user;
    int                 sym;
    int unsigned        sc;
    logic        [31:0] count;
    logic        [31:0] corrected;
    env.symbol_period = period_for(24) * 3;
    env.late_margin   = period_for(24) / 2;
    env.hard_reset();
    env.configure();
    fault_reference = shared_slot(RX_MMSE, 14'b00_1000_0000_0100);
    env.prepare(fault_reference);
    require_accepted(fault_reference);
    env.plan(fault_reference);
    fault_slot = twin_of(fault_reference, 40'h8000);
    env.prepare(fault_slot, 1'b0);
    env.plan(fault_slot);
    user = fault_slot.users[free_re?5 : 3];
    sym  = first_pilot_symbol(fault_slot, 3);
    sc   = free_re ? user.first_sc() : user.first_pilot_sc();
    if (both_copies) begin
      int reached[$];
      fault_slot.erased_sym = sym;
      fault_slot.erased_sc  = sc;
      ecc_reach(fault_slot, sym, sc, reached);
      foreach (reached[i]) begin
        env.progress($sformatf("user %0d is reached by the zeroed RE", reached[i]));
        env.user_disturbed[env.key(fault_slot.slot, reached[i])] = 1'b1;
        env.missing_exempt[env.key(fault_slot.slot, reached[i])] = 1'b1;
        expect_record(REC_ECC_PILOT, fault_slot.slot, reached[i], 1);
        allow_record(REC_COUNT_ABORTED, fault_slot.slot, reached[i]);
      end
    end
    fork
      begin
        wait_cycle(symbol_start(fault_slot, sym) - 16);
        env.progress($sformatf(
                     "two-bit error armed for sc %0d of pilot symbol %0d, %s",
                     sc,
                     sym,
                     both_copies ? "both copies" : "main copy"
                     ));
        env.axil.wr(REG_ECC_INJECT, (32'(sc) << 16) | (both_copies ? 32'h20 : 32'h0) | 32'h6);
      end
    join_none
    finish_fault_test();
    env.axil.rd(REG_CNT_ECC_UNCORR, count);
    env.axil.rd(REG_CNT_ECC_CORR, corrected);
    env.progress($sformatf("CNT_ECC_UNCORR %0d, CNT_ECC_CORR %0d", count, corrected));
    if (both_copies && count != 1) tb_error("uncorrectable count is not 1");
    if (!both_copies && (count != 0 || corrected != 1))
      tb_error("a two-bit error in the main copy of a pilot RE is not corrected from the mirror");
  endtask

  // ----------------------------------------------------------------------
  // IRC against an unscheduled interferer
  // ----------------------------------------------------------------------

  // Post-equalization SINR in dB of one user's lanes against the symbols sent
  function real measured_sinr(tb_slot slot, int unsigned user);
    tb_beat_t want                           [$] = env.predicted[env.key(slot.slot, user)];
    int       index = 0;
    cplx_t    correlation = c_make(0.0, 0.0);
    real      sent = 0.0;
    real      error = 0.0;
    cplx_t    gain;
    cplx_t    got                            [$];
    cplx_t    ideal                          [$];
    foreach (env.sink.beats[i]) begin
      tb_eq_beat_t beat = env.sink.beats[i];
      if (beat.user.slot != slot_t'(slot.slot) || beat.id != 4'(user)) continue;
      if (index >= want.size()) break;
      for (int lane = 0; lane < int'(want[index].lanes); lane++) begin
        cplx16_t raw;
        raw.re = beat.data[32*lane+:16];
        raw.im = beat.data[32*lane+16+:16];
        got.push_back(c_from16(raw, 8192.0));
        ideal.push_back(want[index].ideal[lane]);
      end
      index++;
    end
    foreach (got[n]) begin
      correlation = c_add(correlation, c_mul(got[n], c_make(ideal[n].re, -ideal[n].im)));
      sent += c_abs2(ideal[n]);
    end
    if (sent == 0.0) return -999.0;
    gain = c_scale(correlation, 1.0 / sent);
    foreach (got[n]) error += c_abs2(c_sub(got[n], c_mul(gain, ideal[n])));
    return to_db(c_abs2(gain) * sent / error);
  endfunction

  // Pairs of slots with the same samples, one user in MMSE-IRC and then in
  // diagonal MMSE, against a double-precision figure of dv/model/irc_gain.py
  task test_irc_gain();
    string  path = "dv/tests/cases/irc_interferer.txt";
    int     file;
    string  line;
    real    values                                     [      $];
    cplx_t  desired                                    [MAX_ANT];
    cplx_t  interferer                                 [MAX_ANT];
    real    model_irc;
    real    model_mmse;
    real    model_gain;
    real    model_spread;
    real    tolerance;
    int     pairs;
    int     prbs;
    real    gain_sum = 0.0;
    tb_slot irc_slots                                  [      $];
    tb_slot mmse_slots                                 [      $];

    // Read the channels and the double-precision figures
    file = $fopen(path, "r");
    if (file == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(
        line, file
    )) begin
      real value;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%f", value) == 1) values.push_back(value);
    end
    $fclose(file);
    if (values.size() != 4 * MAX_ANT + 10) begin
      tb_error($sformatf("%s holds %0d values", path, values.size()));
      return;
    end
    for (int a = 0; a < int'(MAX_ANT); a++) begin
      desired[a]    = c_make(values[2*a], values[2*a+1]);
      interferer[a] = c_make(values[2*MAX_ANT+2*a], values[2*MAX_ANT+2*a+1]);
    end
    prbs         = int'(values[4*MAX_ANT]);
    model_irc    = values[4*MAX_ANT+4];
    model_mmse   = values[4*MAX_ANT+5];
    model_gain   = values[4*MAX_ANT+6];
    model_spread = values[4*MAX_ANT+7];
    pairs        = int'(values[4*MAX_ANT+8]);
    tolerance    = values[4*MAX_ANT+9];
    env.progress($sformatf(
                 "double-precision model: IRC %0.2f dB, MMSE %0.2f dB, gain %0.2f dB (%0.2f dB a slot)",
                 model_irc,
                 model_mmse,
                 model_gain,
                 model_spread
                 ));

    // Plan each IRC slot and its MMSE twin
    setup(prbs);
    for (int i = 0; i < pairs; i++) begin
      tb_slot slot = env.gen.empty_slot(env.next_slot, prbs, 14'b00_1000_0000_0100);
      tb_slot twin;
      tb_user user = env.gen.add_user(slot, 0, prbs, 0, 0, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE_IRC);
      for (int a = 0; a < int'(MAX_ANT); a++) user.taps[0].gain[0][a] = desired[a];
      slot.amplitude            = values[4*MAX_ANT+1];
      slot.interferer_amplitude = values[4*MAX_ANT+2];
      slot.noise_sigma          = values[4*MAX_ANT+3];
      slot.interferer_gain      = interferer;
      env.prepare(slot);
      env.plan(slot);
      if (!user.accepted) tb_error($sformatf("MMSE-IRC user of slot %0d rejected", slot.slot));
      twin = twin_of(slot);
      twin.users[0].rx_mode = RX_MMSE;
      env.prepare(twin, 1'b0);
      env.plan(twin);
      irc_slots.push_back(slot);
      mmse_slots.push_back(twin);
    end
    env.run_planned();
    finish_checks();

    // Measure each pair on the output
    foreach (irc_slots[i]) begin
      real irc = measured_sinr(irc_slots[i], 0);
      real mmse = measured_sinr(mmse_slots[i], 0);
      env.progress($sformatf(
                   "slots %0d and %0d: IRC %0.2f dB, MMSE %0.2f dB, gain %0.2f dB",
                   irc_slots[i].slot,
                   mmse_slots[i].slot,
                   irc,
                   mmse,
                   irc - mmse
                   ));
      gain_sum += irc - mmse;
    end
    env.progress($sformatf(
                 "IRC gain over diagonal MMSE %0.2f dB, double-precision model %0.2f dB, tolerance %0.1f dB",
                 gain_sum / pairs,
                 model_gain,
                 tolerance
                 ));
    if (gain_sum / pairs < model_gain - tolerance || gain_sum / pairs > model_gain + tolerance)
      tb_error("IRC gain outside the tolerance of the double-precision model");
  endtask

  // ----------------------------------------------------------------------
  // Resets in mid-traffic
  // ----------------------------------------------------------------------

  bit first_beat_taken;

  // Offer a transfer on every input port from the cycle the reset ends
  task first_cycle_access();
    logic [31:0] data;
    logic [ 1:0] resp;
    bit          taken;

    // Offer a beat of slot 255 so that it is sampled on the third rising edge after rst_n rises
    env.iq.hold = 1'b1;
    fork
      env.axil.read(REG_ID, data, resp);
      begin
        vif.eq_tready <= 1'b1;
        repeat (2) @(posedge vif.clk);
        vif.iq_tvalid <= 1'b1;
        vif.iq_tdata  <= '0;
        vif.iq_tuser  <= 16'h00FF;
        vif.iq_tlast  <= 1'b1;
        @(posedge vif.clk);
        taken = vif.iq_tready;
        vif.iq_tvalid <= 1'b0;
        vif.iq_tlast  <= 1'b0;
      end
    join
    env.iq.hold = 1'b0;
    first_beat_taken = taken;
    env.progress($sformatf(
                 "first cycle after reset: s_axis_iq beat %s, s_axil read %h",
                 taken ? "taken" : "refused",
                 data
                 ));
    if (!taken) tb_error("s_axis_iq refused a beat in the first cycle after reset");
    if (data != TCE_ID_VALUE || resp != AXI_RESP_OKAY)
      tb_error($sformatf("first read after reset gave %h", data));
    env.axil.write(REG_SLOT_TIMER, 32'hFF, resp);
    if (resp != AXI_RESP_OKAY) tb_error("first write after reset failed");
  endtask

  task test_hard_reset();
    tb_slot broken;
    plan_fault_slots(16, 4, 14'b00_1000_0000_0100);
    env.prepare(fault_slot, 1'b0);
    env.plan(fault_slot);
    fork
      env.host();
    join_none
    wait_cycle(symbol_start(fault_slot, 7));
    env.progress("hard reset with the AXI peers");
    broken = fault_slot;
    vif.rst_n <= 1'b0;
    env.iq.flush();
    env.mem.reset_bus();
    repeat (10) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    env.reset_release = vif.cycle + 1;
    env.model.forget_previous();
    env.rec_mon.reset_view();
    env.mark_accounting();
    first_cycle_access();
    env.slots.delete();
    fault_reference.accounted = 1'b0;
    env.slots.push_back(fault_reference);
    foreach (broken.users[u]) env.user_disturbed[env.key(broken.slot, u)] = 1'b1;
    env.configure();
    env.next_slot = 0;
    env.next_tick = vif.cycle + 200;
    fault_after   = twin_of(fault_reference);
    env.prepare(fault_after, 1'b0);
    env.plan(fault_after);
    env.run_planned();
    env.check_estimates = 1'b0;
    env.check_outputs();
    env.compare_twins(fault_reference, fault_after);
    check_accounting(
        first_beat_taken ? (env.iq.groups == 2 ? GROUP_ANT : TCE_CFG.num_antennas) : 0);
    env.report_figures();
  endtask

  task test_soft_reset();
    logic [31:0] ctrl;
    logic [31:0] irq_status;
    int waited = 0;
    plan_fault_slots(16, 4, 14'b00_1000_0000_0100);
    env.prepare(fault_slot, 1'b0);
    env.plan(fault_slot);
    foreach (fault_slot.users[u]) env.user_disturbed[env.key(fault_slot.slot, u)] = 1'b1;

    mark_flushed(fault_slot);
    fork
      begin
        wait_cycle(symbol_start(fault_slot, 7) + 100);
        env.progress("soft reset with the peers running");
        env.axil.wr(REG_CTRL, 32'h3);
        do begin
          env.axil.rd(REG_CTRL, ctrl);
          waited++;
        end while (ctrl[1] && waited < 5000);
        env.progress($sformatf("soft reset done after %0d polls", waited));
        env.axil.rd(REG_IRQ_STATUS, irq_status);
        if (!irq_status[IRQ_SOFT_RESET]) tb_error("IRQ_STATUS bit 6 not set after the soft reset");
        env.model.forget_previous();

        // Push the next job again, because the soft reset emptied the doorbell queue
        env.push_doorbell(fault_after);
      end
    join_none
    finish_fault_test();
  endtask

  // Soft reset in mid-traffic whose end is seen on irq, with the next job's
  // doorbell written from the first cycle after it
  task test_soft_reset_first_access();
    plan_fault_slots(16, 4, 14'b00_1000_0000_0100);
    env.prepare(fault_slot, 1'b0);
    env.plan(fault_slot);
    foreach (fault_slot.users[u]) env.user_disturbed[env.key(fault_slot.slot, u)] = 1'b1;

    mark_flushed(fault_slot);
    fork
      begin
        logic [31:0] ctrl;
        logic [31:0] irq_status;
        longint unsigned started;
        longint unsigned ended;
        wait_cycle(symbol_start(fault_slot, 7) + 100);

        // Leave IRQ_STATUS bit 6 alone on irq
        env.axil.wr(REG_IRQ_ENABLE, 32'h1 << IRQ_SOFT_RESET);
        env.axil.wr(REG_IRQ_STATUS, 32'hFF);
        if (vif.irq) tb_error("irq high with only IRQ_ENABLE bit 6 set before the soft reset");
        env.progress("soft reset with the peers running, its end taken from irq");
        started = vif.cycle;
        env.axil.wr(REG_CTRL, 32'h3);
        while (!vif.irq && vif.cycle < started + 20000) @(posedge vif.clk);
        ended = vif.cycle;
        if (!vif.irq) tb_error("irq did not rise within 20,000 cycles of the soft reset");

        // Write the doorbell from the first cycle after the end, address and data together
        env.axil.max_skew = 0;
        env.axil.wr(REG_DOORBELL_LO, fault_after.desc_addr[31:0]);
        env.axil.wr(REG_DOORBELL_HI, 32'(fault_after.desc_addr[39:32]));
        env.axil.max_skew = 2;
        env.axil.rd(REG_CTRL, ctrl);
        env.axil.rd(REG_IRQ_STATUS, irq_status);
        env.progress($sformatf(
                     "soft reset ended %0d cycles after the CTRL write, doorbell written from cycle %0d, CTRL %h",
                     ended - started,
                     ended + 1,
                     ctrl
                     ));
        if (ctrl[1]) tb_error("CTRL bit 1 still set after irq rose");
        if (!irq_status[IRQ_SOFT_RESET]) tb_error("IRQ_STATUS bit 6 not set after the soft reset");
        env.axil.wr(REG_IRQ_ENABLE, 32'hFF);
        env.model.forget_previous();
      end
    join_none
    finish_fault_test();
  endtask

  // Output stalled past the deadline of the middle slot
  task test_deadline();
    int unsigned deadline = 3000;
    plan_fault_slots(16, 4, 14'b00_1000_0000_0100);
    env.prepare(fault_slot, 1'b0);
    env.plan(fault_slot);
    env.deadline = deadline;
    env.axil.wr(REG_DEADLINE, deadline);
    expect_record(REC_DEADLINE, fault_slot.slot, 0, 1);
    expect_settle(REC_DEADLINE, fault_slot.slot, 2, 13, deadline + 5);
    foreach (fault_slot.users[u]) env.user_disturbed[env.key(fault_slot.slot, u)] = 1'b1;
    mark_flushed(fault_slot);
    fork
      begin
        wait_cycle(symbol_start(fault_slot, 6));
        env.progress("output stalled");
        env.sink.enabled = 1'b0;
        wait_cycle(symbol_start(fault_slot, 14) + deadline + 2000);
        env.progress("output released");
        env.sink.enabled = 1'b1;
      end
    join_none
    finish_fault_test();
  endtask

  task run_test(string test);
    int unsigned realizations = 2048;
    void'($value$plusargs("realizations=%d", realizations));
    case (test)
      "clean": test_clean(2, 32);
      "saturate": test_saturate();
      "back_to_back": test_clean(4, 24);
      "backpressure": test_backpressure();
      "linear": test_linear();
      "selective": test_selective();
      "comb_offset": test_comb_offset();
      "one_prb": test_one_prb();
      "mse_d2": test_mse(0, realizations);
      "mse_d4": test_mse(1, realizations);
      "mse_d8": test_mse(2, realizations);
      "evm": test_evm(0.0);
      "evm_timing": test_evm(2.0e-6);
      "evm_timing_one_pilot": test_evm(2.0e-6, 1'b0);
      "faded": test_faded();
      "evm_mmse": begin
        env.gen.force_rx_mode = RX_MMSE;
        test_evm(0.0);
      end
      "evm_timing_mmse": begin
        env.gen.force_rx_mode = RX_MMSE;
        test_evm(2.0e-6);
      end
      "evm_irc": begin
        env.gen.force_rx_mode = RX_MMSE_IRC;
        test_evm(0.0);
      end
      "evm_timing_irc": begin
        env.gen.force_rx_mode = RX_MMSE_IRC;
        test_evm(2.0e-6);
      end
      "latency": test_latency(14'b10_0000_0000_0111);
      "sym_missing": test_symbol_fault(SYMF_MISSING, 1'b0);
      "sym_duplicate": test_symbol_fault(SYMF_DUPLICATE, 1'b0);
      "sym_short": test_symbol_fault(SYMF_SHORT, 1'b0);
      "sym_long": test_symbol_fault(SYMF_LONG, 1'b0);
      "sym_late": test_symbol_fault(SYMF_LATE, 1'b0);
      "pilot_missing": test_symbol_fault(SYMF_MISSING, 1'b1);
      "pilot_short": test_symbol_fault(SYMF_SHORT, 1'b1);
      "sym_group": test_symbol_fault(SYMF_GROUP, 1'b0);
      "pilot_group": test_symbol_fault(SYMF_GROUP, 1'b1);
      "pilot_late_sym": test_symbol_fault(SYMF_LATE, 1'b1);
      "pilot_duplicate": test_symbol_fault(SYMF_DUPLICATE, 1'b1);
      "missing_resize": test_missing_then_resize();
      "no_job": test_no_job();
      "invalid": test_invalid();
      "desc_slverr": test_dma_error("descriptor", AXI_RESP_SLVERR, -1);
      "desc_decerr_retry": test_dma_error("descriptor", AXI_RESP_DECERR, 2);
      "pilot_slverr": test_dma_error("pilot", AXI_RESP_SLVERR, -1);
      "pilot_decerr": test_dma_error("pilot", AXI_RESP_DECERR, -1);
      "record_slverr": test_dma_error("record", AXI_RESP_SLVERR, -1);
      "record_decerr": test_dma_error("record", AXI_RESP_DECERR, -1);
      "pilot_late": test_pilot_late();
      "abort_user": test_sw_abort(1'b0);
      "abort_slot": test_sw_abort(1'b1);
      "ecc_data": test_ecc(1'b0);
      "ecc_pilot": test_ecc(1'b1);
      "ring_full": test_ring_full();
      "symbol_ranges": test_symbol_ranges();
      "hard_reset": test_hard_reset();
      "soft_reset": test_soft_reset();
      "soft_reset_first_access": test_soft_reset_first_access();
      "deadline": test_deadline();
      "ecc_pilot_mirror": test_ecc(1'b1, 1'b0);
      "ecc_dft_counted": test_ecc_counted(1'b1);
      "ecc_mirror_alone": test_ecc_counted(1'b0);
      "pilots_2_11": test_pilots_2_11();
      "late_pilots": test_late_pilots();
      "pilot_long": test_symbol_fault(SYMF_LONG, 1'b1);
      "desc_decerr": test_dma_error("descriptor", AXI_RESP_DECERR, -1);
      "pilot_slverr_retry": test_dma_error("pilot", AXI_RESP_SLVERR, 2);
      "record_decerr_retry": test_dma_error("record", AXI_RESP_DECERR, 2);
      "noise_timing": test_noise_timing();
      "ecc_shared_mirror": test_ecc_shared(1'b0);
      "ecc_shared_both": test_ecc_shared(1'b1);
      "ecc_free_both": test_ecc_shared(1'b1, 1'b1);
      "shared": test_shared(RX_MMSE);
      "shared_mrc": test_shared(RX_MRC);
      "shared_irc": test_shared(RX_MMSE_IRC);
      "four_layer": test_four_layer();
      "collinear": test_collinear();
      "full_load": begin
        logic [13:0] mask = 14'b10_0000_0000_0111;
        void'($value$plusargs("pilot_mask=%b", mask));
        test_full_load(mask);
      end
      "full_load_collinear": test_full_load(14'b10_0000_0000_0111, '0, 1'b1);
      "full_load_back_to_back":
      test_full_load(14'b11_1100_0000_0000, 14'b00_0000_0000_1111, 1'b0, 1'b1);
      "abort_shared": test_shared_fault(1'b0);
      "pilot_error_shared": test_shared_fault(1'b1);
      "irc_gain": test_irc_gain();
      "overlap_ranges": test_overlap_ranges();
      "full_load_req": begin
        logic [13:0] mask = 14'b10_0000_0000_0111;
        void'($value$plusargs("pilot_mask=%b", mask));
        full_load_split = 1'b1;
        test_full_load(mask);
      end
      default: begin
        tb_est_suite more = new(this);
        more.run_test(test);
      end
    endcase
  endtask

endclass
