// Estimator choice, multi-pilot averaging and per-bundle LMMSE

typedef struct {
  int est;
  int reason;
  int spread;
  int band;
  int bank;
} tb_choice_t;

// Reason codes of a choice, registers and reset values of the interface page
localparam int TB_BANKS = 8;
localparam int TB_WHY_FORCED = 0;
localparam int TB_WHY_PREDICTED = 1;
localparam int TB_WHY_NO_DFT = 2;
localparam int TB_WHY_NO_LMMSE = 3;
localparam int TB_WHY_DESPREAD = 4;
localparam int TB_WHY_NO_BANK = 5;
localparam int TB_WHY_SMALL = 6;
localparam int TB_WHY_UNMEASURED = 7;
localparam int TB_LONG_DELAY_SPREAD = 64;
localparam logic [11:0] TB_REG_EST_RULE = 12'h0B0;
localparam logic [11:0] TB_REG_BANK_ADDR_LO = 12'h0C0;
localparam logic [11:0] TB_REG_BANK_ADDR_HI = 12'h0C4;
localparam logic [11:0] TB_REG_BANK_CTRL = 12'h0C8;
localparam logic [11:0] TB_REG_BANK_STATUS = 12'h0CC;
localparam logic [11:0] TB_REG_REPORT_CTRL = 12'h0D0;
localparam logic [11:0] TB_REG_CNT_REPORTS = 12'h0D4;
localparam logic [11:0] TB_REG_CNT_REPORT_DROP = 12'h0D8;
localparam logic [11:0] TB_REG_EST_LMMSE_GAIN = 12'h0E0;
localparam logic [11:0] TB_REG_EST_BIAS = 12'h400;
localparam logic [31:0] TB_EST_RULE_RESET = 32'd2;
localparam string TB_EST_RULE_FILE = "dv/tests/cases/est_rule.txt";

// One LMMSE bank image: bank, comb factor index, output row, weight column
typedef struct {int coef[TB_BANKS][3][24][24];} tb_bank_image_t;

localparam addr_t BANK_IMAGE_BASE = 40'h00_5000_0000;

