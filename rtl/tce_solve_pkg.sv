// Solver internal types
package tce_solve_pkg;

  import tce_pkg::*;

  localparam int unsigned TERMS = MAX_ANT;
  localparam int unsigned OPND_W = 32;
  localparam int unsigned ACC_W = 72;
  localparam int unsigned RAW_W = 64;
  localparam int unsigned MAT_W = 48;
  localparam int unsigned FAC_W = 24;
  localparam int unsigned INV_W = 32;
  localparam int unsigned NORM_W = 24;
  localparam int unsigned HN_W = 17;
  localparam int unsigned RSQ_W = 24;
  localparam int unsigned HALF_W = 6;
  localparam int unsigned SHIFT_W = 8;
  localparam int unsigned SEXP_W = 12;
  localparam int unsigned NUM_THREADS = 3;
  localparam int unsigned THREAD_W = 2;
  localparam int unsigned IDX_W = 3;
  localparam int unsigned COV_ENTRIES = 36;

  // Pivot limits: 2^14 absolute and 2^-14 of the diagonal entry
  localparam int unsigned PIVOT_MIN_LOG2 = 14;
  localparam int unsigned PIVOT_REL_LOG2 = 14;
  localparam int PIVOT_MIN = 1 << PIVOT_MIN_LOG2;

  // Candidates of a segment
  localparam int unsigned CAND_PASS0 = 0;
  localparam int unsigned CAND_PASS1 = 1;
  localparam int unsigned CAND_MRC = 2;

  typedef logic signed [SEXP_W-1:0] sexp_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [THREAD_W-1:0] thread_t;

  typedef struct packed {
    logic signed [OPND_W-1:0] im;
    logic signed [OPND_W-1:0] re;
  } opnd_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] im;
    logic signed [ACC_W-1:0] re;
  } acc_t;

  typedef struct packed {
    logic signed [RAW_W-1:0] im;
    logic signed [RAW_W-1:0] re;
  } raw_t;

  typedef struct packed {
    logic signed [MAT_W-1:0] im;
    logic signed [MAT_W-1:0] re;
  } mat_t;

  typedef struct packed {
    logic signed [FAC_W-1:0] im;
    logic signed [FAC_W-1:0] re;
  } fac_t;

  typedef struct packed {
    logic signed [INV_W-1:0] im;
    logic signed [INV_W-1:0] re;
  } inv_t;

  typedef struct packed {
    logic signed [HN_W-1:0] im;
    logic signed [HN_W-1:0] re;
  } hn_t;

  // Row normalizations of a candidate
  typedef enum logic [1:0] {
    NORM_WHITE,
    NORM_RIGHT,
    NORM_LEFT,
    NORM_WEIGHT
  } norm_e;

  // Result destinations
  typedef enum logic [2:0] {
    DEST_PIVOT   = 3'd0,
    DEST_FACTOR  = 3'd1,
    DEST_INVERSE = 3'd2,
    DEST_SCRATCH = 3'd3,
    DEST_GRAM    = 3'd4,
    DEST_NOISE   = 3'd5
  } dest_e;

  // Operation after the sum
  typedef enum logic [1:0] {
    POST_RAW    = 2'd0,
    POST_DIV    = 2'd1,
    POST_NEGDIV = 2'd2
  } post_e;

  typedef struct packed {
    thread_t thread;
    dest_e   dest;
    idx_t    row;
    idx_t    col;
  } dot_tag_t;

  // One dot product: base +/- sum of x y (or x conj(y)), then an optional division
  typedef struct packed {
    dot_tag_t           tag;
    opnd_t [TERMS-1:0]  x;
    opnd_t [TERMS-1:0]  y;
    logic               conj;
    acc_t               base;
    logic               negate;
    post_e              post;
    logic [RSQ_W-1:0]   scale;
    logic [SHIFT_W-1:0] shift;
  } dot_req_t;

  typedef struct packed {
    dot_tag_t tag;
    acc_t     value;
  } dot_rsp_t;

  // Outcome of one candidate
  typedef struct packed {
    logic                                  fail;
    logic                                  sat;
    logic [MAX_LAYERS-1:0]                 dead;
    cplx16_t [MAX_LAYERS-1:0][MAX_ANT-1:0] w;
    bfp_exp_t                              w_exp;
    mant_t [MAX_LAYERS-1:0]                nv_mant;
    bfp_exp_t [MAX_LAYERS-1:0]             nv_exp;
  } cand_res_t;

  // Segment inputs of a lane after channel normalization
  typedef struct packed {
    hn_t [MAX_ANT-1:0][MAX_LAYERS-1:0] hn;
    logic [MAX_LAYERS-1:0]             valid;
    logic                              irc;
    logic [MANT_W-1:0]                 noise_mant;
    sexp_t                             noise_exp;
    sexp_t                             chan_exp;
    cplx24_t [COV_ENTRIES-1:0]         cov;
    sexp_t                             cov_exp;
  } lane_in_t;

  // Operands and bases of the dot product pipeline
  function automatic opnd_t opnd_fac(input fac_t value);
    /* verilator no_inline_task */
    opnd_t result;
    result.re = OPND_W'(value.re);
    result.im = OPND_W'(value.im);
    return result;
  endfunction

  function automatic opnd_t opnd_inv(input inv_t value);
    /* verilator no_inline_task */
    opnd_t result;
    result.re = value.re;
    result.im = value.im;
    return result;
  endfunction

  function automatic acc_t acc_mat(input mat_t value);
    /* verilator no_inline_task */
    acc_t result;
    result.re = ACC_W'(value.re);
    result.im = ACC_W'(value.im);
    return result;
  endfunction

  // Lanes needed to start a segment every SEG_CYCLES at the worst lane time
  function automatic int unsigned lane_count(input int unsigned num_antennas);
    if (num_antennas > 4) return 14;
    if (num_antennas > 2) return 8;
    return 6;
  endfunction

  // The helpers below stay out of line in simulation (no_inline_task). Inlined,
  // their unrolled loops made each of the 42 solver passes several times larger.

  // Leading one position plus one, by a tree of pairwise picks
  function automatic logic [7:0] bitlen(input logic [127:0] value);
    /* verilator no_inline_task */
    logic [127:0] found;
    logic [  6:0] position[128];
    for (int i = 0; i < 128; i++) begin
      found[i] = value[i];
      position[i] = '0;
    end
    for (int level = 1; level <= 7; level++) begin
      for (int group = 0; group < (128 >> level); group++) begin
        position[group] = found[2*group+1] ? (position[2*group+1] | 7'(1 << (level - 1)))
                                           : position[2*group];
        found[group] = found[2*group+1] | found[2*group];
      end
    end
    return found[0] ? 8'(position[0]) + 8'd1 : '0;
  endfunction

  // Round half up by n bits, or shift left for n <= 0
  function automatic logic signed [127:0] rnd(input logic signed [127:0] value, input int n);
    /* verilator no_inline_task */
    if (n >= 1) begin
      if (n > 126) n = 126;
      return ((value >>> (n - 1)) + 128'sd1) >>> 1;
    end
    if (n < -100) n = -100;
    return value <<< (-n);
  endfunction

  // Round by n bits, or shift left for n <= 0, and limit to a signed width
  function automatic logic signed [63:0] shift_sat(input logic signed [63:0] value, input int n,
                                                   input int width);
    /* verilator no_inline_task */
    logic signed [127:0] result;
    logic signed [127:0] hi;
    int                  left;
    hi = (128'sd1 <<< (width - 1)) - 128'sd1;
    if (n >= 63) begin
      result = '0;
    end else if (n >= 1) begin
      result = ((128'(value) >>> (n - 1)) + 128'sd1) >>> 1;
    end else begin
      // Shift into a wide value and compare it at the limit. A value shifted
      // by 64 or more lies beyond every width, so the shift stops there.
      left   = (-n > 64) ? 64 : -n;
      result = 128'(value) <<< left;
    end
    if (result > hi) return 64'(hi);
    if (result < -hi - 128'sd1) return 64'(-hi - 128'sd1);
    return 64'(result);
  endfunction

  // Limit to a signed width
  function automatic logic signed [127:0] sat(input logic signed [127:0] value, input int width);
    /* verilator no_inline_task */
    logic signed [127:0] hi;
    logic signed [127:0] lo;
    hi = (128'sd1 <<< (width - 1)) - 128'sd1;
    lo = -(128'sd1 <<< (width - 1));
    if (value > hi) return hi;
    if (value < lo) return lo;
    return value;
  endfunction

  // Largest component magnitude
  function automatic logic [127:0] magnitude(input logic signed [127:0] re,
                                             input logic signed [127:0] im);
    /* verilator no_inline_task */
    logic [127:0] abs_re;
    logic [127:0] abs_im;
    abs_re = re[127] ? 128'(-re) : 128'(re);
    abs_im = im[127] ? 128'(-im) : 128'(im);
    return (abs_re > abs_im) ? abs_re : abs_im;
  endfunction

endpackage
