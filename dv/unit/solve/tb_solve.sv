// Solver testbench

// The model reads records in part and computes in int and longint, and the
// drivers use blocking assignments at the falling edge, so these warnings do
// not point at design faults.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
module tb_solve;
  import tce_pkg::*;

  localparam tce_cfg_t CFG = TCE_CFG;
  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam longint PIVOT_MAX = (64'sd1 <<< 56) - 1;
  localparam int PIVOT_FRAC = 16;
  localparam int PIVOT_MIN_LOG2 = -40;
  localparam longint WATCHDOG_CYCLES = 200000;

  logic                     clk;
  logic                     rst_n;
  logic       [NUM_CTX-1:0] ctx_flush;
  logic                     seg_rec_valid;
  logic                     seg_rec_ready;
  seg_rec_t                 seg_rec;
  logic                     wt_rec_valid;
  logic                     wt_rec_ready;
  wt_rec_t                  wt_rec;
  ctx_cfg_t   [NUM_CTX-1:0] ctx_cfg;
  logic                     rec_valid;
  logic                     rec_ready;
  rec_event_t               rec_event;
  logic                     sat_event;
  logic       [NUM_CTX-1:0] busy;
  int                       errors;

  tce_solve #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx_flush    (ctx_flush),
      .seg_rec_valid(seg_rec_valid),
      .seg_rec_ready(seg_rec_ready),
      .seg_rec      (seg_rec),
      .wt_rec_valid (wt_rec_valid),
      .wt_rec_ready (wt_rec_ready),
      .wt_rec       (wt_rec),
      .ctx_cfg      (ctx_cfg),
      .rec_valid    (rec_valid),
      .rec_ready    (rec_ready),
      .rec_event    (rec_event),
      .sat_event    (sat_event),
      .busy         (busy)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // --------------------------------------------------------------------------
  // Reference model, written from the solver specification
  // --------------------------------------------------------------------------
  function automatic longint rnd(longint value, int n);
    if (n > 0) return (value + (64'sd1 <<< (n - 1))) >>> n;
    return value <<< (-n);
  endfunction

  function automatic int bitlen(longint value);
    int len;
    len = 0;
    for (int i = 0; i < 63; i++) begin
      if (value[i]) len = i + 1;
    end
    return len;
  endfunction

  function automatic longint seed_value(int index);
    longint den;
    den = 129 + 2 * index;
    return ((64'sd1 <<< 25) + den) / (2 * den);
  endfunction

  function automatic longint sat16(longint value, ref int sats);
    if (value > 32767) begin
      sats++;
      return 32767;
    end
    if (value < -32768) begin
      sats++;
      return -32768;
    end
    return value;
  endfunction

  typedef struct {
    longint recip;
    int     layer_exp;
    int     want_exp;
    bit     has_weight;
    int     nv_mant;
    int     nv_exp;
    bit     fallback;
  } layer_model_t;

  function automatic layer_model_t model_layer(seg_rec_t rec, int l, bit mmse);
    layer_model_t res;
    longint g, s, d0, d1, d, m, y, e, t, v, hmax, alpha;
    int k, p, eh, ne, sh;
    bit pass0, pass1;
    eh = int'(rec.h_exp);
    ne = int'(rec.noise_exp);
    alpha = mmse ? 1 : 0;

    // Channel energy and largest component
    g = 0;
    hmax = 0;
    for (int a = 0; a < NUM_ANT; a++) begin
      longint re, im;
      re = longint'(rec.h_mean[l][a].re);
      im = longint'(rec.h_mean[l][a].im);
      g += re * re + im * im;
      if ((re < 0 ? -re : re) > hmax) hmax = re < 0 ? -re : re;
      if ((im < 0 ? -im : im) > hmax) hmax = im < 0 ? -im : im;
    end

    // Noise in channel units
    k = ne - 2 * eh + PIVOT_FRAC;
    if (k > 56) s = (rec.noise_mant != 0) ? PIVOT_MAX : 0;
    else if (k >= 0) s = longint'(rec.noise_mant) <<< k;
    else if (k < -17) s = 0;
    else s = rnd(longint'(rec.noise_mant), -k);
    if (s > PIVOT_MAX) s = PIVOT_MAX;

    // Pivots and test
    d0 = (g <<< PIVOT_FRAC) + alpha * s;
    d1 = (g <<< PIVOT_FRAC) + (alpha + 8) * s;
    if (d0 > PIVOT_MAX) d0 = PIVOT_MAX;
    if (d1 > PIVOT_MAX) d1 = PIVOT_MAX;
    pass0 = (d0 > 0) && (bitlen(d0) - 1 - PIVOT_FRAC + 2 * eh >= PIVOT_MIN_LOG2);
    pass1 = (d1 > 0) && (bitlen(d1) - 1 - PIVOT_FRAC + 2 * eh >= PIVOT_MIN_LOG2);
    res.fallback = !pass0 && !pass1;
    d = pass0 ? d0 : d1;

    if (res.fallback) begin
      y = 64'sd1 <<< 17;
      p = PIVOT_MIN_LOG2 - 2 * eh + PIVOT_FRAC;
    end else begin
      p = bitlen(d) - 1;
      m = rnd(d, p - 17);
      if (m == (64'sd1 <<< 18)) begin
        m = 64'sd1 <<< 17;
        p++;
      end
      y = seed_value(int'((m >>> 11) & 63));
      for (int step = 0; step < 2; step++) begin
        e = rnd(m * y, 17);
        t = (64'sd1 <<< 18) - e;
        y = rnd(y * t, 17);
      end
    end
    res.recip = y;

    // Noise variance
    v = longint'(rec.noise_mant) * y;
    if (res.fallback) begin
      res.nv_mant = 65535;
      res.nv_exp  = 63;
    end else if (v == 0) begin
      res.nv_mant = 0;
      res.nv_exp  = 0;
    end else begin
      longint mant;
      int nv_e;
      sh   = bitlen(v) - 16;
      mant = rnd(v, sh);
      if (mant == (64'sd1 <<< 16)) begin
        mant = 64'sd1 <<< 15;
        sh++;
      end
      nv_e = ne - 17 - p + PIVOT_FRAC - 2 * eh + sh;
      if (nv_e > 63) begin
        res.nv_mant = 65535;
        res.nv_exp  = 63;
      end else if (nv_e < -64) begin
        res.nv_mant = 0;
        res.nv_exp  = 0;
      end else begin
        res.nv_mant = int'(mant);
        res.nv_exp  = nv_e;
      end
    end

    // Weight exponent request
    res.layer_exp  = -eh - 17 - p + PIVOT_FRAC;
    res.want_exp   = res.layer_exp + bitlen(hmax * y) - 14;
    res.has_weight = hmax != 0;
    return res;
  endfunction

  typedef struct {
    wt_rec_t    wt;
    bit         has_rec;
    rec_event_t rec;
    int         id;
  } expect_t;

  function automatic expect_t model_segment(seg_rec_t rec, ctx_cfg_t [NUM_CTX-1:0] cfg);
    expect_t      exp_out;
    layer_model_t res     [MAX_LAYERS];
    int ew, fb_count;
    bit found;
    int sats;
    exp_out.wt = '0;
    exp_out.wt.ctx = rec.ctx;
    exp_out.wt.pidx = rec.pidx;
    exp_out.wt.sym = rec.sym;
    exp_out.wt.seg = rec.seg;
    exp_out.wt.entry = rec.entry;
    exp_out.wt.phase_step = rec.phase_step;
    exp_out.wt.layer_fault = rec.layer_fault;
    exp_out.wt.last = rec.last;
    ew = 0;
    found = 0;
    fb_count = 0;
    exp_out.rec = '0;
    exp_out.rec.code = REC_FALLBACK;
    exp_out.rec.ctx = rec.ctx;
    exp_out.rec.slot = cfg[rec.ctx].slot;
    exp_out.rec.sym = rec.sym;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      bit mmse;
      mmse   = cfg[rec.ctx].users[rec.entry.layer_user[l]].rx_mode != RX_MRC;
      res[l] = model_layer(rec, l, mmse);
      if (rec.entry.layer_valid[l]) begin
        exp_out.wt.nv_mant[l] = mant_t'(res[l].nv_mant);
        exp_out.wt.nv_exp[l]  = bfp_exp_t'(res[l].nv_exp);
        if (res[l].fallback) begin
          if (fb_count == 0) exp_out.rec.user = rec.entry.layer_user[l];
          fb_count++;
        end
        if (res[l].has_weight) begin
          if (!found || res[l].want_exp > ew) ew = res[l].want_exp;
          found = 1;
        end
      end
    end
    if (ew > 63) ew = 63;
    if (ew < -64) ew = -64;
    exp_out.wt.w_exp = bfp_exp_t'(ew);
    exp_out.wt.fallback = fb_count != 0;
    exp_out.has_rec = fb_count != 0;
    exp_out.rec.count = 32'(fb_count);
    sats = 0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      if (rec.entry.layer_valid[l]) begin
        for (int a = 0; a < NUM_ANT; a++) begin
          int sh;
          sh = ew - res[l].layer_exp;
          if (sh > 40) sh = 40;
          exp_out.wt.w[l][a].re =
              16'(sat16(rnd(longint'(rec.h_mean[l][a].re) * res[l].recip, sh), sats));
          exp_out.wt.w[l][a].im =
              16'(sat16(rnd(-longint'(rec.h_mean[l][a].im) * res[l].recip, sh), sats));
        end
      end
    end
    check_gain(rec, exp_out.wt, cfg);
    return exp_out;
  endfunction

  function automatic real pow2(int e);
    real r;
    r = 1.0;
    if (e >= 0) for (int i = 0; i < e; i++) r = r * 2.0;
    else for (int i = 0; i < -e; i++) r = r / 2.0;
    return r;
  endfunction

  // Check that w h is 1 for MRC and g / (g + noise) for MMSE, on layers whose
  // weights use at least 12 bits of the shared exponent
  int gain_checked;

  function automatic void check_gain(seg_rec_t rec, wt_rec_t wt, ctx_cfg_t [NUM_CTX-1:0] cfg);
    for (int l = 0; l < MAX_LAYERS; l++) begin
      real g, noise, gain_re, gain_im, want, scale;
      int hmax;
      bit mmse;
      if (!rec.entry.layer_valid[l] || wt.fallback) continue;
      mmse = cfg[rec.ctx].users[rec.entry.layer_user[l]].rx_mode != RX_MRC;
      g = 0.0;
      hmax = 0;
      gain_re = 0.0;
      gain_im = 0.0;
      scale = pow2(int'(rec.h_exp) + int'(wt.w_exp));
      for (int a = 0; a < NUM_ANT; a++) begin
        real hr, hi, wr, wi;
        hr = real'($signed(rec.h_mean[l][a].re));
        hi = real'($signed(rec.h_mean[l][a].im));
        wr = real'($signed(wt.w[l][a].re));
        wi = real'($signed(wt.w[l][a].im));
        g += hr * hr + hi * hi;
        gain_re += (wr * hr - wi * hi) * scale;
        gain_im += (wr * hi + wi * hr) * scale;
        if (wr > hmax || -wr > hmax) hmax = int'(wr < 0 ? -wr : wr);
        if (wi > hmax || -wi > hmax) hmax = int'(wi < 0 ? -wi : wi);
      end
      if (hmax < 2048) continue;
      g = g * pow2(2 * int'(rec.h_exp));
      noise = real'(rec.noise_mant) * pow2(int'(rec.noise_exp));
      want = mmse ? g / (g + noise) : 1.0;
      if (g + (mmse ? noise : 0.0) < pow2(PIVOT_MIN_LOG2)) begin
        want = g / (g + (mmse ? 9.0 : 8.0) * noise);
      end
      if (want < 1.0e-2) continue;
      gain_checked++;
      if ((gain_re - want > 2.0e-3 * want) || (want - gain_re > 2.0e-3 * want)
          || gain_im > 2.0e-3 || gain_im < -2.0e-3) begin
        $display("ERROR: layer %0d gain %f, %f j, want %f", l, gain_re, gain_im, want);
        errors++;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  int unsigned seed;
  int          sent;
  int          checked;
  int          fallbacks;
  int          flushed;
  int          rec_seen;
  int          sat_seen;
  longint      cycles;
  int          ready_pct;
  int          valid_pct;

  function automatic int urand(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic int clamp_exp(int value);
    if (value > 63) return 63;
    if (value < -64) return -64;
    return value;
  endfunction

  function automatic seg_rec_t random_rec(int id);
    seg_rec_t rec;
    int       kind;
    int       eh;
    rec = '0;
    rec.ctx = ctx_t'(urand(0, 1));
    rec.pidx = pidx_t'(urand(0, 3));
    rec.sym = sym_t'(urand(0, 13));
    rec.seg = seg_t'(id);
    rec.entry.prb_first = prb_t'(urand(0, 272));
    rec.entry.prb_count = 2'(urand(1, 2));
    rec.entry.layer_valid = 4'(urand(0, 15));
    for (int l = 0; l < MAX_LAYERS; l++) begin
      rec.entry.layer_user[l] = user_t'(urand(0, 15));
      rec.entry.layer_port[l] = port_t'(urand(0, 3));
      rec.phase_step[l] = phase_t'(urand(-32768, 32767));
    end
    rec.layer_fault = 4'(urand(0, 15));
    rec.last = urand(0, 7) == 0;
    kind = urand(0, 19);
    eh = urand(-30, -12);
    rec.h_exp = bfp_exp_t'(eh);
    for (int l = 0; l < MAX_LAYERS; l++) begin
      int bits;
      bits = (kind == 0) ? 0 : urand(1, 16);
      if (urand(0, 9) == 0) bits = 0;
      for (int a = 0; a < MAX_ANT; a++) begin
        if (bits == 0) begin
          rec.h_mean[l][a] = '0;
        end else begin
          rec.h_mean[l][a].re = 16'(urand(-(1 << (bits - 1)), (1 << (bits - 1)) - 1));
          rec.h_mean[l][a].im = 16'(urand(-(1 << (bits - 1)), (1 << (bits - 1)) - 1));
        end
      end
    end
    rec.noise_mant = mant_t'(urand(0, 65535));
    rec.noise_exp  = bfp_exp_t'(clamp_exp(2 * eh + 16 + urand(-40, 14)));
    if (kind == 1) rec.noise_mant = '0;
    if (kind == 2) rec.noise_exp = bfp_exp_t'(63);
    if (kind == 3) rec.noise_exp = bfp_exp_t'(-64);
    if (kind == 4) rec.h_exp = bfp_exp_t'(-64);
    if (kind == 5) begin
      rec.h_exp = bfp_exp_t'(63);
      rec.noise_exp = bfp_exp_t'(urand(-64, 63));
    end
    for (int i = 0; i < 36; i++) rec.cov[i] = cplx24_t'($urandom);
    return rec;
  endfunction

  task automatic randomize_modes();
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_cfg[c] = '0;
      ctx_cfg[c].valid = 1'b1;
      ctx_cfg[c].slot = slot_t'(urand(0, 255));
      for (int u = 0; u < MAX_USERS; u++) begin
        ctx_cfg[c].users[u].rx_mode = rx_mode_e'(urand(0, 2));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  expect_t exp_q     [$];
  expect_t rec_q     [$];
  bit      rec_skip_q[$];

  task automatic check_wt(wt_rec_t seen);
    expect_t e;
    if (exp_q.size() == 0) begin
      $display("ERROR: unexpected weight record seg %0d", seen.seg);
      errors++;
      return;
    end
    e = exp_q.pop_front();
    if (seen !== e.wt) begin
      errors++;
      if (errors < 10) begin
        $display("ERROR: segment %0d ctx %0d mismatch", e.id, e.wt.ctx);
        $display("  w_exp exp %0d seen %0d fallback exp %0d seen %0d", e.wt.w_exp, seen.w_exp,
                 e.wt.fallback, seen.fallback);
        for (int l = 0; l < MAX_LAYERS; l++) begin
          $display("  layer %0d nv exp %0d/%0d seen %0d/%0d w0 exp %0d,%0d seen %0d,%0d", l,
                   e.wt.nv_mant[l], e.wt.nv_exp[l], seen.nv_mant[l], seen.nv_exp[l],
                   $signed(e.wt.w[l][0].re), $signed(e.wt.w[l][0].im), $signed(seen.w[l][0].re),
                   $signed(seen.w[l][0].im));
        end
      end
    end
    checked++;
  endtask

  // A flushed segment may or may not have sent its record, so skip entries
  // are passed over, and the first entry that must come is preferred when
  // both match
  task automatic check_rec(rec_event_t seen);
    int must;
    int hit;
    must = -1;
    hit  = -1;
    foreach (rec_q[i]) begin
      if (!rec_skip_q[i]) begin
        must = i;
        break;
      end
    end
    if (must >= 0 && seen === rec_q[must].rec) begin
      hit = must;
    end else begin
      for (int i = 0; i < (must >= 0 ? must : rec_q.size()); i++) begin
        if (seen === rec_q[i].rec) begin
          hit = i;
          break;
        end
      end
    end
    if (hit < 0) begin
      $display("ERROR: fallback record user %0d sym %0d matches no expected record", seen.user,
               seen.sym);
      errors++;
      return;
    end
    for (int i = 0; i <= hit; i++) begin
      void'(rec_q.pop_front());
      void'(rec_skip_q.pop_front());
    end
    rec_seen++;
  endtask

  // Drop everything of a flushed context
  task automatic flush_model(int c);
    expect_t kept[$];
    foreach (exp_q[i]) begin
      if (exp_q[i].wt.ctx == ctx_t'(c)) begin
        flushed++;
        foreach (rec_q[j]) if (rec_q[j].id == exp_q[i].id) rec_skip_q[j] = 1'b1;
      end else begin
        kept.push_back(exp_q[i]);
      end
    end
    exp_q = kept;
  endtask

  // Monitor, in the order of one clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      cycles++;
      if (wt_rec_valid && wt_rec_ready) begin
        if ($test$plusargs("debug"))
          $display("%0t output seg %0d ctx %0d", $time, wt_rec.seg, wt_rec.ctx);
        check_wt(wt_rec);
      end
      if (rec_valid && rec_ready) begin
        if ($test$plusargs("debug"))
          $display("%0t record user %0d sym %0d", $time, rec_event.user, rec_event.sym);
        check_rec(rec_event);
      end
      if ($test$plusargs("debug") && ctx_flush != 0) $display("%0t flush %b", $time, ctx_flush);
      if (seg_rec_valid && seg_rec_ready) begin
        expect_t e;
        e = model_segment(seg_rec, ctx_cfg);
        e.id = sent;
        sent++;
        if ($test$plusargs("debug"))
          $display("%0t accept seg %0d ctx %0d", $time, seg_rec.seg, seg_rec.ctx);
        exp_q.push_back(e);
        if (e.has_rec) begin
          fallbacks++;
          rec_q.push_back(e);
          rec_skip_q.push_back(1'b0);
        end
      end
      for (int c = 0; c < NUM_CTX; c++) if (ctx_flush[c]) flush_model(c);
      if (sat_event) sat_seen++;
    end
  end

  // Back-pressure on both outputs
  always @(posedge clk) begin
    wt_rec_ready <= urand(0, 99) < ready_pct;
    rec_ready    <= urand(0, 99) < ready_pct;
  end

  // --------------------------------------------------------------------------
  // Sequences
  // --------------------------------------------------------------------------
  task automatic drive(int count, int flush_every);
    int n;
    n = 0;
    while (n < count) begin
      if (!seg_rec_valid && urand(0, 99) < valid_pct) begin
        seg_rec_valid <= 1'b1;
        seg_rec <= random_rec(n);
      end
      ctx_flush <= '0;
      if (flush_every != 0 && urand(0, flush_every - 1) == 0) begin
        ctx_flush[urand(0, 1)] <= 1'b1;
      end
      @(posedge clk);
      if (seg_rec_valid && seg_rec_ready) begin
        seg_rec_valid <= 1'b0;
        n++;
        if (n % 500 == 0) $display("  %0d segments sent, %0d checked", n, checked);
      end
    end
    ctx_flush <= '0;
    seg_rec_valid <= 1'b0;
  endtask

  task automatic drain();
    int wait_cycles;
    wait_cycles = 0;
    while ((exp_q.size() != 0 || busy != '0) && wait_cycles < 2000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (exp_q.size() != 0) begin
      $display("ERROR: %0d weight records never came", exp_q.size());
      errors++;
      exp_q.delete();
    end
  endtask

  task automatic reset_model();
    exp_q.delete();
    rec_q.delete();
    rec_skip_q.delete();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    errors = 0;
    sent = 0;
    checked = 0;
    cycles = 0;
    rst_n = 1'b0;
    seg_rec_valid = 1'b0;
    seg_rec = '0;
    ctx_flush = '0;
    ready_pct = 100;
    valid_pct = 100;
    randomize_modes();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    $display("Phase 1: full rate, no back-pressure");
    drive(1000, 0);
    drain();

    $display("Phase 2: random valid and back-pressure");
    ready_pct = 40;
    valid_pct = 60;
    randomize_modes();
    drive(2000, 0);
    drain();

    $display("Phase 3: flushes in mid-operation");
    ready_pct = 70;
    valid_pct = 80;
    drive(2000, 60);
    drain();

    $display("Phase 4: reset in mid-traffic, transfer in the first cycle after");
    fork
      drive(300, 0);
      begin
        repeat (200) @(posedge clk);
        rst_n <= 1'b0;
      end
    join_any
    disable fork;
    #1;
    reset_model();
    seg_rec_valid <= 1'b1;
    seg_rec <= random_rec(9999);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    #1;
    if (!seg_rec_ready) begin
      $display("ERROR: no transfer in the first cycle after reset");
      errors++;
    end
    @(posedge clk);
    seg_rec_valid <= 1'b0;
    drive(500, 0);
    drain();

    repeat (20) @(posedge clk);
    while (rec_q.size() != 0) begin
      if (!rec_skip_q.pop_front()) begin
        $display("ERROR: fallback record never came");
        errors++;
      end
      void'(rec_q.pop_front());
    end
    if (busy != '0) begin
      $display("ERROR: busy still high at the end");
      errors++;
    end
    $display("gain checks %0d", gain_checked);
    if (gain_checked < 100) begin
      $display("ERROR: too few gain checks");
      errors++;
    end
    $display("sent %0d checked %0d flushed %0d fallback records %0d saturation cycles %0d", sent,
             checked, flushed, rec_seen, sat_seen);
    if (fallbacks == 0) begin
      $display("ERROR: no fallback case was exercised");
      errors++;
    end
    if (errors == 0) $display("PASS tb_solve");
    else $display("FAIL tb_solve (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $display("FAIL tb_solve (watchdog)");
    $finish;
  end

endmodule
