// Estimator, measurement and sounding report tests

class tb_est_suite;
  tb_suite          base;
  tb_env            env;
  virtual tce_tb_if vif;
  tb_meas           meas;
  tb_est            est;
  tb_report         report;
  bit               reports_on;
  tb_bank_image_t   image;

  // Users whose report the test expects to be dropped, by slot and user
  bit               report_dropped[int];

  function new(tb_suite base);
    this.base = base;
    env       = base.env;
    vif       = base.vif;
    est       = env.model.est;
    meas      = est.meas;
    report    = new(env.mem, meas, est);
  endfunction

  function void progress(string message);
    env.progress(message);
  endfunction

  // ------------------------------------------------------------------
  // Registers and banks
  // ------------------------------------------------------------------
  // Write the choice registers from the model's copy of them
  task write_rule();
    env.axil.wr(TB_REG_EST_RULE, 32'(est.default_est));
    for (int j = 0; j < 6; j++) env.axil.wr(TB_REG_EST_LMMSE_GAIN + 12'(4 * j), est.gain_word(j));
    for (int i = 0; i < 96; i++) env.axil.wr(TB_REG_EST_BIAS + 12'(4 * i), est.bias_word(i));
  endtask

  // Make every adaptive user take LMMSE where it is available, and as its default
  task write_rule_lmmse();
    est.default_est = EST_LMMSE;
    foreach (est.bias[i]) est.bias[i] = '{0, 0, 0, 255};
    foreach (est.lmmse_gain[b, d]) est.lmmse_gain[b][d] = 255;
    write_rule();
    progress("choice registers: every adaptive user on LMMSE where it is available");
  endtask

  // Random biases, so that every estimator wins somewhere, and a random default
  task write_rule_mixed();
    est.default_est = env.rng.range(1, 4);
    foreach (est.bias[i]) begin
      for (int e = 0; e < 4; e++) est.bias[i][e] = env.rng.range(0, 140);
    end
    write_rule();
    progress($sformatf("choice registers: random biases, default estimator %0d", est.default_est));
  endtask

  // Check the reset values of the choice registers, then write and read back random values
  task check_rule_registers();
    logic [31:0] value;
    int          bad = 0;
    env.axil.rd(TB_REG_EST_RULE, value);
    if (value != TB_EST_RULE_RESET) begin
      bad++;
      progress($sformatf("EST_RULE reads %h after reset, expected %h", value, TB_EST_RULE_RESET));
    end
    for (int j = 0; j < 6; j++) begin
      env.axil.rd(TB_REG_EST_LMMSE_GAIN + 12'(4 * j), value);
      if (value != est.gain_word(j)) begin
        bad++;
        progress($sformatf(
                 "EST_LMMSE_GAIN %0d reads %h after reset, expected %h", j, value, est.gain_word(j)
                 ));
      end
    end
    for (int i = 0; i < 96; i++) begin
      env.axil.rd(TB_REG_EST_BIAS + 12'(4 * i), value);
      if (value != est.bias_word(i)) begin
        bad++;
        progress($sformatf(
                 "EST_BIAS %0d reads %h after reset, expected %h", i, value, est.bias_word(i)));
      end
    end
    if (bad > 0)
      tb_error($sformatf(
               "%0d choice registers differ from the reset values of %s", bad, TB_EST_RULE_FILE));
    else
      progress($sformatf(
               "EST_RULE, EST_LMMSE_GAIN and EST_BIAS hold the reset values of %s", TB_EST_RULE_FILE
               ));
    write_rule_mixed();
    for (int i = 0; i < 96; i++) begin
      env.axil.rd(TB_REG_EST_BIAS + 12'(4 * i), value);
      if (value != est.bias_word(i))
        tb_error($sformatf("EST_BIAS %0d reads %h, written %h", i, value, est.bias_word(i)));
    end
  endtask

  // Write the image, command the load and wait for its end
  task load_banks(bit expect_ok, output logic [31:0] status, input int unsigned limit = 60000);
    longint unsigned start;
    tb_est::write_image(env.mem, BANK_IMAGE_BASE, image);
    env.axil.wr(TB_REG_BANK_ADDR_LO, BANK_IMAGE_BASE[31:0]);
    env.axil.wr(TB_REG_BANK_ADDR_HI, 32'(BANK_IMAGE_BASE[39:32]));
    env.axil.wr(TB_REG_BANK_CTRL, 32'h1);
    start = vif.cycle;

    // Expect the command to be ignored where the build has no banks
    if (!TCE_CFG.en_lmmse) begin
      repeat (256) @(posedge vif.clk);
      env.axil.rd(TB_REG_BANK_STATUS, status);
      progress($sformatf(
               "build without LMMSE banks: BANK_STATUS %h, %0d bank read bursts",
               status,
               env.mem.read_bursts_by_id[DMA_RD_BANK]
               ));
      if (status != 0) tb_error("BANK_STATUS is not zero in a build without LMMSE banks");
      if (env.mem.read_bursts_by_id[DMA_RD_BANK] != 0)
        tb_error("bank image read in a build without LMMSE banks");
      return;
    end
    do begin
      repeat (64) @(posedge vif.clk);
      env.axil.rd(TB_REG_BANK_STATUS, status);
    end while (status[0] && vif.cycle - start < limit);
    progress($sformatf(
             "bank load ended after %0d cycles, BANK_STATUS %h, %0d bank read bursts",
             vif.cycle - start,
             status[3:0],
             env.mem.read_bursts_by_id[DMA_RD_BANK]
             ));
    if (status[0]) tb_error("bank load still in progress");
    else if (expect_ok && status[2:0] != 3'b010) tb_error("bank load did not complete");
    else if (!expect_ok && status[2:0] != 3'b100) tb_error("failed bank load not reported");
    if (expect_ok && status[2:0] == 3'b010) begin
      est.images.push_back(image);
      est.current_image = est.images.size() - 1;
    end
    if (!expect_ok) est.current_image = -1;
  endtask

  // Load the banks when the estimator page is in force
  task prepare_banks();
    logic [31:0] status;
    image = tb_est::design_image(0.0, 1.0);
    if (est.selection_in_force) load_banks(1'b1, status);
  endtask

  // ------------------------------------------------------------------
  // Slots
  // ------------------------------------------------------------------

  // Give a user its own tapped delay line, two taps of equal power
  function void spread_user(tb_user user, real spread);
    env.gen.chan_kind = (spread > 0.0) ? CHAN_TAPS : CHAN_FLAT;
    env.gen.tap_delay = '{-spread / 2.0, spread / 2.0};
    env.gen.tap_power_db = '{0.0, 0.0};
    env.gen.make_channel(user);
    env.gen.chan_kind = CHAN_FLAT;
  endfunction

  // Slot of users with the given estimator policies, in turn, on random channels
  function tb_slot policy_slot(int unsigned carrier_prb, int unsigned users, int policies[$],
                               real noise, int irc_user = -1);
    tb_slot slot = env.gen.make_slot(env.next_slot, carrier_prb, users, base.pick_pattern());
    slot.noise_sigma = noise;
    foreach (slot.users[u]) begin
      slot.users[u].est_policy = policies[u%policies.size()];
      if (u == irc_user) slot.users[u].rx_mode = RX_MMSE_IRC;
      spread_user(slot.users[u], (u % 3 == 0) ? 0.0 : ((u % 3 == 1) ? 0.3e-6 : 1.2e-6));
    end
    env.prepare(slot);
    return slot;
  endfunction

  // Print the measurement and the choice of every accepted user
  function void show_choices();
    env.measure_timing();
    foreach (env.slots[i]) begin
      tb_slot slot = env.slots[i];
      if (!slot.has_job || !slot.job_valid) continue;
      foreach (slot.users[u]) begin
        tb_user user = slot.users[u];
        if (!user.accepted) begin
          progress($sformatf(
                   "slot %0d user %0d policy %0d: rejected (%s)",
                   slot.slot,
                   u,
                   user.est_policy,
                   user.reject.name()
                   ));
          continue;
        end
        for (int s = int'(user.sym_first); s <= int'(user.sym_last); s++) begin
          tb_meas_t   value;
          tb_choice_t choice;
          if (!slot.pilot_mask[s]) continue;
          value  = meas.measure(env.model, slot, user, s);
          choice = est.choose(env.model, slot, user, s);
          progress($sformatf(
                   "slot %0d user %0d D=%0d pilot %0d: snr %0.2f dB (state %0d), delay %0d units (state %0d), spread class %0d, band %0d, policy %0d, estimator %0d (reason %0d)",
                   slot.slot,
                   u,
                   user.comb_factor(),
                   s,
                   real'(value.snr) / 16.0,
                   value.snr_state,
                   value.delay_spread,
                   value.ds_state,
                   choice.spread,
                   choice.band,
                   user.est_policy,
                   est.estimator_of(
                       env.model, slot, user, s
                   ),
                   choice.reason
                   ));
        end
      end
    end
  endfunction

  // ------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------

  // Build the expected reports of every user that gets one
  function void predict_reports();
    env.measure_timing();
    foreach (env.slots[i]) begin
      tb_slot slot = env.slots[i];
      if (!slot.has_job || !slot.job_valid) continue;
      foreach (slot.users[u]) begin
        tb_user user = slot.users[u];
        tb_weights_t weights[int][int];
        int k = env.key(slot.slot, u);
        if (!user.accepted || user.report_addr == 0) continue;
        if (env.user_disturbed.exists(k) && !report_dropped.exists(k)) continue;
        env.chain.user_weights(env.model, slot, user, weights);
        report.predict(env.model, slot, user, weights);
        if (report_dropped.exists(k)) report.dropped[k] = 1'b1;
      end
    end
  endfunction

  task check_reports();
    logic [31:0] done;
    logic [31:0] drops;
    int unsigned beats;
    int unsigned longest;
    int unsigned wanted = 0;
    predict_reports();
    report.check(reports_on && TCE_CFG.en_sounding);
    foreach (report.expected[r]) begin
      if (!report.dropped.exists(
              int'(report.expected[r].slot) * 16 + int'(report.expected[r].user)
          ))
        wanted++;
    end
    report.burst_figures(beats, longest);
    env.axil.rd(TB_REG_CNT_REPORTS, done);
    env.axil.rd(TB_REG_CNT_REPORT_DROP, drops);
    progress($sformatf(
             "reports: %0d checked (%0d beats), %0d report beats written, longest burst %0d, CNT_REPORTS %0d, CNT_REPORT_DROP %0d",
             report.checked_reports,
             report.checked_beats,
             beats,
             longest,
             done,
             drops
             ));
    if (reports_on && TCE_CFG.en_sounding) begin
      if (done != wanted) tb_error($sformatf("CNT_REPORTS %0d, expected %0d", done, wanted));
      if (drops != report_dropped.size())
        tb_error($sformatf("CNT_REPORT_DROP %0d, expected %0d", drops, report_dropped.size()));
    end else if (beats != 0 || done != 0) begin
      tb_error("reports written while they are disabled");
    end
  endtask

  task finish();
    base.finish_checks();
    check_reports();
  endtask

  task enable_reports();
    logic [31:0] value;
    env.axil.wr(TB_REG_REPORT_CTRL, 32'h1);
    env.axil.rd(TB_REG_REPORT_CTRL, value);
    reports_on = 1'b1;
    progress($sformatf("REPORT_CTRL written 1, reads %0d", value[0]));
    if (value[0] != TCE_CFG.en_sounding) tb_error("REPORT_CTRL does not read as the build allows");
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------

  // Every estimator policy in one slot, checked estimate by estimate
  task test_policies(bit adaptive_only);
    int policies[$];
    base.setup(32);
    prepare_banks();
    if (adaptive_only) begin
      policies = '{EST_ADAPTIVE};
      write_rule_mixed();
    end else begin
      policies = '{EST_LINEAR, EST_AVERAGING, EST_LMMSE, EST_ADAPTIVE};
    end
    for (int i = 0; i < 3; i++) begin
      real noise = (i == 0) ? 0.04 : ((i == 1) ? 0.01 : 0.002);
      tb_slot slot = policy_slot(32, adaptive_only ? 10 : 8, policies, noise);
      env.plan(slot);
      progress($sformatf(
               "slot %0d: %0d users, pilots %b, noise sigma %0.3f",
               slot.slot,
               slot.users.size(),
               slot.pilot_mask,
               noise
               ));
    end
    show_choices();
    env.run_planned();
    finish();
  endtask

  // A job that wants LMMSE while no bank was ever loaded
  task test_unloaded();
    int policies[$] = '{EST_LMMSE, EST_ADAPTIVE, EST_LINEAR};
    base.setup(32);
    image = tb_est::design_image(0.0, 1.0);
    write_rule_lmmse();
    for (int i = 0; i < 2; i++) begin
      tb_slot slot = policy_slot(32, 6, policies, 0.01);
      env.plan(slot);
    end
    show_choices();
    env.run_planned();
    finish();
  endtask

  // Bank load that succeeds, or fails with SLVERR or DECERR after the retries
  task test_bank_load(logic [1:0] resp, int failures);
    logic [31:0] status;
    logic [31:0] errors;
    logic [31:0] irq;
    int policies[$] = '{EST_LMMSE, EST_ADAPTIVE};
    bit fails = resp != AXI_RESP_OKAY && failures < 0 && TCE_CFG.en_lmmse;
    base.setup(32);
    image = tb_est::design_image(0.0, 1.0);
    if (resp != AXI_RESP_OKAY) begin
      env.mem.add_fault(BANK_IMAGE_BASE + 40'h2000, BANK_IMAGE_BASE + 40'h2FFF, 1'b1, 1'b0, resp,
                        failures, 0, DMA_RD_BANK);
      progress($sformatf(
               "%s on the bank image reads, %s",
               resp == AXI_RESP_SLVERR ? "SLVERR" : "DECERR",
               failures < 0 ? "persistent" : $sformatf(
                   "%0d failures", failures
               )
               ));
    end
    load_banks(!fails, status);
    env.axil.rd(REG_CNT_DMA_ERR, errors);
    env.axil.rd(REG_IRQ_STATUS, irq);
    progress($sformatf("CNT_DMA_ERR %0d, IRQ_STATUS %h", errors, irq));
    if (fails) begin
      base.expect_record(REC_BANK_ERROR, 0, 0, 1);
      if (errors < 1) tb_error("CNT_DMA_ERR not incremented by the failed load");
      if (!irq[IRQ_DMA_ERROR]) tb_error("IRQ_STATUS bit 7 not set after the failed load");
    end else if (errors != 0) begin
      tb_error("CNT_DMA_ERR counts a load that completed");
    end
    write_rule_lmmse();
    for (int i = 0; i < 2; i++) begin
      tb_slot slot = policy_slot(32, 6, policies, 0.01);
      env.plan(slot);
    end
    show_choices();
    env.run_planned();
    finish();
  endtask

  // A second load commanded between the two pilot symbols of a slot
  task test_bank_traffic();
    logic [31:0] status;
    int policies[$] = '{EST_LMMSE, EST_ADAPTIVE, EST_LINEAR};
    tb_slot slot;
    base.setup(32);
    if (!est.selection_in_force)
      tb_error("the estimator choice is not in force, so a load during traffic cannot be checked");
    prepare_banks();
    write_rule_lmmse();
    slot = env.gen.make_slot(env.next_slot, 32, 6, 14'b00_1000_0000_0100);
    slot.noise_sigma = 0.01;
    foreach (slot.users[u]) slot.users[u].est_policy = policies[u%policies.size()];
    env.symbol_period = base.period_for(32) * 4;
    env.late_margin   = env.symbol_period / 4;

    // Give the slot timer the longer symbols, or every symbol arrives late
    env.axil.wr(REG_SYMBOL_PERIOD, env.symbol_period);
    env.axil.wr(REG_LATE_MARGIN, env.late_margin);
    env.prepare(slot);
    env.plan(slot);

    // Pilot index 0 keeps the first image, pilot index 1 gets the second
    if (est.selection_in_force && TCE_CFG.en_lmmse) begin
      est.image_at[int'(slot.slot)*4]   = est.current_image;
      est.image_at[int'(slot.slot)*4+1] = est.current_image + 1;
    end
    show_choices();
    fork
      begin
        base.wait_cycle(base.symbol_start(slot, 4));
        if (est.selection_in_force) begin
          image = tb_est::design_image(10.0, 0.5);
          progress("second bank load during traffic");
          load_banks(1'b1, status);
          if (vif.cycle >= base.symbol_start(slot, 11))
            tb_error("second load ended after the next pilot symbol started");
        end
      end
    join_none
    env.run_planned();
    finish();
  endtask

  // Sounding report contents with timing offsets, on flat or faded channels
  task test_reports(string channel);
    env.gen.max_timing_offset = 0.5e-6;
    if (channel != "") begin
      env.gen.load_faded(channel);
      env.gen.chan_kind = CHAN_FADED;
    end
    base.setup(32);
    enable_reports();
    for (int i = 0; i < 3; i++) begin
      tb_slot slot = env.gen.make_slot(
          env.next_slot, 32, env.rng.range(2, 8), base.pilot_patterns[i]
      );
      slot.noise_sigma = 0.005;
      env.prepare(slot);
      env.plan(slot);
      progress($sformatf(
               "slot %0d: %0d users, pilots %b, %s channel",
               slot.slot,
               slot.users.size(),
               slot.pilot_mask,
               channel == "" ? "flat" : channel
               ));
    end
    env.run_planned();
    finish();
  endtask

  // One-layer MMSE user with its own estimator on a two-tap channel
  function tb_user report_user(tb_slot slot, int unsigned prb_start, int unsigned prb_count,
                               int unsigned comb, int unsigned offset, int unsigned policy,
                               real spread, real gain = 1.0);
    int shifts[4] = '{0, 0, 0, 0};
    tb_user user = env.gen.add_user(
        slot, prb_start, prb_count, comb, offset, 1, shifts, 4'b0000, RX_MMSE
    );
    user.est_policy = policy;
    draw_channel(user, spread, gain);
    return user;
  endfunction

  // Draw a two-tap channel and scale it, so that the user's SNR differs from the slot's
  function void draw_channel(tb_user user, real spread, real gain);
    spread_user(user, spread);
    foreach (user.taps[t]) begin
      tb_tap_t tap = user.taps[t];
      for (int p = 0; p < int'(MAX_LAYERS); p++) begin
        for (int a = 0; a < int'(MAX_ANT); a++) tap.gain[p][a] = c_scale(tap.gain[p][a], gain);
      end
      user.taps[t] = tap;
    end
  endfunction

  // Pilot symbols of a user whose DFT choice falls back for the allocation size
  function int small_fallbacks(tb_slot slot, tb_user user);
    int count = 0;
    for (int s = int'(user.sym_first); s <= int'(user.sym_last); s++) begin
      tb_choice_t choice;
      if (!slot.pilot_mask[s]) continue;
      choice = est.choose(env.model, slot, user, s);
      if (choice.reason == TB_WHY_SMALL) count++;
    end
    return count;
  endfunction

  // Print the measurement and the expected choice of every user and pilot symbol
  function int show_small_choices(tb_slot slot);
    int fallbacks = 0;
    foreach (slot.users[u]) begin
      tb_user user = slot.users[u];
      est_policy_e policy = est_policy_e'(user.est_policy);
      string outcome = "accepted";
      if (!user.accepted) outcome = user.reject.name();
      progress($sformatf(
               "slot %0d user %0d: PRBs %0d+%0d, D=%0d offset %0d, %0d pilots, %s, %s",
               slot.slot,
               u,
               user.prb_start,
               user.prb_count,
               user.comb_factor(),
               user.comb_offset,
               user.pilot_count,
               policy.name(),
               outcome
               ));
      if (!user.accepted) continue;
      for (int s = int'(user.sym_first); s <= int'(user.sym_last); s++) begin
        tb_meas_t    value;
        tb_choice_t  choice;
        est_policy_e used;
        est_reason_e why;
        if (!slot.pilot_mask[s]) continue;
        value  = meas.measure(env.model, slot, user, s);
        choice = est.choose(env.model, slot, user, s);
        used   = est_policy_e'(choice.est);
        why    = est_reason_e'(choice.reason);
        if (choice.reason == TB_WHY_SMALL) fallbacks++;
        progress($sformatf(
                 "  pilot %0d: snr %0.2f dB, delay %0d units, spread class %0d, band %0d, expect %s (%s)",
                 s,
                 real'(value.snr) / 16.0,
                 value.delay_spread,
                 choice.spread,
                 choice.band,
                 used.name(),
                 why.name()
                 ));
      end
    end
    return fallbacks;
  endfunction

  // Check the estimator beats of forced DFT users against the size rule alone
  function void check_small_beats(tb_slot slot);
    int checked = 0;
    if (!reports_on || !TCE_CFG.en_sounding || !est.report_choice || !est.dft_wired) return;
    foreach (slot.users[u]) begin
      tb_user user = slot.users[u];
      addr_t base_addr = {user.report_addr[ADDR_W-1:4], 4'h0};
      bit below = user.prb_count < user.comb_factor();
      logic [2:0] want_est = below ? 3'(EST_LINEAR) : 3'(EST_DFT);
      logic [2:0] want_why = below ? 3'(TB_WHY_SMALL) : 3'(TB_WHY_FORCED);
      int j = 0;
      if (!user.accepted || user.est_policy != EST_DFT) continue;
      for (int s = int'(user.sym_first); s <= int'(user.sym_last); s++) begin
        logic [127:0] beat;
        if (!slot.pilot_mask[s]) continue;
        beat = env.mem.read_line(base_addr + addr_t'(16 * (18 + j)));
        checked++;
        if (beat[18:16] != want_est || beat[22:20] != want_why || !beat[23] || !beat[32]) begin
          tb_error($sformatf(
                   "slot %0d user %0d on %0d PRBs at D=%0d: beat %0d holds estimator %0d reason %0d present %0b, expected %0d reason %0d",
                   slot.slot,
                   u,
                   user.prb_count,
                   user.comb_factor(),
                   18 + j,
                   beat[18:16],
                   beat[22:20],
                   beat[23],
                   want_est,
                   want_why
                   ));
        end
        j++;
      end
    end
    progress($sformatf(
             "%0d estimator beats of forced DFT users checked against the size rule", checked));
  endfunction

  // DFT users below, at and above the comb factor, and unmeasured adaptive users whose
  // default is DFT, all with sounding reports.
  // The choice by predicted MSE never offers DFT below the comb factor, so an adaptive user
  // reaches the size fallback only through the default estimator. One PRB at D = 8 holds at
  // most two pilots, too few for the SNR and delay spread, so those users are never measured.
  task test_report_small_dft();
    tb_user adaptive[$];
    tb_slot slot;
    int fallbacks;
    env.gen.max_timing_offset = 0.5e-6;
    base.setup(48);
    enable_reports();
    est.default_est = EST_DFT;
    write_rule();
    progress("choice registers: reset biases, default estimator DFT smoothing");
    slot = env.gen.empty_slot(env.next_slot, 48, base.pilot_patterns[0]);
    slot.noise_sigma = 0.005;

    // Place forced DFT users below the comb factor, at it and well above it
    void'(report_user(slot, 0, 1, 0, 1, EST_DFT, 0.5e-6));
    void'(report_user(slot, 1, 1, 1, 2, EST_DFT, 0.5e-6));
    void'(report_user(slot, 2, 1, 2, 5, EST_DFT, 0.5e-6));
    void'(report_user(slot, 3, 3, 1, 0, EST_DFT, 0.5e-6));
    void'(report_user(slot, 6, 7, 2, 3, EST_DFT, 0.5e-6));
    void'(report_user(slot, 13, 2, 0, 0, EST_DFT, 0.5e-6));
    void'(report_user(slot, 15, 4, 1, 1, EST_DFT, 0.5e-6));
    void'(report_user(slot, 19, 8, 2, 6, EST_DFT, 0.5e-6));

    // Place adaptive users on one PRB at D = 8
    adaptive.push_back(report_user(slot, 27, 1, 2, 0, EST_ADAPTIVE, 0.5e-6));
    adaptive.push_back(report_user(slot, 28, 1, 2, 5, EST_ADAPTIVE, 0.5e-6));
    void'(report_user(slot, 31, 16, 0, 1, EST_DFT, 0.5e-6));

    env.prepare(slot);
    env.plan(slot);
    progress($sformatf(
             "slot %0d: %0d users on a %0d-PRB carrier, pilots %b",
             slot.slot,
             slot.users.size(),
             slot.carrier_prb,
             slot.pilot_mask
             ));
    fallbacks = show_small_choices(slot);
    progress($sformatf("%0d pilot symbols expected with EST_WHY_SMALL", fallbacks));
    if (fallbacks == 0) tb_error("no choice falls back for its allocation size");

    // Check that the model sends every adaptive user to the size fallback
    foreach (adaptive[i]) begin
      if (small_fallbacks(slot, adaptive[i]) == 0)
        tb_error($sformatf(
                 "adaptive user on PRB %0d is measured or keeps DFT, so the case is not reached",
                 adaptive[i].prb_start
                 ));
    end

    env.run_planned();
    finish();
    check_small_beats(slot);
  endtask

  // A report burst that fails for good: that report is dropped, the others stand
  task test_report_error(logic [1:0] resp);
    tb_user victim;
    logic [31:0] errors;
    base.plan_fault_slots(16, 4, 14'b00_1000_0000_0100);
    enable_reports();
    env.prepare(base.fault_slot, 1'b0);
    victim = base.fault_slot.users[1];
    victim.report_addr = addr_t'(40'h00_4800_0000);
    env.write_job(base.fault_slot);
    env.plan(base.fault_slot);
    env.mem.add_fault(victim.report_addr + 352, victim.report_addr + 40'hFFFF, 1'b0, 1'b1, resp, -1,
                      0, DMA_WR_REPORT);
    report_dropped[env.key(base.fault_slot.slot, 1)] = 1'b1;
    base.expect_record(REC_REPORT_ERROR, base.fault_slot.slot, 1, 1);
    progress($sformatf(
             "slot %0d: %s on every body burst of user 1's report",
             base.fault_slot.slot,
             resp == AXI_RESP_SLVERR ? "SLVERR" : "DECERR"
             ));
    base.finish_fault_test();
    check_reports();
    env.axil.rd(REG_CNT_DMA_ERR, errors);
    progress($sformatf("CNT_DMA_ERR %0d", errors));
    if (errors < 1) tb_error("CNT_DMA_ERR not incremented by the dropped report");
  endtask

  // A record detected while full report bursts wait on a slow write channel
  task test_report_burst();
    int shifts[4] = '{0, 0, 0, 0};
    tb_user reported;
    tb_user victim;
    tb_slot baseline;
    env.symbol_period = base.period_for(64) * 3;
    env.late_margin   = base.period_for(64) / 2;
    env.hard_reset();
    env.configure();
    enable_reports();

    // Build one reported user on 48 PRBs and one unreported user beside it
    baseline = env.gen.empty_slot(env.next_slot, 64, 14'b00_1000_0000_0100);
    baseline.noise_sigma = 0.002;
    reported = env.gen.add_user(baseline, 0, 48, 0, 0, 1, shifts, 4'b0000, RX_MMSE);
    victim = env.gen.add_user(baseline, 48, 16, 1, 1, 1, shifts, 4'b0000, RX_MMSE);
    env.prepare(baseline);
    env.plan(baseline);
    base.fault_reference = baseline;
    base.fault_slot = base.twin_of(baseline, 40'h8000);
    env.prepare(base.fault_slot, 1'b0);
    base.fault_slot.users[1].report_addr = '0;
    env.write_job(base.fault_slot);
    env.plan(base.fault_slot);
    base.expect_record(REC_SW_ABORT_USER, base.fault_slot.slot, 1, 1);
    base.expect_record(REC_COUNT_ABORTED, base.fault_slot.slot, 1);
    env.user_disturbed[env.key(base.fault_slot.slot, 1)] = 1'b1;
    progress($sformatf(
             "slot %0d: user 0 reported on PRB 0+%0d, user 1 on PRB %0d+%0d without a report",
             base.fault_slot.slot,
             reported.prb_count,
             victim.prb_start,
             victim.prb_count
             ));

    // Hold the write channel over the first pass so that the report queue fills
    fork
      begin
        base.wait_cycle(base.symbol_start(base.fault_slot, 2));
        env.mem.w_ready_percent = 0;
        progress("W ready held low from the first pilot symbol");
        base.wait_cycle(base.symbol_start(base.fault_slot, 3) + env.symbol_period / 2);
        env.mem.w_ready_percent = 4;
        env.mem.write_latency   = 100;
        progress("W ready 4%, B after 100 cycles");

        // Abort user 1 once two 16-beat report bursts are issued and not yet written out
        wait_full_report_burst(base.symbol_start(base.fault_slot, 12));
        progress("abort of user 1");
        env.axil.wr(REG_ABORT, (32'h1 << 17) | base.fault_slot.slot);
        base.expect_settle(REC_SW_ABORT_USER, base.fault_slot.slot, 0, 0, vif.cycle);
        while (env.rec_mon.count_code(
            REC_SW_ABORT_USER, base.fault_slot.slot
        ) == 0 && vif.cycle < base.symbol_start(
            base.fault_slot, 13
        ))
        @(posedge vif.clk);
        env.mem.w_ready_percent = 85;
        env.mem.write_latency   = 4;
        progress("write channel back to full speed");
      end
    join_none
    base.finish_fault_test();
    check_reports();
    bursts_ahead_of_record(REC_SW_ABORT_USER);
  endtask

  // Wait until two 16-beat report bursts have their write addresses taken
  // and their data not yet written out, the most that a record can follow
  task wait_full_report_burst(longint unsigned limit);
    while (vif.cycle < limit) begin
      int unsigned offset = 0;
      int unsigned open = 0;
      int unsigned unwritten = 0;
      int unsigned written = env.mem.write_log.size() + env.mem.pending_beats.size();
      foreach (env.mem.aw_log[i]) begin
        tb_wr_burst_t burst = env.mem.aw_log[i];
        if (burst.id == AXI_ID_W'(DMA_WR_REPORT) && burst.beats == 16 &&
            offset + burst.beats > written) begin
          open++;
          unwritten += (offset >= written) ? burst.beats : offset + burst.beats - written;
        end
        offset += burst.beats;
      end
      if (open >= 2) begin
        progress($sformatf(
                 "%0d 16-beat report bursts issued with %0d of their beats still to write",
                 open,
                 unwritten
                 ));
        return;
      end
      @(posedge vif.clk);
    end
    progress("two 16-beat report bursts were not open at once in time");
  endtask

  // Report bursts written between the detection and the write of a record
  function void bursts_ahead_of_record(rec_code_e code);
    int unsigned beat_index = 0;
    int unsigned bursts = 0;
    int unsigned beats = 0;
    int unsigned longest = 0;
    int unsigned full_bursts = 0;
    longint unsigned detected = 0;
    longint unsigned written = 0;
    foreach (env.rec_mon.records[r]) begin
      if (env.rec_mon.records[r].rec.code != code) continue;
      detected = env.reset_release + 2 + longint'(env.rec_mon.records[r].rec.cycle);
      written  = env.rec_mon.records[r].cycle;
    end
    if (written == 0) begin
      tb_error($sformatf("no %s record, so no burst ahead of it can be measured", code.name()));
      return;
    end

    // W beats follow the bursts in address order, so walk both logs together
    foreach (env.mem.aw_log[i]) begin
      tb_wr_burst_t burst = env.mem.aw_log[i];
      longint unsigned last_cycle;
      if (beat_index + burst.beats > env.mem.write_log.size()) break;
      last_cycle = env.mem.write_log[beat_index+burst.beats-1].cycle;
      if (burst.id == AXI_ID_W'(DMA_WR_REPORT) && last_cycle >= detected && last_cycle < written)
      begin
        bursts++;
        beats += burst.beats;
        if (burst.beats > int'(longest)) longest = burst.beats;
        if (burst.beats == 16) full_bursts++;
      end
      beat_index += burst.beats;
    end
    progress($sformatf(
             "%s written %0d cycles after detection, behind %0d report bursts (%0d beats, longest %0d)",
             code.name(),
             written - detected,
             bursts,
             beats,
             longest
             ));
    if (full_bursts < 2)
      tb_error(
          "fewer than two 16-beat report bursts were written ahead of the record, so the case was not reached");
    if (written - detected > 2000) tb_error("record later than 2,000 cycles behind report bursts");
  endfunction

  // Measurement bias of the model against double precision and the generated channel, by
  // allocation size and SNR. The bias slots are only generated and measured, and two slots of
  // the same kind then run through the block.
  task test_meas_bias();
    int sizes[6] = '{1, 2, 4, 8, 16, 32};
    real snr_points[4] = '{0.0, 10.0, 20.0, 30.0};
    real spreads[4] = '{0.0, 0.2e-6, 0.5e-6, 1.0e-6};
    string prefix = "build/meas_bias";
    void'($value$plusargs("dump=%s", prefix));
    base.setup(32);
    foreach (sizes[z]) begin
      string dump = $sformatf("%s_%0d.dump", prefix, sizes[z]);
      int fd = $fopen(dump, "w");
      int users = 32 / sizes[z];
      int slots = (users >= 8) ? 2 : 16 / users;
      int status;
      if (fd == 0) begin
        tb_error($sformatf("cannot write %s", dump));
        continue;
      end
      if (users > 8) users = 8;
      foreach (snr_points[n]) begin
        real snr_double = 0.0;
        real snr_channel = 0.0;
        real channel_snr = 0.0;
        int  count = 0;
        int  silent = 0;
        for (int r = 0; r < slots; r++) begin
          tb_slot slot = env.gen.make_slot(env.next_slot, 32, users, 14'b00_1000_0000_0100);
          slot.noise_sigma = slot.amplitude / $sqrt($pow(10.0, snr_points[n] / 10.0));
          foreach (slot.users[u]) begin
            slot.users[u].prb_start = u * sizes[z];
            slot.users[u].prb_count = sizes[z];
            slot.users[u].comb = (u + r) % 3;
            slot.users[u].comb_offset = 0;
            spread_user(slot.users[u], spreads[(u+r)%4]);
          end
          env.model.forget_previous();
          env.model.validate(slot);
          env.gen.make_pilots(slot);
          env.gen.synthesize(slot);

          // Measure every accepted user at each of its pilot symbols
          foreach (slot.users[u]) begin
            tb_user user = slot.users[u];
            if (!user.accepted) continue;
            for (int s = 0; s < 14; s++) begin
              tb_meas_t value;
              real truth_snr;
              real truth_delay;
              if (!slot.pilot_mask[s]) continue;
              value = meas.measure(env.model, slot, user, s);
              meas.truth(slot, user, truth_snr, truth_delay);
              write_measurement(fd, slot, user, s, spreads[(u+r)%4], value, truth_snr, truth_delay);
              if (value.port_snr_state[0] != TB_STATE_VALID) begin
                silent++;
                continue;
              end
              snr_double += real'(value.port_snr[0]) / 16.0 - value.snr_double;
              snr_channel += real'(value.port_snr[0]) / 16.0 - truth_snr;
              channel_snr += truth_snr;
              count++;
            end
          end
        end
        if (count == 0) begin
          progress($sformatf(
                   "%0d PRB, SNR %0.0f dB: no finite measurement among %0d",
                   sizes[z],
                   snr_points[n],
                   silent
                   ));
          continue;
        end
        progress($sformatf(
                 "%0d PRB, SNR %0.1f dB, %0d measurements (%0d more with a state other than valid): snr bias %0.3f dB against double, %0.2f dB against channel",
                 sizes[z],
                 channel_snr / count,
                 count,
                 silent,
                 snr_double / count,
                 snr_channel / count
                 ));
      end
      $fclose(fd);

      // Compare with the measurement of the double-precision model
      progress($sformatf("%0d PRB: python3 dv/model/check_meas.py %s", sizes[z], dump));
      $fflush();
      status = $system($sformatf("python3 dv/model/check_meas.py %s", dump));
      if (status != 0) tb_error($sformatf("dv/model/check_meas.py failed on %s", dump));
    end

    // Run two slots of the same kind through the block
    env.model.forget_previous();
    for (int i = 0; i < 2; i++) begin
      tb_slot slot = env.gen.make_slot(env.next_slot, 32, 8, 14'b00_1000_0000_0100);
      slot.noise_sigma = (i == 0) ? 0.02 : 0.005;
      foreach (slot.users[u]) spread_user(slot.users[u], spreads[u%4]);
      env.prepare(slot);
      env.plan(slot);
    end
    env.run_planned();
    finish();
  endtask

  // Measurements of one kind through the block, with reports on so that every port's SNR, delay
  // spread and states leave the block, and the model's values against double precision. Users
  // of prb_count PRBs at comb factors 2, 4 and 8 in turn fill the carrier; a zero noise term
  // comes from a noiseless channel that is flat in frequency.
  task test_meas_case(int unsigned prb_count, real snr_db, bit zero_noise, bit interferer);
    int unsigned carrier = (prb_count >= 24) ? prb_count : 24;
    int unsigned users = carrier / prb_count;
    string       dump = $sformatf("build/top/%s_meas.dump", env.name);
    int          fd;
    int          status;
    if (users > 8) users = 8;
    base.setup(carrier);
    enable_reports();
    fd = $fopen(dump, "w");
    for (int r = 0; r < 2; r++) begin
      tb_slot slot = env.gen.empty_slot(env.next_slot, carrier, 14'b00_1000_0000_0100);
      for (int u = 0; u < int'(users); u++) begin
        tb_user user = report_user(
            slot,
            u * prb_count,
            prb_count,
            (u + r) % 3,
            0,
            EST_ADAPTIVE,
            zero_noise ? 0.0 : 0.3e-6 * real'(u % 4)
        );
        if (zero_noise) spread_user(user, 0.0);

        // Keep the reports of the two slots apart
        user.report_addr = addr_t'(40'h00_4000_0000 + (16 * r + u) * 40'h1000);
      end
      slot.noise_sigma = zero_noise ? 0.0 : slot.amplitude / $sqrt($pow(10.0, snr_db / 10.0));
      if (interferer) begin
        slot.interferer_amplitude = slot.amplitude;
        foreach (slot.interferer_gain[a])
        slot.interferer_gain[a] = c_expj(2.0 * TB_PI * env.rng.uniform());
      end
      env.prepare(slot);
      env.plan(slot);
      progress($sformatf(
               "slot %0d: %0d users of %0d PRBs, %s, %s",
               slot.slot,
               users,
               prb_count,
               zero_noise ? "no noise" : $sformatf(
                   "%0.1f dB", snr_db
               ),
               interferer ? "an unscheduled interferer as strong as the users" : "no interferer"
               ));
      foreach (slot.users[u]) begin
        tb_user user = slot.users[u];
        if (!user.accepted) continue;
        for (int sym = 0; sym < 14; sym++) begin
          tb_meas_t value;
          real      truth_snr;
          real      truth_delay;
          if (!slot.pilot_mask[sym]) continue;
          value = meas.measure(env.model, slot, user, sym);
          meas.truth(slot, user, truth_snr, truth_delay);
          write_measurement(fd, slot, user, sym, 0.0, value, truth_snr, truth_delay);
        end
      end
    end
    $fclose(fd);
    show_choices();
    env.run_planned();
    finish();
    progress($sformatf("python3 dv/model/check_meas.py %s", dump));
    $fflush();
    status = $system($sformatf("python3 dv/model/check_meas.py %s", dump));
    if (status != 0) tb_error("the model's measurements differ from double precision");
  endtask

  // One measurement with the stream it came from, for dv/model/check_meas.py
  function void write_measurement(int fd, tb_slot slot, tb_user user, int unsigned sym, real spread,
                                  tb_meas_t value, real truth_snr, real truth_delay);
    int positions[$];
    cplx16_t h[$][MAX_ANT];
    meas.stream_estimates(env.model, slot, user, 0, sym, positions, h);
    $fdisplay(fd, "meas %0d %0.3f %0.4f %0d %0d %0.4f %0.4f %0d %0d %0d %0d %0d",
              user.comb_factor(), spread * 1.0e6, slot.noise_sigma, value.port_snr[0],
              value.port_delay[0], truth_snr, truth_delay, positions.size(),
              value.port_snr_state[0], value.port_ds_state[0], user.group_multi ? 1 : 0,
              user.prb_count);
    foreach (positions[i]) begin
      string line = $sformatf("pos %0d", positions[i]);
      for (int a = 0; a < int'(TCE_CFG.num_antennas); a++) begin
        cplx16_t sample = h[i][a];
        line = {line, $sformatf(" %0d %0d", int'(sample.re), int'(sample.im))};
      end
      $fdisplay(fd, "%s", line);
    end
  endfunction

  // Features a reduced build leaves out: registers read zero, no report, no LMMSE
  task test_reduced_features();
    logic [31:0] value;
    int policies[$] = '{EST_LMMSE, EST_ADAPTIVE, EST_LINEAR};
    base.setup(24);
    env.axil.wr(TB_REG_BANK_ADDR_LO, 32'hFFFF_FFF0);
    env.axil.wr(TB_REG_BANK_ADDR_HI, 32'hFF);
    for (int r = 0; r < 2; r++) begin
      logic [11:0] address = (r == 0) ? TB_REG_BANK_ADDR_LO : TB_REG_BANK_ADDR_HI;
      env.axil.rd(address, value);
      if (!TCE_CFG.en_lmmse && value != 0)
        tb_error($sformatf("bank register %h reads %h", address, value));
    end
    enable_reports();
    write_rule_lmmse();
    image = tb_est::design_image(0.0, 1.0);
    for (int i = 0; i < 2; i++) begin
      tb_slot slot = policy_slot(24, 6, policies, 0.01, 4);
      env.plan(slot);
    end
    show_choices();
    env.run_planned();
    finish();
  endtask

  // Target 3 of the choice rule in double precision on a few points of the grid, with the
  // reset values of the bias table and seeds other than those it was derived on
  task test_adaptive_model();
    string command = {"python3 dv/model/check_adaptive.py --seed 9 --realizations 6 --workers 2",
                      " --cases ped_a_3 veh_b_120 --snr -5 10 30 --sizes 12 144 --ports 1 2"};
    int status;
    progress(command);
    $fflush();
    status = $system(command);
    if (status != 0) tb_error("the adaptive choice misses target 3 in double precision");
  endtask

  task run_test(string test);
    case (test)
      "adaptive_model":    test_adaptive_model();
      "est_policies":      test_policies(1'b0);
      "est_adaptive":      test_policies(1'b1);
      "est_unloaded":      test_unloaded();
      "bank_load":         test_bank_load(AXI_RESP_OKAY, 0);
      "bank_slverr":       test_bank_load(AXI_RESP_SLVERR, -1);
      "bank_decerr":       test_bank_load(AXI_RESP_DECERR, -1);
      "bank_decerr_retry": test_bank_load(AXI_RESP_DECERR, 2);
      "bank_traffic":      test_bank_traffic();
      "report_contents":   test_reports("");
      "report_doppler":    test_reports("dv/tests/cases/faded_ped_a_120.txt");
      "report_slverr":     test_report_error(AXI_RESP_SLVERR);
      "report_decerr":     test_report_error(AXI_RESP_DECERR);
      "report_burst":      test_report_burst();
      "report_small_dft":  test_report_small_dft();
      "meas_bias":         test_meas_bias();
      "est_rule_registers": begin
        base.setup(32);
        check_rule_registers();
        test_policies(1'b1);
      end
      "meas_1prb_low":     test_meas_case(1, -5.0, 1'b0, 1'b0);
      "meas_1prb_high":    test_meas_case(1, 30.0, 1'b0, 1'b0);
      "meas_2prb_low":     test_meas_case(2, -5.0, 1'b0, 1'b0);
      "meas_2prb_high":    test_meas_case(2, 30.0, 1'b0, 1'b0);
      "meas_273prb_low":   test_meas_case(273, -5.0, 1'b0, 1'b0);
      "meas_273prb_high":  test_meas_case(273, 30.0, 1'b0, 1'b0);
      "meas_zero_noise":   test_meas_case(4, 0.0, 1'b1, 1'b0);
      "meas_interferer":   test_meas_case(8, 20.0, 1'b0, 1'b1);
      "reduced_features":  test_reduced_features();
      default:             tb_error($sformatf("unknown test %s", test));
    endcase
  endtask
endclass
