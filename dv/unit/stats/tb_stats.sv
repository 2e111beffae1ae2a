// Statistics testbench

// The model reads records in part and computes in int and longint, and the
// drivers use blocking assignments at the falling edge, so these warnings do
// not point at design faults.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
module tb_stats;
  import tce_pkg::*;
  import tce_stats_pkg::*;

  localparam tce_cfg_t CFG = TCE_CFG;
  localparam int NA = CFG.num_antennas;
  localparam int NUM_GROUPS = (NA + 3) / 4;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int A_TABLE[16] = '{
      131072,
      77376,
      40884,
      20753,
      10417,
      5213,
      2607,
      1304,
      652,
      326,
      163,
      81,
      41,
      20,
      10,
      5
  };

  logic                           clk;
  logic                           rst_n;
  ctx_cfg_t         [NUM_CTX-1:0] ctx_cfg;
  logic             [NUM_CTX-1:0] ctx_flush;
  logic                           meas_est_valid;
  meas_est_t                      meas_est;
  logic                           sym_event_valid;
  sym_event_t                     sym_event;
  logic                           stats_re_valid;
  logic                           stats_re_ready;
  stats_re_t                      stats_re;
  logic                           chan_est_valid;
  logic                           chan_est_ready;
  chan_pair_t                     chan_est;
  logic                           seg_rd_valid;
  seg_rd_req_t                    seg_rd_req;
  seg_entry_t                     seg_rd_entry;
  logic                           seg_rec_valid;
  logic                           seg_rec_ready;
  seg_rec_t                       seg_rec;
  port_timing_tab_t               port_timing;
  est_meas_tab_t                  est_meas;
  logic                           port_quality_valid;
  port_quality_t                  port_quality;
  logic                           doppler_valid;
  doppler_t                       doppler;
  logic                           sat_event;
  logic             [NUM_CTX-1:0] busy;
  int                             errors;

  tce_stats #(
      .CFG(CFG)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctx_cfg           (ctx_cfg),
      .ctx_flush         (ctx_flush),
      .meas_est_valid    (meas_est_valid),
      .meas_est          (meas_est),
      .sym_event_valid   (sym_event_valid),
      .sym_event         (sym_event),
      .stats_re_valid    (stats_re_valid),
      .stats_re_ready    (stats_re_ready),
      .stats_re          (stats_re),
      .chan_est_valid    (chan_est_valid),
      .chan_est_ready    (chan_est_ready),
      .chan_est          (chan_est),
      .seg_rd_valid      (seg_rd_valid),
      .seg_rd_req        (seg_rd_req),
      .seg_rd_entry      (seg_rd_entry),
      .seg_rec_valid     (seg_rec_valid),
      .seg_rec_ready     (seg_rec_ready),
      .seg_rec           (seg_rec),
      .port_timing       (port_timing),
      .est_meas          (est_meas),
      .port_quality_valid(port_quality_valid),
      .port_quality      (port_quality),
      .doppler_valid     (doppler_valid),
      .doppler           (doppler),
      .sat_event         (sat_event),
      .busy              (busy)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // --------------------------------------------------------------------------
  // Segment table, one cycle of read latency
  // --------------------------------------------------------------------------
  seg_entry_t seg_table[NUM_CTX][256];

  always @(posedge clk) begin
    if (seg_rd_valid) seg_rd_entry <= seg_table[seg_rd_req.ctx][seg_rd_req.seg];
    else seg_rd_entry <= 'x;
  end

  // --------------------------------------------------------------------------
  // Model helpers, written from the statistics specification
  // --------------------------------------------------------------------------
  function automatic longint rnd(longint value, int n);
    if (n > 0) return (value + (64'sd1 <<< (n - 1))) >>> n;
    return value <<< (-n);
  endfunction

  function automatic int bitlen(longint value);
    int len;
    len = 0;
    for (int i = 0; i < 63; i++) if (value[i]) len = i + 1;
    return len;
  endfunction

  function automatic longint sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  function automatic longint recip_table(int n);
    return ((64'sd1 <<< 23) + n) / (2 * n);
  endfunction

  function automatic int vector_angle(longint re, longint im);
    longint x, y, z, xn;
    int k;
    if (re == 0 && im == 0) return 0;
    k = bitlen((re < 0 ? -re : re) > (im < 0 ? -im : im) ?
               (re < 0 ? -re : re) : (im < 0 ? -im : im)) - 22;
    if (k < 0) k = 0;
    x = rnd(re, k);
    y = rnd(im, k);
    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      z = 1 << 19;
    end
    for (int i = 0; i < 16; i++) begin
      if (y >= 0) begin
        xn = x + (y >>> i);
        y  = y - (x >>> i);
        z  = z + A_TABLE[i];
      end else begin
        xn = x - (y >>> i);
        y  = y + (x >>> i);
        z  = z - A_TABLE[i];
      end
      x = xn;
    end
    return int'($signed(16'(rnd(z, 4))));
  endfunction

  // Magnitude by the timing CORDIC steps and the inverse gain
  function automatic longint vector_mag(longint re, longint im);
    longint x, y, xn;
    int k;
    if (re == 0 && im == 0) return 0;
    k = bitlen((re < 0 ? -re : re) > (im < 0 ? -im : im) ?
               (re < 0 ? -re : re) : (im < 0 ? -im : im)) - 22;
    if (k < 0) k = 0;
    x = rnd(re, k);
    y = rnd(im, k);
    if (x < 0) begin
      x = -x;
      y = -y;
    end
    for (int i = 0; i < 16; i++) begin
      if (y >= 0) begin
        xn = x + (y >>> i);
        y  = y - (x >>> i);
      end else begin
        xn = x - (y >>> i);
        y  = y + (x >>> i);
      end
      x = xn;
    end
    return rnd(x * 39797, 16) <<< k;
  endfunction

  function automatic real real_abs(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Log2 in units of 1/256 and its inverse table
  function automatic longint log_value(longint value);
    int b, f;
    b = bitlen(value);
    f = (b >= 7) ? int'((value >> (b - 7)) & 63) : int'((value << (7 - b)) & 63);
    return 256 * (b - 1) + longint'($floor(256.0 * $ln(1.0 + f / 64.0) / $ln(2.0) + 0.5));
  endfunction

  function automatic longint exp_table(int f);
    return longint'($floor(32768.0 * $pow(2.0, f / 64.0) + 0.5));
  endfunction

  // Correction of the delay spread model, as the stats page defines it
  function automatic longint spread_fix(int index);
    real u;
    u = $pow(2.0, -(16.0 * index + 8.0) / 256.0);
    return longint'($floor(256.0 * $ln(-$ln(1.0 - u) / u) / $ln(2.0) + 0.5));
  endfunction

  function automatic longint rnd_limited(longint value, longint shift);
    if (shift > 40) return 0;
    return rnd(value, int'(shift));
  endfunction

  // SNR and delay spread of one stream from its triple sums
  task automatic quality_model(longint triples, longint p0, longint pw, longint br, longint bi,
                               longint cr, longint ci, bit multi, int shift,
                               output meas_state_e snr_state, output int snr,
                               output meas_state_e ds_state, output int spread);
    longint b, cm, den, num, a1, a2, u, d, value, n;
    b = vector_mag(br, bi);
    cm = vector_mag(cr, ci);
    den = pw - 4 * b + 2 * cm;
    num = 6 * p0 - den;
    a1 = rnd(b, 1);
    a2 = cm;
    u = a1 - a2;
    value = 0;
    if (num > 0 && den > 0) begin
      d = log_value(num) - log_value(den) - (multi ? 512 : 0);
      value = rnd(d * 49321, 18);
    end
    if (triples == 0) begin
      snr_state = MEAS_NONE;
      snr = 0;
    end else if (den <= 0 || value > 800) begin
      snr_state = MEAS_HIGH;
      snr = 800;
    end else if (num <= 0 || value < -320) begin
      snr_state = MEAS_LOW;
      snr = -320;
    end else begin
      snr_state = MEAS_VALID;
      snr = int'(value);
    end
    n = 0;
    if (a1 >= 2 * a2 && a2 > 0) begin
      longint e2, v, i, f;
      e2 = log_value(a1) - log_value(a2);
      v  = log_value(e2) >>> 1;
      i  = v >>> 8;
      f  = (v & 255) >> 2;
      n  = rnd_limited(443 * exp_table(int'(f)), 19 - i);
    end else if (u > 0 && a2 > 0) begin
      longint e, v, i, f, index;
      e = log_value(u) - log_value(a1);
      index = ((-e) >>> 4) > 127 ? 127 : ((-e) >>> 4);
      v = (e + spread_fix(int'(index))) >>> 1;
      i = -(v >>> 8);
      f = (v & 255) >> 2;
      n = rnd_limited(532 * exp_table(int'(f)), 15 + i);
    end
    if (n > 1085) n = 1085;
    if (triples == 0) begin
      ds_state = MEAS_NONE;
      spread   = 0;
    end else if ((a1 > 0 && a2 == 0) || (a1 >= 2 * a2 && a2 > 0 && log_value(
            a1
        ) - log_value(
            a2
        ) >= 1536)) begin
      ds_state = MEAS_HIGH;
      spread   = int'(rnd(1085, shift));
    end else if (u <= 0) begin
      ds_state = MEAS_VALID;
      spread   = 0;
    end else begin
      ds_state = MEAS_VALID;
      spread   = int'(rnd(n, shift));
    end
    // Compare with the same formula in double precision
    if (snr_state == MEAS_VALID) begin
      real snr_dp, rb, rc, rden;
      rb   = $sqrt(real'(br) * real'(br) + real'(bi) * real'(bi));
      rc   = $sqrt(real'(cr) * real'(cr) + real'(ci) * real'(ci));
      rden = real'(pw) - 4.0 * rb + 2.0 * rc;
      if (rden > 0.0 && 6.0 * real'(p0) > rden) begin
        snr_dp = 10.0 * $log10((6.0 * real'(p0) - rden) / rden) -
            (multi ? 10.0 * $log10(4.0) : 0.0);
        if (snr_dp >= -5.0 && snr_dp <= 30.0) begin
          snr_err_sum += snr / 16.0 - snr_dp;
          if (real_abs(snr / 16.0 - snr_dp) > snr_err_max)
            snr_err_max = real_abs(snr / 16.0 - snr_dp);
          quality_compared++;
        end
      end
      if (ds_state == MEAS_VALID && u > 0 && a2 > 0) begin
        real spread_dp, ra1;
        ra1 = rb / 2.0;
        spread_dp = 4096.0 * $sqrt($ln(ra1 / rc) / 3.0) /
            ($sqrt(2.0) * 3.14159265358979 * real'(1 << shift));
        spread_err_sum += spread - spread_dp;
        if (real_abs(spread - spread_dp) > spread_err_max)
          spread_err_max = real_abs(spread - spread_dp);
        spread_compared++;
      end
    end
  endtask

  // Merge a port into its user, as the stats page ranks the states
  function automatic int snr_rank(meas_state_e state);
    case (state)
      MEAS_NONE:  return 3;
      MEAS_LOW:   return 2;
      MEAS_VALID: return 1;
      default:    return 0;
    endcase
  endfunction

  function automatic int ds_rank(meas_state_e state);
    case (state)
      MEAS_NONE: return 2;
      MEAS_HIGH: return 1;
      default:   return 0;
    endcase
  endfunction

  task automatic merge_user(int u, int p, meas_state_e snr_state, int snr, meas_state_e ds_state,
                            int spread);
    if (p == 0 || snr_rank(snr_state) > snr_rank(exp_snr_state[u])) begin
      exp_snr_state[u] = snr_state;
      exp_snr[u] = snr;
    end else if (snr_state == MEAS_VALID && exp_snr_state[u] == MEAS_VALID && snr < exp_snr[u]) begin
      exp_snr[u] = snr;
    end
    if (p == 0 || ds_rank(ds_state) > ds_rank(exp_ds_state[u])) begin
      exp_ds_state[u] = ds_state;
      exp_spread[u]   = spread;
    end else if (ds_state == MEAS_VALID && exp_ds_state[u] == MEAS_VALID && spread > exp_spread[u]) begin
      exp_spread[u] = spread;
    end
  endtask

  // Ramp of a port at an absolute subcarrier, by the quarter-wave table rule
  int sine_q[257];

  initial begin
    for (int j = 0; j <= 256; j++)
    sine_q[j] = $rtoi($floor(32767.0 * $sin(2.0 * 3.14159265358979 * j / 1024.0) + 0.5));
  end

  task automatic ramp_trig(int step, int sc, output longint c, output longint s);
    int theta, i, q, r;
    theta = (step * sc) & 16'hFFFF;
    i = ((theta + 32) >> 6) & 1023;
    q = i >> 8;
    r = i & 255;
    case (q)
      0: begin
        c = sine_q[256-r];
        s = sine_q[r];
      end
      1: begin
        c = -sine_q[r];
        s = sine_q[256-r];
      end
      2: begin
        c = -sine_q[256-r];
        s = -sine_q[r];
      end
      default: begin
        c = sine_q[r];
        s = -sine_q[256-r];
      end
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Scenario
  // --------------------------------------------------------------------------
  typedef struct {
    int prb_start;
    int prb_count;
    int layers;
    int comb_log2;
    int offset;
    bit multi;
  } user_t_tb;

  int          num_users;
  user_t_tb    users        [MAX_USERS];
  int          num_seg;
  int          seg_prb_first[      256];
  int          seg_prb_count[      256];
  int          seg_layers   [      256];
  int          seg_user     [      256] [MAX_LAYERS];
  int          seg_port     [      256] [MAX_LAYERS];
  int          phase_true   [MAX_USERS] [ MAX_PORTS];
  int          phase_model  [  NUM_CTX] [ MAX_USERS] [MAX_PORTS];
  longint      slot_energy  [  NUM_CTX] [       256];
  longint      slot_cov     [  NUM_CTX] [       256] [       36] [2];
  int          cov_checked;
  real         cov_worst;
  int          slot_dof     [  NUM_CTX] [       256];
  int          pilot_syms   [        4];
  int unsigned seed;

  function automatic int urand(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  int          epoch_count        [  NUM_CTX];
  real         noise_ratio_sum;
  int          noise_ratio_count;
  bit          physical;
  // Noiseless slot: no residual and a constant channel, so the noise is zero
  bit          quiet;
  bit          drop_one;
  bit          drop_tail;
  // One user of four ports on comb 2 at 1 us, measured with the ramp on
  bit          leak;
  int          quiet_records;
  int          noise_amp;

  // Measurement model state
  int          exp_snr            [MAX_USERS];
  int          exp_spread         [MAX_USERS];
  meas_state_e exp_snr_state      [MAX_USERS];
  meas_state_e exp_ds_state       [MAX_USERS];

  // Directed measurement ranges
  bit          range_mode;
  real         range_tap_gain;
  int          range_tap_delay;
  int          range_noise;
  real         chan_amp = 12000.0;
  int          range_checked;
  int          quality_compared;
  int          spread_compared;
  int          meas_checked;
  real         snr_err_sum;
  real         snr_err_max;
  real         spread_err_sum;
  real         spread_err_max;

  // Users on PRB ranges of their own or sharing one on another comb offset
  task automatic make_scenario(int c);
    int prb;
    num_users = leak ? 1 : urand(1, 4);
    prb = urand(0, 3);
    for (int u = 0; u < num_users && leak; u++) begin
      users[u].prb_start = 0;
      users[u].prb_count = 24;
      users[u].layers = 4;
      users[u].comb_log2 = 1;
      users[u].offset = 0;
      users[u].multi = 1;
    end
    for (int u = 0; u < num_users && !leak; u++) begin
      if (u > 0 && !physical && users[u-1].layers < 4 && urand(
              0, 2
          ) == 0 && (u < 2 || users[u-2].prb_start != users[u-1].prb_start)) begin
        users[u] = users[u-1];
        users[u].layers = urand(1, 4 - users[u-1].layers);
        if (users[u].layers > 2) users[u].layers = 2;
        users[u].offset = (users[u-1].offset + urand(1, (1 << users[u].comb_log2) - 1)) %
            (1 << users[u].comb_log2);
        users[u].multi = users[u].layers > 1;
        continue;
      end
      if (u > 0) prb += users[u-1].prb_count + urand(0, 2);
      users[u].prb_start = prb;
      users[u].prb_count = urand(1, 6);
      users[u].layers = physical ? 1 : urand(1, 2);
      users[u].comb_log2 = urand(1, 2);
      users[u].offset = urand(0, (1 << users[u].comb_log2) - 1);
      users[u].multi = users[u].layers > 1;
    end
    // Segments: a bundle splits where its two PRBs differ in users
    num_seg = 0;
    for (int b = 0; b < 140; b++) begin
      int owner[2];
      for (int k = 0; k < 2; k++) begin
        owner[k] = -1;
        for (int u = num_users - 1; u >= 0; u--) begin
          if (2 * b + k >= users[u].prb_start
              && 2 * b + k < users[u].prb_start + users[u].prb_count)
            owner[k] = u;
        end
      end
      if (owner[0] >= 0 && owner[0] == owner[1]) begin
        add_segment(2 * b, 2, owner[0]);
      end else begin
        if (owner[0] >= 0) add_segment(2 * b, 1, owner[0]);
        if (owner[1] >= 0) add_segment(2 * b + 1, 1, owner[1]);
      end
    end
    epoch_count[c]++;
    ctx_cfg[c] = '0;
    ctx_cfg[c].valid = 1'b1;
    ctx_cfg[c].loaded = 1'b1;
    ctx_cfg[c].epoch = epoch_t'(epoch_count[c]);
    ctx_cfg[c].slot = slot_t'(urand(0, 255));
    ctx_cfg[c].num_seg = 9'(num_seg);
    ctx_cfg[c].pilot_mask = '0;
    pilot_syms[0] = urand(0, 3);
    pilot_syms[1] = urand(5, 8);
    for (int p = 0; p < 2; p++) ctx_cfg[c].pilot_mask[pilot_syms[p]] = 1'b1;
    for (int u = 0; u < num_users; u++) begin
      ctx_cfg[c].users[u].valid = 1'b1;
      ctx_cfg[c].users[u].prb_start = prb_t'(users[u].prb_start);
      ctx_cfg[c].users[u].prb_count = prb_t'(users[u].prb_count);
      ctx_cfg[c].users[u].sym_first = '0;
      ctx_cfg[c].users[u].sym_last = 4'd13;
      ctx_cfg[c].users[u].layers = 3'(users[u].layers);
      ctx_cfg[c].users[u].comb = comb_e'(users[u].comb_log2 - 1);
      ctx_cfg[c].users[u].comb_offset = 3'(users[u].offset);
      ctx_cfg[c].users[u].group_multi = users[u].multi;
      begin
        int step;
        step = leak ? 1966 : urand(-1600, 1600);
        for (int p = 0; p < MAX_PORTS; p++) phase_true[u][p] = step;
      end
    end
    for (int s = 0; s < num_seg; s++) begin
      seg_entry_t e;
      e = '0;
      e.prb_first = prb_t'(seg_prb_first[s]);
      e.prb_count = 2'(seg_prb_count[s]);
      e.sym_first = '0;
      e.sym_last = 4'd13;
      for (int l = 0; l < seg_layers[s]; l++) begin
        e.layer_valid[l] = 1'b1;
        e.layer_user[l]  = user_t'(seg_user[s][l]);
        e.layer_port[l]  = port_t'(seg_port[s][l]);
      end
      seg_table[c][s] = e;
    end
    // Wait for the table to see the reload
    repeat (3) @(posedge clk);
  endtask

  // Layers of the segment: the owner and every user sharing its range
  function automatic void add_segment(int prb, int count, int u);
    seg_prb_first[num_seg] = prb;
    seg_prb_count[num_seg] = count;
    seg_layers[num_seg] = 0;
    for (int v = u; v < num_users; v++) begin
      if (users[v].prb_start != users[u].prb_start) continue;
      for (int l = 0; l < users[v].layers; l++) begin
        seg_user[num_seg][seg_layers[num_seg]] = v;
        seg_port[num_seg][seg_layers[num_seg]] = l;
        seg_layers[num_seg]++;
      end
    end
    num_seg++;
  endfunction

  function automatic bit owns(int u, int sc);
    return sc >= 12 * users[u].prb_start && sc < 12 * (users[u].prb_start + users[u].prb_count);
  endfunction

  function automatic int owner_of(int sc);
    for (int u = 0; u < num_users; u++) if (owns(u, sc)) return u;
    return -1;
  endfunction

  // Lane of a (user, port) on an RE, -1 when absent
  function automatic int lane_of(stats_re_t r, int u, int p);
    for (int j = 0; j < MAX_PORTS; j++) begin
      if (r.port_valid[j] && r.port_user[j] == user_t'(u) && r.port_idx[j] == port_t'(p)) return j;
    end
    return -1;
  endfunction

  function automatic bit is_pilot(int u, int sc);
    return (sc % (1 << users[u].comb_log2)) == users[u].offset;
  endfunction

  // Despread estimate of port p at block position pos with every port's ramp
  // on, as the measurement pass of tce_ls gives it for effective shifts 2p
  task automatic leak_estimate(int u, int p, int pos, int ant, output cplx16_t h);
    real sr, si;
    int d;
    d  = 1 << users[u].comb_log2;
    sr = 0.0;
    si = 0.0;
    for (int i = 0; i < 4; i++) begin
      int k;
      int sc;
      sc = pos - 3 * d / 2 + i * d;
      k  = (sc - 12 * users[u].prb_start) / d;
      for (int q = 0; q < users[u].layers; q++) begin
        real w;
        w = 3.14159265358979 * real'(((2 * q - 2 * p) * k) & 7) / 4.0
            + 2.0 * 3.14159265358979 * real'(phase_true[u][q] * sc) / 65536.0
            + 0.4 * ant + 1.1 * q;
        sr += 3000.0 * $cos(w) / 4.0;
        si += 3000.0 * $sin(w) / 4.0;
      end
    end
    h.re = 16'($rtoi(sr));
    h.im = 16'($rtoi(si));
  endtask

  // --------------------------------------------------------------------------
  // Measurement pass
  // --------------------------------------------------------------------------
  task automatic measure(int c, int pidx, bit store);
    meas_est_t beats      [        $];
    int        pos_count  [MAX_USERS];
    longint    user_re;
    longint    user_im;
    real       tap_gain;
    int        tap_delay;
    int        meas_noise;
    for (int u = 0; u < num_users; u++) begin
      int d;
      int first_sc;
      int positions[$];
      d = 1 << users[u].comb_log2;
      first_sc = 12 * users[u].prb_start;
      while (!is_pilot(u, first_sc)) first_sc++;
      if (users[u].multi) begin
        int count;
        int last_block;
        count = 0;
        for (int sc = first_sc; sc < 12 * (users[u].prb_start + users[u].prb_count); sc += d)
        count++;
        last_block = (count - 1) / 4;
        for (int b = 0; b < last_block; b++) positions.push_back(first_sc + 4 * b * d + 3 * d / 2);
        positions.push_back(first_sc + (count - 4) * d + 3 * d / 2);
      end else begin
        for (int sc = first_sc; sc < 12 * (users[u].prb_start + users[u].prb_count); sc += d)
        positions.push_back(sc);
      end
      exp_snr[u] = 0;
      exp_spread[u] = 0;
      tap_gain = physical ? 0.0 : urand(0, 60) / 100.0;
      tap_delay = urand(0, 40);
      meas_noise = physical ? 300 : urand(20, 4000);
      if (leak) meas_noise = 0;
      if (range_mode) begin
        tap_gain   = range_tap_gain;
        tap_delay  = range_tap_delay;
        meas_noise = range_noise;
      end
      user_re = 0;
      user_im = 0;
      for (int p = 0; p < users[u].layers; p++) begin
        longint acc_re, acc_im;
        int      anchor_sc;
        cplx16_t anchor_h  [2][4];
        cplx16_t anchor2_h [2][4];
        longint triples, p0, pw, br, bi, cr, ci;
        bit run;
        int port_snr;
        int port_spread;
        meas_state_e port_snr_state;
        meas_state_e port_ds_state;
        int shift;
        bit have;
        triples = 0;
        p0 = 0;
        pw = 0;
        br = 0;
        bi = 0;
        cr = 0;
        ci = 0;
        run = 0;
        shift = users[u].comb_log2 + (users[u].multi ? 2 : 0);
        acc_re = 0;
        acc_im = 0;
        have = 0;
        anchor_sc = 0;
        foreach (positions[i]) begin
          for (int g = 0; g < NUM_GROUPS; g++) begin
            meas_est_t m;
            real       ang;
            int        distance;
            m = '0;
            m.ctx = ctx_t'(c);
            m.user = user_t'(u);
            m.port = port_t'(p);
            m.pidx = pidx_t'(pidx);
            m.sc = sc_t'(positions[i]);
            m.group = g[0];
            m.first = i == 0;
            m.last = i == positions.size() - 1;
            for (int a = 0; a < 4; a++) begin
              real tap;
              ang = 2.0 * 3.14159265358979 * real'(phase_true[u][p] * positions[i]) / 65536.0
                  + 0.3 * a + 1.1 * p;
              tap = -2.0 * 3.14159265358979 * real'(tap_delay * positions[i]) / 4096.0 + 0.7 * a;
              m.h[a].re = 16'($rtoi(chan_amp * $cos(ang) + 0.75 * chan_amp * tap_gain *
                                    $cos(ang + tap)) + urand(-meas_noise, meas_noise));
              m.h[a].im = 16'($rtoi(chan_amp * $sin(ang) + 0.75 * chan_amp * tap_gain *
                                    $sin(ang + tap)) + urand(-meas_noise, meas_noise));
              if (leak) leak_estimate(u, p, positions[i], a + 4 * g, m.h[a]);
            end
            // Anchor rule of the model
            distance = positions[i] - anchor_sc;
            if (m.first || !have) begin
              acc_re = m.first ? 0 : acc_re;
              acc_im = m.first ? 0 : acc_im;
              for (int a = 0; a < 4; a++) anchor_h[g][a] = m.h[a];
              if (g == NUM_GROUPS - 1) begin
                anchor_sc = positions[i];
                have = 1;
                run = 0;
              end
            end else if (distance == (1 << shift)) begin
              for (int a = 0; a < 4; a++) begin
                if (a + 4 * g < NA) begin
                  longint hr, hi, ar, ai, ob_r, ob_i;
                  hr   = $signed(m.h[a].re);
                  hi   = $signed(m.h[a].im);
                  ar   = $signed(anchor_h[g][a].re);
                  ai   = $signed(anchor_h[g][a].im);
                  ob_r = $signed(anchor2_h[g][a].re);
                  ob_i = $signed(anchor2_h[g][a].im);
                  acc_re += hr * ar + hi * ai;
                  acc_im += hi * ar - hr * ai;
                  if (run) begin
                    p0 += hr * hr + hi * hi;
                    pw += hr * hr + hi * hi + 4 * (ar * ar + ai * ai) + ob_r * ob_r + ob_i * ob_i;
                    br += hr * ar + hi * ai + ar * ob_r + ai * ob_i;
                    bi += hi * ar - hr * ai + ai * ob_r - ar * ob_i;
                    cr += hr * ob_r + hi * ob_i;
                    ci += hi * ob_r - hr * ob_i;
                  end
                end
                anchor2_h[g][a] = anchor_h[g][a];
                anchor_h[g][a]  = m.h[a];
              end
              if (g == NUM_GROUPS - 1) begin
                if (run) triples++;
                anchor_sc = positions[i];
                run = 1;
              end
            end else if (distance > (1 << shift)) begin
              for (int a = 0; a < 4; a++) anchor_h[g][a] = m.h[a];
              if (g == NUM_GROUPS - 1) begin
                anchor_sc = positions[i];
                run = 0;
              end
            end
            beats.push_back(m);
          end
        end
        user_re += acc_re;
        user_im += acc_im;
        quality_model(triples, p0, pw, br, bi, cr, ci, users[u].multi, shift, port_snr_state,
                      port_snr, port_ds_state, port_spread);
        merge_user(u, p, port_snr_state, port_snr, port_ds_state, port_spread);
      end
      // One ramp per user, over its ports
      if (store) begin
        for (int p = 0; p < users[u].layers; p++) begin
          phase_model[c][u][p] = int
              '(rnd(vector_angle(user_re, user_im), users[u].comb_log2 + (users[u].multi ? 2 : 0)));
        end
      end
    end
    // Send in subcarrier order, never stalled
    beats.sort(x) with (int'(x.sc) * 64 + int'(x.user) * 8 + int'(x.port) * 2 + int'(x.group));
    @(negedge clk);
    foreach (beats[i]) begin
      while (i > 0 && urand(
          0, 3
      ) == 0) begin
        meas_est_valid = 1'b0;
        @(negedge clk);
      end
      meas_est_valid = 1'b1;
      meas_est = beats[i];
      @(negedge clk);
    end
    meas_est_valid = 1'b0;
    repeat (64) @(posedge clk);
    check_meas(c, pidx);
  endtask

  // Per-user SNR and delay spread of the pass
  task automatic check_meas(int c, int pidx);
    for (int u = 0; u < MAX_USERS; u++) begin
      est_meas_t want;
      want = '0;
      if (u < num_users) begin
        want.valid = 1'b1;
        want.pidx = pidx_t'(pidx);
        want.snr_state = exp_snr_state[u];
        want.snr = SNR_W'(exp_snr[u]);
        want.ds_state = exp_ds_state[u];
        want.delay_spread = SPREAD_W'(exp_spread[u]);
      end
      if (est_meas[c][u] !== want) begin
        if (errors < 20)
          $display(
              "ERROR: est_meas ctx %0d user %0d: %b %0d %0d/%0d %0d/%0d, expected %b %0d %0d/%0d %0d/%0d",
              c,
              u,
              est_meas[c][u].valid,
              est_meas[c][u].pidx,
              est_meas[c][u].snr_state,
              est_meas[c][u].snr,
              est_meas[c][u].ds_state,
              est_meas[c][u].delay_spread,
              want.valid,
              want.pidx,
              want.snr_state,
              want.snr,
              want.ds_state,
              want.delay_spread
          );
        errors++;
      end
      if (u < num_users) meas_checked++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Estimation pass stimulus and its expected records
  // --------------------------------------------------------------------------
  stats_re_t re_q[$];
  longint resid_re[int][MAX_ANT];
  longint resid_im[int][MAX_ANT];
  chan_est_t ce_q[$];
  cplx16_t [MAX_ANT-1:0] chan[MAX_USERS][MAX_PORTS][512];
  seg_rec_t exp_q[$];

  task automatic estimation(int c, int pidx, int sym, bit first_pass, int absent_user);
    int       streams[                    $];
    int       next_sc[MAX_USERS * MAX_PORTS];
    seg_rec_t records[                    $];

    re_q.delete();
    ce_q.delete();
    check_timing(c);
    // Channel of every port, without its ramp
    for (int u = 0; u < num_users; u++) begin
      for (int p = 0; p < users[u].layers; p++) begin
        real base;
        base = 0.7 * u + 1.3 * p;
        for (
            int sc = 12 * users[u].prb_start;
            sc < 12 * (users[u].prb_start + users[u].prb_count);
            sc++
        ) begin
          for (int a = 0; a < MAX_ANT; a++) begin
            real ang;
            ang = base + 0.5 * a + ((physical || quiet) ? 0.0 : 0.01 * sc);
            chan[u][p][sc][a].re =
                16'($rtoi(9000.0 * $cos(ang)) + ((physical || quiet) ? 0 : urand(-500, 500)));
            chan[u][p][sc][a].im =
                16'($rtoi(9000.0 * $sin(ang)) + ((physical || quiet) ? 0 : urand(-500, 500)));
            if (!physical && !quiet && urand(0, 500) == 0) chan[u][p][sc][a].re = 16'sh7FFF;
          end
        end
      end
    end
    // REs of every segment
    for (int s = 0; s < num_seg; s++) begin
      for (
          int sc = 12 * seg_prb_first[s]; sc < 12 * (seg_prb_first[s] + seg_prb_count[s]); sc++
      ) begin
        stats_re_t r;
        int u;
        r = '0;
        r.ctx = ctx_t'(c);
        r.pidx = pidx_t'(pidx);
        r.sym = sym_t'(sym);
        r.sc = sc_t'(sc);
        r.fault = !physical && !quiet && urand(0, 200) == 0;
        for (int a = 0; a < MAX_ANT; a++) begin
          r.y[a].re = 16'(quiet ? 0 : physical ? urand(-noise_amp, noise_amp) : urand(-9000, 9000));
          r.y[a].im = 16'(quiet ? 0 : physical ? urand(-noise_amp, noise_amp) : urand(-9000, 9000));
        end
        begin
          int lane;
          lane = 0;
          for (u = 0; u < num_users; u++) begin
            if (u == absent_user || !owns(u, sc) || !is_pilot(u, sc)) continue;
            for (int p = 0; p < users[u].layers; p++) begin
              real ang;
              r.port_valid[lane] = 1'b1;
              r.port_user[lane] = user_t'(u);
              r.port_idx[lane] = port_t'(p);
              ang = 2.0 * 3.14159265358979 * urand(0, 7) / 8.0;
              r.pilot[lane].re = 16'(physical ? $rtoi(23170.0 * $cos(ang)) : urand(-23170, 23170));
              r.pilot[lane].im = 16'(physical ? $rtoi(23170.0 * $sin(ang)) : urand(-23170, 23170));
              for (int a = 0; a < MAX_ANT; a++) begin
                if (physical) begin
                  real hr, hi, pr, pi, ramp, yr, yi;
                  // The received sample keeps the port's ramp
                  hr = $itor($signed(chan[u][p][sc][a].re));
                  hi = $itor($signed(chan[u][p][sc][a].im));
                  pr = $itor($signed(r.pilot[lane].re)) / 32768.0;
                  pi = $itor($signed(r.pilot[lane].im)) / 32768.0;
                  ramp = 2.0 * 3.14159265358979 * real'(phase_model[c][u][p] * sc) / 65536.0;
                  yr = (hr * $cos(ramp) - hi * $sin(ramp)) * pr -
                      (hr * $sin(ramp) + hi * $cos(ramp)) * pi;
                  yi = (hr * $cos(ramp) - hi * $sin(ramp)) * pi +
                      (hr * $sin(ramp) + hi * $cos(ramp)) * pr;
                  r.y[a].re = 16'($signed(r.y[a].re) + $rtoi(yr));
                  r.y[a].im = 16'($signed(r.y[a].im) + $rtoi(yi));
                  // LS estimate without the ramp, as tce_ls sends it
                  yr = $itor($signed(r.y[a].re));
                  yi = $itor($signed(r.y[a].im));
                  hr = (yr * pr + yi * pi) / (pr * pr + pi * pi);
                  hi = (yi * pr - yr * pi) / (pr * pr + pi * pi);
                  r.h_ls[lane][a].re = 16'($rtoi(hr * $cos(ramp) + hi * $sin(ramp)));
                  r.h_ls[lane][a].im = 16'($rtoi(hi * $cos(ramp) - hr * $sin(ramp)));
                end else if (quiet) begin
                  r.h_ls[lane][a] = '0;
                end else begin
                  r.h_ls[lane][a].re = 16'(urand(-12000, 12000));
                  r.h_ls[lane][a].im = 16'(urand(-12000, 12000));
                end
              end
              lane++;
            end
          end
        end
        re_q.push_back(r);
      end
    end
    re_q[re_q.size()-1].last = 1'b1;

    // Channel estimates of the estimator, in streams
    for (int u = 0; u < num_users; u++) begin
      if (u == absent_user) continue;
      for (int p = 0; p < users[u].layers; p++) begin
        streams.push_back(u * MAX_PORTS + p);
        next_sc[u*MAX_PORTS+p] = 12 * users[u].prb_start;
      end
    end
    // Ranges of random length, lowest subcarrier first
    while (streams.size() != 0) begin
      int pick;
      int best;
      int len;
      int u;
      int p;
      best = -1;
      foreach (streams[i]) begin
        if (best < 0 || next_sc[streams[i]] < next_sc[streams[best]]
            || (next_sc[streams[i]] == next_sc[streams[best]] && urand(
                0, 1
            ) == 0))
          best = i;
      end
      pick = streams[best];
      u = pick / MAX_PORTS;
      p = pick % MAX_PORTS;
      len = urand(1, 20);
      for (int k = 0; k < len; k++) begin
        chan_est_t e;
        int sc;
        sc = next_sc[pick];
        e = '0;
        e.ctx = ctx_t'(c);
        e.user = user_t'(u);
        e.port = port_t'(p);
        e.pidx = pidx_t'(pidx);
        e.sym = sym_t'(sym);
        e.sc = sc_t'(sc);
        e.first = sc == 12 * users[u].prb_start;
        e.last = sc == 12 * (users[u].prb_start + users[u].prb_count) - 1;
        e.fault = urand(0, 300) == 0;
        e.h = chan[u][p][sc];
        ce_q.push_back(e);
        next_sc[pick]++;
        if (e.last) begin
          streams.delete(best);
          break;
        end
      end
    end

    // Lose one estimate inside a stream, so that its segment is finished
    // without the layer once the channel path has waited out its limit
    if (drop_one && ce_q.size() > 2) begin
      int victim;
      victim = urand(0, ce_q.size() - 1);
      while (victim < ce_q.size() && (ce_q[victim].first || ce_q[victim].last)) victim++;
      if (victim < ce_q.size()) begin
        $display("Estimate of user %0d port %0d at sc %0d is lost", ce_q[victim].user,
                 ce_q[victim].port, ce_q[victim].sc);
        ce_q.delete(victim);
      end
    end

    // Lose every estimate of the last segment, so that the channel window is
    // empty while its record waits
    if (drop_tail && num_seg > 1) begin
      chan_est_t kept[$];
      int tail_sc;
      tail_sc = 12 * seg_prb_first[num_seg-1];
      foreach (ce_q[i]) if (int'(ce_q[i].sc) < tail_sc) kept.push_back(ce_q[i]);
      $display("Estimates from sc %0d on are lost (%0d of %0d)", tail_sc,
               ce_q.size() - kept.size(), ce_q.size());
      ce_q = kept;
    end

    // Expected records
    for (int s = 0; s < num_seg; s++) begin
      seg_rec_t rec;
      bit       present[MAX_LAYERS];
      int       lanes  [MAX_LAYERS];
      longint sh_re[MAX_LAYERS][MAX_ANT], sh_im[MAX_LAYERS][MAX_ANT];
      longint ref_re[MAX_LAYERS][MAX_ANT], ref_im[MAX_LAYERS][MAX_ANT];
      longint e_port, e_free, e_pass, energy, x_spread[MAX_LAYERS];
      int n_res, f_res, p_lay, dof_pass, dof, pc;
      longint m8_re[MAX_LAYERS][MAX_ANT], m8_im[MAX_LAYERS][MAX_ANT];
      longint mag_or;
      bit     fault  [MAX_LAYERS];
      longint q      [         5];
      int     qe     [         5];
      bit     qon    [         5];
      int emax, b, sh;
      longint total;
      bit     any_present;
      rec = '0;
      rec.ctx = ctx_t'(c);
      rec.pidx = pidx_t'(pidx);
      rec.sym = sym_t'(sym);
      rec.seg = seg_t'(s);
      rec.entry = seg_table[c][s];
      pc = seg_prb_count[s];
      any_present = 0;
      for (int l = 0; l < MAX_LAYERS; l++) begin
        present[l] = 0;
        lanes[l]   = 0;
        fault[l]   = 0;
        for (int a = 0; a < MAX_ANT; a++) begin
          sh_re[l][a] = 0;
          sh_im[l][a] = 0;
        end
      end
      // Lane sums and references
      foreach (re_q[i]) begin
        if (re_q[i].sc < 12 * seg_prb_first[s] || re_q[i].sc >= 12 * (seg_prb_first[s] + pc))
          continue;
        for (int l = 0; l < seg_layers[s]; l++) begin
          int j;
          j = lane_of(re_q[i], seg_user[s][l], seg_port[s][l]);
          if (j >= 0) begin
            lanes[l]++;
            if (re_q[i].fault) fault[l] = 1;
            for (int a = 0; a < MAX_ANT; a++) begin
              sh_re[l][a] += $signed(re_q[i].h_ls[j][a].re);
              sh_im[l][a] += $signed(re_q[i].h_ls[j][a].im);
            end
          end
        end
      end
      p_lay = 0;
      for (int l = 0; l < seg_layers[s]; l++) begin
        present[l] = lanes[l] > 0;
        if (present[l]) begin
          p_lay++;
          any_present = 1;
          for (int a = 0; a < MAX_ANT; a++) begin
            ref_re[l][a] = sat16(rnd(sh_re[l][a] * recip_table(lanes[l]), 22));
            ref_im[l][a] = sat16(rnd(sh_im[l][a] * recip_table(lanes[l]), 22));
          end
        end
      end
      if (!any_present) continue;
      e_port = 0;
      e_free = 0;
      n_res  = 0;
      f_res  = 0;
      foreach (re_q[i]) begin
        longint rr, ri;
        if (re_q[i].sc < 12 * seg_prb_first[s] || re_q[i].sc >= 12 * (seg_prb_first[s] + pc))
          continue;
        if (re_q[i].port_valid == '0) f_res++;
        else n_res++;
        for (int a = 0; a < NA; a++) begin
          rr = $signed(re_q[i].y[a].re);
          ri = $signed(re_q[i].y[a].im);
          for (int l = 0; l < seg_layers[s]; l++) begin
            int j;
            j = lane_of(re_q[i], seg_user[s][l], seg_port[s][l]);
            if (j >= 0) begin
              longint pr, pi, cs, sn, tr, ti;
              // Put the port's ramp back on its reference
              ramp_trig(phase_model[c][seg_user[s][l]][seg_port[s][l]], int'(re_q[i].sc), cs, sn);
              tr = sat16(rnd(ref_re[l][a] * cs - ref_im[l][a] * sn, 15));
              ti = sat16(rnd(ref_im[l][a] * cs + ref_re[l][a] * sn, 15));
              pr = $signed(re_q[i].pilot[j].re);
              pi = $signed(re_q[i].pilot[j].im);
              rr -= rnd(tr * pr - ti * pi, 15);
              ri -= rnd(tr * pi + ti * pr, 15);
            end
          end
          resid_re[i][a] = rr;
          resid_im[i][a] = ri;
          if (re_q[i].port_valid == '0) e_free += rr * rr + ri * ri;
          else e_port += rr * rr + ri * ri;
        end
      end
      if (n_res > p_lay) begin
        e_pass   = e_port + e_free;
        dof_pass = n_res - p_lay + f_res;
      end else begin
        e_pass   = e_free;
        dof_pass = f_res;
      end
      if (first_pass) begin
        slot_energy[c][s] = e_pass;
        slot_dof[c][s] = dof_pass;
      end else begin
        slot_energy[c][s] += e_pass;
        slot_dof[c][s] += dof_pass;
      end
      energy = slot_energy[c][s];
      dof = slot_dof[c][s];

      // Covariance sums of the pass and the slot
      begin
        longint cp[36][2], cf[36][2];
        int k;
        for (k = 0; k < 36; k++)
        for (int x = 0; x < 2; x++) begin
          cp[k][x] = 0;
          cf[k][x] = 0;
        end
        foreach (re_q[i]) begin
          if (re_q[i].sc < 12 * seg_prb_first[s] || re_q[i].sc >= 12 * (seg_prb_first[s] + pc))
            continue;
          k = 0;
          for (int a = 0; a < 8; a++) begin
            for (int a2 = a; a2 < 8; a2++) begin
              longint ar, ai, br, bi;
              ar = (a < NA) ? resid_re[i][a] : 0;
              ai = (a < NA) ? resid_im[i][a] : 0;
              br = (a2 < NA) ? resid_re[i][a2] : 0;
              bi = (a2 < NA) ? resid_im[i][a2] : 0;
              if (re_q[i].port_valid == '0) begin
                cf[k][0] += ar * br + ai * bi;
                cf[k][1] += ai * br - ar * bi;
              end else begin
                cp[k][0] += ar * br + ai * bi;
                cp[k][1] += ai * br - ar * bi;
              end
              k++;
            end
          end
        end
        for (k = 0; k < 36; k++) begin
          for (int x = 0; x < 2; x++) begin
            longint pass_sum;
            pass_sum = cf[k][x] + ((n_res > p_lay) ? cp[k][x] : 0);
            slot_cov[c][s][k][x] = first_pass ? pass_sum : slot_cov[c][s][k][x] + pass_sum;
          end
        end
        if (CFG.en_irc) expected_cov(rec, slot_cov[c][s], dof);
      end

      // Means and spreads
      mag_or = 0;
      for (int l = 0; l < MAX_LAYERS; l++) begin
        x_spread[l] = 0;
        for (int a = 0; a < MAX_ANT; a++) begin
          m8_re[l][a] = 0;
          m8_im[l][a] = 0;
        end
        if (l >= seg_layers[s] || !present[l]) continue;
        begin
          longint s1_re[MAX_ANT], s1_im[MAX_ANT], s2, sq;
          int u, p, taken;
          u = seg_user[s][l];
          p = seg_port[s][l];
          s2 = 0;
          taken = 0;
          for (int a = 0; a < MAX_ANT; a++) begin
            s1_re[a] = 0;
            s1_im[a] = 0;
          end
          foreach (ce_q[i]) begin
            longint hr, hi;
            if (ce_q[i].user != user_t'(u) || ce_q[i].port != port_t'(p)) continue;
            if (ce_q[i].sc < 12 * seg_prb_first[s] || ce_q[i].sc >= 12 * (seg_prb_first[s] + pc))
              continue;
            if (ce_q[i].fault) fault[l] = 1;
            taken++;
            for (int a = 0; a < NA; a++) begin
              hr = $signed(ce_q[i].h[a].re);
              hi = $signed(ce_q[i].h[a].im);
              s1_re[a] += hr;
              s1_im[a] += hi;
              s2 += hr * hr + hi * hi;
            end
          end
          sq = 0;
          for (int a = 0; a < NA; a++) begin
            sq += s1_re[a] * s1_re[a] + s1_im[a] * s1_im[a];
            m8_re[l][a] = rnd(s1_re[a] * 5592405, 17 + pc);
            m8_im[l][a] = rnd(s1_im[a] * 5592405, 17 + pc);
          end
          x_spread[l] = 12 * pc * s2 - sq;
          // A short layer leaves as one that did not take part
          if (taken != 12 * pc) begin
            fault[l] = 1;
            x_spread[l] = 0;
            for (int a = 0; a < MAX_ANT; a++) begin
              m8_re[l][a] = 0;
              m8_im[l][a] = 0;
            end
          end
        end
      end
      for (int l = 0; l < MAX_LAYERS; l++) begin
        for (int a = 0; a < MAX_ANT; a++) begin
          mag_or |= (m8_re[l][a] < 0 ? -m8_re[l][a] : m8_re[l][a]);
          mag_or |= (m8_im[l][a] < 0 ? -m8_im[l][a] : m8_im[l][a]);
        end
      end
      b = bitlen(mag_or);
      sh = b - 15;
      rec.h_exp = (b == 0) ? bfp_exp_t'(-23) : bfp_exp_t'(sh - 23);
      for (int l = 0; l < MAX_LAYERS; l++) begin
        for (int a = 0; a < MAX_ANT; a++) begin
          longint re, im;
          re = rnd(m8_re[l][a], sh);
          im = rnd(m8_im[l][a], sh);
          if (re > 32767) re = 32767;
          if (im > 32767) im = 32767;
          if (b == 0) begin
            re = 0;
            im = 0;
          end
          rec.h_mean[l][a].re = 16'(re);
          rec.h_mean[l][a].im = 16'(im);
        end
      end

      // Noise terms
      for (int t = 0; t < 5; t++) qon[t] = 0;
      if (dof > 0 && energy > 0) begin
        f24(energy, q[0], qe[0]);
        q[0] = q[0] * recip_table(dof);
        qe[0] -= 22;
        qon[0] = 1;
      end
      for (int l = 0; l < MAX_LAYERS; l++) begin
        if (l < seg_layers[s] && present[l] && x_spread[l] != 0) begin
          f24(x_spread[l], q[l+1], qe[l+1]);
          q[l+1]   = q[l+1] * 7456540;
          qe[l+1]  = qe[l+1] - 28 - 2 * pc;
          qon[l+1] = 1;
        end
      end
      emax = -1000;
      for (int t = 0; t < 5; t++) if (qon[t] && qe[t] > emax) emax = qe[t];
      total = 0;
      for (int t = 0; t < 5; t++) begin
        if (qon[t] && emax - qe[t] <= 63) total += rnd(q[t], emax - qe[t]);
      end
      if (total == 0) begin
        rec.noise_mant = '0;
        rec.noise_exp  = '0;
      end else begin
        int s16, e;
        longint m;
        s16 = bitlen(total) - 16;
        m   = rnd(total, s16);
        if (m == 65536) begin
          m = 32768;
          s16++;
        end
        e = emax + s16 - 30 - $clog2(NA);
        if (e > 63) e = 63;
        if (e < -64) e = -64;
        rec.noise_mant = mant_t'(m);
        rec.noise_exp  = bfp_exp_t'(e);
      end
      for (int l = 0; l < seg_layers[s]; l++) begin
        rec.phase_step[l]  = phase_t'(phase_model[c][seg_user[s][l]][seg_port[s][l]]);
        rec.layer_fault[l] = fault[l] || !present[l];
      end
      if (quiet) begin
        if (rec.noise_mant != 0) begin
          $display("ERROR: noiseless segment %0d has noise %0d", s, rec.noise_mant);
          errors++;
        end
        quiet_records++;
      end
      if (physical) begin
        real var_true;
        var_true = 2.0 * (real'((2 * noise_amp + 1) * (2 * noise_amp + 1)) - 1.0) / 12.0;
        noise_ratio_sum += real'(rec.noise_mant) * pow2(int'(rec.noise_exp) + 30) / var_true;
        noise_ratio_count++;
      end
      records.push_back(rec);
    end
    if (records.size() != 0) records[records.size()-1].last = 1'b1;
    foreach (records[i]) exp_q.push_back(records[i]);
  endtask

  // Covariance of the record from the slot sums
  task automatic expected_cov(inout seg_rec_t rec, input longint sums[36][2], input int dof);
    longint mag, recip;
    int b, l, sh;
    mag = 0;
    for (int k = 0; k < 36; k++) begin
      for (int x = 0; x < 2; x++) mag |= (sums[k][x] < 0) ? -sums[k][x] : sums[k][x];
    end
    recip = recip_table(dof);
    b = bitlen(mag);
    l = bitlen(recip);
    sh = (b + l - 23 > 0) ? b + l - 23 : 0;
    rec.cov_exp = (mag == 0) ? '0 : bfp_exp_t'(sh - 52);
    for (int k = 0; k < 36; k++) begin
      rec.cov[k].re = 24'(rnd(sums[k][0] * recip, sh));
      rec.cov[k].im = 24'(rnd(sums[k][1] * recip, sh));
    end
    // Against a double-precision covariance of the same residuals
    for (int k = 0; k < 36; k++) begin
      for (int x = 0; x < 2; x++) begin
        real want, got, tol;
        want = real'(sums[k][x]) / real'(dof) / (2.0 ** 30);
        got = real'(x == 0 ? $signed(rec.cov[k].re) : $signed(rec.cov[k].im)) *
            pow2(int'(rec.cov_exp));
        // Half a mantissa step, and the reciprocal table's rounding
        tol = pow2(int'(rec.cov_exp)) * 0.51 +
            real'(sums[k][x] < 0 ? -sums[k][x] : sums[k][x]) * 0.5 * pow2(-52) * 1.001;
        if ((got - want > tol) || (want - got > tol)) begin
          errors++;
          if (errors < 8)
            $display("ERROR: cov[%0d] component %0d is %g, double precision %g", k, x, got, want);
        end
        if (want != 0.0) begin
          real rel;
          rel = (got - want) / want;
          if (rel < 0) rel = -rel;
          if (k == 0 && rel > cov_worst) cov_worst = rel;
        end
      end
    end
    cov_checked++;
  endtask

  // Timing table against the measured ramps
  task automatic check_timing(int c);
    for (int u = 0; u < MAX_USERS; u++) begin
      for (int p = 0; p < MAX_PORTS; p++) begin
        bit want_valid;
        int want_step;
        want_valid = u < num_users && p < users[u].layers;
        want_step  = want_valid ? phase_model[c][u][p] : 0;
        if (port_timing[c][u][p].valid !== want_valid
            || int'(port_timing[c][u][p].phase_step) != want_step) begin
          errors++;
          if (errors < 8)
            $display(
                "ERROR: port_timing ctx %0d user %0d port %0d: %b %0d, expected %b %0d",
                c,
                u,
                p,
                port_timing[c][u][p].valid,
                port_timing[c][u][p].phase_step,
                want_valid,
                want_step
            );
        end
      end
    end
  endtask

  function automatic real pow2(int e);
    real v;
    v = 1.0;
    for (int i = 0; i < (e < 0 ? -e : e); i++) v = (e < 0) ? v / 2.0 : v * 2.0;
    return v;
  endfunction

  task automatic f24(longint value, output longint m, output int e);
    int b;
    b = bitlen(value);
    if (b <= 24) begin
      m = value;
      e = 0;
    end else begin
      e = b - 24;
      m = rnd(value, e);
      if (m == (64'sd1 <<< 24)) begin
        m = 64'sd1 <<< 23;
        e++;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Drivers and checker
  // --------------------------------------------------------------------------
  int valid_pct;
  int ready_pct;
  int checked;
  int dropped;

  // Drive at the falling edge, so that ready is settled when it is sampled
  task automatic send_re();
    foreach (re_q[i]) begin
      @(negedge clk);
      while (urand(
          0, 99
      ) >= valid_pct) begin
        stats_re_valid = 1'b0;
        @(negedge clk);
      end
      stats_re_valid = 1'b1;
      stats_re = re_q[i];
      #1;
      while (!stats_re_ready) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
    end
    @(negedge clk);
    stats_re_valid = 1'b0;
  endtask

  // Send two estimates of a stream in one beat where they share a PRB and the
  // first is at an even subcarrier, in about half of those cases
  task automatic send_ce();
    for (int i = 0; i < ce_q.size(); i++) begin
      @(negedge clk);
      while (urand(
          0, 99
      ) >= valid_pct) begin
        chan_est_valid = 1'b0;
        @(negedge clk);
      end
      chan_est_valid = 1'b1;
      chan_est = '0;
      chan_est.est[0] = ce_q[i];
      if (i + 1 < ce_q.size() && ce_q[i].sc[0] == 1'b0 && !ce_q[i].last
          && ce_q[i+1].user == ce_q[i].user && ce_q[i+1].port == ce_q[i].port
          && ce_q[i+1].sc == ce_q[i].sc + 1 && urand(
              0, 1
          ) == 1) begin
        chan_est.two = 1'b1;
        chan_est.est[1] = ce_q[i+1];
        i++;
      end
      #1;
      while (!chan_est_ready) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
    end
    @(negedge clk);
    chan_est_valid = 1'b0;
  endtask

  always @(posedge clk) seg_rec_ready <= urand(0, 99) < ready_pct;

  // Doppler model: eight-bit means of the previous pilot symbol per context and segment
  // Block floating-point sum of the Doppler page
  typedef struct {
    bit     used;
    longint re;
    longint im;
    int     scale;
  } bfp_t;

  bit   dop_stored  [  NUM_CTX] [256];
  int   dop_epoch   [  NUM_CTX] [256];
  int   dop_pidx    [  NUM_CTX] [256];
  bit   dop_usable  [  NUM_CTX] [256] [MAX_LAYERS];
  int   dop_mant    [  NUM_CTX] [256] [MAX_LAYERS] [MAX_ANT][2];
  int   dop_scale   [  NUM_CTX] [256];
  bfp_t dop_dc      [MAX_USERS];
  bfp_t dop_d0      [MAX_USERS];
  bfp_t dop_d1      [MAX_USERS];
  int   dop_exp     [        $];
  int   dop_checked;
  int   dop_errors;
  int   dop_nonzero;

  function automatic int round10(int value);
    int r;
    r = int'(rnd(value, 6));
    return (r > 511) ? 511 : r;
  endfunction

  function automatic longint shift_down(longint value, int shift);
    if (shift > 63) return 0;
    return rnd(value, shift);
  endfunction

  function automatic bfp_t bfp_add(bfp_t sum, longint re, longint im, int scale);
    bfp_t next;
    next.used = 1;
    if (!sum.used) begin
      next.re = re;
      next.im = im;
      next.scale = scale;
    end else if (sum.scale <= scale) begin
      next.re = shift_down(sum.re, scale - sum.scale) + re;
      next.im = shift_down(sum.im, scale - sum.scale) + im;
      next.scale = scale;
    end else begin
      next.re = sum.re + shift_down(re, sum.scale - scale);
      next.im = sum.im + shift_down(im, sum.scale - scale);
      next.scale = sum.scale;
    end
    return next;
  endfunction

  function automatic bfp_t bfp_empty();
    bfp_t empty;
    empty.used = 0;
    empty.re = 0;
    empty.im = 0;
    empty.scale = 0;
    return empty;
  endfunction

  task automatic doppler_model(seg_rec_t e);
    int c, g, m[MAX_LAYERS][MAX_ANT][2];
    bit usable[MAX_LAYERS];
    bit previous;
    longint layer_dc_re[MAX_USERS];
    longint layer_dc_im[MAX_USERS];
    longint layer_d0[MAX_USERS];
    longint layer_d1[MAX_USERS];
    bit layer_used[MAX_USERS];
    int layer_xc, layer_x0, layer_x1;
    for (int u = 0; u < MAX_USERS; u++) begin
      layer_dc_re[u] = 0;
      layer_dc_im[u] = 0;
      layer_d0[u] = 0;
      layer_d1[u] = 0;
      layer_used[u] = 0;
    end
    c = int'(e.ctx);
    g = int'(e.seg);
    previous = dop_stored[c][g] && e.pidx != 0 && dop_epoch[c][g] == int'(ctx_cfg[c].epoch)
             && dop_pidx[c][g] == int'(e.pidx) - 1;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      usable[l] = e.entry.layer_valid[l] && !e.layer_fault[l];
      for (int a = 0; a < MAX_ANT; a++) begin
        m[l][a][0] = round10(int'($signed(e.h_mean[l][a].re)));
        m[l][a][1] = round10(int'($signed(e.h_mean[l][a].im)));
      end
      if (previous && usable[l] && dop_usable[c][g][l]) begin
        int u, xn, xo;
        longint dc_re, dc_im, d0, d1;
        u = int'(e.entry.layer_user[l]);
        xn = int'($signed(e.h_exp)) + 6;
        xo = dop_scale[c][g];
        dc_re = 0;
        dc_im = 0;
        d0 = 0;
        d1 = 0;
        for (int a = 0; a < NA; a++) begin
          longint nr, ni, orr, oi;
          nr  = m[l][a][0];
          ni  = m[l][a][1];
          orr = dop_mant[c][g][l][a][0];
          oi  = dop_mant[c][g][l][a][1];
          dc_re += nr * orr + ni * oi;
          dc_im += ni * orr - nr * oi;
          d0 += orr * orr + oi * oi;
          d1 += nr * nr + ni * ni;
        end
        layer_dc_re[u] += dc_re;
        layer_dc_im[u] += dc_im;
        layer_d0[u] += d0;
        layer_d1[u] += d1;
        layer_used[u] = 1;
        layer_xc = xn + xo;
        layer_x0 = 2 * xo;
        layer_x1 = 2 * xn;
      end
    end
    // The layers of a user in one record share the record's exponents
    for (int u = 0; u < MAX_USERS; u++) begin
      if (layer_used[u]) begin
        dop_dc[u] = bfp_add(dop_dc[u], layer_dc_re[u], layer_dc_im[u], layer_xc);
        dop_d0[u] = bfp_add(dop_d0[u], layer_d0[u], 0, layer_x0);
        dop_d1[u] = bfp_add(dop_d1[u], layer_d1[u], 0, layer_x1);
      end
    end
    dop_scale[c][g]  = int'($signed(e.h_exp)) + 6;
    dop_stored[c][g] = 1;
    dop_epoch[c][g]  = int'(ctx_cfg[c].epoch);
    dop_pidx[c][g]   = int'(e.pidx);
    dop_usable[c][g] = usable;
    dop_mant[c][g]   = m;
    if (e.last) begin
      for (int u = 0; u < MAX_USERS; u++) begin
        int rho;
        int rho_valid;
        rho = 0;
        rho_valid = 0;
        if ((dop_dc[u].re != 0 || dop_dc[u].im != 0) && dop_d0[u].re > 0 && dop_d1[u].re > 0) begin
          longint ev, v, i, f, value;
          rho_valid = 1;
          ev = 2 * log_value(vector_mag(dop_dc[u].re, dop_dc[u].im)) - log_value(dop_d0[u].re) -
              log_value(dop_d1[u].re) +
              256 * (2 * dop_dc[u].scale - dop_d0[u].scale - dop_d1[u].scale);
          v = ev >>> 1;
          if (v > 0) rho = 32767;
          else begin
            i = -(v >>> 8);
            f = (v & 255) >> 2;
            value = rnd(exp_table(int'(f)), int'(i));
            rho = int'(value > 32767 ? 32767 : value);
          end
        end
        dop_exp.push_back(
            (int'(e.ctx) << 24) | (u << 20) | (int'(e.pidx) << 17) | (rho_valid << 16) | rho);
        dop_dc[u] = bfp_empty();
        dop_d0[u] = bfp_empty();
        dop_d1[u] = bfp_empty();
      end
    end
  endtask

  task automatic doppler_reset(int c);
    for (int g = 0; g < 256; g++) dop_stored[c][g] = 0;
    for (int u = 0; u < MAX_USERS; u++) begin
      dop_dc[u] = bfp_empty();
      dop_d0[u] = bfp_empty();
      dop_d1[u] = bfp_empty();
    end
    dop_exp.delete();
  endtask

  always @(posedge clk) begin
    if (rst_n && doppler_valid) begin
      int seen;
      seen = (int'(doppler.ctx) << 24) | (int'(doppler.user) << 20) | (int'(doppler.pidx) << 17)
           | (int'(doppler.rho_valid) << 16) | int'(doppler.rho);
      if (dop_exp.size() == 0) begin
        $display("ERROR: unexpected Doppler output %h", seen);
        dop_errors++;
      end else begin
        int want;
        want = dop_exp.pop_front();
        if (seen != want) begin
          if (dop_errors < 20) $display("ERROR: Doppler output %h, expected %h", seen, want);
          dop_errors++;
        end
        if ((want & 16'hFFFF) != 0) dop_nonzero++;
        dop_checked++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && seg_rec_valid && seg_rec_ready) begin
      seg_rec_t e;
      if (exp_q.size() == 0) begin
        $display("ERROR: unexpected record seg %0d", seg_rec.seg);
        errors++;
      end else begin
        e = exp_q.pop_front();
        doppler_model(e);
        if (seg_rec !== e) begin
          errors++;
          if (errors < 8) begin
            $display("ERROR: record seg %0d ctx %0d pidx %0d mismatch", e.seg, e.ctx, e.pidx);
            $display("  seen seg %0d h_exp %0d/%0d noise %0d,%0d / %0d,%0d last %0d/%0d",
                     seg_rec.seg, seg_rec.h_exp, e.h_exp, seg_rec.noise_mant, seg_rec.noise_exp,
                     e.noise_mant, e.noise_exp, seg_rec.last, e.last);
            $display("  h00 %0d,%0d / %0d,%0d fault %b/%b phase %0d/%0d", int'($signed
                     (seg_rec.h_mean[0][0].re)), int'($signed(seg_rec.h_mean[0][0].im)),
                     int'($signed(e.h_mean[0][0].re)), int'($signed(e.h_mean[0][0].im)),
                     seg_rec.layer_fault, e.layer_fault, int'($signed(seg_rec.phase_step[0])),
                     int'($signed(e.phase_step[0])));
          end
        end
        checked++;
      end
    end
  end

  task automatic run_pass(int c, int pidx, int sym, bit first_pass, int absent_user);
    estimation(c, pidx, sym, first_pass, absent_user);
    fork
      send_re();
      send_ce();
    join
  endtask

  task automatic wait_drain();
    int n;
    n = 0;
    while ((exp_q.size() != 0 || busy != '0) && n < 40000) begin
      @(posedge clk);
      n++;
    end
    if (exp_q.size() != 0) begin
      $display("ERROR: %0d records never came", exp_q.size());
      errors++;
      exp_q.delete();
    end
  endtask

  // One measurement pass of one user with a chosen size, comb, noise and channel
  task automatic range_case(string name, int prbs, int comb_shift, bit multi, real snr_db,
                            real tap_gain, int tap_delay, meas_state_e want_snr,
                            meas_state_e want_ds, real tolerance_db);
    int        c;
    real       snr_true;
    real       got_snr;
    est_meas_t got;
    c = range_checked % 2;
    num_users = 1;
    users[0].prb_start = 0;
    users[0].prb_count = prbs;
    users[0].layers = multi ? 2 : 1;
    users[0].comb_log2 = comb_shift;
    users[0].offset = 0;
    users[0].multi = multi;
    epoch_count[c]++;
    ctx_cfg[c] = '0;
    ctx_cfg[c].valid = 1'b1;
    ctx_cfg[c].loaded = 1'b1;
    ctx_cfg[c].epoch = epoch_t'(epoch_count[c]);
    ctx_cfg[c].pilot_mask = 14'b1;
    ctx_cfg[c].users[0].valid = 1'b1;
    ctx_cfg[c].users[0].prb_start = '0;
    ctx_cfg[c].users[0].prb_count = prb_t'(prbs);
    ctx_cfg[c].users[0].sym_last = 4'd13;
    ctx_cfg[c].users[0].layers = 3'(users[0].layers);
    ctx_cfg[c].users[0].comb = comb_e'(comb_shift - 1);
    ctx_cfg[c].users[0].group_multi = multi;
    for (int p = 0; p < MAX_PORTS; p++) phase_true[0][p] = urand(-800, 800);
    repeat (3) @(posedge clk);
    // Uniform noise of amplitude A has variance A^2 / 3 a component. A tap of
    // gain 4/3 at a quarter turn a spacing cancels the lag-2S correlation.
    chan_amp = (snr_db < 0.0) ? 4000.0 : 12000.0;
    range_tap_gain = tap_gain;
    range_tap_delay = tap_delay;
    range_noise = (snr_db > 90.0) ? 0 :
        $rtoi($sqrt(1.5 * chan_amp * chan_amp * $pow(10.0, -snr_db / 10.0)) + 0.5);
    snr_true = 10.0 * $log10(chan_amp * chan_amp * (1.0 + 0.5625 * tap_gain * tap_gain)
                             / (range_noise == 0 ? 1.0e-9 : 2.0 * range_noise * range_noise / 3.0));
    // Despread estimates of a multi-port group carry the noise of four REs
    if (multi) snr_true -= 10.0 * $log10(4.0);
    measure(c, 0, 1);
    got = est_meas[c][0];
    got_snr = real'(int'(got.snr)) / 16.0;
    if (got.snr_state != want_snr || got.ds_state != want_ds) begin
      $display("ERROR: %s: states %0d and %0d, expected %0d and %0d", name, got.snr_state,
               got.ds_state, want_snr, want_ds);
      errors++;
    end else if (want_snr == MEAS_VALID && real_abs(got_snr - snr_true) > tolerance_db) begin
      $display("ERROR: %s: SNR %0.2f dB against %0.2f dB, tolerance %0.1f dB", name, got_snr,
               snr_true, tolerance_db);
      errors++;
    end
    $display(
        "range %s: %0d PRB, comb %0d, multi %0d, true %0.2f dB, SNR %0.2f dB state %0d, delay spread %0d state %0d",
        name, prbs, 1 << comb_shift, multi, snr_true, got_snr, got.snr_state, got.delay_spread,
        got.ds_state);
    range_checked++;
  endtask

  // Measurement ranges of the stats page, then the end of the run
  task automatic run_ranges();
    range_mode = 1;
    range_checked = 0;
    range_case("one_prb_30db", 1, 1, 0, 30.0, 0.0, 0, MEAS_VALID, MEAS_VALID, 6.0);
    range_case("one_prb_m5db", 1, 1, 0, -5.0, 0.0, 0, MEAS_VALID, MEAS_VALID, 6.0);
    range_case("two_prb_30db", 2, 1, 0, 30.0, 0.0, 0, MEAS_VALID, MEAS_VALID, 4.0);
    range_case("two_prb_m5db", 2, 1, 0, -5.0, 0.0, 0, MEAS_VALID, MEAS_VALID, 4.0);
    range_case("two_prb_comb8", 2, 3, 0, 20.0, 0.0, 0, MEAS_VALID, MEAS_VALID, 8.0);
    range_case("one_prb_comb8", 1, 3, 0, 20.0, 0.0, 0, MEAS_NONE, MEAS_NONE, 0.0);
    range_case("full_30db", 273, 1, 0, 30.0, 0.0, 0, MEAS_VALID, MEAS_VALID, 1.0);
    range_case("full_m5db", 273, 1, 0, -5.0, 0.0, 0, MEAS_VALID, MEAS_VALID, 1.0);
    range_case("full_comb8_30db", 273, 3, 0, 30.0, 0.0, 0, MEAS_VALID, MEAS_VALID, 1.0);
    range_case("full_multi_10db", 273, 1, 1, 10.0, 0.0, 0, MEAS_VALID, MEAS_VALID, 1.0);
    range_case("full_tap_20db", 273, 1, 0, 20.0, 0.6, 30, MEAS_VALID, MEAS_VALID, 3.0);
    range_case("zero_noise", 8, 1, 0, 100.0, 0.0, 0, MEAS_HIGH, MEAS_VALID, 0.0);
    range_case("wide_spread", 64, 2, 0, 30.0, 1.3333, 256, MEAS_VALID, MEAS_HIGH, 40.0);
    range_mode = 0;
    $display("checked %0d directed measurement cases", range_checked);
    if (errors == 0 && range_checked == 13) $display("PASS tb_stats");
    else $display("FAIL tb_stats (%0d errors)", errors);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    errors = 0;
    checked = 0;
    quality_compared = 0;
    spread_compared = 0;
    meas_checked = 0;
    dop_checked = 0;
    dop_errors = 0;
    dop_nonzero = 0;
    for (int c = 0; c < NUM_CTX; c++) doppler_reset(c);
    snr_err_sum = 0.0;
    snr_err_max = 0.0;
    spread_err_sum = 0.0;
    spread_err_max = 0.0;
    noise_ratio_sum = 0.0;
    cov_checked = 0;
    quiet = 0;
    quiet_records = 0;
    cov_worst = 0.0;
    noise_ratio_count = 0;
    physical = 0;
    rst_n = 1'b0;
    ctx_cfg = '0;
    ctx_flush = '0;
    meas_est_valid = 1'b0;
    meas_est = '0;
    sym_event_valid = 1'b0;
    sym_event = '0;
    stats_re_valid = 1'b0;
    stats_re = '0;
    chan_est_valid = 1'b0;
    chan_est = '0;
    valid_pct = 100;
    ready_pct = 100;
    leak = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    range_mode = 0;
    if ($test$plusargs("meas_range")) run_ranges();

    if ($test$plusargs("leak")) begin
      int worst;
      $display("Four ports of one user on comb 2 at 1 us, noiseless, despread with the ramp on");
      leak = 1;
      make_scenario(0);
      measure(0, 0, 1);
      run_pass(0, 0, pilot_syms[0], 1, -1);
      wait_drain();
      worst = 0;
      for (int p = 0; p < 4; p++) begin
        int step;
        step = int'($signed(port_timing[0][0][p].phase_step));
        $display("port %0d: phase step %0d, valid %b, true 1966", p, step,
                 port_timing[0][0][p].valid);
        if (step - 1966 > worst) worst = step - 1966;
        if (1966 - step > worst) worst = 1966 - step;
        if (!port_timing[0][0][p].valid) errors++;
      end
      if (worst > 1) begin
        $display("ERROR: phase step off by %0d units", worst);
        errors++;
      end
      $display("checked %0d records", checked);
      if (checked == 0) errors++;
      if (errors == 0) $display("PASS tb_stats");
      else $display("FAIL tb_stats (%0d errors)", errors);
      $finish;
    end
    for (int slot = 0; slot < 12; slot++) begin
      int c;
      int absent;
      c = slot % 2;
      valid_pct = (slot < 2) ? 100 : urand(30, 100);
      ready_pct = (slot < 2) ? 100 : urand(20, 100);
      physical = slot % 4 == 1;
      quiet = slot == 2;
      noise_amp = urand(300, 2000);
      make_scenario(c);
      $display("Slot %0d: ctx %0d, %0d users, %0d segments", slot, c, num_users, num_seg);
      measure(c, 0, 1);
      run_pass(c, 0, pilot_syms[0], 1, -1);
      // Later pilot symbols are measured but keep the first ramp
      for (int u = 0; u < num_users; u++) for (int p = 0; p < 4; p++) phase_true[u][p] += 90;
      measure(c, 1, 0);
      absent = (slot % 3 == 2) ? urand(0, num_users - 1) : -1;
      run_pass(c, 1, pilot_syms[1], 0, absent);
      wait_drain();
    end
    physical = 0;
    quiet = 0;
    if (quiet_records == 0) begin
      $display("ERROR: no record of a noiseless segment");
      errors++;
    end

    // Noise of received samples that keep their ports' ramps
    if (noise_ratio_count == 0) begin
      $display("ERROR: no noise measurement with timing offsets");
      errors++;
    end else begin
      real ratio;
      ratio = noise_ratio_sum / noise_ratio_count;
      $display("noise with timing offsets: %0d records, measured over true %0.3f",
               noise_ratio_count, ratio);
      if (ratio < 0.85 || ratio > 1.18) begin
        $display("ERROR: noise estimate off by more than the bound (0.85 to 1.18)");
        errors++;
      end
    end

    // One context reused by slots of one pilot symbol, so consecutive passes
    // carry the same tags
    for (int slot = 0; slot < 3; slot++) begin
      valid_pct = urand(50, 100);
      ready_pct = urand(50, 100);
      make_scenario(0);
      $display("Reused context, slot %0d: %0d users, %0d segments", slot, num_users, num_seg);
      measure(0, 0, 1);
      drop_one = slot == 2;
      run_pass(0, 0, pilot_syms[0], 1, -1);
      wait_drain();
      drop_one = 0;
    end

    // The last segment of a pass without any estimate, finished by the time-out
    begin
      time started;
      valid_pct = 100;
      ready_pct = 100;
      make_scenario(0);
      $display("Lost tail: %0d users, %0d segments", num_users, num_seg);
      measure(0, 0, 1);
      drop_tail = 1;
      started   = $time;
      run_pass(0, 0, pilot_syms[0], 1, -1);
      wait_drain();
      drop_tail = 0;
      $display("Lost tail: records done %0d cycles after the pass started", ($time - started) / 10);
    end

    $display("%0t Flush in mid-pass", $time);
    make_scenario(0);
    measure(0, 0, 1);
    estimation(0, 0, pilot_syms[0], 1, -1);
    fork
      send_re();
      send_ce();
    join_none
    repeat (urand(20, 200)) @(negedge clk);
    disable fork;
    // Valid falls in the flush cycle, as the senders drop the context too
    stats_re_valid = 1'b0;
    chan_est_valid = 1'b0;
    ctx_flush[0]   = 1'b1;
    @(negedge clk);
    ctx_flush[0] = 1'b0;
    exp_q.delete();
    doppler_reset(0);
    repeat (80) @(posedge clk);
    if (est_meas[0] != '0) begin
      $display("ERROR: est_meas of a flushed context not cleared");
      errors++;
    end
    if (busy != '0) begin
      $display("ERROR: busy after a flush");
      errors++;
    end
    // The other context then runs normally
    make_scenario(1);
    measure(1, 0, 1);
    run_pass(1, 0, pilot_syms[0], 1, -1);
    wait_drain();

    // Flush the context in the cycle that builds a record while the record
    // before it is still held
    $display("%0t Flush while a record is built", $time);
    begin
      bit hit;
      hit = 0;
      for (int attempt = 0; attempt < 8 && !hit; attempt++) begin
        make_scenario(0);
        measure(0, 0, 1);
        estimation(0, 0, pilot_syms[0], 1, -1);
        fork
          send_re();
          send_ce();
        join_none
        for (int n = 0; n < 40000 && !hit && (exp_q.size() != 0 || busy != '0); n++) begin
          @(negedge clk);
          // State 2 is F_BUILD of tce_stats_finish
          hit = (4'(u_dut.u_finish.state_q) == 4'd2) && u_dut.u_finish.pend_valid_q;
        end
        disable fork;
        stats_re_valid = 1'b0;
        chan_est_valid = 1'b0;
        ctx_flush[0]   = 1'b1;
        @(negedge clk);
        ctx_flush[0] = 1'b0;
        exp_q.delete();
        doppler_reset(0);
        repeat (80) @(posedge clk);
        if (busy != '0) begin
          $display("ERROR: busy %b after a flush in the record build (attempt %0d)", busy, attempt);
          errors++;
          rst_n = 1'b0;
          repeat (2) @(posedge clk);
          rst_n = 1'b1;
        end
      end
      if (!hit) begin
        $display("ERROR: no record was built with the one before it held");
        errors++;
      end
    end

    // A job whose first estimation pass never runs, on a context whose slot
    // sums still hold the last job's, must start its sums afresh
    $display("%0t First pilot symbol lost", $time);
    for (int slot = 0; slot < 2; slot++) begin
      valid_pct = 100;
      ready_pct = 100;
      make_scenario(1);
      $display("Lost first pilot, slot %0d: %0d users, %0d segments", slot, num_users, num_seg);
      if (slot == 0) begin
        measure(1, 0, 1);
        run_pass(1, 0, pilot_syms[0], 1, -1);
      end else begin
        measure(1, 0, 1);
        measure(1, 1, 0);
        run_pass(1, 1, pilot_syms[1], 1, -1);
      end
      wait_drain();
    end

    $display("%0t Reset in mid-traffic", $time);
    make_scenario(0);
    measure(0, 0, 1);
    estimation(0, 0, pilot_syms[0], 1, -1);
    fork
      send_re();
      send_ce();
    join_none
    repeat (urand(50, 300)) @(negedge clk);
    disable fork;
    rst_n = 1'b0;
    stats_re_valid = 1'b0;
    chan_est_valid = 1'b0;
    #1;
    exp_q.delete();
    doppler_reset(0);
    doppler_reset(1);
    repeat (3) @(posedge clk);
    // A measurement beat in the first cycle after reset
    make_scenario(1);
    rst_n <= 1'b1;
    measure(1, 0, 1);
    run_pass(1, 0, pilot_syms[0], 1, -1);
    wait_drain();

    $display("checked %0d records, %0d covariances against double precision (worst R(0,0) %0.2e)",
             checked, cov_checked, cov_worst);
    if (CFG.en_irc && cov_checked < 50) begin
      $display("ERROR: too few covariances checked");
      errors++;
    end
    if (checked < 50) begin
      $display("ERROR: too few records checked");
      errors++;
    end
    $display("checked %0d user measurements against the model", meas_checked);
    $display("checked %0d Doppler outputs, %0d of them nonzero", dop_checked, dop_nonzero);
    errors += dop_errors;
    if (dop_exp.size() != 0) begin
      $display("ERROR: %0d Doppler outputs never came", dop_exp.size());
      errors++;
    end
    if (dop_nonzero < 10) begin
      $display("ERROR: too few Doppler outputs checked");
      errors++;
    end
    if (quality_compared > 0)
      $display(
          "snr against double precision, %0d streams from -5 to 30 dB: mean %0.3f dB, largest %0.3f dB",
          quality_compared,
          snr_err_sum / quality_compared,
          snr_err_max
      );
    if (spread_compared > 0)
      $display(
          "delay spread against double precision, %0d streams: mean %0.3f, largest %0.3f units",
          spread_compared,
          spread_err_sum / spread_compared,
          spread_err_max
      );
    if (meas_checked < 50 || quality_compared < 20 || spread_compared < 10) begin
      $display("ERROR: too few measurements checked");
      errors++;
    end
    if (errors == 0) $display("PASS tb_stats");
    else $display("FAIL tb_stats (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $display("FAIL tb_stats (watchdog)");
    $finish;
  end

endmodule
