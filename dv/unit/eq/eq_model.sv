// Equalizer reference model
/* verilator lint_off DECLFILENAME */
package eq_model_pkg;
  /* verilator lint_on DECLFILENAME */

  import tce_pkg::*;

  localparam int NUM_ANT = int'(TCE_CFG.num_antennas);
  localparam int NUM_LAYERS = int'(TCE_CFG.num_layers);
  localparam int GROUPS = (NUM_ANT > 4) ? 2 : 1;
  localparam int MAX_CARRIER = int'(TCE_CFG.max_prb);

  // Random numbers from a fixed seed
  int unsigned rng_state = 32'h1234_5678;

  function automatic void rng_seed(int unsigned seed);
    rng_state = (seed == 0) ? 32'h1234_5678 : seed;
  endfunction

  function automatic int unsigned rng();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int range(int low, int high);
    return low + int'(rng() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(rng() % 100) < percent;
  endfunction

  typedef struct {
    int prb_start;
    int prb_count;
    int layers;
    int sym_first;
    int sym_last;
    int key[4];
  } user_s;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  keep;
    logic [3:0]   id;
    logic [63:0]  tuser;
    logic         last;
  } beat_s;

  typedef struct {
    int slot;
    int user;
    int sym;
    int count;
  } count_s;

  typedef struct {
    longint re;
    longint im;
  } cplx_s;

  // Rounded right shift by the team rule
  function automatic longint round_shift(longint value, int shift);
    if (shift <= 0) begin
      return value;
    end
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint saturate(longint value, int width, ref bit saturated);
    longint top;
    top = (longint'(1) <<< (width - 1)) - 1;
    if (value > top) begin
      saturated = 1;
      return top;
    end
    if (value < -top - 1) begin
      saturated = 1;
      return -top - 1;
    end
    return value;
  endfunction

  function automatic longint align(longint mant, int gap);
    return round_shift(mant, (gap > 17) ? 17 : gap);
  endfunction

  function automatic int recip(int d);
    return int'($floor(65536.0 / d + 0.5));
  endfunction

  // Interpolate two mantissas with their exponents
  function automatic void interp(longint m0, int e0, longint m1, int e1, int alpha,
                                 output longint m, output int e);
    longint a0;
    longint a1;
    e  = (e0 > e1) ? e0 : e1;
    a0 = align(m0, e - e0);
    a1 = align(m1, e - e1);
    m  = a0 + round_shift(longint'(alpha) * (a1 - a0), 16);
  endfunction

  function automatic int noise_code(longint mant, int exponent);
    int lead;
    int frac;
    int value;
    if (mant == 0) begin
      return 0;
    end
    lead = 0;
    for (int b = 0; b < 16; b++) begin
      if (mant[b]) begin
        lead = b;
      end
    end
    frac = 0;
    for (int k = 1; k <= 3; k++) begin
      frac = frac * 2 + ((lead - k >= 0) ? int'(mant[lead-k]) : 0);
    end
    value = 128 + 8 * (lead + exponent) + frac;
    if (value < 0) begin
      value = 0;
    end
    if (value > 254) begin
      value = 254;
    end
    return value;
  endfunction

  function automatic int quarter_sine(int j);
    return int'($floor(32767.0 * $sin(2.0 * 3.14159265358979323846 * j / 1024.0) + 0.5));
  endfunction

  // Rotate back by the ramp at carrier subcarrier sc
  function automatic void rotation(int phase_step, int sc, output int cos_v, output int sin_v);
    int phi;
    int index;
    int quad;
    int rem;
    phi   = (phase_step * sc) & 32'hFFFF;
    index = ((phi + 32) >> 6) & 1023;
    quad  = index >> 8;
    rem   = index & 255;
    case (quad)
      0: begin
        cos_v = quarter_sine(256 - rem);
        sin_v = quarter_sine(rem);
      end
      1: begin
        cos_v = -quarter_sine(rem);
        sin_v = quarter_sine(256 - rem);
      end
      2: begin
        cos_v = -quarter_sine(256 - rem);
        sin_v = -quarter_sine(rem);
      end
      default: begin
        cos_v = quarter_sine(rem);
        sin_v = -quarter_sine(256 - rem);
      end
    endcase
  endfunction

  // One output lane from the weights of one layer
  function automatic cplx16_t equalize(cplx16_t w[NUM_ANT], int w_exp, cplx16_t y[NUM_ANT],
                                       int phase_step, int sc, ref bit saturated);
    longint  acc_re;
    longint  acc_im;
    longint  z_re;
    longint  z_im;
    int      shift;
    int      cos_v;
    int      sin_v;
    cplx16_t x;
    acc_re = 0;
    acc_im = 0;
    for (int a = 0; a < NUM_ANT; a++) begin
      acc_re += longint'(w[a].re) * longint'(y[a].re) - longint'(w[a].im) * longint'(y[a].im);
      acc_im += longint'(w[a].re) * longint'(y[a].im) + longint'(w[a].im) * longint'(y[a].re);
    end
    shift = 2 - w_exp;
    if (shift > 0) begin
      if (shift > 37) begin
        shift = 37;
      end
      z_re = round_shift(acc_re, shift);
      z_im = round_shift(acc_im, shift);
    end else begin
      if (-shift > 19) begin
        shift = -19;
      end
      z_re = acc_re <<< (-shift);
      z_im = acc_im <<< (-shift);
    end
    z_re = saturate(z_re, 18, saturated);
    z_im = saturate(z_im, 18, saturated);
    rotation(phase_step, sc, cos_v, sin_v);
    x.re = 16'(saturate(round_shift(z_re * cos_v + z_im * sin_v, 15), 16, saturated));
    x.im = 16'(saturate(round_shift(z_im * cos_v - z_re * sin_v, 15), 16, saturated));
    return x;
  endfunction

endpackage
