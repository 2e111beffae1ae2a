// Cross-unit corner runs

class tb_corner_suite extends tb_dft_suite;
  function new(tb_env env);
    super.new(env);
  endfunction

  // Print and return the cycles from a slot's last input beat to its last output beat
  function longint slot_latency(tb_slot slot);
    int              k = int'(slot.slot) * 16 + 13;
    longint unsigned last_in;
    longint unsigned last_out = 0;
    int unsigned     beats = 0;
    if (!env.iq.sym_end_cycle.exists(k)) begin
      env.progress($sformatf("slot %0d: symbol 13 was not sent, no latency", slot.slot));
      return -1;
    end
    last_in = env.iq.sym_end_cycle[k];
    foreach (env.sink.beats[n]) begin
      if (env.sink.beats[n].user.slot != slot_t'(slot.slot)) continue;
      beats++;
      if (env.sink.beats[n].cycle > last_out) last_out = env.sink.beats[n].cycle;
    end
    env.progress($sformatf(
                 "slot %0d, pilots %b: %0d beats out, last output %0d cycles after the last input beat",
                 slot.slot,
                 slot.pilot_mask,
                 beats,
                 longint'(last_out) - longint'(last_in)
                 ));
    return longint'(last_out) - longint'(last_in);
  endfunction

  // Read and print the ring error counters
  task read_ring_counters(output logic [31:0] corrected, output logic [31:0] uncorrected,
                          output logic [31:0] missed);
    env.axil.rd(REG_CNT_ECC_CORR, corrected);
    env.axil.rd(REG_CNT_ECC_UNCORR, uncorrected);
    env.axil.rd(REG_CNT_MIRROR_MISS, missed);
    env.progress(
        $sformatf(
        "CNT_ECC_CORR %0d, CNT_ECC_UNCORR %0d, CNT_MIRROR_MISS %0d", corrected, uncorrected, missed
        ));
  endtask

  // Print the placement of every user of a slot
  function void show_users(tb_slot slot);
    foreach (slot.users[u]) begin
      tb_user      user = slot.users[u];
      est_policy_e policy = est_policy_e'(user.est_policy);
      env.progress($sformatf(
                   "slot %0d user %0d: PRBs %0d+%0d, D=%0d offset %0d, %0d ports, %s, %s",
                   slot.slot,
                   u,
                   user.prb_start,
                   user.prb_count,
                   user.comb_factor(),
                   user.comb_offset,
                   user.layers,
                   policy.name(),
                   user.accepted ? "accepted" : user.reject.name()
                   ));
    end
  endfunction

  // ----------------------------------------------------------------------
  // Several forced LMMSE users in one slot
  // ----------------------------------------------------------------------

  // Forced LMMSE users of one to six bundles, most of them starting or ending
  // on odd PRBs, beside a linear and an adaptive user, with the banks loaded
  // and the output stalled in bursts
  task test_lmmse_multi();
    tb_est_suite more = new(this);
    logic [31:0] status;
    logic [13:0] masks[2] = '{14'b00_1001_0010_0100, 14'b10_0000_0000_0111};
    int unsigned starts[8] = '{0, 3, 8, 9, 17, 29, 32, 41};
    int unsigned counts[8] = '{2, 5, 1, 7, 12, 3, 8, 7};
    int unsigned policies[8] = '{
        EST_LMMSE,
        EST_LMMSE,
        EST_LMMSE,
        EST_LMMSE,
        EST_LMMSE,
        EST_LMMSE,
        EST_LINEAR,
        EST_ADAPTIVE
    };
    tb_slot slots[2];
    env.sink.ready_percent = 60;
    env.sink.stall_every   = 3000;
    env.sink.stall_length  = 700;
    env.slot_gap           = 2000;
    setup(48);

    // Load the banks and send every adaptive class to LMMSE
    more.image = tb_est::design_image(0.0, 1.0);
    more.load_banks(1'b1, status);
    more.write_rule_lmmse();

    foreach (slots[i]) begin
      slots[i] = env.gen.empty_slot(env.next_slot, 48, masks[i]);
      slots[i].noise_sigma = (i == 0) ? 0.01 : 0.003;
      foreach (starts[u]) begin
        int unsigned comb = u % 3;
        int unsigned offset = (3 * u) % (2 << comb);
        void'(more.report_user(
            slots[i], starts[u], counts[u], comb, offset, policies[u], (u % 3 == 0) ? 0.0 : 0.6e-6
        ));
      end
      env.prepare(slots[i]);
      env.plan(slots[i]);
      show_users(slots[i]);
      require_accepted(slots[i]);
    end
    more.show_choices();
    env.run_planned();
    more.finish();
    foreach (slots[i]) void'(slot_latency(slots[i]));
  endtask

  // ----------------------------------------------------------------------
  // Adaptive choice on back-to-back pilot symbols of one- and two-PRB carriers
  // ----------------------------------------------------------------------

  // Adaptive users on carriers of one and two PRBs, with four pilot symbols
  // in a row. The symbol period of the one-PRB carrier is 30 cycles, so one
  // user's measurements arrive less than 32 cycles apart.
  task test_adaptive_small();
    tb_est_suite more = new(this);
    logic [13:0] masks[2] = '{14'b00_0000_0000_1111, 14'b11_1100_0000_0000};
    int unsigned periods[2] = '{30, 56};
    env.symbol_period = periods[0];
    env.late_margin   = 64;
    env.slot_gap      = 4000;
    env.hard_reset();
    env.configure();
    more.prepare_banks();
    more.write_rule_mixed();

    for (int carrier = 1; carrier <= 2; carrier++) begin
      if (carrier == 2) begin
        env.symbol_period = periods[1];
        env.axil.wr(REG_SYMBOL_PERIOD, env.symbol_period);
      end
      env.progress($sformatf(
                   "carrier of %0d PRB, symbol period %0d cycles", carrier, env.symbol_period));

      // Place one user on the whole carrier, then one user a PRB on the two-PRB carrier
      for (int i = 0; i < 2 * carrier; i++) begin
        tb_slot slot = env.gen.empty_slot(env.next_slot, carrier, masks[i%2]);
        slot.noise_sigma = (i % 2 == 0) ? 0.02 : 0.004;
        if (i < 2) begin
          void'(more.report_user(slot, 0, carrier, 0, i % 2, EST_ADAPTIVE, 0.4e-6));
        end else begin
          void'(more.report_user(slot, 0, 1, 0, 0, EST_ADAPTIVE, 0.0));
          void'(more.report_user(slot, 1, 1, 1, 2, EST_ADAPTIVE, 1.0e-6));
        end
        env.prepare(slot);
        env.plan(slot);
        show_users(slot);
        require_accepted(slot);
      end
      more.show_choices();
      env.run_planned();
    end
    more.finish();
  endtask

  // ----------------------------------------------------------------------
  // DFT output slots of comb groups with different PRB ranges
  // ----------------------------------------------------------------------

  // Five users on four comb groups at D = 4, in an order for which first-fit
  // output slots in user order would need a fifth slot:
  //   user 0 (A)      PRBs 0-7,   offset 0, two ports: slots 0 and 1
  //   user 1 (P)      PRBs 28-35, offset 1, two ports: slots 0 and 1
  //   users 2, 3 (B)  PRBs 20-31, offset 2, one port each: slots 2 and 3
  //   user 4 (F)      PRBs 4-23,  offset 3, one port: overlaps A and B
  // No PRB carries more than four ports, and A, B and F fit in four slots
  // when B takes 0 and 1. A and B share no PRB, so they may also share offset
  // 0 as two comb groups of different ranges, which the second slot does.
  function tb_slot slot_ranges_slot(logic [13:0] mask, bit shared_offset);
    tb_slot slot = env.gen.empty_slot(env.next_slot, 36, mask);
    int     pair_a                                             [4] = '{0, 4, 0, 0};
    int     pair_p                                             [4] = '{2, 6, 0, 0};
    int     first                                              [4] = '{0, 0, 0, 0};
    int     second                                             [4] = '{4, 0, 0, 0};
    int     single                                             [4] = '{1, 0, 0, 0};
    void'(env.gen.add_user(slot, 0, 8, 1, 0, 2, pair_a, 4'b0000, RX_MMSE));
    void'(env.gen.add_user(slot, 28, 8, 1, 1, 2, pair_p, 4'b0000, RX_MMSE));
    void'(env.gen.add_user(slot, 20, 12, 1, shared_offset ? 0 : 2, 1, first, 4'b0000, RX_MMSE));
    void'(env.gen.add_user(slot, 20, 12, 1, shared_offset ? 0 : 2, 1, second, 4'b0000, RX_MMSE));
    void'(env.gen.add_user(slot, 4, 20, 1, 3, 1, single, 4'b0000, RX_MMSE));
    foreach (slot.users[u]) slot.users[u].est_policy = EST_DFT;
    return slot;
  endfunction

  task test_dft_slot_ranges();
    env.gen.chan_kind    = CHAN_TAPS;
    env.gen.tap_delay    = '{0.0, 0.2e-6, 0.5e-6};
    env.gen.tap_power_db = '{0.0, -6.0, -12.0};
    setup(36);
    for (int i = 0; i < 2; i++) begin
      tb_slot slot = slot_ranges_slot(
          (i == 0) ? 14'b00_1000_0000_0100 : 14'b10_0000_0000_0111, i == 1
      );
      launch(slot, 0.002);
      require_accepted(slot);
    end
    env.run_planned();
    finish_checks();
    report_model();
  endtask

  // ----------------------------------------------------------------------
  // Flush while the ingress record queue is full
  // ----------------------------------------------------------------------

  // Data symbols 3 to 10 of the middle slot are missing (odd) or one beat long
  // (even) and sent at once, followed by a burst of one-beat duplicates of
  // symbols 3 and 4, so that slot or symbol fields change on every beat and
  // the record jobs queue up. The W channel is held low from before the burst
  // to the end of the slot, and the whole slot is aborted in mid-burst.
  task test_flush_record_full();
    int unsigned            dup_beats = 600;
    int                     last_short = -1;
    longint unsigned        burst_start;
    longint unsigned        burst_beats = 0;
    longint unsigned        dups_before_abort = 0;
    longint unsigned        dups_after_abort = 0;
    logic            [31:0] lost;
    plan_fault_slots(16, 8, 14'b00_1000_0000_0100);
    for (int s = 3; s <= 10; s++) begin
      fault_slot.sym_fault[s] = (s % 2 == 1) ? SYMF_MISSING : SYMF_SHORT;
      fault_slot.fault_arg[s] = (s % 2 == 1) ? 0 : 1;
    end
    env.prepare(fault_slot, 1'b0);
    env.plan(fault_slot);
    burst_start = symbol_start(fault_slot, 3) + 8;

    // Pull the one-beat symbols forward and queue the duplicates behind them
    foreach (env.iq.jobs[j]) begin
      tb_sym_job job = env.iq.jobs[j];
      if (job.slot != fault_slot || job.sym < 4 || job.sym > 10) continue;
      job.earliest = burst_start;
      last_short   = j;
    end
    if (last_short < 0) tb_error("the one-beat symbols were not queued");
    for (int n = 0; n < int'(dup_beats); n++) begin
      tb_sym_job dup = new();
      dup.slot       = fault_slot;
      dup.sym        = 3 + n % 2;
      dup.slot_field = fault_slot.slot;
      dup.beats      = 1;
      dup.earliest   = burst_start;
      env.iq.jobs.insert(last_short + 1 + n, dup);
    end
    env.progress($sformatf(
                 "slot %0d: symbols 3 to 10 at cycle %0d, then %0d one-beat duplicates",
                 fault_slot.slot,
                 burst_start,
                 dup_beats
                 ));

    // Expect the abort and allow every record that the burst and the flush can give
    check_latency = 1'b0;
    expect_record(REC_SW_ABORT_SLOT, fault_slot.slot, 0, 1);
    expect_record(REC_SYM_MISSING, fault_slot.slot, 0);
    expect_record(REC_SYM_SHORT, fault_slot.slot, 0);
    expect_record(REC_SYM_DUP, fault_slot.slot, 0);
    mark_flushed(fault_slot);
    foreach (fault_slot.users[u]) begin
      allow_record(REC_COUNT_SYMBOL, fault_slot.slot, u);
      allow_record(REC_COUNT_ABORTED, fault_slot.slot, u);
      env.user_disturbed[env.key(fault_slot.slot, u)] = 1'b1;
    end

    fork
      begin
        wait_cycle(burst_start - 200);
        env.mem.w_ready_percent = 0;
        env.progress("W ready held low");
        wait_cycle(burst_start);
        burst_beats = env.iq.beats_sent;
        wait_cycle(burst_start + dup_beats / 2);

        // Count the duplicates taken before the abort, less the four one-beat
        // symbols, and those taken until the flush has surely reached tce_ingress
        dups_before_abort = env.iq.beats_sent - burst_beats - 4;
        env.progress($sformatf(
                     "abort of slot %0d in mid-burst, after %0d duplicates",
                     fault_slot.slot,
                     dups_before_abort
                     ));
        env.axil.wr(REG_ABORT, 32'h100 | fault_slot.slot);
        repeat (32) @(posedge vif.clk);
        dups_after_abort = env.iq.beats_sent - burst_beats - 4;
        wait_cycle(symbol_start(fault_slot, 14) + 200);
        env.mem.w_ready_percent = 85;
        env.progress("W ready released");
      end
    join_none
    finish_fault_test();

    // Report the flushed counts and the records the on-chip queue lost, and
    // with +count_duplicates check that the symbol tracker kept every record:
    // four missing and four short symbols, and every duplicate before the abort
    begin
      longint unsigned flushed = 0;
      longint unsigned duplicates = 0;
      longint unsigned missing = 0;
      longint unsigned short_symbols = 0;
      foreach (env.rec_mon.records[i]) begin
        record_t rec = env.rec_mon.records[i].rec;
        if (rec.slot != slot_t'(fault_slot.slot)) continue;
        if (rec.code == REC_COUNT_FLUSHED) flushed += rec.count;
        if (rec.code == REC_SYM_DUP) duplicates += rec.count;
        if (rec.code == REC_SYM_MISSING) missing += rec.count;
        if (rec.code == REC_SYM_SHORT) short_symbols += rec.count;
      end
      env.axil.rd(REG_CNT_REC_LOST, lost);
      env.progress($sformatf(
                   "slot %0d: %0d samples in REC_COUNT_FLUSHED records, REC_SYM_MISSING %0d, REC_SYM_SHORT %0d, REC_SYM_DUP %0d (%0d duplicates before the abort write, %0d until 32 cycles after it), CNT_REC_LOST %0d",
                   fault_slot.slot,
                   flushed,
                   missing,
                   short_symbols,
                   duplicates,
                   dups_before_abort,
                   dups_after_abort,
                   lost
                   ));
      if ($test$plusargs("count_duplicates")) begin
        if (duplicates + 1 < dups_before_abort)
          tb_error("REC_SYM_DUP counts fewer duplicates than arrived before the abort");
        if (duplicates > dups_after_abort)
          tb_error("REC_SYM_DUP counts duplicates that arrived after the flush");
        if (lost != 0) tb_error("records were lost with the tce_ras queue in use");
        if (missing != 4 || short_symbols != 4)
          tb_error("REC_SYM_MISSING and REC_SYM_SHORT do not count four symbols each");
      end
    end
  endtask

  // ----------------------------------------------------------------------
  // Record queue full while count records are due
  // ----------------------------------------------------------------------

  // With the W channel held low, the aborts of 15 of the 16 users and their
  // REC_COUNT_ABORTED records take 30 of the 32 entries of the tce_ras queue,
  // and two missing data symbols then bring REC_SYM_MISSING and a
  // REC_COUNT_SYMBOL record for each of the 16 owners, in either order.
  task test_record_queue_counts();
    int unsigned        missing         [2];
    logic        [31:0] abort_mask = '0;
    logic        [31:0] lost;
    plan_fault_slots(32, 16, 14'b00_1000_0000_0100);
    missing[0] = first_data_symbol(fault_slot, 6);
    missing[1] = first_data_symbol(fault_slot, missing[0] + 2);
    foreach (missing[i]) fault_slot.sym_fault[missing[i]] = SYMF_MISSING;
    env.prepare(fault_slot, 1'b0);
    env.plan(fault_slot);
    show_users(fault_slot);

    // Expect an abort and an aborted count for every user but the last
    foreach (fault_slot.users[u]) begin
      if (u == fault_slot.users.size() - 1) continue;
      abort_mask |= 32'h1 << (16 + u);
      expect_record(REC_SW_ABORT_USER, fault_slot.slot, u, 1);
      expect_record(REC_COUNT_ABORTED, fault_slot.slot, u);
      env.user_disturbed[env.key(fault_slot.slot, u)] = 1'b1;
    end
    foreach (missing[i]) expect_symbol_lost(fault_slot, missing[i], REC_SYM_MISSING);
    env.progress($sformatf(
                 "slot %0d: %0d users aborted at symbol 3, data symbols %0d and %0d missing",
                 fault_slot.slot,
                 $countones(
                     abort_mask
                 ),
                 missing[0],
                 missing[1]
                 ));

    // Hold W low over the aborts and the missing symbols
    check_latency = 1'b0;
    fork
      begin
        wait_cycle(symbol_start(fault_slot, 3));
        env.mem.w_ready_percent = 0;
        env.progress("W ready held low");
        wait_cycle(symbol_start(fault_slot, 3) + 100);
        env.axil.wr(REG_ABORT, abort_mask | fault_slot.slot);
        env.progress($sformatf("abort of users %04h of slot %0d", abort_mask >> 16, fault_slot.slot
                     ));
        wait_cycle(symbol_start(fault_slot, 14) + 200);
        env.mem.w_ready_percent = 85;
        env.progress("W ready released");
      end
    join_none
    finish_fault_test();

    // Check that no record was lost, because the slot's 16 fault records fit
    // in the queue ahead of its count records
    env.axil.rd(REG_CNT_REC_LOST, lost);
    env.progress($sformatf("CNT_REC_LOST %0d", lost));
    if (lost != 0) tb_error("records were lost");
  endtask

  // ----------------------------------------------------------------------
  // Estimate lost at the end of an estimation pass
  // ----------------------------------------------------------------------

  // Both copies of the last pilot RE of the highest allocation break in the
  // slot's last pilot symbol, so the zeroed sample is the last RE of the pass
  task test_ecc_pilot_last();
    int            sym;
    int            sc = -1;
    int            reached     [$];
    tb_user        user = null;
    logic   [31:0] uncorrected;
    longint        latency;
    plan_fault_slots(16, 4, 14'b00_1000_0000_0100);
    env.prepare(fault_slot, 1'b0);
    env.plan(fault_slot);
    show_users(fault_slot);

    // Pick the last pilot RE of the user that ends highest
    foreach (fault_slot.users[u]) begin
      if (!fault_slot.users[u].accepted) continue;
      if (user == null || fault_slot.users[u].end_sc() > user.end_sc()) user = fault_slot.users[u];
    end
    sym = 13;
    while (sym > 0 && !fault_slot.pilot_mask[sym]) sym--;
    for (int n = int'(user.end_sc()) - 1; n >= int'(user.first_sc()); n--) begin
      if (user.pilot_at(n) >= 0) begin
        sc = n;
        break;
      end
    end
    if (sc < 0) tb_error("the highest user has no pilot RE");

    // Expect the users that the zeroed RE reaches to be aborted, and no flush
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
    fork
      begin
        wait_cycle(symbol_start(fault_slot, sym) - 16);
        env.progress($sformatf(
                     "two-bit error armed for sc %0d of pilot symbol %0d (user %0d), both copies",
                     sc,
                     sym,
                     user.index
                     ));
        env.axil.wr(REG_ECC_INJECT, (32'(sc) << 16) | 32'h20 | 32'h6);
      end
    join_none
    finish_fault_test();

    // Check that the slot ended on its own
    env.axil.rd(REG_CNT_ECC_UNCORR, uncorrected);
    latency = slot_latency(fault_slot);
    env.progress($sformatf(
                 "CNT_ECC_UNCORR %0d, REC_DEADLINE %0d, REC_COUNT_FLUSHED %0d",
                 uncorrected,
                 env.rec_mon.count_code(
                     REC_DEADLINE, fault_slot.slot
                 ),
                 env.rec_mon.count_code(
                     REC_COUNT_FLUSHED, fault_slot.slot
                 )
                 ));
    if (uncorrected != 1) tb_error("uncorrectable count is not 1");
    if (env.rec_mon.count_code(
            REC_DEADLINE, fault_slot.slot
        ) != 0 || env.rec_mon.count_code(
            REC_COUNT_FLUSHED, fault_slot.slot
        ) != 0)
      tb_error("the slot with the zeroed last pilot RE was flushed");
  endtask

  // ----------------------------------------------------------------------
  // One user on 256 PRBs beside one-PRB users, eight pilot symbols in a row
  // ----------------------------------------------------------------------

  // The slot limit of 16 users leaves room for 15 one-PRB users beside the
  // 256-PRB user, so PRBs 271 and 272 stay empty.
  task test_mix_256();
    tb_slot        slots       [2];
    logic   [13:0] masks       [2] = '{14'b11_1100_0000_0000, 14'b00_0000_0000_1111};
    logic   [31:0] corrected;
    logic   [31:0] uncorrected;
    logic   [31:0] missed;
    env.symbol_period = 13166;
    env.late_margin   = 1000;
    env.deadline      = 200000;
    env.hard_reset();
    env.configure();
    foreach (slots[i]) begin
      slots[i] = empty_dft_slot(TCE_CFG.max_prb, masks[i]);
      void'(place_user(slots[i], 0, 256, 0, 0, EST_DFT));
      for (int u = 0; u < 15; u++) begin
        int unsigned comb = u % 3;
        void'(place_user(slots[i], 256 + u, 1, comb, u % (2 << comb), EST_DFT));
      end
      launch(slots[i], 0.002);
      require_accepted(slots[i]);
    end

    // Break the main copy of a pilot RE of the 256-PRB user in the eighth pilot symbol
    fork
      begin
        wait_cycle(symbol_start(slots[1], 3) - 16);
        env.progress(
            $sformatf(
            "two-bit error armed for sc 100 of symbol 3 of slot %0d, main copy", slots[1].slot));
        env.axil.wr(REG_ECC_INJECT, (32'd100 << 16) | 32'h6);
      end
    join_none
    env.run_planned();
    foreach (slots[i]) begin
      report_pass_times(slots[i]);
      void'(slot_latency(slots[i]));
    end
    finish_checks();
    report_model();
    read_ring_counters(corrected, uncorrected, missed);
    if (missed != 0) tb_error("a pilot symbol was stored without a mirror copy");
    if (corrected != 1 || uncorrected != 0)
      tb_error(
          "the two-bit error of the eighth pilot symbol was not corrected once from its mirror");
  endtask

  // ----------------------------------------------------------------------
  // Pilot symbol that starts without a TLAST before it, with a two-bit error
  // ----------------------------------------------------------------------

  // A pilot symbol cannot lose its first beat and stay in use: without beat 0
  // its first beat has a misplaced group field (or, with one antenna group,
  // TLAST comes early), so it is short and its users lose it. The nearest
  // case is a pilot symbol whose first beat is also the beat that ends the
  // data symbol before it, which is cut short without TLAST. A two-bit error
  // in the main copy of a pilot RE in the upper half of the carrier must
  // then be corrected from the mirror.
  task test_pilot_open_start();
    int                 pilot;
    int                 data;
    int unsigned        kept;
    int unsigned        sc = 0;
    tb_user             victim;
    logic        [31:0] corrected;
    logic        [31:0] uncorrected;
    logic        [31:0] missed;
    plan_fault_slots(16, 4, 14'b00_1000_0000_0100);
    pilot = first_pilot_symbol(fault_slot, 1);
    data = pilot - 1;
    kept = env.iq.expected_beats(fault_slot) / 2 + 1;
    fault_slot.sym_fault[data] = SYMF_SHORT;
    fault_slot.fault_arg[data] = kept;
    fault_slot.open_end[data] = 1'b1;
    env.prepare(fault_slot, 1'b0);
    env.plan(fault_slot);

    // Expect the short data symbol, settled by the pilot symbol's first beat
    expect_record(REC_SYM_SHORT, fault_slot.slot, 0, 1);
    foreach (fault_slot.users[u]) begin
      tb_user user = fault_slot.users[u];
      int unsigned low = owned_low(fault_slot, user);
      int unsigned high = user.end_sc();
      int unsigned complete = kept / env.iq.groups;
      int unsigned boundary = (complete < low) ? low : (complete > high ? high : complete);
      if (eligible(user, data) && high > boundary)
        expect_record(REC_COUNT_SYMBOL, fault_slot.slot, u,
                      (high - boundary) * TCE_CFG.num_antennas);
    end
    expect_settle(REC_SYM_SHORT, fault_slot.slot, 1, pilot, 0);

    // Pick the first pilot RE above the middle of the highest user's range
    victim = fault_slot.users[0];
    foreach (fault_slot.users[u]) begin
      if (fault_slot.users[u].prb_start > victim.prb_start) victim = fault_slot.users[u];
    end
    for (
        int n = int'(victim.first_sc() + victim.end_sc()) / 2; n < int'(victim.end_sc()); n++
    ) begin
      if (victim.pilot_at(n) >= 0) begin
        sc = n;
        break;
      end
    end
    env.progress($sformatf(
                 "slot %0d: data symbol %0d cut after %0d beats by pilot symbol %0d, two-bit error at sc %0d (user %0d)",
                 fault_slot.slot,
                 data,
                 kept,
                 pilot,
                 sc,
                 victim.index
                 ));
    fork
      begin
        wait_cycle(symbol_start(fault_slot, pilot) - 16);
        env.progress("two-bit error armed, main copy");
        env.axil.wr(REG_ECC_INJECT, (32'(sc) << 16) | 32'h6);
      end
    join_none
    finish_fault_test();
    read_ring_counters(corrected, uncorrected, missed);
    if (missed != 0) tb_error("the pilot symbol got no mirror slot");
    if (corrected != 1 || uncorrected != 0)
      tb_error("the two-bit error was not corrected once from the mirror");
  endtask

  // ----------------------------------------------------------------------
  // Target 1 with four ports of one user under DFT smoothing
  // ----------------------------------------------------------------------
  task test_dft_full_4port();
    tb_slot slot;
    tb_user user;
    int     shifts[4] = '{0, 2, 4, 6};

    // Keep the watchdog out of the way, so that a late slot is still measured
    env.deadline = 200000;
    setup_full_carrier();
    slot = empty_dft_slot(TCE_CFG.max_prb, 14'b10_0000_0000_0111);
    user = env.gen.add_user(slot, 0, TCE_CFG.max_prb, 0, 0, 4, shifts, 4'b0000, RX_MMSE);
    user.est_policy = EST_DFT;
    launch(slot, 0.002);
    require_accepted(slot);
    run_full_carrier(slot);
  endtask

  task run_test(string test);
    case (test)
      "lmmse_multi":             test_lmmse_multi();
      "adaptive_small_b2b":      test_adaptive_small();
      "dft_slot_ranges":         test_dft_slot_ranges();
      "flush_record_full":       test_flush_record_full();
      "record_queue_counts":     test_record_queue_counts();
      "ecc_pilot_last":          test_ecc_pilot_last();
      "mix_256_b2b":             test_mix_256();
      "pilot_first_missing_ecc": test_pilot_open_start();
      "dft_full_4port":          test_dft_full_4port();
      default:                   super.run_test(test);
    endcase
  endtask
endclass
