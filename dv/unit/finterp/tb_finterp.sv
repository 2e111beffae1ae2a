// Frequency interpolation testbench

// The model computes in int and longint and passes small values as int
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module tb_finterp;
  import tce_pkg::*;

  localparam int unsigned PASSES = 400;
  localparam longint WATCHDOG_CYCLES = 2000000;
  localparam int unsigned GAP_ROUNDS = 300;
  localparam int unsigned HAZARD_ROUNDS = 150;

  logic                          clk;
  logic                          rst_n;
  ctx_cfg_t        [NUM_CTX-1:0] ctx_cfg;
  logic            [NUM_CTX-1:0] ctx_flush;
  logic                          ls_est_valid;
  logic                          ls_est_ready;
  ls_est_t                       ls_est;
  logic                          chan_est_valid;
  logic                          chan_est_ready;
  chan_est_t                     chan_est;
  logic                          sat_event;
  logic            [NUM_CTX-1:0] busy;
  est_meas_tab_t                 est_meas;
  tce_ctrl_t                     ctrl;
  est_choice_tab_t               est_choice;
  bank_status_t                  bank_status;
  logic                          bank_req_valid;
  logic                          bank_req_ready;
  dma_req_t                      bank_req;
  logic                          bank_rsp_valid;
  logic                          bank_rsp_ready;
  dma_rd_rsp_t                   bank_rsp;
  logic                          rec_valid;
  logic                          rec_ready;
  rec_event_t                    rec_event;

  initial clk = 1'b0;
  always #5 clk = !clk;

  tce_finterp #(
      .CFG(TCE_CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_cfg       (ctx_cfg),
      .ctx_flush     (ctx_flush),
      .ls_est_valid  (ls_est_valid),
      .ls_est_ready  (ls_est_ready),
      .ls_est        (ls_est),
      .chan_est_valid(chan_est_valid),
      .chan_est_ready(chan_est_ready),
      .chan_est      (chan_est),
      .est_meas      (est_meas),
      .ctrl          (ctrl),
      .est_choice    (est_choice),
      .bank_status   (bank_status),
      .bank_req_valid(bank_req_valid),
      .bank_req_ready(bank_req_ready),
      .bank_req      (bank_req),
      .bank_rsp_valid(bank_rsp_valid),
      .bank_rsp_ready(bank_rsp_ready),
      .bank_rsp      (bank_rsp),
      .rec_valid     (rec_valid),
      .rec_ready     (rec_ready),
      .rec_event     (rec_event),
      .sat_event     (sat_event),
      .busy          (busy)
  );

  // --------------------------------------------------------------------------
  // Reference model, written from the design page
  // --------------------------------------------------------------------------
  typedef struct {
    chan_est_t est;
    bit        sat;
  } expect_t;

  expect_t expected          [int] [$];
  ls_est_t collected         [int] [$];
  expect_t received          [int] [$];
  int      collected_mode    [int];
  int      expected_count;
  int      average_percent;
  int      adaptive_percent;
  int      errors;
  int      outputs_seen;
  int      sat_seen;
  int      flushes;
  int      resets;
  int      accepted_count;
  int      input_pass_count;
  bit      input_pass_seen;
  ctx_t    input_ctx;
  pidx_t   input_pidx;
  int      pass_number       [int];
  int      order_cases;
  bit      order_check;
  int      order_last_sent;
  int      order_holds;
  int      order_lmmse_older;
  int      stream_pass       [int];
  int      lmmse_meetings;
  int      lmmse_gaps;

  function automatic int recip(int n);
    return (2 * 65536 + n) / (2 * n);
  endfunction

  function automatic int saturate(longint value, ref bit sat);
    if (value > 32767) begin
      sat = 1;
      return 32767;
    end
    if (value < -32768) begin
      sat = 1;
      return -32768;
    end
    return int'(value);
  endfunction

  function automatic int interp_part(int h0, int h1, int sc, int p0, int span, bit hold,
                                     ref bit sat);
    longint t;
    longint f;
    longint d;
    longint r;
    t = hold ? 0 : sc - p0;
    f = t * recip(hold ? 1 : span);
    d = hold ? 0 : h1 - h0;
    r = (d * f + 32768) >>> 16;
    return saturate(h0 + r, sat);
  endfunction

  function automatic int key_of(ctx_t ctx, user_t user, port_t port);
    return (int'(ctx) << 8) | (int'(user) << 2) | int'(port);
  endfunction

  // Bundle mean of one component, from the averaging rule of the design page
  function automatic int bundle_mean(longint sum, int count);
    longint recip_value;
    recip_value = 65536 / count;
    return int'((sum * recip_value + 32768) >>> 16);
  endfunction

  // Expected outputs of one whole stream
  function automatic void model_stream(ls_est_t items[$], int mode);
    bit      average;
    int      first_sc;
    int      last_sc;
    int      count;
    cplx16_t h        [$] [MAX_ANT];
    bit      fault    [$];
    int      pos      [$];
    if (mode >= 2) begin
      lmmse_streams++;
      model_lmmse(items, mode - 2);
      return;
    end
    average = (mode == 1);
    first_sc = 12 * int'(ctx_cfg[items[0].ctx].users[items[0].user].prb_start);
    last_sc = first_sc + 12 * int'(ctx_cfg[items[0].ctx].users[items[0].user].prb_count) - 1;
    count = items.size();
    foreach (items[i]) begin
      cplx16_t value[MAX_ANT];
      for (int ant = 0; ant < MAX_ANT; ant++) value[ant] = items[i].h[ant];
      h.push_back(value);
      fault.push_back(items[i].fault);
      pos.push_back(int'(items[i].sc));
    end

    // Replace every estimate by its bundle mean
    if (average) begin
      int i;
      i = 0;
      while (i < count) begin
        int     j;
        longint sum_re    [MAX_ANT];
        longint sum_im    [MAX_ANT];
        bit     any_fault;
        j = i;
        any_fault = 0;
        for (int ant = 0; ant < MAX_ANT; ant++) begin
          sum_re[ant] = 0;
          sum_im[ant] = 0;
        end
        while (j < count && pos[j] / 24 == pos[i] / 24) begin
          for (int ant = 0; ant < MAX_ANT; ant++) begin
            sum_re[ant] += h[j][ant].re;
            sum_im[ant] += h[j][ant].im;
          end
          any_fault |= fault[j];
          j++;
        end
        for (int k = i; k < j; k++) begin
          for (int ant = 0; ant < MAX_ANT; ant++) begin
            h[k][ant].re = 16'(bundle_mean(sum_re[ant], j - i));
            h[k][ant].im = 16'(bundle_mean(sum_im[ant], j - i));
          end
          fault[k] = any_fault;
        end
        i = j;
      end
    end

    // Interpolate between consecutive positions
    for (int sc = first_sc; sc <= last_sc; sc++) begin
      expect_t e;
      int      i0;
      bit      hold;
      int      p0;
      int      span;
      if (count == 1) begin
        i0   = 0;
        hold = 1;
      end else begin
        hold = 0;
        i0   = 0;
        while (i0 + 2 < count && sc >= pos[i0+1]) i0++;
      end
      p0 = pos[i0];
      span = hold ? 1 : pos[i0+1] - pos[i0];
      e.sat = 0;
      e.est.ctx = items[0].ctx;
      e.est.user = items[0].user;
      e.est.port = items[0].port;
      e.est.pidx = items[count-1].pidx;
      e.est.sym = items[count-1].sym;
      e.est.sc = sc_t'(sc);
      e.est.first = (sc == first_sc);
      e.est.last = (sc == last_sc);
      e.est.fault = hold ? fault[0] : (fault[i0] || fault[i0+1]);
      for (int ant = 0; ant < MAX_ANT; ant++) begin
        e.est.h[ant].re = 16'(interp_part(h[i0][ant].re, hold ? h[i0][ant].re : h[i0+1][ant].re, sc,
                                          p0, span, hold, e.sat));
        e.est.h[ant].im = 16'(interp_part(h[i0][ant].im, hold ? h[i0][ant].im : h[i0+1][ant].im, sc,
                                          p0, span, hold, e.sat));
      end
      expected[key_of(items[0].ctx, items[0].user, items[0].port)].push_back(e);
      expected_count++;
    end
  endfunction

  // LMMSE bank image as the block reads it
  logic  [127:0] bank_image      [BANK_IMAGE_BEATS];
  bit            banks_loaded;
  int            lmmse_streams;
  addr_t         bank_base;

  // Image before the last load command, for the streams chosen ahead of it
  logic  [127:0] old_image       [BANK_IMAGE_BEATS];
  bit            old_bank_streams[int];

  function automatic int coefficient(int bank, int comb_code, int k, int column, bit old);
    int row;
    row = 72 * bank + 24 * comb_code + k;
    if (old) return int'($signed(old_image[3*row+column/8][16*(column%8)+:16]));
    return int'($signed(bank_image[3*row+column/8][16*(column%8)+:16]));
  endfunction

  // Per-bundle filter of one whole stream, from the LMMSE rule of the design page
  function automatic void model_lmmse(ls_est_t items[$], int bank);
    user_cfg_t user;
    int        first_sc;
    int        last_sc;
    int        comb;
    int        offset;
    int        taps;
    bit        old;
    user = ctx_cfg[items[0].ctx].users[items[0].user];
    old = old_bank_streams.exists(key_of(items[0].ctx, items[0].user, items[0].port));
    first_sc = 12 * int'(user.prb_start);
    last_sc = first_sc + 12 * int'(user.prb_count) - 1;
    comb = comb_factor(user.comb);
    offset = int'(user.comb_offset);
    taps = 24 / comb;
    for (int bundle = first_sc / 24; bundle <= last_sc / 24; bundle++) begin
      cplx16_t x       [12] [MAX_ANT];
      bit      present [12];
      bit      fault;
      int      lowest;
      int      highest;
      fault   = 0;
      lowest  = -1;
      highest = -1;
      for (int m = 0; m < 12; m++) present[m] = 0;
      foreach (items[i]) begin
        if (int'(items[i].sc) / 24 == bundle) begin
          int m;
          m = (int'(items[i].sc) - 24 * bundle - offset) / comb;
          present[m] = 1;
          for (int ant = 0; ant < MAX_ANT; ant++) x[m][ant] = items[i].h[ant];
          fault |= items[i].fault;
          if (lowest < 0) lowest = m;
          highest = m;
        end
      end
      if (lowest < 0) begin
        $display("  tb error: bundle %0d of an LMMSE stream without an estimate", bundle);
        errors++;
        continue;
      end
      // Fill the missing taps from the nearest present one
      for (int m = 0; m < taps; m++) begin
        if (!present[m]) begin
          int source;
          source = (m < lowest) ? lowest : highest;
          for (int ant = 0; ant < MAX_ANT; ant++) x[m][ant] = x[source][ant];
        end
      end
      for (int k = 0; k < 24; k++) begin
        int      sc;
        expect_t e;
        sc = 24 * bundle + k;
        if (sc < first_sc || sc > last_sc) continue;
        e.sat = 0;
        e.est.ctx = items[0].ctx;
        e.est.user = items[0].user;
        e.est.port = items[0].port;
        e.est.pidx = items[0].pidx;
        e.est.sym = items[0].sym;
        e.est.sc = sc_t'(sc);
        e.est.first = (sc == first_sc);
        e.est.last = (sc == last_sc);
        e.est.fault = fault;
        for (int ant = 0; ant < MAX_ANT; ant++) begin
          longint total_re;
          longint total_im;
          total_re = 0;
          total_im = 0;
          for (int m = 0; m < taps; m++) begin
            longint c;
            c = coefficient(bank, int'(user.comb), k, offset + comb * m, old);
            total_re += c * x[m][ant].re;
            total_im += c * x[m][ant].im;
          end
          e.est.h[ant].re = 16'(saturate((total_re + 8192) >>> 14, e.sat));
          e.est.h[ant].im = 16'(saturate((total_im + 8192) >>> 14, e.sat));
        end
        expected[key_of(items[0].ctx, items[0].user, items[0].port)].push_back(e);
        expected_count++;
      end
    end
  endfunction

  // Model one accepted LS estimate
  function automatic void model_accept(ls_est_t item, int mode);
    int key;
    key = key_of(item.ctx, item.user, item.port);
    if (item.first) begin
      collected[key].delete();
      collected_mode[key] = mode;
    end else if (!collected.exists(key) || collected[key].size() == 0) begin
      $display("  tb error: stream %0h continues without a first position", key);
      errors++;
      return;
    end
    collected[key].push_back(item);
    if (item.last) begin
      model_stream(collected[key], collected_mode[key]);
      collected[key].delete();
      match_stream(key);
    end
  endfunction

  // Count the streams of passes older than the given one that have transfers left
  function automatic int older_streams_left(int pass, bit lmmse_only);
    int count;
    count = 0;
    foreach (expected[key]) begin
      if (expected[key].size() == 0 || !stream_pass.exists(key)) continue;
      if (lmmse_only && !(collected_mode.exists(key) && collected_mode[key] >= 2)) continue;
      if (stream_pass[key] < pass) count++;
    end
    return count;
  endfunction

  // Compare what has arrived of a stream with what the model expects
  function automatic void match_stream(int key);
    if (!expected.exists(key) || !received.exists(key)) return;
    while (expected[key].size() > 0 && received[key].size() > 0) begin
      expect_t e;
      expect_t seen;
      e = expected[key].pop_front();
      seen = received[key].pop_front();
      expected_count--;
      if (seen.est !== e.est || seen.sat !== e.sat) begin
        if (errors < 10) begin
          $display(
              "  [%0t] error: ctx %0d user %0d port %0d sc %0d got %h sat %0d, expected %h sat %0d",
              $time, e.est.ctx, e.est.user, e.est.port, e.est.sc, seen.est, seen.sat, e.est, e.sat);
        end
        errors++;
      end
      if (e.sat) sat_seen++;
    end
  endfunction

  // Choice of one user and pilot symbol, from the selection rule of the design page
  function automatic int log_window(int window);
    int len, f;
    len = 0;
    for (int i = 0; i < 12; i++) if (window & (1 << i)) len = i + 1;
    if (len == 0) return 0;
    f = (len >= 7) ? ((window >> (len - 7)) & 63) : ((window << (7 - len)) & 63);
    return 256 * (len - 1) + int'($floor(256.0 * $ln(1.0 + f / 64.0) / $ln(2.0) + 0.5)) - 2304;
  endfunction

  function automatic int power_sum(int gap);
    int k;
    k = (gap >> 2) > 127 ? 127 : (gap >> 2);
    return int'($floor(16.0 * 10.0 * $log10(1.0 + $pow(10.0, -(4.0 * k + 2.0) / 160.0)) + 0.5));
  endfunction

  function automatic est_choice_t model_choice(user_cfg_t user, est_meas_t meas);
    est_choice_t choice;
    int dc, pc, zc, sc, sb, index, bank, gain_byte, window_fix;
    bit long_delay;
    int noise[4], bias[4], mse[4];
    bit          unmeasured;
    bit          available  [4];
    int          best;
    est_policy_e wish;
    dc = int'(comb_log2(user.comb)) - 1;
    pc = int'(user.group_multi);
    zc = (user.prb_count <= 2) ? 0 : (user.prb_count <= 8) ? 1 : (user.prb_count <= 32) ? 2 : 3;
    if (meas.ds_state == MEAS_NONE) sc = 0;
    else if (meas.ds_state == MEAS_HIGH) sc = 3;
    else begin
      int normalized;
      normalized = int'(meas.delay_spread) << (dc + 1 + 2 * pc);
      sc = (normalized >= 256) ? 3 : (normalized >= 64) ? 2 : (normalized >= 16) ? 1 : 0;
    end
    if (meas.snr_state == MEAS_HIGH) sb = 3;
    else if (meas.snr_state == MEAS_VALID)
      sb = int'($signed(
          meas.snr
      ) >= 0) + int'($signed(
          meas.snr
      ) >= 160) + int'($signed(
          meas.snr
      ) >= 320);
    else sb = 0;

    // Take the delay class of the bank from the delay spread as measured
    long_delay = meas.ds_state == MEAS_HIGH ||
        (meas.ds_state == MEAS_VALID && int'(meas.delay_spread) >= 64);
    bank = 2 * sb + (long_delay ? 1 : 0);

    index = 32 * dc + 16 * pc + 4 * zc + sc;
    gain_byte = int'(ctrl.est_lmmse_gain[(3*bank+dc)/4][8*((3*bank+dc)%4)+:8]);
    window_fix = (ctrl.fsmooth_window == 0) ? 0 :
        int'(rnd_model(longint'(log_window(int'(ctrl.fsmooth_window))) * 48, 8));
    noise[0] = int'(tce_est_rule_pkg::GAIN_LINEAR[dc][pc][zc]) - int'($signed(meas.snr));
    noise[1] = int'(tce_est_rule_pkg::GAIN_AVERAGING[dc][pc][zc]) - int'($signed(meas.snr));
    noise[2] = int'(tce_est_rule_pkg::GAIN_DFT[dc]) + window_fix - int'($signed(meas.snr));
    noise[3] = -4 * gain_byte - int'($signed(meas.snr));
    for (int e = 0; e < 4; e++) begin
      bias[e] = -4 * int'(ctrl.est_bias[index][8*e+:8]);
      if (meas.snr_state == MEAS_HIGH) mse[e] = bias[e];
      else begin
        int larger, gap;
        larger = (noise[e] > bias[e]) ? noise[e] : bias[e];
        gap = (noise[e] > bias[e]) ? noise[e] - bias[e] : bias[e] - noise[e];
        mse[e] = larger + power_sum(gap);
      end
    end
    available[0] = 1;
    available[1] = 1;
    available[2] = 0;
    available[3] = TCE_CFG.en_lmmse && !user.group_multi && banks_loaded;
    best = 0;
    for (int e = 1; e < 4; e++) if (available[e] && mse[e] < mse[best]) best = e;
    unmeasured = meas.snr_state == MEAS_NONE || meas.snr_state == MEAS_LOW
        || meas.ds_state == MEAS_NONE;
    choice = '0;
    choice.valid = 1;
    choice.bank = 3'(bank);
    choice.spread_class = 2'(sc);
    choice.snr_band = 2'(sb);
    if (user.est_policy != EST_ADAPTIVE) wish = user.est_policy;
    else if (unmeasured)
      wish = (ctrl.est_default >= EST_LINEAR && ctrl.est_default <= EST_LMMSE) ? ctrl.est_default
          : EST_LINEAR;
    else wish = est_policy_e'(best + 1);
    choice.est = EST_LINEAR;
    if (wish == EST_DFT) choice.reason = EST_WHY_NO_DFT;
    else if (wish == EST_LMMSE && !TCE_CFG.en_lmmse) choice.reason = EST_WHY_NO_LMMSE;
    else if (wish == EST_LMMSE && user.group_multi) choice.reason = EST_WHY_DESPREAD;
    else if (wish == EST_LMMSE && !banks_loaded) choice.reason = EST_WHY_NO_BANK;
    else begin
      choice.est = wish;
      if (user.est_policy != EST_ADAPTIVE) choice.reason = EST_WHY_FORCED;
      else if (unmeasured) choice.reason = EST_WHY_UNMEASURED;
      else choice.reason = EST_WHY_PREDICTED;
    end
    return choice;
  endfunction

  function automatic longint rnd_model(longint value, int shift);
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  // Random measurement, mostly valid, with each state of the stats page
  function automatic est_meas_t random_meas(int pidx);
    est_meas_t meas;
    int        pick;
    meas = '0;
    meas.valid = 1'b1;
    meas.pidx = pidx_t'(pidx);
    pick = $urandom_range(0, 9);
    meas.snr_state = (pick == 0) ? MEAS_NONE : (pick == 1) ? MEAS_LOW : (pick == 2) ? MEAS_HIGH
        : MEAS_VALID;
    meas.snr = SNR_W'($urandom_range(0, 1120) - 320);
    if (meas.snr_state == MEAS_LOW) meas.snr = SNR_LOW_LIMIT;
    if (meas.snr_state == MEAS_HIGH) meas.snr = SNR_HIGH_LIMIT;
    if (meas.snr_state == MEAS_NONE) meas.snr = '0;
    pick = $urandom_range(0, 9);
    meas.ds_state = (pick == 0) ? MEAS_NONE : (pick == 1) ? MEAS_HIGH : MEAS_VALID;
    meas.delay_spread = SPREAD_W'($urandom_range(0, 120));
    if (meas.ds_state == MEAS_NONE) meas.delay_spread = '0;
    return meas;
  endfunction

  // Measurement written by the statistics some cycles after a pass starts
  typedef struct {
    longint    due;
    ctx_t      ctx;
    user_t     user;
    est_meas_t meas;
  } meas_event_t;

  longint      cycle_count;
  meas_event_t meas_events     [$];
  est_choice_t choice_expect   [int];
  int          choices_checked;

  function automatic int choice_key(ctx_t ctx, user_t user, pidx_t pidx);
    return (int'(ctx) << 8) | (int'(user) << 2) | int'(pidx);
  endfunction

  // Estimator of a stream, checking the choice that an adaptive stream waited for
  function automatic int stream_mode(ls_est_t item);
    est_policy_e policy;
    int          key;
    policy = ctx_cfg[item.ctx].users[item.user].est_policy;
    if (policy != EST_ADAPTIVE && policy != EST_LMMSE) return (policy == EST_AVERAGING) ? 1 : 0;
    key = choice_key(item.ctx, item.user, item.pidx);
    if (!choice_expect.exists(key)) begin
      $display("  error: user %0d of ctx %0d taken before its measurement", item.user, item.ctx);
      errors++;
      return 0;
    end
    if (item.first && est_choice[item.ctx][item.user][item.pidx] !== choice_expect[key]) begin
      $display("  error: choice of ctx %0d user %0d pidx %0d is %h, expected %h", item.ctx,
               item.user, item.pidx, est_choice[item.ctx][item.user][item.pidx],
               choice_expect[key]);
      errors++;
    end
    if (item.first) choices_checked++;
    if (choice_expect[key].est == EST_LMMSE) return 2 + int'(choice_expect[key].bank);
    return (choice_expect[key].est == EST_AVERAGING) ? 1 : 0;
  endfunction

  function automatic bit waits_for_choice(ls_est_t item);
    est_policy_e policy;
    policy = ctx_cfg[item.ctx].users[item.user].est_policy;
    return (policy == EST_ADAPTIVE || policy == EST_LMMSE) && !choice_expect.exists(
        choice_key(item.ctx, item.user, item.pidx)
    );
  endfunction

  function automatic void clear_choices(ctx_t ctx);
    meas_event_t keep[$];
    foreach (meas_events[i]) if (meas_events[i].ctx != ctx) keep.push_back(meas_events[i]);
    meas_events = keep;
    foreach (choice_expect[key]) if ((key >> 8) == ctx) choice_expect.delete(key);
    est_meas[ctx] = '0;
  endfunction

  // Apply the measurements that are due
  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      meas_event_t keep[$];
      keep.delete();
      foreach (meas_events[i]) begin
        if (meas_events[i].due <= cycle_count) begin
          meas_event_t ev;
          ev = meas_events[i];
          est_meas[ev.ctx][ev.user] <= ev.meas;
          choice_expect[choice_key(ev.ctx, ev.user, ev.meas.pidx)] =
              model_choice(ctx_cfg[ev.ctx].users[ev.user], ev.meas);
        end else begin
          keep.push_back(meas_events[i]);
        end
      end
      meas_events = keep;
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  ls_est_t send_queue[$];
  bit      in_reset;

  function automatic cplx16_t random_h(int mode, int sc, int a_re, int b_re, int a_im, int b_im);
    cplx16_t h;
    if (mode == 0) begin
      h.re = 16'($urandom_range(0, 65535));
      h.im = 16'($urandom_range(0, 65535));
    end else if (mode == 1) begin
      h.re = 16'(a_re + b_re * sc);
      h.im = 16'(a_im + b_im * sc);
    end else begin
      h.re = ($urandom_range(0, 1) != 0) ? 16'sh7fff : -16'sh8000;
      h.im = 16'($urandom_range(0, 65535));
    end
    return h;
  endfunction

  // Positions of one stream, as tce_ls would place them or at random spacing
  function automatic void make_positions(int first_sc, int last_sc, int forced_comb,
                                         int forced_offset, ref int pos[$]);
    int style;
    int comb;
    int offset;
    int f;
    int count;
    int last_block;
    int tries;
    pos.delete();
    style = (forced_comb != 0) ? 0 : $urandom_range(0, 3);
    if (style < 2) begin
      comb = (forced_comb != 0) ? forced_comb : 2 << $urandom_range(0, 2);
      offset = (forced_comb != 0) ? forced_offset : $urandom_range(0, comb - 1);
      f = first_sc + ((offset - first_sc) % comb + comb) % comb;
      count = 0;
      for (int sc = f; sc <= last_sc; sc += comb) count++;
      if (style == 0 || count < 4) begin
        for (int k = 0; k < count; k++) pos.push_back(f + k * comb);
      end else begin
        last_block = (count - 1) / 4;
        for (int b = 0; b < last_block; b++) pos.push_back(f + 4 * b * comb + 3 * comb / 2);
        pos.push_back(f + (count - 4) * comb + 3 * comb / 2);
      end
    end else if (style == 2) begin
      pos.push_back($urandom_range(first_sc, last_sc));
    end else begin
      for (tries = 0; tries < 50; tries++) begin
        int p;
        pos.delete();
        p = first_sc + $urandom_range(0, (last_sc - first_sc < 19) ? last_sc - first_sc : 19);
        while (p <= last_sc) begin
          pos.push_back(p);
          p += $urandom_range(1, 32);
          if ($urandom_range(0, 40) == 0) break;
        end
        if ((last_sc - pos[pos.size()-1] <= 19)
            && (pos.size() < 2 || last_sc - pos[pos.size()-2] <= 63)) begin
          break;
        end
      end
      if (tries == 50) begin
        pos.delete();
        pos.push_back(first_sc);
      end
    end
  endfunction

  // Build one estimation pass of one context
  task automatic build_pass(ctx_t ctx, int pass_index);
    int      num_users;
    int      next_prb;
    ls_est_t streams   [$] [$];
    int      pos       [$];
    int      cursor    [$];
    int      live;
    // A context is reloaded only once the unit has let it go
    forever begin
      bit queued;
      queued = 0;
      foreach (send_queue[i]) if (send_queue[i].ctx == ctx) queued = 1;
      if (!queued && !busy[ctx] && !(ls_est_valid && ls_est.ctx == ctx)) break;
      @(posedge clk);
    end
    num_users = $urandom_range(1, 6);
    next_prb  = $urandom_range(0, 20);
    for (int user = 0; user < MAX_USERS; user++) ctx_cfg[ctx].users[user] = '0;
    ctx_cfg[ctx].valid = 1'b1;
    ctx_cfg[ctx].epoch = ctx_cfg[ctx].epoch + epoch_t'(1);
    est_meas[ctx] = '0;
    begin
      meas_event_t keep[$];
      foreach (meas_events[i]) if (meas_events[i].ctx != ctx) keep.push_back(meas_events[i]);
      meas_events = keep;
    end
    for (int user = 0; user < num_users; user++) begin
      int prb_count;
      int ports;
      int mode;
      int a_re;
      int b_re;
      int a_im;
      int b_im;
      prb_count = ($urandom_range(0, 3) == 0) ? 1 : $urandom_range(1, 12);
      if (next_prb + prb_count > MAX_PRB) break;
      ctx_cfg[ctx].users[user].valid = 1'b1;
      ctx_cfg[ctx].users[user].prb_start = prb_t'(next_prb);
      ctx_cfg[ctx].users[user].prb_count = prb_t'(prb_count);
      if (average_percent > $urandom_range(0, 99)) begin
        ctx_cfg[ctx].users[user].est_policy = EST_AVERAGING;
      end else if (adaptive_percent > $urandom_range(0, 99)) begin
        ctx_cfg[ctx].users[user].est_policy = ($urandom_range(0, 5) == 0) ? EST_LMMSE :
            EST_ADAPTIVE;
      end else begin
        ctx_cfg[ctx].users[user].est_policy = ($urandom_range(0, 5) == 0) ? EST_DFT : EST_LINEAR;
      end
      ctx_cfg[ctx].users[user].comb = comb_e'($urandom_range(0, 2));
      ctx_cfg[ctx].users[user].comb_offset =
          3'($urandom_range(0, comb_factor(ctx_cfg[ctx].users[user].comb) - 1));
      begin
        est_meas_t meas;
        meas = random_meas(pass_index % 4);
        meas_events.push_back('{due: cycle_count + $urandom_range(2, 60), ctx: ctx,
                              user: user_t'(user), meas: meas});
      end
      ports = ($urandom_range(0, 1) == 0) ? 1 : $urandom_range(1, 4);
      ctx_cfg[ctx].users[user].group_multi = (ports > 1);
      for (int port = 0; port < ports; port++) begin
        ls_est_t s[$];
        int first_sc;
        int last_sc;
        first_sc = 12 * next_prb;
        last_sc  = first_sc + 12 * prb_count - 1;
        // A single-port user has one estimate on every pilot RE of its comb
        if (ports == 1) begin
          make_positions(first_sc, last_sc, comb_factor(ctx_cfg[ctx].users[user].comb),
                         int'(ctx_cfg[ctx].users[user].comb_offset), pos);
        end else begin
          make_positions(first_sc, last_sc, 0, 0, pos);
        end
        mode = $urandom_range(0, 5);
        mode = (mode < 3) ? 0 : (mode < 5) ? 1 : 2;
        a_re = $urandom_range(0, 4000) - 2000;
        a_im = $urandom_range(0, 4000) - 2000;
        b_re = $urandom_range(0, 20) - 10;
        b_im = $urandom_range(0, 20) - 10;
        for (int i = 0; i < pos.size(); i++) begin
          ls_est_t item;
          item = '0;
          item.ctx = ctx;
          item.user = user_t'(user);
          item.port = port_t'(port);
          item.pidx = pidx_t'(pass_index % 4);
          item.sym = sym_t'(pass_index % 14);
          item.sc = sc_t'(pos[i]);
          item.first = (i == 0);
          item.last = (i == pos.size() - 1);
          item.fault = ($urandom_range(0, 30) == 0);
          for (int ant = 0; ant < MAX_ANT; ant++) begin
            item.h[ant] = random_h(mode, pos[i], a_re + 100 * ant, b_re, a_im, b_im);
          end
          s.push_back(item);
        end
        streams.push_back(s);
        cursor.push_back(0);
      end
      next_prb += prb_count + $urandom_range(0, 3);
    end

    // Interleave the streams in rough subcarrier order, as the LS pass does
    live = streams.size();
    while (live > 0) begin
      int pick;
      int lowest;
      lowest = 1 << 20;
      foreach (streams[i]) begin
        if (cursor[i] < streams[i].size() && int'(streams[i][cursor[i]].sc) < lowest) begin
          lowest = int'(streams[i][cursor[i]].sc);
        end
      end
      pick = $urandom_range(0, streams.size() - 1);
      if (cursor[pick] < streams[pick].size()
          && int'(streams[pick][cursor[pick]].sc) <= lowest + 16) begin
        send_queue.push_back(streams[pick][cursor[pick]]);
        cursor[pick]++;
        if (cursor[pick] == streams[pick].size()) live--;
      end
    end
  endtask

  // Queue one single-port stream on one comb
  task automatic queue_stream(ctx_t ctx, user_t user, pidx_t pidx, int first_prb, int prb_count,
                              int comb = 2, int offset = 0);
    int pos  [$];
    int a_re;
    int a_im;
    make_positions(12 * first_prb, 12 * (first_prb + prb_count) - 1, comb, offset, pos);
    a_re = $urandom_range(0, 4000) - 2000;
    a_im = $urandom_range(0, 4000) - 2000;
    foreach (pos[i]) begin
      ls_est_t item;
      item = '0;
      item.ctx = ctx;
      item.user = user;
      item.pidx = pidx;
      item.sym = sym_t'(pidx);
      item.sc = sc_t'(pos[i]);
      item.first = (i == 0);
      item.last = (i == pos.size() - 1);
      for (int ant = 0; ant < MAX_ANT; ant++) begin
        item.h[ant] = random_h(0, pos[i], a_re + 100 * ant, 3, a_im, -2);
      end
      send_queue.push_back(item);
    end
  endtask

  // Wait until both contexts are idle, then start them afresh with no users
  task automatic clear_contexts();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      while (busy[ctx]) @(posedge clk);
      clear_choices(ctx_t'(ctx));
      ctx_cfg[ctx].epoch = ctx_cfg[ctx].epoch + epoch_t'(1);
      for (int user = 0; user < MAX_USERS; user++) ctx_cfg[ctx].users[user] = '0;
    end
  endtask

  // Place a linear user 0 in context 1 and an LMMSE user 0 in context 0
  function automatic void place_order_users(int linear_prbs, int lmmse_start, int lmmse_prbs,
                                            comb_e comb, int offset);
    ctx_cfg[1].users[0].valid = 1'b1;
    ctx_cfg[1].users[0].prb_count = prb_t'(linear_prbs);
    ctx_cfg[1].users[0].est_policy = EST_LINEAR;
    ctx_cfg[0].users[0].valid = 1'b1;
    ctx_cfg[0].users[0].prb_start = prb_t'(lmmse_start);
    ctx_cfg[0].users[0].prb_count = prb_t'(lmmse_prbs);
    ctx_cfg[0].users[0].comb = comb;
    ctx_cfg[0].users[0].comb_offset = 3'(offset);
    ctx_cfg[0].users[0].est_policy = EST_LMMSE;
  endfunction

  // Three passes back to back: a linear pass of context 1, then an LMMSE and
  // a linear pass of context 0, so that the LMMSE pass meets the linear
  // outputs of both its neighbours at the merge
  task automatic order_case(int lmmse_prbs, int linear_prbs);
    clear_contexts();
    place_order_users(linear_prbs, 0, lmmse_prbs, comb_e'(0), 0);
    ctx_cfg[0].users[1].valid = 1'b1;
    ctx_cfg[0].users[1].prb_start = prb_t'(lmmse_prbs);
    ctx_cfg[0].users[1].prb_count = prb_t'(linear_prbs);
    ctx_cfg[0].users[1].est_policy = EST_LINEAR;
    begin
      est_meas_t meas;
      meas = '0;
      meas.valid = 1'b1;
      meas.pidx = pidx_t'(1);
      meas.snr = SNR_W'(200);
      meas.delay_spread = SPREAD_W'(20);
      meas_events.push_back('{due: cycle_count, ctx: 1'b0, user: user_t'(0), meas: meas});
    end
    repeat (2) @(posedge clk);
    queue_stream(1'b1, user_t'(0), pidx_t'(0), 0, linear_prbs);
    queue_stream(1'b0, user_t'(0), pidx_t'(1), 0, lmmse_prbs);
    queue_stream(1'b0, user_t'(1), pidx_t'(2), lmmse_prbs, linear_prbs);
    wait_drain(100000);
  endtask

  // An LMMSE pass of several bundles on any comb, placed first or between two
  // linear passes, so that the later linear outputs are offered while the
  // LMMSE filter moves from one bundle to the next
  task automatic gap_case(int lmmse_prbs, int linear_prbs, int arrangement);
    int        lmmse_start;
    comb_e     comb;
    int        offset;
    est_meas_t meas;
    clear_contexts();
    lmmse_start = $urandom_range(0, 3);
    comb = comb_e'($urandom_range(0, 2));
    offset = $urandom_range(0, comb_factor(comb) - 1);
    place_order_users(linear_prbs, lmmse_start, lmmse_prbs, comb, offset);
    ctx_cfg[0].users[1].valid = 1'b1;
    ctx_cfg[0].users[1].prb_start = prb_t'(lmmse_start + lmmse_prbs);
    ctx_cfg[0].users[1].prb_count = prb_t'(linear_prbs);
    ctx_cfg[0].users[1].est_policy = ($urandom_range(0, 1) == 0) ? EST_LINEAR : EST_AVERAGING;
    meas = random_meas(1);
    meas_events.push_back('{due: cycle_count, ctx: 1'b0, user: user_t'(0), meas: meas});
    repeat (2) @(posedge clk);

    // Queue the passes in the order of the arrangement
    if (arrangement == 0) queue_stream(1'b1, user_t'(0), pidx_t'(0), 0, linear_prbs);
    queue_stream(1'b0, user_t'(0), pidx_t'(1), lmmse_start, lmmse_prbs, comb_factor(comb), offset);
    if (arrangement == 1) queue_stream(1'b1, user_t'(0), pidx_t'(0), 0, linear_prbs);
    queue_stream(1'b0, user_t'(1), pidx_t'(2), lmmse_start + lmmse_prbs, linear_prbs);
    if (arrangement == 2) queue_stream(1'b1, user_t'(0), pidx_t'(0), 0, linear_prbs);
    if ($urandom_range(0, 2) == 0) begin
      repeat ($urandom_range(5, 150)) @(posedge clk);
      do_flush(1'b1);
    end
    wait_drain(100000);
  endtask

  // Driver
  int valid_percent;
  int ready_percent;

  always @(posedge clk) begin
    if (!rst_n || in_reset) begin
      ls_est_valid <= 1'b0;
    end else begin
      if (ls_est_valid && ls_est_ready) begin
        void'(send_queue.pop_front());
      end
      if (ls_est_valid && !ls_est_ready && !ctx_flush[ls_est.ctx]) begin
        // Hold the offered transfer
      end else if (send_queue.size() > 0 && !(ls_est_valid && ls_est_ready
                                              && send_queue.size() == 0)
                   && $urandom_range(
              1, 100
          ) <= valid_percent) begin
        ls_est_valid <= 1'b1;
        ls_est <= send_queue[0];
      end else begin
        ls_est_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    chan_est_ready <= ($urandom_range(1, 100) <= ready_percent);
  end

  // Bank load against the outputs of one LMMSE stream
  int hazard_key = -1;
  int hazard_total;
  int hazard_inputs;
  int hazard_sent;
  bit hazard_watch;
  bit hazard_commanded;
  bit hazard_reported;
  bit hazard_loaded_before;
  int hazard_unsent_at_command;
  int hazard_early_reads;

  // Monitor and scoreboard
  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      if (ls_est_valid && ls_est_ready && !ctx_flush[ls_est.ctx]) begin
        accepted_count++;
        if (key_of(ls_est.ctx, ls_est.user, ls_est.port) == hazard_key) hazard_inputs++;
        model_accept(ls_est, stream_mode(ls_est));
      end
      if (ls_est_valid && ls_est_ready) begin
        if (!input_pass_seen || ls_est.ctx != input_ctx || ls_est.pidx != input_pidx) begin
          input_pass_count++;
          pass_number[{ls_est.ctx, ls_est.pidx}] = input_pass_count;
        end
        input_pass_seen = 1'b1;
        input_ctx = ls_est.ctx;
        input_pidx = ls_est.pidx;
        if (ls_est.first) begin
          stream_pass[key_of(ls_est.ctx, ls_est.user, ls_est.port)] =
              pass_number[{ls_est.ctx, ls_est.pidx}];
        end
      end
      if (chan_est_valid && chan_est_ready && dut.lin_valid && dut.lmmse_valid && !dut.lock_q
          && ({dut.lin_est.ctx, dut.lin_est.pidx} != {dut.lmmse_est.ctx, dut.lmmse_est.pidx})) begin
        int lin_pass;
        int lmmse_pass;
        lin_pass   = pass_number[{dut.lin_est.ctx, dut.lin_est.pidx}];
        lmmse_pass = pass_number[{dut.lmmse_est.ctx, dut.lmmse_est.pidx}];
        order_cases++;
        if (lmmse_pass < lin_pass) order_lmmse_older++;
        if ((chan_est.ctx != ((lin_pass < lmmse_pass) ? dut.lin_est.ctx : dut.lmmse_est.ctx))
            || (chan_est.pidx != ((lin_pass < lmmse_pass) ? dut.lin_est.pidx : dut.lmmse_est.pidx)))
            begin
          $display("  error: pass %0d sent ahead of pass %0d",
                   (lin_pass < lmmse_pass) ? lmmse_pass : lin_pass,
                   (lin_pass < lmmse_pass) ? lin_pass : lmmse_pass);
          errors++;
        end
      end
      // Check that no transfer goes back to an older pass
      if (order_check && chan_est_valid && chan_est_ready) begin
        int sent_pass;
        sent_pass = pass_number[{chan_est.ctx, chan_est.pidx}];
        if (sent_pass < order_last_sent) begin
          $display("  error: pass %0d sent after pass %0d", sent_pass, order_last_sent);
          errors++;
        end
        order_last_sent = sent_pass;

        // Check that every older pass has sent all of its transfers
        if (older_streams_left(sent_pass, 1'b0) > 0) begin
          $display(
              "  [%0t] error: pass %0d sent while %0d streams of older passes have transfers left",
              $time, sent_pass, older_streams_left(sent_pass, 1'b0));
          errors++;
        end
      end

      // Count the cycles in which a later linear output meets an older LMMSE
      // stream with transfers left, and those in which that stream offers none
      if (order_check && dut.lin_valid) begin
        int lin_pass;
        lin_pass = pass_number[{dut.lin_est.ctx, dut.lin_est.pidx}];
        if (older_streams_left(lin_pass, 1'b1) > 0) begin
          lmmse_meetings++;
          if (!dut.lmmse_valid) lmmse_gaps++;
        end
      end
      if (order_check && dut.lin_valid && dut.lin_hold) order_holds++;
      if (chan_est_valid && chan_est_ready) begin
        expect_t seen;
        int      key;
        key = key_of(chan_est.ctx, chan_est.user, chan_est.port);
        outputs_seen++;
        if (key == hazard_key) hazard_sent++;
        seen.est = chan_est;
        seen.sat = sat_event;
        received[key].push_back(seen);
        match_stream(key);
      end else if (sat_event) begin
        $display("  error: sat_event without a transfer");
        errors++;
      end
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (ctx_flush[ctx]) begin
          foreach (expected[key]) begin
            if ((key >> 8) == ctx) begin
              expected_count -= expected[key].size();
              expected[key].delete();
            end
          end
          foreach (collected[key]) if ((key >> 8) == ctx) collected[key].delete();
          foreach (received[key]) if ((key >> 8) == ctx) received[key].delete();
          clear_choices(ctx_t'(ctx));
        end
      end

      // Record what is left of the LMMSE stream when the command is taken
      if (hazard_watch && !hazard_commanded && ctrl.bank_load) begin
        hazard_commanded = 1'b1;
        hazard_unsent_at_command = hazard_total - hazard_sent;
      end

      // Check that the image is neither read nor loaded while the stream has outputs left
      if (hazard_commanded && !hazard_reported && hazard_total > hazard_sent
          && (bank_req_valid || (bank_status.loaded && !hazard_loaded_before))) begin
        $display("  [%0t] error: bank %s with %0d LMMSE outputs of an older choice unsent", $time,
                 bank_req_valid ? "image read" : "load complete", hazard_total - hazard_sent);
        hazard_reported = 1'b1;
        hazard_early_reads++;
        errors++;
      end
      hazard_loaded_before = bank_status.loaded;
    end
  end

  // DMA read client with a planned error beat
  typedef struct {
    int first_beat;
    int beats;
    logic [DMA_TAG_W-1:0] tag;
  } bank_read_t;

  bank_read_t bank_reads    [$];
  int         bank_beat;
  int         error_beat;
  int         bank_records;
  int         bank_requests;
  int         dma_errors;

  always @(posedge clk) begin
    if (!rst_n || in_reset) begin
      bank_reads.delete();
      bank_beat <= 0;
      bank_rsp_valid <= 1'b0;
      bank_req_ready <= 1'b0;
    end else begin
      if (bank_req_valid && bank_req_ready) begin
        int first;
        first = int'((bank_req.addr - bank_base) >> 4);
        if (first != 0 && first != BANK_IMAGE_BEATS / 2) begin
          $display("  error: bank read at %h", bank_req.addr);
          dma_errors++;
        end
        bank_reads.push_back('{first_beat: first, beats: int'(bank_req.beats), tag: bank_req.tag
                             });
        bank_requests++;
      end
      bank_req_ready <= ($urandom_range(0, 1) == 0);
      if (bank_rsp_valid && bank_rsp_ready) begin
        if (bank_beat + 1 == bank_reads[0].beats) begin
          void'(bank_reads.pop_front());
          bank_beat = 0;
        end else begin
          bank_beat = bank_beat + 1;
        end
      end
      if (bank_reads.size() > 0 && $urandom_range(0, 3) != 0) begin
        int index;
        index = bank_reads[0].first_beat + bank_beat;
        bank_rsp_valid <= 1'b1;
        bank_rsp.data  <= (index == error_beat) ? '0 : bank_image[index];
        bank_rsp.error <= (index == error_beat);
        bank_rsp.tag   <= bank_reads[0].tag;
        bank_rsp.last  <= (bank_beat + 1 == bank_reads[0].beats);
      end else begin
        bank_rsp_valid <= 1'b0;
      end
      if (rec_valid && rec_ready) begin
        bank_records++;
        if (rec_event.code != REC_BANK_ERROR || !rec_event.all_users) begin
          $display("  error: record %h from the loader", rec_event);
          dma_errors++;
        end
      end
    end
  end

  always @(posedge clk) rec_ready <= ($urandom_range(0, 1) == 0);

  // Load the banks and wait for the outcome
  task automatic load_banks(int error_at, bit expect_ok);
    int cycles;
    int requests_before;
    int requests_expected;
    error_beat = error_at;
    requests_before = bank_requests;
    requests_expected = (error_at >= 0 && error_at < BANK_IMAGE_BEATS / 2) ? 1 : 2;
    @(negedge clk);
    ctrl.bank_load = 1'b1;
    @(negedge clk);
    ctrl.bank_load = 1'b0;
    cycles = 0;
    while ((bank_status.busy || bank_reads.size() > 0) && cycles < 50000) begin
      @(negedge clk);
      cycles++;
    end
    if (bank_status.loaded !== expect_ok || bank_status.failed !== !expect_ok) begin
      $display("  error: bank status %b after a load, expected loaded %0d", bank_status, expect_ok);
      errors++;
    end
    banks_loaded = bank_status.loaded;

    // Check that a failed first half stops the load before the second request
    if (bank_requests - requests_before != requests_expected) begin
      $display("  error: %0d bank read requests for a load with an error at beat %0d, expected %0d",
               bank_requests - requests_before, error_at, requests_expected);
      errors++;
    end
    $display("  [%0t] banks %s in %0d cycles, %0d requests", $time,
             expect_ok ? "loaded" : "failed", cycles, bank_requests - requests_before);
  endtask

  task automatic wait_drain(int limit);
    int cycles;
    cycles = 0;
    while ((send_queue.size() > 0 || expected_count > 0 || ls_est_valid) && cycles < limit) begin
      @(posedge clk);
      cycles++;
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic do_flush(ctx_t ctx);
    ls_est_t keep[$];
    @(negedge clk);
    ctx_flush[ctx] = 1'b1;
    @(posedge clk);
    #1;
    ctx_flush[ctx] = 1'b0;
    foreach (send_queue[i]) if (send_queue[i].ctx != ctx) keep.push_back(send_queue[i]);
    send_queue = keep;
    if (ls_est_valid && ls_est.ctx == ctx) ls_est_valid = 1'b0;
    if (busy[ctx]) begin
      $display("  error: busy[%0d] high in the cycle after its flush", ctx);
      errors++;
    end
    flushes++;
    $display("  [%0t] flush ctx %0d", $time, ctx);
  endtask

  // Reset in mid-traffic, with the next pass offered from the first cycle
  task automatic do_reset(ctx_t ctx, int pass_index);
    int accepted_before;
    bit waits;
    @(negedge clk);
    in_reset = 1'b1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    send_queue.delete();
    expected.delete();
    collected.delete();
    received.delete();
    expected_count = 0;
    meas_events.delete();
    choice_expect.delete();
    banks_loaded = 0;
    est_meas = '0;
    ls_est_valid = 1'b0;
    build_pass(ctx, pass_index);
    ls_est = send_queue[0];
    ls_est_valid = 1'b1;
    waits = waits_for_choice(send_queue[0]);
    accepted_before = accepted_count;
    rst_n = 1'b1;
    in_reset = 1'b0;
    resets++;
    // The input is ready from the first edge after reset, so the offered
    // transfer completes on the second
    repeat (2) @(posedge clk);
    #1;
    // Exempt an adaptive stream, because its measurement can arrive in these
    // two cycles and the choice follows a few cycles later
    if (accepted_count != accepted_before + 1 && !waits) begin
      $display("  error: no ls_est transfer in the first cycle after reset");
      errors++;
    end
    $display("  [%0t] reset", $time);
  endtask

  // A bank load commanded while an LMMSE stream chosen before it has outputs
  // left, held by chan_est_ready low (arrangement 0), queued behind a linear
  // pass of context 1 (1) or still taking estimates (2)
  task automatic hazard_case(int arrangement, int hold);
    int        lmmse_start;
    int        lmmse_prbs;
    int        linear_prbs;
    int        wait_prbs;
    int        late_prbs;
    int        estimates;
    int        trigger;
    comb_e     comb;
    int        offset;
    est_meas_t meas;
    clear_contexts();
    if (!bank_status.loaded) load_banks(-1, 1);
    old_bank_streams.delete();

    // Place the users
    lmmse_start = $urandom_range(0, 3);
    lmmse_prbs = (arrangement == 1) ? $urandom_range(1, 4) : $urandom_range(2, 8);
    linear_prbs = $urandom_range(8, 24);
    wait_prbs = $urandom_range(1, 4);
    late_prbs = $urandom_range(2, 6);
    comb = comb_e'($urandom_range(0, 2));
    offset = $urandom_range(0, comb_factor(comb) - 1);
    place_order_users(linear_prbs, lmmse_start, lmmse_prbs, comb, offset);
    ctx_cfg[0].users[1].valid = 1'b1;
    ctx_cfg[0].users[1].prb_start = prb_t'(lmmse_start + lmmse_prbs);
    ctx_cfg[0].users[1].prb_count = prb_t'(wait_prbs);
    ctx_cfg[0].users[1].est_policy = EST_LMMSE;
    ctx_cfg[0].users[2].valid = 1'b1;
    ctx_cfg[0].users[2].prb_start = prb_t'(lmmse_start + lmmse_prbs + wait_prbs);
    ctx_cfg[0].users[2].prb_count = prb_t'(late_prbs);
    ctx_cfg[0].users[2].comb = comb_e'($urandom_range(0, 2));
    ctx_cfg[0].users[2].est_policy = EST_LMMSE;
    meas = random_meas(1);
    meas_events.push_back('{due: cycle_count, ctx: 1'b0, user: user_t'(0), meas: meas});
    repeat (2) @(posedge clk);

    // Queue the LMMSE stream, behind the linear pass in arrangement 1
    hazard_key = key_of(1'b0, user_t'(0), port_t'(0));
    hazard_total = 12 * lmmse_prbs;
    hazard_inputs = 0;
    hazard_sent = 0;
    hazard_commanded = 1'b0;
    hazard_reported = 1'b0;
    valid_percent = 100;
    ready_percent = (arrangement == 1) ? $urandom_range(10, 40) : $urandom_range(10, 60);
    if (arrangement == 1) queue_stream(1'b1, user_t'(0), pidx_t'(0), 0, linear_prbs);
    queue_stream(1'b0, user_t'(0), pidx_t'(1), lmmse_start, lmmse_prbs, comb_factor(comb), offset);
    estimates = 0;
    foreach (send_queue[i]) if (send_queue[i].ctx == 0) estimates++;
    trigger = (arrangement == 2) ? $urandom_range(1, estimates - 1) : estimates;

    // Wait for the trigger estimate, then stop the output in arrangement 0
    while (hazard_inputs < trigger) @(negedge clk);
    if (arrangement == 0) ready_percent = 0;
    if (arrangement != 2) repeat ($urandom_range(0, 8)) @(negedge clk);

    // Swap the image in memory and command the load
    old_image = bank_image;
    old_bank_streams[hazard_key] = 1'b1;
    for (int beat = 0; beat < BANK_IMAGE_BEATS; beat++) begin
      for (int column = 0; column < 8; column++) begin
        logic [15:0] value;
        value = 16'($urandom_range(0, 12000) - 6000);
        if (value == old_image[beat][16*column+:16]) value = value + 16'd1;
        bank_image[beat][16*column+:16] = value;
      end
    end
    banks_loaded = 1'b0;
    hazard_watch = 1'b1;
    fork
      load_banks(-1, 1);
      begin
        while (!hazard_commanded) @(negedge clk);
        $display(
            "  [%0t] load command with %0d of %0d LMMSE outputs unsent, %0d of %0d estimates in, output stopped for %0d cycles",
            $time, hazard_unsent_at_command, hazard_total, hazard_inputs, estimates,
            (arrangement == 0) ? hold : 0);
        if (hazard_unsent_at_command == 0) begin
          $display("  error: every LMMSE output had left before the load command");
          errors++;
        end

        // Measure a user while the load waits, which must not take LMMSE
        meas = random_meas(2);
        meas_events.push_back('{due: cycle_count + 2, ctx: 1'b0, user: user_t'(1), meas: meas});
        queue_stream(1'b0, user_t'(1), pidx_t'(2), lmmse_start + lmmse_prbs, wait_prbs);
        if (arrangement == 0) repeat (hold) @(negedge clk);
        ready_percent = $urandom_range(20, 100);
      end
    join
    if (hazard_total > hazard_sent) begin
      $display("  error: load ended with %0d LMMSE outputs of the older choice unsent",
               hazard_total - hazard_sent);
      errors++;
    end
    hazard_watch = 1'b0;

    // Measure a user after the load, which takes the new banks
    meas = random_meas(3);
    meas_events.push_back('{due: cycle_count, ctx: 1'b0, user: user_t'(2), meas: meas});
    repeat (2) @(posedge clk);
    queue_stream(1'b0, user_t'(2), pidx_t'(3), lmmse_start + lmmse_prbs + wait_prbs, late_prbs,
                 comb_factor(ctx_cfg[0].users[2].comb), 0);
    wait_drain(100000);
    hazard_key = -1;
  endtask

  // One user measured on consecutive cycles and several users in one cycle,
  // each measurement getting a choice of its own
  task automatic meas_burst();
    est_choice_t burst_expect[int];
    int          wrong;
    @(negedge clk);
    for (int user = 0; user < MAX_USERS; user++) ctx_cfg[0].users[user] = '0;
    ctx_cfg[0].valid = 1'b1;
    ctx_cfg[0].epoch = ctx_cfg[0].epoch + epoch_t'(1);
    est_meas[0] = '0;
    for (int user = 0; user < 6; user++) begin
      ctx_cfg[0].users[user].valid = 1'b1;
      ctx_cfg[0].users[user].prb_start = prb_t'(2 * user);
      ctx_cfg[0].users[user].prb_count = prb_t'(2);
      ctx_cfg[0].users[user].est_policy = (user == 5) ? EST_LMMSE : EST_ADAPTIVE;
      ctx_cfg[0].users[user].comb = comb_e'($urandom_range(0, 2));
    end
    repeat (2) @(negedge clk);
    for (int step = 0; step < 14; step++) begin
      for (int user = 0; user < 6; user++) begin
        est_meas_t meas;
        int        pidx;
        // User 0 takes a new pilot index in each of four cycles, and the
        // others take theirs together, twice, once every turn has come
        if (user == 0 && step >= 4) continue;
        if (user != 0 && step != 0 && step != 12) continue;
        pidx = (user == 0) ? step : step / 12;
        meas = random_meas(pidx);
        est_meas[0][user] = meas;
        burst_expect[choice_key(1'b0, user_t'(user), pidx_t'(pidx))] =
            model_choice(ctx_cfg[0].users[user], meas);
      end
      @(negedge clk);
    end
    repeat (40) @(negedge clk);
    wrong = 0;
    foreach (burst_expect[key]) begin
      est_choice_t seen;
      seen = est_choice[0][(key>>2)&15][key&3];
      if (seen !== burst_expect[key]) begin
        $display("  error: burst choice of user %0d pidx %0d is %h, expected %h", (key >> 2) & 15,
                 key & 3, seen, burst_expect[key]);
        wrong++;
      end
    end
    errors += wrong;
    $display("finterp: %0d choices of a measurement burst checked, %0d wrong", burst_expect.size(),
             wrong);
    ctx_cfg[0].valid = 1'b0;
    est_meas[0] = '0;
    repeat (2) @(negedge clk);
  endtask

  // Many users of every size, comb and port class measured at once, with the
  // reset table and random tables in turn, each choice against the model
  task automatic rule_sweep(int rounds);
    int wrong;
    int checked;
    int picked  [8];
    int reasons [8];
    wrong   = 0;
    checked = 0;
    for (int k = 0; k < 8; k++) begin
      picked[k]  = 0;
      reasons[k] = 0;
    end
    for (int round = 0; round < rounds; round++) begin
      est_choice_t expect_choice[MAX_USERS];
      @(negedge clk);
      if (round % 2 == 0) begin
        ctrl.est_bias = tce_est_rule_pkg::BIAS_RESET;
        ctrl.est_lmmse_gain = tce_est_rule_pkg::LMMSE_GAIN_RESET;
        ctrl.fsmooth_window = FSMOOTH_WINDOW_RESET;
        ctrl.est_default = est_policy_e'(EST_RULE_RESET[2:0]);
      end else begin
        for (int i = 0; i < EST_BIAS_WORDS; i++) ctrl.est_bias[i] = $urandom();
        for (int j = 0; j < EST_GAIN_WORDS; j++) ctrl.est_lmmse_gain[j] = $urandom();
        ctrl.fsmooth_window = 12'($urandom_range(1, 4095));
        ctrl.est_default = est_policy_e'($urandom_range(0, 7));
      end
      ctx_cfg[0] = '0;
      ctx_cfg[0].valid = 1'b1;
      ctx_cfg[0].epoch = epoch_t'(round + 1);
      est_meas[0] = '0;
      for (int user = 0; user < MAX_USERS; user++) begin
        int size_pick;
        size_pick = $urandom_range(0, 3);
        ctx_cfg[0].users[user].valid = 1'b1;
        ctx_cfg[0].users[user].prb_count = prb_t
            '((size_pick == 0) ? $urandom_range(1, 2) : (size_pick == 1) ? $urandom_range(3, 8) :
              (size_pick == 2) ? $urandom_range(9, 32) : $urandom_range(33, 273));
        ctx_cfg[0].users[user].est_policy = ($urandom_range(0, 7) == 0) ?
            est_policy_e'($urandom_range(1, 4)) : EST_ADAPTIVE;
        ctx_cfg[0].users[user].comb = comb_e'($urandom_range(0, 2));
        ctx_cfg[0].users[user].group_multi = $urandom_range(0, 2) == 0;
      end
      repeat (2) @(negedge clk);
      for (int user = 0; user < MAX_USERS; user++) begin
        est_meas_t meas;
        meas = random_meas(0);
        est_meas[0][user] = meas;
        expect_choice[user] = model_choice(ctx_cfg[0].users[user], meas);
      end
      repeat (MAX_USERS + 8) @(negedge clk);
      for (int user = 0; user < MAX_USERS; user++) begin
        if (est_choice[0][user][0] !== expect_choice[user]) begin
          if (wrong < 10)
            $display(
                "  error: rule round %0d user %0d: choice %h, expected %h",
                round,
                user,
                est_choice[0][user][0],
                expect_choice[user]
            );
          wrong++;
        end
        picked[int'(expect_choice[user].est)]++;
        reasons[int'(expect_choice[user].reason)]++;
        checked++;
      end
      ctx_cfg[0].valid = 1'b0;
      est_meas[0] = '0;
      repeat (2) @(negedge clk);
    end
    errors += wrong;
    $display("finterp: rule sweep, %0d choices checked, %0d wrong", checked, wrong);
    $display("finterp: rule sweep picks linear %0d, averaging %0d, DFT %0d, LMMSE %0d", picked[1],
             picked[2], picked[3], picked[4]);
    $display("finterp: rule sweep reasons forced %0d, predicted %0d, unmeasured %0d, fallbacks %0d",
             reasons[0], reasons[1], reasons[7], checked - reasons[0] - reasons[1] - reasons[7]);
    if (picked[1] == 0 || picked[2] == 0 || reasons[1] == 0 || reasons[7] == 0) begin
      $display("  error: the rule sweep did not reach every estimator and reason it should");
      errors++;
    end
  endtask

  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES) begin
      $display("FAIL finterp (watchdog, %0d expected outputs left)", expected_count);
      $finish;
    end
  end

  initial begin
    int seed;
    bit gap_mode;
    bit hazard_mode;
    int pass_count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    gap_mode    = $test$plusargs("lmmse_gap");
    hazard_mode = $test$plusargs("bank_hazard");
    pass_count  = (gap_mode || hazard_mode) ? 1 : PASSES;
    $display("finterp: seed %0d, %0d passes", seed, pass_count);
    errors = 0;
    ctx_cfg = '0;
    ctx_flush = '0;
    ls_est_valid = 1'b0;
    ls_est = '0;
    valid_percent = 80;
    ready_percent = 80;
    average_percent = 30;
    adaptive_percent = 50;
    expected_count = 0;
    est_meas = '0;
    ctrl = '0;
    ctrl.est_default = est_policy_e'(EST_RULE_RESET[2:0]);
    ctrl.est_bias = tce_est_rule_pkg::BIAS_RESET;
    ctrl.est_lmmse_gain = tce_est_rule_pkg::LMMSE_GAIN_RESET;
    ctrl.fsmooth_window = FSMOOTH_WINDOW_RESET;
    // Draw the bias table, gains, window and default on every seed but the first
    if (seed != 1) begin
      for (int i = 0; i < EST_BIAS_WORDS; i++) ctrl.est_bias[i] = $urandom();
      for (int j = 0; j < EST_GAIN_WORDS; j++) ctrl.est_lmmse_gain[j] = $urandom();
      ctrl.fsmooth_window = 12'($urandom_range(64, 2048));
      ctrl.est_default = est_policy_e'($urandom_range(0, 7));
      $display("finterp: random bias table, window %0d, default %0d", ctrl.fsmooth_window,
               ctrl.est_default);
    end
    in_reset = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Fill the bank image and load it before any traffic
    bank_base = 40'h12_3456_7000;
    ctrl.bank_addr = bank_base;
    for (int beat = 0; beat < BANK_IMAGE_BEATS; beat++) begin
      for (int column = 0; column < 8; column++) begin
        bank_image[beat][16*column+:16] = 16'($urandom_range(0, 12000) - 6000);
      end
    end
    load_banks(-1, 1);

    // Transfer in the first cycle after reset
    build_pass(1'b0, 0);
    wait_drain(200000);

    for (int pass = 1; pass < pass_count; pass++) begin
      ctx_t ctx;
      int   action;
      ctx = ctx_t'(pass % 2);
      valid_percent = (pass % 7 == 0) ? 100 : $urandom_range(30, 100);
      ready_percent = (pass % 5 == 0) ? 100 : $urandom_range(20, 100);
      action = $urandom_range(0, 19);
      build_pass(ctx, pass);
      if (action == 0) begin
        repeat ($urandom_range(5, 200)) @(posedge clk);
        do_flush(ctx);
      end else if (action == 1 && pass > 10) begin
        repeat ($urandom_range(5, 200)) @(posedge clk);
        do_reset(ctx, pass);
      end
      if ($urandom_range(0, 3) == 0) begin
        wait_drain(200000);
        // Reload the banks that a reset emptied, while nothing is choosing
        if (!bank_status.loaded) load_banks(-1, 1);
      end
      if (pass % 50 == 0) begin
        $display("  pass %0d: %0d outputs checked, %0d flushes, %0d resets, %0d errors", pass,
                 outputs_seen, flushes, resets, errors);
      end
    end
    wait_drain(400000);
    meas_burst();
    if ($test$plusargs("rule_sweep")) begin
      if (!bank_status.loaded) load_banks(-1, 1);
      rule_sweep(200);
    end

    // A failed load, and a second command during it
    begin
      int records_before;
      records_before = bank_records;
      fork
        load_banks(700, 0);
        begin
          repeat (300) @(negedge clk);
          ctrl.bank_load = 1'b1;
          @(negedge clk);
          ctrl.bank_load = 1'b0;
        end
      join
      repeat (50) @(posedge clk);
      if (bank_records != records_before + 1) begin
        $display("  error: %0d bank error records after a failed load",
                 bank_records - records_before);
        errors++;
      end
      if (!bank_status.ignored) begin
        $display("  error: second load command not flagged as ignored");
        errors++;
      end
      @(negedge clk);
      ctrl.bank_ignored_clear = 1'b1;
      @(negedge clk);
      ctrl.bank_ignored_clear = 1'b0;
      if (bank_status.ignored) begin
        $display("  error: ignored flag not cleared");
        errors++;
      end
      load_banks(-1, 1);

      // Fail the second half, which is read to its end
      load_banks(BANK_IMAGE_BEATS / 2 + 100, 0);
      load_banks(-1, 1);
    end

    // Measure the output rate without back-pressure, linear, averaging, then
    // LMMSE mixed with the linear streams of users it cannot take,
    // from the first output to the last so that the pipeline fill is left out
    valid_percent = 100;
    ready_percent = 100;
    if (!bank_status.loaded) load_banks(-1, 1);
    for (int mode = 0; mode < 3; mode++) begin
      int start_outputs;
      int busy_cycles;
      average_percent  = (mode == 1) ? 100 : 0;
      adaptive_percent = (mode == 2) ? 100 : 0;
      // Make LMMSE the smallest prediction, and the default, for the LMMSE mode
      if (mode == 2) begin
        for (int i = 0; i < EST_BIAS_WORDS; i++) ctrl.est_bias[i] = 32'hFF00_0000;
        for (int j = 0; j < EST_GAIN_WORDS; j++) ctrl.est_lmmse_gain[j] = 32'hFFFF_FFFF;
        ctrl.est_default = EST_LMMSE;
      end
      build_pass(1'b0, 0);
      build_pass(1'b1, 1);
      start_outputs = outputs_seen;
      busy_cycles   = 0;
      while (send_queue.size() > 0 || expected_count > 0) begin
        @(posedge clk);
        if (outputs_seen > start_outputs) busy_cycles++;
      end
      $display("finterp: %s, %0d outputs in %0d cycles without back-pressure",
               (mode == 0) ? "linear" : (mode == 1) ? "averaging" : "LMMSE and linear",
               outputs_seen - start_outputs, busy_cycles);
      if ((outputs_seen - start_outputs) * 100 < busy_cycles * 90) begin
        $display("  error: output rate below 0.9 a cycle");
        errors++;
      end
      repeat (8) @(posedge clk);
    end
    repeat (8) @(posedge clk);

    // Passes that meet at the merge out of order
    begin
      int cases_before;
      int older_before;
      cases_before  = order_cases;
      older_before  = order_lmmse_older;
      valid_percent = 100;
      order_check   = 1'b1;
      for (int round = 0; round < 40; round++) begin
        ready_percent   = $urandom_range(20, 60);
        order_last_sent = 0;
        order_case($urandom_range(1, 2), $urandom_range(2, 12));
      end
      order_check = 1'b0;
      $display("finterp: %0d merges between passes, %0d with the LMMSE pass older",
               order_cases - cases_before, order_lmmse_older - older_before);
      $display("finterp: %0d cycles with a linear output held behind an older LMMSE pass",
               order_holds);
      if (order_lmmse_older == older_before) begin
        $display("  error: no LMMSE pass met a later linear pass at the merge");
        errors++;
      end
    end

    // LMMSE passes of several bundles ahead of linear passes
    if (gap_mode) begin
      int meetings_before;
      int gaps_before;
      int holds_before;
      meetings_before = lmmse_meetings;
      gaps_before = lmmse_gaps;
      holds_before = order_holds;
      order_check = 1'b1;
      for (int round = 0; round < GAP_ROUNDS; round++) begin
        valid_percent   = ($urandom_range(0, 3) == 0) ? $urandom_range(50, 99) : 100;
        ready_percent   = $urandom_range(20, 100);
        order_last_sent = 0;
        gap_case($urandom_range(1, 16), $urandom_range(2, 12), $urandom_range(0, 2));
        if ((round + 1) % 50 == 0) begin
          $display("  gap round %0d: %0d outputs checked, %0d flushes, %0d errors", round + 1,
                   outputs_seen, flushes, errors);
        end
      end
      order_check = 1'b0;
      $display("finterp: %0d cycles with a later linear output beside an older LMMSE stream",
               lmmse_meetings - meetings_before);
      $display("finterp: %0d of them held, %0d with no LMMSE output offered",
               order_holds - holds_before, lmmse_gaps - gaps_before);
      if (lmmse_meetings == meetings_before) begin
        $display("  error: no later linear output met an older LMMSE stream");
        errors++;
      end
    end

    // Bank loads against the queued outputs of an older LMMSE choice
    if (hazard_mode) begin
      int unsent_total;
      int fewest;
      int waiting_linear;
      int late_lmmse;
      unsent_total = 0;
      fewest = 1 << 30;
      waiting_linear = 0;
      late_lmmse = 0;
      for (int round = 0; round < HAZARD_ROUNDS; round++) begin
        int arrangement;
        int hold;
        arrangement = round % 3;
        hold = ($urandom_range(0, 1) == 0) ? $urandom_range(0, 300) : $urandom_range(2500, 4000);
        hazard_case(arrangement, hold);
        unsent_total += hazard_unsent_at_command;
        if (arrangement != 2 && hazard_unsent_at_command < fewest) begin
          fewest = hazard_unsent_at_command;
        end

        // Check the choices made during and after the load
        if (est_choice[0][1][2].est == EST_LINEAR && est_choice[0][1][2].reason == EST_WHY_NO_BANK)
          waiting_linear++;
        if (est_choice[0][2][3].est == EST_LMMSE) late_lmmse++;
        if ((round + 1) % 10 == 0) begin
          $display("  hazard round %0d: %0d outputs checked, %0d errors", round + 1, outputs_seen,
                   errors);
        end
      end
      $display(
          "finterp: %0d LMMSE outputs unsent at %0d load commands, fewest %0d after the last estimate",
          unsent_total, HAZARD_ROUNDS, fewest);
      $display("finterp: %0d bank reads or loads ahead of those outputs", hazard_early_reads);
      $display("finterp: %0d users measured during the load got linear, %0d after it got LMMSE",
               waiting_linear, late_lmmse);
      if (unsent_total == 0) begin
        $display("  error: no load command met an unsent LMMSE output");
        errors++;
      end
      if (waiting_linear != HAZARD_ROUNDS || late_lmmse != HAZARD_ROUNDS) begin
        $display("  error: choices around the load differ from EST_WHY_NO_BANK and LMMSE");
        errors++;
      end
    end

    errors += dma_errors;
    if (busy !== '0) begin
      $display("  error: busy %b at the end", busy);
      errors++;
    end
    if (expected_count != 0) begin
      $display("  error: %0d outputs missing", expected_count);
      errors++;
    end
    foreach (received[key]) begin
      if (received[key].size() != 0) begin
        $display("  error: %0d unexpected outputs of stream %0h", received[key].size(), key);
        errors++;
      end
    end
    $display("finterp: %0d outputs, %0d saturated, %0d flushes, %0d resets, %0d choices checked",
             outputs_seen, sat_seen, flushes, resets, choices_checked);
    $display("finterp: %0d LMMSE streams, %0d bank requests", lmmse_streams, bank_requests);
    if (lmmse_streams == 0) begin
      $display("  error: no LMMSE stream was checked");
      errors++;
    end
    if (choices_checked == 0) begin
      $display("  error: no adaptive stream was checked");
      errors++;
    end
    if (errors == 0 && outputs_seen > 0) $display("PASS finterp");
    else $display("FAIL finterp (%0d errors)", errors);
    $finish;
  end

endmodule
