// Ingress reassembly properties
module tce_ingress_formal
  import tce_pkg::*;
#(
    parameter tce_cfg_t CFG = '{
        num_antennas: 2,
        num_layers: 2,
        max_prb: 52,
        ring_symbols: 4,
        max_users: 16,
        en_irc: 1'b1,
        en_lmmse: 1'b1,
        en_sounding: 1'b1
    },
    parameter int unsigned TICK_GAP = 24,
    parameter int unsigned BOUND = 24
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 slot_tick,
    input logic                 s_axis_iq_tvalid,
    input logic  [       127:0] s_axis_iq_tdata,
    input logic  [        15:0] s_axis_iq_tuser,
    input logic                 s_axis_iq_tlast,
    input logic  [         7:0] symbol_period,
    input logic  [         7:0] late_margin,
    input logic                 timer_slot_write,
    input slot_t                timer_slot,
    input logic  [ NUM_CTX-1:0] ctx_valid,
    input logic  [ NUM_CTX-1:0] ctx_loaded,
    input slot_t [ NUM_CTX-1:0] ctx_slot,
    input prb_t  [ NUM_CTX-1:0] ctx_carrier_prb,
    input logic  [ NUM_CTX-1:0] ctx_flush,
    input logic  [MAX_RING-1:0] rslot_release_ls,
    input logic  [MAX_RING-1:0] rslot_release_eq,
    input logic                 rec_ready
);

  localparam int unsigned GROUPS = (CFG.num_antennas > GROUP_ANT) ? 2 : 1;
  localparam int unsigned LAST_SYM = SYMS_PER_SLOT - 1;
  localparam int unsigned WARM_CYCLES = 2 * SYMS_PER_SLOT + 1;
  localparam int unsigned CYC_W = 32;
  localparam int unsigned ENTRY_W = 8;

  // The write properties hold for any ring release, so their proof leaves
  // releases free
`ifdef INGRESS_WRITES_ONLY
  localparam bit RELEASES_FREE = 1'b1;
`else
  localparam bit RELEASES_FREE = 1'b0;
`endif

  // The event proof and the cover run cut the record queue out and assume
  // that it always has room, because the record writer has its own tests
`ifdef INGRESS_RECORDS_CUT
  localparam bit RECORDS_CUT = 1'b1;
`else
  localparam bit RECORDS_CUT = 1'b0;
`endif

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------

  // The measurement, abort, record and counter outputs belong to other checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     s_axis_iq_tready;
  logic                     ring_wr_valid;
  ring_wr_t                 ring_wr;
  logic                     meas_valid;
  meas_beat_t               meas_beat;
  logic                     sym_event_valid;
  sym_event_t               sym_event;
  logic                     abort_valid;
  abort_req_t               abort_req;
  logic                     rec_valid;
  rec_event_t               rec_event;
  logic       [        2:0] idle_inc;
  logic       [        2:0] drop_inc;
  logic                     rec_lost;
  logic                     ring_full;
  logic       [NUM_CTX-1:0] busy;
  /* verilator lint_on UNUSEDSIGNAL */

  tce_ctrl_t                ctrl;
  ctx_cfg_t   [NUM_CTX-1:0] ctx_cfg;
  logic       [      127:0] sample_data;

  // Keep users out of the contexts, so no pilot is late and no beat is idle
  always_comb begin
    ctrl                  = '0;
    ctrl.symbol_period    = 32'(symbol_period);
    ctrl.late_margin      = 32'(late_margin);
    ctrl.timer_slot_write = timer_slot_write;
    ctrl.timer_slot       = timer_slot;
    ctx_cfg               = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ctx_cfg[ctx].valid       = ctx_valid[ctx];
      ctx_cfg[ctx].loaded      = ctx_loaded[ctx];
      ctx_cfg[ctx].slot        = ctx_slot[ctx];
      ctx_cfg[ctx].carrier_prb = ctx_carrier_prb[ctx];
    end
  end

  // Leave the sample values out of the proof
