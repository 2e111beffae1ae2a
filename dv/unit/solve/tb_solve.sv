// Solver testbench

// The double-precision reference mixes int, longint and real, and the
// drivers use blocking assignments at the falling edge, so these warnings do
// not point at design faults.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off REALCVT */
/* verilator lint_off UNDRIVEN */
module tb_solve;
  import tce_pkg::*;

  localparam tce_cfg_t CFG = TCE_CFG;
  localparam int NA = CFG.num_antennas;
  localparam int NL = MAX_LAYERS;
  localparam int NCOV = 36;
  localparam longint WATCHDOG_CYCLES = 100000;
  localparam real REL_PIVOT = 2.0 ** -14;
  localparam real ERR_PIVOT = 2.0 ** -12;
  localparam real W_PMIN = 2.0 ** -10;
  localparam real NV_PMIN = 2.0 ** -8;
  localparam real NV_DB = 0.1;
  localparam real UNRESOLVED = 2.0 ** -16;
  localparam int MODEL_CHECK = 600;
  localparam int IRC_FLOOR_EXP = -30;
`ifdef TCE_BUILD_REDUCED
  localparam string VECTORS = "dv/tests/cases/solve/vectors_reduced.txt";
  localparam string VECTOR_ARGS = "--count 190 --seed 2 --en-irc 0";
`else
  localparam string VECTORS = "dv/tests/cases/solve/vectors_default.txt";
  localparam string VECTOR_ARGS = "--count 380 --seed 1 --en-irc 1";
