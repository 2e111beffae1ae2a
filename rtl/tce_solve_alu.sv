// Solver engine datapath, from the operands to the written results
module tce_solve_alu
  import tce_pkg::*;
  import tce_solve_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // Operation and its operands, one cycle after the turn
    input  logic                     in_valid,
    input  op_e                      in_op,
    input  logic                     in_first,
    input  logic                     in_last,
    input  slot_idx_t                in_slot,
    input  thread_ctx_t              in_ctx,
    input  mword_t                   in_a,
    input  mword_t                   in_b,
    input  rhalf_t                   in_lo,
    input  rhalf_t                   in_hi,
    // The channel exponent of the thread input is taken from the context
    /* verilator lint_off UNUSEDSIGNAL */
    input  thread_in_t               in_thread,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ REC_W-1:0] in_recip,
    input  logic        [HALF_W-1:0] in_half,
    // Pivot to the reciprocal square root
    output logic                     rsq_start,
    output logic        [ RAW_W-1:0] rsq_pivot,
    output slot_idx_t                rsq_slot,
    output logic        [       2:0] rsq_index,
    // Results, seven cycles after the turn
    output logic                     out_valid,
    output op_e                      out_op,
    output slot_idx_t                out_slot,
    output thread_ctx_t              out_ctx,
    output logic                     out_lo_we,
    output logic                     out_hi_we,
    output rhalf_t                   out_lo,
    output rhalf_t                   out_hi,
    output mword_t                   out_word,
    output logic                     out_fail,
    output logic                     out_res,
    output res_word_t                out_res_word
);

  localparam int unsigned NA = CFG.num_antennas;
  localparam int unsigned REALS = 4 * CMUL_LANES;
  localparam int unsigned PROD_W = 2 * MAN_W;
  localparam logic signed [RAW_W-1:0] DEAD_DIAG = RAW_W'(1) <<< 31;
  localparam int unsigned BASE_IN_W = 48;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [MAN_W-1:0] real_t;

  typedef struct packed {
    op_e         op;
    logic        first;
    logic        last;
    slot_idx_t   slot;
    thread_ctx_t ctx;
  } ctl_t;

  // Operands and values carried from stage to stage
  typedef struct packed {
    cman_t [CMUL_LANES-1:0]     x;
    cman_t [CMUL_LANES-1:0]     y;
    logic                       conj;
    logic                       neg;
    logic [CMUL_LANES-1:0][5:0] shift;
    rhalf_t                     acc;
    rhalf_t                     base;
    craw_t [MAX_ANT-1:0]        raw;
    sexp_t [MAX_ANT-1:0]        exps;
    logic [MAX_ANT-1:0]         mask;
    logic [REC_W-1:0]           recip;
    logic [HALF_W-1:0]          half;
    logic [2:0]                 entry;
    mant_t                      nm;
    sexp_t                      ne;
    sexp_t                      g;
    logic [5:0]                 sp;
    logic                       pivot_ok;
    logic [MAX_LAYERS-1:0][5:0] s1;
  } data_t;

  ctl_t c2_q, c3_q, c4_q, c5_q, c6_q, c7_q;
  data_t d2_q, d3_q, d4_q, d5_q;
  logic [7:2] valid_q;

  function automatic sexp_t range_max(input sexp_t [MAX_ANT-1:0] values, input int lo,
                                      input int hi);
    /* verilator no_inline_task */
    sexp_t result;
    result = sexp_t'(-(1 << (SEXP_W - 1)));
    for (int i = 0; i < MAX_ANT; i++) begin
      if (i >= lo && i <= hi && values[i] > result) result = values[i];
    end
    return result;
  endfunction

  function automatic logic [5:0] shift_of(input int value);
    /* verilator no_inline_task */
    if (value <= 0) return '0;
    if (value > SHIFT_MAX) return 6'(SHIFT_MAX);
    return 6'(value);
  endfunction

  // Round a wide covariance value and limit it to the base width. A left shift
  // that reaches the width saturates.
  function automatic logic signed [RAW_W-1:0] base_rnd(input logic signed [BASE_IN_W-1:0] value,
                                                       input int n);
    /* verilator no_inline_task */
    logic signed [         63:0] wide;
    logic signed [         63:0] hi;
    logic        [BASE_IN_W-1:0] size;
    hi = (64'sd1 <<< (BASE_W - 1)) - 64'sd1;
    if (n >= 1) begin
      wide = ((64'(value) >>> (n - 1)) + 64'sd1) >>> 1;
    end else begin
      size = value[BASE_IN_W-1] ? BASE_IN_W'(~value) : BASE_IN_W'(value);
      if (value == '0) wide = '0;
      else if (int'(bitlen(64'(size))) - n >= BASE_W) wide = value[BASE_IN_W-1] ? -hi - 64'sd1 : hi;
      else wide = 64'(value) <<< (-n);
    end
    if (wide > hi) return RAW_W'(hi);
    if (wide < -hi - 64'sd1) return RAW_W'(-hi - 64'sd1);
    return RAW_W'(wide);
  endfunction

  function automatic logic [6:0] bits_of(input craw_t value);
    /* verilator no_inline_task */
    return bitlen(64'(mag_raw(value)));
  endfunction

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------
  logic mrc;
  logic [3:0] size;
  sexp_t gram_exp;
  sexp_t [MAX_ANT-1:0] step_exp;
  sexp_t [MAX_ANT-1:0] ekm8;

  always_comb begin
    for (int i = 0; i < MAX_ANT; i++) begin
      ekm8[i] = (i < MAX_LAYERS) ? in_ctx.ekm[i%MAX_LAYERS] : sexp_t'(-(1 << (SEXP_W - 1)));
    end
  end

  assign mrc  = (in_ctx.cand == 2'(CAND_MRC));
  assign size = in_ctx.fac ? 4'(MAX_LAYERS) : 4'(NA);

  // Exponent of G + I, even
  always_comb begin
    int t;
    if (mrc) t = 2 * int'(in_ctx.ea) + int'(in_ctx.bg);
    else if (in_ctx.bg != '0)
      t = (2 * int'(in_ctx.ea) + int'(in_ctx.bg) > 1) ? 2 * int'(in_ctx.ea) + int'(in_ctx.bg) : 1;
    else t = 1;
    gram_exp = sexp_t'(t[0] ? t - 31 : t - 32);
  end

  // Exponents of the terms of the current triangular inverse
  always_comb begin
    for (int i = 0; i < MAX_ANT; i++) begin
      step_exp[i] = sexp_t'(int'(in_ctx.el[i]) +
                            (in_ctx.fac ? int'(in_ctx.ekm[i%MAX_LAYERS]) : int'(in_ctx.ekr[i])));
    end
  end

  always_ff @(posedge clk) begin
    data_t d;
    int    j;
    int    k;
    int    h;
    int    base_shift;
    d = '0;
    j = int'(in_ctx.j);
    k = int'(in_ctx.k);
    h = int'(in_ctx.h);
    d.recip = in_recip;
    d.half = in_half;
    d.raw = {in_hi, in_lo};
    d.acc = in_ctx.h ? in_hi : in_lo;
    d.nm = in_thread.noise_mant;
    d.ne = in_thread.noise_exp;

    unique case (in_op)
      OP_BASE, OP_CHOL: begin
        for (int e = 0; e < CMUL_LANES; e++) begin
          d.x[e] = in_a[CMUL_LANES*h+e];
          d.y[e] = in_a[j];
          d.shift[e] = shift_of(int'(in_ctx.ex) - 2 * int'(in_ctx.el[k]));
        end
        d.conj = 1'b1;
        d.neg  = 1'b1;
        // Column j of the loaded covariance or of the Gram matrix plus identity
        for (int e = 0; e < MAX_ANT; e++) begin
          logic signed [BASE_IN_W-1:0] re;
          logic signed [BASE_IN_W-1:0] im;
          craw_t value;
          re = '0;
          im = '0;
          value = '0;
          if (!in_ctx.fac) begin
            if (e == j) begin
              if (in_thread.irc) begin
                int idx;
                idx = 8 * j - (j * (j - 1)) / 2;
                re  = (in_thread.cov[idx].re < 0) ? '0 : BASE_IN_W'(in_thread.cov[idx].re);
              end else begin
                re = BASE_IN_W'(in_thread.noise_mant);
              end
              re = re + BASE_IN_W'(in_thread.load);
            end else if (e > j && in_thread.irc) begin
              int idx;
              idx = 8 * j - (j * (j - 1)) / 2 + (e - j);
              re  = BASE_IN_W'(in_thread.cov[idx].re);
              im  = -BASE_IN_W'(in_thread.cov[idx].im);
            end
            value.re = base_rnd(re, int'(in_thread.kr));
            value.im = base_rnd(im, int'(in_thread.kr));
          end else if (e < MAX_LAYERS) begin
            base_shift = int'(gram_exp) - 2 * int'(in_ctx.ea);
            if (!in_ctx.valid[e] || !in_ctx.valid[j]) begin
              value.re = (e == j) ? DEAD_DIAG : '0;
            end else if (mrc) begin
              if (e == j) begin
                value.re = rnd_sat(in_lo[e].re, base_shift, BASE_W);
                if (in_ctx.bg == '0 || value.re < (RAW_W'(1) <<< PIVOT_MIN_LOG2)) begin
                  value.re = DEAD_DIAG;
                end
              end
            end else begin
              logic signed [RAW_W-1:0] ident;
              ident = '0;
              if (e == j) begin
                if (gram_exp <= 0) ident = RAW_W'(1) <<< (-int'(gram_exp));
                else if (gram_exp == 1) ident = RAW_W'(1);
              end
              value.re = rnd_sat(rnd_sat(in_lo[e].re, base_shift, RAW_W) + ident, 0, BASE_W);
              value.im = rnd_sat(in_lo[e].im, base_shift, BASE_W);
            end
          end
          if (e / CMUL_LANES == h) d.base[e%CMUL_LANES] = value;
          d.raw[e] = (in_op == OP_BASE) ? value : d.raw[e];
        end
      end

      OP_PIVOT: begin
        for (int e = 0; e < MAX_ANT; e++) d.mask[e] = (e >= j) && (e < int'(size));
      end

      OP_SCALE: begin
        for (int e = 0; e < MAX_ANT; e++) begin
          d.raw[e]  = craw_of(in_a[e]);
          d.mask[e] = (e >= j) && (e < int'(size));
        end
      end

      OP_INV: begin
        for (int e = 0; e < CMUL_LANES; e++) begin
          d.x[e] = in_b[CMUL_LANES*h+e];
          d.y[e] = in_a[j];
          d.shift[e] =
              shift_of(int'(range_max(step_exp, CMUL_LANES * h + e, j - 1)) - int'(step_exp[k]));
        end
      end

      OP_ROWFIN: begin
        for (int e = 0; e < MAX_ANT; e++) begin
          d.mask[e] = (e <= j);
          if (e < j) begin
            d.raw[e].re = (e < CMUL_LANES) ? -in_lo[e%CMUL_LANES].re : -in_hi[e%CMUL_LANES].re;
            d.raw[e].im = (e < CMUL_LANES) ? -in_lo[e%CMUL_LANES].im : -in_hi[e%CMUL_LANES].im;
            d.exps[e]   = range_max(step_exp, e, j - 1);
          end else if (e == j) begin
            d.raw[e]  = '{re: RAW_W'(1), im: '0};
            d.exps[e] = '0;
          end else begin
            d.raw[e] = '0;
          end
        end
      end

      OP_DOTA: begin
        for (int e = 0; e < CMUL_LANES; e++) begin
          d.x[e] = in_b[CMUL_LANES*h+e];
          d.y[e] = in_thread.hn[j][CMUL_LANES*h+e];
        end
        d.acc = (k >= CMUL_LANES) ? in_hi : in_lo;
        d.entry = 3'(k);
        d.exps[0] = sexp_t'(int'(in_ctx.ekr[k]) + int'(in_ctx.eh));
        d.mask[0] = 1'b1;
      end

      OP_AMRC: begin
        for (int e = 0; e < MAX_ANT; e++) begin
          d.raw[e] = craw_of(in_thread.hn[j][e]);
          d.raw[e].re = d.raw[e].re <<< 16;
          d.raw[e].im = d.raw[e].im <<< 16;
          d.exps[e] = sexp_t'(int'(in_ctx.eh) - 16);
          d.mask[e] = (e < NA);
        end
      end

      OP_RNDA, OP_RNDZ, OP_RNDV, OP_RNDW: begin
        for (int e = 0; e < MAX_ANT; e++) begin
          unique case (in_op)
            OP_RNDA: d.exps[e] = sexp_t'((mrc ? -16 : int'(in_ctx.ekr[e])) + int'(in_ctx.eh));
            OP_RNDZ:
            d.exps[e] =
                sexp_t'(int'(in_ctx.ea) + (mrc ? -16 : int'(range_max(in_ctx.ekr, e, NA - 1))));
            OP_RNDV: d.exps[e] = sexp_t'(int'(in_ctx.ekm[j]) + int'(in_ctx.ez));
            default:
            d.exps[e] = sexp_t'(int'(in_ctx.ev) + int'(range_max(ekm8, j, MAX_LAYERS - 1)));
          endcase
          d.mask[e] = (e < NA) && (in_op != OP_RNDW || (in_ctx.valid[j] && !in_ctx.dead[j]));
        end
      end

      OP_DOTG: begin
        for (int e = 0; e < CMUL_LANES; e++) begin
          d.x[e] = in_b[CMUL_LANES*h+e];
          d.y[e] = in_a[CMUL_LANES*h+e];
        end
        d.conj  = 1'b1;
        d.entry = 3'(k);
        d.acc   = in_lo;
      end

      OP_Z: begin
        for (int e = 0; e < CMUL_LANES; e++) begin
          d.x[e] = in_b[CMUL_LANES*h+e];
          d.y[e] = in_a[k];
          d.shift[e] = shift_of(
              int'(range_max(in_ctx.ekr, CMUL_LANES * h + e, NA - 1)) - int'(in_ctx.ekr[k]));
          d.exps[e] =
              sexp_t'(int'(in_ctx.ea) + int'(range_max(in_ctx.ekr, CMUL_LANES * h + e, NA - 1)));
          d.mask[e] = (CMUL_LANES * h + e < NA);
        end
        d.conj = 1'b1;
      end

      OP_ZMRC: begin
        for (int e = 0; e < MAX_ANT; e++) begin
          d.raw[e].re = RAW_W'(in_a[e].re) <<< 16;
          d.raw[e].im = -(RAW_W'(in_a[e].im) <<< 16);
          d.exps[e]   = sexp_t'(int'(in_ctx.ea) - 16);
          d.mask[e]   = (e < NA);
        end
      end

      OP_V: begin
        for (int e = 0; e < CMUL_LANES; e++) begin
          d.x[e] = in_a[CMUL_LANES*h+e];
          d.y[e] = in_b[k];
          d.exps[e] = sexp_t'(int'(in_ctx.ekm[j]) + int'(in_ctx.ez));
          d.mask[e] = (CMUL_LANES * h + e < NA);
        end
      end

      OP_U: begin
        for (int e = 0; e < CMUL_LANES; e++) begin
          d.x[e] = in_a[CMUL_LANES*h+e];
          d.y[e] = in_b[j];
          d.shift[e] = shift_of(int'(range_max(ekm8, j, MAX_LAYERS - 1)) - int'(in_ctx.ekm[k]));
          d.exps[e] = sexp_t'(int'(in_ctx.ev) + int'(range_max(ekm8, j, MAX_LAYERS - 1)));
          d.mask[e] = (CMUL_LANES * h + e < NA) && in_ctx.valid[j] && !in_ctx.dead[j];
        end
        d.conj = 1'b1;
      end

      OP_SQ: begin
        for (int e = 0; e < CMUL_LANES; e++) begin
          d.x[e] = in_b[e];
          d.y[e] = in_b[e];
          d.shift[e] =
              shift_of(2 * (int'(range_max(ekm8, e, MAX_LAYERS - 1)) - int'(in_ctx.ekm[j])));
        end
        d.conj = 1'b1;
        d.acc  = in_lo;
      end

      OP_NV: begin
        for (int e = 0; e < MAX_LAYERS; e++) begin
          d.exps[e] = sexp_t'(2 * int'(range_max(ekm8, e, MAX_LAYERS - 1)));
        end
      end

      default: ;
    endcase
    d2_q <= d;
  end

  always_ff @(posedge clk) begin
    c2_q.op <= in_op;
    c2_q.first <= in_first;
    c2_q.last <= in_last;
    c2_q.slot <= in_slot;
    c2_q.ctx <= in_ctx;
    if ((in_op == OP_BASE || (in_op == OP_CHOL && in_first)) && in_ctx.fac) begin
      c2_q.ctx.ex <= gram_exp;
    end
    if (in_op == OP_BASE || (in_op == OP_CHOL && in_first)) begin
      if (in_ctx.fac && mrc && in_ctx.valid[in_ctx.j[1:0]]) begin
        logic signed [RAW_W-1:0] diag;
        diag = rnd_sat(in_lo[in_ctx.j[1:0]].re, int'(gram_exp) - 2 * int'(in_ctx.ea), BASE_W);
        if (in_ctx.bg == '0 || diag < (RAW_W'(1) <<< PIVOT_MIN_LOG2)) begin
          c2_q.ctx.dead[in_ctx.j[1:0]] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Normalized sets: exponent and shifts
  // --------------------------------------------------------------------------
  sexp_t                       g3_q;
  logic  [           5:0]      sp3_q;
  logic                        pivot_ok3_q;
  logic  [MAX_LAYERS-1:0][5:0] s13_q;
  logic                        clamp3_q;

  always_ff @(posedge clk) begin
    int best;
    int len;
    best = -100000;
    unique case (c2_q.op)
      OP_PIVOT: begin
        for (int e = 0; e < MAX_ANT; e++) begin
          len = int'(bits_of(d2_q.raw[e]));
          if (d2_q.mask[e] && len > best) best = len;
        end
        sp3_q <= (best > 17) ? 6'(best - 17) : '0;
      end
      OP_ROWFIN: begin
        for (int e = 0; e < MAX_ANT; e++) begin
          len = int'(bits_of(d2_q.raw[e]));
          if (d2_q.mask[e] && len != 0 && int'(d2_q.exps[e]) + len > best) begin
            best = int'(d2_q.exps[e]) + len;
          end
        end
        g3_q <= sexp_t'(best - 17);
      end
      OP_RNDA, OP_RNDZ, OP_RNDV: begin
        g3_q <= c2_q.ctx.snz ? sexp_t'(int'(c2_q.ctx.smax) - 17) : '0;
      end
      OP_RNDW: begin
        int ew;
        ew = int'(c2_q.ctx.smax) - 14;
        clamp3_q <= c2_q.ctx.snz && ew > 63;
        if (!c2_q.ctx.snz) g3_q <= '0;
        else if (ew > 63) g3_q <= sexp_t'(63);
        else if (ew < -64) g3_q <= sexp_t'(-64);
        else g3_q <= sexp_t'(ew);
      end
      OP_NV: begin
        for (int e = 0; e < MAX_LAYERS; e++) begin
          len = int'(bits_of(d2_q.raw[e]));
          s13_q[e] <= (len > 17) ? 6'(len - 17) : '0;
        end
      end
      default: ;
    endcase
    pivot_ok3_q <= (d2_q.raw[c2_q.ctx.j].re >= (RAW_W'(1) <<< PIVOT_MIN_LOG2)) &&
        ((64'(d2_q.raw[c2_q.ctx.j].re) <<< PIVOT_REL_LOG2) >= 64'(c2_q.ctx.diag));
    c3_q <= c2_q;
    d3_q <= d2_q;
  end

  assign rsq_start = valid_q[2] && c2_q.op == OP_PIVOT &&
      (d2_q.raw[c2_q.ctx.j].re >= (RAW_W'(1) <<< PIVOT_MIN_LOG2));
  assign rsq_pivot = d2_q.raw[c2_q.ctx.j].re;
  assign rsq_slot = c2_q.slot;
  assign rsq_index = c2_q.ctx.j;

  // --------------------------------------------------------------------------
  // Rounding to mantissas and the multiplier operands
  // --------------------------------------------------------------------------
  real_t  [REALS-1:0] ma4_q;
  real_t  [REALS-1:0] mb4_q;
  mword_t             word4_q;
  logic               sat4_q;

  always_ff @(posedge clk) begin
    mword_t word;
    logic   saturated;
    word = '0;
    saturated = c3_q.op == OP_RNDW && clamp3_q;
    unique case (c3_q.op)
      OP_PIVOT: begin
        for (int e = 0; e < MAX_ANT; e++) begin
          if (d3_q.mask[e]) word[e] = cman_of(d3_q.raw[e], int'(sp3_q));
        end
      end
      OP_ROWFIN, OP_RNDA, OP_RNDZ, OP_RNDV: begin
        for (int e = 0; e < MAX_ANT; e++) begin
          if (d3_q.mask[e]) word[e] = cman_of(d3_q.raw[e], int'(g3_q) - int'(d3_q.exps[e]));
        end
      end
      OP_RNDW: begin
        for (int e = 0; e < MAX_ANT; e++) begin
          if (d3_q.mask[e]) begin
            int n;
            logic signed [RAW_W-1:0] re16;
            logic signed [RAW_W-1:0] im16;
            n = int'(g3_q) - int'(d3_q.exps[e]);
            re16 = rnd_sat(d3_q.raw[e].re, n, 16);
            im16 = rnd_sat(d3_q.raw[e].im, n, 16);
            if (re16 != rnd_sat(
                    d3_q.raw[e].re, n, RAW_W
                ) || im16 != rnd_sat(
                    d3_q.raw[e].im, n, RAW_W
                )) begin
              saturated = 1'b1;
            end
            word[e].re = MAN_W'(re16);
            word[e].im = MAN_W'(im16);
          end
        end
      end
      OP_NV: begin
        for (int e = 0; e < MAX_LAYERS; e++) begin
          word[e].re = MAN_W'(rnd_right(d3_q.raw[e].re, int'(s13_q[e])));
        end
      end
      default: ;
    endcase

    // Route the operands to the sixteen real multipliers
    for (int r = 0; r < REALS; r++) begin
      ma4_q[r] <= '0;
      mb4_q[r] <= '0;
    end
    unique case (c3_q.op)
      OP_SCALE, OP_ROWFIN: begin
        for (int e = 0; e < MAX_ANT; e++) begin
          cman_t value;
          value = (c3_q.op == OP_SCALE) ? cman_of(d3_q.raw[e], 0) : word[e];
          ma4_q[2*e]   <= value.re;
          ma4_q[2*e+1] <= value.im;
          mb4_q[2*e]   <= MAN_W'(d3_q.recip);
          mb4_q[2*e+1] <= MAN_W'(d3_q.recip);
        end
      end
      OP_NV: begin
        for (int e = 0; e < MAX_LAYERS; e++) begin
          ma4_q[e] <= word[e].re;
          mb4_q[e] <= MAN_W'(d3_q.nm);
        end
      end
      default: begin
        for (int e = 0; e < CMUL_LANES; e++) begin
          ma4_q[4*e]   <= d3_q.x[e].re;
          mb4_q[4*e]   <= d3_q.y[e].re;
          ma4_q[4*e+1] <= d3_q.x[e].im;
          mb4_q[4*e+1] <= d3_q.y[e].im;
          ma4_q[4*e+2] <= d3_q.x[e].re;
          mb4_q[4*e+2] <= d3_q.y[e].im;
          ma4_q[4*e+3] <= d3_q.x[e].im;
          mb4_q[4*e+3] <= d3_q.y[e].re;
        end
      end
    endcase
    word4_q <= word;
    sat4_q <= saturated;
    c4_q <= c3_q;
    d4_q <= d3_q;
    d4_q.g <= g3_q;
    d4_q.sp <= sp3_q;
    d4_q.pivot_ok <= pivot_ok3_q;
    d4_q.s1 <= s13_q;
  end

  // --------------------------------------------------------------------------
  // Products
  // --------------------------------------------------------------------------
  prod_t  [REALS-1:0] p5_q;
  mword_t             word5_q;
  logic               sat5_q;

  always_ff @(posedge clk) begin
    for (int r = 0; r < REALS; r++) p5_q[r] <= ma4_q[r] * mb4_q[r];
    word5_q <= word4_q;
    sat5_q <= sat4_q;
    c5_q <= c4_q;
    d5_q <= d4_q;
  end

  // --------------------------------------------------------------------------
  // Sums
  // --------------------------------------------------------------------------
  craw_t  [MAX_ANT-1:0] r6_q;
  mword_t               word6_q;
  logic                 sat6_q;
  data_t                d6_q;

  always_ff @(posedge clk) begin
    craw_t [MAX_ANT-1:0] result;
    craw_t [CMUL_LANES-1:0] prod;
    result = d5_q.raw;
    for (int e = 0; e < CMUL_LANES; e++) begin
      if (d5_q.conj) begin
        prod[e].re = RAW_W'(p5_q[4*e]) + RAW_W'(p5_q[4*e+1]);
        prod[e].im = RAW_W'(p5_q[4*e+3]) - RAW_W'(p5_q[4*e+2]);
      end else begin
        prod[e].re = RAW_W'(p5_q[4*e]) - RAW_W'(p5_q[4*e+1]);
        prod[e].im = RAW_W'(p5_q[4*e+2]) + RAW_W'(p5_q[4*e+3]);
      end
    end

    unique case (c5_q.op)
      OP_CHOL, OP_INV, OP_Z, OP_V, OP_U: begin
        for (int e = 0; e < CMUL_LANES; e++) begin
          craw_t init;
          craw_t term;
          term.re = rnd_right(prod[e].re, int'(d5_q.shift[e]));
          term.im = rnd_right(prod[e].im, int'(d5_q.shift[e]));
          if (c5_q.first) init = (c5_q.op == OP_CHOL) ? d5_q.base[e] : '0;
          else init = d5_q.acc[e];
          if (d5_q.neg) begin
            result[e].re = init.re - term.re;
            result[e].im = init.im - term.im;
          end else begin
            result[e].re = init.re + term.re;
            result[e].im = init.im + term.im;
          end
        end
      end
      OP_SQ: begin
        for (int e = 0; e < CMUL_LANES; e++) begin
          logic signed [RAW_W-1:0] term;
          term = rnd_right(prod[e].re, int'(d5_q.shift[e]));
          result[e] = d5_q.acc[e];
          if (e == int'(c5_q.ctx.j)) result[e] = '{re: term, im: '0};
          else if (e < int'(c5_q.ctx.j)) result[e].re = d5_q.acc[e].re + term;
        end
      end
      OP_DOTA, OP_DOTG: begin
        craw_t sum;
        sum = c5_q.first ? '0 : d5_q.acc[d5_q.entry[1:0]];
        for (int e = 0; e < CMUL_LANES; e++) begin
          sum.re = sum.re + prod[e].re;
          sum.im = sum.im + prod[e].im;
        end
        for (int e = 0; e < CMUL_LANES; e++) result[e] = d5_q.acc[e];
        result[d5_q.entry[1:0]] = sum;
      end
      OP_SCALE: begin
        for (int e = 0; e < MAX_ANT; e++) begin
          result[e].re = RAW_W'(p5_q[2*e]);
          result[e].im = RAW_W'(p5_q[2*e+1]);
        end
      end
      OP_NV: begin
        for (int e = 0; e < MAX_LAYERS; e++) begin
          if (c5_q.ctx.cand != 2'(CAND_MRC)) result[e].re = d5_q.raw[e].re;
          else if (word5_q[e].re == MAN_W'(1 << 17)) result[e].re = RAW_W'(d5_q.nm) <<< 17;
          else result[e].re = RAW_W'(p5_q[e]);
          result[e].im = '0;
        end
      end
      default: ;
    endcase

    r6_q <= result;
    word6_q <= word5_q;

    // Round the inverse row
    if (c5_q.op == OP_ROWFIN) begin
      for (int e = 0; e < MAX_ANT; e++) begin
        craw_t value;
        value.re = RAW_W'(p5_q[2*e]);
        value.im = RAW_W'(p5_q[2*e+1]);
        word6_q[e] <= d5_q.mask[e] ? cman_of(value, 17) : '0;
      end
    end
    sat6_q <= sat5_q;
    c6_q   <= c5_q;
    d6_q   <= d5_q;
  end

  // --------------------------------------------------------------------------
  // Set maxima and final rounding
  // --------------------------------------------------------------------------
  craw_t  [   MAX_ANT-1:0]      r7_q;
  mword_t                       word7_q;
  logic                         sat7_q;
  sexp_t                        fmax7_q;
  logic                         fnz7_q;
  logic   [           6:0]      blen7_q;
  logic   [MAX_LAYERS-1:0][6:0] vlen7_q;
  // Each operation reads only its own fields of the carried data
  /* verilator lint_off UNUSEDSIGNAL */
  data_t                        d7_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    int   best;
    logic found;
    best  = -100000;
    found = 1'b0;
    unique case (c6_q.op)
      OP_SCALE: begin
        for (int e = 0; e < MAX_ANT; e++) begin
          if (d6_q.mask[e] && int'(bits_of(r6_q[e])) > best) best = int'(bits_of(r6_q[e]));
        end
      end
      OP_DOTA: begin
        if (bits_of(r6_q[d6_q.entry[1:0]]) != '0) begin
          found = 1'b1;
          best  = int'(d6_q.exps[0]) + int'(bits_of(r6_q[d6_q.entry[1:0]]));
        end
      end
      OP_AMRC, OP_ZMRC, OP_Z, OP_V, OP_U: begin
        for (int e = 0; e < MAX_ANT; e++) begin
          if ((e < CMUL_LANES || c6_q.op == OP_AMRC || c6_q.op == OP_ZMRC) && d6_q.mask[e] &&
              bits_of(
                  r6_q[e]
              ) != '0 && int'(d6_q.exps[e]) + int'(bits_of(
                  r6_q[e]
              )) > best) begin
            found = 1'b1;
            best  = int'(d6_q.exps[e]) + int'(bits_of(r6_q[e]));
          end
        end
      end
      default: ;
    endcase
    fmax7_q <= sexp_t'(best);
    fnz7_q  <= found;
    blen7_q <= 7'(best);
    for (int e = 0; e < MAX_LAYERS; e++) vlen7_q[e] <= bits_of(r6_q[e]);
    r7_q <= r6_q;
    word7_q <= word6_q;
    sat7_q <= sat6_q;
    c7_q <= c6_q;
    d7_q <= d6_q;
  end

  // Control of the stages

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[6:2], in_valid};
  end

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  always_comb begin
    thread_ctx_t ctx;
    int j;
    int g;
    int f;
    logic signed [SEXP_W-1:0] ek;
    int ev;
    int s;
    logic signed [RAW_W-1:0] m;
    logic [5:0] len;
    mword_t word;
    g = 0;
    f = 0;
    ek = 0;
    ev = 0;
    s = 0;
    m = '0;
    len = '0;
    word = '0;
    ctx = c7_q.ctx;
    j = int'(c7_q.ctx.j);
    out_valid = valid_q[7];
    out_op = c7_q.op;
    out_slot = c7_q.slot;
    out_lo_we = 1'b0;
    out_hi_we = 1'b0;
    out_lo = r7_q[CMUL_LANES-1:0];
    out_hi = r7_q[MAX_ANT-1:CMUL_LANES];
    out_word = word7_q;
    out_fail = 1'b0;
    out_res = 1'b0;
    out_res_word = '0;
    out_res_word.seg = ctx.seg;
    out_res_word.cand = ctx.cand;
    out_res_word.layer = 2'(j);

    unique case (c7_q.op)
      OP_BASE: begin
        out_lo_we = 1'b1;
        out_hi_we = 1'b1;
        ctx.diag  = BASE_W'(r7_q[0].re);
      end
      OP_CHOL: begin
        out_lo_we = !ctx.h;
        out_hi_we = ctx.h;
        out_hi = r7_q[CMUL_LANES-1:0];
        if (c7_q.first && j / CMUL_LANES == int'(ctx.h)) begin
          ctx.diag = BASE_W'(d7_q.base[j%CMUL_LANES].re);
        end
      end
      OP_INV, OP_Z, OP_V, OP_U, OP_SQ: begin
        out_lo_we = !ctx.h || c7_q.op == OP_SQ;
        out_hi_we = ctx.h && c7_q.op != OP_SQ;
        out_hi = r7_q[CMUL_LANES-1:0];
      end
      OP_DOTA, OP_DOTG: begin
        out_lo_we = (d7_q.entry < 3'(CMUL_LANES));
        out_hi_we = (d7_q.entry >= 3'(CMUL_LANES));
        out_hi = r7_q[CMUL_LANES-1:0];
        if (c7_q.op == OP_DOTG && c7_q.last && ctx.k == ctx.j && ctx.valid[ctx.j[1:0]]) begin
          len = 6'(bits_of(r7_q[d7_q.entry[1:0]]));
          if (len > ctx.bg) ctx.bg = len;
        end
      end
      OP_AMRC, OP_ZMRC: begin
        out_lo_we = 1'b1;
        out_hi_we = 1'b1;
      end
      OP_PIVOT: begin
        ctx.sp   = d7_q.sp;
        out_fail = !d7_q.pivot_ok;
      end
      OP_SCALE: begin
        f = int'(ctx.sp) - 16 - int'(d7_q.half) + (int'(ctx.ex) >>> 1);
        g = f + int'(blen7_q) - 17;
        for (int e = 0; e < MAX_ANT; e++) begin
          if (d7_q.mask[e]) word[e] = cman_of(r7_q[e], int'(blen7_q) - 17);
        end
        out_word  = word;
        ctx.el[j] = sexp_t'(g);
        if (g > (int'(ctx.ex) >>> 1)) out_fail = 1'b1;
      end
      OP_ROWFIN: begin
        ek = sexp_t'(int'(d7_q.g) + 1 - int'(d7_q.half) - (int'(ctx.ex) >>> 1));
        if (ctx.fac) ctx.ekm[j%MAX_LAYERS] = ek;
        else ctx.ekr[j] = ek;
      end
      OP_RNDA: ctx.ea = d7_q.g;
      OP_RNDZ: ctx.ez = d7_q.g;
      OP_RNDV: ctx.ev = d7_q.g;
      OP_RNDW: begin
        ctx.ew  = d7_q.g;
        ctx.sat = ctx.sat || sat7_q;
        out_res = 1'b1;
        for (int e = 0; e < MAX_ANT; e++) begin
          out_res_word.w[e].re = word7_q[e].re[15:0];
          out_res_word.w[e].im = word7_q[e].im[15:0];
        end
      end
      OP_NV: begin
        out_res = 1'b1;
        out_res_word.status = 1'b1;
        for (int e = 0; e < MAX_LAYERS; e++) begin
          ev = int'(d7_q.exps[e]);
          if (ctx.cand == 2'(CAND_MRC)) ev = ev + int'(d7_q.s1[e]) + int'(d7_q.ne);
          s = int'(vlen7_q[e]) - 16;
          m = rnd_sat(r7_q[e].re, s, RAW_W);
          if (m == (RAW_W'(1) <<< 16)) begin
            m = RAW_W'(1) <<< 15;
            s = s + 1;
          end
          if (!ctx.valid[e]) begin
            out_res_word.nv_mant[e] = '0;
            out_res_word.nv_exp[e]  = '0;
          end else if (ctx.dead[e]) begin
            out_res_word.nv_mant[e] = '1;
            out_res_word.nv_exp[e]  = bfp_exp_t'(63);
          end else if (r7_q[e].re == '0) begin
            out_res_word.nv_mant[e] = '0;
            out_res_word.nv_exp[e]  = '0;
          end else if (ev + s > 63) begin
            out_res_word.nv_mant[e] = '1;
            out_res_word.nv_exp[e] = bfp_exp_t'(63);
            ctx.sat = 1'b1;
          end else if (ev + s < -64) begin
            out_res_word.nv_mant[e] = '0;
            out_res_word.nv_exp[e]  = '0;
          end else begin
            out_res_word.nv_mant[e] = mant_t'(m);
            out_res_word.nv_exp[e]  = bfp_exp_t'(ev + s);
          end
        end
        out_res_word.w_exp = bfp_exp_t'(ctx.ew);
        out_res_word.sat = ctx.sat;
        out_res_word.dead = ctx.dead;
        ctx.active = 1'b0;
      end
      OP_FAIL: begin
        out_res = 1'b1;
        out_res_word.status = 1'b1;
        out_res_word.fail = 1'b1;
        ctx.active = 1'b0;
      end
      default: ;
    endcase

    // Fold the set maximum of the last operation on each entry
    if (c7_q.last && fnz7_q &&
        (c7_q.op == OP_DOTA || c7_q.op == OP_AMRC || c7_q.op == OP_Z ||
         c7_q.op == OP_ZMRC || c7_q.op == OP_V || c7_q.op == OP_U)) begin
      if (!ctx.snz || fmax7_q > ctx.smax) ctx.smax = fmax7_q;
      ctx.snz = 1'b1;
    end
    if (c7_q.last && (c7_q.op == OP_RNDA || c7_q.op == OP_RNDZ || c7_q.op == OP_RNDV)) begin
      ctx.snz  = 1'b0;
      ctx.smax = '0;
    end
    if (out_fail) ctx.fail = 1'b1;
    out_ctx = ctx;
  end

`ifndef SYNTHESIS
  valid_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q[7] |-> c7_q.ctx.active);
`endif

endmodule
