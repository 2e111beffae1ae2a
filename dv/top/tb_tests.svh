// Top-level tests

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

function automatic int unsigned period_for(int unsigned carrier_prb);
  int unsigned beats = SC_PER_PRB * carrier_prb * ((TCE_CFG.num_antennas > GROUP_ANT) ? 2 : 1);
  return beats + beats / 4 + 64;
endfunction

task automatic setup(int unsigned carrier_prb);
  env.symbol_period = period_for(carrier_prb);
  env.late_margin   = env.symbol_period / 4;
  env.hard_reset();
  env.configure();
endtask

// Expect every record seen, and nothing else
task automatic check_records(string expected[$]);
  string seen[$];
  int found[string];
  foreach (env.rec_mon.records[i]) begin
    record_t rec = env.rec_mon.records[i].rec;
    string   tag = $sformatf("%s/%0d/%0d", rec.code.name(), rec.slot, rec.all_users ? 0 : rec.user);
    seen.push_back(tag);
    if (!found.exists(tag)) found[tag] = 0;
    found[tag]++;
  end
  foreach (expected[i]) begin
    if (!found.exists(expected[i]) || found[expected[i]] == 0)
      tb_error($sformatf("record %s missing", expected[i]));
    else found[expected[i]]--;
  end
  foreach (found[tag]) if (found[tag] > 0) tb_error($sformatf("unexpected record %s", tag));
endtask