`endif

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

  int     errors;
  longint cycle;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic real absr(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // --------------------------------------------------------------------------
  // Segment item
  // --------------------------------------------------------------------------
  class seg_item;
    int id;
    int modes[NL];
    int valid;
    int eh;
    int nm;
    int ne;
    int ec;
    int h_re[NL][MAX_ANT];
    int h_im[NL][MAX_ANT];
    int cov_re[NCOV];
    int cov_im[NCOV];
    bit exact;
    int exp_fallback;
    int exp_w_exp[NL];
    int exp_w_re[NL][MAX_ANT];
    int exp_w_im[NL][MAX_ANT];
    int exp_nv_mant[NL];
    int exp_nv_exp[NL];
    bit exp_sat;
    seg_rec_t rec;
    bit dropped;
    bit output_seen;
    bit out_fallback;
    bit event_seen;
    string kind;

    // Fill the stream record with tags and the users that carry each mode
    function void build(int ctx, int serial);
      rec = '0;
      rec.ctx = ctx_t'(ctx);
      rec.pidx = pidx_t'($urandom_range(0, 3));
      rec.sym = sym_t'(serial % 14);
      rec.seg = seg_t'(serial % 169);
      rec.entry.prb_first = prb_t'($urandom_range(0, 272));
      rec.entry.prb_count = 2'($urandom_range(1, 2));
      rec.entry.sym_first = sym_t'($urandom_range(0, 3));
      rec.entry.sym_last = sym_t'($urandom_range(10, 13));
      for (int l = 0; l < NL; l++) begin
        rec.entry.layer_valid[l] = valid[l];
        rec.entry.layer_user[l] = user_t'(4 * l + modes[l]);
        rec.entry.layer_port[l] = port_t'(l);
        rec.phase_step[l] = phase_t'($urandom());
        rec.layer_fault[l] = ($urandom_range(0, 9) == 0);
        for (int a = 0; a < MAX_ANT; a++) begin
          rec.h_mean[l][a].re = 16'(h_re[l][a]);
          rec.h_mean[l][a].im = 16'(h_im[l][a]);
        end
      end
      rec.h_exp = bfp_exp_t'(eh);
      rec.noise_mant = mant_t'(nm);
      rec.noise_exp = bfp_exp_t'(ne);
      if (CFG.en_irc) begin
        for (int k = 0; k < NCOV; k++) begin
          rec.cov[k].re = 24'(cov_re[k]);
          rec.cov[k].im = 24'(cov_im[k]);
        end
        rec.cov_exp = bfp_exp_t'(ec);
      end
      rec.last = ($urandom_range(0, 7) == 0);
    endfunction

    function int segment_mode();
      bit irc_any;
      bit mmse_any;
      irc_any  = 0;
      mmse_any = 0;
      for (int l = 0; l < NL; l++) begin
        if (valid[l] && modes[l] == 2) irc_any = 1;
        if (valid[l] && (modes[l] == 1 || modes[l] == 2)) mmse_any = 1;
      end
      if (irc_any && CFG.en_irc) return 2;
      if (mmse_any) return 1;
      return 0;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Random segments, drawn in double precision and quantized
  // --------------------------------------------------------------------------
  class seg_gen;
    static function real uniform();
      return (real'($urandom_range(1, 1 << 30))) / real'(1 << 30);
    endfunction

    static function real normal();
      return $sqrt(-2.0 * $ln(uniform())) * $cos(6.283185307179586 * uniform());
    endfunction

    // Exponent that fits the peak into the given mantissa width
    static function int fit_exp(real peak, int bits);
      if (peak == 0.0) return 0;
      return int'($ceil($ln(peak / (2.0 ** (bits - 1) - 1.0)) / $ln(2.0)));
    endfunction

    static function seg_item make(string kind, int mode);
      seg_item item;
      real h_re[NL][MAX_ANT];
      real h_im[NL][MAX_ANT];
      real r_re[MAX_ANT][MAX_ANT];
      real r_im[MAX_ANT][MAX_ANT];
      real v_re[MAX_ANT];
      real v_im[MAX_ANT];
      real scale;
      real noise;
      real snr_db;
      real inr_db;
      real peak;
      real power;
      int layers;
      int interferers;
      int first;
      int second;
      int steps;

      item = new();
      item.kind = kind;
      layers = $urandom_range(1, NL);
      if (kind == "full") layers = NL;
      if (kind == "weak" && layers < 2) layers = 2;
      item.valid = 0;
      while ($countones(item.valid) < layers) item.valid |= 1 << $urandom_range(0, NL - 1);
      for (int l = 0; l < NL; l++)
      item.modes[l] = (kind == "zero_cov" || kind == "rounding") ? 2 : mode;
      if (kind == "mixed") begin
        for (int l = 0; l < NL; l++) item.modes[l] = $urandom_range(0, 3);
      end
      snr_db = -5.0 + 45.0 * uniform();
      inr_db = 45.0 * uniform();
      interferers = $urandom_range(0, 3);
      scale = 2.0 ** (-40.0 + 80.0 * uniform());

      // Keep a retry or fallback near full scale, where its noise lies above the IRC loading floor
      if (kind == "retry" || kind == "fallback") scale = 2.0 ** (-2.0 + 4.0 * uniform());
      for (int l = 0; l < NL; l++) begin
        for (int a = 0; a < MAX_ANT; a++) begin
          h_re[l][a] = (a < NA) ? normal() * scale / $sqrt(2.0) : 0.0;
          h_im[l][a] = (a < NA) ? normal() * scale / $sqrt(2.0) : 0.0;
        end
      end

      // Nearly collinear layers
      if ((kind == "retry" || kind == "fallback") && layers >= 2) begin
        real phase;
        real eps;
        first  = -1;
        second = -1;
        for (int l = 0; l < NL; l++) begin
          if (item.valid[l] && first < 0) first = l;
          else if (item.valid[l] && second < 0) second = l;
        end
        phase = 6.283185307179586 * uniform();
        eps   = scale * (10.0 ** (-5.0 + 3.0 * uniform()));
        for (int a = 0; a < NA; a++) begin
          h_re[second][a] = h_re[first][a] * $cos(phase) - h_im[first][a] * $sin(phase) +
              eps * normal();
          h_im[second][a] = h_re[first][a] * $sin(phase) + h_im[first][a] * $cos(phase) +
              eps * normal();
        end
        snr_db = (kind == "retry") ? 34.0 + 8.0 * uniform() : 50.0 + 20.0 * uniform();
      end

      // Layers up to 40 dB below the first, one of them nearly collinear with it
      if (kind == "weak") begin
        real phase;
        real rho;
        first  = -1;
        second = -1;
        for (int l = 0; l < NL; l++) begin
          if (item.valid[l] && first < 0) first = l;
          else if (item.valid[l] && second < 0) second = l;
        end
        phase = 6.283185307179586 * uniform();
        rho   = 0.9 + 0.095 * uniform();
        for (int a = 0; a < NA; a++) begin
          h_re[second][a] = rho * (h_re[first][a] * $cos(phase) - h_im[first][a] * $sin(phase)) +
              $sqrt(1.0 - rho * rho) * h_re[second][a];
          h_im[second][a] = rho * (h_re[first][a] * $sin(phase) + h_im[first][a] * $cos(phase)) +
              $sqrt(1.0 - rho * rho) * h_im[second][a];
        end
        for (int l = 0; l < NL; l++) begin
          real gain;
          gain = (l == first) ? 1.0 : 10.0 ** (-2.0 * uniform());
          for (int a = 0; a < NA; a++) begin
            h_re[l][a] *= gain;
            h_im[l][a] *= gain;
          end
        end
        snr_db = 40.0 + 30.0 * uniform();
        interferers = 0;
        if (mode == 0) for (int l = 0; l < NL; l++) item.modes[l] = 1;
      end
      noise = scale * scale * (10.0 ** (-snr_db / 10.0));

      // Interference plus noise
      for (int i = 0; i < MAX_ANT; i++) begin
        for (int j = 0; j < MAX_ANT; j++) begin
          r_re[i][j] = (i == j) ? noise : 0.0;
          r_im[i][j] = 0.0;
        end
      end
      if (kind == "singular") begin
        r_re[0][0] = 0.0;
        for (int i = 0; i < MAX_ANT; i++) r_re[i][i] = 0.0;
        interferers = 1;
        inr_db = 0.0;
        if ($urandom_range(0, 1) == 1) noise = 0.0;
      end
      power = (kind == "singular") ? scale * scale : noise * (10.0 ** (inr_db / 10.0));
      for (int n = 0; n < interferers; n++) begin
        for (int a = 0; a < MAX_ANT; a++) begin
          v_re[a] = (a < NA) ? normal() / $sqrt(2.0) : 0.0;
          v_im[a] = (a < NA) ? normal() / $sqrt(2.0) : 0.0;
        end
        for (int i = 0; i < MAX_ANT; i++) begin
          for (int j = 0; j < MAX_ANT; j++) begin
            r_re[i][j] += power * (v_re[i] * v_re[j] + v_im[i] * v_im[j]);
            r_im[i][j] += power * (v_im[i] * v_re[j] - v_re[i] * v_im[j]);
          end
        end
      end
      if (kind == "near_singular") begin
        for (int i = 0; i < MAX_ANT; i++) r_re[i][i] -= noise * 0.999;
      end

      // Zero covariance sums, with the noise of the record or none
      if (kind == "zero_cov") begin
        for (int i = 0; i < MAX_ANT; i++) begin
          for (int j = 0; j < MAX_ANT; j++) begin
            r_re[i][j] = 0.0;
            r_im[i][j] = 0.0;
          end
        end
        if ($urandom_range(0, 1) == 1) noise = 0.0;
      end

      // Noiseless input, nearly collinear layers and the rounding of a few REs
      if (kind == "rounding") begin
        real rho;
        real phase;
        first  = -1;
        second = -1;
        for (int l = 0; l < NL; l++) begin
          if (item.valid[l] && first < 0) first = l;
          else if (item.valid[l] && second < 0) second = l;
        end
        if (second >= 0) begin
          phase = 6.283185307179586 * uniform();
          rho   = 0.99 + 0.009 * uniform();
          for (int a = 0; a < NA; a++) begin
            h_re[second][a] = rho * (h_re[first][a] * $cos(phase) - h_im[first][a] * $sin(phase)) +
                $sqrt(1.0 - rho * rho) * h_re[second][a];
            h_im[second][a] = rho * (h_re[first][a] * $sin(phase) + h_im[first][a] * $cos(phase)) +
                $sqrt(1.0 - rho * rho) * h_im[second][a];
          end
        end
        peak = 0.0;
        for (int l = 0; l < NL; l++) begin
          for (int a = 0; a < NA; a++) begin
            if (absr(h_re[l][a]) > peak) peak = absr(h_re[l][a]);
            if (absr(h_im[l][a]) > peak) peak = absr(h_im[l][a]);
          end
        end
        scale = (2.0 ** (-5.0 + 3.0 * uniform())) / peak;
        for (int l = 0; l < NL; l++) begin
          for (int a = 0; a < NA; a++) begin
            h_re[l][a] *= scale;
            h_im[l][a] *= scale;
          end
        end
        for (int i = 0; i < MAX_ANT; i++) begin
          for (int j = 0; j < MAX_ANT; j++) begin
            r_re[i][j] = 0.0;
            r_im[i][j] = 0.0;
          end
        end
        steps = $urandom_range(1, 2);
        for (int n = 0; n < steps; n++) begin
          for (int a = 0; a < MAX_ANT; a++) begin
            v_re[a] = (a < NA) ? (2.0 * uniform() - 1.0) * (2.0 ** -15) : 0.0;
            v_im[a] = (a < NA) ? (2.0 * uniform() - 1.0) * (2.0 ** -15) : 0.0;
          end
          for (int i = 0; i < MAX_ANT; i++) begin
            for (int j = 0; j < MAX_ANT; j++) begin
              r_re[i][j] += 0.5 * (v_re[i] * v_re[j] + v_im[i] * v_im[j]);
              r_im[i][j] += 0.5 * (v_im[i] * v_re[j] - v_re[i] * v_im[j]);
            end
          end
        end
        noise = 0.0;
        for (int i = 0; i < NA; i++) noise += r_re[i][i] / (2.0 * NA);
      end

      quantize(item, h_re, h_im, r_re, r_im, noise);
      item.exact = 0;
      return item;
    endfunction

    // Quantize a drawn segment into record fields
    static function void quantize(seg_item item, real h_re[NL][MAX_ANT], real h_im[NL][MAX_ANT],
                                  real r_re[MAX_ANT][MAX_ANT], real r_im[MAX_ANT][MAX_ANT],
                                  real noise);
      real peak;
      int  k;

      // Quantize the channel
      peak = 0.0;
      for (int l = 0; l < NL; l++) begin
        for (int a = 0; a < MAX_ANT; a++) begin
          if (absr(h_re[l][a]) > peak) peak = absr(h_re[l][a]);
          if (absr(h_im[l][a]) > peak) peak = absr(h_im[l][a]);
        end
      end
      item.eh = fit_exp(peak, 16);
      for (int l = 0; l < NL; l++) begin
        for (int a = 0; a < MAX_ANT; a++) begin
          item.h_re[l][a] = $rtoi($floor(h_re[l][a] / (2.0 ** item.eh) + 0.5));
          item.h_im[l][a] = $rtoi($floor(h_im[l][a] / (2.0 ** item.eh) + 0.5));
        end
      end

      // Quantize the upper triangle of the covariance
      peak = 0.0;
      for (int i = 0; i < MAX_ANT; i++) begin
        for (int j = i; j < MAX_ANT; j++) begin
          if (absr(r_re[i][j]) > peak) peak = absr(r_re[i][j]);
          if (absr(r_im[i][j]) > peak) peak = absr(r_im[i][j]);
        end
      end
      item.ec = fit_exp(peak, 24);
      if (item.kind == "zero_cov" && $urandom_range(0, 3) == 0)
        item.ec = $urandom_range(0, 40) - 20;
      k = 0;
      for (int i = 0; i < MAX_ANT; i++) begin
        for (int j = i; j < MAX_ANT; j++) begin
          item.cov_re[k] = $rtoi($floor(r_re[i][j] / (2.0 ** item.ec) + 0.5));
          item.cov_im[k] = (i == j) ? 0 : $rtoi($floor(r_im[i][j] / (2.0 ** item.ec) + 0.5));
          k++;
        end
      end

      // Noise mantissa and exponent
      if (noise > 0.0) begin
        item.ne = int'($floor($ln(noise) / $ln(2.0))) - 15;
        item.nm = $rtoi($floor(noise / (2.0 ** item.ne) + 0.5));
        if (item.nm > 65535) item.nm = 65535;
      end else begin
        item.ne = $urandom_range(0, 127) - 64;
        item.nm = 0;
      end
      if (item.eh > 63 || item.eh < -64 || item.ne > 63 || item.ne < -64
          || item.ec > 63 || item.ec < -64) begin
        item.eh = 0;
        item.ne = -20;
        item.ec = 0;
      end
    endfunction

    // Noiseless segment of two nearly collinear layers on antennas 0 and 1,
    // whose covariance holds the rounding step of one pair of REs
    static function seg_item noiseless(int index);
      seg_item item;
      real     h_re   [     NL] [MAX_ANT];
      real     h_im   [     NL] [MAX_ANT];
      real     r_re   [MAX_ANT] [MAX_ANT];
      real     r_im   [MAX_ANT] [MAX_ANT];
      real     step_re[      2];
      real     step_im[      2];
      real     noise;
      real     cosine;
      real     sine;
      item = new();
      item.kind = "noiseless";
      item.valid = 4'b0011;
      for (int l = 0; l < NL; l++) item.modes[l] = 2;
      for (int l = 0; l < NL; l++) begin
        for (int a = 0; a < MAX_ANT; a++) begin
          h_re[l][a] = 0.0;
          h_im[l][a] = 0.0;
        end
      end

      // Take the channels of a default or a two-antenna case
      if (index % 2 == 0) begin
        h_re[0][0] = -0.007908;
        h_im[0][0] = 0.092689;
        h_re[0][1] = -0.113168;
        h_im[0][1] = 0.043691;
        h_re[1][0] = 0.072605;
        h_im[1][0] = -0.011663;
        h_re[1][1] = 0.035828;
        h_im[1][1] = 0.083992;
      end else begin
        cosine = $cos(6.283185307179586 * 0.37);
        sine = $sin(6.283185307179586 * 0.37);
        h_re[0][0] = 0.1;
        h_re[0][1] = 0.1 * cosine;
        h_im[0][1] = 0.1 * sine;
        h_re[1][0] = 0.1 * (0.995 + 0.0999);
        h_re[1][1] = 0.1 * (0.995 - 0.0999) * cosine;
        h_im[1][1] = 0.1 * (0.995 - 0.0999) * sine;
      end

      // Form the covariance of one rounding step of up to one LSB a part
      for (int a = 0; a < 2; a++) begin
        real n;
        n = real'(2 * index + a + 1);
        step_re[a] = (2.0 * (0.6180339887 * n - $floor(0.6180339887 * n)) - 1.0) * (2.0 ** -15);
        step_im[a] = (2.0 * (0.4142135623 * n - $floor(0.4142135623 * n)) - 1.0) * (2.0 ** -15);
      end
      for (int i = 0; i < MAX_ANT; i++) begin
        for (int j = 0; j < MAX_ANT; j++) begin
          r_re[i][j] = 0.0;
          r_im[i][j] = 0.0;
          if (i < 2 && j < 2) begin
            r_re[i][j] = 0.5 * (step_re[i] * step_re[j] + step_im[i] * step_im[j]);
            r_im[i][j] = 0.5 * (step_im[i] * step_re[j] - step_re[i] * step_im[j]);
          end
        end
      end
      noise = (r_re[0][0] + r_re[1][1]) / 16.0;
      quantize(item, h_re, h_im, r_re, r_im, noise);
      item.exact = 0;
      return item;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Double-precision reference solve
  // --------------------------------------------------------------------------
  class ref_solve;
    real h_re[MAX_ANT][NL];
    real h_im[MAX_ANT][NL];
    real noise;
    real w_re[NL][MAX_ANT];
    real w_im[NL][MAX_ANT];
    real nv[NL];
    real min_rel_pivot;
    real min_abs_pivot;
    real whitened[NL];
    bit ok;

    // Invert a Hermitian positive matrix in place by Gauss-Jordan
    static function void invert(int n, ref real a_re[MAX_ANT][MAX_ANT],
                                ref real a_im[MAX_ANT][MAX_ANT]);
      real b_re[MAX_ANT][MAX_ANT];
      real b_im[MAX_ANT][MAX_ANT];
      for (int i = 0; i < n; i++) begin
        for (int j = 0; j < n; j++) begin
          b_re[i][j] = (i == j) ? 1.0 : 0.0;
          b_im[i][j] = 0.0;
        end
      end
      for (int c = 0; c < n; c++) begin
        real p_re;
        real p_im;
        real den;
        real q_re;
        real q_im;
        p_re = a_re[c][c];
        p_im = a_im[c][c];
        den  = p_re * p_re + p_im * p_im;
        q_re = p_re / den;
        q_im = -p_im / den;
        for (int j = 0; j < n; j++) begin
          real t_re;
          real t_im;
          t_re = a_re[c][j] * q_re - a_im[c][j] * q_im;
          t_im = a_re[c][j] * q_im + a_im[c][j] * q_re;
          a_re[c][j] = t_re;
          a_im[c][j] = t_im;
          t_re = b_re[c][j] * q_re - b_im[c][j] * q_im;
          t_im = b_re[c][j] * q_im + b_im[c][j] * q_re;
          b_re[c][j] = t_re;
          b_im[c][j] = t_im;
        end
        for (int i = 0; i < n; i++) begin
          real f_re;
          real f_im;
          if (i == c) continue;
          f_re = a_re[i][c];
          f_im = a_im[i][c];
          for (int j = 0; j < n; j++) begin
            a_re[i][j] -= f_re * a_re[c][j] - f_im * a_im[c][j];
            a_im[i][j] -= f_re * a_im[c][j] + f_im * a_re[c][j];
            b_re[i][j] -= f_re * b_re[c][j] - f_im * b_im[c][j];
            b_im[i][j] -= f_re * b_im[c][j] + f_im * b_re[c][j];
          end
        end
      end
      for (int i = 0; i < n; i++) begin
        for (int j = 0; j < n; j++) begin
          a_re[i][j] = b_re[i][j];
          a_im[i][j] = b_im[i][j];
        end
      end
    endfunction

    // Smallest Cholesky pivot over its own diagonal entry
    static function real rel_pivot(int n, real a_re[MAX_ANT][MAX_ANT], real a_im[MAX_ANT][MAX_ANT],
                                   output real abs_pivot);
      real l_re[MAX_ANT][MAX_ANT];
      real l_im[MAX_ANT][MAX_ANT];
      real smallest;
      real largest;
      smallest  = 1.0;
      largest   = 0.0;
      abs_pivot = 1.0;
      for (int j = 0; j < n; j++) if (a_re[j][j] > largest) largest = a_re[j][j];
      for (int j = 0; j < n; j++) begin
        real d;
        d = a_re[j][j];
        for (int k = 0; k < j; k++) d -= l_re[j][k] * l_re[j][k] + l_im[j][k] * l_im[j][k];
        if (a_re[j][j] <= 0.0 || d <= 0.0) begin
          abs_pivot = 0.0;
          return 0.0;
        end
        if (d / largest < abs_pivot) abs_pivot = d / largest;
        if (d / a_re[j][j] < smallest) smallest = d / a_re[j][j];
        l_re[j][j] = $sqrt(d);
        l_im[j][j] = 0.0;
        for (int i = j + 1; i < n; i++) begin
          real s_re;
          real s_im;
          s_re = a_re[i][j];
          s_im = a_im[i][j];
          for (int k = 0; k < j; k++) begin
            s_re -= l_re[i][k] * l_re[j][k] + l_im[i][k] * l_im[j][k];
            s_im -= l_im[i][k] * l_re[j][k] - l_re[i][k] * l_im[j][k];
          end
          l_re[i][j] = s_re / l_re[j][j];
          l_im[i][j] = s_im / l_re[j][j];
        end
      end
      return smallest;
    endfunction

    // Channel and noise of an item, with the noise floor of the page
    function void load(seg_item item);
      int  largest;
      int  shift;
      real floor_value;
      largest = 0;
      for (int l = 0; l < NL; l++) begin
        for (int a = 0; a < NA; a++) begin
          if (item.valid[l] && absr(item.h_re[l][a]) > largest) largest = absr(item.h_re[l][a]);
          if (item.valid[l] && absr(item.h_im[l][a]) > largest) largest = absr(item.h_im[l][a]);
        end
      end
      shift = 0;
      while (largest > 0 && (largest << (shift + 1)) < 32768) shift++;
      for (int a = 0; a < MAX_ANT; a++) begin
        for (int l = 0; l < NL; l++) begin
          h_re[a][l] = (a < NA && item.valid[l]) ? item.h_re[l][a] * (2.0 ** item.eh) : 0.0;
          h_im[a][l] = (a < NA && item.valid[l]) ? item.h_im[l][a] * (2.0 ** item.eh) : 0.0;
        end
      end
      noise = item.nm * (2.0 ** item.ne);
      floor_value = 2.0 ** (2 * (item.eh - shift) - 10);
      if (noise < floor_value) noise = floor_value;
    endfunction

    // MMSE or IRC weights with the loading of a pass
    function void solve_pass(seg_item item, int pass, bit irc);
      real r_re[MAX_ANT][MAX_ANT];
      real r_im[MAX_ANT][MAX_ANT];
      real m_re[MAX_ANT][MAX_ANT];
      real m_im[MAX_ANT][MAX_ANT];
      real g_re[MAX_ANT][NL];
      real g_im[MAX_ANT][NL];
      real t_re[NL][MAX_ANT];
      real t_im[NL][MAX_ANT];
      real loading;
      int k;
      load(item);
      loading = noise * ((pass == 0) ? (irc ? 2.0 ** -4 : 0.0) : 8.0);
      if (irc && loading < 2.0 ** (IRC_FLOOR_EXP + ((pass == 0) ? 0 : 7)))
        loading = 2.0 ** (IRC_FLOOR_EXP + ((pass == 0) ? 0 : 7));
      for (int i = 0; i < NA; i++) begin
        for (int j = 0; j < NA; j++) begin
          r_re[i][j] = 0.0;
          r_im[i][j] = 0.0;
        end
      end
      if (irc) begin
        k = 0;
        for (int i = 0; i < NA; i++) begin
          for (int j = i; j < MAX_ANT; j++) begin
            if (j < NA) begin
              r_re[i][j] = item.cov_re[k] * (2.0 ** item.ec);
              r_im[i][j] = item.cov_im[k] * (2.0 ** item.ec);
              r_re[j][i] = r_re[i][j];
              r_im[j][i] = -r_im[i][j];
            end
            k++;
          end
          if (r_re[i][i] < 0.0) r_re[i][i] = 0.0;
          r_im[i][i] = 0.0;
        end
      end else begin
        for (int i = 0; i < NA; i++) r_re[i][i] = noise;
      end
      for (int i = 0; i < NA; i++) r_re[i][i] += loading;
      min_rel_pivot = rel_pivot(NA, r_re, r_im, min_abs_pivot);
      ok = min_rel_pivot > 0.0;
      if (!ok) return;
      invert(NA, r_re, r_im);

      // G = R^-1 H
      for (int a = 0; a < NA; a++) begin
        for (int l = 0; l < NL; l++) begin
          g_re[a][l] = 0.0;
          g_im[a][l] = 0.0;
          for (int b = 0; b < NA; b++) begin
            g_re[a][l] += r_re[a][b] * h_re[b][l] - r_im[a][b] * h_im[b][l];
            g_im[a][l] += r_re[a][b] * h_im[b][l] + r_im[a][b] * h_re[b][l];
          end
        end
      end

      // M = H^H R^-1 H + I over the valid layers, unit rows elsewhere
      for (int l = 0; l < NL; l++) begin
        for (int m = 0; m < NL; m++) begin
          m_re[l][m] = 0.0;
          m_im[l][m] = 0.0;
          for (int a = 0; a < NA; a++) begin
            m_re[l][m] += h_re[a][l] * g_re[a][m] + h_im[a][l] * g_im[a][m];
            m_im[l][m] += h_re[a][l] * g_im[a][m] - h_im[a][l] * g_re[a][m];
          end
          if (l == m) whitened[l] = m_re[l][m];
          if (l == m) m_re[l][m] += 1.0;
        end
      end
      begin
        real p;
        real p_abs;
        p = rel_pivot(NL, m_re, m_im, p_abs);
        if (p < min_rel_pivot) min_rel_pivot = p;
        if (p_abs < min_abs_pivot) min_abs_pivot = p_abs;
      end
      invert(NL, m_re, m_im);

      // W = M^-1 (R^-1 H)^H and nv = diag(M^-1)
      for (int l = 0; l < NL; l++) begin
        for (int a = 0; a < MAX_ANT; a++) begin
          t_re[l][a] = g_re[a][l];
          t_im[l][a] = -g_im[a][l];
        end
      end
      for (int l = 0; l < NL; l++) begin
        nv[l] = m_re[l][l];
        for (int a = 0; a < MAX_ANT; a++) begin
          w_re[l][a] = 0.0;
          w_im[l][a] = 0.0;
          if (a >= NA) continue;
          for (int m = 0; m < NL; m++) begin
            w_re[l][a] += m_re[l][m] * t_re[m][a] - m_im[l][m] * t_im[m][a];
            w_im[l][a] += m_re[l][m] * t_im[m][a] + m_im[l][m] * t_re[m][a];
          end
        end
      end
    endfunction

    // MRC weights
    function void solve_mrc(seg_item item);
      load(item);
      ok = 1;
      min_rel_pivot = 1.0;
      min_abs_pivot = 1.0;
      for (int l = 0; l < NL; l++) whitened[l] = 1.0;
      for (int l = 0; l < NL; l++) begin
        real energy;
        energy = 0.0;
        for (int a = 0; a < NA; a++) energy += h_re[a][l] ** 2 + h_im[a][l] ** 2;
        nv[l] = (energy > 0.0) ? noise / energy : 0.0;
        for (int a = 0; a < MAX_ANT; a++) begin
          w_re[l][a] = (energy > 0.0) ? h_re[a][l] / energy : 0.0;
          w_im[l][a] = (energy > 0.0) ? -h_im[a][l] / energy : 0.0;
        end
      end
    endfunction

    // Largest row error over its own row norm, and worst nv error in dB
    function void compare(seg_item item, wt_rec_t rec, bit [NL-1:0] skip, output real w_err,
                          output real nv_err);
      real largest;
      real row_norm[NL];
      largest = 0.0;
      w_err   = 0.0;
      nv_err  = 0.0;
      for (int l = 0; l < NL; l++) begin
        row_norm[l] = 0.0;
        if (!item.valid[l] || skip[l]) continue;
        for (int a = 0; a < NA; a++) row_norm[l] += w_re[l][a] ** 2 + w_im[l][a] ** 2;
        row_norm[l] = $sqrt(row_norm[l]);
        if (row_norm[l] > largest) largest = row_norm[l];
      end
      for (int l = 0; l < NL; l++) begin
        real err;
        real got;
        real norm;
        if (!item.valid[l] || skip[l]) continue;
        err = 0.0;
        for (int a = 0; a < NA; a++) begin
          err += (rec.w[l][a].re * (2.0 ** rec.w_exp[l]) - w_re[l][a]) ** 2;
          err += (rec.w[l][a].im * (2.0 ** rec.w_exp[l]) - w_im[l][a]) ** 2;
        end
        // Rows of a layer below unit whitened energy keep the absolute
        // resolution of the floor of its An exponent
        norm = (row_norm[l] > 0.0) ? row_norm[l] : largest;
        if (whitened[l] < 1.0) norm *= (whitened[l] > 0.0) ? 1.0 / $sqrt(whitened[l]) : 1.0e30;
        if (norm > 0.0 && $sqrt(err) / norm > w_err) w_err = $sqrt(err) / norm;
        if (row_norm[l] >= largest * (2.0 ** -6) && nv[l] > 0.0) begin
          got = rec.nv_mant[l] * (2.0 ** rec.nv_exp[l]);
          if (got <= 0.0) nv_err = 1.0e9;
          else if (absr(10.0 * $log10(got / nv[l])) > nv_err)
            nv_err = absr(10.0 * $log10(got / nv[l]));
        end
      end
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Vector file
  // --------------------------------------------------------------------------
  seg_item vectors[$];

  task automatic read_vectors();
    int fd;
    int value;
    fd = $fopen(VECTORS, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", VECTORS));
      return;
    end
    while (!$feof(
        fd
    )) begin
      seg_item item;
      int got;
      item = new();
      got  = $fscanf(fd, "%d", value);
      if (got != 1) break;
      item.modes[0] = value;
      for (int l = 1; l < NL; l++) got = $fscanf(fd, "%d", item.modes[l]);
      got = $fscanf(fd, "%d %d %d %d %d", item.valid, item.eh, item.nm, item.ne, item.ec);
      for (int l = 0; l < NL; l++) begin
        for (int a = 0; a < MAX_ANT; a++)
        got = $fscanf(fd, "%d %d", item.h_re[l][a], item.h_im[l][a]);
      end
      for (int k = 0; k < NCOV; k++) got = $fscanf(fd, "%d %d", item.cov_re[k], item.cov_im[k]);
      got = $fscanf(fd, "%d", item.exp_fallback);
      for (int l = 0; l < NL; l++) got = $fscanf(fd, "%d", item.exp_w_exp[l]);
      for (int l = 0; l < NL; l++) begin
        for (int a = 0; a < MAX_ANT; a++) begin
          got = $fscanf(fd, "%d %d", item.exp_w_re[l][a], item.exp_w_im[l][a]);
        end
      end
      for (int l = 0; l < NL; l++) got = $fscanf(fd, "%d", item.exp_nv_mant[l]);
      for (int l = 0; l < NL; l++) got = $fscanf(fd, "%d", item.exp_nv_exp[l]);
      got = $fscanf(fd, "%d", value);
      item.exp_sat = (value != 0);
      item.exact = 1;
      item.kind = "vector";
      vectors.push_back(item);
    end
    $fclose(fd);
    $display("tb_solve: read %0d vectors from %s", vectors.size(), VECTORS);
    $fflush();
  endtask

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  seg_item  current;
  int       serial;
  bit       stop_driving;
  seg_item  pending        [$];
  seg_item  history        [$];
  ref_solve solver;
  int       checked;
  int       exact_checked;
  int       used_pass      [3];
  real      worst_w_scaled;
  int       selection_only;
  real      worst_nv;
  int       gap_max;
  int       ready_pct;
  int       rec_ready_pct;
  bit       fresh_sat;
  bit       prev_valid;
  bit       prev_take;
  longint   accept_cycles  [$];
  int       events_seen;
  int       skipped_range;
  int       unresolved;

  function automatic bit same_tags(seg_item item, wt_rec_t rec);
    return rec.ctx == item.rec.ctx && rec.pidx == item.rec.pidx && rec.sym == item.rec.sym
        && rec.seg == item.rec.seg && rec.entry == item.rec.entry
        && rec.phase_step == item.rec.phase_step && rec.layer_fault == item.rec.layer_fault
        && rec.last == item.rec.last;
  endfunction

  // Exact comparison with the vector's model result
  function automatic void check_exact(seg_item item, wt_rec_t rec, bit sat_seen);
    int mismatches;
    mismatches = 0;
    if (rec.fallback != (item.exp_fallback != 0)) mismatches++;
    for (int l = 0; l < NL; l++) begin
      if (int'(rec.w_exp[l]) != item.exp_w_exp[l]) mismatches++;
      for (int a = 0; a < MAX_ANT; a++) begin
        if (int'(rec.w[l][a].re) != item.exp_w_re[l][a]) mismatches++;
        if (int'(rec.w[l][a].im) != item.exp_w_im[l][a]) mismatches++;
      end
      if (int'(rec.nv_mant[l]) != item.exp_nv_mant[l]) mismatches++;
      if (int'(rec.nv_exp[l]) != item.exp_nv_exp[l]) mismatches++;
    end
    if (sat_seen != item.exp_sat) mismatches++;
    if (mismatches != 0) begin
      fail($sformatf(
           "segment %0d (vector) differs from the model in %0d fields: w_exp0 %0d/%0d w00 %0d,%0d/%0d,%0d nv0 %0d^%0d/%0d^%0d fb %0d/%0d sat %0d/%0d",
           item.id,
           mismatches,
           rec.w_exp[0],
           item.exp_w_exp[0],
           rec.w[0][0].re,
           rec.w[0][0].im,
           item.exp_w_re[0][0],
           item.exp_w_im[0][0],
           rec.nv_mant[0],
           rec.nv_exp[0],
           item.exp_nv_mant[0],
           item.exp_nv_exp[0],
           rec.fallback,
           item.exp_fallback,
           sat_seen,
           item.exp_sat
           ));
    end
    exact_checked++;
  endfunction

  // Comparison with the double-precision solve of the chosen candidate
  // Whether the loading reaches its 2^40 limit or the weights their exponent limit, which the
  // double solve does not model
  function automatic bit out_of_range(seg_item item);
    int len;
    bit zero_cov;
    len = 0;
    zero_cov = 1;
    for (int i = 0; i < 17; i++) if (item.nm >= (1 << i)) len = i + 1;
    for (int k = 0; k < NCOV; k++) if (item.cov_re[k] != 0 || item.cov_im[k] != 0) zero_cov = 0;
    if (item.eh > 55 || item.eh < -55 || item.ne > 55 || item.ne < -55) return 1;
    if (item.segment_mode() != 2) return 0;
    if (zero_cov) begin
      solver.load(item);
      return solver.noise < 2.0 ** (IRC_FLOOR_EXP - 13);
    end
    return (item.ne - item.ec + 3) + len > 40 || item.ec < IRC_FLOOR_EXP + 7 - 40;
  endfunction

  // EVM of each layer of a noiseless segment from its weights and channel, with
  // the rounding noise of a 16-bit input sample on every antenna
  function automatic void check_noiseless(seg_item item, wt_rec_t rec);
    for (int l = 0; l < NL; l++) begin
      real gain_re[NL];
      real gain_im[NL];
      real weight_power;
      real error;
      real evm_db;
      if (!item.valid[l]) continue;
      weight_power = 0.0;
      for (int m = 0; m < NL; m++) begin
        gain_re[m] = 0.0;
        gain_im[m] = 0.0;
      end
      for (int a = 0; a < NA; a++) begin
        real w_re;
        real w_im;
        w_re = real'(rec.w[l][a].re) * (2.0 ** rec.w_exp[l]);
        w_im = real'(rec.w[l][a].im) * (2.0 ** rec.w_exp[l]);
        weight_power += w_re * w_re + w_im * w_im;
        for (int m = 0; m < NL; m++) begin
          real h_re;
          real h_im;
          if (!item.valid[m]) continue;
          h_re = real'(item.h_re[m][a]) * (2.0 ** item.eh);
          h_im = real'(item.h_im[m][a]) * (2.0 ** item.eh);
          gain_re[m] += w_re * h_re - w_im * h_im;
          gain_im[m] += w_re * h_im + w_im * h_re;
        end
      end
      error = weight_power * (2.0 ** -30) / 6.0;
      for (int m = 0; m < NL; m++) begin
        if (m != l) error += gain_re[m] * gain_re[m] + gain_im[m] * gain_im[m];
      end
      evm_db = 10.0 * $log10(error / (gain_re[l] * gain_re[l] + gain_im[l] * gain_im[l]));
      $display("tb_solve: noiseless segment %0d layer %0d EVM %.1f dB", item.id, l, evm_db);
      if (evm_db > -40.0) begin
        fail($sformatf(
             "noiseless segment %0d layer %0d EVM %.1f dB, above -40 dB", item.id, l, evm_db));
      end
    end
  endfunction

  function automatic bit exp_at_limit(wt_rec_t rec);
    for (int l = 0; l < NL; l++) if (rec.w_exp[l] == 7'sd63 || rec.w_exp[l] == -7'sd64) return 1;
    return 0;
  endfunction

  function automatic void check_double(seg_item item, wt_rec_t rec, bit sat_seen);
    int mode;
    real err0;
    real err1;
    real nv0;
    real nv1;
    real piv0;
    real piv1;
    real w_err;
    real nv_err;
    real piv;
    bit [NL-1:0] dead;
    int chosen;
    mode = item.segment_mode();
    dead = '0;
    if (item.valid == 0) return;
    if (sat_seen || out_of_range(item) || exp_at_limit(rec)) begin
      skipped_range++;
      return;
    end
    for (int l = 0; l < NL; l++) begin
      bit zero_row;
      zero_row = 1;
      for (int a = 0; a < MAX_ANT; a++) if (rec.w[l][a] != '0) zero_row = 0;
      if (item.valid[l] && zero_row && rec.nv_mant[l] == 16'hffff && rec.nv_exp[l] == 7'sd63
          && (mode == 0 || rec.fallback))
        dead[l] = 1;
    end
    if (mode == 0 || rec.fallback) begin
      if (mode != 0) begin
        solver.solve_pass(item, 0, mode == 2);
        piv0 = solver.ok ? solver.min_rel_pivot : 0.0;
        if (solver.ok && solver.min_abs_pivot < UNRESOLVED) begin
          unresolved++;
          return;
        end
        solver.solve_pass(item, 1, mode == 2);
        piv1 = solver.ok ? solver.min_rel_pivot : 0.0;
        if (solver.ok && solver.min_abs_pivot < UNRESOLVED) begin
          unresolved++;
          return;
        end
        if (piv0 > 4.0 * REL_PIVOT || piv1 > 4.0 * REL_PIVOT) begin
          fail($sformatf("segment %0d fell back with double pivots %g and %g", item.id, piv0, piv1
               ));
        end
      end
      if (mode == 0 && dead != 0 && !rec.fallback) begin
        fail($sformatf("segment %0d has a dead layer without the fallback flag", item.id));
      end
      solver.solve_mrc(item);
      solver.compare(item, rec, dead, w_err, nv_err);
      piv = 1.0;
      chosen = 2;
    end else begin
      solver.solve_pass(item, 0, mode == 2);
      piv0 = solver.ok ? solver.min_rel_pivot : 0.0;
      if (solver.ok && solver.min_abs_pivot < UNRESOLVED) begin
        unresolved++;
        return;
      end
      if (solver.ok) solver.compare(item, rec, '0, err0, nv0);
      else err0 = 1.0e9;
      solver.solve_pass(item, 1, mode == 2);
      piv1 = solver.ok ? solver.min_rel_pivot : 0.0;
      if (solver.ok && solver.min_abs_pivot < UNRESOLVED) begin
        unresolved++;
        return;
      end
      if (solver.ok) solver.compare(item, rec, '0, err1, nv1);
      else err1 = 1.0e9;
      if (err0 + 0.01 * nv0 <= err1 + 0.01 * nv1) begin
        chosen = 0;
        w_err = err0;
        nv_err = nv0;
        piv = piv0;
      end else begin
        chosen = 1;
        w_err = err1;
        nv_err = nv1;
        piv = piv1;
        if (piv0 > 4.0 * REL_PIVOT && err0 > ERR_PIVOT / piv0) begin
          fail($sformatf("segment %0d retried with a double pass-0 pivot of %g", item.id, piv0));
        end
      end
      if (piv < 0.25 * REL_PIVOT) begin
        fail($sformatf("segment %0d used pass %0d with a double pivot of %g", item.id, chosen, piv
             ));
      end
    end
    used_pass[chosen]++;
    if (piv >= W_PMIN) begin
      if (w_err * piv > worst_w_scaled) worst_w_scaled = w_err * piv;
      if (w_err > ERR_PIVOT / piv) begin
        fail($sformatf(
             "segment %0d (%s, candidate %0d) weight error %g above %g at pivot %g",
             item.id,
             item.kind,
             chosen,
             w_err,
             ERR_PIVOT / piv,
             piv
             ));
      end
    end else begin
      selection_only++;
      return;
    end
    if (piv < NV_PMIN) return;
    if (nv_err > worst_nv) worst_nv = nv_err;
    if (nv_err > NV_DB) begin
      fail($sformatf(
           "segment %0d (%s, candidate %0d) nv error %g dB", item.id, item.kind, chosen, nv_err));
    end
  endfunction

  // Take weight records and fallback events at each clock edge
  always @(posedge clk) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
      prev_take  <= 1'b0;
    end else begin
      bit fresh;
      fresh = wt_rec_valid && (!prev_valid || prev_take);
      if (fresh) fresh_sat = sat_event;
      else if (sat_event) fail("saturation event without a new weight record");
      prev_valid <= wt_rec_valid;
      prev_take  <= wt_rec_valid && wt_rec_ready;

      if (wt_rec_valid && wt_rec_ready) begin
        while (pending.size() > 0 && pending[0].dropped) void'(pending.pop_front());
        if (pending.size() == 0) begin
          fail("weight record with nothing pending");
        end else begin
          seg_item item;
          item = pending.pop_front();
          if (!same_tags(item, wt_rec)) begin
            fail($sformatf(
                 "segment %0d tags differ (seg %0d sym %0d ctx %0d)",
                 item.id,
                 wt_rec.seg,
                 wt_rec.sym,
                 wt_rec.ctx
                 ));
          end
          item.output_seen  = 1;
          item.out_fallback = wt_rec.fallback;
          if (item.exact) check_exact(item, wt_rec, fresh_sat);
          if (item.kind == "noiseless") check_noiseless(item, wt_rec);
          check_double(item, wt_rec, fresh_sat);
          checked++;
        end
      end

      // Match a fallback event to the oldest segment that can own it
      if (rec_valid && rec_ready) begin
        bit matched;
        matched = 0;
        events_seen++;
        foreach (history[i]) begin
          seg_item item;
          int count;
          int user;
          item = history[i];
          if (matched || item.event_seen) continue;
          if (item.output_seen && !item.out_fallback) continue;
          if (item.exact && item.exp_fallback == 0) continue;
          if (item.rec.ctx != rec_event.ctx || item.rec.sym != rec_event.sym) continue;
          count = 0;
          user  = -1;
          for (int l = 0; l < NL; l++) begin
            if ((item.exact ? item.exp_fallback[l] : item.valid[l]) != 0) begin
              count++;
              if (user < 0) user = item.rec.entry.layer_user[l];
            end
          end
          if (rec_event.code != REC_FALLBACK || rec_event.slot != ctx_cfg[item.rec.ctx].slot
              || rec_event.all_users)
            continue;
          if (item.exact && (int'(rec_event.user) != user || rec_event.count != count)) continue;
          item.event_seen = 1;
          matched = 1;
        end
        if (!matched) begin
          fail($sformatf(
               "fallback event (user %0d sym %0d count %0d) matches no segment",
               rec_event.user,
               rec_event.sym,
               rec_event.count
               ));
        end
      end

      // Record an accepted segment
      if (seg_rec_valid && seg_rec_ready) begin
        if (current == null) fail("accepted a record that was not driven");
        else begin
          current.rec = seg_rec;
          pending.push_back(current);
          history.push_back(current);
          accept_cycles.push_back(cycle);
          current = null;
        end
      end

      // Flush drops every held segment of the context
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_flush[c]) begin
          foreach (pending[i]) begin
            if (pending[i].rec.ctx == ctx_t'(c)) pending[i].dropped = 1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------

  task automatic drive(seg_item item, int ctx, int gap);
    repeat (gap) @(negedge clk);
    item.id = serial;
    item.build(ctx, serial);
    serial++;
    current = item;
    seg_rec = item.rec;
    seg_rec_valid = 1'b1;
    do @(negedge clk); while (current != null && rst_n);
    seg_rec_valid = 1'b0;
    if (current != null) begin
      // Reset took the record back
      current = null;
    end
  endtask

  // Random back-pressure on both outputs
  always @(negedge clk) begin
    wt_rec_ready <= ($urandom_range(0, 99) < ready_pct);
    rec_ready <= ($urandom_range(0, 99) < rec_ready_pct);
  end

  task automatic wait_idle();
    longint start;
    start = cycle;
    while ((pending.size() > 0 || busy != '0 || wt_rec_valid) && cycle - start < WATCHDOG_CYCLES) begin
      while (pending.size() > 0 && pending[0].dropped) void'(pending.pop_front());
      @(negedge clk);
    end
    if (cycle - start >= WATCHDOG_CYCLES) begin
      fail($sformatf(
           "timeout waiting for the solver to drain: %0d pending (first %0d, dropped %0d), busy %b, wt_rec_valid %0d, seg_rec_ready %0d",
           pending.size(),
           pending.size() > 0 ? pending[0].id : -1,
           pending.size() > 0 ? pending[0].dropped : 0,
           busy,
           wt_rec_valid,
           seg_rec_ready
           ));
    end
    repeat (20) @(negedge clk);
  endtask

  task automatic apply_reset(int length);
    rst_n = 1'b0;
    repeat (length) @(negedge clk);
    pending.delete();
    rst_n = 1'b1;
  endtask

  // Modes of the users: user u has rx_mode u mod 4, so layer l of mode m uses user 4 l + m
  task automatic set_contexts();
    ctx_cfg = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_cfg[c].valid = 1'b1;
      ctx_cfg[c].slot  = slot_t'(17 + c);
      for (int u = 0; u < MAX_USERS; u++) ctx_cfg[c].users[u].rx_mode = rx_mode_e'(u % 4);
    end
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  task automatic run_vectors(int first, int count);
    $display("tb_solve: model vectors %0d to %0d with gaps and back-pressure", first,
             first + count - 1);
    $fflush();
    ready_pct = 70;
    rec_ready_pct = 60;
    for (int i = first; i < first + count && i < vectors.size(); i++) begin
      drive(vectors[i], $urandom_range(0, 1), $urandom_range(0, 3) == 0 ? $urandom_range(1, 80
            ) : 0);
      if (i % 100 == 99) $display("tb_solve: %0d vectors driven, %0d checked", i + 1, checked);
    end
    wait_idle();
  endtask

  // Noiseless IRC segments of two nearly collinear layers
  task automatic run_noiseless(int count);
    $display("tb_solve: %0d noiseless IRC segments held to an EVM of -40 dB", count);
    $fflush();
    ready_pct = 90;
    rec_ready_pct = 90;
    for (int i = 0; i < count; i++) drive(seg_gen::noiseless(i), $urandom_range(0, 1), 0);
    wait_idle();
  endtask

  task automatic run_random(int count);
    string kinds[12] = '{
        "random",
        "random",
        "mixed",
        "retry",
        "fallback",
        "singular",
        "near_singular",
        "full",
        "random",
        "zero_cov",
        "weak",
        "rounding"
    };
    $display("tb_solve: %0d random segments against the double-precision solve", count);
    $fflush();
    ready_pct = 80;
    rec_ready_pct = 80;
    for (int i = 0; i < count; i++) begin
      seg_item item;
      item = seg_gen::make(kinds[i%12], $urandom_range(0, 2));
      drive(item, $urandom_range(0, 1), $urandom_range(0, 4) == 0 ? $urandom_range(1, 40) : 0);
      if (i % 100 == 99)
        $display("tb_solve: %0d random segments driven, %0d checked", i + 1, checked);
      $fflush();
    end
    wait_idle();
  endtask

  // Back-to-back records at full load, cycles measured between acceptances
  task automatic run_rate(string kind, int count);
    longint first;
    longint last;
    real per_segment;
    ready_pct = 100;
    rec_ready_pct = 100;
    accept_cycles.delete();
    for (int i = 0; i < count; i++) begin
      seg_item item;
      item = seg_gen::make(kind, 2);
      item.valid = (1 << NL) - 1;
      drive(item, 0, 0);
    end
    wait_idle();
    first = accept_cycles[8];
    last = accept_cycles[accept_cycles.size()-1];
    per_segment = real'(last - first) / real'(accept_cycles.size() - 9);
    $display("tb_solve: %s IRC segments at full load take %.1f cycles each (limit %0d)", kind,
             per_segment, SEG_CYCLES);
    $fflush();
    if (per_segment > real'(SEG_CYCLES)) begin
      fail($sformatf("%s segments take %.1f cycles, above %0d", kind, per_segment, SEG_CYCLES));
    end
  endtask

  // Flushes of either context in mid-segment
  task automatic run_flush(int count);
    $display("tb_solve: %0d segments with flushes in mid-segment", count);
    $fflush();
    ready_pct = 60;
    rec_ready_pct = 70;
    fork
      begin
        for (int i = 0; i < count; i++) begin
          seg_item item;
          item = seg_gen::make("random", $urandom_range(0, 2));
          drive(item, $urandom_range(0, 1), $urandom_range(0, 30));
        end
      end
      begin
        repeat (count / 4) begin
          repeat ($urandom_range(50, 600)) @(negedge clk);
          ctx_flush[$urandom_range(0, 1)] = 1'b1;
          @(negedge clk);
          ctx_flush = '0;
        end
      end
    join
    wait_idle();
    if (busy != '0) fail("busy after the flushes drained");
  endtask

  // Reset in mid-traffic, then a record in the first cycle after it
  task automatic run_reset();
    seg_item item;
    $display("tb_solve: reset in mid-traffic and a record in the first cycle after it");
    $fflush();
    ready_pct = 90;
    rec_ready_pct = 90;
    stop_driving = 0;
    fork
      begin
        while (!stop_driving) begin
          seg_item next;
          next = seg_gen::make("random", $urandom_range(0, 2));
          drive(next, $urandom_range(0, 1), 0);
        end
      end
    join_none
    repeat ($urandom_range(200, 900)) @(negedge clk);
    stop_driving = 1;
    apply_reset(3);
    wait fork;
    seg_rec_valid = 1'b0;
    current = null;
    pending.delete();
    history.delete();
    item  = seg_gen::make("full", 2);
    rst_n = 1'b0;
    @(negedge clk);
    item.id = serial;
    item.build(0, serial);
    serial++;
    current = item;
    seg_rec = item.rec;
    seg_rec_valid = 1'b1;
    rst_n = 1'b1;
    do @(negedge clk); while (current != null);
    seg_rec_valid = 1'b0;
    wait_idle();
    if (!item.output_seen) fail("the record presented at reset release was not solved");
  endtask

  // Check the Python model on its own: the stored vector file and the double-precision bounds
  task automatic check_model_alone(int seed);
    string command;
    int status;
    command = $sformatf(
        "python3 dv/unit/solve/solve_vectors.py %s --verify %s --check %0d --check-seed %0d",
        VECTOR_ARGS,
        VECTORS,
        MODEL_CHECK,
        seed
    );
    $display("tb_solve: %s", command);
    $fflush();
    status = $system(command);
    if (status != 0) fail($sformatf("the solver model fails its own check (status %0d)", status));
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    int seed;
    int vec_first;
    int vec_count;
    int random_count;
    int rate_count;
    int flush_count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_solve: seed %0d, %0d antennas, IRC %0d", seed, NA, CFG.en_irc);
    $fflush();
    solver = new();
    errors = 0;
    cycle = 0;
    serial = 0;
    seg_rec_valid = 1'b0;
    seg_rec = '0;
    ctx_flush = '0;
    current = null;
    set_contexts();
    check_model_alone(seed);
    read_vectors();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    if (!$value$plusargs("vec_first=%d", vec_first)) vec_first = 0;
    if (!$value$plusargs("vec_count=%d", vec_count)) vec_count = vectors.size();
    if (!$value$plusargs("random=%d", random_count)) random_count = 120;
    if (!$value$plusargs("rate=%d", rate_count)) rate_count = 40;
    if (!$value$plusargs("flush=%d", flush_count)) flush_count = 60;

    run_vectors(vec_first, vec_count);
    run_noiseless(16);
    run_random(random_count);
    run_rate("full", rate_count);
    run_rate("retry", rate_count);
    run_rate("fallback", rate_count);
    run_flush(flush_count);
    run_reset();

    $display("tb_solve: %0d records checked, %0d bit-exact against the model", checked,
             exact_checked);

    $fflush();
    $display("tb_solve: candidates used: pass 0 %0d, pass 1 %0d, MRC %0d", used_pass[0],
             used_pass[1], used_pass[2]);
    $fflush();
    $display(
        "tb_solve: worst weight error times pivot %g (bound %g), nv %g dB, %0d checked for selection only",
        worst_w_scaled, ERR_PIVOT, worst_nv, selection_only);
    $fflush();
    $display("tb_solve: %0d fallback events", events_seen);
    $fflush();
    $display(
        "tb_solve: not compared with the double solve: %0d out of range or saturated, %0d with a pivot below 2^-16 of the largest diagonal",
        skipped_range, unresolved);
    foreach (history[i]) begin
      if (history[i].output_seen && history[i].out_fallback && !history[i].event_seen) begin
        fail($sformatf("segment %0d fell back without a fallback event", history[i].id));
      end
    end
    if (checked == 0) fail("nothing checked");
    if (errors == 0) $display("PASS tb_solve");
    else $display("FAIL tb_solve: %0d errors", errors);
    $finish;
  end

  initial begin
    #(64'd10 * WATCHDOG_CYCLES * 4);
    $display("tb_solve: entries %b head %0d tail %0d out %0d ready %0d", u_dut.entry_valid_q,
             u_dut.head_q, u_dut.tail_q, u_dut.out_valid_q, seg_rec_ready);
    $display("FAIL tb_solve: watchdog");
    $finish;
  end

endmodule
