// Equalizer unit testbench

// Class members and model locals are read in part, and monitors update the
// model's queues in place, so these warnings do not point at design faults.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
module tb_eq;

  import tce_pkg::*;
  import eq_model_pkg::*;

  localparam tce_cfg_t CFG = TCE_CFG;
  localparam int RING = 20;
  localparam int TIMEOUT = 400000;

  // --------------------------------------------------------------------------
  // Run options
  // --------------------------------------------------------------------------
  string                                      name;
  int unsigned                                seed;
  int                                         mode_layers;
  int                                         out_stall;
  int                                         ring_stall;
  int                                         rec_stall;
  bit                                         do_flush;
  bit                                         do_abort;
  bit                                         do_late_abort;
  bit                                         do_short;
  bit                                         do_reset;
  bit                                         do_causal;
  bit                                         do_shared;
  bit                                         do_rate;
  bit                                         do_mix;
  bit                                         do_full;
  bit                                         do_sweep;
  bit                                         do_wide;
  bit                                         fast;
  int                                         first_beat_cycle = -1;
  int                                         last_beat_cycle = 0;
  int                                         lanes_seen = 0;
  int                                         num_slots;
  int                                         erasure_pct;
  bit                                         force_pilot0 = 0;
  bit                                         skip_first_pass = 0;
  int                                         flush_cycle = -100000;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic                                       clk = 1'b0;
  logic                                       rst_n = 1'b0;

  ctx_cfg_t     [ NUM_CTX-1:0]                ctx_cfg;
  logic         [ NUM_CTX-1:0]                ctx_flush;
  logic         [ NUM_CTX-1:0][MAX_USERS-1:0] user_abort;
  logic                                       sym_event_valid;
  sym_event_t                                 sym_event;
  logic                                       wt_rec_valid;
  logic                                       wt_rec_ready;
  wt_rec_t                                    wt_rec;
  logic                                       seg_rd_valid;
  seg_rd_req_t                                seg_rd_req;
  seg_entry_t                                 seg_rd_entry;
  logic                                       rd_req_valid;
  logic                                       rd_req_ready;
  ring_rd_req_t                               rd_req;
  logic                                       rd_rsp_valid;
  logic                                       rd_rsp_ready;
  ring_rd_rsp_t                               rd_rsp;
  logic         [MAX_RING-1:0]                rslot_release;
  logic                                       m_axis_eq_tvalid;
  logic                                       m_axis_eq_tready;
  logic         [       127:0]                m_axis_eq_tdata;
  logic         [        15:0]                m_axis_eq_tkeep;
  logic         [         3:0]                m_axis_eq_tid;
  logic         [        63:0]                m_axis_eq_tuser;
  logic                                       m_axis_eq_tlast;
  logic                                       rec_valid;
  logic                                       rec_ready;
  rec_event_t                                 rec_event;
  logic                                       sat_event;
  logic         [ NUM_CTX-1:0]                busy;

  always #5 clk = ~clk;

  tce_eq #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_cfg         (ctx_cfg),
      .ctx_flush       (ctx_flush),
      .user_abort      (user_abort),
      .sym_event_valid (sym_event_valid),
      .sym_event       (sym_event),
      .wt_rec_valid    (wt_rec_valid),
      .wt_rec_ready    (wt_rec_ready),
      .wt_rec          (wt_rec),
      .seg_rd_valid    (seg_rd_valid),
      .seg_rd_req      (seg_rd_req),
      .seg_rd_entry    (seg_rd_entry),
      .rd_req_valid    (rd_req_valid),
      .rd_req_ready    (rd_req_ready),
      .rd_req          (rd_req),
      .rd_rsp_valid    (rd_rsp_valid),
      .rd_rsp_ready    (rd_rsp_ready),
      .rd_rsp          (rd_rsp),
      .rslot_release   (rslot_release),
      .m_axis_eq_tvalid(m_axis_eq_tvalid),
      .m_axis_eq_tready(m_axis_eq_tready),
      .m_axis_eq_tdata (m_axis_eq_tdata),
      .m_axis_eq_tkeep (m_axis_eq_tkeep),
      .m_axis_eq_tid   (m_axis_eq_tid),
      .m_axis_eq_tuser (m_axis_eq_tuser),
      .m_axis_eq_tlast (m_axis_eq_tlast),
      .rec_valid       (rec_valid),
      .rec_ready       (rec_ready),
      .rec_event       (rec_event),
      .sat_event       (sat_event),
      .busy            (busy)
  );

  // --------------------------------------------------------------------------
  // Scenario of one slot
  // --------------------------------------------------------------------------
  typedef struct {
    cplx16_t w[MAX_LAYERS][NUM_ANT];
    int      w_exp[MAX_LAYERS];
    int      nv_mant[MAX_LAYERS];
    int      nv_exp[MAX_LAYERS];
    int      ps[MAX_LAYERS];
    bit      fallback;
  } wrec_s;

  class slot_scn;
    int                ctx;
    int                slot_num;
    int                epoch;
    int                carrier_prb;
    logic       [13:0] pilot_mask;
    bit                causal;
    user_s             users           [             $];
    seg_entry_t        segs            [             $];
    wrec_s             wt              [MAX_PILOT_SYMS] [$];
    int                status          [ SYMS_PER_SLOT];
    int                num_sc          [ SYMS_PER_SLOT];
    int                beats           [ SYMS_PER_SLOT];
    int                rslot           [ SYMS_PER_SLOT];
    cplx16_t           samples         [ SYMS_PER_SLOT] [$];
    bit                erased          [ SYMS_PER_SLOT] [$];
    bit                aborted         [     MAX_USERS];
    int                late_abort_user;
    bit                events_done;
  endclass

  slot_scn scn_by_ctx[NUM_CTX];
  slot_scn scn_list[$];

  // Give the ports of users that share PRBs distinct keys in a random order,
  // which stand for the comb offset and effective shift of each port
  function automatic void assign_keys(slot_scn s);
    foreach (s.users[u]) begin
      int pool [$];
      int next;
      if (u > 0 && s.users[u-1].prb_start == s.users[u].prb_start) continue;
      for (int k = 0; k < 8; k++) pool.push_back(k);
      for (int v = u; v < s.users.size() && s.users[v].prb_start == s.users[u].prb_start; v++) begin
        for (int p = 0; p < s.users[v].layers; p++) begin
          next = range(0, pool.size() - 1);
          s.users[v].key[p] = pool[next];
          pool.delete(next);
        end
      end
    end
  endfunction

  // Build the segment table the way the job unit does
  function automatic void build_segments(slot_scn s);
    int                prb_user [$];
    seg_entry_t        cur;
    bit                open;
    logic       [63:0] prev_key;
    s.segs.delete();
    open = 0;
    prev_key = '1;
    for (int prb = 0; prb < s.carrier_prb; prb++) begin
      seg_entry_t        e;
      int                n;
      logic       [63:0] key;
      e = '0;
      n = 0;
      for (int u = 0; u < s.users.size(); u++) begin
        if (prb >= s.users[u].prb_start && prb < s.users[u].prb_start + s.users[u].prb_count) begin
          for (int p = 0; p < s.users[u].layers; p++) begin
            int at;
            // Keep the entries in ascending key order, as the job unit does
            at = n;
            while (at > 0 && s.users[e.layer_user[at-1]].key[e.layer_port[at-1]]
                             > s.users[u].key[p]) begin
              e.layer_valid[at] = e.layer_valid[at-1];
              e.layer_user[at]  = e.layer_user[at-1];
              e.layer_port[at]  = e.layer_port[at-1];
              at--;
            end
            e.layer_valid[at] = 1'b1;
            e.layer_user[at]  = user_t'(u);
            e.layer_port[at]  = port_t'(p);
            e.sym_first       = sym_t'(s.users[u].sym_first);
            e.sym_last        = sym_t'(s.users[u].sym_last);
            n++;
          end
        end
      end
      key = 64'({e.layer_valid, e.layer_user, e.layer_port, e.sym_first, e.sym_last});
      if (n == 0) begin
        if (open) s.segs.push_back(cur);
        open = 0;
        prev_key = '1;
        continue;
      end
      if (open && key == prev_key && (prb % 2 == 1) && cur.prb_count == 2'd1) begin
        cur.prb_count = 2'd2;
      end else begin
        if (open) s.segs.push_back(cur);
        cur = e;
        cur.prb_first = prb_t'(prb);
        cur.prb_count = 2'd1;
        open = 1;
      end
      prev_key = key;
    end
    if (open) s.segs.push_back(cur);
  endfunction

  function automatic bit seg_has_pilot(slot_scn s, int seg, int sym);
    return s.pilot_mask[sym] && sym >= int'(s.segs[seg].sym_first)
        && sym <= int'(s.segs[seg].sym_last);
  endfunction

  function automatic int pilot_index(slot_scn s, int sym);
    int n;
    n = 0;
    for (int i = 0; i < sym; i++) n += int'(s.pilot_mask[i]);
    return n;
  endfunction

  // Pick a symbol range that holds at least one pilot symbol
  function automatic void pick_range(slot_scn s, output int first, output int last);
    do begin
      first = chance(60) ? 0 : range(0, 13);
      last  = chance(60) ? 13 : range(first, 13);
    end while ((s.pilot_mask & ((14'h3FFF >> (13 - last)) & ~((14'h1 << first) - 1))) == 0);
  endfunction

  // Ranges of PRBs, each shared by one to four users whose layers add up to at
  // most the build's layers, or to exactly that at full load
  function automatic void add_groups(slot_scn s, int prb);
    while (prb < s.carrier_prb && s.users.size() < MAX_USERS) begin
      int count;
      int total;
      int budget;
      int first;
      int last;
      budget = MAX_USERS - s.users.size();
      if (do_full) begin
        count = (budget <= 4) ? s.carrier_prb - prb : range(20, 70);
      end else begin
        count = range(1, 6);
      end
      if (prb + count > s.carrier_prb) count = s.carrier_prb - prb;
      total = do_full ? NUM_LAYERS : range(1, NUM_LAYERS);
      pick_range(s, first, last);
      if (do_full) begin
        first = 0;
        last  = 13;
      end
      while (total > 0) begin
        user_s u;
        u.prb_start = prb;
        u.prb_count = count;
        u.sym_first = first;
        u.sym_last  = last;
        u.layers    = (budget == 1) ? total : range(1, total);
        // Favour splits into several users
        if (u.layers > 1 && budget > 1 && chance(50)) u.layers = range(1, u.layers - 1);
        s.users.push_back(u);
        total -= u.layers;
        budget--;
      end
      prb += count + ((do_full || !chance(30)) ? 0 : range(1, 2));
    end
  endfunction

  // Random slot: users, pilots, weights and samples
  function automatic slot_scn make_slot(int ctx, int slot_num, int epoch);
    slot_scn s;
    int      prb;
    int      pilots;
    s = new();
    s.ctx = ctx;
    s.slot_num = slot_num;
    s.epoch = epoch;
    s.carrier_prb = do_rate ? ((MAX_CARRIER < 100) ? MAX_CARRIER : 100) : range(6, 24);
    if (do_full) s.carrier_prb = MAX_CARRIER;
    if (do_wide) s.carrier_prb = range(MAX_CARRIER - 20, MAX_CARRIER);
    s.causal = do_causal;
    s.late_abort_user = -1;
    // Pilot symbols
    s.pilot_mask = '0;
    pilots = range(1, 4);
    if (force_pilot0 || do_rate) s.pilot_mask[0] = 1'b1;
    if (do_rate) pilots = 1;
    while ($countones(s.pilot_mask) < pilots) s.pilot_mask[range(0, 13)] = 1'b1;
    if (do_full) s.pilot_mask = 14'b00_1001_0010_0100;
    // Users on disjoint PRB ranges, with gaps, sometimes two on one range
    prb = range(0, 1);
    if (do_full) prb = 0;
    if (do_wide) prb = range(0, s.carrier_prb - 30);
    if (do_full || do_mix) begin
      add_groups(s, prb);
    end
    while (!(do_full || do_mix) && prb < s.carrier_prb && s.users.size() < MAX_USERS - 1) begin
      user_s u;
      int    first;
      int    last;
      u.prb_start = prb;
      u.prb_count = (do_late_abort && s.users.size() == 0) ? range(12, 16) : range(1, 5);
      if (do_rate) u.prb_count = s.carrier_prb;
      if (u.prb_start + u.prb_count > s.carrier_prb) u.prb_count = s.carrier_prb - u.prb_start;
      u.layers = (mode_layers == 0) ? range(1, NUM_LAYERS) : mode_layers;
      // Symbol range with at least one pilot symbol inside
      do begin
        first = chance(60) ? 0 : range(0, 13);
        last  = chance(60) ? 13 : range(first, 13);
      end while ((s.pilot_mask & ((14'h3FFF >> (13 - last)) & ~((14'h1 << first) - 1))) == 0);
      u.sym_first = do_rate ? 0 : first;
      u.sym_last  = do_rate ? 13 : last;
      s.users.push_back(u);
      if (do_shared && u.layers < NUM_LAYERS && chance(40)) begin
        user_s v;
        v = u;
        v.layers = range(1, NUM_LAYERS - u.layers);
        s.users.push_back(v);
      end
      prb += u.prb_count + (chance(30) ? range(1, 2) : 0);
    end
    assign_keys(s);
    build_segments(s);
    // Weight records for every pilot index and segment
    for (int p = 0; p < MAX_PILOT_SYMS; p++) begin
      for (int g = 0; g < s.segs.size(); g++) begin
        wrec_s r;
        for (int l = 0; l < MAX_LAYERS; l++) begin
          r.w_exp[l] = chance(5) ? range(-8, 4) : range(-21, -15);
          for (int a = 0; a < NUM_ANT; a++) begin
            r.w[l][a].re = 16'(range(-32768, 32767));
            r.w[l][a].im = 16'(range(-32768, 32767));
          end
          r.nv_mant[l] = chance(5) ? 0 : range(0, 65535);
          r.nv_exp[l]  = range(-30, 4);
          r.ps[l]      = chance(50) ? range(-1500, 1500) : range(-32768, 32767);
          // Step the rotation index about once a subcarrier, so every table entry is used
          if (do_sweep) r.ps[l] = range(60, 68);
        end
        if (p > 0) r.ps = s.wt[0][g].ps;
        r.fallback = chance(10);
        s.wt[p].push_back(r);
      end
    end
    // Data symbols and their samples
    for (int t = 0; t < SYMS_PER_SLOT; t++) begin
      int full;
      full = 12 * s.carrier_prb;
      s.status[t] = int'(SYM_OK);
      s.num_sc[t] = full;
      s.beats[t] = GROUPS * full;
      if (do_short && chance(30) && !fast) begin
        s.status[t] = int'(SYM_SHORT);
        s.beats[t]  = range(0, GROUPS * full - 1);
        s.num_sc[t] = s.beats[t] / GROUPS;
      end else if (chance(10)) begin
        s.status[t] = int'(SYM_LONG);
      end
      for (int sc = 0; sc < full; sc++) begin
        for (int a = 0; a < NUM_ANT; a++) begin
          cplx16_t v;
          v.re = 16'(range(-16384, 16383));
          v.im = 16'(range(-16384, 16383));
          s.samples[t].push_back(v);
        end
        s.erased[t].push_back(chance(erasure_pct));
      end
    end
    for (int u = 0; u < MAX_USERS; u++) s.aborted[u] = 0;
    if (do_abort) begin
      s.aborted[range(0, s.users.size()-1)] = 1;
    end
    // Abort the user with the widest allocation, so that its packets are long
    if (do_late_abort) begin
      s.late_abort_user = -1;
      foreach (s.users[u]) begin
        if (!s.aborted[u] && (s.late_abort_user < 0
            || s.users[u].prb_count > s.users[s.late_abort_user].prb_count)) begin
          s.late_abort_user = u;
        end
      end
    end
    return s;
  endfunction

  function automatic ctx_cfg_t make_cfg(slot_scn s);
    ctx_cfg_t c;
    c = '0;
    c.valid = 1'b1;
    c.loaded = 1'b1;
    c.epoch = epoch_t'(s.epoch);
    c.slot = slot_t'(s.slot_num);
    c.carrier_prb = prb_t'(s.carrier_prb);
    c.pilot_mask = s.pilot_mask;
    c.causal = s.causal;
    c.num_users = 5'(s.users.size());
    c.num_seg = 9'(s.segs.size());
    for (int u = 0; u < s.users.size(); u++) begin
      c.users[u].valid = 1'b1;
      c.users[u].prb_start = prb_t'(s.users[u].prb_start);
      c.users[u].prb_count = prb_t'(s.users[u].prb_count);
      c.users[u].sym_first = sym_t'(s.users[u].sym_first);
      c.users[u].sym_last = sym_t'(s.users[u].sym_last);
      c.users[u].layers = 3'(s.users[u].layers);
    end
    return c;
  endfunction

  // --------------------------------------------------------------------------
  // Reference model of one slot
  // --------------------------------------------------------------------------
  beat_s  expected         [int] [$];
  count_s expected_counts  [$];
  count_s expected_ecc     [$];
  int     expected_sat = 0;
  int     sat_seen = 0;
  int     checked_keys     [$];
  int     exp_sym_beats    [int];
  bit     issued           [int];

  function automatic int beat_key(int slot_num, int user);
    return slot_num * 16 + user;
  endfunction

  function automatic void model_slot(slot_scn s);
    for (int t = 0; t < SYMS_PER_SLOT; t++) begin
      int counts[MAX_USERS];
      if (s.pilot_mask[t]) continue;
      foreach (counts[u]) counts[u] = 0;
      for (int g = 0; g < s.segs.size(); g++) begin
        seg_entry_t e;
        int         sc_first;
        int         n_re;
        int t0, t1, alpha;
        int below, above, first, last;
        bit out     [MAX_LAYERS];
        int any_out;
        int lead;
        wrec_s r0, r1;
        cplx16_t w        [MAX_LAYERS] [NUM_ANT];
        int      w_exp    [MAX_LAYERS];
        int      code     [MAX_LAYERS];
        bit      fallback;
        cplx16_t lanes    [ MAX_USERS] [      $];
        int      lane_sc  [ MAX_USERS] [      $];
        int      lane_code[ MAX_USERS] [      $];
        e = s.segs[g];
        if (t < int'(e.sym_first) || t > int'(e.sym_last)) continue;
        sc_first = 12 * int'(e.prb_first);
        if (sc_first >= s.num_sc[t]) continue;
        n_re = 12 * int'(e.prb_count);
        if (sc_first + n_re > s.num_sc[t]) n_re = s.num_sc[t] - sc_first;
        any_out = 0;
        lead = -1;
        for (int l = 0; l < MAX_LAYERS; l++) begin
          out[l] = e.layer_valid[l] && !s.aborted[e.layer_user[l]];
          any_out += int'(out[l]);
          if (e.layer_valid[l] && (lead < 0 || int'(e.layer_user[l]) < lead)) begin
            lead = int'(e.layer_user[l]);
          end
        end
        if (any_out == 0) begin
          counts[lead] += n_re * NUM_ANT;
          continue;
        end
        // Pilot bracket
        below = -1;
        above = -1;
        first = -1;
        last  = -1;
        for (int q = 0; q < SYMS_PER_SLOT; q++) begin
          if (!seg_has_pilot(s, g, q)) continue;
          if (first < 0) first = q;
          last = q;
          if (q < t) below = q;
          if (q > t && above < 0) above = q;
        end
        if (s.causal) begin
          t0 = (below >= 0) ? below : first;
          t1 = t0;
        end else if (below >= 0 && above >= 0) begin
          t0 = below;
          t1 = above;
        end else if (below >= 0) begin
          t0 = last;
          t1 = last;
        end else begin
          t0 = first;
          t1 = first;
        end
        alpha = (t1 == t0) ? 0 : (t - t0) * recip(t1 - t0);
        r0 = s.wt[pilot_index(s, t0)][g];
        r1 = s.wt[pilot_index(s, t1)][g];
        // Interpolate the weights and noise
        for (int l = 0; l < MAX_LAYERS; l++) begin
          longint m;
          int     ex;
          w_exp[l] = (r0.w_exp[l] > r1.w_exp[l]) ? r0.w_exp[l] : r1.w_exp[l];
          for (int a = 0; a < NUM_ANT; a++) begin
            interp(64'(r0.w[l][a].re), r0.w_exp[l], 64'(r1.w[l][a].re), r1.w_exp[l], alpha, m, ex);
            w[l][a].re = 16'(m);
            interp(64'(r0.w[l][a].im), r0.w_exp[l], 64'(r1.w[l][a].im), r1.w_exp[l], alpha, m, ex);
            w[l][a].im = 16'(m);
          end
          interp(64'(r0.nv_mant[l]), r0.nv_exp[l], 64'(r1.nv_mant[l]), r1.nv_exp[l], alpha, m, ex);
          code[l] = noise_code(m, ex);
        end
        fallback = r0.fallback || r1.fallback;
        // A segment with an uncorrectable RE gives one record for its owner
        for (int k = 0; k < n_re; k++) begin
          if (s.erased[t][sc_first+k]) begin
            count_s c;
            c.slot  = s.slot_num;
            c.user  = lead;
            c.sym   = t;
            c.count = 1;
            expected_ecc.push_back(c);
            break;
          end
        end
        // Equalize each RE and hand the lanes to the users
        for (int k = 0; k < n_re; k++) begin
          int      sc;
          cplx16_t y    [NUM_ANT];
          bit      eras;
          bit      sat;
          sc = sc_first + k;
          for (int a = 0; a < NUM_ANT; a++) y[a] = s.samples[t][sc*NUM_ANT+a];
          eras = s.erased[t][sc];
          sat  = 0;
          for (int q = 0; q < MAX_LAYERS * MAX_LAYERS; q++) begin
            cplx16_t x;
            int      u;
            int      l;
            // Visit the entries by port, so that each user's lanes are in port order
            l = q % MAX_LAYERS;
            if (int'(e.layer_port[l]) != q / MAX_LAYERS) continue;
            if (!out[l]) continue;
            u = int'(e.layer_user[l]);
            x = equalize(w[l], w_exp[l], y, r0.ps[l], sc, sat);
            lanes[u].push_back(x);
            lane_sc[u].push_back(sc);
            lane_code[u].push_back(eras ? 255 : code[l]);
          end
          expected_sat += int'(sat);
          // Close beats of each output user
          for (int l = 0; l < MAX_LAYERS; l++) begin
            int u;
            int user_end;
            bit is_lead;
            if (!out[l]) continue;
            u = int'(e.layer_user[l]);
            is_lead = (e.layer_port[l] == '0);
            if (!is_lead) continue;
            user_end = 12 * (s.users[u].prb_start + s.users[u].prb_count);
            if (user_end > s.num_sc[t]) user_end = s.num_sc[t];
            user_end = user_end - 1;
            while (lanes[u].size() >= 4 || ((sc == user_end || k == n_re - 1) && lanes[u].size() > 0)) begin
              beat_s b;
              int    n;
              n = (lanes[u].size() >= 4) ? 4 : lanes[u].size();
              b.data = '0;
              b.keep = '0;
              b.id = 4'(u);
              b.tuser = '0;
              b.tuser[7:0] = 8'(s.slot_num);
              b.tuser[11:8] = 4'(t);
              b.tuser[23:12] = 12'(lane_sc[u][0]);
              b.tuser[56] = fallback;
              for (int i = 0; i < n; i++) begin
                b.data[32*i+:32] = lanes[u][0];
                b.keep[4*i+:4] = 4'hF;
                b.tuser[24+8*i+:8] = 8'(lane_code[u][0]);
                if (lane_code[u][0] == 255) b.tuser[57] = 1'b1;
                void'(lanes[u].pop_front());
                void'(lane_sc[u].pop_front());
                void'(lane_code[u].pop_front());
              end
              b.last = (sc == user_end) && lanes[u].size() == 0;
              expected[beat_key(s.slot_num, u)].push_back(b);
              if (!exp_sym_beats.exists(beat_key(s.slot_num, t))) begin
                exp_sym_beats[beat_key(s.slot_num, t)] = 0;
              end
              exp_sym_beats[beat_key(s.slot_num, t)]++;
            end
          end
        end
      end
      for (int u = 0; u < MAX_USERS; u++) begin
        if (counts[u] != 0) begin
          count_s c;
          c.slot  = s.slot_num;
          c.user  = u;
          c.sym   = t;
          c.count = counts[u];
          expected_counts.push_back(c);
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------
  int cycle = 0;
  bit stop_traffic = 0;
  int traffic_gen = 0;

  // Tell a traffic process that a reset has ended its run
  function automatic bit stale(int gen);
    return stop_traffic || gen != traffic_gen;
  endfunction

  int rslot_owner_ctx[RING];
  int rslot_owner_sym[RING];
  bit rslot_busy[RING];
  int pass_ctx[$];
  int pass_sym[$];
  int errors = 0;
  int beats_seen = 0;
  int closes_seen = 0;
  int records_seen = 0;
  int ecc_seen = 0;
  int releases_seen = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string msg);
    errors++;
    $display("ERROR %0d: %s", cycle, msg);
    if (errors > 10) begin
      $display("FAIL %s", name);
      $finish;
    end
  endtask

  function automatic int find_free_rslot();
    for (int i = 0; i < RING; i++) if (!rslot_busy[i]) return i;
    return -1;
  endfunction

  // Symbol events of every slot in order
  task automatic drive_events(int first_gap);
    int gen;
    gen = traffic_gen;
    foreach (scn_list[i]) begin
      slot_scn s;
      s = scn_list[i];
      // Send a slot's events only once its context holds the slot, as the ingress does
      while (scn_by_ctx[s.ctx] != s) begin
        @(negedge clk);
        if (stale(gen)) return;
      end
      for (int t = 0; t < SYMS_PER_SLOT; t++) begin
        sym_event_t ev;
        int         gap;
        gap = (i == 0 && t == 0) ? first_gap : fast ? range(20, 100) : range(20, 400);
        // Let a full-load pass finish before the next symbol, so that the rate is the unit's own
        if (do_full && t > 0 && s.pilot_mask[t-1]) gap = 600;
        repeat (gap) begin
          @(negedge clk);
          if (stale(gen)) return;
        end
        ev = '0;
        ev.ctx = ctx_t'(s.ctx);
        ev.has_job = 1'b1;
        ev.slot = slot_t'(s.slot_num);
        ev.sym = sym_t'(t);
        ev.in_ring = 1'b1;
        ev.is_pilot = s.pilot_mask[t];
        ev.pidx = pidx_t'(pilot_index(s, t));
        ev.status = sym_status_e'(s.status[t]);
        ev.beats = beats_t'(s.beats[t]);
        ev.slot_end = (t == SYMS_PER_SLOT - 1);
        if (!s.pilot_mask[t] && s.slot_num != flushed_slot) begin
          while (find_free_rslot() < 0) begin
            @(negedge clk);
            if (stale(gen)) return;
          end
          s.rslot[t] = find_free_rslot();
          rslot_busy[s.rslot[t]] = 1;
          rslot_owner_ctx[s.rslot[t]] = s.ctx;
          rslot_owner_sym[s.rslot[t]] = t;
          ev.rslot = rslot_t'(s.rslot[t]);
        end
        ev_cycle[beat_key(s.slot_num, t)] = cycle;
        sym_event_valid = 1'b1;
        sym_event = ev;
        @(negedge clk);
        sym_event_valid = 1'b0;
        if (!s.pilot_mask[t]) issued[beat_key(s.slot_num, t)] = 1;
        if (s.pilot_mask[t] && !(skip_first_pass && i == 0 && t == 0)) begin
          pass_ctx.push_back(i);
          pass_sym.push_back(t);
        end
      end
      s.events_done = 1;
    end
  endtask

  // Weight records, one pass at a time in arrival order
  task automatic drive_weights(bit first_now);
    int passes;
    int gen;
    gen = traffic_gen;
    passes = 0;
    forever begin
      slot_scn s;
      int      t;
      int      p;
      while (pass_ctx.size() == 0) begin
        @(negedge clk);
        if (stale(gen)) return;
      end
      s = scn_list[pass_ctx.pop_front()];
      t = pass_sym.pop_front();
      p = pilot_index(s, t);
      if (!(first_now && passes == 0)) begin
        repeat (range(
            5, 200
        )) begin
          @(negedge clk);
          if (stale(gen)) return;
        end
      end
      passes++;
      for (int g = 0; g < s.segs.size(); g++) begin
        wt_rec_t r;
        if (!seg_has_pilot(s, g, t)) continue;
        r = '0;
        r.ctx = ctx_t'(s.ctx);
        r.pidx = pidx_t'(p);
        r.sym = sym_t'(t);
        r.seg = seg_t'(g);
        r.entry = s.segs[g];
        for (int l = 0; l < MAX_LAYERS; l++) begin
          for (int a = 0; a < NUM_ANT; a++) r.w[l][a] = s.wt[p][g].w[l][a];
          r.nv_mant[l] = mant_t'(s.wt[p][g].nv_mant[l]);
          r.nv_exp[l] = bfp_exp_t'(s.wt[p][g].nv_exp[l]);
          r.phase_step[l] = phase_t'(s.wt[p][g].ps[l]);
          r.w_exp[l] = bfp_exp_t'(s.wt[p][g].w_exp[l]);
        end
        r.fallback = s.wt[p][g].fallback;
        r.last = (g == s.segs.size() - 1);
        wt_rec_valid = 1'b1;
        wt_rec = r;
        forever begin
          @(posedge clk);
          if (wt_rec_ready || stale(gen)) break;
        end
        @(negedge clk);
        wt_rec_valid = 1'b0;
        if (stale(gen)) return;
        if (!fast) repeat (range(0, 64)) @(negedge clk);
        if (stale(gen)) return;
        // Leave the weight store port free every other cycle, as the solver's pace does
        if (do_full) @(negedge clk);
      end
    end
  endtask

  // Segment table, one cycle of latency
  always @(posedge clk) begin
    if (seg_rd_valid) begin
      slot_scn s;
      s = scn_by_ctx[seg_rd_req.ctx];
      if (s == null || int'(seg_rd_req.seg) >= s.segs.size()) begin
        fail($sformatf("segment read out of range ctx %0d seg %0d", seg_rd_req.ctx, seg_rd_req.seg
             ));
      end else begin
        seg_rd_entry <= s.segs[seg_rd_req.seg];
      end
    end else begin
      seg_rd_entry <= seg_entry_t'({$bits(seg_entry_t) {1'bx}});
    end
  end

  // Ring responder, in order with random latency
  typedef struct {
    int           rslot;
    int           sc;
    int           due;
    ring_rd_rsp_t rsp;
  } ring_read_s;

  ring_read_s ring_reads   [$];
  int         last_due = 0;

  always @(posedge clk) begin
    if (rst_n && rd_req_valid && rd_req_ready) begin
      ring_read_s r;
      r.rslot = int'(rd_req.rslot);
      r.sc = int'(rd_req.sc);
      r.due = cycle + range(1, 6);
      if (r.due < last_due) r.due = last_due;
      last_due = r.due;
      r.rsp = '0;
      if (cycle - flush_cycle < 500) begin
        // Reads of a flushed context may still be in flight
      end else if (!rslot_busy[r.rslot]) begin
        fail($sformatf("read of free ring slot %0d", r.rslot));
      end else if (!stop_traffic && scn_by_ctx[rslot_owner_ctx[r.rslot]] != null) begin
        slot_scn s;
        s = scn_by_ctx[rslot_owner_ctx[r.rslot]];
        if (r.sc >= s.num_sc[rslot_owner_sym[r.rslot]]) begin
          fail(
              $sformatf(
              "read of subcarrier %0d beyond %0d received", r.sc, s.num_sc[rslot_owner_sym[r.rslot]]
              ));
        end
      end
      if (scn_by_ctx[rslot_owner_ctx[r.rslot]] != null) begin
        slot_scn s;
        int      t;
        s = scn_by_ctx[rslot_owner_ctx[r.rslot]];
        t = rslot_owner_sym[r.rslot];
        if (r.sc < s.num_sc[t]) begin
          for (int a = 0; a < NUM_ANT; a++) r.rsp.sample[a] = s.samples[t][r.sc*NUM_ANT+a];
          if (s.erased[t][r.sc]) r.rsp.uncorrectable[range(0, NUM_ANT-1)] = 1'b1;
        end
      end
      ring_reads.push_back(r);
    end
    if (rst_n && rd_rsp_valid && rd_rsp_ready) begin
      void'(ring_reads.pop_front());
    end
  end

  always @(negedge clk) begin
    rd_req_ready <= !chance(ring_stall);
    if (ring_reads.size() != 0 && ring_reads[0].due <= cycle) begin
      rd_rsp_valid <= 1'b1;
      rd_rsp <= ring_reads[0].rsp;
    end else begin
      rd_rsp_valid <= 1'b0;
    end
    m_axis_eq_tready <= !chance(out_stall);
    rec_ready <= !chance(rec_stall);
  end

  // --------------------------------------------------------------------------
  // Checkers
  // --------------------------------------------------------------------------
  int flushed_slot = -1;
  int late_key = -1;
  int ev_cycle[int];
  int lane_pos[int];
  bit carried_re[int];
  int flushed_count[int];
  int flushed_sym[int];
  int aborted_count[int];
  bit late_shared[int];
  int open_count[int];
  bit closed_key[int];

  always @(posedge clk) begin
    if (rst_n && m_axis_eq_tvalid && m_axis_eq_tready && !stop_traffic) begin
      int    key;
      int    slot_num;
      bit    tolerant;
      beat_s b;
      slot_num = int'(m_axis_eq_tuser[7:0]);
      key = beat_key(slot_num, int'(m_axis_eq_tid));
      tolerant = (slot_num == flushed_slot) || (key == late_key);
      if (!open_count.exists(key)) open_count[key] = 0;
      if (m_axis_eq_tkeep == '0) begin
        closes_seen++;
        if (!tolerant)
          fail($sformatf("closing beat for slot %0d user %0d", slot_num, m_axis_eq_tid));
        if (!m_axis_eq_tlast || !m_axis_eq_tuser[58]) fail("closing beat without TLAST or flag");
        if (open_count[key] == 0) fail("closing beat for a packet that is not open");
        open_count[key] = 0;
        closed_key[key] = 1;
        // Skip the rest of the packet that was cut
        while (expected.exists(
            key
        ) && expected[key].size() != 0) begin
          b = expected[key].pop_front();
          if (b.last) break;
        end
      end else begin
        beats_seen++;
        if (exp_sym_beats.exists(beat_key(slot_num, int'(m_axis_eq_tuser[11:8])))) begin
          exp_sym_beats[beat_key(slot_num, int'(m_axis_eq_tuser[11:8]))]--;
        end
        if (first_beat_cycle < 0) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
        lanes_seen += $countones(m_axis_eq_tkeep) / 4;
        if (closed_key.exists(key) && slot_num == flushed_slot) begin
          fail($sformatf("beat of flushed slot %0d after its closing beat", slot_num));
        end
        if (!expected.exists(key) || expected[key].size() == 0) begin
          fail($sformatf("unexpected beat slot %0d user %0d", slot_num, m_axis_eq_tid));
        end else begin
          b = expected[key].pop_front();
          if (b.data !== m_axis_eq_tdata || b.keep !== m_axis_eq_tkeep
              || b.tuser !== m_axis_eq_tuser || b.last !== m_axis_eq_tlast) begin
            fail($sformatf(
                 {
                   "beat mismatch slot %0d user %0d\n  exp data %h keep %h user %h last %0d",
                   "\n  got data %h keep %h user %h last %0d"
                 },
                 slot_num,
                 m_axis_eq_tid,
                 b.data,
                 b.keep,
                 b.tuser,
                 b.last,
                 m_axis_eq_tdata,
                 m_axis_eq_tkeep,
                 m_axis_eq_tuser,
                 m_axis_eq_tlast
                 ));
          end
        end
        // Note the REs of the flushed slot that a lane carried
        if (do_flush && slot_num == scn_list[0].slot_num) begin
          int layers;
          int pos;
          layers = scn_list[0].users[m_axis_eq_tid].layers;
          if (!lane_pos.exists(key)) lane_pos[key] = 0;
          pos = lane_pos[key] % layers;
          for (int i = 0; i < $countones(m_axis_eq_tkeep) / 4; i++) begin
            carried_re[int'(m_axis_eq_tuser[11:8])*4096+int'(m_axis_eq_tuser[23:12])+(pos+i)/layers] = 1;
          end
          lane_pos[key] = m_axis_eq_tlast ? 0 : lane_pos[key] + $countones(m_axis_eq_tkeep) / 4;
        end
        open_count[key] = m_axis_eq_tlast ? 0 : open_count[key] + 1;
      end
    end
  end

  // Saturation events, one for each RE with a saturated output lane
  always @(posedge clk) begin
    if (rst_n && sat_event && !stop_traffic) sat_seen++;
  end

  // Busy stays high while a queued data symbol of the context has beats to send
  always @(negedge clk) begin
    if (rst_n && !stop_traffic && !do_late_abort) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        slot_scn s;
        s = scn_by_ctx[c];
        if (s == null || !ctx_cfg[c].valid || s.slot_num == flushed_slot) continue;
        for (int t = 0; t < SYMS_PER_SLOT; t++) begin
          int key;
          key = beat_key(s.slot_num, t);
          if (issued.exists(
                  key
              ) && exp_sym_beats.exists(
                  key
              ) && exp_sym_beats[key] > 0 && !busy[c]) begin
            fail($sformatf(
                 "busy low with %0d beats of slot %0d symbol %0d to send",
                 exp_sym_beats[key],
                 s.slot_num,
                 t
                 ));
          end
        end
      end
    end
  end

  // Count records
  always @(posedge clk) begin
    if (rst_n && rec_valid && rec_ready && !stop_traffic) begin
      bit found;
      records_seen++;
      found = 0;
      if (do_flush && int'(rec_event.slot) == scn_list[0].slot_num) begin
        int u;
        u = int'(rec_event.user);
        if (!flushed_count.exists(u)) flushed_count[u] = 0;
        if (!aborted_count.exists(u)) aborted_count[u] = 0;
        if (rec_event.code == REC_COUNT_FLUSHED) flushed_count[u] += int'(rec_event.count);
        else if (rec_event.code == REC_COUNT_ABORTED) aborted_count[u] += int'(rec_event.count);
        if (rec_event.code == REC_COUNT_FLUSHED && !flushed_sym.exists(u))
          flushed_sym[u] = int'(rec_event.sym);
      end
      if (rec_event.code == REC_ECC_DATA) begin
        foreach (expected_ecc[i]) begin
          if (!found && expected_ecc[i].slot == int'(rec_event.slot)
              && expected_ecc[i].user == int'(rec_event.user)
              && expected_ecc[i].sym == int'(rec_event.sym) && rec_event.count == 32'd1) begin
            expected_ecc.delete(i);
            ecc_seen++;
            found = 1;
            break;
          end
        end
        if (!found) begin
          fail($sformatf(
               "unexpected REC_ECC_DATA record slot %0d user %0d sym %0d",
               rec_event.slot,
               rec_event.user,
               rec_event.sym
               ));
        end
      end else if (rec_event.code != REC_COUNT_ABORTED
          && !(rec_event.code == REC_COUNT_FLUSHED && int'(rec_event.slot) == flushed_slot)) begin
        fail("record code");
      end
      if (int'(rec_event.slot) == flushed_slot) begin
        found = 1;
      end else if (late_key == beat_key(int'(rec_event.slot), int'(rec_event.user))) begin
        found = 1;
      end else if (late_shared.exists(beat_key(int'(rec_event.slot), int'(rec_event.user)))) begin
        // A user that shares PRBs with the late-aborted user takes the count
        // of segments where both are now aborted
        found = 1;
      end
      foreach (expected_counts[i]) begin
        if (!found && expected_counts[i].slot == int'(rec_event.slot)
            && expected_counts[i].user == int'(rec_event.user)
            && expected_counts[i].sym == int'(rec_event.sym)
            && expected_counts[i].count == int'(rec_event.count)) begin
          expected_counts.delete(i);
          found = 1;
          break;
        end
      end
      if (!found) begin
        fail($sformatf(
             "unexpected record user %0d sym %0d count %0d",
             rec_event.user,
             rec_event.sym,
             rec_event.count
             ));
      end
    end
  end

  // Ring slot releases
  always @(posedge clk) begin
    if (rst_n && rslot_release != '0 && !stop_traffic) begin
      if (!$onehot(rslot_release)) fail("release not one-hot");
      for (int i = 0; i < RING; i++) begin
        if (rslot_release[i]) begin
          releases_seen++;
          if (!rslot_busy[i]) fail($sformatf("release of free ring slot %0d", i));
          rslot_busy[i] = 0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  task automatic reset_inputs();
    ctx_cfg = '0;
    ctx_flush = '0;
    user_abort = '0;
    sym_event_valid = 1'b0;
    sym_event = '0;
    wt_rec_valid = 1'b0;
    wt_rec = '0;
    for (int i = 0; i < RING; i++) rslot_busy[i] = 0;
    pass_ctx.delete();
    pass_sym.delete();
    ring_reads.delete();
    expected.delete();
    expected_counts.delete();
    expected_ecc.delete();
    open_count.delete();
    closed_key.delete();
    scn_list.delete();
    scn_by_ctx[0] = null;
    scn_by_ctx[1] = null;
    flushed_slot = -1;
    late_key = -1;
    late_shared.delete();
    expected_sat = 0;
    sat_seen = 0;
    exp_sym_beats.delete();
    issued.delete();
    last_due = 0;
  endtask

  // Set up the slots and the model's expectations
  task automatic prepare(int first_slot, int epoch);
    for (int i = 0; i < num_slots; i++) begin
      slot_scn s;
      s = make_slot(i % 2, first_slot + i, epoch + i);
      scn_list.push_back(s);
      model_slot(s);
      $display("[%0d] slot %0d ctx %0d: %0d PRB, %0d users, %0d segments, pilots %b%s", cycle,
               s.slot_num, s.ctx, s.carrier_prb, s.users.size(), s.segs.size(), s.pilot_mask,
               s.causal ? ", causal" : "");
    end
  endtask

  function automatic int remaining_beats();
    int n;
    n = 0;
    foreach (expected[k]) begin
      if (k == late_key || (k / 16) == flushed_slot) continue;
      n += expected[k].size();
    end
    return n;
  endfunction

  // Load contexts as they become free
  task automatic manage_contexts(int first);
    int next;
    int gen;
    gen  = traffic_gen;
    next = first;
    forever begin
      if (next < scn_list.size()) begin
        slot_scn s;
        s = scn_list[next];
        if (!ctx_cfg[s.ctx].valid) begin
          ctx_cfg[s.ctx] = make_cfg(s);
          for (int u = 0; u < MAX_USERS; u++) user_abort[s.ctx][u] = s.aborted[u];
          scn_by_ctx[s.ctx] = s;
          next++;
        end
      end
      @(negedge clk);
      if (stale(gen)) return;
      // Release a context once its slot is output
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_cfg[c].valid && !busy[c] && scn_by_ctx[c] != null) begin
          if (context_done(scn_by_ctx[c])) ctx_cfg[c].valid = 1'b0;
        end
      end
    end
  endtask

  function automatic bit context_done(slot_scn s);
    if (!s.events_done) return 0;
    foreach (expected[k]) begin
      if ((k / 16) == s.slot_num && k != late_key && expected[k].size() != 0) return 0;
    end
    foreach (rslot_busy[i]) if (rslot_busy[i] && rslot_owner_ctx[i] == s.ctx) return 0;
    return 1;
  endfunction

  function automatic bit packet_open(int slot_num);
    foreach (open_count[k]) begin
      if (open_count[k] != 0 && (slot_num < 0 || (k / 16) == slot_num)) return 1;
    end
    return 0;
  endfunction

  // Flush one context in mid-packet and check busy
  task automatic flush_run();
    slot_scn s;
    int      wait_beats;
    s = scn_list[0];
    wait_beats = range(5, 60);
    while (beats_seen < wait_beats || !packet_open(s.slot_num)) @(negedge clk);
    $display("[%0d] flushing ctx %0d slot %0d after %0d beats", cycle, s.ctx, s.slot_num,
             beats_seen);
    flushed_slot = s.slot_num;
    flush_cycle = cycle;
    ctx_flush[s.ctx] = 1'b1;
    @(negedge clk);
    ctx_flush[s.ctx] = 1'b0;
    repeat (64) @(negedge clk);
    if (busy[s.ctx]) fail("busy still high 64 cycles after the flush");
    // The ingress frees the flushed context's ring slots
    for (int i = 0; i < RING; i++)
      if (rslot_busy[i] && rslot_owner_ctx[i] == s.ctx) rslot_busy[i] = 0;
    ctx_cfg[s.ctx].valid = 1'b0;
  endtask

  // Abort one user after its output has started
  task automatic late_abort_run();
    slot_scn s;
    int      u;
    s = scn_list[0];
    u = s.late_abort_user;
    late_key = beat_key(s.slot_num, u);
    while (!open_count.exists(
        late_key
    ) || open_count[late_key] == 0) begin
      @(negedge clk);
      if (cycle > TIMEOUT) begin
        fail($sformatf("user %0d never opened a packet to abort", u));
        return;
      end
    end
    foreach (s.users[v]) begin
      if (s.users[v].prb_start < s.users[u].prb_start + s.users[u].prb_count
          && s.users[u].prb_start < s.users[v].prb_start + s.users[v].prb_count) begin
        late_shared[beat_key(s.slot_num, v)] = 1;
      end
    end
    $display("[%0d] aborting user %0d of slot %0d", cycle, u, s.slot_num);
    user_abort[s.ctx][u] = 1'b1;
  endtask

  task automatic run_traffic(int first_gap, bit first_now, int first_scn);
    fork
      drive_events(first_gap);
      drive_weights(first_now);
      manage_contexts(first_scn);
    join_none
  endtask

  task automatic wait_done();
    int start;
    start = cycle;
    while (remaining_beats() != 0 || ctx_cfg[0].valid || ctx_cfg[1].valid) begin
      @(negedge clk);
      if (cycle - start > TIMEOUT) begin
        fail($sformatf("time-out with %0d beats missing", remaining_beats()));
        foreach (expected[k])
        if (expected[k].size() != 0)
          $display("  slot %0d user %0d: %0d beats left", k / 16, k % 16, expected[k].size());
        break;
      end
    end
    repeat (50) @(negedge clk);
  endtask

  // Every RE of the flushed slot's accepted data symbols is carried by a lane
  // or counted once, in an aborted or a flushed count record
  task automatic check_flushed_counts();
    slot_scn s;
    s = scn_list[0];
    foreach (s.users[u]) begin
      int owner;
      int expected_count;
      int expected_sym;
      int got;
      owner = u;
      foreach (s.users[v]) begin
        if (v < owner && s.users[v].prb_start == s.users[u].prb_start) owner = v;
      end
      if (owner != u) continue;
      expected_count = 0;
      expected_sym   = -1;
      for (int t = s.users[u].sym_first; t <= s.users[u].sym_last; t++) begin
        int stop;
        if (s.pilot_mask[t] || !ev_cycle.exists(beat_key(s.slot_num, t))) continue;
        if (ev_cycle[beat_key(s.slot_num, t)] >= flush_cycle) continue;
        stop = 12 * (s.users[u].prb_start + s.users[u].prb_count);
        if (stop > s.num_sc[t]) stop = s.num_sc[t];
        for (int sc = 12 * s.users[u].prb_start; sc < stop; sc++) begin
          if (!carried_re.exists(t * 4096 + sc)) begin
            expected_count += NUM_ANT;
            if (expected_sym < 0) expected_sym = t;
          end
        end
      end
      got = (flushed_count.exists(u) ? flushed_count[u] : 0) +
          (aborted_count.exists(u) ? aborted_count[u] : 0);
      $display("[%0d] flushed slot %0d owner %0d: %0d samples not carried, %0d in records", cycle,
               s.slot_num, u, expected_count, got);
      if (got != expected_count) begin
        fail($sformatf(
             "flushed slot owner %0d: %0d samples in records, %0d expected", u, got, expected_count
             ));
      end

      // Check the symbol of the flushed count, the owner's first symbol with a sample left
      if (flushed_sym.exists(u) && aborted_count[u] == 0 && flushed_sym[u] != expected_sym) begin
        fail($sformatf(
             "flushed slot owner %0d: flushed count under symbol %0d, expected %0d",
             u,
             flushed_sym[u],
             expected_sym
             ));
      end
    end
  endtask

  task automatic final_checks();
    foreach (open_count[k]) begin
      if (open_count[k] != 0)
        fail($sformatf("packet of slot %0d user %0d left open", k / 16, k % 16));
    end
    // Counts of the flushed slot after the flush are not sent
    for (int i = expected_counts.size() - 1; i >= 0; i--) begin
      if (expected_counts[i].slot == flushed_slot) expected_counts.delete(i);
    end
    for (int i = expected_ecc.size() - 1; i >= 0; i--) begin
      if (expected_ecc[i].slot == flushed_slot) expected_ecc.delete(i);
    end
    if (expected_ecc.size() != 0) begin
      fail($sformatf(
           "%0d REC_ECC_DATA records missing, first user %0d sym %0d",
           expected_ecc.size(),
           expected_ecc[0].user,
           expected_ecc[0].sym
           ));
    end
    $display("[%0d] %0d REC_ECC_DATA records checked", cycle, ecc_seen);
    if (expected_counts.size() != 0) begin
      fail($sformatf(
           "%0d count records missing, first user %0d sym %0d count %0d",
           expected_counts.size(),
           expected_counts[0].user,
           expected_counts[0].sym,
           expected_counts[0].count
           ));
    end
    if (busy != '0) fail("busy high at the end");
    if (flushed_slot >= 0) check_flushed_counts();
    if (!do_flush && !do_late_abort && sat_seen != expected_sat) begin
      fail($sformatf("%0d saturation events, %0d expected", sat_seen, expected_sat));
    end
    foreach (rslot_busy[i]) if (rslot_busy[i]) fail($sformatf("ring slot %0d never released", i));
  endtask

  initial begin
    if (!$value$plusargs("name=%s", name)) name = "eq";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("layers=%d", mode_layers)) mode_layers = 1;
    if (!$value$plusargs("out_stall=%d", out_stall)) out_stall = 0;
    if (!$value$plusargs("ring_stall=%d", ring_stall)) ring_stall = 0;
    if (!$value$plusargs("rec_stall=%d", rec_stall)) rec_stall = 0;
    if (!$value$plusargs("slots=%d", num_slots)) num_slots = 2;
    if (!$value$plusargs("erasure=%d", erasure_pct)) erasure_pct = 0;
    do_flush = $test$plusargs("flush");
    do_abort = $test$plusargs("abort");
    do_late_abort = $test$plusargs("late_abort");
    do_short = $test$plusargs("short");
    do_reset = $test$plusargs("reset");
    do_causal = $test$plusargs("causal");
    do_shared = $test$plusargs("shared");
    do_rate = $test$plusargs("rate");
    do_mix = $test$plusargs("mix");
    do_full = $test$plusargs("full");
    do_sweep = $test$plusargs("sweep_phase");
    do_wide = $test$plusargs("wide");
    fast = do_rate || do_full;
    rng_seed(seed);
    $display("[0] run %s, seed %0d, layers %0d", name, seed, mode_layers);

    reset_inputs();
    rd_rsp_valid = 1'b0;
    rd_rsp = '0;
    m_axis_eq_tready = 1'b1;
    rec_ready = 1'b1;
    rd_req_ready = 1'b1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Reset in mid-traffic, then start again
    if (do_reset) begin
      prepare(10, 1);
      run_traffic(range(1, 50), 0, 0);
      repeat (range(2000, 6000)) @(negedge clk);
      while (!packet_open(-1) || !m_axis_eq_tvalid) @(negedge clk);
      $display("[%0d] reset in mid-packet after %0d beats", cycle, beats_seen);
      stop_traffic = 1;
      traffic_gen++;
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      reset_inputs();
      rd_rsp_valid = 1'b0;
      repeat (3) @(negedge clk);
      stop_traffic = 0;
      force_pilot0 = 1;
      prepare(40, 5);
      // The first context is loaded during the reset, so the first event and
      // the first weight record arrive in the first cycle after it
      ctx_cfg[0] = make_cfg(scn_list[0]);
      for (int u = 0; u < MAX_USERS; u++) user_abort[0][u] = scn_list[0].aborted[u];
      scn_by_ctx[0] = scn_list[0];
      pass_ctx.push_back(0);
      pass_sym.push_back(0);
      skip_first_pass = 1;
      rst_n = 1'b1;
      run_traffic(0, 1, 1);
    end else begin
      prepare(1, 1);
      run_traffic(range(1, 50), 0, 0);
    end

    if (do_flush) flush_run();
    if (do_late_abort) late_abort_run();
    wait_done();
    final_checks();
    $display("[%0d] %0d beats, %0d closing beats, %0d records, %0d releases, %0d saturations",
             cycle, beats_seen, closes_seen, records_seen, releases_seen, sat_seen);
    if (do_rate) begin
      real rate;
      rate = real'(lanes_seen) / real'(mode_layers) / real'(last_beat_cycle - first_beat_cycle + 1);
      $display("[%0d] %0d REs in %0d cycles, %0.3f RE a cycle", cycle, lanes_seen / mode_layers,
               last_beat_cycle - first_beat_cycle + 1, rate);
      if (rate < 0.95) fail("equalizer rate below 0.95 RE a cycle");
    end
    if (do_full) begin
      int  full_beats;
      real rate;
      full_beats = 3 * NUM_LAYERS * MAX_CARRIER * (SYMS_PER_SLOT - 4);
      rate = real'(lanes_seen) / real'(NUM_LAYERS) / real'(last_beat_cycle - first_beat_cycle + 1);
      $display("[%0d] full load: %0d beats (%0d expected), %0d REs in %0d cycles, %0.4f RE a cycle",
               cycle, beats_seen, full_beats, lanes_seen / NUM_LAYERS,
               last_beat_cycle - first_beat_cycle + 1, rate);
      if (beats_seen != full_beats) fail("full-load beat count");
      if (rate < 0.99) fail("full-load rate below 0.99 RE a cycle");
    end
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s", name);
    $finish;
  end

endmodule
