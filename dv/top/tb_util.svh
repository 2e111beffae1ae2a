// Testbench utilities

// Deterministic generator, independent of the simulator's seeding
class tb_rng;
  bit  [63:0] state;
  bit         have_spare;
  real        spare;

  function new(bit [63:0] seed = 64'h9E37_79B9_7F4A_7C15);
    set_seed(seed);
  endfunction

  function void set_seed(bit [63:0] seed);
    state      = seed ^ 64'hD1B5_4A32_D192_ED03;
    have_spare = 1'b0;
    if (state == 0) state = 64'h1;
    void'(next64());
  endfunction

  // Step xorshift64*
  function bit [63:0] next64();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned next32();
    bit [63:0] value = next64();
    return value[63:32];
  endfunction

  // Draw an integer in [low, high]
  function int range(int low, int high);
    bit [63:0] span;
    if (high <= low) return low;
    span = 64'(high - low + 1);
    return low + int'(64'(next32()) % span);
  endfunction

  function bit chance(int percent);
    return range(0, 99) < percent;
  endfunction

  // Draw a uniform real in (0, 1)
  function real uniform();
    bit [63:0] value = next64();
    return (real'(value[63:11]) + 0.5) / 9007199254740992.0;
  endfunction

  // Draw a unit-variance real Gaussian by Box-Muller
  function real gauss();
    real radius;
    real angle;
    if (have_spare) begin
      have_spare = 1'b0;
      return spare;
    end
    radius     = $sqrt(-2.0 * $ln(uniform()));
    angle      = 2.0 * 3.14159265358979323846 * uniform();
    spare      = radius * $sin(angle);
    have_spare = 1'b1;
    return radius * $cos(angle);
  endfunction
endclass

// Double-precision complex value
typedef struct {
  real re;
  real im;
} cplx_t;

function automatic cplx_t c_make(real re, real im);
  cplx_t value;
  value.re = re;
  value.im = im;
  return value;
endfunction

function automatic cplx_t c_add(cplx_t a, cplx_t b);
  return c_make(a.re + b.re, a.im + b.im);
endfunction

function automatic cplx_t c_sub(cplx_t a, cplx_t b);
  return c_make(a.re - b.re, a.im - b.im);
endfunction

function automatic cplx_t c_mul(cplx_t a, cplx_t b);
  return c_make(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
endfunction

function automatic cplx_t c_conj(cplx_t a);
  return c_make(a.re, -a.im);
endfunction

function automatic cplx_t c_scale(cplx_t a, real k);
  return c_make(a.re * k, a.im * k);
endfunction

function automatic real c_abs2(cplx_t a);
  return a.re * a.re + a.im * a.im;
endfunction

function automatic cplx_t c_expj(real angle);
  return c_make($cos(angle), $sin(angle));
endfunction

// Convert a Q1.15 sample to a real value and back
function automatic cplx_t c_from16(cplx16_t sample, real full_scale = 32768.0);
  return c_make(real'(sample.re) / full_scale, real'(sample.im) / full_scale);
endfunction

function automatic logic signed [15:0] sat_round16(real value);
  real scaled = value;
  longint rounded;
  if (scaled >= 0.0) rounded = longint'($floor(scaled + 0.5));
  else rounded = -longint'($floor(-scaled + 0.5));
  if (rounded > 32767) return 16'sd32767;
  if (rounded < -32768) return -16'sd32768;
  return 16'(rounded);
endfunction

function automatic cplx16_t c_to16(cplx_t value, real full_scale = 32768.0);
  cplx16_t sample;
  sample.re = sat_round16(value.re * full_scale);
  sample.im = sat_round16(value.im * full_scale);
  return sample;
endfunction

// Format a dB figure
function automatic real to_db(real ratio);
  if (ratio <= 0.0) return -999.0;
  return 10.0 * $log10(ratio);
endfunction

// Test-wide failure count
int unsigned tb_errors = 0;
int unsigned tb_error_limit = 20;

function automatic void tb_error(string message);
  tb_errors++;
  if (tb_errors <= tb_error_limit) $display("ERROR: %s", message);
  else if (tb_errors == tb_error_limit + 1) $display("ERROR: further errors suppressed");
endfunction
