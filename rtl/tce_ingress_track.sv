// Ingress symbol tracker
module tce_ingress_track
  import tce_pkg::*;
  import tce_ingress_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     beat_valid,
    input  logic        [       GROUP_ANT-1:0][31:0] beat_data,
    // The reserved TUSER bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  iq_tuser_t                                beat_user,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     beat_last,
    input  logic                                     tick,
    input  logic                                     timer_write,
    input  slot_t                                    timer_value,
    input  logic        [           CYC_W-1:0]       beat_time,
    input  logic        [           WIN_W-1:0]       open_window,
    input  logic        [         NUM_CTX-1:0]       ctx_flush,
    input  slot_t                                    new_slot,
    input  slot_bind_t                               new_bind,
    input  beats_t                                   new_expected,
    input  logic                                     next_loaded,
    input  pidx_t                                    start_pidx,
    input  logic        [       MAX_USERS-1:0]       late_users,
    input  logic        [       MAX_USERS-1:0]       sym_users,
    input  logic                                     in_alloc,
    input  logic                                     alloc_found,
    input  rslot_t                                   alloc_index,
    input  logic                                     last_free,
    input  logic        [CFG.ring_symbols-1:0]       free,
    input  logic                                     track_bank,
    output slot_t                                    timer_slot_q,
    output slot_bind_t                               bind_q,
    output logic                                     flushed_q,
    output sym_t                                     open_sym_d,
    output logic        [       MAX_USERS-1:0]       active_users,
    output prb_t                                     pos_prb,
    output logic                                     open_valid,
    output logic                                     start_valid,
    output logic                                     open_bank_d,
    output logic                                     result_a_valid,
    output sym_result_t                              result_a,
    output logic                                     result_b_valid,
    output sym_result_t                              result_b,
    output logic        [     TRACK_PORTS-1:0]       push_valid,
    output rec_job_t    [     TRACK_PORTS-1:0]       push_data,
    output logic        [CFG.ring_symbols-1:0]       alloc_hot,
    output logic        [CFG.ring_symbols-1:0]       self_free,
    output ctx_t                                     alloc_ctx,
    output logic                                     late_next,
    output logic                                     ring_wr_valid,
    output ring_wr_t                                 ring_wr,
    output logic                                     meas_valid,
    output meas_beat_t                               meas_beat,
    output logic        [                 2:0]       idle_inc,
    output logic        [                 2:0]       drop_inc,
    output logic                                     ring_full
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned RING = CFG.ring_symbols;
  localparam int unsigned RING_W = $clog2(RING);
  localparam int unsigned GROUPS = (NUM_ANT > GROUP_ANT) ? 2 : 1;
  localparam int unsigned LANES_USED = (NUM_ANT < GROUP_ANT) ? NUM_ANT : GROUP_ANT;
  localparam int unsigned SYMS = SYMS_PER_SLOT;
  localparam int unsigned LAST_SYM = SYMS - 1;
  localparam int unsigned PORT_END = 0;
  localparam int unsigned PORT_START = 1;
  localparam int unsigned PORT_EXTRA = 2;

  // Slot binding
  sym_t                         next_sym_q;
  beats_t                       expected_q;
  logic                         no_job_told_q;

  // Open symbol
  logic                         open_q;
  slot_t                        open_slot_q;
  sym_t                         open_sym_q;
  logic                         storing_q;
  logic                         counting_q;
  logic                         open_bank_q;
  rslot_t                       open_rslot_q;
  logic                         open_pilot_q;
  pidx_t                        open_pidx_q;
  beats_t                       index_q;
  prb_t                         prb_q;
  logic       [            3:0] sc_in_prb_q;
  logic       [           15:0] count_q;
  logic                         walk_q;
  logic       [  MAX_USERS-1:0] active_q;
  logic                         long_q;
  logic       [JOB_BEATS_W-1:0] extra_q;


  // Tracker decisions
  logic                         drop_beat;
  logic                         walk_beat;
  logic                         long_beat;
  logic                         ring_full_next;

  // Next state of the tracker
  logic                         open_d;
  slot_t                        open_slot_d;
  logic                         storing_d;
  logic                         counting_d;
  rslot_t                       open_rslot_d;
  logic                         open_pilot_d;
  pidx_t                        open_pidx_d;
  beats_t                       index_d;
  logic       [           15:0] count_d;
  logic                         walk_d;
  logic                         long_d;
  logic       [JOB_BEATS_W-1:0] extra_d;
  slot_bind_t                   bind_d;
  logic                         flushed_d;
  sym_t                         next_sym_d;
  beats_t                       expected_d;
  logic                         no_job_told_d;
  slot_t                        timer_slot_d;


  logic                         store_beat;
  logic                         flush_hit;
  logic                         beat_start;
  beats_t                       store_index;
  logic                         walk_odd;
  logic       [            3:0] pos_sc_in_prb;

  assign alloc_ctx = bind_d.ctx;
  assign active_users = beat_start ? sym_users : active_q;
  assign pos_prb = beat_start ? '0 : prb_q;
  assign pos_sc_in_prb = beat_start ? '0 : sc_in_prb_q;

  assign flush_hit = bind_q.has_job && !flushed_q && ctx_flush[bind_q.ctx];

  // Track symbols
  always_comb begin
    logic            live;
    logic            start;
    logic            wrong;
    logic            misplaced;
    logic            late;
    logic     [15:0] count_next;
    rec_job_t        job;

    start          = 1'b0;
    wrong          = 1'b0;
    misplaced      = 1'b0;
    late           = 1'b0;
    count_next     = '0;
    open_d         = open_q;
    open_slot_d    = open_slot_q;
    open_sym_d     = open_sym_q;
    storing_d      = storing_q;
    counting_d     = counting_q;
    open_bank_d    = open_bank_q;
    open_rslot_d   = open_rslot_q;
    open_pilot_d   = open_pilot_q;
    open_pidx_d    = open_pidx_q;
    index_d        = index_q;
    count_d        = count_q;
    walk_d         = walk_q;
    long_d         = long_q;
    extra_d        = extra_q;
    bind_d         = bind_q;
    flushed_d      = flushed_q;
    next_sym_d     = next_sym_q;
    expected_d     = expected_q;
    no_job_told_d  = no_job_told_q;
    timer_slot_d   = timer_slot_q;
    open_valid     = 1'b0;
    start_valid    = 1'b0;
    result_a_valid = 1'b0;
    result_a       = '0;
    result_b_valid = 1'b0;
    result_b       = '0;
    push_valid     = '0;
    push_data      = '0;
    store_beat     = 1'b0;
    drop_beat      = 1'b0;
    beat_start     = 1'b0;
    store_index    = '0;
    walk_odd       = 1'b0;
    walk_beat      = 1'b0;
    long_beat      = 1'b0;
    alloc_hot      = '0;
    self_free      = '0;
    ring_full_next = 1'b0;
    late_next      = 1'b0;

    job            = '0;
    job.ctx        = bind_q.ctx;
    job.epoch      = bind_q.epoch;
    job.slot       = bind_q.slot;
    job.events     = JOB_EVENTS_W'(1);

    // End the stored symbol of a flushed context
    if (flush_hit) begin
      flushed_d = 1'b1;
      if (open_q && storing_q) begin
        result_a_valid = 1'b1;
        result_a = '{
            bank: open_bank_q,
            sym: open_sym_q,
            status: SYM_FLUSHED,
            rslot: open_rslot_q,
            in_ring: 1'b0,
            beats: '0
        };
        storing_d = 1'b0;
        walk_d = 1'b1;
      end
    end

    // Close the slot at the tick
    if (tick) begin
      if (open_d && storing_d) begin
        result_a_valid = 1'b1;
        result_a = '{
            bank: open_bank_q,
            sym: open_sym_q,
            status: SYM_LATE,
            rslot: open_rslot_q,
            in_ring: 1'b0,
            beats: '0
        };
        self_free[RING_W'(open_rslot_q)] = 1'b1;
      end
      if (open_d && counting_d) begin
        push_valid[PORT_END] = 1'b1;
        push_data[PORT_END] = job;
        push_data[PORT_END].kind = JOB_NO_JOB;
        push_data[PORT_END].sym = open_sym_q;
        push_data[PORT_END].beats = JOB_BEATS_W'(count_q);
        push_data[PORT_END].first = !no_job_told_q;
      end
      if (open_d && long_d) begin
        push_valid[PORT_END] = 1'b1;
        push_data[PORT_END] = job;
        push_data[PORT_END].kind = JOB_LONG;
        push_data[PORT_END].sym = open_sym_q;
        push_data[PORT_END].beats = extra_d;
      end
      storing_d     = 1'b0;
      counting_d    = 1'b0;
      long_d        = 1'b0;
      walk_d        = 1'b0;
      open_valid    = 1'b1;
      bind_d        = new_bind;
      flushed_d     = 1'b0;
      next_sym_d    = '0;
      expected_d    = new_expected;
      no_job_told_d = 1'b0;
      timer_slot_d  = new_slot;
      job.ctx       = new_bind.ctx;
      job.epoch     = new_bind.epoch;
      job.slot      = new_bind.slot;
    end else if (timer_write) begin
      timer_slot_d = timer_value;
    end

    live = bind_d.has_job && !flushed_d;

    if (beat_valid) begin
      start = !open_d || (beat_user.slot != open_slot_d) || (beat_user.sym != open_sym_d);
      beat_start = start;

      // End the open symbol
      if (start && open_d) begin
        if (storing_d) begin
          result_a_valid = 1'b1;
          result_a = '{
              bank: open_bank_q,
              sym: open_sym_q,
              status: SYM_SHORT,
              rslot: open_rslot_q,
              in_ring: 1'b1,
              beats: index_q
          };
        end
        if (counting_d) begin
          push_valid[PORT_END] = 1'b1;
          push_data[PORT_END] = job;
          push_data[PORT_END].kind = JOB_NO_JOB;
          push_data[PORT_END].sym = open_sym_q;
          push_data[PORT_END].beats = JOB_BEATS_W'(count_q);
          push_data[PORT_END].first = !no_job_told_d;
          no_job_told_d = 1'b1;
        end
        if (long_d) begin
          push_valid[PORT_END] = 1'b1;
          push_data[PORT_END] = job;
          push_data[PORT_END].kind = JOB_LONG;
          push_data[PORT_END].sym = open_sym_q;
          push_data[PORT_END].beats = extra_d;
        end
        storing_d  = 1'b0;
        counting_d = 1'b0;
        long_d     = 1'b0;
      end

      // Classify a new symbol
      if (start) begin
        open_d       = 1'b1;
        open_slot_d  = beat_user.slot;
        open_sym_d   = beat_user.sym;
        open_bank_d  = track_bank ^ open_valid;
        open_pilot_d = bind_d.pilot_mask[beat_user.sym];
        open_pidx_d  = start_pidx;
        index_d      = '0;
        count_d      = '0;
        extra_d      = '0;
        walk_d       = 1'b0;
        wrong        = (beat_user.slot != timer_slot_d) || (beat_user.sym > sym_t'(LAST_SYM));
        if (wrong) begin
          push_valid[PORT_START] = 1'b1;
          push_data[PORT_START] = job;
          push_data[PORT_START].kind = JOB_WRONG_SLOT;
          push_data[PORT_START].slot = beat_user.slot;
          push_data[PORT_START].sym = beat_user.sym;
        end else if (beat_user.sym < next_sym_d) begin
          if (live) begin
            push_valid[PORT_START] = 1'b1;
            push_data[PORT_START] = job;
            push_data[PORT_START].kind = JOB_DUP;
            push_data[PORT_START].sym = beat_user.sym;
            push_data[PORT_START].is_pilot = open_pilot_d;
          end else begin
            counting_d = !bind_d.has_job;
          end
        end else begin
          start_valid = 1'b1;
          next_sym_d  = beat_user.sym + 1'b1;
          if (!live) begin
            result_b_valid = 1'b1;
            result_b = '{
                bank: open_bank_d,
                sym: beat_user.sym,
                status: bind_d.has_job ? SYM_FLUSHED : SYM_NO_JOB,
                rslot: '0,
                in_ring: 1'b0,
                beats: '0
            };
            counting_d = !bind_d.has_job;
            walk_d = bind_d.has_job;
          end else if (!alloc_found) begin
            result_b_valid = 1'b1;
            result_b = '{
                bank: open_bank_d,
                sym: beat_user.sym,
                status: SYM_FLUSHED,
                rslot: '0,
                in_ring: 1'b0,
                beats: '0
            };
            ring_full_next = 1'b1;
            walk_d = 1'b1;
          end else begin
            storing_d = 1'b1;
            open_rslot_d = alloc_index;
            alloc_hot[RING_W'(alloc_index)] = 1'b1;
            ring_full_next = last_free && ((beat_user.sym < sym_t'(LAST_SYM)) || next_loaded);
            if (open_pilot_d && (late_users != '0)) begin
              late_next = 1'b1;
              push_valid[PORT_EXTRA] = 1'b1;
              push_data[PORT_EXTRA] = job;
              push_data[PORT_EXTRA].kind = JOB_PILOT_LATE;
              push_data[PORT_EXTRA].sym = beat_user.sym;
              push_data[PORT_EXTRA].users = late_users;
            end
          end
        end
      end

      // Store or drop the beat
      if (storing_d) begin
        misplaced = (GROUPS == 2) ? (beat_user.group != index_d[0]) : beat_user.group;
        late = {{(WIN_W - CYC_W) {1'b0}}, beat_time} > open_window;
        if (misplaced) begin
          result_b_valid = 1'b1;
          result_b = '{
              bank: open_bank_d,
              sym: open_sym_d,
              status: SYM_SHORT,
              rslot: open_rslot_d,
              in_ring: 1'b1,
              beats: index_d
          };
          storing_d = 1'b0;
          walk_d = 1'b1;
        end else if (late) begin
          result_b_valid = 1'b1;
          result_b = '{
              bank: open_bank_d,
              sym: open_sym_d,
              status: SYM_LATE,
              rslot: open_rslot_d,
              in_ring: 1'b0,
              beats: '0
          };
          self_free[RING_W'(open_rslot_d)] = 1'b1;
          storing_d = 1'b0;
          walk_d = 1'b1;
        end else begin
          store_beat = 1'b1;
          store_index = index_d;
          index_d = index_d + 1'b1;
          if (beat_last) begin
            result_b_valid = 1'b1;
            result_b = '{
                bank: open_bank_d,
                sym: open_sym_d,
                status: (index_d == expected_d) ? SYM_OK : SYM_SHORT,
                rslot: open_rslot_d,
                in_ring: 1'b1,
                beats: index_d
            };
            storing_d = 1'b0;
          end else if (index_d == expected_d) begin
            result_b_valid = 1'b1;
            result_b = '{
                bank: open_bank_d,
                sym: open_sym_d,
                status: SYM_LONG,
                rslot: open_rslot_d,
                in_ring: 1'b1,
                beats: index_d
            };
            storing_d = 1'b0;
            long_d = 1'b1;
          end
        end
      end

      // Walk the PRBs of a symbol that is not stored, up to the expected count
      if (walk_d && (index_d != expected_d)) begin
        walk_beat = 1'b1;
        walk_odd  = index_d[0];
        index_d   = index_d + 1'b1;
      end else begin
        walk_odd = store_index[0];
      end
      drop_beat = !store_beat;

      // Count the beats beyond the expected count for the long-symbol record
      if (long_d && !store_beat) begin
        long_beat = 1'b1;
        extra_d   = (extra_d == '1) ? extra_d : extra_d + 1'b1;
      end

      // Count the beats of a symbol without a job
      count_next = (count_d == '1) ? count_d : count_d + 16'd1;
      if (counting_d) begin
        count_d = count_next;
      end

      // Close the symbol at TLAST
      if (beat_last) begin
        open_d = 1'b0;
        if (counting_d) begin
          push_valid[PORT_EXTRA] = 1'b1;
          push_data[PORT_EXTRA] = job;
          push_data[PORT_EXTRA].kind = JOB_NO_JOB;
          push_data[PORT_EXTRA].sym = open_sym_d;
          push_data[PORT_EXTRA].beats = JOB_BEATS_W'(count_d);
          push_data[PORT_EXTRA].first = !no_job_told_d;
          no_job_told_d = 1'b1;
          counting_d = 1'b0;
        end else if (long_d) begin
          push_valid[PORT_EXTRA] = 1'b1;
          push_data[PORT_EXTRA] = job;
          push_data[PORT_EXTRA].kind = JOB_LONG;
          push_data[PORT_EXTRA].sym = open_sym_d;
          push_data[PORT_EXTRA].beats = extra_d;
          long_d = 1'b0;
        end
      end
    end
  end

  // Register the tracker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= 1'b0;
      open_slot_q   <= '0;
      open_sym_q    <= '0;
      storing_q     <= 1'b0;
      counting_q    <= 1'b0;
      open_bank_q   <= 1'b0;
      open_rslot_q  <= '0;
      open_pilot_q  <= 1'b0;
      open_pidx_q   <= '0;
      index_q       <= '0;
      prb_q         <= '0;
      sc_in_prb_q   <= '0;
      count_q       <= '0;
      walk_q        <= 1'b0;
      long_q        <= 1'b0;
      extra_q       <= '0;
      active_q      <= '0;
      bind_q        <= '0;
      bind_q.slot   <= '1;
      flushed_q     <= 1'b0;
      next_sym_q    <= '0;
      expected_q    <= '0;
      no_job_told_q <= 1'b0;
      timer_slot_q  <= '1;
    end else begin
      open_q        <= open_d;
      open_slot_q   <= open_slot_d;
      open_sym_q    <= open_sym_d;
      storing_q     <= storing_d;
      counting_q    <= counting_d;
      open_bank_q   <= open_bank_d;
      open_rslot_q  <= open_rslot_d;
      open_pilot_q  <= open_pilot_d;
      open_pidx_q   <= open_pidx_d;
      index_q       <= index_d;
      count_q       <= count_d;
      walk_q        <= walk_d;
      long_q        <= long_d;
      extra_q       <= extra_d;
      bind_q        <= bind_d;
      flushed_q     <= flushed_d;
      next_sym_q    <= next_sym_d;
      expected_q    <= expected_d;
      no_job_told_q <= no_job_told_d;
      timer_slot_q  <= timer_slot_d;

      // Walk the PRBs of the stored and late beats
      if (beat_valid) begin
        prb_q       <= pos_prb;
        sc_in_prb_q <= pos_sc_in_prb;
        if (beat_start) begin
          active_q <= sym_users;
        end
        if ((store_beat || walk_beat) && ((GROUPS == 1) || walk_odd)) begin
          if (pos_sc_in_prb == 4'(SC_PER_PRB - 1)) begin
            sc_in_prb_q <= '0;
            prb_q       <= pos_prb + 1'b1;
          end else begin
            sc_in_prb_q <= pos_sc_in_prb + 1'b1;
          end
        end
      end
    end
  end

  // Drive the ring, the measurement pass and the counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr_valid <= 1'b0;
      ring_wr       <= '0;
      meas_valid    <= 1'b0;
      meas_beat     <= '0;
      idle_inc      <= '0;
      drop_inc      <= '0;
      ring_full     <= 1'b0;
    end else begin
      ring_wr_valid <= store_beat;
      ring_wr.rslot <= open_rslot_d;
      ring_wr.sc <= sc_t'(store_index >> (GROUPS - 1));
      ring_wr.group <= beat_user.group && (GROUPS == 2);
      ring_wr.first <= store_beat && (store_index == '0);
      ring_wr.sample <= beat_data;
      meas_valid <= store_beat && open_pilot_d;
      meas_beat.ctx <= bind_d.ctx;
      meas_beat.sym <= open_sym_d;
      meas_beat.pidx <= open_pidx_d;
      meas_beat.sc <= sc_t'(store_index >> (GROUPS - 1));
      meas_beat.group <= beat_user.group && (GROUPS == 2);
      meas_beat.first <= store_beat && (store_index == '0);
      meas_beat.last <= (index_d == expected_d);
      meas_beat.sample <= beat_data;
      idle_inc <= (store_beat && !in_alloc) ? 3'(LANES_USED) : 3'd0;
      drop_inc <= (beat_valid && drop_beat && !long_beat && !(walk_beat && in_alloc)) ?
          3'(LANES_USED) : 3'd0;
      ring_full <= ring_full_next;
    end
  end


`ifndef SYNTHESIS
  // Assertions
  ring_write_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_wr_valid |-> (32'(ring_wr.rslot) < RING) && (32'(ring_wr.sc) < SC_PER_PRB * CFG.max_prb));

  stored_slot_owned_a :
  assert property (@(posedge clk) disable iff (!rst_n) store_beat |-> !free[RING_W'(open_rslot_d)] || alloc_hot[RING_W'(open_rslot_d)]);

  long_not_counting_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(long_q && counting_q));

  one_result_port_each_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_a_valid && result_b_valid |-> (result_a.bank != result_b.bank) ||
                                         (result_a.sym != result_b.sym));
`endif

endmodule
