// Sounding report model and checker

// Expected report of one user
typedef struct {
  int unsigned  slot;
  int unsigned  user;
  addr_t        addr;
  logic [127:0] beats[$];
} tb_report_t;

class tb_report;
  tb_axi_mem   mem;
  tb_meas      meas;
  tb_est       est;
  tb_report_t  expected        [$];

  // Reports that the test expects to be dropped or cut, by slot and user
  bit          dropped[int];
  int unsigned checked_reports;
  int unsigned checked_beats;

  function new(tb_axi_mem mem, tb_meas meas, tb_est est);
    this.mem  = mem;
    this.meas = meas;
    this.est  = est;
  endfunction

  // Segment index of the context for every PRB that starts a segment
  function void segment_numbers(tb_slot slot, ref int number[int]);
    int next = 0;
    int open_start = -1;
    string previous = "";
    number.delete();
    for (int prb = 0; prb < int'(slot.carrier_prb); prb++) begin
      string list = "";
      foreach (slot.users[u]) begin
        tb_user user = slot.users[u];
        if (!user.accepted || prb < int'(user.prb_start) ||
            prb >= int'(user.prb_start + user.prb_count))
          continue;
        for (int p = 0; p < int'(user.layers); p++) list = {list, $sformatf("%0d.%0d ", u, p)};
      end
      if (list == "") begin
        open_start = -1;
      end else if (prb % 2 == 1 && open_start == prb - 1 && list == previous) begin
        open_start = -1;
      end else begin
        number[prb] = next;
        next++;
        open_start = prb;
      end
      previous = list;
    end
  endfunction

  // Build the report of one user from the model
  function void predict(tb_model model, tb_slot slot, tb_user user,
                        ref tb_weights_t weights[int][int]);
    tb_report_t report;
    int number[int];
    int symbols[$];
    logic [127:0] beat;
    segment_numbers(slot, number);
    for (int s = int'(user.sym_first); s <= int'(user.sym_last); s++)
    if (slot.pilot_mask[s]) symbols.push_back(s);
    report.slot = slot.slot;
    report.user = user.index;
    report.addr = {user.report_addr[ADDR_W-1:4], 4'h0};

    // Header
    beat = '0;
    beat[7:0] = 8'(slot.slot);
    beat[11:8] = 4'(user.index);
    beat[14:12] = 3'(user.layers);
    beat[15] = 1'b1;
    beat[18:16] = 3'(symbols.size());
    beat[40:32] = 9'(user.prb_start);
    beat[56:48] = 9'(user.prb_count);
    beat[95:64] = slot.job_id;
    report.beats.push_back(beat);

    // Timing
    beat = '0;
    beat[15:0] = 16'(user.phase_step[0]);
    beat[64] = 1'b1;
    report.beats.push_back(beat);

    // Measurements of each port and pilot symbol, unwritten beats left zero
    for (int j = 0; j < 4; j++) begin
      for (int q = 0; q < 4; q++) begin
        beat = '0;
        if (j < symbols.size() && q < int'(user.layers)) begin
          tb_meas_t value = meas.measure(model, slot, user, symbols[j]);
          beat[11:0] = 12'(value.port_snr[q]);
          beat[13:12] = 2'(value.port_snr_state[q]);
          beat[27:16] = 12'(value.port_delay[q]);
          beat[29:28] = 2'(value.port_ds_state[q]);
          beat[32] = 1'b1;
        end
        report.beats.push_back(beat);
      end
    end

    // Doppler and estimator of each pilot symbol
    for (int j = 0; j < 4; j++) begin
      beat = '0;
      if (j < symbols.size()) begin
        if (j > 0) begin
          bit rho_valid;
          beat[15:0] =
              16'(meas.doppler_rho(weights, symbols[j-1], symbols[j], user.layers, rho_valid));
          beat[19] = rho_valid;
        end
        if (est.report_choice) begin
          tb_choice_t choice = est.choose(model, slot, user, symbols[j]);
          beat[18:16] = 3'(choice.est);
          beat[22:20] = 3'(choice.reason);
          beat[23] = 1'b1;
        end
        beat[32] = 1'b1;
      end
      report.beats.push_back(beat);
    end

    // SINR entries, one per PRB and pilot symbol
    foreach (symbols[j]) begin
      for (int k = 0; k < int'(user.prb_count); k++) begin
        int prb = int'(user.prb_start) + k;
        int start = (prb % 2 == 1 && prb - 1 >= int'(user.prb_start)) ? prb - 1 : prb;
        tb_weights_t w = weights[start][symbols[j]];
        beat = '0;
        beat[15:0] = 16'(w.nv_mant[0]);
        beat[22:16] = 7'(w.nv_exp[0]);
        beat[23] = 1'b1;
        beat[103:96] = 8'(number[start]);
        beat[108] = w.fallback;
        beat[109] = 1'b1;
        report.beats.push_back(beat);
      end
    end
    expected.push_back(report);
  endfunction

  // Compare every expected report with memory, and every report write with a report
  function void check(bit enabled);
    bit covered[addr_t];
    foreach (expected[r]) begin
      tb_report_t report = expected[r];
      int key = int'(report.slot) * 16 + int'(report.user);
      foreach (report.beats[b]) covered[report.addr+addr_t'(16*b)] = 1'b1;
      if (dropped.exists(key)) begin
        if (mem.read_line(report.addr) != '0) begin
          tb_error($sformatf(
                   "slot %0d user %0d: dropped report has a header", report.slot, report.user));
        end
        continue;
      end
      if (!enabled) continue;
      checked_reports++;
      foreach (report.beats[b]) begin
        logic [127:0] got = mem.read_line(report.addr + addr_t'(16 * b));
        checked_beats++;
        if (got != report.beats[b]) begin
          tb_error($sformatf(
                   "slot %0d user %0d report beat %0d is %h, expected %h",
                   report.slot,
                   report.user,
                   b,
                   got,
                   report.beats[b]
                   ));
        end
      end
    end

    // Report writes land only inside expected reports, the header last
    foreach (mem.write_log[i]) begin
      tb_wr_beat_t beat = mem.write_log[i];
      if (beat.id != AXI_ID_W'(DMA_WR_REPORT)) continue;
      if (!enabled) tb_error($sformatf("report write at %h with reports disabled", beat.addr));
      else if (!covered.exists(beat.addr))
        tb_error($sformatf("report write at %h outside every report", beat.addr));
    end
    if (enabled) order_check();
  endfunction

  // The two header beats of a report are written after every other beat of it
  function void order_check();
    foreach (expected[r]) begin
      longint unsigned last_body = 0;
      longint unsigned first_header = 0;
      bit have_header = 1'b0;
      foreach (mem.write_log[i]) begin
        tb_wr_beat_t beat = mem.write_log[i];
        if (beat.id != AXI_ID_W'(DMA_WR_REPORT) || beat.addr < expected[r].addr ||
            beat.addr >= expected[r].addr + addr_t'(16 * expected[r].beats.size()))
          continue;
        if (beat.addr < expected[r].addr + 32) begin
          if (!have_header || beat.cycle < first_header) first_header = beat.cycle;
          have_header = 1'b1;
        end else if (beat.cycle > last_body) last_body = beat.cycle;
      end
      if (have_header && first_header < last_body) begin
        tb_error($sformatf(
                 "slot %0d user %0d: report header written at %0d before body beat at %0d",
                 expected[r].slot,
                 expected[r].user,
                 first_header,
                 last_body
                 ));
      end
    end
  endfunction

  // Report beats written and the longest report burst
  function void burst_figures(output int unsigned beats, output int unsigned longest);
    beats   = 0;
    longest = 0;
    foreach (mem.aw_log[i]) begin
      if (mem.aw_log[i].id != AXI_ID_W'(DMA_WR_REPORT)) continue;
      beats += mem.aw_log[i].beats;
      if (mem.aw_log[i].beats > int'(longest)) longest = mem.aw_log[i].beats;
    end
  endfunction
endclass
