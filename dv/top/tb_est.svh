// Estimator choice, multi-pilot averaging and per-bundle LMMSE

typedef struct {
  int est;
  int reason;
  int cls;
  int bank;
} tb_choice_t;

// Reason codes of a choice, registers and reset values of the interface page
localparam int TB_BANKS = 8;
localparam int TB_WHY_FORCED = 0;
localparam int TB_WHY_CLASS = 1;
localparam int TB_WHY_NO_DFT = 2;
localparam int TB_WHY_NO_LMMSE = 3;
localparam int TB_WHY_DESPREAD = 4;
localparam int TB_WHY_NO_BANK = 5;
localparam int TB_WHY_SMALL = 6;
localparam logic [11:0] TB_REG_EST_SNR_THRESH_A = 12'h0B0;
localparam logic [11:0] TB_REG_EST_SNR_THRESH_B = 12'h0B4;
localparam logic [11:0] TB_REG_EST_DELAY_THRESH = 12'h0B8;
localparam logic [11:0] TB_REG_EST_CLASS_MAP = 12'h0BC;
localparam logic [11:0] TB_REG_BANK_ADDR_LO = 12'h0C0;
localparam logic [11:0] TB_REG_BANK_ADDR_HI = 12'h0C4;
localparam logic [11:0] TB_REG_BANK_CTRL = 12'h0C8;
localparam logic [11:0] TB_REG_BANK_STATUS = 12'h0CC;
localparam logic [11:0] TB_REG_REPORT_CTRL = 12'h0D0;
localparam logic [11:0] TB_REG_CNT_REPORTS = 12'h0D4;
localparam logic [11:0] TB_REG_CNT_REPORT_DROP = 12'h0D8;
localparam logic [31:0] TB_SNR_THRESH_A_RESET = 32'h00A0_0000;
localparam logic [31:0] TB_SNR_THRESH_B_RESET = 32'h0000_0140;
localparam logic [31:0] TB_DELAY_THRESH_RESET = 32'd61;
localparam logic [31:0] TB_CLASS_MAP_RESET = 32'h1144_3232;

// One LMMSE bank image: bank, comb factor index, output row, weight column
typedef struct {int coef[TB_BANKS][3][24][24];} tb_bank_image_t;

localparam addr_t BANK_IMAGE_BASE = 40'h00_5000_0000;

class tb_est;
  tb_meas                meas;
  int unsigned           num_antennas;

  // Parts of the estimator page in force at the top level
  bit                    selection_in_force     = 1'b1;
  bit                    dft_wired              = 1'b1;
  bit                    report_choice          = 1'b1;

  // Selection registers as the test wrote them
  int                    snr_thresh        [3];
  int                    delay_thresh;
  logic           [31:0] class_map;

  // Bank images loaded so far, and the one in use for each slot and pilot index
  tb_bank_image_t        images            [$];
  int                    current_image          = -1;
  int                    image_at[int];

  function new();
    meas         = new();
    num_antennas = TCE_CFG.num_antennas;
    set_thresholds(TB_SNR_THRESH_A_RESET, TB_SNR_THRESH_B_RESET, TB_DELAY_THRESH_RESET,
                   TB_CLASS_MAP_RESET);
  endfunction

  function void set_thresholds(logic [31:0] word_a, logic [31:0] word_b, logic [31:0] delay_word,
                               logic [31:0] map);
    logic signed [11:0] t0 = word_a[11:0];
    logic signed [11:0] t1 = word_a[27:16];
    logic signed [11:0] t2 = word_b[11:0];
    snr_thresh[0] = int'(t0);
    snr_thresh[1] = int'(t1);
    snr_thresh[2] = int'(t2);
    delay_thresh  = int'(delay_word[11:0]);
    class_map     = map;
  endfunction

  function int image_for(tb_slot slot, int unsigned pidx);
    int k = int'(slot.slot) * 4 + int'(pidx);
    return image_at.exists(k) ? image_at[k] : current_image;
  endfunction

  // ------------------------------------------------------------------
  // Choice per user and pilot symbol
  // ------------------------------------------------------------------
  function tb_choice_t choose(tb_model model, tb_slot slot, tb_user user, int unsigned sym);
    tb_choice_t choice;
    tb_meas_t   value = meas.measure(model, slot, user, sym);
    int         snr_class = 0;
    bit         adaptive = user.est_policy == EST_ADAPTIVE;
    for (int t = 0; t < 3; t++) if (value.snr >= snr_thresh[t]) snr_class++;
    choice.cls    = 2 * snr_class + ((value.delay_spread >= delay_thresh) ? 1 : 0);
    choice.bank   = choice.cls;
    choice.reason = adaptive ? TB_WHY_CLASS : TB_WHY_FORCED;
    choice.est    = adaptive ? int'(class_map[4*choice.cls+:4]) : int'(user.est_policy);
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
    end else if (choice.est == EST_LMMSE && image_for(slot, slot.pilot_index(sym)) < 0) begin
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
