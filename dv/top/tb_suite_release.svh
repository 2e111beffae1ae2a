// Context release and fault containment runs

class tb_release_suite extends tb_corner_suite;
  function new(tb_env env);
    super.new(env);
  endfunction

  // DEADLINE to write before the job of a slot, by slot number
  int unsigned slot_deadline[int];

  // Cycles after a slot's closing tick within which its context must be free
  int unsigned release_margin      = 4000;

  // Read STATUS until no context is valid, or give up at the limit
  task wait_free(longint unsigned limit, output bit free, output logic [31:0] status);
    free = 1'b0;
    forever begin
      env.axil.rd(REG_STATUS, status);
      if (status[1:0] == 2'b00) begin
        free = 1'b1;
        return;
      end
      if (vif.cycle >= limit) return;
      repeat (50) @(posedge vif.clk);
      env.rec_mon.service();
    end
  endtask

  // Compare JOB_STATUS with the model's validation of a slot's job
  task check_job_status(tb_slot slot);
    logic [31:0] job_status;
    logic [15:0] rejected = '0;
    env.axil.rd(REG_JOB_STATUS, job_status);
    foreach (slot.users[u]) begin
      if (u < int'(slot.num_users_field) && !slot.users[u].accepted) rejected[u] = 1'b1;
    end
    env.progress(
        $sformatf(
        "slot %0d: JOB_STATUS %h, users rejected by the model %h", slot.slot, job_status, rejected
        ));
    if (job_status[7:0] != 8'(slot.slot) || !job_status[8] || job_status[31:16] != rejected) begin
      tb_error($sformatf(
               "slot %0d: JOB_STATUS %h, expected slot %0d accepted with users %h rejected",
               slot.slot,
               job_status,
               slot.slot,
               rejected
               ));
    end
  endtask

  // Run slots one at a time. Each job is pushed once no context is valid, so
  // every job lands in context 0, its slot starts once it has loaded, and a
  // tick of its own ends the slot. The next slot number is left without a job.
  // A context that stays valid ends the sequence, because the drain after it
  // would wait for the test watchdog.
  task run_serial(tb_slot order[$], output bit ok);
    logic [31:0] status;
    bit free;
    ok = 1'b0;
    env.first_tick_delay = 300;
    foreach (order[i]) begin
      tb_slot slot = order[i];
      longint unsigned limit;
      longint unsigned closing;
      int waited = 0;

      // Check the slot number and set DEADLINE
      if (slot.slot != env.next_slot)
        tb_error($sformatf(
                 "slot %0d planned when the timer reaches slot %0d", slot.slot, env.next_slot));
      if (slot_deadline.exists(slot.slot)) begin
        env.deadline = slot_deadline[slot.slot];
        env.axil.wr(REG_DEADLINE, env.deadline);
      end

      // Push the job and wait until it has loaded
      env.push_doorbell(slot);
      do begin
        repeat (20) @(posedge vif.clk);
        env.axil.rd(REG_STATUS, status);
        waited++;
      end while (status[3:2] == 2'b00 && waited < 200);
      if (status[3:2] == 2'b00) tb_error($sformatf("job of slot %0d did not load", slot.slot));
      check_job_status(slot);

      // Start the slot and close it with a tick of its own
      env.plan(slot);
      void'(env.pending_jobs.pop_back());
      closing = env.next_tick;
      env.iq.schedule_tick(closing);
      env.next_tick += longint'(SYMS_PER_SLOT * env.symbol_period);
      env.next_slot = (slot.slot + 2) % 256;
      env.progress($sformatf(
                   "slot %0d: job loaded, STATUS %h, DEADLINE %0d", slot.slot, status, env.deadline
                   ));

      // Check the release after the slot
      while (!env.iq.idle()) begin
        repeat (100) @(posedge vif.clk);
        env.rec_mon.service();
      end
      limit = closing + env.deadline + release_margin;
      wait_free(limit, free, status);
      if (free) begin
        env.progress($sformatf(
                     "slot %0d: context free %0d cycles after its closing tick",
                     slot.slot,
                     vif.cycle - closing
                     ));
      end else begin
        tb_error($sformatf(
                 "slot %0d: context still valid %0d cycles after its closing tick, STATUS %h",
                 slot.slot,
                 vif.cycle - closing,
                 status
                 ));
        return;
      end
    end
    ok = 1'b1;
  endtask

  // ----------------------------------------------------------------------
  // A pilot symbol cut short, then the next job of the same context
  // ----------------------------------------------------------------------

  // One-layer users sharing PRB 0 at comb 2 offset 1, two of them with
  // shifts 1 and 3 or three with shifts 0, 2 and 4
  function tb_slot shared_prb_slot(int unsigned number, logic [13:0] mask, int unsigned users);
    tb_slot slot = env.gen.empty_slot(number, 4, mask);
    int shifts[3] = '{1, 3, 5};
    if (users == 3) shifts = '{0, 2, 4};
    for (int u = 0; u < int'(users); u++) begin
      void'(env.gen.add_user(slot, 0, 1, 0, 1, 1, '{shifts[u], 0, 0, 0}, 4'b0000, RX_MMSE));
    end
    slot.noise_sigma = 0.0;
    return slot;
  endfunction

  // Job A, job B whose only pilot symbol is cut (short, open or late), then
  // job C equal to A, all in context 0
  task test_pilot_cut(string mode);
    bit ok;
    tb_slot first;
    tb_slot broken;
    tb_slot again;
    tb_slot order[$];
    logic [13:0] mask = 14'b00_0000_0000_0100;
    int sym = 2;
    env.symbol_period = period_for(4) * 3;
    env.late_margin   = period_for(4) / 2;
    env.deadline      = 3000;
    env.hard_reset();
    env.configure();

    // Job A and its copy C
    first = shared_prb_slot(env.next_slot, mask, 2);
    env.prepare(first);
    require_accepted(first);
    again = twin_of(first);
    again.slot = first.slot + 4;

    // Job B
    broken = env.gen.empty_slot(first.slot + 2, 4, mask);
    void'(env.gen.add_user(broken, 1, 3, 0, 0, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE));
    broken.noise_sigma = 0.0;
    broken.sym_fault[sym] = (mode == "late") ? SYMF_LATE : (mode == "group") ? SYMF_GROUP : SYMF_SHORT;
    broken.fault_arg[sym] = (mode == "late") ? env.late_margin / 2 : (mode == "group") ? 41 : 40;
    broken.open_end[sym] = mode == "open";
    env.prepare(broken);
    env.prepare(again, 1'b0);
    env.progress($sformatf(
                 "slots %0d, %0d and %0d in context 0, pilot symbol %0d of slot %0d cut (%s)",
                 first.slot,
                 broken.slot,
                 again.slot,
                 sym,
                 broken.slot,
                 mode
                 ));

    // Expect the pilot symbol lost, and allow the deadline flush of a slot
    // whose only pilot symbol is lost
    expect_pilot_lost(broken, sym, (mode == "late") ? REC_SYM_LATE : REC_SYM_SHORT);
    if (mode == "group") expect_settle(REC_SYM_SHORT, broken.slot, 3, sym, 0);
    allow_record(REC_DEADLINE, broken.slot, 0);
    mark_flushed(broken);

    order.push_back(first);
    order.push_back(broken);
    order.push_back(again);
    run_serial(order, ok);
    if (!ok) return;
    env.run_planned();
    finish_checks();
    env.compare_twins(first, again);
  endtask

  // Job A as in test_pilot_cut with pilots {1, 6, 11}, then pairs of jobs in
  // context 0: three users of one comb group on PRB 0 flushed by a whole-slot
  // abort or a soft reset in the beats of pilot symbol 1, and a copy of A
  // that must equal A. The flush is written 96, 60, 36 and 12 cycles before
  // the symbol's last beat.
  task test_flush_pilot_cut(bit soft_reset);
    bit ok;
    tb_slot first;
    tb_slot order[$];
    logic [13:0] mask = 14'b00_1000_0100_0010;
    int lead[$] = '{96, 60, 36, 12};
    env.symbol_period = period_for(4) * 3;
    env.late_margin   = period_for(4) / 2;
    env.deadline      = 3000;
    env.hard_reset();
    env.configure();
    first = shared_prb_slot(env.next_slot, mask, 2);
    env.prepare(first);
    require_accepted(first);
    order.push_back(first);
    foreach (lead[i]) begin
      tb_slot broken = shared_prb_slot(first.slot + 4 * i + 2, mask, 3);
      tb_slot again = twin_of(first);
      again.slot = first.slot + 4 * i + 4;
      env.prepare(broken);
      require_accepted(broken);
      env.prepare(again, 1'b0);
      if (!soft_reset) expect_record(REC_SW_ABORT_SLOT, broken.slot, 0, 1);
      mark_flushed(broken);
      foreach (broken.users[u]) env.user_disturbed[env.key(broken.slot, u)] = 1'b1;
      order.push_back(broken);
      order.push_back(again);

      // Flush slot broken a given number of cycles before the last beat of symbol 1
      fork
        automatic tb_slot target = broken;
        automatic int unsigned ahead = lead[i];
        begin
          logic [31:0] ctrl;
          int polls = 0;
          while (!env.iq.tick_cycle.exists(target.slot)) @(posedge vif.clk);
          wait_cycle(symbol_start(target, 1) + 8 + env.iq.expected_beats(target) - ahead);
          env.progress($sformatf(
                       "%s %0d cycles before the last beat of pilot symbol 1 of slot %0d",
                       soft_reset ? "soft reset" : "whole-slot abort",
                       ahead,
                       target.slot
                       ));
          if (!soft_reset) begin
            env.axil.wr(REG_ABORT, 32'h100 | target.slot);
          end else begin
            env.axil.wr(REG_CTRL, 32'h3);
            do begin
              env.axil.rd(REG_CTRL, ctrl);
              polls++;
            end while (ctrl[1] && polls < 5000);
            if (ctrl[1]) tb_error("soft reset did not complete");
            env.model.forget_previous();
          end
        end
      join_none
    end
    env.progress(
        $sformatf(
        "%0d flushed copies of slot %0d, each followed by a clean copy", lead.size(), first.slot));
    run_serial(order, ok);
    if (!ok) return;
    env.run_planned();
    finish_checks();
    for (int i = 2; i < order.size(); i += 2) env.compare_twins(first, order[i]);
  endtask

  // ----------------------------------------------------------------------
  // Deadline flush against the last segment record of a pass
  // ----------------------------------------------------------------------

  // One slot a DEADLINE value from first to last. Only pilot symbols 1 and 13
  // are sent, so symbol 13 settles eleven missing data symbols.
  task test_deadline_sweep(int unsigned deadline_first, int unsigned deadline_last);
    bit ok;
    tb_slot order[$];
    env.symbol_period = period_for(3);
    env.late_margin   = period_for(3) / 4;
    env.deadline      = deadline_first;
    env.hard_reset();
    env.configure();
    release_margin = 20000;
    for (int unsigned d = deadline_first; d <= deadline_last; d++) begin
      tb_slot slot = env.gen.empty_slot((2 * order.size()) % 256, 3, 14'b10_0000_0000_0010);
      void'(env.gen.add_user(slot, 0, 3, 0, 0, 2, '{0, 2, 0, 0}, 4'b0000, RX_MMSE));
      slot.noise_sigma = 0.0;
      for (int s = 0; s < 13; s++) if (s != 1) slot.sym_fault[s] = SYMF_MISSING;
      env.prepare(slot);
      require_accepted(slot);
      slot_deadline[slot.slot] = d;
      expect_record(REC_SYM_MISSING, slot.slot, 0);
      expect_record(REC_COUNT_SYMBOL, slot.slot, 0, 12 * slot.num_sc() * TCE_CFG.num_antennas);
      expect_record(REC_DEADLINE, slot.slot, 0, 1);
      expect_settle(REC_DEADLINE, slot.slot, 2, 13, d + 5);
      mark_flushed(slot);
      order.push_back(slot);
    end
    env.progress($sformatf(
                 "%0d slots with DEADLINE %0d to %0d", order.size(), deadline_first, deadline_last
                 ));
    run_serial(order, ok);
    if (!ok) return;
    env.run_planned();
    finish_checks();
  endtask

  // ----------------------------------------------------------------------
  // Contexts of jobs loaded with REPORT_CTRL set
  // ----------------------------------------------------------------------

  // One job with reports enabled and a report address of zero, in one of
  // five cases: a to c end on the slot's own work or the deadline flush,
  // d and e on a whole-slot abort and a soft reset at symbol 6
  task test_report_release(string which);
    bit ok;
    tb_slot slot;
    tb_slot order[$];
    tb_user user;
    logic [13:0] mask;
    int unsigned first_sym = 0;
    int unsigned last_sym = 13;
    case (which)
      "a": begin
        mask = 14'b00_1100_0000_0010;
        first_sym = 5;
        last_sym = 12;
      end
      "b": begin
        mask = 14'b10_0100_0000_0010;
        last_sym = 11;
      end
      "c": mask = 14'b00_0000_0001_0000;
      default: mask = 14'b01_0010_0000_0010;
    endcase
    env.symbol_period = period_for(3) * 3;
    env.late_margin   = period_for(3) / 2;
    env.deadline      = 3000;
    env.hard_reset();
    env.configure();
    env.axil.wr(REG_REPORT_CTRL, 32'h1);

    slot = env.gen.empty_slot(env.next_slot, 3, mask);
    user = env.gen.add_user(slot, 0, 3, 0, 0, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE);
    user.sym_first   = first_sym;
    user.sym_last    = last_sym;
    user.report_addr = '0;
    slot.noise_sigma = 0.0;
    if (which == "c") slot.sym_fault[4] = SYMF_MISSING;
    env.prepare(slot);
    require_accepted(slot);
    env.progress($sformatf(
                 "case %s: pilots %b, user symbols %0d to %0d", which, mask, first_sym, last_sym));

    // The deadline flush may end a slot whose passes have all run
    allow_record(REC_DEADLINE, slot.slot, 0);
    mark_flushed(slot);
    case (which)
      "c": expect_pilot_lost(slot, 4, REC_SYM_MISSING);
      "d": begin
        expect_record(REC_SW_ABORT_SLOT, slot.slot, 0, 1);
        env.user_disturbed[env.key(slot.slot, 0)] = 1'b1;
      end
      "e": env.user_disturbed[env.key(slot.slot, 0)] = 1'b1;
      default: ;
    endcase

    // Flush the slot while symbol 6 arrives
    if (which == "d" || which == "e") begin
      fork
        begin
          logic [31:0] ctrl;
          logic [31:0] status;
          logic [31:0] irq_status;
          int polls = 0;
          while (!env.iq.tick_cycle.exists(slot.slot)) @(posedge vif.clk);
          wait_cycle(symbol_start(slot, 6) + 40);
          if (which == "d") begin
            env.progress($sformatf("whole-slot abort of slot %0d in symbol 6", slot.slot));
            env.axil.wr(REG_ABORT, 32'h100 | slot.slot);
          end else begin
            env.progress($sformatf("soft reset in symbol 6 of slot %0d", slot.slot));
            env.axil.wr(REG_CTRL, 32'h3);
            do begin
              repeat (20) @(posedge vif.clk);
              env.axil.rd(REG_CTRL, ctrl);
              polls++;
            end while (ctrl[1] && polls < 500);
            env.axil.rd(REG_STATUS, status);
            env.axil.rd(REG_IRQ_STATUS, irq_status);
            env.progress(
                $sformatf(
                "after the soft reset: CTRL %h, STATUS %h, IRQ_STATUS %h", ctrl, status, irq_status
                ));
            if (ctrl[1]) tb_error("CTRL bit 1 still set 10,000 cycles after the soft reset");
            if (status[4]) tb_error("STATUS bit 4 still set after the soft reset");
            if (!irq_status[IRQ_SOFT_RESET])
              tb_error("IRQ_STATUS bit 6 not set after the soft reset");
            env.model.forget_previous();
          end
        end
      join_none
    end

    order.push_back(slot);
    run_serial(order, ok);
    if (!ok) return;
    env.run_planned();
    finish_checks();
  endtask

  // ----------------------------------------------------------------------
  // A job for a slot that has already passed
  // ----------------------------------------------------------------------

  // Twelve ticks take the timer to slot 11, then a job for slot 6 loads
  task test_job_passed();
    tb_slot slot;
    logic [31:0] status;
    logic [31:0] job_status;
    int waited = 0;
    setup(2);
    for (int t = 0; t < 12; t++) env.iq.schedule_tick(vif.cycle + 100 + 40 * t);
    while (!env.iq.idle()) @(posedge vif.clk);
    env.progress("twelve ticks sent, the timer is in slot 11");

    slot = env.gen.empty_slot(6, 2, 14'b00_0000_0000_0100);
    void'(env.gen.add_user(slot, 0, 2, 0, 0, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE));
    env.prepare(slot);
    env.push_doorbell(slot);
    do begin
      repeat (20) @(posedge vif.clk);
      env.axil.rd(REG_JOB_STATUS, job_status);
      waited++;
    end while (!job_status[8] && waited < 200);
    env.axil.rd(REG_STATUS, status);
    env.progress($sformatf(
                 "job for slot 6 pushed in slot 11: JOB_STATUS %h, STATUS %h", job_status, status));
    if (!job_status[8] || job_status[7:0] != 8'd6) tb_error("job for slot 6 not accepted");
    expect_record(REC_JOB_LATE, 6, 0);

    // Two more ticks, then the context must be free
    env.iq.schedule_tick(vif.cycle + 40);
    env.iq.schedule_tick(vif.cycle + 80);
    while (!env.iq.idle()) @(posedge vif.clk);
    repeat (300) @(posedge vif.clk);
    env.axil.rd(REG_STATUS, status);
    env.rec_mon.service();
    env.progress($sformatf("300 cycles after the second tick: STATUS %h", status));
    if (status[1:0] != 2'b00)
      tb_error($sformatf("context of the job for slot 6 still valid, STATUS %h", status));
    repeat (200) @(posedge vif.clk);
    env.rec_mon.service();
    check_records();
    report_record_latency();
  endtask

  // ----------------------------------------------------------------------
  // Multi-port comb groups with fewer than four pilots
  // ----------------------------------------------------------------------

  // Three jobs of one slot each: a two-port user with three pilots, a
  // two-port user with one pilot, and two one-port users of one comb group
  // with two pilots
  task test_group_few_pilots();
    bit ok;
    tb_slot order[$];
    env.symbol_period = period_for(2) * 3;
    env.late_margin   = period_for(2) / 2;
    env.deadline      = 3000;
    env.hard_reset();
    env.configure();
    for (int i = 0; i < 3; i++) begin
      tb_slot slot = env.gen.empty_slot(2 * i, 2, 14'b00_0001_0000_0100);
      case (i)
        0: void'(env.gen.add_user(slot, 0, 1, 1, 0, 2, '{0, 4, 0, 0}, 4'b0000, RX_MMSE));
        1: void'(env.gen.add_user(slot, 1, 1, 2, 3, 2, '{0, 4, 0, 0}, 4'b0000, RX_MMSE));
        default: begin
          void'(env.gen.add_user(slot, 0, 1, 2, 0, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE));
          void'(env.gen.add_user(slot, 0, 1, 2, 0, 1, '{4, 0, 0, 0}, 4'b0000, RX_MMSE));
        end
      endcase
      slot.noise_sigma = 0.0;
      env.prepare(slot);
      show_users(slot);
      order.push_back(slot);
    end
    run_serial(order, ok);
    if (!ok) return;
    env.run_planned();
    finish_checks();
  endtask

  // ----------------------------------------------------------------------
  // Ring full under DFT smoothing of a four-port group
  // ----------------------------------------------------------------------

  // Pilots {10, 11, 12, 13} and then {0, 1, 2, 3} back to back, so that a
  // symbol of the second slot finds no ring slot and the first is flushed
  task test_ring_full_smoothing();
    tb_slot slots[2];
    logic [13:0] masks[2] = '{14'b11_1100_0000_0000, 14'b00_0000_0000_1111};
    env.symbol_period = 392;
    env.late_margin   = 98;
    env.hard_reset();
    env.configure();
    foreach (slots[i]) begin
      tb_user user;
      slots[i] = env.gen.empty_slot(env.next_slot, 16, masks[i]);
      user = env.gen.add_user(slots[i], 0, 16, 0, 0, 4, '{0, 2, 4, 6}, 4'b0000, RX_MMSE);
      user.est_policy = EST_DFT;
      slots[i].noise_sigma = 0.002;
      env.prepare(slots[i]);
      require_accepted(slots[i]);
      env.plan(slots[i]);
    end

    // Allow the flush of the first slot and the symbol lost in the second
    foreach (slots[i]) begin
      allow_record(REC_RING_FULL, slots[i].slot, 0);
      allow_record(REC_COUNT_SYMBOL, slots[i].slot, 0);
      env.user_disturbed[env.key(slots[i].slot, 0)] = 1'b1;
    end
    mark_flushed(slots[0]);
    check_latency = 1'b0;
    env.run_planned();
    finish_checks();
    if (env.rec_mon.count_code(REC_RING_FULL) == 0) tb_error("no REC_RING_FULL record");
  endtask

  // Pairs of slots with pilots {10, 11, 12, 13} and then {0, 1, 2, 3}, one
  // four-port user on every PRB of a 24-PRB carrier under DFT smoothing, and
  // a whole-slot abort of the first slot of each pair at a random point of
  // the second. A slot without a job follows each pair.
  task test_abort_smoothing(int unsigned pairs);
    logic [13:0] masks[2] = '{14'b11_1100_0000_0000, 14'b00_0000_0000_1111};
    setup(24);
    for (int unsigned n = 0; n < pairs; n++) begin
      tb_slot slots[2];
      foreach (slots[i]) begin
        tb_user user;
        slots[i] = env.gen.empty_slot(env.next_slot, 24, masks[i]);
        user = env.gen.add_user(slots[i], 0, 24, 0, 0, 4, '{0, 2, 4, 6}, 4'b0000, RX_MMSE);
        user.est_policy = EST_DFT;
        slots[i].noise_sigma = 0.002;
        env.prepare(slots[i]);
        require_accepted(slots[i]);
        env.plan(slots[i]);
      end
      expect_record(REC_SW_ABORT_SLOT, slots[0].slot, 0, 1);
      mark_flushed(slots[0]);
      env.user_disturbed[env.key(slots[0].slot, 0)] = 1'b1;

      // Abort the first slot somewhere in the second
      fork
        automatic tb_slot target = slots[0];
        automatic
        longint unsigned
        at = symbol_start(
            slots[1], 0
        ) + longint'(env.rng.range(
            0, 14 * int'(env.symbol_period) - 1
        ));
        begin
          wait_cycle(at);
          env.progress($sformatf(
                       "whole-slot abort of slot %0d at cycle %0d of slot %0d",
                       target.slot,
                       at - symbol_start(
                           target, 14
                       ),
                       target.slot + 1
                       ));
          env.axil.wr(REG_ABORT, 32'h100 | target.slot);
        end
      join_none

      // Leave a slot without a job, so that the ring drains before the next pair
      env.iq.schedule_tick(env.next_tick);
      env.next_tick += longint'(SYMS_PER_SLOT * env.symbol_period);
      env.next_slot = (env.next_slot + 1) % 256;
    end
    env.run_planned();
    finish_checks();
  endtask

  // ----------------------------------------------------------------------
  // First pilot symbol lost in the first job after reset
  // ----------------------------------------------------------------------

  // A four-layer user whose first pilot symbol is missing, so its second
  // pass has no earlier pass of the job to start the residual sums
  task test_first_pilot_lost_stats();
    tb_slot slot;
    tb_user user;
    env.symbol_period = period_for(3) * 3;
    env.late_margin   = period_for(3) / 2;
    env.hard_reset();
    env.configure();
    slot = env.gen.empty_slot(env.next_slot, 3, 14'b00_0100_0000_1000);
    user = env.gen.add_user(slot, 0, 3, 1, 3, 4, '{0, 2, 4, 6}, 4'b0000, RX_MMSE);
    user.sym_first = 2;
    user.sym_last = 10;
    slot.noise_sigma = 0.002;
    slot.sym_fault[3] = SYMF_MISSING;
    env.prepare(slot);
    require_accepted(slot);
    env.plan(slot);
    expect_pilot_lost(slot, 3, REC_SYM_MISSING);
    env.run_planned();
    finish_checks();
    if (env.rec_mon.count_code(REC_FALLBACK, slot.slot) != 0)
      tb_error(
          $sformatf(
          "REC_FALLBACK written for slot %0d, whose only user was aborted at symbol 3", slot.slot));
  endtask

  // ----------------------------------------------------------------------
  // Failed bank load
  // ----------------------------------------------------------------------

  // Every attempt of one burst in the first 864 beats of the image fails
  // with RETRY_LIMIT 1. Bursts of the first half already queued may still be
  // read, but none of the loader's second request (beats 864 and up).
  task test_bank_load_stop();
    tb_est_suite more = new(this);
    logic [31:0] status;
    logic [31:0] errors;
    logic [31:0] irq_status;
    addr_t second_half = BANK_IMAGE_BASE + addr_t'(864 * 16);
    int later = 0;
    int upper = 0;
    setup(32);
    env.axil.wr(REG_RETRY_LIMIT, 32'h1);
    more.image = tb_est::design_image(0.0, 1.0);
    env.mem.add_fault(BANK_IMAGE_BASE + 40'h1000, BANK_IMAGE_BASE + 40'h10FF, 1'b1, 1'b0,
                      AXI_RESP_SLVERR, -1, 0, DMA_RD_BANK);
    env.progress("SLVERR on every attempt of the bank burst at image beat 256, RETRY_LIMIT 1");
    more.load_banks(1'b0, status);
    repeat (4000) @(posedge vif.clk);
    env.axil.rd(REG_CNT_DMA_ERR, errors);
    env.axil.rd(REG_IRQ_STATUS, irq_status);
    expect_record(REC_BANK_ERROR, 0, 0, 1);
    if (errors < 1) tb_error("CNT_DMA_ERR not incremented by the failed load");
    if (!irq_status[IRQ_DMA_ERROR]) tb_error("IRQ_STATUS bit 7 not set after the failed load");

    // Count the image reads issued after the failing response
    foreach (env.mem.ar_log[i]) begin
      if (env.mem.ar_log[i].id != AXI_ID_W'(DMA_RD_BANK)) continue;
      if (env.mem.ar_log_cycle[i] <= env.mem.last_read_error) continue;
      later++;
      if (env.mem.ar_log[i].addr >= second_half) upper++;
    end
    env.progress($sformatf(
                 "CNT_DMA_ERR %0d, IRQ_STATUS %h, %0d bank bursts after the failure, %0d of them in image beats 864 and up",
                 errors,
                 irq_status,
                 later,
                 upper
                 ));
    if (upper != 0)
      tb_error($sformatf(
               "%0d bank bursts of image beats 864 and up read after the load failed", upper));
    env.rec_mon.service();
    check_records();
    report_record_latency();
  endtask

  // ----------------------------------------------------------------------
  // Noiseless EVM of two solver cases
  // ----------------------------------------------------------------------

  // EVM of every accepted user against the symbols sent, from the beats seen
  // and from the model's lanes, by slot and user
  function void measure_user_evm(ref real evm[int], ref real model_evm[int]);
    tb_eq_beat_t observed[int][$];
    foreach (env.sink.beats[i]) begin
      tb_eq_beat_t beat = env.sink.beats[i];
      observed[env.key(beat.user.slot, beat.id)].push_back(beat);
    end
    foreach (env.predicted[k]) begin
      real error = 0.0;
      real model_error = 0.0;
      real power = 0.0;
      if (!observed.exists(k)) continue;
      for (int b = 0; b < env.predicted[k].size() && b < observed[k].size(); b++) begin
        for (int lane = 0; lane < int'(env.predicted[k][b].lanes); lane++) begin
          cplx16_t raw = observed[k][b].data[32*lane+:32];
          cplx16_t exact = env.predicted[k][b].exact[lane];
          cplx_t   value = c_make(real'(raw.re) / 8192.0, real'(raw.im) / 8192.0);
          cplx_t   model_value = c_make(real'(exact.re) / 8192.0, real'(exact.im) / 8192.0);
          error += c_abs2(c_sub(value, env.predicted[k][b].ideal[lane]));
          model_error += c_abs2(c_sub(model_value, env.predicted[k][b].ideal[lane]));
          power += c_abs2(env.predicted[k][b].ideal[lane]);
        end
      end
      evm[k] = to_db(error / power);
      model_evm[k] = to_db(model_error / power);
    end
  endfunction

  // Print the EVM of every user and hold one user or all to the limit
  function void check_user_evm(real limit_db, int only_user = -1);
    real evm[int];
    real model_evm[int];
    measure_user_evm(evm, model_evm);
    foreach (evm[k]) begin
      env.progress(
          $sformatf(
          "slot %0d user %0d: EVM %0.2f dB, model %0.2f dB", k / 16, k % 16, evm[k], model_evm[k]));
      if (evm[k] > limit_db && (only_user < 0 || k % 16 == only_user))
        tb_error($sformatf(
                 "slot %0d user %0d: EVM %0.2f dB, above %0.1f dB", k / 16, k % 16, evm[k], limit_db
                 ));
    end
  endfunction

  // MMSE-IRC with PRB 2 a segment of its own, one pilot RE of each user
  task test_evm_irc_zero_cov();
    tb_slot slot;
    setup(5);
    slot = env.gen.empty_slot(env.next_slot, 5, 14'b10_0001_0000_0100);
    void'(env.gen.add_user(slot, 2, 2, 2, 6, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE_IRC));
    void'(env.gen.add_user(slot, 0, 3, 2, 7, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE_IRC));
    slot.noise_sigma = 0.0;
    slot.qam_bits    = 8;
    env.prepare(slot);
    require_accepted(slot);
    show_users(slot);
    env.plan(slot);
    env.run_planned();
    finish_checks();
    check_user_evm(-40.0);
    env.progress(
        $sformatf(
        "%0d IRC solves from an all-zero covariance without fallback", env.chain.zero_cov_solves));
    if (env.chain.zero_cov_solves == 0)
      tb_error("no segment was solved from an all-zero IRC covariance");
  endtask

  // A strong user with channel 0.1 v, v_a = exp(j 2 pi 0.37 a), beside a
  // user 30 dB or 40 dB weaker whose channel has correlation 0.99 with v
  task test_evm_weak_user(int checked_user = 0);
    real weak_db[2] = '{30.0, 40.0};
    setup(4);
    foreach (weak_db[i]) begin
      tb_slot slot = env.gen.empty_slot(env.next_slot, 4, 14'b00_0000_0001_0010);
      tb_user strong_user = env.gen.add_user(slot, 0, 4, 0, 0, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE);
      tb_user weak_user = env.gen.add_user(slot, 0, 4, 0, 1, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE);
      cplx_t other[MAX_ANT];
      cplx_t projection = c_make(0.0, 0.0);
      real norm = 0.0;
      real scale = 0.1 * $pow(10.0, -weak_db[i] / 20.0);

      // Draw a direction orthogonal to v of the same norm
      for (int a = 0; a < int'(MAX_ANT); a++) begin
        strong_user.taps[0].gain[0][a] = c_scale(c_expj(2.0 * TB_PI * 0.37 * real'(a)), 0.1);
        other[a] = env.gen.gauss_cplx(1.0);
      end
      for (int a = 0; a < int'(MAX_ANT); a++) begin
        projection =
            c_add(projection, c_mul(c_conj(c_expj(2.0 * TB_PI * 0.37 * real'(a))), other[a]));
      end
      projection = c_scale(projection, 1.0 / real'(MAX_ANT));
      for (int a = 0; a < int'(MAX_ANT); a++) begin
        other[a] = c_sub(other[a], c_mul(projection, c_expj(2.0 * TB_PI * 0.37 * real'(a))));
        norm += c_abs2(other[a]);
      end
      norm = $sqrt(norm / real'(MAX_ANT));
      for (int a = 0; a < int'(MAX_ANT); a++) begin
        cplx_t along = c_scale(c_expj(2.0 * TB_PI * 0.37 * real'(a)), 0.99);
        cplx_t across = c_scale(other[a], $sqrt(1.0 - 0.99 * 0.99) / norm);
        weak_user.taps[0].gain[0][a] = c_scale(c_add(along, across), scale);
      end
      slot.noise_sigma = 0.0;
      slot.qam_bits    = 8;
      env.prepare(slot);
      require_accepted(slot);
      env.plan(slot);
      env.progress($sformatf(
                   "slot %0d: weak user %0.0f dB below the strong one", slot.slot, weak_db[i]));
    end
    env.run_planned();
    finish_checks();
    check_user_evm(-40.0, checked_user);

    // Require weight exponents that differ between the two layers
    env.progress($sformatf("widest gap between layer weight exponents %0d", env.chain.widest_exp_gap
                 ));
    if (env.chain.widest_exp_gap < 4)
      tb_error($sformatf("layer weight exponents differ by at most %0d", env.chain.widest_exp_gap));
  endtask

  // ----------------------------------------------------------------------
  // Noiseless IRC with a covariance of input rounding only
  // ----------------------------------------------------------------------

  // Redraw every pilot at a random phase and rebuild the samples and the job.
  // QPSK pilots leave residuals that round to exactly zero, which hides the
  // rounding cases.
  function void draw_phase_pilots(tb_slot slot);
    foreach (slot.users[u]) begin
      foreach (slot.users[u].pilots[p, k]) begin
        real phase = 2.0 * TB_PI * env.rng.uniform();
        slot.users[u].pilots[p][k].re = 16'(int'(32767.0 * $cos(phase)));
        slot.users[u].pilots[p][k].im = 16'(int'(32767.0 * $sin(phase)));
      end
    end
    env.gen.synthesize(slot);
    env.write_job(slot);
  endfunction

  // Three one-layer users at comb 8 on a 5-PRB carrier with pilots {0}. Users 0
  // and 2 share PRB 1, so the covariance of that segment holds only the rounding
  // of its three pilot REs. The received level is the channel times a unit-power
  // symbol (slot amplitude 1.0), because the channels are given at full scale.
  // The outcome depends on the pilot and data values, so every slot draws its
  // own, with constant-modulus pilots at random phases, and a gap after each
  // slot lets the next job load before its tick.
  task test_evm_rounding_cov(int unsigned rx_mode, bit along_v);
    int unsigned slots = 8;
    cplx_t given[3][2] = '{
        '{c_make(-0.007908, 0.092689), c_make(-0.113168, 0.043691)},
        '{c_make(0.114026, -0.084961), c_make(-0.061857, 0.032295)},
        '{c_make(0.072605, -0.011663), c_make(0.035828, 0.083992)}
    };
    void'($value$plusargs("slots=%d", slots));
    setup(5);
    env.slot_gap = 6000;
    env.progress($sformatf(
                 "receiver %0d, channels %s, %0d slots",
                 rx_mode,
                 along_v ? "along v and w" : "as given",
                 slots
                 ));
    for (int i = 0; i < int'(slots); i++) begin
      tb_slot slot = env.gen.empty_slot(env.next_slot, 5, 14'b00_0000_0000_0001);
      tb_user users[3];
      cplx_t  inner = c_make(0.0, 0.0);
      real    norm0 = 0.0;
      real    norm2 = 0.0;
      users[0] = env.gen.add_user(slot, 0, 2, 2, 7, 1, '{0, 0, 0, 0}, 4'b0000, rx_mode);
      users[1] = env.gen.add_user(slot, 3, 2, 2, 2, 1, '{0, 0, 0, 0}, 4'b0000, rx_mode);
      users[2] = env.gen.add_user(slot, 1, 2, 2, 3, 1, '{0, 0, 0, 0}, 4'b0000, rx_mode);

      // Set the channels of antennas 0 and 1, or the pair along v and w
      for (int a = 0; a < int'(MAX_ANT); a++) begin
        cplx_t v = c_scale(c_expj(2.0 * TB_PI * 0.37 * real'(a)), 0.1);
        cplx_t w = (a % 2 == 0) ? v : c_scale(v, -1.0);
        if (along_v) begin
          users[0].taps[0].gain[0][a] = v;
          users[1].taps[0].gain[0][a] = c_scale(users[1].taps[0].gain[0][a], 0.1 / $sqrt(2.0));
          users[2].taps[0].gain[0][a] = c_add(c_scale(v, 0.995), c_scale(w, 0.0999));
        end else begin
          foreach (users[u]) users[u].taps[0].gain[0][a] = (a < 2) ? given[u][a] : c_make(0.0, 0.0);
        end
        inner =
            c_add(inner, c_mul(c_conj(users[0].taps[0].gain[0][a]), users[2].taps[0].gain[0][a]));
        norm0 += c_abs2(users[0].taps[0].gain[0][a]);
        norm2 += c_abs2(users[2].taps[0].gain[0][a]);
      end
      slot.amplitude   = 1.0;
      slot.noise_sigma = 0.0;
      slot.qam_bits    = 8;
      env.prepare(slot);
      require_accepted(slot);
      if (i == 0) show_users(slot);

      draw_phase_pilots(slot);
      env.plan(slot);
      env.progress($sformatf(
                   "slot %0d: channel correlation of users 0 and 2 %0.4f",
                   slot.slot,
                   $sqrt(
                       c_abs2(inner) / (norm0 * norm2)
                   )
                   ));
    end
    env.run_planned();
    finish_checks();
    check_user_evm(-40.0);
    env.progress($sformatf("%0d IRC solves from an all-zero covariance", env.chain.zero_cov_solves
                 ));
  endtask

  // ----------------------------------------------------------------------
  // Noiseless EVM of two nearly collinear users
  // ----------------------------------------------------------------------

  // Two one-layer users on every PRB of a 4-PRB carrier at comb 2, offsets 0
  // and 1, pilots {2, 9}. User 0 is on 0.2 v and user 1 on
  // 0.2 (c v + sqrt(1 - c^2) w), with v_a = exp(j 2 pi 0.37 a) and
  // w_a = (-1)^a v_a, so the two channels have correlation c on any even
  // number of antennas.
  function tb_slot collinear_slot(real correlation, int unsigned rx_mode);
    tb_slot slot = env.gen.empty_slot(env.next_slot, 4, 14'b00_0010_0000_0100);
    tb_user users[2];
    users[0] = env.gen.add_user(slot, 0, 4, 0, 0, 1, '{0, 0, 0, 0}, 4'b0000, rx_mode);
    users[1] = env.gen.add_user(slot, 0, 4, 0, 1, 1, '{0, 0, 0, 0}, 4'b0000, rx_mode);
    for (int a = 0; a < int'(MAX_ANT); a++) begin
      cplx_t v = c_expj(2.0 * TB_PI * 0.37 * real'(a));
      cplx_t w = (a % 2 == 0) ? v : c_scale(v, -1.0);
      users[0].taps[0].gain[0][a] = c_scale(v, 0.2);
      users[1].taps[0].gain[0][a] = c_scale(
          c_add(c_scale(v, correlation), c_scale(w, $sqrt(1.0 - correlation * correlation))), 0.2);
    end
    slot.amplitude   = 1.0;
    slot.noise_sigma = 0.0;
    slot.qam_bits    = 8;
    env.prepare(slot);
    require_accepted(slot);
    draw_phase_pilots(slot);
    return slot;
  endfunction

  // Correlation of the two users' channels over the antennas in use
  function real channel_correlation(tb_slot slot);
    cplx_t inner = c_make(0.0, 0.0);
    real   norm0 = 0.0;
    real   norm1 = 0.0;
    for (int a = 0; a < int'(TCE_CFG.num_antennas); a++) begin
      cplx_t h0 = slot.users[0].taps[0].gain[0][a];
      cplx_t h1 = slot.users[1].taps[0].gain[0][a];
      inner = c_add(inner, c_mul(c_conj(h0), h1));
      norm0 += c_abs2(h0);
      norm1 += c_abs2(h1);
    end
    return $sqrt(c_abs2(inner) / (norm0 * norm1));
  endfunction

  // EVM of each of the two users of a slot after a zero-forcing solve in double
  // precision from the true channels, applied to the same 16-bit input
  // samples. The rounding of the input is then the only error.
  function void exact_user_evm(tb_slot slot, ref real evm[int]);
    real    error[2] = '{0.0, 0.0};
    real    power[2] = '{0.0, 0.0};
    tb_user pair [2];
    int     low;
    int     high;
    pair[0] = slot.users[0];
    pair[1] = slot.users[1];
    low     = int'(pair[0].first_sc());
    high    = int'(pair[0].end_sc());
    for (int sym = 0; sym < int'(SYMS_PER_SLOT); sym++) begin
      if (slot.pilot_mask[sym]) continue;
      for (int sc = low; sc < high; sc++) begin
        cplx_t gram[2][2];
        cplx_t matched[2];
        real det;
        cplx_t solved[2];
        foreach (matched[i]) matched[i] = c_make(0.0, 0.0);
        foreach (gram[i, j]) gram[i][j] = c_make(0.0, 0.0);

        // Sum the Gram matrix and the matched filter outputs
        for (int a = 0; a < int'(TCE_CFG.num_antennas); a++) begin
          cplx_t y = c_from16(slot.rx[sym][sc*MAX_ANT+a]);
          cplx_t h[2];
          foreach (h[u]) h[u] = c_scale(pair[u].response(0, a, sc), slot.amplitude);
          foreach (matched[i]) matched[i] = c_add(matched[i], c_mul(c_conj(h[i]), y));
          foreach (gram[i, j]) gram[i][j] = c_add(gram[i][j], c_mul(c_conj(h[i]), h[j]));
        end

        // Invert the Hermitian 2x2 Gram matrix, whose determinant is real
        det = gram[0][0].re * gram[1][1].re - c_abs2(gram[0][1]);
        solved[0] = c_scale(
            c_sub(c_scale(matched[0], gram[1][1].re), c_mul(gram[0][1], matched[1])), 1.0 / det);
        solved[1] = c_scale(
            c_sub(c_scale(matched[1], gram[0][0].re), c_mul(gram[1][0], matched[0])), 1.0 / det);
        foreach (solved[u]) begin
          cplx_t sent = pair[u].data[sym][sc-low];
          error[u] += c_abs2(c_sub(solved[u], sent));
          power[u] += c_abs2(sent);
        end
      end
    end
    foreach (error[u]) evm[env.key(slot.slot, u)] = to_db(error[u] / power[u]);
  endfunction

  // One job for each correlation and receiver, the receivers of one
  // correlation on the same samples. SYMBOL_PERIOD, LATE_MARGIN, DEADLINE and
  // the estimator registers keep their reset values. Every user must reach
  // -40 dB wherever the exact solve reaches -60 dB, and no segment may fall
  // back.
  task test_evm_collinear(real correlations[$], int unsigned rx_modes[$]);
    tb_slot jobs           [$];
    real    correlation_of [int];
    real    evm            [int];
    real    model_evm      [int];
    real    exact_evm      [int];
    int     failures = 0;
    int     held_users = 0;
    env.hard_reset();
    env.configure();
    env.watchdog_limit = longint'(correlations.size() * rx_modes.size() + 3) * SYMS_PER_SLOT *
        env.symbol_period;

    // Plan one job a receiver, the later ones copies of the first
    foreach (correlations[i]) begin
      tb_slot first = collinear_slot(correlations[i], rx_modes[0]);
      if (i == 0) show_users(first);
      foreach (rx_modes[m]) begin
        tb_slot slot = first;
        if (m > 0) begin
          slot = twin_of(first);
          foreach (slot.users[u]) slot.users[u].rx_mode = rx_modes[m];
          env.prepare(slot, 1'b0);
          require_accepted(slot);
        end
        env.plan(slot);
        correlation_of[slot.slot] = correlations[i];
        jobs.push_back(slot);
        env.progress($sformatf(
                     "slot %0d: receiver %0d, channel correlation %0.4f",
                     slot.slot,
                     rx_modes[m],
                     channel_correlation(
                         slot
                     )
                     ));
      end
    end
    env.run_planned();
    finish_checks();

    // Measure the block and the exact solve
    measure_user_evm(evm, model_evm);
    foreach (jobs[j]) exact_user_evm(jobs[j], exact_evm);

    // Check for fallback records and flags
    foreach (jobs[j]) begin
      int flagged = 0;
      int records = env.rec_mon.count_code(REC_FALLBACK, jobs[j].slot);
      foreach (env.sink.beats[i]) begin
        if (env.sink.beats[i].user.slot == slot_t'(jobs[j].slot) && env.sink.beats[i].user.fallback)
          flagged++;
      end
      if (records != 0 || flagged != 0)
        tb_error($sformatf(
                 "slot %0d: %0d REC_FALLBACK records and %0d beats with the fallback flag",
                 jobs[j].slot,
                 records,
                 flagged
                 ));
    end

    // Print the table and apply the rule
    env.progress("correlation  receiver  user  EVM (dB)  model (dB)  exact solve (dB)  result");
    foreach (jobs[j]) begin
      foreach (jobs[j].users[u]) begin
        int    k = env.key(jobs[j].slot, u);
        bit    held = exact_evm[k] <= -60.0;
        bit    seen = evm.exists(k);
        string result = !held ? "not held" : (seen && evm[k] < -40.0) ? "pass" : "fail";
        env.progress($sformatf(
                     "%11.4f  %8s  %4d  %8.2f  %10.2f  %16.2f  %s",
                     correlation_of[jobs[j].slot],
                     (jobs[j].users[u].rx_mode == RX_MMSE_IRC) ? "IRC" : "MMSE",
                     u,
                     seen ? evm[k] : 0.0,
                     seen ? model_evm[k] : 0.0,
                     exact_evm[k],
                     result
                     ));
        if (held && !seen) tb_error($sformatf("slot %0d user %0d: no output", jobs[j].slot, u));
        if (held) held_users++;
        if (result == "fail") failures++;
      end
    end
    if (failures > 0)
      tb_error($sformatf("%0d users above -40 dB where the exact solve reaches -60 dB", failures));

    // Fail a run in which the rule held no user, because it then checked nothing
    if (held_users == 0) tb_error("no user's exact solve reaches -60 dB, so no EVM was held");
  endtask

  // ----------------------------------------------------------------------
  // Data symbols right after the job load
  // ----------------------------------------------------------------------

  // Shared PRBs with owners that differ from the earlier job of the context
  function tb_slot early_shared_slot(bit second);
    tb_slot slot = env.gen.empty_slot(env.next_slot, 4, 14'b00_0100_0000_1000);
    if (!second) begin
      void'(env.gen.add_user(slot, 1, 3, 1, 1, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE));
      void'(env.gen.add_user(slot, 0, 2, 2, 4, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE));
      void'(env.gen.add_user(slot, 3, 1, 2, 0, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE));
    end else begin
      void'(env.gen.add_user(slot, 0, 2, 1, 2, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE));
      void'(env.gen.add_user(slot, 1, 2, 1, 0, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE));
      void'(env.gen.add_user(slot, 3, 1, 2, 5, 1, '{0, 0, 0, 0}, 4'b0000, RX_MMSE));
    end
    slot.noise_sigma = 0.002;
    env.prepare(slot);
    return slot;
  endfunction

  // Records of a short data symbol 0 that keeps its first beats
  function void expect_short_first(tb_slot slot, int unsigned beats);
    int unsigned kept = beats / env.iq.groups;
    slot.sym_fault[0] = SYMF_SHORT;
    slot.fault_arg[0] = beats;
    expect_record(REC_SYM_SHORT, slot.slot, 0, 1);
    foreach (slot.users[u]) begin
      tb_user user = slot.users[u];
      int unsigned low = owned_low(slot, user);
      int unsigned high = user.end_sc();
      int unsigned boundary = (kept < low) ? low : (kept > high ? high : kept);
      if (eligible(user, 0) && high > boundary)
        expect_record(REC_COUNT_SYMBOL, slot.slot, u, (high - boundary) * TCE_CFG.num_antennas);
    end
  endfunction

  // Push a job, read STATUS back to back until a context newly shows loaded,
  // and start its slot in the next cycle with symbol 0 one cycle after the tick
  task start_when_loaded(tb_slot slot);
    logic [31:0] status;
    logic [1:0] known;
    longint unsigned pushed;
    longint unsigned tick;
    longint unsigned first_pilot = 0;
    longint unsigned last_pilot = 0;
    int reads = 0;
    env.axil.rd(REG_STATUS, status);
    known = status[3:2];
    env.push_doorbell(slot);
    pushed = vif.cycle;
    do begin
      env.axil.rd(REG_STATUS, status);
      known &= status[3:2];
      reads++;
    end while ((status[3:2] & ~known) == 2'b00 && reads < 4000);
    if ((status[3:2] & ~known) == 2'b00) begin
      tb_error($sformatf("job of slot %0d did not load", slot.slot));
      return;
    end
    tick = vif.cycle;
    foreach (env.mem.ar_log[i]) begin
      if (env.mem.ar_log[i].id != AXI_ID_W'(DMA_RD_PILOT) || env.mem.ar_log_cycle[i] <= pushed)
        continue;
      if (first_pilot == 0) first_pilot = env.mem.ar_log_cycle[i];
      last_pilot = env.mem.ar_log_cycle[i];
    end
    slot.has_job = 1'b1;
    env.slots.push_back(slot);
    env.iq.schedule_slot(slot, tick, env.symbol_period, 1);
    env.next_tick = tick + longint'(SYMS_PER_SLOT * env.symbol_period);
    env.next_slot = (slot.slot + 1) % 256;
    env.progress($sformatf(
                 "slot %0d: doorbell done at %0d, pilot reads issued at %0d to %0d, STATUS %h read at %0d, tick at %0d, symbol 0 from %0d",
                 slot.slot,
                 pushed,
                 first_pilot,
                 last_pilot,
                 status,
                 vif.cycle,
                 tick,
                 tick + 1
                 ));
  endtask

  task wait_input_done();
    while (!env.iq.idle()) begin
      repeat (50) @(posedge vif.clk);
      env.rec_mon.service();
    end
  endtask

  // Four jobs that alternate between the two contexts, each started as soon as
  // STATUS shows it loaded, with data symbols 0 to 2 ahead of the pilots {3, 10}.
  // The second and fourth start with a short symbol 0 of two subcarriers, and
  // the third is aborted after its symbol 0, so its flushed counts come from the
  // owners of the reloaded context.
  task test_eq_early_data();
    tb_slot order[4];
    setup(4);
    env.mem.read_latency_min = 1;
    env.mem.read_latency_max = 1;
    env.mem.ar_ready_percent = 100;
    env.mem.r_valid_percent  = 100;
    env.axil.max_skew        = 0;
    for (int i = 0; i < 4; i++) begin
      wait_input_done();
      if (i % 2 == 0 && i > 0) order[i] = early_shared_slot(1'b0);
      else if (i == 3) order[i] = early_shared_slot(1'b1);
      else order[i] = random_slot(4, env.rng.range(2, 4), 14'b00_0100_0000_1000);
      if (i % 2 == 1) expect_short_first(order[i], 2 * env.iq.groups);
      show_users(order[i]);
      start_when_loaded(order[i]);

      // Abort the third slot once its symbol 0 has been stored
      if (i == 2) begin
        wait_cycle(env.iq.tick_cycle[order[i].slot] + longint'(env.iq.expected_beats(order[i]
                   )) + 20);
        env.progress($sformatf("abort of slot %0d after its symbol 0", order[i].slot));
        env.axil.wr(REG_ABORT, 32'h100 | order[i].slot);
        expect_record(REC_SW_ABORT_SLOT, order[i].slot, 0, 1);
        mark_flushed(order[i]);
        foreach (order[i].users[u]) env.user_disturbed[env.key(order[i].slot, u)] = 1'b1;
      end
    end
    wait_input_done();
    env.run_planned();
    finish_checks();
  endtask

  task run_test(string test);
    case (test)
      "pilot_cut_next_job": test_pilot_cut("short");
      "pilot_open_next_job": test_pilot_cut("open");
      "pilot_late_next_job": test_pilot_cut("late");
      "pilot_group_next_job": test_pilot_cut("group");
      "abort_pilot_next_job": test_flush_pilot_cut(1'b0);
      "soft_reset_pilot_next_job": test_flush_pilot_cut(1'b1);
      "deadline_stats_finish": begin
        int unsigned first = 240;
        int unsigned last = 250;
        void'($value$plusargs("deadline_first=%d", first));
        void'($value$plusargs("deadline_last=%d", last));
        test_deadline_sweep(first, last);
      end
      "report_release_a": test_report_release("a");
      "report_release_b": test_report_release("b");
      "report_release_c": test_report_release("c");
      "report_release_d": test_report_release("d");
      "report_release_e": test_report_release("e");
      "job_passed": test_job_passed();
      "group_few_pilots": test_group_few_pilots();
      "ring_full_smoothing": test_ring_full_smoothing();
      "abort_smoothing": test_abort_smoothing(6);
      "first_pilot_lost_stats": test_first_pilot_lost_stats();
      "ecc_data_record": test_ecc(1'b0, 1'b1, 1'b1);
      "bank_load_stop": test_bank_load_stop();
      "evm_irc_zero_cov": test_evm_irc_zero_cov();
      "evm_weak_user": test_evm_weak_user();
      "evm_weak_user_weak": test_evm_weak_user(1);
      "evm_irc_rounding": test_evm_rounding_cov(RX_MMSE_IRC, 1'b0);
      "evm_mmse_rounding": test_evm_rounding_cov(RX_MMSE, 1'b0);
      "evm_irc_rounding_v": test_evm_rounding_cov(RX_MMSE_IRC, 1'b1);
      "evm_mmse_rounding_v": test_evm_rounding_cov(RX_MMSE, 1'b1);
      "evm_collinear": test_evm_collinear('{0.999}, '{RX_MMSE, RX_MMSE_IRC});
      "evm_collinear_sweep":
      test_evm_collinear('{0.995, 0.998, 0.999, 0.9995}, '{RX_MMSE, RX_MMSE_IRC});
      "evm_collinear_mmse": test_evm_collinear('{0.998, 0.999}, '{RX_MMSE});
      "eq_early_data": test_eq_early_data();
      default: super.run_test(test);
    endcase
  endtask
endclass
