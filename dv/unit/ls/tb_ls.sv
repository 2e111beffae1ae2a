// LS unit testbench

// The model computes in int and longint and passes small values as int
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module tb_ls;
  import tce_pkg::*;

  localparam int unsigned SLOTS = 60;
  localparam longint WATCHDOG_CYCLES = 3000000;
  localparam longint STALL_CYCLES = 100000;
  localparam int CHOICE_WAIT_CYCLES = 5000;
  localparam int unsigned NUM_RSLOT = 8;

  logic                                           clk;
  logic                                           rst_n;
  ctx_cfg_t         [ NUM_CTX-1:0]                ctx_cfg;
  logic             [ NUM_CTX-1:0]                ctx_flush;
  logic             [ NUM_CTX-1:0][MAX_USERS-1:0] user_abort;
  port_timing_tab_t                               port_timing;
  est_choice_tab_t                                est_choice;
  logic                                           meas_valid;
  meas_beat_t                                     meas_beat;
  logic                                           meas_est_valid;
  meas_est_t                                      meas_est;
  logic                                           sym_event_valid;
  sym_event_t                                     sym_event;
  logic                                           pilot_rsp_valid;
  logic                                           pilot_rsp_ready;
  dma_rd_rsp_t                                    pilot_rsp;
  logic                                           pilot_done_valid;
  pilot_done_t                                    pilot_done;
  logic                                           rd_req_valid;
  logic                                           rd_req_ready;
  ring_rd_req_t                                   rd_req;
  logic                                           rd_req_silent;
  logic                                           rd_rsp_valid;
  logic                                           rd_rsp_ready;
  ring_rd_rsp_t                                   rd_rsp;
  logic             [MAX_RING-1:0]                rslot_release;
  logic                                           ls_est_valid;
  logic                                           ls_est_ready;
  ls_est_t                                        ls_est;
  logic                                           stats_re_valid;
  logic                                           stats_re_ready;
  stats_re_t                                      stats_re;
  logic                                           comb_seq_valid;
  comb_seq_t                                      comb_seq;
  logic                                           fs_pass_valid;
  fs_pass_t                                       fs_pass;
  logic                                           abort_valid;
  abort_req_t                                     abort_req;
  logic                                           rec_valid;
  logic                                           rec_ready;
  rec_event_t                                     rec_event;
  logic                                           sat_event;
  logic             [ NUM_CTX-1:0]                busy;

  initial clk = 1'b0;
  always #5 clk = !clk;

  tce_ls #(
      .CFG(TCE_CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_cfg         (ctx_cfg),
      .ctx_flush       (ctx_flush),
      .user_abort      (user_abort),
      .port_timing     (port_timing),
      .est_choice      (est_choice),
      .meas_valid      (meas_valid),
      .meas_beat       (meas_beat),
      .meas_est_valid  (meas_est_valid),
      .meas_est        (meas_est),
      .sym_event_valid (sym_event_valid),
      .sym_event       (sym_event),
      .pilot_rsp_valid (pilot_rsp_valid),
      .pilot_rsp_ready (pilot_rsp_ready),
      .pilot_rsp       (pilot_rsp),
      .pilot_done_valid(pilot_done_valid),
      .pilot_done      (pilot_done),
      .rd_req_valid    (rd_req_valid),
      .rd_req_ready    (rd_req_ready),
      .rd_req          (rd_req),
      .rd_req_silent   (rd_req_silent),
      .rd_rsp_valid    (rd_rsp_valid),
      .rd_rsp_ready    (rd_rsp_ready),
      .rd_rsp          (rd_rsp),
      .rslot_release   (rslot_release),
      .ls_est_valid    (ls_est_valid),
      .ls_est_ready    (ls_est_ready),
      .ls_est          (ls_est),
      .stats_re_valid  (stats_re_valid),
      .stats_re_ready  (stats_re_ready),
      .stats_re        (stats_re),
      .comb_seq_valid  (comb_seq_valid),
      .comb_seq_ready  (1'b1),
      .comb_seq        (comb_seq),
      .fs_pass_valid   (fs_pass_valid),
      .fs_pass_ready   (1'b1),
      .fs_pass         (fs_pass),
      .abort_valid     (abort_valid),
      .abort_req       (abort_req),
      .rec_valid       (rec_valid),
      .rec_ready       (rec_ready),
      .rec_event       (rec_event),
      .sat_event       (sat_event),
      .busy            (busy)
  );

  // --------------------------------------------------------------------------
  // Arithmetic of the design page
  // --------------------------------------------------------------------------
  typedef struct {
    longint re;
    longint im;
  } wide_t;

  int code_re[8] = '{32767, 23170, 0, -23170, -32767, -23170, 0, 23170};
  int code_im[8] = '{0, 23170, 32767, 23170, 0, -23170, -32767, -23170};

  function automatic int sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  function automatic int round_off(longint value, int n);
    return sat16((value + (longint'(1) <<< (n - 1))) >>> n);
  endfunction

  function automatic cplx16_t conj_mult(cplx16_t y, cplx16_t p);
    cplx16_t z;
    z.re = 16'(round_off(longint'(y.re) * p.re + longint'(y.im) * p.im, 15));
    z.im = 16'(round_off(longint'(y.im) * p.re - longint'(y.re) * p.im, 15));
    return z;
  endfunction

  function automatic wide_t code_removal(cplx16_t z, int m);
    wide_t q;
    q.re = longint'(z.re) * code_re[m] + longint'(z.im) * code_im[m];
    q.im = longint'(z.im) * code_re[m] - longint'(z.re) * code_im[m];
    return q;
  endfunction

  function automatic cplx16_t full_pilot(cplx16_t p, int m);
    cplx16_t v;
    v.re = 16'(round_off(longint'(p.re) * code_re[m] - longint'(p.im) * code_im[m], 15));
    v.im = 16'(round_off(longint'(p.re) * code_im[m] + longint'(p.im) * code_re[m], 15));
    return v;
  endfunction

  // --------------------------------------------------------------------------
  // Scenario state
  // --------------------------------------------------------------------------
  typedef struct {
    bit accepted;
    bit multi;
    int first_sc;
    int end_sc;
    int comb;
    int offset;
    int count;
    int layers;
    int shift[4];
    int base;
  } user_t_tb;

  typedef struct {
    int user;
    int port;
    int k;
  } lane_tb_t;

  typedef struct {meas_est_t est;} meas_exp_t;

  user_t_tb                  users            [  NUM_CTX] [     MAX_USERS];
  int                        carrier_prb      [  NUM_CTX];
  cplx16_t                   store            [  NUM_CTX] [MAX_PILOT_SYMS] [PILOT_STORE_WORDS];
  bit                        ready_bits       [  NUM_CTX] [MAX_PILOT_SYMS] [        MAX_USERS];
  bit                        fetch_failed     [  NUM_CTX] [     MAX_USERS];
  cplx16_t                   ring_data        [NUM_RSLOT] [        MAX_SC] [          MAX_ANT];
  logic        [MAX_ANT-1:0] ring_bad         [NUM_RSLOT] [        MAX_SC];

  meas_est_t                 exp_meas         [        $];
  ls_est_t                   exp_ls           [        $];
  stats_re_t                 exp_stats        [        $];
  pilot_done_t               exp_done         [        $];
  abort_req_t                exp_abort        [        $];
  rec_event_t                exp_rec          [        $];
  rec_event_t                exp_rec_future   [        $];
  int                        exp_abort_records[        $];
  int                        exp_release      [        $];
  int                        exp_release_ctx  [        $];

  bit                        stop_ctx         [  NUM_CTX];
  int                        errors;
  int                        meas_seen;
  int                        ls_seen;
  int                        stats_seen;
  int                        done_seen;
  int                        abort_seen;
  int                        release_seen;
  int                        flushes;
  int                        resets;
  bit                        in_reset;

  // Timing ramps that the table will hold for each port during the passes
  int                        tb_step          [  NUM_CTX] [     MAX_USERS] [        MAX_PORTS];
  bit                        plan_valid       [  NUM_CTX] [     MAX_USERS] [        MAX_PORTS];
  int                        sine_q           [      257];

  // Noiseless channel of the leakage run, and its error sums per port
  bit                        leak_on;
  real                       leak_h_re        [MAX_PORTS] [       MAX_ANT];
  real                       leak_h_im        [MAX_PORTS] [       MAX_ANT];
  real                       leak_err         [MAX_PORTS];
  real                       leak_pow         [MAX_PORTS];
  cplx16_t                   fixed_samples    [   MAX_SC] [       MAX_ANT];
  bit                        fixed_on;
  int                        timing_waits;
  int                        shared_flags;

  initial begin
    for (int j = 0; j <= 256; j++) begin
      sine_q[j] = $rtoi($floor(32767.0 * $sin(2.0 * 3.14159265358979 * j / 1024.0) + 0.5));
    end
  end

  // Phase step of a user, zero where its entry is not valid
  function automatic int user_step(int ctx, int u);
    return plan_valid[ctx][u][0] ? tb_step[ctx][u][0] : 0;
  endfunction

  // Cosine and sine of the ramp of step g at carrier subcarrier sc
  function automatic void ramp_trig(int g, int sc, output longint c, output longint sn);
    int theta, i, r;
    theta = (g * sc) & 16'hFFFF;
    i = ((theta + 32) >> 6) & 1023;
    r = i & 255;
    case (i >> 8)
      0: begin
        c  = sine_q[256-r];
        sn = sine_q[r];
      end
      1: begin
        c  = -sine_q[r];
        sn = sine_q[256-r];
      end
      2: begin
        c  = -sine_q[256-r];
        sn = -sine_q[r];
      end
      default: begin
        c  = sine_q[r];
        sn = -sine_q[256-r];
      end
    endcase
  endfunction

  // Rotate a pilot forward by step g, unchanged for a zero step
  function automatic cplx16_t ramp_forward(cplx16_t v, int g, int sc);
    longint c, sn;
    cplx16_t result;
    if ((g & 16'hFFFF) == 0) return v;
    ramp_trig(g, sc, c, sn);
    result.re = 16'(sat16((longint'(v.re) * c - longint'(v.im) * sn + 16384) >>> 15));
    result.im = 16'(sat16((longint'(v.im) * c + longint'(v.re) * sn + 16384) >>> 15));
    return result;
  endfunction

  // Rotate an estimate back by step g at position sc, unchanged for a zero step
  function automatic cplx16_t ramp_back(cplx16_t h, int g, int sc);
    longint c, sn;
    cplx16_t v;
    if ((g & 16'hFFFF) == 0) return h;
    ramp_trig(g, sc, c, sn);
    v.re = 16'(sat16((longint'(h.re) * c + longint'(h.im) * sn + 16384) >>> 15));
    v.im = 16'(sat16((longint'(h.im) * c - longint'(h.re) * sn + 16384) >>> 15));
    return v;
  endfunction

  // Ramp of user u relative to the first user of its group
  function automatic int relative_step(int ctx, int u, int first);
    return user_step(ctx, u) - user_step(ctx, first);
  endfunction

  // Plan the ramps of a slot, and clear the table until the measurement
  task automatic plan_timing(int c, bit fetch0_ok[MAX_USERS]);
    port_timing[c] = '0;
    for (int u = 0; u < MAX_USERS; u++) begin
      int step;
      bit valid;
      step  = $urandom_range(0, 4000) - 2000;
      valid = fetch0_ok[u] || ($urandom_range(0, 1) == 0);
      if ($urandom_range(0, 7) == 0) step = 0;
      for (int p = 0; p < MAX_PORTS; p++) begin
        tb_step[c][u][p] = step;
        plan_valid[c][u][p] = valid && (p < users[c][u].layers);
      end
    end
  endtask

  task automatic publish_timing(int c, int delay);
    repeat (delay) @(negedge clk);
    for (int u = 0; u < MAX_USERS; u++) begin
      for (int p = 0; p < MAX_PORTS; p++) begin
        port_timing[c][u][p].valid = plan_valid[c][u][p];
        port_timing[c][u][p].phase_step = plan_valid[c][u][p] ? 16'(tb_step[c][u][p]) : '0;
      end
    end
  endtask

  // Lanes of one subcarrier, in user and port order
  function automatic void lanes_at(int ctx, int pidx, int sc, ref lane_tb_t lanes[$]);
    lanes.delete();
    for (int u = 0; u < MAX_USERS; u++) begin
      user_t_tb entry;
      int       first_pilot;
      int       k;
      entry = users[ctx][u];
      if (!entry.accepted || !ready_bits[ctx][pidx][u]) continue;
      if (sc < entry.first_sc || sc >= entry.end_sc || (sc % entry.comb) != entry.offset) continue;
      first_pilot = entry.first_sc + (((entry.offset - entry.first_sc) % entry.comb)
                                       + entry.comb) % entry.comb;
      k = (sc - first_pilot) / entry.comb;
      if (k >= entry.count) continue;
      for (int p = 0; p < entry.layers; p++) lanes.push_back('{user: u, port: p, k: k});
    end
  endfunction

  function automatic bit allocated_at(int ctx, int sc);
    for (int u = 0; u < MAX_USERS; u++) begin
      if (users[ctx][u].accepted && sc >= users[ctx][u].first_sc && sc < users[ctx][u].end_sc)
        return 1;
    end
    return 0;
  endfunction

  function automatic int sc_of(int ctx, int u, int k);
    user_t_tb entry;
    entry = users[ctx][u];
    return entry.first_sc + (((entry.offset - entry.first_sc) % entry.comb) + entry.comb)
        % entry.comb + k * entry.comb;
  endfunction

  // Estimate of one port at one block or pilot, over antennas first..first+n-1
  function automatic void port_estimate(int ctx, int pidx, int u, int p, int k_first, int k_count,
                                        bit use_ring, int rslot, cplx16_t samples[MAX_SC][MAX_ANT],
                                        int ant_first, int ant_count, ref cplx16_t h[MAX_ANT],
                                        ref bit fault);
    user_t_tb entry;
    entry = users[ctx][u];
    fault = 0;
    for (int a = 0; a < ant_count; a++) begin
      wide_t sum;
      sum.re = 0;
      sum.im = 0;
      for (int k = k_first; k < k_first + k_count; k++) begin
        int      sc;
        cplx16_t y;
        cplx16_t z;
        cplx16_t pilot;
        wide_t   q;
        sc = sc_of(ctx, u, k);
        y  = samples[sc][ant_first+a];
        if (use_ring) begin
          if (ring_bad[rslot][sc] != 0) fault = 1;
          if (ring_bad[rslot][sc][ant_first+a]) y = '0;
        end
        pilot = store[ctx][pidx][(entry.base+k)%PILOT_STORE_WORDS];
        if (use_ring) begin
          lane_tb_t here[$];
          lanes_at(ctx, pidx, sc, here);
          pilot = ramp_forward(pilot, user_step(ctx, here[0].user), sc);
        end
        z = conj_mult(y, pilot);
        q = code_removal(z, (entry.shift[p] * k) % 8);
        sum.re += q.re;
        sum.im += q.im;
      end
      if (k_count == 1) begin
        h[a].re = 16'(round_off(sum.re, 15));
        h[a].im = 16'(round_off(sum.im, 15));
      end else begin
        h[a].re = 16'(round_off(sum.re, 17));
        h[a].im = 16'(round_off(sum.im, 17));
      end
    end
  endfunction

  // Block of pilot k whose estimate completes there, or -1
  function automatic int block_ending(user_t_tb entry, int k, ref int k_first);
    int last_block;
    last_block = (entry.count - 1) / 4;
    if (!entry.multi) begin
      k_first = k;
      return k;
    end
    if ((k / 4) < last_block && (k % 4) == 3) begin
      k_first = k - 3;
      return k / 4;
    end
    if (k == entry.count - 1) begin
      k_first = entry.count - 4;
      return last_block;
    end
    return -1;
  endfunction

  // Expected outputs of one pilot symbol
  function automatic void model_symbol(int ctx, int pidx, int sym, int rslot,
                                       cplx16_t samples[MAX_SC][MAX_ANT], bit est_ok, bit meas_on);
    int groups;
    bit faulted[MAX_USERS];
    groups = MAX_ANT / GROUP_ANT;

    // Users that share a PRB with a user missing its pilot data
    if (meas_on) begin
      for (int v = 0; v < MAX_USERS; v++) begin
        bit flagged;
        flagged = 0;
        if (!users[ctx][v].accepted || !ready_bits[ctx][pidx][v]) continue;
        for (int u = 0; u < MAX_USERS; u++) begin
          if (!users[ctx][u].accepted || ready_bits[ctx][pidx][u]) continue;
          if (users[ctx][u].first_sc < users[ctx][v].end_sc
              && users[ctx][v].first_sc < users[ctx][u].end_sc)
            flagged = 1;
        end
        if (flagged) begin
          rec_event_t r;
          r = '0;
          r.code = REC_SHARED_FLAGGED;
          r.ctx = ctx_t'(ctx);
          r.slot = ctx_cfg[ctx].slot;
          r.user = user_t'(v);
          r.sym = sym_t'(sym);
          r.count = 1;
          exp_rec.push_back(r);
          shared_flags++;
        end
      end
    end

    // Measurement pass, one beat per subcarrier and group
    if (meas_on) begin
      for (int sc = 0; sc < 12 * carrier_prb[ctx]; sc++) begin
        lane_tb_t lanes[$];
        lanes_at(ctx, pidx, sc, lanes);
        for (int g = 0; g < groups; g++) begin
          foreach (lanes[j]) begin
            int k_first;
            int block;
            user_t_tb entry;
            meas_est_t e;
            cplx16_t h[MAX_ANT];
            bit fault;
            entry = users[ctx][lanes[j].user];
            block = block_ending(entry, lanes[j].k, k_first);
            if (block < 0) continue;
            port_estimate(ctx, pidx, lanes[j].user, lanes[j].port, k_first, entry.multi ? 4 : 1, 0,
                          rslot, samples, GROUP_ANT * g, GROUP_ANT, h, fault);
            e = '0;
            e.ctx = ctx_t'(ctx);
            e.user = user_t'(lanes[j].user);
            e.port = port_t'(lanes[j].port);
            e.pidx = pidx_t'(pidx);
            e.sc =
                sc_t'(entry.multi ? sc_of(ctx, lanes[j].user, k_first) + 3 * entry.comb / 2 : sc);
            e.group = g[0];
            e.first = entry.multi ? (block == 0) : (lanes[j].k == 0);
            e.last = (lanes[j].k == entry.count - 1);
            for (int a = 0; a < GROUP_ANT; a++) e.h[a] = h[a];
            exp_meas.push_back(e);
          end
        end
      end
    end

    if (!est_ok) return;

    // Estimation pass over the allocated subcarriers
    foreach (faulted[u]) faulted[u] = 0;
    begin
      int last_sc;
      last_sc = -1;
      for (int sc = 0; sc < 12 * carrier_prb[ctx]; sc++) if (allocated_at(ctx, sc)) last_sc = sc;
      for (int sc = 0; sc <= last_sc; sc++) begin
        lane_tb_t  lanes    [        $];
        stats_re_t s;
        bit        new_fault[MAX_USERS];
        bit        any_new;
        if (!allocated_at(ctx, sc)) continue;
        lanes_at(ctx, pidx, sc, lanes);
        s = '0;
        s.ctx = ctx_t'(ctx);
        s.pidx = pidx_t'(pidx);
        s.sym = sym_t'(sym);
        s.sc = sc_t'(sc);
        s.last = (sc == last_sc);
        s.fault = (lanes.size() > 0) && (ring_bad[rslot][sc] != 0);
        for (int a = 0; a < MAX_ANT; a++) begin
          s.y[a] = ring_bad[rslot][sc][a] ? '0 : samples[sc][a];
        end
        any_new = 0;
        foreach (new_fault[u]) new_fault[u] = 0;
        foreach (lanes[j]) begin
          int       k_first;
          int       block;
          int       apply_first;
          int       apply_count;
          user_t_tb entry;
          cplx16_t  h           [MAX_ANT];
          bit       fault;
          entry = users[ctx][lanes[j].user];
          s.port_valid[j] = 1'b1;
          s.port_user[j] = user_t'(lanes[j].user);
          s.port_idx[j] = port_t'(lanes[j].port);
          s.pilot[j] = full_pilot(
              store[ctx][pidx][(entry.base+lanes[j].k)%PILOT_STORE_WORDS],
              (entry.shift[lanes[j].port] * lanes[j].k) % 8
          );
          if (!entry.multi) begin
            apply_first = lanes[j].k;
            apply_count = 1;
          end else if (lanes[j].k / 4 < (entry.count - 1) / 4) begin
            apply_first = 4 * (lanes[j].k / 4);
            apply_count = 4;
          end else begin
            apply_first = entry.count - 4;
            apply_count = 4;
          end
          port_estimate(ctx, pidx, lanes[j].user, lanes[j].port, apply_first, apply_count, 1, rslot,
                        samples, 0, MAX_ANT, h, fault);
          for (int a = 0; a < MAX_ANT; a++) begin
            s.h_ls[j][a] = ramp_back(
                h[a],
                relative_step(
                    ctx, lanes[j].user, lanes[0].user
                ),
                entry.multi ? sc_of(
                    ctx, lanes[j].user, apply_first) + 3 * entry.comb / 2 : sc
            );
          end

          block = block_ending(entry, lanes[j].k, k_first);
          if (block >= 0) begin
            ls_est_t e;
            port_estimate(ctx, pidx, lanes[j].user, lanes[j].port, k_first, entry.multi ? 4 : 1, 1,
                          rslot, samples, 0, MAX_ANT, h, fault);
            e = '0;
            e.ctx = ctx_t'(ctx);
            e.user = user_t'(lanes[j].user);
            e.port = port_t'(lanes[j].port);
            e.pidx = pidx_t'(pidx);
            e.sym = sym_t'(sym);
            e.sc =
                sc_t'(entry.multi ? sc_of(ctx, lanes[j].user, k_first) + 3 * entry.comb / 2 : sc);
            e.first = entry.multi ? (block == 0) : (lanes[j].k == 0);
            e.last = (lanes[j].k == entry.count - 1);
            e.fault = fault;
            for (int a = 0; a < MAX_ANT; a++) begin
              e.h[a] =
                  ramp_back(h[a], relative_step(ctx, lanes[j].user, lanes[0].user), int'(e.sc));
            end
            exp_ls.push_back(e);
          end
        end
        // Abort every user that the zeroed RE reaches
        if (ring_bad[rslot][sc] != 0) begin
          for (int u = 0; u < MAX_USERS; u++) begin
            user_t_tb entry;
            bit       holds;
            bit       overlaps;
            entry = users[ctx][u];
            if (!entry.accepted || !ready_bits[ctx][pidx][u] || faulted[u]) continue;
            holds = (sc >= entry.first_sc) && (sc < entry.end_sc);
            overlaps = (lanes.size() > 0)
                && (entry.first_sc < users[ctx][lanes[0].user].end_sc)
                && (users[ctx][lanes[0].user].first_sc < entry.end_sc);
            if (holds || overlaps) begin
              new_fault[u] = 1;
              any_new = 1;
            end
          end
        end
        if (any_new) begin
          abort_req_t ab;
          int records;
          records = 0;
          ab = '0;
          ab.ctx = ctx_t'(ctx);
          ab.code = REC_ECC_PILOT;
          for (int u = 0; u < MAX_USERS; u++) begin
            if (new_fault[u]) begin
              rec_event_t r;
              ab.users[u] = 1'b1;
              faulted[u] = 1;
              r = '0;
              r.code = REC_ECC_PILOT;
              r.ctx = ctx_t'(ctx);
              r.slot = ctx_cfg[ctx].slot;
              r.user = user_t'(u);
              r.sym = sym_t'(sym);
              r.count = 1;
              exp_rec_future.push_back(r);
              records++;
            end
          end
          exp_abort.push_back(ab);
          exp_abort_records.push_back(records);
        end
        exp_stats.push_back(s);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------
  int ready_percent;
  int ring_ready_percent;
  int rec_ready_percent;

  always @(posedge clk) begin
    ls_est_ready   <= ($urandom_range(1, 100) <= ready_percent);
    stats_re_ready <= ($urandom_range(1, 100) <= ready_percent);
    rd_req_ready   <= ($urandom_range(1, 100) <= ring_ready_percent);
    rec_ready      <= ($urandom_range(1, 100) <= rec_ready_percent);
  end

  // Ring model: responses in order after a random delay
  typedef struct {
    ring_rd_rsp_t rsp;
    longint       due;
  } ring_pending_t;

  ring_pending_t ring_queue[$];
  longint        now;

  always @(posedge clk) begin
    now++;
    if (!rst_n || in_reset) begin
      ring_queue.delete();
      rd_rsp_valid <= 1'b0;
    end else begin
      if (rd_rsp_valid && rd_rsp_ready) void'(ring_queue.pop_front());
      if (rd_req_valid && rd_req_ready) begin
        ring_pending_t entry;
        int slot_index;
        slot_index = int'(rd_req.rslot) % NUM_RSLOT;
        entry.due = now + $urandom_range(1, 5);
        entry.rsp.uncorrectable = ring_bad[slot_index][rd_req.sc];
        entry.rsp.corrected = '0;
        for (int a = 0; a < MAX_ANT; a++) begin
          entry.rsp.sample[a] = ring_data[slot_index][rd_req.sc][a];
          if (ring_bad[slot_index][rd_req.sc][a]) entry.rsp.sample[a] = 16'h5a5a;
        end
        if (ring_queue.size() > 0 && ring_queue[$].due > entry.due) entry.due = ring_queue[$].due;
        ring_queue.push_back(entry);
      end
      if (ring_queue.size() > 0 && ring_queue[0].due <= now
          && !(rd_rsp_valid && rd_rsp_ready && ring_queue.size() == 0)) begin
        rd_rsp_valid <= 1'b1;
        rd_rsp <= ring_queue[0].rsp;
      end else begin
        rd_rsp_valid <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------
  task automatic report(string what);
    if (errors < 12) $display("  [%0t] error: %s", $time, what);
    errors++;

    // Stop a run that has gone wrong for good rather than let it crawl on
    if (errors >= 200) begin
      $display("FAIL ls (%0d errors, stopped early)", errors);
      $finish;
    end
  endtask

  // Give every user linear interpolation at every pilot symbol, so that no
  // pass waits for a choice and no user is DFT-smoothed, except for the
  // users whose choice a run withholds
  bit withhold_choice[NUM_CTX][MAX_USERS];

  always_comb begin
    est_choice = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int u = 0; u < MAX_USERS; u++) begin
        for (int p = 0; p < MAX_PILOT_SYMS; p++) begin
          est_choice[c][u][p].valid = !withhold_choice[c][u];
          est_choice[c][u][p].est   = EST_LINEAR;
        end
      end
    end
  end

  // Check that no user of these passes is DFT-smoothed, so no pre-read runs
  always @(posedge clk) begin
    if (rst_n && !in_reset && comb_seq_valid) report("comb_seq beat without a DFT-smoothed user");
    if (rst_n && !in_reset && fs_pass_valid && (fs_pass.dft != '0 || fs_pass.smoothed != '0)) begin
      report("fs_pass names DFT-smoothed users");
    end
  end

  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      if (meas_est_valid) begin
        meas_seen++;
        if (exp_meas.size() == 0) report("unexpected meas_est");
        else begin
          meas_est_t e;
          e = exp_meas.pop_front();
          if (meas_est !== e) begin
            report($sformatf(
                   "meas_est user %0d port %0d sc %0d group %0d: got %h expected %h",
                   e.user,
                   e.port,
                   e.sc,
                   e.group,
                   meas_est,
                   e
                   ));
          end
        end
      end
      if (ls_est_valid && ls_est_ready) begin
        ls_seen++;
        if (leak_on) begin
          for (int a = 0; a < MAX_ANT; a++) begin
            real dr, di;
            dr = real'($signed(ls_est.h[a].re)) - leak_h_re[ls_est.port][a];
            di = real'($signed(ls_est.h[a].im)) - leak_h_im[ls_est.port][a];
            leak_err[ls_est.port] += dr * dr + di * di;
            leak_pow[ls_est.port] += leak_h_re[ls_est.port][a] ** 2 + leak_h_im[ls_est.port][a] ** 2;
          end
        end
        if (exp_ls.size() == 0) report("unexpected ls_est");
        else begin
          ls_est_t e;
          e = exp_ls.pop_front();
          if (ls_est !== e) begin
            report($sformatf(
                   "ls_est user %0d port %0d sc %0d: got %h expected %h",
                   e.user,
                   e.port,
                   e.sc,
                   ls_est,
                   e
                   ));
          end
        end
      end
      if (stats_re_valid && stats_re_ready) begin
        stats_seen++;
        if (exp_stats.size() == 0) report("unexpected stats_re");
        else begin
          stats_re_t e;
          e = exp_stats.pop_front();
          if (stats_re !== e) begin
            report($sformatf("stats_re sc %0d: got %h expected %h", e.sc, stats_re, e));
          end
        end
      end
      if (pilot_done_valid) begin
        done_seen++;
        if (exp_done.size() == 0) report("unexpected pilot_done");
        else begin
          pilot_done_t e;
          e = exp_done.pop_front();
          if (pilot_done !== e) report($sformatf("pilot_done got %h expected %h", pilot_done, e));
        end
      end
      if (abort_valid) begin
        abort_seen++;
        if (exp_abort.size() == 0) report("unexpected abort");
        else begin
          abort_req_t e;
          e = exp_abort.pop_front();
          if (abort_req !== e) report($sformatf("abort got %h expected %h", abort_req, e));
          // Records of a detected fault are due whatever happens to the context
          repeat (exp_abort_records.pop_front()) exp_rec.push_back(exp_rec_future.pop_front());
        end
      end
      // Fetch and ECC records come from two queues, so any order is allowed
      if (rec_valid && rec_ready) begin
        int found;
        found = -1;
        foreach (exp_rec[i]) if (found < 0 && exp_rec[i] === rec_event) found = i;
        if (found < 0) report($sformatf("unexpected record %h", rec_event));
        else exp_rec.delete(found);
      end
      for (int r = 0; r < MAX_RING; r++) begin
        if (rslot_release[r]) begin
          release_seen++;
          // Releases of different passes may leave in any order
          begin
            int found;
            found = -1;
            foreach (exp_release[i]) if (found < 0 && exp_release[i] == r) found = i;
            if (found < 0) report($sformatf("unexpected release of %0d", r));
            else begin
              exp_release.delete(found);
              exp_release_ctx.delete(found);
            end
          end
        end
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_flush[c]) drop_context(c);
      end
    end
  end

  function automatic void drop_context(int c);
    meas_est_t  keep_meas       [$];
    ls_est_t    keep_ls         [$];
    stats_re_t  keep_stats      [$];
    abort_req_t keep_abort      [$];
    rec_event_t keep_rec        [$];
    int         keep_release    [$];
    int         keep_release_ctx[$];
    int         keep_records    [$];
    foreach (exp_meas[i]) if (exp_meas[i].ctx != ctx_t'(c)) keep_meas.push_back(exp_meas[i]);
    foreach (exp_ls[i]) if (exp_ls[i].ctx != ctx_t'(c)) keep_ls.push_back(exp_ls[i]);
    foreach (exp_stats[i]) if (exp_stats[i].ctx != ctx_t'(c)) keep_stats.push_back(exp_stats[i]);
    foreach (exp_abort[i]) begin
      if (exp_abort[i].ctx != ctx_t'(c)) begin
        keep_abort.push_back(exp_abort[i]);
        keep_records.push_back(exp_abort_records[i]);
      end
    end
    foreach (exp_rec_future[i]) begin
      if (exp_rec_future[i].ctx != ctx_t'(c)) keep_rec.push_back(exp_rec_future[i]);
    end
    foreach (exp_release[i]) begin
      if (exp_release_ctx[i] != c) begin
        keep_release.push_back(exp_release[i]);
        keep_release_ctx.push_back(exp_release_ctx[i]);
      end
    end
    exp_meas = keep_meas;
    exp_ls = keep_ls;
    exp_stats = keep_stats;
    exp_abort = keep_abort;
    exp_abort_records = keep_records;
    exp_rec_future = keep_rec;
    exp_release = keep_release;
    exp_release_ctx = keep_release_ctx;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus tasks
  // --------------------------------------------------------------------------
  function automatic cplx16_t random_sample(int level);
    cplx16_t v;
    if (level == 0) begin
      v.re = 16'($urandom_range(0, 65535));
      v.im = 16'($urandom_range(0, 65535));
    end else begin
      v.re = 16'($urandom_range(0, 2 * level) - level);
      v.im = 16'($urandom_range(0, 2 * level) - level);
    end
    return v;
  endfunction

  // Build the users of one context
  task automatic make_context(int c, int slot_number);
    int prb;
    int next_word;
    int max_prb;
    @(negedge clk);
    ctx_cfg[c].valid = 1'b0;
    @(negedge clk);
    @(negedge clk);
    ctx_cfg[c] = '0;
    ctx_cfg[c].epoch = epoch_t'($urandom_range(0, 7));
    ctx_cfg[c].slot = slot_t'(slot_number);
    ctx_cfg[c].pilot_mask = 14'b00_1001_0010_0100;
    max_prb = ($urandom_range(0, 9) == 0) ? 60 : $urandom_range(3, 24);
    carrier_prb[c] = max_prb;
    ctx_cfg[c].carrier_prb = prb_t'(max_prb);
    for (int u = 0; u < MAX_USERS; u++) users[c][u] = '{default: 0};
    prb = $urandom_range(0, 2);
    next_word = $urandom_range(0, 3);
    begin
      int u;
      u = 0;
      while (u < MAX_USERS && prb < max_prb) begin
        int count;
        int comb_log;
        int groups;
        int offsets  [$];
        count = $urandom_range(1, 6);
        if (prb + count > max_prb) count = max_prb - prb;
        comb_log = $urandom_range(1, 3);
        groups   = $urandom_range(1, 2);
        for (int g = 0; g < groups && u < MAX_USERS; g++) begin
          int offset;
          int ports_left;
          int multi;
          int shifts[$];
          int base_shift;
          int pilot_total;
          offset = $urandom_range(0, (1 << comb_log) - 1);
          if (g == 1 && offset == offsets[0]) offset = (offset + 1) % (1 << comb_log);
          offsets.push_back(offset);
          ports_left = (groups == 2) ? 2 : $urandom_range(1, 4);
          pilot_total = (12 * count) >> comb_log;
          multi = (ports_left > 1) ? 1 : 0;
          if (multi && pilot_total < 4) ports_left = 1;
          multi = (ports_left > 1) ? 1 : 0;
          base_shift = $urandom_range(0, 1);
          for (int s = 0; s < 4; s++) shifts.push_back(base_shift + 2 * s);
          shifts.shuffle();
          while (ports_left > 0 && u < MAX_USERS) begin
            int layers;
            layers = $urandom_range(1, ports_left);
            users[c][u].accepted = ($urandom_range(0, 15) != 0);
            users[c][u].multi = multi;
            users[c][u].first_sc = 12 * prb;
            users[c][u].end_sc = 12 * (prb + count);
            users[c][u].comb = 1 << comb_log;
            users[c][u].offset = offset;
            users[c][u].count = pilot_total;
            users[c][u].layers = layers;
            users[c][u].base = next_word;
            for (int p = 0; p < layers; p++) users[c][u].shift[p] = shifts.pop_front();
            next_word += pilot_total + (($urandom_range(0, 3) == 0) ? $urandom_range(1, 3) : 0);
            next_word = ((next_word + 3) / 4) * 4 + (($urandom_range(0, 4) == 0) ? 1 : 0);

            ctx_cfg[c].users[u].valid = 1'b1;
            ctx_cfg[c].users[u].reject = users[c][u].accepted ? REJ_NONE : REJ_PORT_COLLIDE;
            ctx_cfg[c].users[u].sym_first = '0;
            ctx_cfg[c].users[u].sym_last = sym_t'(SYMS_PER_SLOT - 1);
            ctx_cfg[c].users[u].prb_start = prb_t'(prb);
            ctx_cfg[c].users[u].prb_count = prb_t'(count);
            ctx_cfg[c].users[u].layers = 3'(layers);
            ctx_cfg[c].users[u].comb = comb_e'(comb_log - 1);
            ctx_cfg[c].users[u].comb_offset = 3'(offset);
            for (int p = 0; p < layers; p++) begin
              int cover_bit;
              cover_bit = $urandom_range(0, 1);
              ctx_cfg[c].users[u].cover_code[p] = cover_bit[0];
              ctx_cfg[c].users[u].cshift[p] = 4'((users[c][u].shift[p] - 4 * cover_bit + 8) % 8);
            end
            ctx_cfg[c].users[u].pilot_count = (SC_W + 1)'(pilot_total);
            ctx_cfg[c].users[u].pilot_base  = SC_W'(users[c][u].base);
            ctx_cfg[c].users[u].group_multi = multi[0];
            ports_left -= layers;
            u++;
          end
        end
        prb += count + $urandom_range(0, 2);
      end
      ctx_cfg[c].num_users = 5'(u);
    end
    ctx_cfg[c].valid = 1'b1;
    for (int p = 0; p < MAX_PILOT_SYMS; p++) begin
      for (int u = 0; u < MAX_USERS; u++) ready_bits[c][p][u] = 0;
    end
    for (int u = 0; u < MAX_USERS; u++) fetch_failed[c][u] = 0;
    @(posedge clk);
    @(posedge clk);
  endtask

  // One pilot fetch: error 1 for a bad beat, 2 for a stale epoch
  task automatic send_fetch(int c, int u, int pidx, int fault_kind);
    pilot_tag_t tag;
    int         beats;
    bit         error;
    tag = '0;
    tag.ctx = ctx_t'(c);
    tag.user = user_t'(u);
    tag.pidx = pidx_t'(pidx);
    tag.epoch = ctx_cfg[c].epoch + ((fault_kind == 2) ? 1 : 0);
    beats = (users[c][u].count + 3) / 4;
    error = fault_kind != 0;
    for (int b = 0; b < beats; b++) begin
      logic [127:0] data;
      bit           bad;
      bad = (fault_kind == 1) && (b == beats / 2);
      for (int i = 0; i < 4; i++) begin
        cplx16_t v;
        v = random_sample(($urandom_range(0, 7) == 0) ? 0 : 23170);
        if (leak_on) begin
          v.re = ($urandom_range(0, 1) == 0) ? 16'sd23170 : -16'sd23170;
          v.im = ($urandom_range(0, 1) == 0) ? 16'sd23170 : -16'sd23170;
        end
        data[32*i+:32] = v;
        if (fault_kind == 0) store[c][pidx][(users[c][u].base+4*b+i)%PILOT_STORE_WORDS] = v;
      end
      while ($urandom_range(0, 2) == 0) @(negedge clk);
      @(negedge clk);
      pilot_rsp_valid = 1'b1;
      pilot_rsp.data  = data;
      pilot_rsp.tag   = DMA_TAG_W'(tag);
      pilot_rsp.last  = (b == beats - 1);
      pilot_rsp.error = bad;
      @(posedge clk);
      while (!pilot_rsp_ready) @(posedge clk);
      @(negedge clk);
      pilot_rsp_valid = 1'b0;
    end
    exp_done.push_back('{ctx: ctx_t'(c), user: user_t'(u), pidx: pidx_t'(pidx), error: error});
    if (fault_kind == 1 && !fetch_failed[c][u]) begin
      rec_event_t r;
      fetch_failed[c][u] = 1;
      r = '0;
      r.code = REC_PILOT_ERROR;
      r.ctx = ctx_t'(c);
      r.slot = ctx_cfg[c].slot;
      r.user = user_t'(u);
      r.sym = sym_t'(2 + 3 * pidx);
      r.count = 1;
      exp_rec.push_back(r);
    end
    if (!error) ready_bits[c][pidx][u] = 1;
  endtask

  // One pilot symbol: measurement beats, then its event
  task automatic send_symbol(int c, int pidx, int sym, int rslot, bit status_ok, int gap_percent);
    cplx16_t samples[MAX_SC][MAX_ANT];
    int      level;
    level = ($urandom_range(0, 5) == 0) ? 0 : 16000;
    for (int sc = 0; sc < 12 * carrier_prb[c]; sc++) begin
      for (int a = 0; a < MAX_ANT; a++) begin
        samples[sc][a] = fixed_on ? fixed_samples[sc][a] : random_sample(level);
        ring_data[rslot][sc][a] = samples[sc][a];
      end
      ring_bad[rslot][sc] = ($urandom_range(0, 150) == 0) ? MAX_ANT'($urandom_range(1, 255)) : '0;
      if (fixed_on) ring_bad[rslot][sc] = '0;
    end
    model_symbol(c, pidx, sym, rslot, samples, status_ok, 1);
    if (status_ok || 1) begin
      exp_release.push_back(rslot);
      exp_release_ctx.push_back(c);
    end
    for (int sc = 0; sc < 12 * carrier_prb[c]; sc++) begin
      for (int g = 0; g < MAX_GROUPS; g++) begin
        if (stop_ctx[c]) return;
        while ($urandom_range(1, 100) <= gap_percent) @(negedge clk);
        if (stop_ctx[c]) return;
        meas_valid = 1'b1;
        meas_beat.ctx = ctx_t'(c);
        meas_beat.sym = sym_t'(sym);
        meas_beat.pidx = pidx_t'(pidx);
        meas_beat.sc = sc_t'(sc);
        meas_beat.group = g[0];
        meas_beat.first = (sc == 0) && (g == 0);
        meas_beat.last = (sc == 12 * carrier_prb[c] - 1) && (g == MAX_GROUPS - 1);
        for (int a = 0; a < GROUP_ANT; a++) meas_beat.sample[a] = samples[sc][GROUP_ANT*g+a];
        @(negedge clk);
        meas_valid = 1'b0;
      end
    end
    repeat (3) @(negedge clk);
    if (stop_ctx[c]) return;
    sym_event = '0;
    sym_event.ctx = ctx_t'(c);
    sym_event.has_job = 1'b1;
    sym_event.slot = ctx_cfg[c].slot;
    sym_event.sym = sym_t'(sym);
    sym_event.rslot = rslot_t'(rslot);
    sym_event.in_ring = 1'b1;
    sym_event.is_pilot = 1'b1;
    sym_event.pidx = pidx_t'(pidx);
    sym_event.status = status_ok ? SYM_OK : SYM_SHORT;
    sym_event_valid = 1'b1;
    @(negedge clk);
    sym_event_valid = 1'b0;
  endtask

  task automatic wait_quiet(int limit);
    int cycles;
    cycles = 0;
    while ((exp_meas.size() > 0 || exp_ls.size() > 0 || exp_stats.size() > 0
            || exp_release.size() > 0 || exp_rec.size() > 0 || busy != '0) && cycles < limit) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= limit) begin
      report($sformatf(
             "stuck: meas %0d ls %0d stats %0d release %0d rec %0d busy %b",
             exp_meas.size(),
             exp_ls.size(),
             exp_stats.size(),
             exp_release.size(),
             exp_rec.size(),
             busy
             ));
    end
  endtask

  task automatic flush_context(int c);
    @(negedge clk);
    ctx_flush[c] = 1'b1;
    stop_ctx[c]  = 1;
    @(negedge clk);
    ctx_flush[c] = 1'b0;
    flushes++;
    repeat (64) @(posedge clk);
    if (busy[c]) begin
      report($sformatf("busy[%0d] high 64 cycles after its flush", c));
      $display("    store %b meas %b est %b held %0d passes %0d ls %0d state %0d", dut.store_busy,
               dut.meas_busy, dut.est_busy, dut.u_est.u_walk.held_q[c],
               dut.u_est.u_walk.passes_q[c], dut.u_est.u_emit.ls_held_q[c],
               dut.u_est.u_walk.state_q);
    end
  endtask

  task automatic do_reset();
    @(negedge clk);
    in_reset = 1'b1;
    rst_n = 1'b0;
    port_timing = '0;
    meas_valid = 1'b0;
    sym_event_valid = 1'b0;
    pilot_rsp_valid = 1'b0;
    repeat (3) @(negedge clk);
    exp_meas.delete();
    exp_ls.delete();
    exp_stats.delete();
    exp_done.delete();
    exp_abort.delete();
    exp_rec.delete();
    exp_rec_future.delete();
    exp_abort_records.delete();
    exp_release.delete();
    exp_release_ctx.delete();
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int p = 0; p < MAX_PILOT_SYMS; p++) begin
        for (int u = 0; u < MAX_USERS; u++) ready_bits[c][p][u] = 0;
      end
      for (int u = 0; u < MAX_USERS; u++) fetch_failed[c][u] = 0;
    end
    // Offer a stale one-beat fetch from the first cycle after reset
    pilot_rsp_valid = 1'b1;
    pilot_rsp.tag   = DMA_TAG_W'({2'b00, ctx_cfg[0].epoch + 3'd1, 1'b0, 4'd0, 2'd0});
    pilot_rsp.last  = 1'b1;
    pilot_rsp.error = 1'b0;
    exp_done.push_back('{ctx: 1'b0, user: 4'd0, pidx: 2'd0, error: 1'b1});
    rst_n = 1'b1;
    in_reset = 1'b0;
    resets++;
    @(posedge clk);
    #1;
    if (!pilot_rsp_ready) report("pilot_rsp_ready low in the first cycle after reset");
    // The beat is taken on the second edge, and pilot_done checks it
    @(posedge clk);
    @(negedge clk);
    pilot_rsp_valid = 1'b0;
  endtask

  // Full carrier with four single-port users on one comb of factor 2, the
  // most pilot reads a subcarrier can need
  task automatic run_full_load();
    int     next_word;
    longint start;
    longint first_read;
    longint released;
    @(negedge clk);
    ctx_cfg[0] = '0;
    ctx_cfg[0].epoch = 3'd1;
    ctx_cfg[0].slot = 8'd7;
    ctx_cfg[0].pilot_mask = 14'b00_0000_0000_0100;
    ctx_cfg[0].carrier_prb = prb_t'(MAX_PRB);
    carrier_prb[0] = MAX_PRB;
    for (int u = 0; u < MAX_USERS; u++) users[0][u] = '{default: 0};
    next_word = 0;
    for (int u = 0; u < 4; u++) begin
      users[0][u].accepted = 1;
      users[0][u].multi = 1;
      users[0][u].first_sc = 0;
      users[0][u].end_sc = 12 * MAX_PRB;
      users[0][u].comb = 2;
      users[0][u].offset = 0;
      users[0][u].count = 6 * MAX_PRB;
      users[0][u].layers = 1;
      users[0][u].shift[0] = 2 * u + 1;
      users[0][u].base = next_word;
      next_word += 6 * MAX_PRB;
      ctx_cfg[0].users[u].valid = 1'b1;
      ctx_cfg[0].users[u].reject = REJ_NONE;
      ctx_cfg[0].users[u].prb_start = '0;
      ctx_cfg[0].users[u].prb_count = prb_t'(MAX_PRB);
      ctx_cfg[0].users[u].layers = 3'd1;
      ctx_cfg[0].users[u].comb = COMB_2;
      ctx_cfg[0].users[u].cover_code[0] = 1'b0;
      ctx_cfg[0].users[u].cshift[0] = 4'(2 * u + 1);
      ctx_cfg[0].users[u].pilot_count = (SC_W + 1)'(6 * MAX_PRB);
      ctx_cfg[0].users[u].pilot_base = SC_W'(users[0][u].base);
      ctx_cfg[0].users[u].group_multi = 1'b1;
    end
    ctx_cfg[0].num_users = 5'd4;
    ctx_cfg[0].valid = 1'b1;
    begin
      bit all_ok[MAX_USERS];
      foreach (all_ok[u]) all_ok[u] = 1;
      plan_timing(0, all_ok);
      publish_timing(0, 0);
    end
    repeat (2) @(negedge clk);
    for (int u = 0; u < 4; u++) send_fetch(0, u, 0, 0);
    repeat (4) @(negedge clk);
    ready_percent = 100;
    ring_ready_percent = 100;
    start = now;
    send_symbol(0, 0, 2, 0, 1, 0);
    first_read = 0;
    released   = 0;
    while (released == 0 && now < start + 200000) begin
      @(posedge clk);
      if (rd_req_valid && first_read == 0) first_read = now;
      if (rslot_release[0]) released = now;
    end
    wait_quiet(100000);
    $display("ls: full load, %0d subcarriers with four lanes on every pilot RE", 12 * MAX_PRB);
    $display(
        "ls: measurement beats at full rate, estimation pass %0d cycles from first read to release",
        released - first_read);
  endtask

  // Four one-layer users on comb 2 sharing every PRB of a short carrier,
  // users first_user to first_user + 3
  task automatic four_users(int c, int first_user, int prbs);
    int next_word;
    @(negedge clk);
    ctx_cfg[c].valid = 1'b0;
    repeat (2) @(negedge clk);
    ctx_cfg[c] = '0;
    ctx_cfg[c].epoch = epoch_t'(c + 1 + first_user / 4);
    ctx_cfg[c].slot = slot_t'(20 + first_user);
    ctx_cfg[c].pilot_mask = 14'b00_0000_0000_0100;
    ctx_cfg[c].carrier_prb = prb_t'(prbs);
    carrier_prb[c] = prbs;
    for (int u = 0; u < MAX_USERS; u++) users[c][u] = '{default: 0};
    next_word = 0;
    for (int u = first_user; u < first_user + 4; u++) begin
      users[c][u].accepted = 1;
      users[c][u].multi = 1;
      users[c][u].first_sc = 0;
      users[c][u].end_sc = 12 * prbs;
      users[c][u].comb = 2;
      users[c][u].offset = 0;
      users[c][u].count = 6 * prbs;
      users[c][u].layers = 1;
      users[c][u].shift[0] = 2 * (u - first_user) + 1;
      users[c][u].base = next_word;
      next_word += 6 * prbs;
      ctx_cfg[c].users[u].valid = 1'b1;
      ctx_cfg[c].users[u].reject = REJ_NONE;
      ctx_cfg[c].users[u].prb_start = '0;
      ctx_cfg[c].users[u].prb_count = prb_t'(prbs);
      ctx_cfg[c].users[u].layers = 3'd1;
      ctx_cfg[c].users[u].comb = COMB_2;
      ctx_cfg[c].users[u].cover_code[0] = 1'b0;
      ctx_cfg[c].users[u].cshift[0] = 4'(users[c][u].shift[0]);
      ctx_cfg[c].users[u].pilot_count = (SC_W + 1)'(6 * prbs);
      ctx_cfg[c].users[u].pilot_base = SC_W'(users[c][u].base);
      ctx_cfg[c].users[u].group_multi = 1'b1;
    end
    ctx_cfg[c].num_users = 5'(first_user + 4);
    ctx_cfg[c].valid = 1'b1;
    begin
      bit all_ok[MAX_USERS];
      foreach (all_ok[u]) all_ok[u] = 1;
      plan_timing(c, all_ok);
      publish_timing(c, 0);
    end
    repeat (2) @(negedge clk);
    for (int u = first_user; u < first_user + 4; u++) send_fetch(c, u, 0, 0);
    repeat (4) @(negedge clk);
  endtask

  // A flush that lands while no item of the pass is in the despreading
  // stage leaves its blocks open, and the next pass must start clean
  task automatic run_flush_open();
    int open_slots;
    $display("ls: flush of a pass with despreading blocks open");
    ready_percent = 100;
    ring_ready_percent = 100;
    four_users(0, 0, 12);
    fork
      send_symbol(0, 0, 2, 0, 1, 0);
      begin
        int seen_before;
        wait (sym_event_valid);
        seen_before = ls_seen;
        while (ls_seen < seen_before + 10) @(posedge clk);
        ring_ready_percent = 0;
        repeat (40) @(posedge clk);
        open_slots = $countones(dut.u_est.u_emit.u_calc.slot_used_q);
        $display("ls: %0d despreading slots open when the context is flushed", open_slots);
        if (open_slots == 0) report("the flush found no despreading block open");
        flush_context(0);
        ring_ready_percent = 100;
      end
    join
    wait_quiet(100000);
    while (busy[0]) @(posedge clk);
    $display("ls: next pass with four other users");
    stop_ctx[0] = 0;
    four_users(0, 4, 12);
    send_symbol(0, 0, 2, 1, 1, 0);
    wait_quiet(100000);
  endtask

  // A flush within the beats of a pilot symbol, then the next job's pilot
  // symbol of the same context and number
  task automatic run_cut_open();
    $display("ls: flush within the beats of a pilot symbol");
    ready_percent = 100;
    ring_ready_percent = 100;
    four_users(0, 0, 12);
    fork
      send_symbol(0, 0, 2, 0, 1, 0);
      begin
        wait (meas_valid && (meas_beat.sc == sc_t'(40)));
        flush_context(0);
      end
    join
    wait_quiet(100000);
    while (busy[0]) @(posedge clk);
    $display("ls: next job's pilot symbol of the same context and number");
    stop_ctx[0] = 0;
    four_users(0, 4, 12);
    send_symbol(0, 0, 2, 1, 1, 0);
    wait_quiet(100000);
    if (meas_seen == 0) report("no measurement estimate seen");
  endtask

  // A pass whose adaptive user never gets a choice waits until its context
  // is flushed, and the next pass of the context runs normally
  task automatic run_choice_flush();
    int seen_before;
    $display("ls: pass waiting for a choice that never comes");
    ready_percent = 100;
    ring_ready_percent = 100;
    four_users(0, 0, 12);
    withhold_choice[0][1] = 1;
    seen_before = ls_seen;
    send_symbol(0, 0, 2, 0, 1, 0);
    repeat (CHOICE_WAIT_CYCLES) @(posedge clk);
    if (ls_seen != seen_before) report("ls_est sent while a choice was missing");
    if (dut.u_est.u_walk.state_q != dut.u_est.u_walk.PASS_SETUP) begin
      report($sformatf("pass in state %0d, not waiting for the choice", dut.u_est.u_walk.state_q));
    end
    $display("ls: pass held %0d cycles after its symbol, flushing the context", CHOICE_WAIT_CYCLES);
    flush_context(0);
    if (dut.u_est.u_walk.state_q != dut.u_est.u_walk.PASS_IDLE) begin
      report($sformatf("pass in state %0d after the flush", dut.u_est.u_walk.state_q));
    end
    withhold_choice[0][1] = 0;
    wait_quiet(100000);
    $display("ls: next pass with four other users, every choice given");
    stop_ctx[0] = 0;
    four_users(0, 4, 12);
    send_symbol(0, 0, 2, 1, 1, 0);
    wait_quiet(100000);
    $display("ls: %0d ls_est after the flush", ls_seen - seen_before);
    if (ls_seen == seen_before) report("the pass after the flush sent no ls_est");
  endtask

  // One user of four ports on one comb-2 group, a flat noiseless channel and
  // a 1 us timing offset (phase step 1966), as the estimation pass sees it
  task automatic run_leak();
    localparam int PRBS = 24;
    localparam int STEP = 1966;
    int  shifts    [        4] = '{0, 2, 4, 6};
    real old_err   [MAX_PORTS];
    real old_pow   [MAX_PORTS];
    real total_db;
    real worst_db;
    real worst_old;
    $display("ls: four ports of one user on comb 2, 1 us offset, noiseless");
    leak_on = 1;
    ready_percent = 100;
    ring_ready_percent = 100;
    @(negedge clk);
    ctx_cfg[0] = '0;
    ctx_cfg[0].epoch = 3'd2;
    ctx_cfg[0].slot = 8'd3;
    ctx_cfg[0].pilot_mask = 14'b00_0000_0000_0100;
    ctx_cfg[0].carrier_prb = prb_t'(PRBS);
    carrier_prb[0] = PRBS;
    for (int u = 0; u < MAX_USERS; u++) users[0][u] = '{default: 0};
    users[0][0].accepted = 1;
    users[0][0].multi = 1;
    users[0][0].first_sc = 0;
    users[0][0].end_sc = 12 * PRBS;
    users[0][0].comb = 2;
    users[0][0].offset = 0;
    users[0][0].count = 6 * PRBS;
    users[0][0].layers = 4;
    users[0][0].base = 0;
    ctx_cfg[0].users[0].valid = 1'b1;
    ctx_cfg[0].users[0].reject = REJ_NONE;
    ctx_cfg[0].users[0].prb_count = prb_t'(PRBS);
    ctx_cfg[0].users[0].layers = 3'd4;
    ctx_cfg[0].users[0].comb = COMB_2;
    for (int p = 0; p < 4; p++) begin
      users[0][0].shift[p] = shifts[p];
      ctx_cfg[0].users[0].cover_code[p] = p[1];
      ctx_cfg[0].users[0].cshift[p] = 4'((shifts[p] - 4 * p[1] + 8) % 8);
    end
    ctx_cfg[0].users[0].pilot_count = (SC_W + 1)'(6 * PRBS);
    ctx_cfg[0].users[0].pilot_base = '0;
    ctx_cfg[0].users[0].group_multi = 1'b1;
    ctx_cfg[0].num_users = 5'd1;
    ctx_cfg[0].valid = 1'b1;
    for (int p = 0; p < MAX_PORTS; p++) begin
      tb_step[0][0][p] = STEP;
      plan_valid[0][0][p] = 1;
    end
    publish_timing(0, 0);
    repeat (2) @(negedge clk);
    send_fetch(0, 0, 0, 0);
    repeat (4) @(negedge clk);

    // Draw the channel of each port and antenna
    for (int p = 0; p < MAX_PORTS; p++) begin
      leak_err[p] = 0.0;
      leak_pow[p] = 0.0;
      old_err[p]  = 0.0;
      old_pow[p]  = 0.0;
      for (int a = 0; a < MAX_ANT; a++) begin
        leak_h_re[p][a] = real'($urandom_range(0, 7000)) - 3500.0;
        leak_h_im[p][a] = real'($urandom_range(0, 7000)) - 3500.0;
      end
    end

    // Build the received pilots with the ramp on
    for (int sc = 0; sc < MAX_SC; sc++) begin
      for (int a = 0; a < MAX_ANT; a++) fixed_samples[sc][a] = '0;
    end
    for (int k = 0; k < 6 * PRBS; k++) begin
      int  sc;
      real ramp;
      real pr, pi_;
      sc   = 2 * k;
      ramp = 2.0 * 3.14159265358979 * STEP * sc / 65536.0;
      pr   = real'($signed(store[0][0][k].re)) / 32768.0;
      pi_  = real'($signed(store[0][0][k].im)) / 32768.0;
      for (int a = 0; a < MAX_ANT; a++) begin
        real yr, yi;
        yr = 0.0;
        yi = 0.0;
        for (int p = 0; p < 4; p++) begin
          real w, ar, ai, br, bi;
          w  = 3.14159265358979 * ((shifts[p] * k) % 8) / 4.0 + ramp;
          ar = leak_h_re[p][a] * $cos(w) - leak_h_im[p][a] * $sin(w);
          ai = leak_h_re[p][a] * $sin(w) + leak_h_im[p][a] * $cos(w);
          br = ar * pr - ai * pi_;
          bi = ar * pi_ + ai * pr;
          yr += br;
          yi += bi;
        end
        fixed_samples[sc][a].re = 16'($rtoi(yr + ((yr < 0.0) ? -0.5 : 0.5)));
        fixed_samples[sc][a].im = 16'($rtoi(yi + ((yi < 0.0) ? -0.5 : 0.5)));
      end
    end

    // Error of the former order, despreading with the ramp on, in double
    for (int b = 0; b < (6 * PRBS) / 4; b++) begin
      real centre;
      centre = 2.0 * 3.14159265358979 * STEP * (8 * b + 3) / 65536.0;
      for (int p = 0; p < 4; p++) begin
        for (int a = 0; a < MAX_ANT; a++) begin
          real sr, si, er, ei;
          sr = 0.0;
          si = 0.0;
          for (int k = 4 * b; k < 4 * b + 4; k++) begin
            real yr, yi, pr, pi_, zr, zi, w;
            yr  = real'($signed(fixed_samples[2*k][a].re));
            yi  = real'($signed(fixed_samples[2*k][a].im));
            pr  = real'($signed(store[0][0][k].re)) / 32768.0;
            pi_ = real'($signed(store[0][0][k].im)) / 32768.0;
            zr  = yr * pr + yi * pi_;
            zi  = yi * pr - yr * pi_;
            w   = 3.14159265358979 * ((shifts[p] * k) % 8) / 4.0;
            sr += (zr * $cos(w) + zi * $sin(w)) / 4.0;
            si += (zi * $cos(w) - zr * $sin(w)) / 4.0;
          end
          er = sr * $cos(centre) + si * $sin(centre) - leak_h_re[p][a];
          ei = si * $cos(centre) - sr * $sin(centre) - leak_h_im[p][a];
          old_err[p] += er * er + ei * ei;
          old_pow[p] += leak_h_re[p][a] ** 2 + leak_h_im[p][a] ** 2;
        end
      end
    end

    fixed_on = 1;
    send_symbol(0, 0, 2, 0, 1, 0);
    wait_quiet(100000);
    fixed_on  = 0;
    leak_on   = 0;

    worst_db  = -200.0;
    worst_old = -200.0;
    for (int p = 0; p < 4; p++) begin
      real now_db, old_db;
      now_db = 10.0 * $log10(leak_err[p] / leak_pow[p] + 1.0e-20);
      old_db = 10.0 * $log10(old_err[p] / old_pow[p]);
      $display(
          "ls: port %0d (shift %0d): error %.1f dB, %.1f dB with the ramp on while despreading", p,
          shifts[p], now_db, old_db);
      if (now_db > worst_db) worst_db = now_db;
      if (old_db > worst_old) worst_old = old_db;
      if (leak_pow[p] == 0.0) report($sformatf("no estimate of port %0d", p));
    end
    $display("ls: worst port %.1f dB against %.1f dB before", worst_db, worst_old);
    if (worst_db > -40.0) report($sformatf("leakage %.1f dB above -40 dB", worst_db));
  endtask

  // One slot on one context
  task automatic run_slot(int c, int slot_number, int slot_index);
    int pilots;
    int gap;
    int late_user;
    int action;
    bit fetch0_ok [MAX_USERS];
    stop_ctx[c] = 0;
    make_context(c, slot_number);
    pilots = $urandom_range(1, 4);
    late_user = ($urandom_range(0, 3) == 0) ? $urandom_range(0, MAX_USERS - 1) : -1;
    foreach (fetch0_ok[u]) fetch0_ok[u] = 0;
    for (int p = 0; p < pilots; p++) begin
      for (int u = 0; u < MAX_USERS; u++) begin
        int kind;
        if (!ctx_cfg[c].users[u].valid || u == late_user) continue;
        kind = $urandom_range(0, 19);
        kind = (kind == 0) ? 1 : (kind == 1) ? 2 : 0;
        if (p == 0 && kind == 0) fetch0_ok[u] = 1;
        send_fetch(c, u, p, kind);
      end
    end
    plan_timing(c, fetch0_ok);
    repeat (4) @(posedge clk);
    gap = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 40);
    action = $urandom_range(0, 9);
    for (int p = 0; p < pilots && !stop_ctx[c]; p++) begin
      int rslot;
      rslot = (slot_index * 4 + p) % NUM_RSLOT;
      fork
        send_symbol(c, p, 2 + 3 * p, rslot, $urandom_range(0, 9) != 0, gap);
        if (p == 0) publish_timing(c, $urandom_range(0, 24 * carrier_prb[c] + 600));
        begin
          if (action == 0 && p == pilots - 1) begin
            repeat ($urandom_range(10, 400)) @(posedge clk);
            flush_context(c);
          end
        end
      join
    end
    if (action == 1 && slot_index > 2) begin
      repeat ($urandom_range(10, 600)) @(posedge clk);
      do_reset();
    end
  endtask

  // Cycles in which a pass waits for its ports' timing ramps
  always @(posedge clk) begin
    if (rst_n && dut.u_est.u_walk.state_q == dut.u_est.u_walk.PASS_SETUP && dut.u_est.u_walk.pass_live
        && !dut.timing_ready[dut.u_est.u_walk.pass_q.ctx][dut.u_est.u_walk.pass_q.pidx])
      timing_waits++;
  end

  always @(posedge clk) begin
    if (now > WATCHDOG_CYCLES) begin
      $display("FAIL ls (watchdog)");
      $finish;
    end
  end

  // Fail a run whose streams have stopped moving
  longint last_move = 0;

  always @(posedge clk) begin
    if (meas_valid || meas_est_valid || (ls_est_valid && ls_est_ready)
        || (stats_re_valid && stats_re_ready)) begin
      last_move = now;
    end
    if (now - last_move > STALL_CYCLES) begin
      $display("FAIL ls (stall watchdog, no stream moved for %0d cycles)", STALL_CYCLES);
      $finish;
    end
  end

  initial begin
    int seed;
    bit directed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    directed = $test$plusargs("full") || $test$plusargs("flush_open") ||
        $test$plusargs("choice_flush") || $test$plusargs("leak") || $test$plusargs("cut_open");
    void'($urandom(seed));
    $display("ls: seed %0d, %0d slots", seed, SLOTS);
    errors = 0;
    timing_waits = 0;
    shared_flags = 0;
    now = 0;
    ctx_cfg = '0;
    ctx_flush = '0;
    user_abort = '0;
    port_timing = '0;
    leak_on = 0;
    fixed_on = 0;
    meas_valid = 1'b0;
    meas_beat = '0;
    sym_event_valid = 1'b0;
    sym_event = '0;
    pilot_rsp_valid = 1'b0;
    pilot_rsp = '0;
    ready_percent = 80;
    ring_ready_percent = 80;
    rec_ready_percent = 50;
    in_reset = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if ($test$plusargs("full")) begin
      run_full_load();
    end
    if ($test$plusargs("flush_open")) begin
      run_flush_open();
    end
    if ($test$plusargs("choice_flush")) begin
      run_choice_flush();
    end
    if ($test$plusargs("cut_open")) begin
      run_cut_open();
    end
    if ($test$plusargs("leak")) begin
      run_leak();
    end
    for (int slot = 0; slot < (directed ? 0 : SLOTS); slot++) begin
      int c;
      c = slot % NUM_CTX;
      ready_percent = (slot % 4 == 0) ? 100 : $urandom_range(20, 100);
      ring_ready_percent = (slot % 3 == 0) ? 100 : $urandom_range(30, 100);
      // Reuse a context only once the unit has let it go
      while (busy[c]) @(posedge clk);
      run_slot(c, slot, slot);
      if (slot % 10 == 9) begin
        wait_quiet(200000);
        $display(
            "  slot %0d: %0d meas, %0d ls, %0d stats, %0d done, %0d aborts, %0d flushes, %0d resets, %0d errors",
            slot, meas_seen, ls_seen, stats_seen, done_seen, abort_seen, flushes, resets, errors);
      end
    end
    wait_quiet(400000);

    $display("ls: %0d meas_est, %0d ls_est, %0d stats_re, %0d releases, %0d aborts checked",
             meas_seen, ls_seen, stats_seen, release_seen, abort_seen);
    $display("ls: passes waited %0d cycles for timing ramps", timing_waits);
    $display("ls: %0d shared-PRB flags for missing pilot data", shared_flags);
    if (!directed && timing_waits == 0) report("no pass waited for a timing ramp");
    if (exp_done.size() != 0) report($sformatf("%0d pilot_done missing", exp_done.size()));
    if (exp_abort.size() != 0) report($sformatf("%0d aborts missing", exp_abort.size()));
    if (exp_rec.size() != 0) report($sformatf("%0d records missing", exp_rec.size()));
    if (errors == 0 && ls_seen > 0 && meas_seen > 0 && stats_seen > 0) $display("PASS ls");
    else $display("FAIL ls (%0d errors)", errors);
    $finish;
  end

endmodule