`ifdef FORMAL
  assign sample_data = '0;
`else
  assign sample_data = s_axis_iq_tdata;
`endif

  tce_ingress #(
      .CFG(CFG)
  ) u_ingress (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot_tick       (slot_tick),
      .s_axis_iq_tvalid(s_axis_iq_tvalid),
      .s_axis_iq_tready(s_axis_iq_tready),
      .s_axis_iq_tdata (sample_data),
      .s_axis_iq_tuser (s_axis_iq_tuser),
      .s_axis_iq_tlast (s_axis_iq_tlast),
      .ctrl            (ctrl),
      .ctx_cfg         (ctx_cfg),
      .ctx_flush       (ctx_flush),
      .user_abort      ('0),
      .pilot_ready     ('1),
      .ring_wr_valid   (ring_wr_valid),
      .ring_wr         (ring_wr),
      .rslot_release_ls(rslot_release_ls),
      .rslot_release_eq(rslot_release_eq),
      .meas_valid      (meas_valid),
      .meas_beat       (meas_beat),
      .sym_event_valid (sym_event_valid),
      .sym_event       (sym_event),
      .abort_valid     (abort_valid),
      .abort_req       (abort_req),
      .rec_valid       (rec_valid),
      .rec_ready       (rec_ready),
      .rec_event       (rec_event),
      .idle_inc        (idle_inc),
      .drop_inc        (drop_inc),
      .rec_lost        (rec_lost),
      .ring_full       (ring_full),
      .busy            (busy)
  );

  // --------------------------------------------------------------------------
  // Inputs as the tracker sees them, one cycle later
  // --------------------------------------------------------------------------
  logic            beat_valid_q;
  // The reserved TUSER bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  iq_tuser_t       beat_user_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            beat_last_q;
  logic            tick_q;
  logic            timer_write_q;
  slot_t           timer_value_q;
  logic            beat_valid_qq;
  logic      [5:0] warm_q;

  typedef struct packed {
    logic [7:0] symbol_period;
    logic [7:0] late_margin;
  } ctrl_timing_t;

  ctrl_timing_t timing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q  <= 1'b0;
      beat_user_q   <= '0;
      beat_last_q   <= 1'b0;
      tick_q        <= 1'b0;
      timer_write_q <= 1'b0;
      timer_value_q <= '0;
      beat_valid_qq <= 1'b0;
      warm_q        <= '0;
      timing_q      <= '0;
    end else begin
      beat_valid_q  <= s_axis_iq_tvalid;
      beat_user_q   <= s_axis_iq_tuser;
      beat_last_q   <= s_axis_iq_tlast;
      tick_q        <= slot_tick;
      timer_write_q <= timer_slot_write;
      timer_value_q <= timer_slot;
      beat_valid_qq <= beat_valid_q;
      timing_q      <= '{symbol_period: symbol_period, late_margin: late_margin};
      if (warm_q != '1) begin
        warm_q <= warm_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reference model of the slot timer and binding
  // --------------------------------------------------------------------------
  slot_t                timer_q;
  logic   [  CYC_W-1:0] cycle_q;
  logic                 bound_q;
  ctx_t                 bound_ctx_q;
  logic                 flushed_q;
  beats_t               expected_q;
  logic   [ENTRY_W-1:0] open_entry_q;
  slot_t                new_slot;
  logic                 new_bound;
  ctx_t                 new_ctx;
  slot_t                now_slot;
  logic                 now_live;
  beats_t               now_expected;
  logic   [ENTRY_W-1:0] now_entry;
  logic   [  CYC_W-1:0] beat_time;

  assign new_slot = timer_write_q ? timer_value_q : timer_q + 1'b1;

  // Pick the lowest loaded context of the new slot
  always_comb begin
    new_bound = 1'b0;
    new_ctx   = '0;
    for (int ctx = NUM_CTX - 1; ctx >= 0; ctx--) begin
      if (ctx_cfg[ctx].valid && ctx_cfg[ctx].loaded && !ctx_cfg[ctx].slot_ended &&
          (ctx_cfg[ctx].slot == new_slot)) begin
        new_bound = 1'b1;
        new_ctx   = ctx_t'(ctx);
      end
    end
  end

  // Form the state seen by the beat of this cycle
  always_comb begin
    if (tick_q) begin
      now_slot     = new_slot;
      now_live     = new_bound;
      now_expected = beats_t'((GROUPS * SC_PER_PRB) * ctx_cfg[new_ctx].carrier_prb);
      now_entry    = open_entry_q + 1'b1;
      beat_time    = '0;
    end else begin
      now_slot     = timer_write_q ? timer_value_q : timer_q;
      now_live     = bound_q && !flushed_q && !ctx_flush[bound_ctx_q];
      now_expected = expected_q;
      now_entry    = open_entry_q;
      beat_time    = cycle_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q      <= '1;
      cycle_q      <= '0;
      bound_q      <= 1'b0;
      bound_ctx_q  <= '0;
      flushed_q    <= 1'b0;
      expected_q   <= '0;
      open_entry_q <= '0;
    end else begin
      timer_q <= now_slot;
      cycle_q <= (beat_time == '1) ? beat_time : beat_time + 1'b1;
      expected_q <= now_expected;
      open_entry_q <= now_entry;
      if (tick_q) begin
        bound_q     <= new_bound;
        bound_ctx_q <= new_ctx;
        flushed_q   <= 1'b0;
      end else if (bound_q && ctx_flush[bound_ctx_q]) begin
        flushed_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reference model of symbol reassembly
  // --------------------------------------------------------------------------
  logic   sym_open_q;
  slot_t  sym_slot_q;
  sym_t   sym_num_q;
  logic   storing_q;
  logic   written_q;
  beats_t index_q;
  sym_t   next_sym_q;
  logic   may_store;
  logic   must_store;
  beats_t store_index;
  logic   sym_open_d;
  slot_t  sym_slot_d;
  sym_t   sym_num_d;
  logic   storing_d;
  logic   written_d;
  beats_t index_d;
  sym_t   next_sym_d;
  logic   warm;

  assign warm = 32'(warm_q) >= WARM_CYCLES;

  always_comb begin
    logic             start;
    logic             misplaced;
    logic             late;
    logic [     12:0] window_base;
    logic [CYC_W-1:0] window;

    sym_open_d  = sym_open_q;
    sym_slot_d  = sym_slot_q;
    sym_num_d   = sym_num_q;
    storing_d   = storing_q && !tick_q && now_live;
    written_d   = written_q || ring_wr_valid;
    index_d     = index_q;
    next_sym_d  = tick_q ? '0 : next_sym_q;
    may_store   = 1'b0;
    must_store  = 1'b0;
    store_index = '0;
    start       = 1'b0;
    misplaced   = 1'b0;
    late        = 1'b0;
    window_base = '0;
    window      = '0;

    if (beat_valid_q) begin
      start = !sym_open_q || (beat_user_q.slot != sym_slot_q) || (beat_user_q.sym != sym_num_q);

      // Classify a new symbol
      if (start) begin
        sym_open_d = 1'b1;
        sym_slot_d = beat_user_q.slot;
        sym_num_d  = beat_user_q.sym;
        index_d    = '0;
        written_d  = 1'b0;
        storing_d  = 1'b0;
        if ((beat_user_q.slot == now_slot) && (beat_user_q.sym <= sym_t'(LAST_SYM)) &&
            (beat_user_q.sym >= next_sym_d)) begin
          next_sym_d = beat_user_q.sym + 1'b1;
          storing_d  = now_live;
        end
      end

      // Keep or drop the beat
      if (storing_d) begin
        misplaced   = (GROUPS == 2) ? (beat_user_q.group != index_d[0]) : beat_user_q.group;
        // The design fills its window table one symbol a cycle after reset,
        // so for the first cycles the model takes the window from that table
        window_base = (13'(sym_num_d) + 13'd1) * 13'(timing_q.symbol_period);
        if (warm) begin
          window = 32'(window_base) + 32'(timing_q.late_margin);
        end else begin
          window = u_ingress.u_timer.window_q[sym_num_d][CYC_W-1:0] |
              {CYC_W{|u_ingress.u_timer.window_q[sym_num_d][39:CYC_W]}};
        end
        late = beat_time > window;
        if (misplaced || late) begin
          storing_d = 1'b0;
        end else begin
          may_store   = 1'b1;
          must_store  = written_d && !late;
          store_index = index_d;
          index_d     = index_d + 1'b1;
          if (beat_last_q || (index_d == now_expected)) begin
            storing_d = 1'b0;
          end
        end
      end

      if (beat_last_q) begin
        sym_open_d = 1'b0;
      end
    end
  end

  // Remember what the ring write of this beat must look like
  logic                 expect_may_q;
  logic                 expect_must_q;
  beats_t               expect_index_q;
  // Entries alternate, so only the low bit picks a table
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [ENTRY_W-1:0] expect_entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  sym_t                 expect_sym_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_open_q     <= 1'b0;
      sym_slot_q     <= '0;
      sym_num_q      <= '0;
      storing_q      <= 1'b0;
      written_q      <= 1'b0;
      index_q        <= '0;
      next_sym_q     <= '0;
      expect_may_q   <= 1'b0;
      expect_must_q  <= 1'b0;
      expect_index_q <= '0;
      expect_entry_q <= '0;
      expect_sym_q   <= '0;
    end else begin
      sym_open_q     <= sym_open_d;
      sym_slot_q     <= sym_slot_d;
      sym_num_q      <= sym_num_d;
      storing_q      <= storing_d;
      written_q      <= written_d;
      index_q        <= index_d;
      next_sym_q     <= next_sym_d;
      expect_may_q   <= may_store;
      expect_must_q  <= must_store;
      expect_index_q <= store_index;
      expect_entry_q <= now_entry;
      expect_sym_q   <= sym_num_d;
    end
  end

  // --------------------------------------------------------------------------
  // Slots opened and emitted, and the ring writes of each symbol
  // --------------------------------------------------------------------------
  typedef struct packed {
    slot_t slot;
    logic  bound;
    ctx_t  ctx;
    logic  flushed;
  } entry_t;

  entry_t [         1:0]                    entry_q;
  beats_t [         1:0][SYMS_PER_SLOT-1:0] writes_q;
  rslot_t [         1:0][SYMS_PER_SLOT-1:0] wr_rslot_q;
  logic   [ ENTRY_W-1:0]                    emit_entry_q;
  sym_t                                     emit_sym_q;
  logic   [   CYC_W-1:0]                    since_tick_q;
  logic   [MAX_RING-1:0]                    announced_q;
  ctx_t   [MAX_RING-1:0]                    announced_ctx_q;
  logic   [ ENTRY_W-1:0]                    entries_open;
  entry_t                                   head;
  beats_t                                   head_writes;
  rslot_t                                   head_rslot;
  logic                                     head_bound_live;
  beats_t                                   expect_writes;
  logic   [MAX_RING-1:0]                    release_any;

  assign entries_open = open_entry_q - emit_entry_q;
  assign head = entry_q[emit_entry_q[0]];
  assign head_writes = writes_q[emit_entry_q[0]][sym_event.sym];
  assign head_rslot = wr_rslot_q[emit_entry_q[0]][sym_event.sym];
  assign head_bound_live = head.bound && !head.flushed;
  assign expect_writes = writes_q[expect_entry_q[0]][expect_sym_q];
  assign release_any = rslot_release_ls | rslot_release_eq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q         <= '0;
      entry_q[0].slot <= '1;
      writes_q        <= '0;
      wr_rslot_q      <= '0;
      emit_entry_q    <= '0;
      emit_sym_q      <= '0;
      since_tick_q    <= '0;
      announced_q     <= '0;
      announced_ctx_q <= '0;
    end else begin
      // Mark flushes of the slots not yet emitted
      for (int index = 0; index < 2; index++) begin
        if (entry_q[index].bound && ctx_flush[entry_q[index].ctx]) begin
          entry_q[index].flushed <= 1'b1;
        end
      end

      // Open an entry at each tick
      if (tick_q) begin
        entry_q[now_entry[0]] <= '{
            slot: new_slot,
            bound: new_bound,
            ctx: new_ctx,
            flushed: 1'b0
        };
        writes_q[now_entry[0]] <= '0;
        since_tick_q <= '0;
      end else if (since_tick_q != '1) begin
        since_tick_q <= since_tick_q + 1'b1;
      end

      // Count ring writes per symbol
      if (ring_wr_valid) begin
        writes_q[expect_entry_q[0]][expect_sym_q]   <= expect_writes + 1'b1;
        wr_rslot_q[expect_entry_q[0]][expect_sym_q] <= ring_wr.rslot;
      end

      // Follow the emitted events
      if (sym_event_valid) begin
        emit_sym_q <= sym_event.slot_end ? '0 : sym_event.sym + 1'b1;
        if (sym_event.slot_end) begin
          emit_entry_q <= emit_entry_q + 1'b1;
        end
      end

      // Ring slots that readers may release
      for (int slot = 0; slot < MAX_RING; slot++) begin
        if (release_any[slot] || ctx_flush[announced_ctx_q[slot]]) begin
          announced_q[slot] <= 1'b0;
        end
      end
      if (sym_event_valid && sym_event.in_ring) begin
        announced_q[sym_event.rslot]     <= 1'b1;
        announced_ctx_q[sym_event.rslot] <= sym_event.ctx;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  logic         [  CYC_W-1:0] tick_gap_q;
  ctx_cfg_t     [NUM_CTX-1:0] ctx_cfg_q;
  ctrl_timing_t               timing_in;
  logic                       rec_ready_q;
  logic                       started_q;
  logic         [NUM_CTX-1:0] cfg_held;
  logic         [NUM_CTX-1:0] cfg_legal;

  assign timing_in = '{symbol_period: symbol_period, late_margin: late_margin};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_gap_q  <= '1;
      ctx_cfg_q   <= '0;
      rec_ready_q <= 1'b1;
      started_q   <= 1'b0;
    end else begin
      tick_gap_q  <= slot_tick ? '0 : ((tick_gap_q == '1) ? tick_gap_q : tick_gap_q + 1'b1);
      ctx_cfg_q   <= ctx_cfg;
      rec_ready_q <= rec_ready;
      started_q   <= 1'b1;
    end
  end

  // Contexts hold their job, and a flush may only clear loaded
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ctx_cfg_t current;
      ctx_cfg_t previous;
      current = ctx_cfg[ctx];
      previous = ctx_cfg_q[ctx];
      cfg_legal[ctx] = (current.carrier_prb != '0) && (32'(current.carrier_prb) <= CFG.max_prb)
          && (!ctx_flush[ctx] || (current.valid && !current.loaded));
      current.loaded = 1'b0;
      previous.loaded = 1'b0;
      cfg_held[ctx]     = !started_q || ((current == previous) &&
          (!ctx_cfg[ctx].loaded || ctx_cfg_q[ctx].loaded));
    end
  end

  ticks_apart_m :
  assume property (@(posedge clk) disable iff (!rst_n)
    !slot_tick || (tick_gap_q >= CYC_W'(TICK_GAP)));

  contexts_held_m :
  assume property (@(posedge clk) disable iff (!rst_n) (cfg_held & cfg_legal) == '1);

  timing_held_m :
  assume property (@(posedge clk) disable iff (!rst_n)
    (!started_q || (timing_in == timing_q)) && (symbol_period != '0));

  releases_announced_m :
  assume property (@(posedge clk) disable iff (!rst_n)
    RELEASES_FREE ||
    (((release_any & (release_any - 1'b1)) == '0) && ((release_any & ~announced_q) == '0)));

  records_room_m :
  assume property (@(posedge clk) disable iff (!rst_n)
    !RECORDS_CUT || (u_ingress.job_free >= 6'd4));

  records_drain_m :
  assume property (@(posedge clk) disable iff (!rst_n) rec_ready || rec_ready_q);

`ifdef FORMAL
  logic initial_q = 1'b1;

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge clk) initial_q ^ rst_n);
`endif

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // The proofs split the properties in two groups to keep each cone small
`ifndef INGRESS_EVENTS_ONLY

  // Never stalls
  ready_out_of_reset_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_iq_tready);

  // Every beat is stored, counted as dropped or counted as a long symbol's
  // extra beat, once
  logic extra_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) extra_beat_q <= 1'b0;
    else extra_beat_q <= u_ingress.u_track.long_beat;
  end

  beat_accounted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ring_wr_valid || (drop_inc != '0) || extra_beat_q) == beat_valid_qq);

  beat_not_twice_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(ring_wr_valid && (drop_inc != '0)) && !(extra_beat_q && (ring_wr_valid || (drop_inc != '0))));

  // Ring writes only for beats that the model stores, at the model's position
  write_only_stored_a :
  assert property (@(posedge clk) disable iff (!rst_n) !ring_wr_valid || expect_may_q);

  write_position_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ring_wr_valid || (ring_wr.sc == sc_t'(expect_index_q >> (GROUPS - 1))));

  write_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) !expect_must_q || ring_wr_valid);

  // Writes that the write proof must be able to reach
  ring_write_c :
  cover property (@(posedge clk) disable iff (!rst_n) ring_wr_valid && expect_must_q);

  later_symbol_write_c :
  cover property (@(posedge clk) disable iff (!rst_n)
    ring_wr_valid && (expect_sym_q > 4'd1) && (expect_index_q > 13'd1));