function automatic void expect_rejects(ref string expected[$]);
  foreach (env.slots[i]) begin
    tb_slot slot = env.slots[i];
    if (!slot.has_job) continue;
    if (!slot.job_valid) begin
      expected.push_back($sformatf("REC_JOB_INVALID/%0d/0", slot.slot));
      continue;
    end
    foreach (slot.users[u]) begin
      if (u < int'(slot.num_users_field) && !slot.users[u].accepted) begin
        expected.push_back($sformatf("REC_USER_INVALID/%0d/%0d", slot.slot, u));
      end
    end
  end
endfunction

// Check that every input sample is accounted for
task automatic check_accounting();
  logic [31:0] idle;
  logic [31:0] dropped;
  longint unsigned pilots = 0;
  longint unsigned counted = 0;
  longint unsigned equalized = env.lanes_equalized * TCE_CFG.num_antennas;
  longint unsigned total;
  env.axil.rd(REG_CNT_IDLE, idle);
  env.axil.rd(REG_CNT_DROPPED, dropped);
  foreach (env.slots[i]) begin
    tb_slot slot = env.slots[i];
    counted += env.rec_mon.sum_counts(slot.slot);
    if (!slot.has_job || !slot.job_valid) continue;
    for (int s = 0; s < int'(SYMS_PER_SLOT); s++) begin
      if (!slot.pilot_mask[s] || slot.sym_fault[s] != SYMF_NONE) continue;
      foreach (slot.users[u]) begin
        if (slot.users[u].accepted && s >= int'(slot.users[u].sym_first) && s <= int'(slot.users[u].sym_last)) begin
          pilots += 12 * slot.users[u].prb_count * TCE_CFG.num_antennas;
        end
      end
    end
  end
  total = equalized + pilots + idle + dropped + counted;
  env.progress($sformatf(
               "samples in %0d: equalized %0d, pilots %0d, idle %0d, dropped %0d, count records %0d",
               env.iq.samples_sent,
               equalized,
               pilots,
               idle,
               dropped,
               counted
               ));
  if (total != env.iq.samples_sent) begin
    tb_error($sformatf("sample accounting: %0d accounted for, %0d sent", total, env.iq.samples_sent
             ));
  end
endtask

// Make, prepare and plan a slot of random users
function automatic tb_slot random_slot(int unsigned carrier_prb, int unsigned users,
                                       logic [13:0] mask, real noise = 0.002);
  tb_slot slot = env.gen.make_slot(env.next_slot, carrier_prb, users, mask);
  slot.noise_sigma = noise;
  env.prepare(slot);
  return slot;
endfunction

task automatic finish_checks(bit accounting = 1'b1);
  string expected[$];
  if (env.check_estimates) env.check_estimates_stream();
  env.check_outputs();
  expect_rejects(expected);
  check_records(expected);
  if (accounting) check_accounting();
  env.report_figures();
endtask

// ----------------------------------------------------------------------
// Clean traffic
// ----------------------------------------------------------------------
task automatic test_clean(int unsigned count, int unsigned carrier_prb);
  setup(carrier_prb);
  for (int i = 0; i < int'(count); i++) begin
    tb_slot slot = random_slot(
        carrier_prb, env.rng.range(1, 8), pilot_patterns[env.rng.range(0, 7)]
    );
    env.plan(slot);
    env.progress($sformatf(
                 "slot %0d: %0d users, pilots %b", slot.slot, slot.users.size(), slot.pilot_mask));
  end
  env.run_planned();
  finish_checks();
endtask

task automatic test_backpressure();
  env.sink.ready_percent = 60;
  env.sink.stall_every   = 3000;
  env.sink.stall_length  = 700;
  env.slot_gap           = 2000;
  test_clean(3, 24);
endtask

// Noiseless channel linear in frequency: every estimate on the line
task automatic test_linear();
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
  foreach (env.est_mon.seen[i]) begin
    chan_est_t got = env.est_mon.seen[i].est;
    foreach (env.slots[s]) begin
      tb_slot slot = env.slots[s];
      if (!slot.pilot_mask[got.sym] || got.user >= slot.users.size()) continue;
      for (int ant = 0; ant < int'(TCE_CFG.num_antennas); ant++) begin
        cplx_t truth = c_scale(
            slot.users[got.user].response(ant, got.sc), slot.amplitude * 32768.0
        );
        real err = $sqrt(c_abs2(c_sub(c_make(real'(got.h[ant].re), real'(got.h[ant].im)), truth)));
        if (err > worst) worst = err;
      end
      break;
    end
  end
  env.progress($sformatf("largest estimate error against the line %0.2f LSB", worst));
  if (worst > 4.0) tb_error("interpolation does not reproduce the linear channel");
  finish_checks();
endtask

// Offsets that leave subcarriers beyond the first and last pilots
task automatic test_comb_offset();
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
task automatic test_one_prb();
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
task automatic test_mse(int unsigned comb, int unsigned realizations);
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
  env.check_data         = 1'b0;
  setup(32);
  env.progress(
      $sformatf(
      "D=%0d, %0d slots of 16 users, 4 pilot symbols, %0d realizations", d, count, count * per_slot
      ));
  for (int i = 0; i < int'(count); i++) begin
    tb_slot slot = env.gen.make_slot(env.next_slot, 32, 16, 14'b00_1001_0010_0100 | 14'b1);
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
  finish_checks(1'b0);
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
task automatic test_evm(real max_offset);
  real evm;
  env.gen.force_modulation  = 8;
  env.gen.max_timing_offset = max_offset;
  env.check_data            = 1'b0;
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

// ----------------------------------------------------------------------
// Latency at full carrier
// ----------------------------------------------------------------------
task automatic test_latency(logic [13:0] mask);
  tb_slot slot;
  longint unsigned last_in;
  longint unsigned last_out = 0;
  env.check_data = 1'b0;
  env.symbol_period = 6552 * ((TCE_CFG.num_antennas > GROUP_ANT) ? 2 : 1) / 2 + 400;
  env.late_margin = 1000;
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

task automatic run_test(string test);
  int unsigned realizations = 2048;
  void'($value$plusargs("realizations=%d", realizations));
  case (test)
    "clean":        test_clean(2, 32);
    "back_to_back": test_clean(4, 24);
    "backpressure": test_backpressure();
    "linear":       test_linear();
    "comb_offset":  test_comb_offset();
    "one_prb":      test_one_prb();
    "mse_d2":       test_mse(0, realizations);
    "mse_d4":       test_mse(1, realizations);
    "mse_d8":       test_mse(2, realizations);
    "evm":          test_evm(0.0);
    "evm_timing":   test_evm(2.0e-6);
    "latency":      test_latency(14'b10_0000_0000_0111);
    default:        tb_error($sformatf("unknown test %s", test));
  endcase
endtask