class tb_est;
  tb_meas         meas;
  int unsigned    num_antennas;

  // Parts of the estimator page in force at the top level
  bit             selection_in_force                    = 1'b1;
  bit             dft_wired                             = 1'b1;
  bit             report_choice                         = 1'b1;

  // Selection registers as the test wrote them: default estimator, LMMSE gain bytes by bank
  // and comb class, bias bytes by index and estimator
  int             default_est;
  int             lmmse_gain        [TB_BANKS] [3];
  int             bias              [      96] [4];
  int             reset_gain        [TB_BANKS] [3];
  int             reset_bias        [      96] [4];

  // Constant noise gains of the rule in 1/16 dB, GL and GA as the estimator page lists them,
  // and the power-sum table
  int             gain_linear       [       3] [2] [4];
  int             gain_average      [       3] [2] [4];
  int             gain_dft          [       3];
  int             power_sum         [     128];

  // Bank images loaded so far, and the one in use for each slot and pilot index
  tb_bank_image_t images            [       $];
  int             current_image                         = -1;
  int             image_at[int];

  function new();
    int sizes[4] = '{1, 5, 17, 95};
    meas         = new();
    num_antennas = TCE_CFG.num_antennas;
    default_est  = int'(TB_EST_RULE_RESET);
    read_reset_values();
    lmmse_gain = reset_gain;
    bias = reset_bias;
    gain_linear = '{
        '{'{-6, -17, -19, -20}, '{-99, -108, -119, -123}},
        '{'{7, -18, -24, -26}, '{-96, -95, -114, -122}},
        '{'{-3, -12, -23, -27}, '{-96, -84, -106, -121}}
    };
    gain_average = '{
        '{'{-125, -161, -170, -173}, '{-116, -156, -173, -179}},
        '{'{-76, -115, -124, -127}, '{-96, -114, -134, -142}},
        '{'{-20, -60, -76, -83}, '{-96, -84, -106, -121}}
    };

    // Check the linear gains of the page's table against its rule
    for (int dc = 0; dc < 3; dc++) begin
      gain_dft[dc] = db16(real'(2 << dc) * 512.0 / 4096.0);
      for (int pc = 0; pc < 2; pc++) begin
        for (int zc = 0; zc < 4; zc++) begin
          if (db16(rule_gain(2 << dc, pc, sizes[zc], 1'b0)) != gain_linear[dc][pc][zc])
            tb_error($sformatf("GL[%0d][%0d][%0d] differs from its rule", dc, pc, zc));
        end
      end
    end
    for (int k = 0; k < 128; k++) begin
      power_sum[k] =
          int'($floor(160.0 * $log10(1.0 + $pow(10.0, -real'(4 * k + 2) / 160.0)) + 0.5));
    end
  endfunction

  // A power ratio in units of 1/16 dB
  static function int db16(real ratio);
    return int'($floor(160.0 * $log10(ratio) + 0.5));
  endfunction

  // White-noise gain of linear interpolation or averaging over r PRBs, by the rule of the
  // estimator page, mean over every subcarrier and estimate offset
  static function real rule_gain(int d, int pc, int r, bit averaging);
    int  spacing = (pc != 0) ? 4 * d : d;
    int  count = 12 * r;
    real total = 0.0;
    for (int o = 0; o < spacing; o++) begin
      int  places[$];
      real share [$];
      for (int x = o; x < count; x += spacing) places.push_back(x);
      if (places.size() == 0) places.push_back(count - 1);
      foreach (places[i]) begin
        int n = 0;
        foreach (places[j]) if (places[j] / 24 == places[i] / 24) n++;
        share.push_back(averaging ? real'(n) : 1.0);
      end
      for (int x = 0; x < count; x++) begin
        int  last = places.size() - 1;
        real t;
        if (places.size() == 1) begin
          total += 1.0 / share[0];
        end else if (x < places[0]) begin
          t = real'(places[0] - x) / real'(spacing);
          total += (1.0 + t) * (1.0 + t) / share[0] + t * t / share[1];
        end else if (x > places[last]) begin
          t = real'(x - places[last]) / real'(spacing);
          total += (1.0 + t) * (1.0 + t) / share[last] + t * t / share[last-1];
        end else begin
          int low = 0;
          while (low < last - 1 && places[low+1] <= x) low++;
          t = real'(x - places[low]) / real'(spacing);
          total += (1.0 - t) * (1.0 - t) / share[low] + t * t / share[low+1];
        end
      end
    end
    return total / real'(spacing * count) * ((pc != 0) ? 0.25 : 1.0);
  endfunction

  // Reset values of EST_BIAS and EST_LMMSE_GAIN from the derivation file
  function void read_reset_values();
    int    fd = $fopen(TB_EST_RULE_FILE, "r");
    string line;
    foreach (reset_bias[i, e]) reset_bias[i][e] = 0;
    foreach (reset_gain[b, d]) reset_gain[b][d] = 0;
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", TB_EST_RULE_FILE));
      return;
    end
    while ($fgets(
        line, fd
    )) begin
      int i;
      int a0;
      int a1;
      int a2;
      int a3;
      string kind;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "bias %d %d %d %d %d", i, a0, a1, a2, a3) == 5) begin
        reset_bias[i] = '{a0, a1, a2, a3};
      end else if ($sscanf(line, "gain %d %d %d", i, a0, a1) == 3) begin
        reset_gain[i][a0] = a1;
      end
    end
    $fclose(fd);
  endfunction

  // Register words of the table: EST_LMMSE_GAIN j and EST_BIAS i
  function logic [31:0] gain_word(int j);
    logic [31:0] word = '0;
    for (int k = 0; k < 4; k++) begin
      int n = 4 * j + k;
      if (n < 3 * TB_BANKS) word[8*k+:8] = 8'(lmmse_gain[n/3][n%3]);
    end
    return word;
  endfunction

  function logic [31:0] bias_word(int i);
    return {8'(bias[i][3]), 8'(bias[i][2]), 8'(bias[i][1]), 8'(bias[i][0])};
  endfunction

  function int image_for(tb_slot slot, int unsigned pidx);
    int k = int'(slot.slot) * 4 + int'(pidx);
    return image_at.exists(k) ? image_at[k] : current_image;
  endfunction

  // ------------------------------------------------------------------
  // Choice per user and pilot symbol
  // ------------------------------------------------------------------

  // Index classes of a user and its measurement
  function void classes(tb_user user, tb_meas_t value, output int dc, output int pc, output int zc,
                        output int sc, output int sb);
    int log2_spacing = $clog2(user.comb_factor()) + (user.group_multi ? 2 : 0);
    int n = value.delay_spread << log2_spacing;
    dc = $clog2(user.comb_factor()) - 1;
    pc = user.group_multi ? 1 : 0;
    zc = (user.prb_count <= 2) ? 0 : ((user.prb_count <= 8) ? 1 : ((user.prb_count <= 32) ? 2 : 3));
    if (value.ds_state == TB_STATE_HIGH || n >= 256) sc = 3;
    else sc = (n < 16) ? 0 : ((n < 64) ? 1 : 2);
    if (value.snr_state == TB_STATE_HIGH) sb = 3;
    else sb = (value.snr >= 0 ? 1 : 0) + (value.snr >= 160 ? 1 : 0) + (value.snr >= 320 ? 1 : 0);
  endfunction

  // Predicted MSE of one estimator in 1/16 dB
  function int predicted(int e, tb_meas_t value, int dc, int pc, int zc, int sc, int bank,
                         int unsigned window);
    int b = -4 * bias[32*dc+16*pc+4*zc+sc][e-1];
    int g;
    int n;
    int gap;
    if (value.snr_state == TB_STATE_HIGH) return b;
    case (e)
      EST_LINEAR: g = gain_linear[dc][pc][zc];
      EST_AVERAGING: g = gain_average[dc][pc][zc];
      EST_DFT: g = gain_dft[dc] + int'(tb_chain::rnd(48 * (meas.log2_fixed(window) - 2304), 8));
      default: g = -4 * lmmse_gain[bank][dc];
    endcase
    n   = g - value.snr;
    gap = (n > b) ? n - b : b - n;
    gap = gap >> 2;
    if (gap > 127) gap = 127;
    return ((n > b) ? n : b) + power_sum[gap];
  endfunction

  function tb_choice_t choose(tb_model model, tb_slot slot, tb_user user, int unsigned sym);
    tb_choice_t choice;
    tb_meas_t value = meas.measure(model, slot, user, sym);
    bit adaptive = user.est_policy == EST_ADAPTIVE;
    bit         possible = value.snr_state != TB_STATE_NONE && value.snr_state != TB_STATE_LOW &&
                           value.ds_state != TB_STATE_NONE;
    bit loaded = image_for(slot, slot.pilot_index(sym)) >= 0;
    bit long_delay;
    int dc;
    int pc;
    int zc;
    classes(user, value, dc, pc, zc, choice.spread, choice.band);

    // Zero each class whose own measurement is not possible
    if (value.snr_state == TB_STATE_NONE || value.snr_state == TB_STATE_LOW) choice.band = 0;
    if (value.ds_state == TB_STATE_NONE) choice.spread = 0;

    // Take the delay class of the bank from the delay spread as measured
    long_delay = value.ds_state == TB_STATE_HIGH ||
        (value.ds_state == TB_STATE_VALID && value.delay_spread >= TB_LONG_DELAY_SPREAD);
    choice.bank = 2 * choice.band + (long_delay ? 1 : 0);

    // Take the least predicted MSE among the estimators available to an adaptive user
    if (adaptive && possible) begin
      int best = 0;
      int best_value = 0;
      choice.reason = TB_WHY_PREDICTED;
      for (int e = EST_LINEAR; e <= EST_LMMSE; e++) begin
        int score;
        if (e == EST_DFT && (!dft_wired || user.prb_count < user.comb_factor())) continue;
        if (e == EST_LMMSE && (!TCE_CFG.en_lmmse || pc != 0 || !loaded)) continue;
        score =
            predicted(e, value, dc, pc, zc, choice.spread, choice.bank, model.fsmooth.window_len);
        if (best == 0 || score < best_value) begin
          best       = e;
          best_value = score;
        end
      end
      choice.est = best;
      return choice;
    end
    choice.reason = adaptive ? TB_WHY_UNMEASURED : TB_WHY_FORCED;
    choice.est    = adaptive ? default_est : int'(user.est_policy);
    if (choice.est < 1 || choice.est > 4) choice.est = EST_LINEAR;

    // Replace what the build or the banks cannot give
    if (choice.est == EST_DFT && !dft_wired) begin
      choice.est    = EST_LINEAR;
      choice.reason = TB_WHY_NO_DFT;
    end else if (choice.est == EST_DFT && user.prb_count < user.comb_factor()) begin
      choice.est    = EST_LINEAR;
      choice.reason = TB_WHY_SMALL;
    end else if (choice.est == EST_LMMSE && !TCE_CFG.en_lmmse) begin
      choice.est    = EST_LINEAR;
      choice.reason = TB_WHY_NO_LMMSE;
    end else if (choice.est == EST_LMMSE && user.group_multi) begin
      choice.est    = EST_LINEAR;
      choice.reason = TB_WHY_DESPREAD;
    end else if (choice.est == EST_LMMSE && !loaded) begin
      choice.est    = EST_LINEAR;
      choice.reason = TB_WHY_NO_BANK;
    end
    return choice;
  endfunction

  // Estimator that shapes a user's stream at one pilot symbol
  function int estimator_of(tb_model model, tb_slot slot, tb_user user, int unsigned sym);
    if (user.est_policy == EST_LINEAR || user.est_policy == EST_AVERAGING) return user.est_policy;
    if (!selection_in_force) return EST_LINEAR;
    return choose(model, slot, user, sym).est;
  endfunction

  // Whether a user's estimates of a pass come from DFT smoothing
  function bit dft_smoothed(tb_model model, tb_slot slot, tb_user user, int unsigned sym);
    if (!selection_in_force) return tb_fsmooth_model::smoothed(user);
    return choose(model, slot, user, sym).est == EST_DFT;
  endfunction

  // ------------------------------------------------------------------
  // Multi-pilot averaging
  // ------------------------------------------------------------------
  function void average(ref int positions[$], ref cplx16_t ls[$][MAX_ANT]);
    cplx16_t averaged[$][MAX_ANT];
    foreach (positions[i]) begin
      int bundle = positions[i] / 24;
      int count = 0;
      longint sum_re[MAX_ANT];
      longint sum_im[MAX_ANT];
      cplx16_t row[MAX_ANT];
      foreach (sum_re[a]) begin
        sum_re[a] = 0;
        sum_im[a] = 0;
      end
      foreach (positions[j]) begin
        if (positions[j] / 24 != bundle) continue;
        count++;
        foreach (sum_re[a]) begin
          sum_re[a] += ls[j][a].re;
          sum_im[a] += ls[j][a].im;
        end
      end
      foreach (row[a]) begin
        row[a].re = 16'((sum_re[a] * (65536 / count) + 32768) >>> 16);
        row[a].im = 16'((sum_im[a] * (65536 / count) + 32768) >>> 16);
      end
      averaged.push_back(row);
    end
    ls = averaged;
  endfunction

  // ------------------------------------------------------------------
  // Per-bundle LMMSE
  // ------------------------------------------------------------------
  function void lmmse(tb_model model, tb_slot slot, tb_user user, int unsigned sym,
                      ref int positions[$], ref cplx16_t ls[$][MAX_ANT], ref tb_est_t out[$]);
    tb_choice_t choice = choose(model, slot, user, sym);
    int unsigned d = user.comb_factor();
    int unsigned o = user.comb_offset;
    int unsigned matrix = $clog2(d) - 1;
    int unsigned taps = 24 / d;
    int image = image_for(slot, slot.pilot_index(sym));
    int a_sc = user.first_sc();
    int b_sc = user.end_sc() - 1;
    for (int bundle = a_sc / 24; bundle <= b_sc / 24; bundle++) begin
      int present[$];
      int index  [$];

      // Find the estimate of each tap, or the nearest present one
      for (int m = 0; m < int'(taps); m++) begin
        int sc = 24 * bundle + o + d * m;
        int found = -1;
        foreach (positions[i]) if (positions[i] == sc) found = i;
        index.push_back(found);
        if (found >= 0) present.push_back(m);
      end
      for (int m = 0; m < int'(taps); m++) begin
        int best = -1;
        if (index[m] >= 0) continue;
        foreach (present[p]) begin
          int distance = (present[p] > m) ? present[p] - m : m - present[p];
          int best_distance = (best > m) ? best - m : m - best;
          if (best < 0 || distance < best_distance) best = present[p];
        end
        index[m] = -2 - best;
      end

      // Apply the matrix row of every subcarrier of the bundle inside the allocation
      for (int k = 0; k < 24; k++) begin
        int sc = 24 * bundle + k;
        tb_est_t est;
        if (sc < a_sc || sc > b_sc) continue;
        est.user  = user.index;
        est.pidx  = slot.pilot_index(sym);
        est.sym   = sym;
        est.sc    = sc;
        est.first = (sc == a_sc);
        est.last  = (sc == b_sc);
        est.cls   = EST_INTERP;
        foreach (positions[i]) if (positions[i] == sc) est.cls = EST_AT_PILOT;
        for (int a = 0; a < int'(MAX_ANT); a++) begin
          longint acc_re = 0;
          longint acc_im = 0;
          for (int m = 0; m < int'(taps); m++) begin
            int source = (index[m] >= 0) ? index[m] : index[-2-index[m]];
            longint c = images[image].coef[choice.bank][matrix][k][o+d*m];
            acc_re += c * ls[source][a].re;
            acc_im += c * ls[source][a].im;
          end
          est.h[a].re = tb_model::sat16((acc_re + 8192) >>> 14);
          est.h[a].im = tb_model::sat16((acc_im + 8192) >>> 14);
        end
        out.push_back(est);
      end
    end
  endfunction

  // ------------------------------------------------------------------
  // Bank images
  // ------------------------------------------------------------------

  // Solve a real linear system in place by Gauss-Jordan elimination with pivoting
  static function void solve_real(ref real m[$][$], ref real rhs[$][$]);
    int n = m.size();
    for (int col = 0; col < n; col++) begin
      int pivot = col;
      for (int r = col + 1; r < n; r++)
      if (m[r][col] * m[r][col] > m[pivot][col] * m[pivot][col]) pivot = r;
      if (pivot != col) begin
        real row  [$] = m[pivot];
        real right[$] = rhs[pivot];
        m[pivot] = m[col];
        m[col] = row;
        rhs[pivot] = rhs[col];
        rhs[col] = right;
      end
      for (int r = 0; r < n; r++) begin
        real factor;
        if (r == col) continue;
        factor = m[r][col] / m[col][col];
        for (int c = 0; c < n; c++) m[r][c] -= factor * m[col][c];
        foreach (rhs[r][c]) rhs[r][c] -= factor * rhs[col][c];
      end
    end
    for (int r = 0; r < n; r++) foreach (rhs[r][c]) rhs[r][c] /= m[r][r];
  endfunction

  // Frequency correlation of a uniform delay profile of width spread, centred on zero
  static function real correlation(real spread, int distance);
    real x = TB_PI * spread * SC_SPACING * real'(distance);
    return (distance == 0 || spread == 0.0) ? 1.0 : $sin(x) / x;
  endfunction

  // LMMSE filters for every bank: SNR class c / 2 and delay class c % 2
  static function tb_bank_image_t design_image(real snr_shift_db, real spread_scale);
    tb_bank_image_t image;
    real snr_db[4] = '{-5.0, 5.0, 15.0, 25.0};
    real spread[2] = '{0.5e-6, 2.0e-6};
    for (int b = 0; b < TB_BANKS; b++) begin
      real noise = $pow(10.0, -(snr_db[b/2] + snr_shift_db) / 10.0);
      real width = spread[b%2] * spread_scale;
      for (int matrix = 0; matrix < 3; matrix++) begin
        int d = 2 << matrix;
        for (int k = 0; k < 24; k++) for (int j = 0; j < 24; j++) image.coef[b][matrix][k][j] = 0;
        for (int o = 0; o < d; o++) begin
          real rpp[$][$];
          real rhs[$][$];
          int taps = 24 / d;

          // W^T = (Rpp + noise I)^-1 Rph, one column per output row
          for (int i = 0; i < taps; i++) begin
            real row  [$];
            real right[$];
            for (int j = 0; j < taps; j++) begin
              row.push_back(correlation(width, d * (i - j)) + ((i == j) ? noise : 0.0));
            end
            for (int k = 0; k < 24; k++) right.push_back(correlation(width, o + d * i - k));
            rpp.push_back(row);
            rhs.push_back(right);
          end
          solve_real(rpp, rhs);
          for (int i = 0; i < taps; i++) begin
            for (int k = 0; k < 24; k++) begin
              int c = int'($floor(rhs[i][k] * 16384.0 + 0.5));
              if (c > 32767) c = 32767;
              if (c < -32768) c = -32768;
              image.coef[b][matrix][k][o+d*i] = c;
            end
          end
        end
      end
    end
    return image;
  endfunction

  // Take an image that the host wrote to memory, once its load has completed
  function void loaded_from(tb_axi_mem mem, addr_t base);
    tb_bank_image_t image;
    for (int row = 0; row < 3 * 24 * TB_BANKS; row++) begin
      for (int beat = 0; beat < 3; beat++) begin
        logic [127:0] data = mem.read_line(base + addr_t'(16 * (3 * row + beat)));
        for (int lane = 0; lane < 8; lane++) begin
          logic signed [15:0] coef = data[16*lane+:16];
          image.coef[row/72][(row/24)%3][row%24][8*beat+lane] = int'(coef);
        end
      end
    end
    images.push_back(image);
    current_image = images.size() - 1;
  endfunction

  // Write an image into memory in the layout of the interface page
  static function void write_image(tb_axi_mem mem, addr_t base, ref tb_bank_image_t image);
    for (int b = 0; b < TB_BANKS; b++) begin
      for (int matrix = 0; matrix < 3; matrix++) begin
        for (int k = 0; k < 24; k++) begin
          int row = 72 * b + 24 * matrix + k;
          for (int beat = 0; beat < 3; beat++) begin
            logic [127:0] data = '0;
            for (int lane = 0; lane < 8; lane++) begin
              data[16*lane+:16] = 16'(image.coef[b][matrix][k][8*beat+lane]);
            end
            mem.write_line(base + addr_t'(16 * (3 * row + beat)), data);
          end
        end
      end
    end
  endfunction
endclass

// One est_choice entry as it was written
typedef struct {
  int              ctx;
  int              slot;
  int              user;
  int              pidx;
  est_choice_t     entry;
  longint unsigned cycle;
} tb_choice_obs_t;

// Monitor of the est_choice table: every entry that turns valid or changes while valid
class tb_choice_monitor;
  virtual tce_tb_if vif;
  tb_choice_obs_t   seen[$];

  function new(virtual tce_tb_if vif);
    this.vif = vif;
  endfunction

  task run();
    est_choice_tab_t last = '0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        last = '0;
        continue;
      end
      if (vif.est_choice == last) continue;
      for (int c = 0; c < NUM_CTX; c++) begin
        for (int u = 0; u < MAX_USERS; u++) begin
          for (int p = 0; p < MAX_PILOT_SYMS; p++) begin
            est_choice_t now = vif.est_choice[c][u][p];
            tb_choice_obs_t obs;
            if (!now.valid || now == last[c][u][p]) continue;
            obs.ctx   = c;
            obs.slot  = int'(vif.ctx_slot[c]);
            obs.user  = u;
            obs.pidx  = p;
            obs.entry = now;
            obs.cycle = vif.cycle;
            seen.push_back(obs);
          end
        end
      end
      last = vif.est_choice;
    end
  endtask
endclass