`endif

`ifndef INGRESS_WRITES_ONLY

  // Events in symbol order, one slot at a time, for every slot
  event_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sym_event_valid || ((sym_event.sym == emit_sym_q) &&
                         (sym_event.slot_end == (sym_event.sym == sym_t'(LAST_SYM)))));

  event_of_open_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sym_event_valid || ((entries_open != '1) && (sym_event.slot == head.slot)));

  event_binding_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sym_event_valid || ((sym_event.has_job == head_bound_live) &&
                         (!sym_event.has_job || (sym_event.ctx == head.ctx))));

  two_slots_at_most_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (entries_open == '0) || (entries_open == 1) || (entries_open == '1));

  slot_emitted_in_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (since_tick_q < CYC_W'(BOUND)) || (entries_open == '0) || (entries_open == '1));

  // Events agree with the ring writes of their symbol
  event_beats_written_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(sym_event_valid && sym_event.in_ring) ||
    ((head_writes == sym_event.beats) && ((head_writes == '0) || (head_rslot == sym_event.rslot))));

  dropped_symbol_unwritten_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(sym_event_valid && !sym_event.in_ring && (sym_event.status != SYM_LATE) &&
      (sym_event.status != SYM_FLUSHED)) || (head_writes == '0));

  // Events that the event proof must be able to reach
  slot_completed_c :
  cover property (@(posedge clk) disable iff (!rst_n)
    sym_event_valid && sym_event.slot_end && sym_event.has_job);

  symbol_stored_c :
  cover property (@(posedge clk) disable iff (!rst_n)
    sym_event_valid && sym_event.in_ring && (sym_event.status == SYM_OK));

  symbol_short_c :
  cover property (@(posedge clk) disable iff (!rst_n)
    sym_event_valid && sym_event.in_ring && (sym_event.status == SYM_SHORT));

  symbol_late_c :
  cover property (@(posedge clk) disable iff (!rst_n)
    sym_event_valid && (sym_event.status == SYM_LATE) && (head_writes != '0));

  symbol_flushed_c :
  cover property (@(posedge clk) disable iff (!rst_n)
    sym_event_valid && (sym_event.status == SYM_FLUSHED));
`endif

endmodule
