// Ingress unit testbench

// The model keeps indices in int variables and indexes packed fields with them
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
module tb_ingress_core
  import tce_pkg::*;
#(
    parameter tce_cfg_t    CFG   = TCE_CFG,
    parameter int unsigned INDEX = 0
);

  localparam int NUM_ANT = CFG.num_antennas;
  localparam int G = (NUM_ANT > 4) ? 2 : 1;
  localparam int SAMPLES = (NUM_ANT < 4) ? NUM_ANT : 4;
  localparam int RING = CFG.ring_symbols;
  localparam int PERIOD = 220;
  localparam int MARGIN = 60;
  localparam int SLOT_CYCLES = 14 * PERIOD;

  typedef enum int {
    MODE_GOOD,
    MODE_MISSING,
    MODE_DUP,
    MODE_SHORT,
    MODE_MISPLACED,
    MODE_LONG,
    MODE_LATE,
    MODE_WRONG_SLOT,
    MODE_NO_LAST,
    MODE_COUNT
  } mode_e;

  logic                                                         clk;
  logic                                                         rst_n;
  logic                                                         slot_tick;
  logic                                                         tvalid;
  logic                                                         tready;
  logic       [       127:0]                                    tdata;
  logic       [        15:0]                                    tuser;
  logic                                                         tlast;
  tce_ctrl_t                                                    ctrl;
  ctx_cfg_t   [ NUM_CTX-1:0]                                    ctx_cfg;
  logic       [ NUM_CTX-1:0]                                    ctx_flush;
  logic       [ NUM_CTX-1:0][     MAX_USERS-1:0]                user_abort;
  logic       [ NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] pilot_ready;
  logic                                                         ring_wr_valid;
  ring_wr_t                                                     ring_wr;
  logic       [MAX_RING-1:0]                                    release_ls;
  logic       [MAX_RING-1:0]                                    release_eq;
  logic                                                         meas_valid;
  meas_beat_t                                                   meas_beat;
  logic                                                         sym_event_valid;
  sym_event_t                                                   sym_event;
  logic                                                         abort_valid;
  abort_req_t                                                   abort_req;
  logic                                                         rec_valid;
  logic                                                         rec_ready;
  rec_event_t                                                   rec_event;
  logic       [         2:0]                                    idle_inc;
  logic       [         2:0]                                    drop_inc;
  logic                                                         rec_lost;
  logic                                                         ring_full;
  logic       [ NUM_CTX-1:0]                                    busy;

  tce_ingress #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot_tick       (slot_tick),
      .s_axis_iq_tvalid(tvalid),
      .s_axis_iq_tready(tready),
      .s_axis_iq_tdata (tdata),
      .s_axis_iq_tuser (tuser),
      .s_axis_iq_tlast (tlast),
      .ctrl            (ctrl),
      .ctx_cfg         (ctx_cfg),
      .ctx_flush       (ctx_flush),
      .user_abort      (user_abort),
      .pilot_ready     (pilot_ready),
      .ring_wr_valid   (ring_wr_valid),
      .ring_wr         (ring_wr),
      .rslot_release_ls(release_ls),
      .rslot_release_eq(release_eq),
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

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // --------------------------------------------------------------------------
  // Model state, written from the ingress design page
  // --------------------------------------------------------------------------
  typedef struct {
    bit          has_job;
    int          ctx;
    int          epoch;
    int          slot;
    logic [13:0] mask;
    int          expected;
  } bind_t;

  bind_t              m_bind;
  bit                 m_flushed;
  int                 m_timer;
  int                 m_cycle;
  int                 m_next;
  bit                 m_told;
  bit                 m_open;
  int                 m_open_slot;
  int                 m_open_sym;
  bit                 m_storing;
  bit                 m_walk;
  user_cfg_t          m_users     [MAX_USERS];
  bit                 m_counting;
  bit                 m_long;
  int                 m_extra;
  int                 m_rslot;
  bit                 m_pilot;
  int                 m_pidx;
  int                 m_index;
  int                 m_count;
  int                 m_emit_ptr;
  bit                 m_free      [     RING];
  int                 m_owner     [     RING];
  bit                 m_valid_prev[  NUM_CTX];

  // Inputs held for one cycle, as the input stage does
  bit                 d_beat;
  logic       [127:0] d_data;
  iq_tuser_t          d_user;
  bit                 d_last;
  bit                 d_tick;
  bit                 d_twrite;
  int                 d_tvalue;

  // Expected streams
  ring_wr_t           exp_wr      [        $];
  meas_beat_t         exp_meas    [        $];
  sym_event_t         exp_ev      [        $];
  int                 exp_rec     [string];
  int                 got_rec     [string];
  int                 exp_abort   [string];
  int                 got_abort   [string];
  longint             exp_idle;
  longint             exp_drop;
  longint             got_idle;
  longint             got_drop;
  int                 exp_full;
  int                 got_full;
  int                 errors;
  int                 events_seen;
  int                 writes_seen;

  function automatic string rec_key(rec_code_e code, int ctx, int slot, bit all_users, int user,
                                    int sym, int count);
    // Context is informative in whole-slot records and is left out of their key
    if (all_users) ctx = 0;
    return $sformatf(
        "%s ctx%0d slot%0d all%0d user%0d sym%0d count%0d",
        code.name(),
        ctx,
        slot,
        all_users,
        user,
        sym,
        count
    );
  endfunction

  function automatic void add_rec(rec_code_e code, int ctx, int slot, bit all_users, int user,
                                  int sym, int count);
    string key = rec_key(code, ctx, slot, all_users, user, sym, count);
    if (exp_rec.exists(key)) exp_rec[key]++;
    else exp_rec[key] = 1;
  endfunction

  function automatic void add_abort(int ctx, logic [15:0] users, rec_code_e code);
    string key = $sformatf("ctx%0d users%04h %s", ctx, users, code.name());
    if (exp_abort.exists(key)) exp_abort[key]++;
    else exp_abort[key] = 1;
  endfunction

  // Count records go to the lowest of the users that share a PRB, aborted or not
  function automatic bit counted(int ctx, int user, int sym);
    user_cfg_t entry = ctx_cfg[ctx].users[user];
    if (!entry.valid || int'(entry.sym_first) > sym || sym > int'(entry.sym_last)) return 0;
    for (int other = 0; other < user; other++) begin
      if (ctx_cfg[ctx].users[other].valid && ctx_cfg[ctx].users[other].prb_start == entry.prb_start)
        return 0;
    end
    return 1;
  endfunction

  // Flushed count records of the data symbols whose events have not left
  function automatic void flush_records(int ctx, int slot, logic [13:0] waiting);
    for (int user = 0; user < MAX_USERS; user++) begin
      user_cfg_t entry = ctx_cfg[ctx].users[user];
      int symbols = 0;
      int first = -1;
      if (!counted(ctx, user, entry.sym_first)) continue;
      for (int sym = int'(entry.sym_first); sym <= int'(entry.sym_last); sym++) begin
        if (!waiting[sym]) continue;
        symbols++;
        if (first < 0) first = sym;
      end
      if (symbols != 0) begin
        add_rec(REC_COUNT_FLUSHED, ctx, slot, 0, user, first,
                symbols * 12 * int'(entry.prb_count) * NUM_ANT);
      end
    end
  endfunction

  function automatic bit eligible(int ctx, int user, int sym);
    user_cfg_t entry = ctx_cfg[ctx].users[user];
    return entry.valid && (int'(entry.sym_first) <= sym) && (sym <= int'(entry.sym_last)) &&
        !user_abort[ctx][user];
  endfunction

  // Records of one job, formed from the context as it stands
  function automatic void job_records(string kind, int ctx, int slot, int sym, sym_status_e status,
                                      bit pilot, int beats, bit first, logic [15:0] users);
    logic [15:0] lost_mask = '0;
    bit user_loop = 0;
    case (kind)
      "symbol": begin
        case (status)
          SYM_MISSING: add_rec(REC_SYM_MISSING, ctx, slot, 1, 0, sym, 1);
          SYM_SHORT: add_rec(REC_SYM_SHORT, ctx, slot, 1, 0, sym, 1);
          SYM_LATE: add_rec(REC_SYM_LATE, ctx, slot, 1, 0, sym, 1);
          default: ;
        endcase
        user_loop = status inside {SYM_MISSING, SYM_SHORT, SYM_LATE, SYM_FLUSHED};
      end
      "dup": begin
        add_rec(REC_SYM_DUP, ctx, slot, 1, 0, sym, 1);
        user_loop = pilot;
      end
      "wrong": add_rec(REC_SYM_LATE, ctx, slot, 1, 0, sym, 1);
      "nojob": begin
        if (first) add_rec(REC_NO_JOB, ctx, slot, 1, 0, sym, 1);
        if (beats != 0) add_rec(REC_COUNT_NO_JOB, ctx, slot, 1, 0, sym, beats * SAMPLES);
      end
      "late": begin
        for (int user = 0; user < MAX_USERS; user++) begin
          if (users[user]) add_rec(REC_PILOT_LATE, ctx, slot, 0, user, sym, 1);
        end
      end
      default: ;
    endcase
    if (!user_loop) return;
    for (int user = 0; user < MAX_USERS; user++) begin
      user_cfg_t entry = ctx_cfg[ctx].users[user];
      int lo;
      int hi;
      int kept;
      int lost;
      if (pilot ? !eligible(ctx, user, sym) : !counted(ctx, user, sym)) continue;
      if (pilot) begin
        add_rec(REC_PILOT_LOST, ctx, slot, 0, user, sym, 1);
        lost_mask[user] = 1;
        continue;
      end
      lo   = 12 * int'(entry.prb_start);
      hi   = lo + 12 * int'(entry.prb_count);
      kept = beats / G;
      if (kept < lo) kept = lo;
      if (kept > hi) kept = hi;
      lost = (status == SYM_SHORT) ? hi - kept : hi - lo;
      if (lost != 0) add_rec(REC_COUNT_SYMBOL, ctx, slot, 0, user, sym, lost * NUM_ANT);
    end
    if (lost_mask != 0) add_abort(ctx, lost_mask, REC_PILOT_LOST);
  endfunction

  // Emit the event of one symbol as the emitter would
  sym_status_e m_status   [14];
  int          m_res_rslot[14];
  bit          m_res_ring [14];
  int          m_res_beats[14];
  bit          m_known    [14];

  function automatic void emit_upto(int limit);
    while (m_emit_ptr < limit) begin
      sym_event_t  ev = '0;
      bit          live = m_bind.has_job && !m_flushed;
      sym_status_e status = m_known[m_emit_ptr] ? m_status[m_emit_ptr] : SYM_MISSING;
      bit          in_ring = m_known[m_emit_ptr] ? m_res_ring[m_emit_ptr] : 0;
      if (m_bind.has_job && !live) begin
        status  = SYM_FLUSHED;
        in_ring = 0;
      end
      ev.ctx = m_bind.ctx;
      ev.has_job = live;
      ev.slot = m_bind.slot;
      ev.sym = m_emit_ptr;
      ev.rslot = m_known[m_emit_ptr] ? m_res_rslot[m_emit_ptr] : 0;
      ev.in_ring = in_ring;
      ev.is_pilot = live && m_bind.mask[m_emit_ptr];
      ev.pidx = $countones(m_bind.mask & ((14'(1) << m_emit_ptr) - 14'(1)));
      ev.status = status;
      ev.beats = m_known[m_emit_ptr] ? m_res_beats[m_emit_ptr] : 0;
      ev.slot_end = (m_emit_ptr == 13);
      exp_ev.push_back(ev);
      if (live && status != SYM_OK) begin
        job_records("symbol", m_bind.ctx, m_bind.slot, m_emit_ptr, status, m_bind.mask[m_emit_ptr],
                    ev.beats, 0, 0);
      end
      m_emit_ptr++;
    end
  endfunction

  function automatic void result(int sym, sym_status_e status, int rslot, bit in_ring, int beats);
    m_known[sym] = 1;
    m_status[sym] = status;
    m_res_rslot[sym] = rslot;
    m_res_ring[sym] = in_ring;
    m_res_beats[sym] = beats;
    emit_upto(sym + 1);
  endfunction

  function automatic void model_reset();
    m_bind = '{has_job: 0, ctx: 0, epoch: 0, slot: 255, mask: 0, expected: 0};
    m_flushed = 0;
    m_timer = 255;
    m_cycle = 0;
    m_next = 0;
    m_told = 0;
    m_open = 0;
    m_storing = 0;
    m_walk = 0;
    m_counting = 0;
    m_long = 0;
    m_emit_ptr = 0;
    foreach (m_known[sym]) m_known[sym] = 0;
    foreach (m_free[slot]) m_free[slot] = 1;
    foreach (m_owner[slot]) m_owner[slot] = 0;
    foreach (m_valid_prev[ctx]) m_valid_prev[ctx] = 0;
    d_beat   = 0;
    d_tick   = 0;
    d_twrite = 0;
    exp_wr.delete();
    exp_meas.delete();
    exp_ev.delete();
  endfunction

  function automatic int lowest_free();
    for (int slot = 0; slot < RING; slot++) if (m_free[slot]) return slot;
    return -1;
  endfunction

  function automatic bit next_loaded();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (ctx_cfg[ctx].valid && ctx_cfg[ctx].loaded &&
          int'(ctx_cfg[ctx].slot) == ((m_bind.slot + 1) % 256))
        return 1;
    end
    return 0;
  endfunction

  function automatic bit ctx_holds(int ctx);
    for (int slot = 0; slot < RING; slot++) if (hold[slot] && hold_ctx[slot] == ctx) return 1;
    return 0;
  endfunction

  function automatic bit prb_in_alloc(int prb, int sym);
    for (int user = 0; user < MAX_USERS; user++) begin
      user_cfg_t entry = m_users[user];
      if (entry.valid && int'(entry.sym_first) <= sym && sym <= int'(entry.sym_last) &&
          prb >= int'(entry.prb_start) &&
          prb < int'(entry.prb_start) + int'(entry.prb_count))
        return 1;
    end
    return 0;
  endfunction

  // One clock edge of the model
  function automatic void model_edge();
    bit                  flush_hit;
    bit                  self_free                          [RING];
    int                  alloc = -1;
    bit                  live;
    logic [MAX_RING-1:0] releases = release_ls | release_eq;
    foreach (self_free[slot]) self_free[slot] = 0;

    // Flush of the bound context
    flush_hit = m_bind.has_job && !m_flushed && ctx_flush[m_bind.ctx];
    if (flush_hit) begin
      logic [13:0] waiting = 0;
      for (int sym = m_emit_ptr; sym < 14; sym++) waiting[sym] = !m_bind.mask[sym];
      flush_records(m_bind.ctx, m_bind.slot, waiting);
      m_flushed = 1;
      if (m_open && m_storing) begin
        m_storing = 0;
        m_walk = 1;
        result(m_open_sym, SYM_FLUSHED, m_rslot, 0, 0);
      end
    end

    // Tick
    if (d_tick) begin
      int new_slot = d_twrite ? d_tvalue : (m_timer + 1) % 256;
      if (m_open && m_storing) begin
        self_free[m_rslot] = 1;
        result(m_open_sym, SYM_LATE, m_rslot, 0, 0);
      end
      if (m_open && m_counting) begin
        job_records("nojob", m_bind.ctx, m_bind.slot, m_open_sym, SYM_OK, 0, m_count, !m_told, 0);
      end
      if (m_open && m_long)
        add_rec(REC_SYM_LONG, m_bind.ctx, m_bind.slot, 1, 0, m_open_sym, m_extra * SAMPLES);
      m_storing  = 0;
      m_walk     = 0;
      m_counting = 0;
      m_long     = 0;
      emit_upto(14);
      m_bind = '{has_job: 0, ctx: 0, epoch: 0, slot: new_slot, mask: 0, expected: 0};
      foreach (m_users[user]) m_users[user] = '0;
      for (int ctx = NUM_CTX - 1; ctx >= 0; ctx--) begin
        if (ctx_cfg[ctx].valid && ctx_cfg[ctx].loaded && !ctx_cfg[ctx].slot_ended &&
            int'(ctx_cfg[ctx].slot) == new_slot) begin
          m_bind = '{
              has_job: 1,
              ctx: ctx,
              epoch: ctx_cfg[ctx].epoch,
              slot: new_slot,
              mask: ctx_cfg[ctx].pilot_mask,
              expected: 12 * G * ctx_cfg[ctx].carrier_prb
          };
          foreach (m_users[user]) m_users[user] = ctx_cfg[ctx].users[user];
        end
      end
      m_flushed = 0;
      m_next = 0;
      m_told = 0;
      m_timer = new_slot;
      m_emit_ptr = 0;
      foreach (m_known[sym]) m_known[sym] = 0;
    end else if (d_twrite) begin
      m_timer = d_tvalue;
    end
    live = m_bind.has_job && !m_flushed;

    // Beat
    if (d_beat) begin
      int beat_time = d_tick ? 0 : m_cycle;
      int sym = d_user.sym;
      bit start = !m_open || d_user.slot != m_open_slot || d_user.sym != m_open_sym;
      bit stored = 0;
      bit lost = 0;
      if (start && m_open) begin
        if (m_storing) result(m_open_sym, SYM_SHORT, m_rslot, 1, m_index);
        if (m_counting) begin
          job_records("nojob", m_bind.ctx, m_bind.slot, m_open_sym, SYM_OK, 0, m_count, !m_told, 0);
          m_told = 1;
        end
        if (m_long)
          add_rec(REC_SYM_LONG, m_bind.ctx, m_bind.slot, 1, 0, m_open_sym, m_extra * SAMPLES);
        m_storing  = 0;
        m_counting = 0;
        m_long     = 0;
      end
      if (start) begin
        m_open = 1;
        m_open_slot = d_user.slot;
        m_open_sym = sym;
        m_index = 0;
        m_count = 0;
        m_walk = 0;
        m_pilot = (sym < 14) ? m_bind.mask[sym] : 0;
        m_pidx = $countones(m_bind.mask & ((14'(1) << sym) - 14'(1)));
        if (int'(d_user.slot) != m_timer || sym > 13) begin
          job_records("wrong", m_bind.ctx, d_user.slot, sym, SYM_OK, 0, 0, 0, 0);
        end else if (sym < m_next) begin
          if (live) job_records("dup", m_bind.ctx, m_bind.slot, sym, SYM_OK, m_pilot, 0, 0, 0);
          else m_counting = !m_bind.has_job;
        end else begin
          emit_upto(sym);
          m_next = sym + 1;
          if (!live) begin
            result(sym, m_bind.has_job ? SYM_FLUSHED : SYM_NO_JOB, 0, 0, 0);
            m_counting = !m_bind.has_job;
            m_walk = m_bind.has_job;
          end else if (lowest_free() < 0) begin
            result(sym, SYM_FLUSHED, 0, 0, 0);
            exp_full++;
            m_walk = 1;
          end else begin
            int free_count = 0;
            foreach (m_free[slot]) free_count += m_free[slot];
            alloc = lowest_free();
            m_rslot = alloc;
            m_storing = 1;
            if (free_count == 1 && (sym < 13 || next_loaded())) exp_full++;
            if (m_pilot) begin
              logic [15:0] late_users = 0;
              for (int user = 0; user < MAX_USERS; user++) begin
                if (eligible(m_bind.ctx, user, sym) && !pilot_ready[m_bind.ctx][m_pidx][user])
                  late_users[user] = 1;
              end
              if (late_users != 0) begin
                add_abort(m_bind.ctx, late_users, REC_PILOT_LATE);
                job_records("late", m_bind.ctx, m_bind.slot, sym, SYM_OK, 1, 0, 0, late_users);
              end
            end
          end
        end
      end

      // Store or drop
      if (m_storing) begin
        bit misplaced = (G == 2) ? (d_user.group != m_index[0]) : d_user.group;
        bit late = beat_time > (m_open_sym + 1) * PERIOD + MARGIN;
        if (misplaced) begin
          m_storing = 0;
          m_walk = 1;
          result(m_open_sym, SYM_SHORT, m_rslot, 1, m_index);
        end else if (late) begin
          m_storing = 0;
          m_walk = 1;
          self_free[m_rslot] = 1;
          result(m_open_sym, SYM_LATE, m_rslot, 0, 0);
        end else begin
          ring_wr_t   wr;
          meas_beat_t meas;
          int         sc = m_index / G;
          stored = 1;
          wr.rslot = m_rslot;
          wr.sc = sc;
          wr.group = (G == 2) ? d_user.group : 1'b0;
          wr.first = m_index == 0;
          wr.sample = d_data;
          exp_wr.push_back(wr);
          if (m_pilot) begin
            meas.ctx = m_bind.ctx;
            meas.sym = m_open_sym;
            meas.pidx = m_pidx;
            meas.sc = sc;
            meas.group = wr.group;
            meas.first = wr.first;
            meas.last = (m_index + 1 == m_bind.expected);
            meas.sample = d_data;
            exp_meas.push_back(meas);
          end
          if (!prb_in_alloc(sc / 12, m_open_sym)) exp_idle += SAMPLES;
          m_index++;
          if (d_last) begin
            m_storing = 0;
            result(m_open_sym, (m_index == m_bind.expected) ? SYM_OK : SYM_SHORT, m_rslot, 1,
                   m_index);
          end else if (m_index == m_bind.expected) begin
            m_storing = 0;
            m_long = 1;
            m_extra = 0;
            result(m_open_sym, SYM_LONG, m_rslot, 1, m_index);
          end
        end
      end

      // A walked beat inside an active allocation goes to a count record or is a pilot
      if (m_walk && m_index != m_bind.expected) begin
        lost = prb_in_alloc(m_index / G / 12, m_open_sym);
        m_index++;
      end
      // Beats beyond the expected count go to the long-symbol record
      if (m_long && !stored) begin
        m_extra++;
        lost = 1;
      end
      if (!stored && !lost) exp_drop += SAMPLES;
      if (m_counting && m_count < 65535) m_count++;
      if (d_last) begin
        m_open = 0;
        if (m_counting) begin
          job_records("nojob", m_bind.ctx, m_bind.slot, m_open_sym, SYM_OK, 0, m_count, !m_told, 0);
          m_told = 1;
          m_counting = 0;
        end else if (m_long) begin
          add_rec(REC_SYM_LONG, m_bind.ctx, m_bind.slot, 1, 0, m_open_sym, m_extra * SAMPLES);
          m_long = 0;
        end
      end
    end

    // Cycle count
    if (d_tick) m_cycle = 1;
    else m_cycle++;

    // Ring slot frees, then the allocation
    for (int slot = 0; slot < RING; slot++) begin
      int owner = m_owner[slot];
      if (releases[slot] || self_free[slot] || ctx_flush[owner] ||
          (m_valid_prev[owner] && !ctx_cfg[owner].valid))
        m_free[slot] = 1;
    end
    if (alloc >= 0) begin
      m_free[alloc]  = 0;
      m_owner[alloc] = m_bind.ctx;
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) m_valid_prev[ctx] = ctx_cfg[ctx].valid;

    // Take this edge's inputs for the next one
    d_beat   = tvalid && tready;
    d_data   = tdata;
    d_user   = tuser;
    d_last   = tlast;
    d_tick   = slot_tick;
    d_twrite = ctrl.timer_slot_write;
    d_tvalue = ctrl.timer_slot;
  endfunction

  // --------------------------------------------------------------------------
  // Compare the DUT outputs with the model
  // --------------------------------------------------------------------------
  int status_seen[sym_status_e];
  rec_code_e covered_codes[] = '{
      REC_SYM_MISSING,
      REC_SYM_SHORT,
      REC_SYM_LONG,
      REC_SYM_DUP,
      REC_SYM_LATE,
      REC_PILOT_LATE,
      REC_PILOT_LOST,
      REC_NO_JOB,
      REC_COUNT_NO_JOB,
      REC_COUNT_SYMBOL,
      REC_COUNT_FLUSHED
  };
  int code_seen[rec_code_e];

  function automatic void check_event(sym_event_t got);
    sym_event_t exp;
    bit bad;
    events_seen++;
    if (status_seen.exists(got.status)) status_seen[got.status]++;
    else status_seen[got.status] = 1;
    if (exp_ev.size() == 0) begin
      errors++;
      $display("ERROR [%0t] unexpected event slot %0d sym %0d status %s", $time, got.slot, got.sym,
               got.status.name());
      return;
    end
    exp = exp_ev.pop_front();
    bad = got.has_job != exp.has_job || got.slot != exp.slot || got.sym != exp.sym ||
        got.status != exp.status || got.in_ring != exp.in_ring || got.is_pilot != exp.is_pilot ||
        got.beats != exp.beats || got.slot_end != exp.slot_end ||
        (exp.has_job && got.ctx != exp.ctx) || (exp.in_ring && got.rslot != exp.rslot) ||
        (exp.is_pilot && got.pidx != exp.pidx);
    if (bad) begin
      errors++;
      $display("ERROR [%0t] event got slot %0d sym %0d %s job %0b ring %0b/%0d beats %0d end %0b",
               $time, got.slot, got.sym, got.status.name(), got.has_job, got.in_ring, got.rslot,
               got.beats, got.slot_end);
      $display("      expected slot %0d sym %0d %s job %0b ring %0b/%0d beats %0d end %0b",
               exp.slot, exp.sym, exp.status.name(), exp.has_job, exp.in_ring, exp.rslot,
               exp.beats, exp.slot_end);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      // DUT outputs of the previous cycle
      if (ring_wr_valid) begin
        writes_seen++;
        if (exp_wr.size() == 0) begin
          errors++;
          $display("ERROR [%0t] unexpected ring write rslot %0d sc %0d", $time, ring_wr.rslot,
                   ring_wr.sc);
        end else begin
          ring_wr_t exp;
          exp = exp_wr.pop_front();
          if (ring_wr !== exp) begin
            errors++;
            $display("ERROR [%0t] ring write rslot %0d sc %0d group %0d, expected %0d %0d %0d",
                     $time, ring_wr.rslot, ring_wr.sc, ring_wr.group, exp.rslot, exp.sc, exp.group);
          end
        end
      end
      if (meas_valid) begin
        if (exp_meas.size() == 0) begin
          errors++;
          $display("ERROR [%0t] unexpected measurement beat", $time);
        end else begin
          meas_beat_t exp;
          exp = exp_meas.pop_front();
          if (meas_beat !== exp) begin
            errors++;
            $display("ERROR [%0t] measurement beat sym %0d sc %0d last %0b, expected %0d %0d %0b",
                     $time, meas_beat.sym, meas_beat.sc, meas_beat.last, exp.sym, exp.sc, exp.last);
          end
        end
      end
      if (sym_event_valid) check_event(sym_event);
      if (rec_valid && rec_ready) begin
        string key;
        key = rec_key(
          rec_event.code,
          rec_event.ctx,
          rec_event.slot,
          rec_event.all_users,
          rec_event.user,
          rec_event.sym,
          rec_event.count
        );
        if (got_rec.exists(key)) got_rec[key]++;
        else got_rec[key] = 1;
        if (code_seen.exists(rec_event.code)) code_seen[rec_event.code]++;
        else code_seen[rec_event.code] = 1;
      end
      if (abort_valid) begin
        string key;
        key =
            $sformatf("ctx%0d users%04h %s", abort_req.ctx, abort_req.users, abort_req.code.name());
        if (got_abort.exists(key)) got_abort[key]++;
        else got_abort[key] = 1;
      end
      got_idle += idle_inc;
      got_drop += drop_inc;
      got_full += ring_full;

      // Ring slot bitmap against the model, before this edge
      for (int slot = 0; slot < RING; slot++) begin
        if (dut.u_rslots.free_q[slot] != m_free[slot]) begin
          errors++;
          $display("ERROR [%0t] ring slot %0d free %0b, expected %0b", $time, slot,
                   dut.u_rslots.free_q[slot], m_free[slot]);
        end
      end

      model_edge();
    end
  end

  // --------------------------------------------------------------------------
  // Job side: contexts, pilots, aborts and releases
  // --------------------------------------------------------------------------
  int epoch_count;
  int busy_low          [NUM_CTX];
  bit ctx_done          [NUM_CTX];
  int release_due       [   RING];
  bit release_pilot     [   RING];
  int release_delay_max;
  int release_pending;
  bit hold              [   RING];
  int hold_ctx          [   RING];
  bit end_seen          [NUM_CTX];

  function automatic void load_context(int ctx, int slot);
    ctx_cfg_t cfg = '0;
    int prb = 0;
    int carrier = 4 + $urandom_range(2);
    int users = 1 + $urandom_range(3);
    int pilots = 1 + $urandom_range(3);
    cfg.valid = 1;
    cfg.loaded = 1;
    cfg.epoch = ++epoch_count;
    cfg.slot = slot;
    cfg.carrier_prb = carrier;
    while ($countones(cfg.pilot_mask) < pilots) cfg.pilot_mask[$urandom_range(13)] = 1;
    cfg.num_users = users;
    for (int user = 0; user < users && prb < carrier; user++) begin
      int count = 1 + $urandom_range(carrier - prb - 1 < 2 ? carrier - prb - 1 : 2);
      int first = $urandom_range(6);
      // Share the previous user's PRBs now and then
      if (user > 0 && $urandom_range(3) == 0) begin
        cfg.users[user] = cfg.users[user-1];
        continue;
      end
      cfg.users[user].valid = 1;
      cfg.users[user].prb_start = prb;
      cfg.users[user].prb_count = count;
      cfg.users[user].sym_first = first;
      cfg.users[user].sym_last = first + 7 +
          $urandom_range(13 - first - 7 < 0 ? 0 : 13 - first - 7);
      prb += count + $urandom_range(1);
    end
    ctx_cfg[ctx] = cfg;
    user_abort[ctx] = '0;
    if ($urandom_range(9) == 0) user_abort[ctx][0] = 1;
    for (int pidx = 0; pidx < MAX_PILOT_SYMS; pidx++) begin
      for (int user = 0; user < MAX_USERS; user++) begin
        pilot_ready[ctx][pidx][user] = ($urandom_range(7) != 0);
      end
    end
    ctx_done[ctx] = 0;
  endfunction

  // Mark ended slots, release finished contexts and return ring slots
  always @(negedge clk) begin
    if (!rst_n) begin
      release_ls = '0;
      release_eq = '0;
      foreach (release_due[slot]) release_due[slot] = -1;
      foreach (hold[slot]) hold[slot] = 0;
      foreach (busy_low[ctx]) busy_low[ctx] = 0;
      foreach (end_seen[ctx]) end_seen[ctx] = 0;
    end else begin
      release_ls = '0;
      release_eq = '0;
      foreach (release_due[slot]) begin
        if (release_due[slot] == 0 && hold[slot]) begin
          if (release_pilot[slot]) release_ls[slot] = 1;
          else release_eq[slot] = 1;
          hold[slot] = 0;
        end
        if (release_due[slot] >= 0) release_due[slot]--;
      end
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (end_seen[ctx]) ctx_cfg[ctx].slot_ended = 1'b1;
        end_seen[ctx] = 0;
        busy_low[ctx] = busy[ctx] ? 0 : busy_low[ctx] + 1;
        if (ctx_cfg[ctx].valid && ctx_done[ctx] && busy_low[ctx] >= 2 && !ctx_holds(ctx)) begin
          ctx_cfg[ctx].valid  = 0;
          ctx_cfg[ctx].loaded = 0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && sym_event_valid && sym_event.has_job) begin
      if (sym_event.slot_end) begin
        end_seen[sym_event.ctx] = 1;
        ctx_done[sym_event.ctx] = 1;
      end
      if (sym_event.in_ring) begin
        release_due[sym_event.rslot] = (release_delay_max < 0) ? -1 :
            $urandom_range(release_delay_max) + 2;
        release_pilot[sym_event.rslot] = sym_event.is_pilot;
        hold[sym_event.rslot] = 1;
        hold_ctx[sym_event.rslot] = sym_event.ctx;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sample source
  // --------------------------------------------------------------------------
  int slot_number;
  int tick_time;
  int now;
  int beat_rate;
  int flush_chance;
  int fault_chance;
  int job_chance;
  int timer_write_slot;
  bit dup_storm;
  localparam int STORM_BEATS = 120;

  always @(posedge clk) now++;

  task automatic send_beat(int slot, int sym, int group, bit last, int rate);
    while ($urandom_range(
        99
    ) >= rate) begin
      tvalid = 1'b0;
      @(negedge clk);
    end
    tvalid = 1'b1;
    tuser  = {3'b000, 1'(group), 4'(sym), 8'(slot)};
    tlast  = last;
    for (int lane = 0; lane < 4; lane++) tdata[32*lane+:32] = $urandom;
    @(negedge clk);
    tvalid = 1'b0;
  endtask

  task automatic wait_until(int cycle);
    while (now - tick_time < cycle) @(negedge clk);
  endtask

  // Send one symbol with the chosen fault
  task automatic send_symbol(int slot, int sym, mode_e mode, int beats, int flush_ctx);
    int fault_at = $urandom_range(beats - 2);
    int total = beats;
    int field_slot = slot;
    int rate = beat_rate;
    if (mode == MODE_MISSING) return;
    // Keep a misplaced group clear of the flush, whose order against the
    // symbol's event is not modeled
    if (flush_ctx >= 0 && fault_at >= beats / 2 - 4 && fault_at <= beats / 2)
      fault_at = beats / 2 + 2;
    if (mode == MODE_LATE) wait_until((sym + 1) * PERIOD + MARGIN - beats / 2);
    else wait_until(sym * PERIOD + 4 + $urandom_range(16));
    if (mode == MODE_LONG) total = beats + 1 + $urandom_range(5);
    if (mode == MODE_SHORT) total = fault_at + 1;
    if (mode == MODE_WRONG_SLOT) field_slot = (slot + 3) % 256;
    for (int index = 0; index < total; index++) begin
      int group = index % G;
      bit last = (index == total - 1) && (mode != MODE_NO_LAST);
      if (mode == MODE_MISPLACED && index == fault_at) group = (G == 2) ? 1 - group : 1;
      if (flush_ctx >= 0 && index == beats / 2) begin
        ctx_flush[flush_ctx] = 1'b1;
        send_beat(field_slot, sym, group, last, 100);
        ctx_flush[flush_ctx] = 1'b0;
        ctx_done[flush_ctx]  = 1;
        foreach (hold[held]) if (hold_ctx[held] == flush_ctx) hold[held] = 0;
        continue;
      end
      send_beat(field_slot, sym, group, last, rate);
    end
    if (mode == MODE_DUP) begin
      for (int index = 0; index < beats; index++) begin
        send_beat(field_slot, sym, index % G, index == beats - 1, rate);
      end
    end
    // One-beat duplicates of two symbols while the records are held, so that
    // the record job queue fills and the tracker jobs merge
    if (dup_storm && sym == 5) begin
      int storm_syms[$];
      // Take data symbols, because the testbench does not apply the aborts
      // that a pilot duplicate requests, so each would abort its users again
      for (int below = 0; below < 5; below++) if (!m_bind.mask[below]) storm_syms.push_back(below);
      rec_stall = 1'b1;
      for (int index = 0; index < STORM_BEATS; index++) begin
        send_beat(field_slot, storm_syms[index%storm_syms.size()], 0, 1'b1, 100);
      end
      repeat (50) @(negedge clk);
      rec_stall = 1'b0;
    end
  endtask

  // One slot of traffic, with the job for the following slot loaded meanwhile
  task automatic run_slot();
    int ctx = -1;
    int beats;
    int flush_sym = -1;
    bit quiet_after_flush;
    int next_slot = (slot_number + 1) % 256;
    // Tick that starts the slot
    wait_until(SLOT_CYCLES + 40);
    @(negedge clk);
    slot_tick = 1'b1;
    @(negedge clk);
    slot_tick   = 1'b0;
    tick_time   = now - 1;
    slot_number = next_slot;
    for (int index = 0; index < NUM_CTX; index++) begin
      if (ctx_cfg[index].valid && ctx_cfg[index].loaded && ctx_cfg[index].slot == slot_number)
        ctx = index;
    end
    beats = (ctx >= 0) ? 12 * G * ctx_cfg[ctx].carrier_prb : 12 * G * 3;
    if (ctx >= 0 && $urandom_range(99) < flush_chance) flush_sym = $urandom_range(12);
    quiet_after_flush = $urandom_range(1);
    for (int sym = 0; sym < 14; sym++) begin
      mode_e mode = MODE_GOOD;
      if ($urandom_range(99) < fault_chance) mode = mode_e'(1 + $urandom_range(MODE_COUNT - 2));
      if (sym == 13 && mode == MODE_NO_LAST) mode = MODE_GOOD;
      // After a flush the source may go quiet for the rest of the slot
      if (flush_sym >= 0 && sym > flush_sym && quiet_after_flush) mode = MODE_MISSING;
      send_symbol(slot_number, sym, mode, beats, (sym == flush_sym) ? ctx : -1);
      // Write the slot timer once, after symbol 10 of the chosen slot
      if (sym == 10 && timer_write_slot == slot_number) begin
        ctrl.timer_slot = 8'd100;
        ctrl.timer_slot_write = 1'b1;
        @(negedge clk);
        ctrl.timer_slot_write = 1'b0;
        slot_number = 100;
        timer_write_slot = -1;
        for (int index = 0; index < NUM_CTX; index++) begin
          if (ctx_cfg[index].valid && index != ctx) ctx_done[index] = 1;
        end
        $display("[%0t] slot timer written to 100", $time);
      end
      // Load the job of the next slot halfway through
      if (sym == 7 && $urandom_range(99) < job_chance) begin
        for (int index = 0; index < NUM_CTX; index++) begin
          if (!ctx_cfg[index].valid) begin
            load_context(index, (slot_number + 1) % 256);
            break;
          end
        end
      end
    end
  endtask

  task automatic drain(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic compare_totals(string phase);
    foreach (exp_rec[key]) begin
      if (!got_rec.exists(key) || got_rec[key] != exp_rec[key]) begin
        errors++;
        $display("ERROR %s: record %s expected %0d got %0d", phase, key, exp_rec[key],
                 got_rec.exists(key) ? got_rec[key] : 0);
      end
    end
    foreach (got_rec[key]) begin
      if (!exp_rec.exists(key)) begin
        errors++;
        $display("ERROR %s: unexpected record %s x%0d", phase, key, got_rec[key]);
      end
    end
    foreach (exp_abort[key]) begin
      if (!got_abort.exists(key) || got_abort[key] != exp_abort[key]) begin
        errors++;
        $display("ERROR %s: abort %s expected %0d got %0d", phase, key, exp_abort[key],
                 got_abort.exists(key) ? got_abort[key] : 0);
      end
    end
    foreach (got_abort[key]) begin
      if (!exp_abort.exists(key)) begin
        errors++;
        $display("ERROR %s: unexpected abort %s", phase, key);
      end
    end
    if (exp_idle != got_idle || exp_drop != got_drop || exp_full != got_full) begin
      errors++;
      $display("ERROR %s: idle %0d/%0d drop %0d/%0d ring_full %0d/%0d (got/expected)", phase,
               got_idle, exp_idle, got_drop, exp_drop, got_full, exp_full);
    end
    if (exp_wr.size() != 0 || exp_meas.size() != 0 || exp_ev.size() != 0) begin
      errors++;
      $display("ERROR %s: %0d writes, %0d measurement beats, %0d events missing", phase,
               exp_wr.size(), exp_meas.size(), exp_ev.size());
    end
    $display(
        "[%0t] %s: %0d events, %0d ring writes, %0d record kinds, idle %0d, drop %0d, ring_full %0d",
        $time, phase, events_seen, writes_seen, exp_rec.size(), got_idle, got_drop, got_full);
    exp_rec.delete();
    got_rec.delete();
    exp_abort.delete();
    got_abort.delete();
    exp_idle = 0;
    got_idle = 0;
    exp_drop = 0;
    got_drop = 0;
    exp_full = 0;
    got_full = 0;
  endtask

  task automatic check_ring_empty(string phase);
    for (int slot = 0; slot < RING; slot++) begin
      if (!dut.u_rslots.free_q[slot] || !m_free[slot]) begin
        errors++;
        $display("ERROR %s: ring slot %0d still held (dut %0b model %0b)", phase, slot,
                 !dut.u_rslots.free_q[slot], !m_free[slot]);
      end
    end
  endtask

  // Record back-pressure
  bit rec_stall;
  int merges_seen;

  always @(negedge clk) rec_ready = !rec_stall && ($urandom_range(99) < 70);

  always @(posedge clk) if (rst_n) merges_seen += $countones(dut.u_jobq.merged);

  task automatic run_phase(string name, int slots, int rate, int faults, int flushes, int jobs,
                           int release_max);
    beat_rate = rate;
    fault_chance = faults;
    flush_chance = flushes;
    job_chance = jobs;
    release_delay_max = release_max;
    $display("[%0t] %s: %0d slots", $time, name, slots);
    repeat (slots) run_slot();
  endtask

  initial begin
    int selected;
    if (!$value$plusargs("dut=%d", selected)) selected = 0;
    if (selected != INDEX) begin
      rst_n = 1'b0;
      wait (0);
    end
    timer_write_slot = -1;
    $display("tb_ingress: %0d antennas, ring of %0d, period %0d, margin %0d", NUM_ANT, RING,
             PERIOD, MARGIN);
    ctrl = '0;
    ctrl.symbol_period = PERIOD;
    ctrl.late_margin = MARGIN;
    ctx_cfg = '0;
    ctx_flush = '0;
    user_abort = '0;
    pilot_ready = '0;
    tvalid = 1'b0;
    tdata = '0;
    tuser = '0;
    tlast = 1'b0;
    slot_tick = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    slot_number = 255;
    tick_time = now - SLOT_CYCLES;
    repeat (40) @(negedge clk);

    // Load the first job before the first tick
    load_context(0, 0);
    run_phase("clean slots", 3, 100, 0, 0, 100, 200);
    run_phase("clean slots, gaps in the stream", 2, 70, 0, 0, 100, 200);
    run_phase("every fault", 10, 85, 35, 0, 90, 300);
    run_phase("flushes and slots without a job", 6, 90, 10, 40, 60, 300);
    timer_write_slot = (slot_number + 2) % 256;
    run_phase("slot timer write", 4, 100, 0, 0, 100, 200);
    dup_storm = 1'b1;
    run_phase("duplicates with the records held", 1, 100, 0, 0, 100, 200);
    dup_storm = 1'b0;
    $display("[%0t] %0d tracker jobs merged", $time, merges_seen);
    if (merges_seen == 0) begin
      errors++;
      $display("ERROR no tracker job merged while the records were held");
    end
    drain(2000);
    compare_totals("first part");
    check_ring_empty("first part");

    // Readers that never release fill the ring
    run_phase("ring exhaustion", 3, 100, 0, 0, 100, -1);
    foreach (release_due[slot]) begin
      if (hold[slot] && release_due[slot] < 0) release_due[slot] = 1 + slot;
    end
    run_phase("recovery", 2, 100, 10, 0, 100, 100);
    drain(2000);
    compare_totals("ring exhaustion");

    // Reset in mid-slot, then a beat in the first cycle after reset
    wait_until(5 * PERIOD + 30);
    @(negedge clk);
    rst_n   = 1'b0;
    ctx_cfg = '0;
    repeat (3) @(negedge clk);
    rst_n  = 1'b1;
    tvalid = 1'b1;
    tuser  = {3'b000, 1'b0, 4'd0, 8'd255};
    tlast  = 1'b1;
    @(negedge clk);
    if (!tready) begin
      errors++;
      $display("ERROR tready low in the first cycle after reset");
    end
    tvalid = 1'b0;
    exp_rec.delete();
    got_rec.delete();
    exp_abort.delete();
    got_abort.delete();
    exp_idle = 0;
    got_idle = 0;
    exp_drop = 0;
    got_drop = 0;
    exp_full = 0;
    got_full = 0;
    foreach (release_due[slot]) release_due[slot] = -1;
    foreach (hold[slot]) hold[slot] = 0;
    slot_number = 255;
    tick_time   = now - SLOT_CYCLES + 100;
    load_context(0, 0);
    run_phase("after reset", 3, 90, 20, 0, 100, 200);
    drain(2000);
    compare_totals("after reset");
    check_ring_empty("after reset");

    // A slot without a job leaves every busy bit low once its records are out
    for (int index = 0; index < NUM_CTX; index++) ctx_cfg[index].loaded = 1'b0;
    wait_until(SLOT_CYCLES + 40);
    @(negedge clk);
    slot_tick = 1'b1;
    @(negedge clk);
    slot_tick   = 1'b0;
    tick_time   = now - 1;
    slot_number = (slot_number + 1) % 256;
    drain(3000);
    $display("[%0t] busy %b in a slot without a job", $time, busy);
    if (busy != '0) begin
      errors++;
      $display("ERROR busy %b in a slot without a job after the records drained", busy);
    end

    // Every fault must have been seen
    foreach (status_seen[status])
    $display("  events %-12s %0d", status.name(), status_seen[status]);
    foreach (code_seen[code]) $display("  records %-20s %0d", code.name(), code_seen[code]);
    for (int status = 0; status < 8; status++) begin
      sym_status_e name;
      name = sym_status_e'(status);
      // A duplicate is dropped without an event of its own
      if (name != SYM_DUP && !status_seen.exists(name)) begin
        errors++;
        $display("ERROR no event with status %s", name.name());
      end
    end
    foreach (covered_codes[index]) begin
      if (!code_seen.exists(covered_codes[index])) begin
        errors++;
        $display("ERROR no record %s", covered_codes[index].name());
      end
    end
    if (errors == 0) $display("PASS tb_ingress");
    else $display("FAIL tb_ingress (%0d errors)", errors);
    $finish;
  end

  // Stop a hung run
  initial begin
    int selected;
    if (!$value$plusargs("dut=%d", selected)) selected = 0;
    if (selected != INDEX) wait (0);
    #50ms;
    $display("FAIL tb_ingress (timeout)");
    $finish;
  end

endmodule

// Default and layout builds, one selected by +dut
module tb_ingress;
  import tce_pkg::*;

  tb_ingress_core #(
      .CFG  (TCE_CFG_DEFAULT),
      .INDEX(0)
  ) u_default ();

  tb_ingress_core #(
      .CFG  (TCE_CFG_LAYOUT),
      .INDEX(1)
  ) u_layout ();

endmodule
