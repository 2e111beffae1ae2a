// Sample ingress
module tce_ingress
  import tce_pkg::*;
  import tce_ingress_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         slot_tick,
    input  logic                                                         s_axis_iq_tvalid,
    output logic                                                         s_axis_iq_tready,
    input  logic       [       127:0]                                    s_axis_iq_tdata,
    input  logic       [        15:0]                                    s_axis_iq_tuser,
    input  logic                                                         s_axis_iq_tlast,
    // Only the timer and window fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tce_ctrl_t                                                    ctrl,
    input  ctx_cfg_t   [ NUM_CTX-1:0]                                    ctx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [ NUM_CTX-1:0]                                    ctx_flush,
    input  logic       [ NUM_CTX-1:0][     MAX_USERS-1:0]                user_abort,
    input  logic       [ NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] pilot_ready,
    output logic                                                         ring_wr_valid,
    output ring_wr_t                                                     ring_wr,
    input  logic       [MAX_RING-1:0]                                    rslot_release_ls,
    input  logic       [MAX_RING-1:0]                                    rslot_release_eq,
    output logic                                                         meas_valid,
    output meas_beat_t                                                   meas_beat,
    output logic                                                         sym_event_valid,
    output sym_event_t                                                   sym_event,
    output logic                                                         abort_valid,
    output abort_req_t                                                   abort_req,
    output logic                                                         rec_valid,
    input  logic                                                         rec_ready,
    output rec_event_t                                                   rec_event,
    output logic       [         2:0]                                    idle_inc,
    output logic       [         2:0]                                    drop_inc,
    output logic                                                         ring_full,
    output logic       [ NUM_CTX-1:0]                                    busy
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned RING = CFG.ring_symbols;
  localparam int unsigned RING_W = $clog2(RING);
  localparam int unsigned GROUPS = (NUM_ANT > GROUP_ANT) ? 2 : 1;
  localparam int unsigned LANES_USED = (NUM_ANT < GROUP_ANT) ? NUM_ANT : GROUP_ANT;
  localparam int unsigned SYMS = SYMS_PER_SLOT;
  localparam int unsigned LAST_SYM = SYMS - 1;
  localparam int unsigned WIN_W = 40;
  localparam int unsigned CYC_W = 32;
  localparam int unsigned JOB_DEPTH = 32;
  localparam int unsigned JOB_PORTS = 3;
  localparam int unsigned PORT_END = 0;
  localparam int unsigned PORT_START = 1;
  localparam int unsigned PORT_EXTRA = 2;

  // Input stage
  logic                              beat_valid_q;
  logic        [GROUP_ANT-1:0][31:0] beat_data_q;
  // The reserved TUSER bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  iq_tuser_t                         beat_user_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              beat_last_q;
  logic                              tick_q;
  logic                              timer_write_q;
  slot_t                             timer_value_q;

  // Slot timer and symbol windows
  slot_t                             timer_slot_q;
  logic        [    CYC_W-1:0]       cycle_q;
  logic        [    CYC_W-1:0]       beat_time;
  logic        [    WIN_W-1:0]       window_q         [SYMS];
  logic        [    WIN_W-1:0]       window_acc_q;
  sym_t                              window_index_q;

  // Slot binding
  slot_bind_t                        bind_q;
  logic                              flushed_q;
  sym_t                              next_sym_q;
  beats_t                            expected_q;
  logic                              no_job_told_q;
  slot_bind_t                        new_bind;
  beats_t                            new_expected;
  slot_t                             new_slot;

  // Open symbol
  logic                              open_q;
  slot_t                             open_slot_q;
  sym_t                              open_sym_q;
  logic                              storing_q;
  logic                              counting_q;
  logic                              open_bank_q;
  rslot_t                            open_rslot_q;
  logic                              open_pilot_q;
  pidx_t                             open_pidx_q;
  beats_t                            index_q;
  prb_t                              prb_q;
  logic        [          3:0]       sc_in_prb_q;
  logic        [         15:0]       count_q;
  logic                              late_q;
  logic        [MAX_USERS-1:0]       active_q;

  // Ring slots
  logic        [     RING-1:0]       free_q;
  ctx_t        [     RING-1:0]       owner_q;
  logic        [  NUM_CTX-1:0]       ctx_valid_q;
  logic        [     RING-1:0]       alloc_hot;
  logic        [     RING-1:0]       self_free;
  rslot_t                            alloc_index;
  logic                              alloc_found;

  // Tracker decisions
  logic                              open_valid;
  logic                              start_valid;
  logic                              result_a_valid;
  sym_result_t                       result_a;
  logic                              result_b_valid;
  sym_result_t                       result_b;
  logic                              track_bank;
  logic        [JOB_PORTS-1:0]       push_valid;
  rec_job_t    [JOB_PORTS-1:0]       push_data;
  logic                              store_beat;
  logic                              drop_beat;
  logic                              in_alloc;
  logic                              late_beat;
  logic        [MAX_USERS-1:0]       sym_users;
  logic        [MAX_USERS-1:0]       active_users;
  logic                              ring_full_next;
  logic                              late_next;
  logic        [MAX_USERS-1:0]       late_users;
  pidx_t                             start_pidx;

  // Next state of the tracker
  logic                              open_d;
  slot_t                             open_slot_d;
  sym_t                              open_sym_d;
  logic                              storing_d;
  logic                              counting_d;
  logic                              open_bank_d;
  rslot_t                            open_rslot_d;
  logic                              open_pilot_d;
  pidx_t                             open_pidx_d;
  beats_t                            index_d;
  logic        [         15:0]       count_d;
  logic                              late_d;
  slot_bind_t                        bind_d;
  logic                              flushed_d;
  sym_t                              next_sym_d;
  beats_t                            expected_d;
  logic                              no_job_told_d;
  slot_t                             timer_slot_d;

  // Outputs of the sample path
  logic                              late_valid_q;
  abort_req_t                        late_req_q;
  logic                              lost_valid;
  logic                              lost_ack;
  abort_req_t                        lost_req;
  logic        [          5:0]       job_free;
  logic                              job_lost;
  logic                              job_out_valid;
  logic                              job_out_ready;
  rec_job_t                          job_out;
  logic                              events_job_valid;
  rec_job_t                          events_job;
  logic        [  NUM_CTX-1:0]       events_busy;
  logic                              rec_busy;
  logic                              flush_hit;
  logic                              next_loaded;
  logic                              last_free;
  ctx_t                              now_ctx;
  logic        [     SYMS-1:0]       now_mask;
  logic                              beat_start;
  beats_t                            store_index;
  logic                              walk_odd;
  prb_t                              pos_prb;
  logic        [          3:0]       pos_sc_in_prb;

  // Take every beat while out of reset
  assign s_axis_iq_tready = rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q  <= 1'b0;
      beat_data_q   <= '0;
      beat_user_q   <= '0;
      beat_last_q   <= 1'b0;
      tick_q        <= 1'b0;
      timer_write_q <= 1'b0;
      timer_value_q <= '0;
    end else begin
      beat_valid_q  <= s_axis_iq_tvalid;
      beat_data_q   <= s_axis_iq_tdata;
      beat_user_q   <= s_axis_iq_tuser;
      beat_last_q   <= s_axis_iq_tlast;
      tick_q        <= slot_tick;
      timer_write_q <= ctrl.timer_slot_write;
      timer_value_q <= ctrl.timer_slot;
    end
  end

  // Count cycles since the tick
  assign beat_time = tick_q ? '0 : cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else if (tick_q) begin
      cycle_q <= CYC_W'(1);
    end else if (cycle_q != '1) begin
      cycle_q <= cycle_q + CYC_W'(1);
    end
  end

  // Refresh one symbol window a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int sym = 0; sym < SYMS; sym++) begin
        window_q[sym] <= '1;
      end
      window_acc_q   <= '0;
      window_index_q <= '0;
    end else begin
      window_q[window_index_q] <= window_acc_q;
      if (window_index_q == sym_t'(LAST_SYM)) begin
        window_index_q <= '0;
        window_acc_q   <= WIN_W'(ctrl.symbol_period) + WIN_W'(ctrl.late_margin);
      end else begin
        window_index_q <= window_index_q + 1'b1;
        window_acc_q   <= window_acc_q + WIN_W'(ctrl.symbol_period);
      end
    end
  end

  // Bind the next slot at the tick
  assign new_slot = timer_write_q ? timer_value_q : timer_slot_q + 1'b1;

  always_comb begin
    new_bind = '0;
    new_bind.slot = new_slot;
    for (int ctx = NUM_CTX - 1; ctx >= 0; ctx--) begin
      if (ctx_cfg[ctx].valid && ctx_cfg[ctx].loaded && !ctx_cfg[ctx].slot_ended &&
          (ctx_cfg[ctx].slot == new_slot)) begin
        new_bind.has_job    = 1'b1;
        new_bind.ctx        = ctx_t'(ctx);
        new_bind.epoch      = ctx_cfg[ctx].epoch;
        new_bind.pilot_mask = ctx_cfg[ctx].pilot_mask;
      end
    end
  end

  assign now_ctx = tick_q ? new_bind.ctx : bind_q.ctx;
  assign now_mask = tick_q ? new_bind.pilot_mask : bind_q.pilot_mask;

  assign new_expected = beats_t'((GROUPS * SC_PER_PRB) * ctx_cfg[new_bind.ctx].carrier_prb);

  // Look ahead for a job of the following slot
  always_comb begin
    next_loaded = 1'b0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (ctx_cfg[ctx].valid && ctx_cfg[ctx].loaded &&
          (ctx_cfg[ctx].slot == (tick_q ? new_slot : bind_q.slot) + 1'b1)) begin
        next_loaded = 1'b1;
      end
    end
  end

  // One free ring slot left
  assign last_free = (free_q != '0) && ((free_q & (free_q - 1'b1)) == '0);

  // Lowest free ring slot
  always_comb begin
    alloc_found = 1'b0;
    alloc_index = '0;
    for (int slot = RING - 1; slot >= 0; slot--) begin
      if (free_q[slot]) begin
        alloc_found = 1'b1;
        alloc_index = rslot_t'(slot);
      end
    end
  end

  // Pilot index and late users of the symbol that starts
  always_comb begin
    logic [SYMS-1:0] below;
    below = (SYMS'(1) << beat_user_q.sym) - SYMS'(1);
    start_pidx = pilots_before(now_mask & below);
    for (int index = 0; index < MAX_USERS; index++) begin
      late_users[index] = ctx_cfg[now_ctx].users[index].valid &&
          (ctx_cfg[now_ctx].users[index].sym_first <= beat_user_q.sym) &&
          (beat_user_q.sym <= ctx_cfg[now_ctx].users[index].sym_last) &&
          !user_abort[now_ctx][index] && !pilot_ready[now_ctx][start_pidx][index];
    end
  end

  // Users active in the symbol that starts
  always_comb begin
    for (int index = 0; index < MAX_USERS; index++) begin
      sym_users[index] = ctx_cfg[now_ctx].users[index].valid &&
          (ctx_cfg[now_ctx].users[index].sym_first <= beat_user_q.sym) &&
          (beat_user_q.sym <= ctx_cfg[now_ctx].users[index].sym_last);
    end
  end

  assign active_users = beat_start ? sym_users : active_q;

  // Find whether the beat's PRB belongs to an active user
  assign pos_prb = beat_start ? '0 : prb_q;
  assign pos_sc_in_prb = beat_start ? '0 : sc_in_prb_q;

  always_comb begin
    in_alloc = 1'b0;
    for (int index = 0; index < MAX_USERS; index++) begin
      if (active_users[index] &&
          (pos_prb >= ctx_cfg[now_ctx].users[index].prb_start) &&
          ((pos_prb - ctx_cfg[now_ctx].users[index].prb_start) <
           ctx_cfg[now_ctx].users[index].prb_count)) begin
        in_alloc = 1'b1;
      end
    end
  end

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
    late_d         = late_q;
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
    late_beat      = 1'b0;
    alloc_hot      = '0;
    self_free      = '0;
    ring_full_next = 1'b0;
    late_next      = 1'b0;

    job            = '0;
    job.ctx        = bind_q.ctx;
    job.epoch      = bind_q.epoch;
    job.slot       = bind_q.slot;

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
      end
    end

    // Close the slot at the tick
    if (tick_q) begin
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
        push_data[PORT_END].beats = count_q;
        push_data[PORT_END].first = !no_job_told_q;
      end
      storing_d     = 1'b0;
      counting_d    = 1'b0;
      late_d        = 1'b0;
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
    end else if (timer_write_q) begin
      timer_slot_d = timer_value_q;
    end

    live = bind_d.has_job && !flushed_d;

    if (beat_valid_q) begin
      start = !open_d || (beat_user_q.slot != open_slot_d) || (beat_user_q.sym != open_sym_d);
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
          push_data[PORT_END].beats = count_q;
          push_data[PORT_END].first = !no_job_told_d;
          no_job_told_d = 1'b1;
        end
        storing_d  = 1'b0;
        counting_d = 1'b0;
      end

      // Classify a new symbol
      if (start) begin
        open_d       = 1'b1;
        open_slot_d  = beat_user_q.slot;
        open_sym_d   = beat_user_q.sym;
        open_bank_d  = track_bank ^ open_valid;
        open_pilot_d = bind_d.pilot_mask[beat_user_q.sym];
        open_pidx_d  = start_pidx;
        index_d      = '0;
        count_d      = '0;
        late_d       = 1'b0;
        wrong        = (beat_user_q.slot != timer_slot_d) || (beat_user_q.sym > sym_t'(LAST_SYM));
        if (wrong) begin
          push_valid[PORT_START] = 1'b1;
          push_data[PORT_START] = job;
          push_data[PORT_START].kind = JOB_WRONG_SLOT;
          push_data[PORT_START].slot = beat_user_q.slot;
          push_data[PORT_START].sym = beat_user_q.sym;
        end else if (beat_user_q.sym < next_sym_d) begin
          if (live) begin
            push_valid[PORT_START] = 1'b1;
            push_data[PORT_START] = job;
            push_data[PORT_START].kind = JOB_DUP;
            push_data[PORT_START].sym = beat_user_q.sym;
            push_data[PORT_START].is_pilot = open_pilot_d;
          end else begin
            counting_d = !bind_d.has_job;
          end
        end else begin
          start_valid = 1'b1;
          next_sym_d  = beat_user_q.sym + 1'b1;
          if (!live) begin
            result_b_valid = 1'b1;
            result_b = '{
                bank: open_bank_d,
                sym: beat_user_q.sym,
                status: bind_d.has_job ? SYM_FLUSHED : SYM_NO_JOB,
                rslot: '0,
                in_ring: 1'b0,
                beats: '0
            };
            counting_d = !bind_d.has_job;
          end else if (!alloc_found) begin
            result_b_valid = 1'b1;
            result_b = '{
                bank: open_bank_d,
                sym: beat_user_q.sym,
                status: SYM_FLUSHED,
                rslot: '0,
                in_ring: 1'b0,
                beats: '0
            };
            ring_full_next = 1'b1;
          end else begin
            storing_d = 1'b1;
            open_rslot_d = alloc_index;
            alloc_hot[RING_W'(alloc_index)] = 1'b1;
            ring_full_next = last_free && ((beat_user_q.sym < sym_t'(LAST_SYM)) || next_loaded);
            if (open_pilot_d && (late_users != '0)) begin
              late_next = 1'b1;
              push_valid[PORT_EXTRA] = 1'b1;
              push_data[PORT_EXTRA] = job;
              push_data[PORT_EXTRA].kind = JOB_PILOT_LATE;
              push_data[PORT_EXTRA].sym = beat_user_q.sym;
              push_data[PORT_EXTRA].users = late_users;
            end
          end
        end
      end

      // Store or drop the beat
      if (storing_d) begin
        misplaced = (GROUPS == 2) ? (beat_user_q.group != index_d[0]) : beat_user_q.group;
        late = {{(WIN_W - CYC_W) {1'b0}}, beat_time} > window_q[open_sym_d];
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
          late_d = 1'b1;
        end else begin
          store_beat = 1'b1;
          store_index = index_d;
          index_d = index_d + 1'b1;
          if (beat_last_q) begin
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
          end
        end
      end

      // Keep walking the PRBs of a late symbol up to the expected count
      if (late_d && (index_d != expected_d)) begin
        late_beat = 1'b1;
        walk_odd  = index_d[0];
        index_d   = index_d + 1'b1;
      end else begin
        walk_odd = store_index[0];
      end
      drop_beat  = !store_beat;

      // Count the beats of a symbol without a job
      count_next = (count_d == '1) ? count_d : count_d + 16'd1;
      if (counting_d) begin
        count_d = count_next;
      end

      // Close the symbol at TLAST
      if (beat_last_q) begin
        open_d = 1'b0;
        if (counting_d) begin
          push_valid[PORT_EXTRA] = 1'b1;
          push_data[PORT_EXTRA] = job;
          push_data[PORT_EXTRA].kind = JOB_NO_JOB;
          push_data[PORT_EXTRA].sym = open_sym_d;
          push_data[PORT_EXTRA].beats = count_d;
          push_data[PORT_EXTRA].first = !no_job_told_d;
          no_job_told_d = 1'b1;
          counting_d = 1'b0;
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
      late_q        <= 1'b0;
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
      late_q        <= late_d;
      bind_q        <= bind_d;
      flushed_q     <= flushed_d;
      next_sym_q    <= next_sym_d;
      expected_q    <= expected_d;
      no_job_told_q <= no_job_told_d;
      timer_slot_q  <= timer_slot_d;

      // Walk the PRBs of the stored and late beats
      if (beat_valid_q) begin
        prb_q       <= pos_prb;
        sc_in_prb_q <= pos_sc_in_prb;
        if (beat_start) begin
          active_q <= sym_users;
        end
        if ((store_beat || late_beat) && ((GROUPS == 1) || walk_odd)) begin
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

  // Keep the ring slot bitmap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q      <= '1;
      owner_q     <= '0;
      ctx_valid_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        ctx_valid_q[ctx] <= ctx_cfg[ctx].valid;
      end
      for (int slot = 0; slot < RING; slot++) begin
        if (rslot_release_ls[slot] || rslot_release_eq[slot] || self_free[slot] ||
            ctx_flush[owner_q[slot]] ||
            (ctx_valid_q[owner_q[slot]] && !ctx_cfg[owner_q[slot]].valid)) begin
          free_q[slot] <= 1'b1;
        end
        if (alloc_hot[slot]) begin
          free_q[slot]  <= 1'b0;
          owner_q[slot] <= bind_d.ctx;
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
      ring_wr.group <= beat_user_q.group && (GROUPS == 2);
      ring_wr.sample <= beat_data_q;
      meas_valid <= store_beat && open_pilot_d;
      meas_beat.ctx <= bind_d.ctx;
      meas_beat.sym <= open_sym_d;
      meas_beat.pidx <= open_pidx_d;
      meas_beat.sc <= sc_t'(store_index >> (GROUPS - 1));
      meas_beat.group <= beat_user_q.group && (GROUPS == 2);
      meas_beat.last <= (index_d == expected_d);
      meas_beat.sample <= beat_data_q;
      idle_inc <= (store_beat && !in_alloc) ? 3'(LANES_USED) : 3'd0;
      drop_inc <= (beat_valid_q && drop_beat && !(late_beat && in_alloc)) ? 3'(LANES_USED) : 3'd0;
      ring_full <= ring_full_next;
    end
  end

  // Symbol events
  tce_ingress_events u_events (
      .clk            (clk),
      .rst_n          (rst_n),
      .open_valid     (open_valid),
      .open_bind      (new_bind),
      .start_valid    (start_valid),
      .start_bank     (open_bank_d),
      .start_sym      (beat_user_q.sym),
      .result_a_valid (result_a_valid),
      .result_a       (result_a),
      .result_b_valid (result_b_valid),
      .result_b       (result_b),
      .ctx_flush      (ctx_flush),
      .track_bank     (track_bank),
      .job_free       (job_free),
      .job_valid      (events_job_valid),
      .job            (events_job),
      .sym_event_valid(sym_event_valid),
      .sym_event      (sym_event),
      .busy           (events_busy)
  );

  // Record jobs, emitter first
  tce_ingress_jobq #(
      .T    (rec_job_t),
      .DEPTH(JOB_DEPTH),
      .PUSH (JOB_PORTS + 1)
  ) u_jobq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid({push_valid, events_job_valid}),
      .push_data ({push_data, events_job}),
      .free      (job_free),
      .lost      (job_lost),
      .out_valid (job_out_valid),
      .out_ready (job_out_ready),
      .out_data  (job_out)
  );

  tce_ingress_rec #(
      .CFG(CFG)
  ) u_rec (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_valid (job_out_valid),
      .job_ready (job_out_ready),
      .job       (job_out),
      .ctx_cfg   (ctx_cfg),
      .user_abort(user_abort),
      .rec_valid (rec_valid),
      .rec_ready (rec_ready),
      .rec_event (rec_event),
      .lost_valid(lost_valid),
      .lost_ack  (lost_ack),
      .lost_req  (lost_req),
      .busy      (rec_busy)
  );

  // Send aborts, late pilots first
  assign lost_ack = lost_valid && !late_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid_q <= 1'b0;
      late_req_q   <= '0;
      abort_valid  <= 1'b0;
      abort_req    <= '0;
    end else begin
      if (late_next) begin
        late_valid_q <= 1'b1;
        late_req_q   <= '{ctx: bind_d.ctx, users: late_users, code: REC_PILOT_LATE};
      end else if (late_valid_q || ctx_flush[late_req_q.ctx]) begin
        late_valid_q <= 1'b0;
      end
      abort_valid <= (late_valid_q && !ctx_flush[late_req_q.ctx]) || lost_valid;
      abort_req   <= late_valid_q ? late_req_q : lost_req;
    end
  end

  // Report the contexts still in use
  always_comb begin
    busy = events_busy;
    if (bind_q.has_job && !flushed_q) begin
      busy[bind_q.ctx] = 1'b1;
    end
    if (late_valid_q) begin
      busy[late_req_q.ctx] = 1'b1;
    end
    if (meas_valid) begin
      busy[meas_beat.ctx] = 1'b1;
    end
    if (abort_valid) begin
      busy[abort_req.ctx] = 1'b1;
    end
    if (job_out_valid || rec_busy) begin
      busy = '1;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  tready_in_reset_a :
  assert property (@(posedge clk) !rst_n |-> !s_axis_iq_tready);

  alloc_from_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_hot & ~free_q) == '0);

  one_alloc_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(alloc_hot));

  ring_write_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_wr_valid |-> (32'(ring_wr.rslot) < RING) && (32'(ring_wr.sc) < SC_PER_PRB * CFG.max_prb));

  stored_slot_owned_a :
  assert property (@(posedge clk) disable iff (!rst_n) store_beat |-> !free_q[RING_W'(open_rslot_d)] || alloc_hot[RING_W'(open_rslot_d)]);

  job_queue_keeps_events_a :
  assert property (@(posedge clk) disable iff (!rst_n) events_job_valid |-> !job_lost);

  one_result_port_each_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_a_valid && result_b_valid |-> (result_a.bank != result_b.bank) ||
                                         (result_a.sym != result_b.sym));
`endif

endmodule
