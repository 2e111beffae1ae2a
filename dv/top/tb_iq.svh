// s_axis_iq driver and slot_tick generator

class tb_sym_job;
  tb_slot          slot;
  int unsigned     sym;
  int unsigned     slot_field;
  longint unsigned earliest;
  int unsigned     beats;
  int unsigned     sent;
  bit              open_end;
  int              misplaced   = -1;
endclass

class tb_iq_driver;
  virtual tce_tb_if vif;
  tb_rng            rng;
  int unsigned      groups;

  tb_sym_job        jobs                  [$];
  longint unsigned  ticks                 [$];
  int               gap_percent                = 0;
  bit               hold                       = 1'b0;

  // Statistics
  longint unsigned  beats_sent;
  longint unsigned  samples_sent;
  longint unsigned  stall_cycles;
  longint unsigned  last_beat_cycle[int];
  longint unsigned  first_beat_cycle[int];
  longint unsigned  sym_end_cycle[int];
  longint unsigned  misplaced_cycle[int];
  longint unsigned  tick_cycle[int];

  tb_sym_job        current;

  function new(virtual tce_tb_if vif, tb_rng rng);
    this.vif    = vif;
    this.rng    = rng;
    this.groups = (TCE_CFG.num_antennas > GROUP_ANT) ? 2 : 1;
  endfunction

  // Beats of a full symbol, from the samples synthesized for the slot
  function int unsigned expected_beats(tb_slot slot);
    return (slot.rx[0].size() / MAX_ANT) * groups;
  endfunction

  // Queue the symbols of a slot after the tick at cycle start
  function void schedule_slot(tb_slot slot, longint unsigned start, int unsigned period,
                              int unsigned offset = 8);
    ticks.push_back(start);
    tick_cycle[slot.slot] = start;
    for (int s = 0; s < int'(SYMS_PER_SLOT); s++) begin
      tb_sym_job   job;
      int unsigned count = expected_beats(slot);
      if (slot.sym_fault[s] == SYMF_MISSING) continue;
      if (slot.sym_fault[s] == SYMF_SHORT) count = slot.fault_arg[s];
      if (slot.sym_fault[s] == SYMF_LONG) count = count + slot.fault_arg[s];
      job            = new();
      job.slot       = slot;
      job.sym        = s;
      job.slot_field = slot.wrong_slot[s] ? (slot.slot + 1) % 256 : slot.slot;
      job.beats      = count;
      job.earliest   = start + longint'(s) * period + offset;
      job.open_end   = slot.open_end[s];
      if (slot.sym_fault[s] == SYMF_GROUP) job.misplaced = slot.fault_arg[s];
      if (slot.sym_fault[s] == SYMF_LATE) begin
        job.earliest = start + longint'(s + 1) * period + longint'(slot.fault_arg[s]);
      end
      jobs.push_back(job);
      if (slot.sym_fault[s] == SYMF_DUPLICATE) begin
        tb_sym_job copy = new();
        copy.slot       = slot;
        copy.sym        = s;
        copy.slot_field = job.slot_field;
        copy.beats      = expected_beats(slot);
        copy.earliest   = job.earliest;
        jobs.push_back(copy);
      end
    end
  endfunction

  // Add a lone tick with no symbols
  function void schedule_tick(longint unsigned start);
    ticks.push_back(start);
  endfunction

  function logic [127:0] beat_data(tb_sym_job job, int unsigned index);
    logic [127:0] data = '0;
    int unsigned expected = expected_beats(job.slot);
    int unsigned position = (index < expected) ? index : expected - 1 - (index % groups);
    int unsigned sc = position / groups;
    int unsigned g = position % groups;
    for (int lane = 0; lane < int'(GROUP_ANT); lane++) begin
      data[32*lane+:32] = job.slot.rx[job.sym][sc*MAX_ANT+g*GROUP_ANT+lane];
    end
    return data;
  endfunction

  function void flush();
    jobs.delete();
    ticks.delete();
    current = null;
  endfunction

  function bit idle();
    return jobs.size() == 0 && ticks.size() == 0 && current == null;
  endfunction

  task run();
    iq_tuser_t tuser;
    forever begin
      @(posedge vif.clk);

      // Account for the beat offered in the last cycle
      if (vif.iq_tvalid && current != null) begin
        if (vif.iq_tready) begin
          int key = int'(current.slot_field) * 16 + int'(current.sym);
          if (current.sent == 0) first_beat_cycle[key] = vif.cycle;
          if (int'(current.sent) == current.misplaced) misplaced_cycle[key] = vif.cycle;
          current.sent++;
          beats_sent++;
          samples_sent += groups == 2 ? GROUP_ANT : TCE_CFG.num_antennas;
          last_beat_cycle[key] = vif.cycle;
          if (current.sent == current.beats) begin
            sym_end_cycle[key] = vif.cycle;
            current = null;
          end
        end else if (vif.rst_n) begin
          stall_cycles++;
        end
      end

      // Strobe slot_tick
      if (ticks.size() > 0 && ticks[0] <= vif.cycle) begin
        vif.slot_tick <= 1'b1;
        void'(ticks.pop_front());
      end else begin
        vif.slot_tick <= 1'b0;
      end

      // Leave the port to a test that drives it by hand
      if (hold) continue;

      // Offer the next beat
      if (current == null && jobs.size() > 0 && jobs[0].earliest <= vif.cycle) begin
        current = jobs.pop_front();
      end
      if (current != null && (gap_percent == 0 || !rng.chance(
              gap_percent
          ) || vif.iq_tvalid && !vif.iq_tready)) begin
        tuser = '0;
        tuser.slot = slot_t'(current.slot_field);
        tuser.sym = sym_t'(current.sym);
        tuser.group = ((current.sent % groups) == 1) ^ (int'(current.sent) == current.misplaced);
        vif.iq_tvalid <= 1'b1;
        vif.iq_tdata  <= beat_data(current, current.sent);
        vif.iq_tuser  <= tuser;
        vif.iq_tlast  <= (current.sent == current.beats - 1) && !current.open_end;
      end else begin
        vif.iq_tvalid <= 1'b0;
        vif.iq_tlast  <= 1'b0;
      end
    end
  endtask
endclass
