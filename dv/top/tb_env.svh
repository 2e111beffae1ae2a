// Testbench environment and scoreboards

class tb_env;
  virtual tce_tb_if vif;
  tb_rng            rng;
  tb_axi_mem        mem;
  tb_axil           axil;
  tb_iq_driver      iq;
  tb_eq_sink        sink;
  tb_est_monitor    est_mon;
  tb_choice_monitor choice_mon;
  tb_rec_monitor    rec_mon;
  tb_gen            gen;
  tb_model          model;
  tb_chain          chain;

  string            name;
  int unsigned      symbol_period             = 13166;
  int unsigned      late_margin               = 2048;
  int unsigned      deadline                  = 53000;
  int unsigned      slot_gap                  = 0;
  int unsigned      first_tick_delay          = 3000;
  longint unsigned  reset_release;
  longint unsigned  next_tick;
  int unsigned      next_slot;
  longint unsigned  watchdog_limit            = 2_000_000;

  // Start of the sample accounting: input samples, output beats and records
  longint unsigned  account_samples;
  int unsigned      account_beat;
  int unsigned      account_record;

  tb_slot           slots            [$];
  tb_slot           pending_jobs     [$];
  bit               host_running;

  // Tolerances and figures
  real              worst_data_error;
  real              err_ideal_power;
  real              ideal_power;
  longint unsigned  lanes_checked;
  longint unsigned  lanes_equalized;
  longint unsigned  est_checked;
  longint unsigned  est_mismatch;
  bit               check_exact               = 1'b1;
  longint unsigned  exact_mismatch;
  bit               check_estimates           = 1'b1;

  // Per-class estimate error against the true channel, per comb factor
  real              mse_sum          [3] [3];
  longint unsigned  mse_count        [3] [3];
  bit               measure_mse;

  function new(virtual tce_tb_if vif, string name, bit [63:0] seed);
    this.vif   = vif;
    this.name  = name;
    rng        = new(seed);
    mem        = new(vif, rng);
    axil       = new(vif, rng);
    iq         = new(vif, rng);
    sink       = new(vif, rng);
    est_mon    = new(vif);
    choice_mon = new(vif);
    rec_mon    = new(mem, axil);
    gen        = new(rng);
    model      = new();
    chain      = new();
  endfunction

  function void progress(string message);
    $display("[%0d] %s: %s", vif.cycle, name, message);
  endfunction

  task start();
    vif.slot_tick <= 1'b0;
    vif.iq_tvalid <= 1'b0;
    vif.iq_tlast  <= 1'b0;
    vif.iq_tdata  <= '0;
    vif.iq_tuser  <= '0;
    vif.axil_req  <= '0;
    vif.axi_rsp   <= '0;
    vif.eq_tready <= 1'b0;
    fork
      mem.run();
      iq.run();
      sink.run();
      est_mon.run();
      choice_mon.run();
      watchdog();
    join_none
  endtask

  // Fail the test when it runs past its cycle budget
  task watchdog();
    while (vif.cycle < watchdog_limit) @(posedge vif.clk);
    tb_error($sformatf("watchdog: test still running after %0d cycles", watchdog_limit));
    finish();
  endtask

  task hard_reset(int cycles = 8);
    vif.rst_n <= 1'b0;
    repeat (cycles) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    @(posedge vif.clk);
    reset_release = vif.cycle;
    model.forget_previous();
    next_slot = 0;
    rec_mon.reset_view();
    mark_accounting();
  endtask

  // Count samples, beats and records from here on, as the counters are cleared
  function void mark_accounting();
    account_samples = iq.samples_sent;
    account_beat    = sink.beats.size();
    account_record  = rec_mon.records.size();
  endfunction

  task configure();
    axil.wr(REG_SYMBOL_PERIOD, symbol_period);
    axil.wr(REG_LATE_MARGIN, late_margin);
    axil.wr(REG_DEADLINE, deadline);
    axil.wr(REG_IRQ_ENABLE, 32'hFF);
    rec_mon.configure();
    axil.wr(REG_CTRL, 32'h1);
  endtask

  // Write descriptor and pilot sequences of a slot into memory
  function void write_job(tb_slot slot);
    mem.write_line(slot.desc_addr, slot.header());
    mem.write_line(slot.desc_addr + 16, slot.header2());
    for (int u = 0; u < int'(DESC_BEATS / 2 - 1); u++) begin
      logic [127:0] a = '0;
      logic [127:0] b = '0;
      if (u < slot.users.size()) begin
        a = slot.users[u].entry_a();
        b = slot.users[u].entry_b();
      end
      mem.write_line(slot.desc_addr + addr_t'(32 + 32 * u), a);
      mem.write_line(slot.desc_addr + addr_t'(48 + 32 * u), b);
    end
    foreach (slot.users[u]) begin
      tb_user user = slot.users[u];
      int unsigned beats = (user.sequence_count + 3) / 4;
      int unsigned blocks = 0;
      for (int s = int'(user.sym_first); s <= int'(user.sym_last) && s < 14; s++) begin
        if (!slot.pilot_mask[s]) continue;
        for (int k = 0; k < int'(4 * beats); k++) begin
          cplx16_t value = (blocks < MAX_PILOT_SYMS && k < user.pilots[blocks].size()) ? user.pilots[blocks][k] : '0;
          mem.write_word(user.pilot_addr + addr_t'(16 * beats * blocks + 4 * k), value);
        end
        blocks++;
      end
    end
  endfunction

  // Prepare a slot: validation outcome, pilots, samples
  function void prepare(tb_slot slot, bit regenerate = 1'b1);
    model.validate(slot);
    if (regenerate) begin
      gen.make_pilots(slot);
      gen.synthesize(slot);
    end
    write_job(slot);
  endfunction

  task push_doorbell(tb_slot slot);
    logic [31:0] status;
    do begin
      axil.rd(REG_QUEUE_STATUS, status);
      if (status[2:0] >= 3'(DOORBELL_DEPTH)) repeat (50) @(posedge vif.clk);
    end while (status[2:0] >= 3'(DOORBELL_DEPTH));
    axil.wr(REG_DOORBELL_LO, slot.desc_addr[31:0]);
    axil.wr(REG_DOORBELL_HI, 32'(slot.desc_addr[39:32]));
  endtask

  // Submit jobs in order while contexts free up
  task host();
    host_running = 1'b1;
    while (pending_jobs.size() > 0) begin
      tb_slot slot = pending_jobs.pop_front();
      push_doorbell(slot);
    end
    host_running = 1'b0;
  endtask

  // Plan a slot after the previous one
  function void plan(tb_slot slot, bit with_job = 1'b1);
    // Leave time for the first job and its pilots to load before the tick
    if (next_tick < vif.cycle + first_tick_delay) next_tick = vif.cycle + first_tick_delay;
    slot.has_job = with_job;
    slots.push_back(slot);
    if (with_job) pending_jobs.push_back(slot);
    iq.schedule_slot(slot, next_tick, symbol_period);
    next_tick += longint'(SYMS_PER_SLOT * symbol_period + slot_gap);
    next_slot = (slot.slot + 1) % 256;
  endfunction

  // Run every planned slot to the end and wait for the block to drain
  task run_planned(int unsigned quiet_cycles = 4000);
    logic [31:0] status;
    longint unsigned quiet_since;
    fork
      host();
    join_none
    while (!iq.idle() || host_running) begin
      repeat (500) @(posedge vif.clk);
      rec_mon.service();
    end
    progress($sformatf("input done, %0d beats, waiting for the block to drain", iq.beats_sent));
    quiet_since = vif.cycle;
    forever begin
      repeat (200) @(posedge vif.clk);

      // Keep slot_tick running, because a slot only ends at the next tick
      if (vif.cycle + 400 >= next_tick) begin
        iq.schedule_tick(next_tick);
        next_tick += longint'(SYMS_PER_SLOT * symbol_period + slot_gap);
        next_slot = (next_slot + 1) % 256;
      end
      rec_mon.service();
      axil.rd(REG_STATUS, status);
      if (sink.last_cycle > quiet_since) quiet_since = sink.last_cycle;
      if (status[1:0] == 0 && vif.cycle - quiet_since > quiet_cycles) break;
    end
    rec_mon.service();
  endtask

  // ------------------------------------------------------------------
  // Scoreboards
  // ------------------------------------------------------------------

  // Number of received subcarriers of a symbol as the block keeps it
  function int unsigned received_sc(tb_slot slot, int unsigned sym);
    case (slot.sym_fault[sym])
      SYMF_SHORT, SYMF_GROUP: return slot.fault_arg[sym] / iq.groups;
      SYMF_MISSING, SYMF_LATE: return 0;
      default: return slot.wrong_slot[sym] ? 0 : slot.num_sc();
    endcase
  endfunction

  // Set the timing ramp of every accepted user's ports from its first pilot symbol
  function void measure_timing();
    foreach (slots[i]) begin
      tb_slot slot = slots[i];
      if (!slot.has_job || !slot.job_valid) continue;
      foreach (slot.users[u]) begin
        tb_user user = slot.users[u];
        int first = -1;
        foreach (user.phase_step[p]) user.phase_step[p] = 0;
        if (!user.accepted) continue;
        for (int s = int'(user.sym_last); s >= int'(user.sym_first); s--)
        if (slot.pilot_mask[s]) first = s;
        if (first < 0 || user.absent) continue;
        for (int p = 0; p < int'(user.layers); p++) begin
          user.phase_step[p] = chain.phase_step(model, slot, user, p, first);
        end
      end
    end
  endfunction

  // Expected beats of one user's data symbol from its lanes, four lanes a beat
  function void pack_beats(tb_slot slot, tb_user user, int unsigned sym, ref tb_lane_t lanes[$],
                           ref tb_beat_t out[$]);
    tb_beat_t beat;
    beat.lanes = 0;
    foreach (lanes[n]) begin
      if (beat.lanes == 0) begin
        beat.slot     = slot.slot;
        beat.user     = user.index;
        beat.sym      = sym;
        beat.first_sc = lanes[n].sc;
        beat.fallback = 1'b0;
        beat.missing  = 1'b0;
      end
      beat.exact[beat.lanes] = lanes[n].value;
      beat.noise[beat.lanes] = lanes[n].noise;
      beat.ideal[beat.lanes] =
          user.data[sym][(lanes[n].sc-user.first_sc())*user.layers+lanes[n].layer];
      if (lanes[n].fallback) beat.fallback = 1'b1;
      if (lanes[n].missing) beat.missing = 1'b1;
      beat.lanes++;
      beat.last = (n == lanes.size() - 1);
      if (beat.lanes == LANES || beat.last) begin
        out.push_back(beat);
        beat.lanes = 0;
      end
    end
  endfunction

  // Users whose output the test expects to be missing or cut
  bit user_disturbed[int];

  // Users whose layer missing flag is not compared, because a pilot RE
  // replaced by zero marks layer faults that depend on which estimates used it
  bit missing_exempt[int];

  // Users checked against the model but left out of the comparison with the
  // fault-free slot, because the specified fault changes them
  bit twin_exempt[int];

  // Beats the model expects, by slot and user, kept for tests that compare slots
  tb_beat_t predicted[int][$];

  // Fallback events the solver must send, by slot and user
  int fallbacks[int];

  function int key(int unsigned slot, int unsigned user);
    return int'(slot) * 16 + int'(user);
  endfunction

  function void check_outputs();
    tb_beat_t    expected[int][$];
    tb_eq_beat_t observed[int][$];
    measure_timing();
    foreach (slots[i]) begin
      tb_slot      slot = slots[i];
      tb_segment_t segs            [$];
      tb_weights_t weights         [int][int];
      if (!slot.has_job || !slot.job_valid) continue;
      chain.segments(slot, segs);
      chain.slot_weights(model, slot, segs, weights);

      // Fallback events of the solver, one per segment and pilot symbol. Each adds
      // one to its record, because REC_FALLBACK is a fault code, whatever number
      // of layers the event carries
      foreach (weights[g]) begin
        foreach (weights[g][sym]) begin
          int lowest = -1;
          for (int l = 0; l < int'(MAX_LAYERS); l++) begin
            if (weights[g][sym].fell_back[l] && lowest < 0) lowest = segs[g].user[l];
          end
          if (lowest < 0) continue;
          if (!fallbacks.exists(key(slot.slot, lowest))) fallbacks[key(slot.slot, lowest)] = 0;
          fallbacks[key(slot.slot, lowest)] += 1;
        end
      end
      foreach (slot.users[u]) begin
        tb_user user = slot.users[u];
        if (!user.accepted) continue;
        for (int s = int'(user.sym_first); s <= int'(user.sym_last); s++) begin
          tb_beat_t beats[$];
          tb_lane_t lanes[$];
          if (slot.pilot_mask[s]) continue;
          chain.equalize(slot, user, segs, weights, s, received_sc(slot, s), lanes);
          pack_beats(slot, user, s, lanes, beats);
          foreach (beats[b]) expected[key(slot.slot, u)].push_back(beats[b]);
        end
      end
    end
    predicted = expected;

    // EVM of the model's own lanes, a check of the model against the data sent
    begin
      real error = 0.0;
      real power = 0.0;
      foreach (expected[k]) begin
        foreach (expected[k][b]) begin
          for (int lane = 0; lane < int'(expected[k][b].lanes); lane++) begin
            cplx16_t raw = expected[k][b].exact[lane];
            cplx_t   value = c_make(real'(raw.re) / 8192.0, real'(raw.im) / 8192.0);
            error += c_abs2(c_sub(value, expected[k][b].ideal[lane]));
            power += c_abs2(expected[k][b].ideal[lane]);
          end
        end
      end
      if (power > 0.0)
        progress($sformatf("model lanes against the data sent: EVM %0.2f dB", to_db(error / power)
                 ));
    end
    foreach (sink.beats[i])
    observed[key(sink.beats[i].user.slot, sink.beats[i].id)].push_back(sink.beats[i]);

    foreach (observed[k]) begin
      if (!expected.exists(k) && !user_disturbed.exists(k)) begin
        tb_error(
            $sformatf(
            "%0d beats for slot %0d user %0d, none expected", observed[k].size(), k / 16, k % 16));
      end
    end
    foreach (expected[k]) begin
      progress($sformatf(
               "slot %0d user %0d: %0d beats expected, %0d seen",
               k / 16,
               k % 16,
               expected[k].size(),
               observed.exists(
                   k
               ) ? observed[k].size() : 0
               ));
    end
    foreach (expected[k]) begin
      if (!observed.exists(k)) begin
        if (!user_disturbed.exists(k))
          tb_error($sformatf("no output for slot %0d user %0d", k / 16, k % 16));
        continue;
      end
      compare_stream(k, expected[k], observed[k]);
    end
  endfunction

  function void compare_stream(int k, tb_beat_t expected[$], tb_eq_beat_t observed[$]);
    int limit = (expected.size() < observed.size()) ? expected.size() : observed.size();
    bit disturbed = user_disturbed.exists(k);
    for (int i = 0; i < observed.size(); i++) begin
      tb_eq_beat_t got = observed[i];
      if (i >= limit) begin
        if (!(disturbed && got.user.aborted && got.keep == 0 && got.last)) begin
          tb_error($sformatf(
                   "slot %0d user %0d: extra beat %0d sym %0d sc %0d",
                   k / 16,
                   k % 16,
                   i,
                   got.user.sym,
                   got.user.first_sc
                   ));
        end
        break;
      end
      if (disturbed && got.user.aborted) break;
      if (disturbed && got.user.erasure) begin
        lanes_equalized += $countones(got.keep) / 4;
        continue;
      end
      check_beat(expected[i], got);
      check_layer_missing(expected[i], got, missing_exempt.exists(k));
    end
    if (observed.size() < expected.size() && !disturbed) begin
      tb_error($sformatf(
               "slot %0d user %0d: %0d beats, expected %0d",
               k / 16,
               k % 16,
               observed.size(),
               expected.size()
               ));
    end
  endfunction

  // Beats seen with the layer missing flag
  longint unsigned missing_beats;

  // Check the layer missing flag and the reserved bits above it
  function void check_layer_missing(tb_beat_t want, tb_eq_beat_t got, bit exempt);
    logic [63:0] bits = 64'(got.user);
    if (bits[59]) missing_beats++;
    if (bits[63:60] != 0) begin
      tb_error($sformatf(
               "slot %0d user %0d sym %0d sc %0d: reserved TUSER bits %h",
               want.slot,
               want.user,
               want.sym,
               want.first_sc,
               bits[63:60]
               ));
    end
    if (!exempt && bits[59] != want.missing) begin
      tb_error($sformatf(
               "slot %0d user %0d sym %0d sc %0d: layer missing flag %0d, expected %0d",
               want.slot,
               want.user,
               want.sym,
               want.first_sc,
               bits[59],
               want.missing
               ));
    end
  endfunction

  function void check_beat(tb_beat_t want, tb_eq_beat_t got);
    logic [15:0] keep = '0;
    for (int lane = 0; lane < int'(want.lanes); lane++) keep[4*lane+:4] = 4'hF;
    if (got.user.sym != sym_t'(want.sym) || got.user.first_sc != sc_t'(want.first_sc) ||
        got.keep != keep || got.last != want.last || got.user.aborted || got.user.erasure ||
        got.user.fallback != want.fallback) begin
      tb_error($sformatf(
               "slot %0d user %0d: beat sym %0d sc %0d keep %h last %0d flags %0d%0d%0d, expected sym %0d sc %0d keep %h last %0d fallback %0d",
               want.slot,
               want.user,
               got.user.sym,
               got.user.first_sc,
               got.keep,
               got.last,
               got.user.fallback,
               got.user.erasure,
               got.user.aborted,
               want.sym,
               want.first_sc,
               keep,
               want.last,
               want.fallback
               ));
      return;
    end
    for (int lane = 0; lane < int'(want.lanes); lane++) begin
      cplx16_t raw = got.data[32*lane+:32];
      cplx_t value = c_make(real'(raw.re) / 8192.0, real'(raw.im) / 8192.0);
      real err_ideal = c_abs2(c_sub(value, want.ideal[lane]));
      real component = $sqrt(err_ideal);
      if (raw != want.exact[lane] || got.user.noise_scale[lane] != want.noise[lane]) begin
        exact_mismatch++;
        if (check_exact) begin
          tb_error($sformatf(
                   "slot %0d user %0d sym %0d sc %0d: lane %0d is (%0d, %0d) noise %0d, expected (%0d, %0d) noise %0d",
                   want.slot,
                   want.user,
                   want.sym,
                   want.first_sc + lane,
                   lane,
                   int'(raw.re),
                   int'(raw.im),
                   got.user.noise_scale[lane],
                   int'(want.exact[lane].re),
                   int'(want.exact[lane].im),
                   want.noise[lane]
                   ));
        end
      end
      lanes_checked++;
      lanes_equalized++;
      err_ideal_power += err_ideal;
      ideal_power += c_abs2(want.ideal[lane]);
      if (component > worst_data_error) worst_data_error = component;
    end
  endfunction

  // Compare every est_choice entry with the model's choice for its slot, user and pilot index.
  // The slot of an entry is that of its context when the entry is written.
  function void check_choices();
    tb_choice_t want        [int] [$];
    bit         skip        [int] [$];
    bit         loose       [int];
    int         taken       [int];
    int         checked = 0;
    int         skipped = 0;
    int         wrong = 0;

    // Collect the model's choices in slot order
    foreach (slots[i]) begin
      tb_slot slot = slots[i];
      if (!slot.has_job || !slot.job_valid) continue;
      foreach (slot.users[u]) begin
        tb_user user = slot.users[u];
        if (!user.accepted) continue;
        for (int s = int'(user.sym_first); s <= int'(user.sym_last); s++) begin
          int k = choice_key(slot.slot, u, slot.pilot_index(s));
          if (!slot.pilot_mask[s]) continue;
          want[k].push_back(model.est.choose(model, slot, user, s));
          skip[k].push_back(user_disturbed.exists(key(slot.slot, u)) || user.absent);
        end
      end
    end

    // Match loosely where a slot number comes back after a disturbed slot of that number,
    // because a skipped entry there shifts the order of the later slot's entries
    foreach (skip[k]) begin
      if (skip[k].size() < 2) continue;
      foreach (skip[k][j]) if (skip[k][j]) loose[k] = 1'b1;
    end

    foreach (choice_mon.seen[i]) begin
      tb_choice_obs_t got = choice_mon.seen[i];
      int k = choice_key(got.slot, got.user, got.pidx);
      tb_choice_t wanted_choice;
      if (!taken.exists(k)) taken[k] = 0;
      if (loose.exists(k)) begin
        taken[k]++;
        skipped++;
        continue;
      end

      // Take any number of entries of a disturbed user
      if (want.exists(k) && taken[k] >= want[k].size() && skip[k][$]) begin
        skipped++;
        continue;
      end
      if (!want.exists(k) || taken[k] >= want[k].size()) begin
        wrong++;
        tb_error($sformatf(
                 "est_choice of ctx %0d slot %0d user %0d pidx %0d written at cycle %0d, none expected",
                 got.ctx,
                 got.slot,
                 got.user,
                 got.pidx,
                 got.cycle
                 ));
        continue;
      end
      wanted_choice = want[k][taken[k]];
      taken[k]++;
      if (skip[k][taken[k]-1]) begin
        skipped++;
        continue;
      end
      checked++;
      if (int'(got.entry.est) != wanted_choice.est || int'(got.entry.reason) != wanted_choice.reason ||
          int'(got.entry.bank) != wanted_choice.bank || int'(got.entry.spread_class) != wanted_choice.spread ||
          int'(got.entry.snr_band) != wanted_choice.band) begin
        wrong++;
        tb_error($sformatf(
                 "est_choice slot %0d user %0d pidx %0d: est %0d reason %0d bank %0d spread %0d band %0d, expected %0d %0d %0d %0d %0d",
                 got.slot,
                 got.user,
                 got.pidx,
                 got.entry.est,
                 got.entry.reason,
                 got.entry.bank,
                 got.entry.spread_class,
                 got.entry.snr_band,
                 wanted_choice.est,
                 wanted_choice.reason,
                 wanted_choice.bank,
                 wanted_choice.spread,
                 wanted_choice.band
                 ));
      end
    end

    // Report the entries that never came
    foreach (want[k]) begin
      int left = want[k].size() - (taken.exists(k) ? taken[k] : 0);
      if (loose.exists(k)) continue;
      for (int j = want[k].size() - left; j < want[k].size(); j++) begin
        if (skip[k][j]) continue;
        wrong++;
        tb_error(
            $sformatf(
            "est_choice of slot %0d user %0d pidx %0d never written", k / 256, (k / 16) % 16, k % 16
            ));
      end
    end
    progress($sformatf(
             "%0d estimator choices checked, %0d of disturbed users skipped, %0d differ from the model",
             checked,
             skipped,
             wrong
             ));
  endfunction

  function int choice_key(int unsigned slot, int unsigned user, int unsigned pidx);
    return (int'(slot) * 16 + int'(user)) * 16 + int'(pidx);
  endfunction

  function int est_key(int unsigned user, int unsigned port, int unsigned pidx);
    return (int'(user) * 4 + int'(port)) * 16 + int'(pidx);
  endfunction

  // Compare the estimate stream with the bit-accurate model
  function void check_estimates_stream();
    tb_est_t expected     [int] [$];
    int      taken        [int];
    int      optional_used[int];
    measure_timing();
    foreach (slots[i]) begin
      tb_slot slot = slots[i];
      if (!slot.has_job || !slot.job_valid) continue;
      foreach (slot.users[u]) begin
        tb_user user = slot.users[u];
        if (!user.accepted) continue;
        for (int s = int'(user.sym_first); s <= int'(user.sym_last); s++) begin
          if (!slot.pilot_mask[s]) continue;
          for (int p = 0; p < int'(user.layers); p++) begin
            tb_est_t ests[$];
            model.predict_estimates(slot, user, p, s, ests);
            foreach (ests[e]) begin
              ests[e].optional = user_disturbed.exists(key(slot.slot, u));
              expected[est_key(u, p, slot.pilot_index(s))].push_back(ests[e]);
            end
            if (measure_mse && p == 0) accumulate_mse(slot, user, ests, s);
          end
        end
      end
    end
    foreach (est_mon.seen[i]) begin
      chan_est_t got = est_mon.seen[i].est;
      int k = est_key(got.user, got.port, got.pidx);
      tb_est_t want;
      if (!expected.exists(k)) begin
        est_mismatch++;
        tb_error($sformatf(
                 "estimate for user %0d pidx %0d sc %0d not expected", got.user, got.pidx, got.sc));
        continue;
      end
      if (!taken.exists(k)) begin
        taken[k] = 0;
        optional_used[k] = 0;
      end
      if (taken[k] >= expected[k].size()) begin
        est_mismatch++;
        tb_error($sformatf("extra estimate for user %0d pidx %0d sc %0d", got.user, got.pidx, got.sc
                 ));
        continue;
      end
      // Skip optional estimates of disturbed users that did not come
      if (expected[k][taken[k]].optional) optional_used[k]++;
      while (taken[k] < expected[k].size() - 1 && expected[k][taken[k]].optional &&
             (expected[k][taken[k]].sc != got.sc || expected[k][taken[k]].sym != got.sym ||
              expected[k][taken[k]].first != got.first)) begin
        taken[k]++;
      end
      want = expected[k][taken[k]];
      taken[k]++;

      // Disturbed users only have to keep the count, their values may carry the fault
      if (want.optional) continue;
      est_checked++;
      if (got.sc != sc_t'(want.sc) || got.sym != sym_t'(want.sym) || got.first != want.first ||
          got.last != want.last || got.port != port_t'(want.port) || got.fault) begin
        est_mismatch++;
        tb_error($sformatf(
                 "estimate user %0d port %0d pidx %0d sym %0d sc %0d first %0d last %0d fault %0d, expected sym %0d sc %0d first %0d last %0d fault 0",
                 got.user,
                 got.port,
                 got.pidx,
                 got.sym,
                 got.sc,
                 got.first,
                 got.last,
                 got.fault,
                 want.sym,
                 want.sc,
                 want.first,
                 want.last
                 ));
        continue;
      end
      for (int ant = 0; ant < int'(MAX_ANT); ant++) begin
        cplx16_t sample = got.h[ant];
        if (ant < int'(TCE_CFG.num_antennas) && sample != want.h[ant]) begin
          est_mismatch++;
          tb_error($sformatf(
                   "estimate user %0d sym %0d sc %0d ant %0d is (%0d, %0d), expected (%0d, %0d)",
                   got.user,
                   got.sym,
                   got.sc,
                   ant,
                   sample.re,
                   sample.im,
                   want.h[ant].re,
                   want.h[ant].im
                   ));
          break;
        end
      end
    end
    foreach (expected[k]) begin
      int count = taken.exists(k) ? taken[k] : 0;
      int missing = 0;

      // Estimates of a disturbed twin may stand in for those of the slot after it
      for (int i = count; i < expected[k].size(); i++) if (!expected[k][i].optional) missing++;
      if (missing > 0 && optional_used.exists(k) && missing <= optional_used[k]) missing = 0;
      if (missing > 0) begin
        tb_error($sformatf(
                 "user %0d port %0d pidx %0d: %0d estimates, expected %0d",
                 k / 64,
                 (k / 16) % 4,
                 k % 16,
                 count,
                 expected[k].size()
                 ));
      end
    end
  endfunction

  // Accumulate the error of the model estimate against the true channel
  function void accumulate_mse(tb_slot slot, tb_user user, ref tb_est_t ests[$],
                               input int unsigned sym);
    int comb = int'(user.comb);
    foreach (ests[e]) begin
      // Compare in the frame of the estimates, without the measured ramp
      real angle = -2.0 * TB_PI * real'(model.ramp_angle(user.phase_step[0], ests[e].sc)) / 65536.0;
      for (int ant = 0; ant < int'(TCE_CFG.num_antennas); ant++) begin
        cplx_t truth = c_mul(
            c_scale(user.response(0, ant, ests[e].sc), slot.amplitude), c_expj(angle)
        );
        cplx_t value = c_from16(ests[e].h[ant]);
        mse_sum[comb][ests[e].cls] += c_abs2(c_sub(value, truth));
        mse_count[comb][ests[e].cls]++;
      end
    end
  endfunction

  // Compare the output of two slots with the same samples, bit for bit
  function void compare_twins(tb_slot baseline, tb_slot other);
    tb_eq_beat_t first[int][$];
    tb_eq_beat_t second[int][$];
    int compared = 0;
    if (!other.has_job) return;
    foreach (sink.beats[i]) begin
      tb_sym_fault_e fault = other.sym_fault[sink.beats[i].user.sym];
      if (fault != SYMF_NONE && fault != SYMF_LONG && fault != SYMF_DUPLICATE) continue;
      if (sink.beats[i].user.slot == slot_t'(baseline.slot))
        first[sink.beats[i].id].push_back(sink.beats[i]);
      if (sink.beats[i].user.slot == slot_t'(other.slot))
        second[sink.beats[i].id].push_back(sink.beats[i]);
    end
    foreach (baseline.users[u]) begin
      if (user_disturbed.exists(
              key(other.slot, u)
          ) || twin_exempt.exists(
              key(other.slot, u)
          ) || !baseline.users[u].accepted)
        continue;
      if (!first.exists(u) && !second.exists(u)) continue;
      if (!first.exists(u) || !second.exists(u) || first[u].size() != second[u].size()) begin
        tb_error($sformatf(
                 "user %0d: %0d beats in slot %0d and %0d in slot %0d",
                 u,
                 first.exists(
                     u
                 ) ? first[u].size() : 0,
                 baseline.slot,
                 second.exists(
                     u
                 ) ? second[u].size() : 0,
                 other.slot
                 ));
        continue;
      end
      foreach (first[u][i]) begin
        eq_tuser_t a = first[u][i].user;
        eq_tuser_t b = second[u][i].user;
        a.slot = '0;
        b.slot = '0;
        if (first[u][i].data != second[u][i].data || first[u][i].keep != second[u][i].keep ||
            first[u][i].last != second[u][i].last || a != b) begin
          tb_error(
              $sformatf(
              "user %0d beat %0d differs between slots %0d and %0d", u, i, baseline.slot, other.slot
              ));
          break;
        end
        compared++;
      end
    end
    progress($sformatf(
             "slot %0d against fault-free slot %0d: %0d beats identical",
             other.slot,
             baseline.slot,
             compared
             ));
  endfunction

  // ------------------------------------------------------------------
  // End of test
  // ------------------------------------------------------------------
  function void report_figures();
    if (lanes_checked > 0) begin
      progress(
          $sformatf(
          "%0d lanes checked, %0d differ from the bit-accurate model", lanes_checked, exact_mismatch
          ));
      progress($sformatf(
               "%0d lanes checked, worst component error %f, EVM %0.2f dB",
               lanes_checked,
               worst_data_error,
               to_db(
                   err_ideal_power / ideal_power
               )
               ));
    end
    progress($sformatf("%0d estimates checked, %0d mismatched", est_checked, est_mismatch));
    if (missing_beats > 0)
      progress($sformatf("%0d beats with the layer missing flag", missing_beats));
    progress($sformatf(
             "%0d beats in, %0d beats out, %0d input stall cycles",
             iq.beats_sent,
             sink.count,
             iq.stall_cycles
             ));
    if (iq.stall_cycles > 0) tb_error("s_axis_iq applied back-pressure");
  endfunction

  task finish();
    if (mem.protocol_errors > 0)
      tb_error($sformatf("%0d m_axi protocol errors", mem.protocol_errors));
    if (tb_errors == 0) $display("PASS %s", name);
    else $display("FAIL %s (%0d errors)", name, tb_errors);
    $finish;
  endtask
endclass
