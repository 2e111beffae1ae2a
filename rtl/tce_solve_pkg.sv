// Solver internal types
package tce_solve_pkg;

  import tce_pkg::*;

  localparam int unsigned MAN_W = 18;
  localparam int unsigned RAW_W = 40;
  localparam int unsigned BASE_W = 36;
  localparam int unsigned REC_W = 17;
  localparam int unsigned HALF_W = 5;
  localparam int unsigned SEXP_W = 12;
  localparam int unsigned LOAD_W = 41;
  localparam int unsigned COV_ENTRIES = 36;
  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_IDX_W = 3;
  localparam int unsigned CMUL_LANES = 4;
  localparam int unsigned SEGS = 64;
  localparam int unsigned SEGS_W = 6;
  localparam int unsigned SHIFT_MAX = 40;
  localparam int unsigned PRE_W = 42;

  // Pivot limits: 2^12 absolute and 2^-14 of the diagonal entry
  localparam int unsigned PIVOT_MIN_LOG2 = 12;
  localparam int unsigned PIVOT_REL_LOG2 = 14;

  // Lowest column exponent of An in a pass, which keeps the identity of the
  // scaled Gram matrix at or below 2^32, and the smallest top of that matrix
  localparam int EA_MIN = -16;
  localparam int GRAM_TOP_MIN = 33;

  // First column exponent entry of a thread that holds the exponents of An
  localparam int unsigned EA_ENTRY = MAX_ANT - MAX_LAYERS;

  // Candidates of a segment
  localparam int unsigned CAND_PASS0 = 0;
  localparam int unsigned CAND_PASS1 = 1;
  localparam int unsigned CAND_MRC = 2;

  // Words of a slot in RAM A (factor columns, An, Zn, Vn, scaled pivot column)
  localparam int unsigned A_LX = 0;
  localparam int unsigned A_AN = 8;
  localparam int unsigned A_ZN = 12;
  localparam int unsigned A_VN = 16;
  localparam int unsigned A_PN = 20;
  localparam int unsigned A_WORDS = 32;

  // Words of a slot in RAM B (inverse rows of R and M, An)
  localparam int unsigned B_KR = 0;
  localparam int unsigned B_KM = 8;
  localparam int unsigned B_AN = 12;
  localparam int unsigned B_WORDS = 16;

  // Words of a slot in the raw RAM (sum column, layer rows, Gram columns)
  localparam int unsigned W_SUM = 0;
  localparam int unsigned W_ROW = 1;
  localparam int unsigned W_GRAM = 5;
  localparam int unsigned W_WORDS = 16;

  typedef logic signed [SEXP_W-1:0] sexp_t;
  typedef bfp_exp_t [MAX_LAYERS-1:0] layer_exp_t;

  // Rounding amount, limited ahead of the rounder to the range in which the
  // result still depends on it
  typedef logic signed [6:0] amount_t;

  // Rounding amount of the final rounding, which stays within -17 to 24
  typedef logic signed [5:0] near_t;
  typedef logic signed [SEXP_W+1:0] sum_exp_t;

  // Leading-one count of a value less the offset of its set exponent
  typedef logic signed [7:0] lead_t;

  // Largest flagged value of a set
  typedef struct packed {
    logic     found;
    sum_exp_t value;
  } set_max_t;
  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;
  typedef logic [SEGS_W-1:0] seg_idx_t;

  typedef struct packed {
    logic signed [MAN_W-1:0] im;
    logic signed [MAN_W-1:0] re;
  } cman_t;

  typedef struct packed {
    logic signed [RAW_W-1:0] im;
    logic signed [RAW_W-1:0] re;
  } craw_t;

  typedef cman_t [MAX_ANT-1:0] mword_t;
  typedef craw_t [CMUL_LANES-1:0] rhalf_t;

  // Steps of a candidate program
  typedef enum logic [3:0] {
    PH_CHOL,
    PH_INV,
    PH_A,
    PH_RNDA,
    PH_GRAM,
    PH_Z,
    PH_RNDZ,
    PH_V,
    PH_RNDV,
    PH_U,
    PH_RNDW,
    PH_SQ,
    PH_NV,
    PH_FAIL,
    PH_END
  } phase_e;

  typedef enum logic [4:0] {
    OP_NOP,
    OP_BASE,
    OP_CHOL,
    OP_PIVOT,
    OP_WAIT,
    OP_SCALE,
    OP_INV,
    OP_ROWFIN,
    OP_DOTA,
    OP_AMRC,
    OP_RNDA,
    OP_DOTG,
    OP_Z,
    OP_ZMRC,
    OP_RNDZ,
    OP_V,
    OP_RNDV,
    OP_U,
    OP_RNDW,
    OP_SQ,
    OP_NV,
    OP_FAIL
  } op_e;

  // Thread input, one copy per candidate
  typedef struct packed {
    cman_t [MAX_LAYERS-1:0][MAX_ANT-1:0] hn;
    cplx24_t [COV_ENTRIES-1:0]           cov;
    logic                                irc;
    logic [LOAD_W-1:0]                   load;
    sexp_t                               kr;
    mant_t                               noise_mant;
    sexp_t                               noise_exp;
    sexp_t                               chan_exp;
  } thread_in_t;

  // Thread input words of a slot: covariance columns, then channel rows
  localparam int unsigned IN_WORDS = 16;
  localparam int unsigned IN_ROW = 8;

  // Entry of a thread input word: a loaded covariance entry or a channel entry
  typedef struct packed {
    logic signed [BASE_W-1:0] im;
    logic signed [BASE_W-1:0] re;
  } cbase_t;

  typedef cbase_t [MAX_ANT-1:0] in_word_t;

  function automatic cman_t in_chan(input cbase_t value);
    /* verilator no_inline_task */
    cman_t result;
    result.re = MAN_W'(value.re);
    result.im = MAN_W'(value.im);
    return result;
  endfunction

  // Thread context, read at each turn of its slot
  typedef struct packed {
    logic                   active;
    logic [1:0]             cand;
    seg_idx_t               seg;
    logic [MAX_LAYERS-1:0]  valid;
    logic [MAX_LAYERS-1:0]  dead;
    phase_e                 phase;
    logic                   fac;
    logic [2:0]             step;
    logic [2:0]             j;
    logic [2:0]             k;
    logic                   h;
    logic                   fail;
    logic                   sat;
    sexp_t                  ex;
    sexp_t [MAX_ANT-1:0]    el;
    sexp_t [MAX_ANT-1:0]    ekr;
    sexp_t [MAX_LAYERS-1:0] ekm;
    sexp_t                  eh;
    sexp_t                  ez;
    sexp_t                  ev;
    layer_exp_t             ew;
    sexp_t                  smax;
    logic                   snz;
    logic [5:0]             sp;
    logic [BASE_W-1:0]      diag;
    logic [5:0]             bg;
    mant_t                  noise_mant;
    sexp_t                  noise_exp;
  } thread_ctx_t;

  // Context fields that the pipeline stages read after the operand stage
  typedef struct packed {
    logic                  active;
    logic [1:0]            cand;
    seg_idx_t              seg;
    logic [MAX_LAYERS-1:0] valid;
    logic [MAX_LAYERS-1:0] dead;
    logic                  fac;
    logic [2:0]            j;
    logic [2:0]            k;
    logic                  h;
    logic                  fail;
    logic                  sat;
    sexp_t                 ex;
    layer_exp_t            ew;
    sexp_t                 smax;
    logic                  snz;
    logic [5:0]            sp;
    logic [BASE_W-1:0]     diag;
    logic [5:0]            bg;
  } pipe_ctx_t;

  // Exponent written back by an operation, to the entry j of its context
  typedef struct packed {
    logic  el;
    logic  ek;
    logic  ea;
    logic  ez;
    logic  ev;
    sexp_t value;
  } exp_wr_t;

  // Only the pipeline fields are taken
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pipe_ctx_t pipe_of(input thread_ctx_t ctx);
    /* verilator no_inline_task */
    pipe_ctx_t result;
    result.active = ctx.active;
    result.cand = ctx.cand;
    result.seg = ctx.seg;
    result.valid = ctx.valid;
    result.dead = ctx.dead;
    result.fac = ctx.fac;
    result.j = ctx.j;
    result.k = ctx.k;
    result.h = ctx.h;
    result.fail = ctx.fail;
    result.sat = ctx.sat;
    result.ex = ctx.ex;
    result.ew = ctx.ew;
    result.smax = ctx.smax;
    result.snz = ctx.snz;
    result.sp = ctx.sp;
    result.diag = ctx.diag;
    result.bg = ctx.bg;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Result word from a thread to the segment table
  typedef struct packed {
    seg_idx_t                  seg;
    logic [1:0]                cand;
    logic                      status;
    logic [1:0]                layer;
    cplx16_t [MAX_ANT-1:0]     w;
    logic                      fail;
    logic                      sat;
    logic [MAX_LAYERS-1:0]     dead;
    layer_exp_t                w_exp;
    mant_t [MAX_LAYERS-1:0]    nv_mant;
    bfp_exp_t [MAX_LAYERS-1:0] nv_exp;
  } res_word_t;

  localparam int unsigned REALS = 4 * CMUL_LANES;
  localparam int unsigned PROD_W = 2 * MAN_W;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [MAN_W-1:0] real_t;

  // Operation carried down the engine pipeline
  typedef struct packed {
    op_e       op;
    logic      first;
    logic      last;
    slot_idx_t slot;
    pipe_ctx_t ctx;
  } alu_ctl_t;

  // Operand stage to the set stage
  typedef struct packed {
    craw_t [MAX_ANT-1:0]           value;
    sexp_t [MAX_ANT-1:0]           exps;
    logic [MAX_ANT-1:0][RAW_W-1:0] spread;
    logic [MAX_ANT-1:0]            mask;
    cman_t [CMUL_LANES-1:0]        x;
    cman_t [CMUL_LANES-1:0]        y;
    logic                          conj;
    logic                          neg;
    logic [CMUL_LANES-1:0][5:0]    shift;
    sum_exp_t                      base_shift;
    sum_exp_t                      ident_exp;
    logic [REC_W-1:0]              recip;
    logic [HALF_W-1:0]             half;
    logic [2:0]                    entry;
    mant_t                         nm;
    sexp_t                         ne;
  } opnd_t;

  // Set stage to the rounding stage
  typedef struct packed {
    craw_t [MAX_ANT-1:0]        value;
    sum_exp_t [MAX_ANT-1:0]     sub;
    sum_exp_t                   shift_base;
    sum_exp_t [MAX_ANT-1:0]     exps;
    logic [MAX_ANT-1:0]         mask;
    cman_t [CMUL_LANES-1:0]     x;
    cman_t [CMUL_LANES-1:0]     y;
    logic                       conj;
    logic                       neg;
    logic [CMUL_LANES-1:0][5:0] shift;
    logic [REC_W-1:0]           recip;
    logic [HALF_W-1:0]          half;
    logic [2:0]                 entry;
    mant_t                      nm;
    sexp_t                      g;
    logic [5:0]                 sp;
    logic                       pivot_ok;
    logic                       clamp;
  } set_data_t;

  // Rounding stage to the end of the pipeline
  typedef struct packed {
    craw_t [MAX_ANT-1:0]        sum_in;
    mword_t                     word;
    logic                       sat;
    sum_exp_t [MAX_ANT-1:0]     exps;
    logic [MAX_ANT-1:0]         mask;
    logic                       conj;
    logic                       neg;
    logic [CMUL_LANES-1:0][5:0] shift;
    logic [HALF_W-1:0]          half;
    logic [2:0]                 entry;
    mant_t                      nm;
    sexp_t                      g;
    logic [5:0]                 sp;
    logic                       pivot_ok;
    logic signed [RAW_W-1:0]    ident;
    logic                       ident_add;
  } late_t;

  // Engines needed to start a segment every SEG_CYCLES with every candidate
  function automatic int unsigned engine_count(input int unsigned num_antennas);
    if (num_antennas > 4) return 12;
    if (num_antennas > 2) return 7;
    return 4;
  endfunction

  // Reciprocal square root seeds, 1 / sqrt((i + 1/2) / 16) in Q1.16
  function automatic logic [REC_W-1:0] rsq_seed(input int unsigned index);
    longint unsigned value;
    longint unsigned root;
    value = (64'd1 << 37) / (2 * longint'(index) + 1);
    root  = 0;
    for (int b = 20; b >= 0; b--) begin
      if ((root + (64'd1 << b)) * (root + (64'd1 << b)) <= value) root = root + (64'd1 << b);
    end
    return REC_W'(root);
  endfunction

  // Ones from bit 0 up to the leading one, in log depth
  function automatic logic [63:0] smear(input logic [63:0] value);
    /* verilator no_inline_task */
    logic [63:0] result;
    result = value;
    for (int s = 1; s < 64; s *= 2) result = result | (result >> s);
    return result;
  endfunction

  // Bit positions p whose length p + 1 has bit k set, one mask for each k
  localparam logic [6:0][63:0] LEN_MASK = {
    64'h8000000000000000,
    64'h7fffffff80000000,
    64'h7fff80007fff8000,
    64'h7f807f807f807f80,
    64'h7878787878787878,
    64'h6666666666666666,
    64'h5555555555555555
  };

  // Length of a run of ones from bit 0, encoded from its top bit
  function automatic logic [6:0] smear_len(input logic [63:0] ones);
    /* verilator no_inline_task */
    logic [63:0] lead;
    logic [ 6:0] result;
    lead = ones & ~(ones >> 1);
    for (int k = 0; k < 7; k++) begin
      result[k] = |(lead & LEN_MASK[k]);
    end
    return result;
  endfunction

  // Leading one position plus one
  function automatic logic [6:0] bitlen(input logic [63:0] value);
    /* verilator no_inline_task */
    return smear_len(smear(value));
  endfunction

  // Smear of the magnitude of a signed value. The magnitude is not formed,
  // because its carry chain was the longest part of a leading-one count.
  function automatic logic [RAW_W-1:0] mag_smear(input logic signed [RAW_W-1:0] value);
    /* verilator no_inline_task */
    logic [RAW_W-1:0] ones;
    logic [RAW_W-1:0] spread;
    ones = value[RAW_W-1] ? ~value : value;
    spread[RAW_W-1] = ones[RAW_W-1];
    for (int i = RAW_W - 2; i >= 0; i--) spread[i] = ones[i] | spread[i+1];
    // Carry a negative power of two into the next bit
    if (value[RAW_W-1] && spread == ones) return {spread[RAW_W-2:0], 1'b1};
    return spread;
  endfunction

  // Leading one position plus one of the larger magnitude of a complex value
  function automatic logic [6:0] bits_of(input craw_t value);
    /* verilator no_inline_task */
    return smear_len(64'(mag_smear(value.re) | mag_smear(value.im)));
  endfunction

  // Smear of the larger magnitude of a complex value
  function automatic logic [RAW_W-1:0] cplx_smear(input craw_t value);
    /* verilator no_inline_task */
    return mag_smear(value.re) | mag_smear(value.im);
  endfunction

  // Length of a smear less an offset. Each bit of the result is an OR of the
  // one-hot top of the smear, so the offset costs no adder.
  function automatic lead_t smear_lead(input logic [RAW_W-1:0] ones, input int offset);
    /* verilator no_inline_task */
    logic  [RAW_W-1:0] top;
    lead_t             result;
    top = ones & ~(ones >> 1);
    result = ones[0] ? '0 : lead_t'(-offset);
    for (int p = 0; p < RAW_W; p++) result = result | ({8{top[p]}} & lead_t'(p + 1 - offset));
    return result;
  endfunction

  // Round half up by n >= 0 bits, capped where every 40-bit value rounds to 0
  function automatic logic signed [RAW_W-1:0] rnd_right(input logic signed [RAW_W-1:0] value,
                                                        input int unsigned n);
    /* verilator no_inline_task */
    logic signed [RAW_W:0] wide;
    if (n == 0) return value;
    if (n > SHIFT_MAX) return '0;
    wide = ((RAW_W + 1)'(value) >>> (n - 1)) + (RAW_W + 1)'(1);
    return RAW_W'(wide >>> 1);
  endfunction

  function automatic amount_t amount_of(input int n);
    /* verilator no_inline_task */
    if (n > int'(PRE_W) + 1) return amount_t'(PRE_W + 1);
    if (n < -int'(PRE_W) - 1) return -amount_t'(PRE_W + 1);
    return amount_t'(n);
  endfunction

  // Round a value of up to PRE_W bits by a limited amount (left shift below 0)
  // and saturate it at the raw width. The overflow of a left shift is found
  // from the bits that it would move past the sign, with no leading-one count.
  function automatic logic signed [RAW_W-1:0] rnd_any(input logic signed [PRE_W-1:0] value,
                                                      input amount_t n);
    /* verilator no_inline_task */
    logic signed [  PRE_W:0] wide;
    logic signed [PRE_W-1:0] shifted;
    logic        [PRE_W-1:0] size;
    logic        [      5:0] right;
    logic        [      5:0] left;
    logic                    over;
    logic signed [RAW_W-1:0] hi;
    hi = RAW_W'((64'sd1 <<< (RAW_W - 1)) - 64'sd1);
    right = (n >= amount_t'(1)) ? 6'(n - amount_t'(1)) : '0;
    left = (n <= amount_t'(0)) ? 6'(-n) : '0;
    if (n >= amount_t'(1)) begin
      wide = ((PRE_W + 1)'(value) >>> right) + (PRE_W + 1)'(1);
      shifted = PRE_W'(wide >>> 1);
      if (shifted[PRE_W-1:RAW_W-1] == '0 || shifted[PRE_W-1:RAW_W-1] == '1) return RAW_W'(shifted);
      return shifted[PRE_W-1] ? -hi - RAW_W'(1) : hi;
    end
    size = value[PRE_W-1] ? ~value : value;
    over = (left >= 6'(RAW_W)) && (value != '0);
    for (int i = 0; i < PRE_W; i++) begin
      if (size[i] && (i >= RAW_W - 1 || left >= 6'(RAW_W - 1 - i))) over = 1'b1;
    end
    if (over) return value[PRE_W-1] ? -hi - RAW_W'(1) : hi;
    return RAW_W'(value) <<< left;
  endfunction

  // Round by a limited amount whose left shifts cannot overflow, because the
  // amount comes from the leading-one count of the value or of its set
  function automatic logic signed [RAW_W-1:0] rnd_fit(input logic signed [RAW_W-1:0] value,
                                                      input amount_t n);
    /* verilator no_inline_task */
    logic signed [RAW_W:0] wide;
    logic [5:0] right;
    logic [5:0] left;
    right = (n >= amount_t'(1)) ? 6'(n - amount_t'(1)) : '0;
    left  = (n <= amount_t'(0)) ? 6'(-n) : '0;
    if (n >= amount_t'(1)) begin
      wide = ((RAW_W + 1)'(value) >>> right) + (RAW_W + 1)'(1);
      return RAW_W'(wide >>> 1);
    end
    return value <<< left;
  endfunction

  // Round by a small amount, with shifts of at most 31 bits
  function automatic logic signed [RAW_W-1:0] rnd_near(input logic signed [RAW_W-1:0] value,
                                                       input near_t n);
    /* verilator no_inline_task */
    logic signed [RAW_W:0] wide;
    logic [4:0] right;
    logic [4:0] left;
    right = (n >= near_t'(1)) ? 5'(n - near_t'(1)) : '0;
    left  = (n <= near_t'(0)) ? 5'(-n) : '0;
    if (n >= near_t'(1)) begin
      wide = ((RAW_W + 1)'(value) >>> right) + (RAW_W + 1)'(1);
      return RAW_W'(wide >>> 1);
    end
    return value <<< left;
  endfunction

  // Limit a wide exponent difference to a rounding amount
  function automatic amount_t amount_lim(input sum_exp_t n);
    /* verilator no_inline_task */
    if (n > sum_exp_t'(PRE_W + 1)) return amount_t'(PRE_W + 1);
    if (n < -sum_exp_t'(PRE_W + 1)) return -amount_t'(PRE_W + 1);
    return amount_t'(n);
  endfunction

  // Limit an exponent difference to a right shift of an aligned sum
  function automatic logic [5:0] shift_lim(input sum_exp_t n);
    /* verilator no_inline_task */
    if (n <= 0) return '0;
    if (n > sum_exp_t'(SHIFT_MAX)) return 6'(SHIFT_MAX);
    return 6'(n);
  endfunction

  // Largest of values[e .. MAX_ANT-1] for every e, in three levels of pairs
  function automatic sexp_t [MAX_ANT-1:0] suffix_max(input sexp_t [MAX_ANT-1:0] values);
    /* verilator no_inline_task */
    sexp_t [MAX_ANT-1:0] level;
    sexp_t [MAX_ANT-1:0] next;
    level = values;
    for (int s = 1; s < MAX_ANT; s *= 2) begin
      for (int e = 0; e < MAX_ANT; e++) begin
        if (e + s < MAX_ANT && level[(e+s)%MAX_ANT] > level[e]) next[e] = level[(e+s)%MAX_ANT];
        else next[e] = level[e];
      end
      level = next;
    end
    return level;
  endfunction

  // Limit a raw value to a signed width, which it fits when every bit from
  // the sign of the width up equals the sign
  function automatic logic signed [RAW_W-1:0] lim(input logic signed [RAW_W-1:0] value,
                                                  input int unsigned width);
    /* verilator no_inline_task */
    logic signed [RAW_W-1:0] hi;
    logic signed [RAW_W-1:0] upper;
    hi = (RAW_W'(1) <<< (width - 1)) - RAW_W'(1);
    upper = value >>> (width - 1);
    if (upper == '0 || upper == '1) return value;
    return value[RAW_W-1] ? -hi - RAW_W'(1) : hi;
  endfunction

  // Limit a raw complex value to the mantissa width
  function automatic cman_t cman_lim(input craw_t value);
    /* verilator no_inline_task */
    cman_t result;
    result.re = MAN_W'(lim(value.re, MAN_W));
    result.im = MAN_W'(lim(value.im, MAN_W));
    return result;
  endfunction

  // Round right by n bits and limit to the mantissa width
  function automatic cman_t cman_of(input craw_t value, input int unsigned n);
    /* verilator no_inline_task */
    cman_t result;
    result.re = MAN_W'(lim(rnd_right(value.re, n), MAN_W));
    result.im = MAN_W'(lim(rnd_right(value.im, n), MAN_W));
    return result;
  endfunction

  // Largest of the flagged values, found in a tree of pairs to keep the compare
  // chain three deep
  function automatic set_max_t set_max(input sum_exp_t [MAX_ANT-1:0] values,
                                       input logic [MAX_ANT-1:0] flags);
    /* verilator no_inline_task */
    set_max_t node[2*MAX_ANT];
    for (int e = 0; e < MAX_ANT; e++) node[MAX_ANT+e] = '{found: flags[e], value: values[e]};
    for (int i = MAX_ANT - 1; i >= 1; i--) begin
      if (!node[2*i+1].found || (node[2*i].found && node[2*i].value >= node[2*i+1].value)) begin
        node[i] = node[2*i];
      end else begin
        node[i] = node[2*i+1];
      end
    end
    return node[1];
  endfunction

endpackage
