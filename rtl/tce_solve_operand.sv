// Solver operand selection
module tce_solve_operand
  import tce_pkg::*;
  import tce_solve_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                     clk,
    input  op_e                      in_op,
    input  logic                     in_first,
    input  logic                     in_last,
    input  slot_idx_t                in_slot,
    input  thread_ctx_t              in_ctx,
    input  mword_t                   in_a,
    input  mword_t                   in_b,
    input  rhalf_t                   in_lo,
    input  rhalf_t                   in_hi,
    input  in_word_t                 in_thread,
    input  logic        [ REC_W-1:0] in_recip,
    input  logic        [HALF_W-1:0] in_half,
    output alu_ctl_t                 out_ctl,
    output alu_data_t                out_data
);

  localparam int unsigned NA = CFG.num_antennas;

  function automatic sexp_t range_max(input sexp_t [MAX_ANT-1:0] values, input int lo,
                                      input int hi);
    /* verilator no_inline_task */
    sum_exp_t [MAX_ANT-1:0] wide;
    logic     [MAX_ANT-1:0] flags;
    set_max_t               largest;
    for (int i = 0; i < MAX_ANT; i++) begin
      wide[i]  = sum_exp_t'(values[i]);
      flags[i] = i >= lo && i <= hi;
    end
    largest = set_max(wide, flags);
    return largest.found ? sexp_t'(largest.value) : sexp_t'(-(1 << (SEXP_W - 1)));
  endfunction

  function automatic logic [5:0] shift_of(input int value);
    /* verilator no_inline_task */
    if (value <= 0) return '0;
    if (value > SHIFT_MAX) return 6'(SHIFT_MAX);
    return 6'(value);
  endfunction

  logic mrc;
  logic [3:0] size;
  sexp_t gram_exp;
  sexp_t [MAX_ANT-1:0] step_exp;
  sexp_t [MAX_ANT-1:0] ekm8;
  sexp_t [MAX_LAYERS-1:0] ea;

  always_comb begin
    for (int i = 0; i < MAX_ANT; i++) begin
      ekm8[i] = (i < MAX_LAYERS) ? in_ctx.ekm[i%MAX_LAYERS] : sexp_t'(-(1 << (SEXP_W - 1)));
    end
  end

  // The column exponents of An are held in the upper column exponents of the
  // covariance factor, which no step reads once An is formed
  always_comb begin
    for (int l = 0; l < MAX_LAYERS; l++) ea[l] = in_ctx.el[EA_ENTRY+l];
  end

  assign mrc  = (in_ctx.cand == 2'(CAND_MRC));
  assign size = in_ctx.fac ? 4'(MAX_LAYERS) : 4'(NA);

  // Exponent of the scaled G + I, even
  always_comb begin
    int t;
    if (mrc || in_ctx.bg > 6'(GRAM_TOP_MIN)) t = int'(in_ctx.bg);
    else t = GRAM_TOP_MIN;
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
    alu_data_t d;
    int    ident_exp;
    int    j;
    int    k;
    int    h;
    d = '0;
    j = int'(in_ctx.j);
    k = int'(in_ctx.k);
    h = int'(in_ctx.h);
    d.recip = in_recip;
    d.half = in_half;
    d.raw = {in_hi, in_lo};
    d.acc = in_ctx.h ? in_hi : in_lo;
    d.nm = in_ctx.noise_mant;
    d.ne = in_ctx.noise_exp;

    unique case (in_op)
      OP_BASE, OP_CHOL: begin
        for (int e = 0; e < CMUL_LANES; e++) begin
          d.x[e] = in_a[CMUL_LANES*h+e];
          d.y[e] = in_a[j];
          d.shift[e] = shift_of(int'(in_ctx.ex) - 2 * int'(in_ctx.el[k]));
        end
        d.conj = 1'b1;
        d.neg  = 1'b1;
        // Column j of the loaded covariance or of the Gram matrix, rounded in the next stage
        if (!in_ctx.fac) d.pre_shift = amount_of(int'(in_ctx.kr));
        else d.pre_shift = amount_of(int'(gram_exp));
        ident_exp = int'(gram_exp) + 2 * int'(ea[j%MAX_LAYERS]);
        if (ident_exp <= 0) d.ident = RAW_W'(1) <<< (-ident_exp);
        else if (ident_exp == 1) d.ident = RAW_W'(1);
        for (int e = 0; e < MAX_ANT; e++) begin
          logic signed [PRE_W-1:0] re;
          logic signed [PRE_W-1:0] im;
          re = '0;
          im = '0;
          if (!in_ctx.fac) begin
            if (e == j) begin
              if (in_ctx.irc) begin
                re = (in_thread[e].re < 0) ? '0 : PRE_W'(in_thread[e].re);
              end else begin
                re = PRE_W'(in_ctx.noise_mant);
              end
              re = re + PRE_W'(in_ctx.load);
            end else if (e > j && in_ctx.irc) begin
              re = PRE_W'(in_thread[e].re);
              im = -PRE_W'(in_thread[e].im);
            end
          end else begin
            re = PRE_W'(in_lo[e%CMUL_LANES].re);
            im = PRE_W'(in_lo[e%CMUL_LANES].im);
          end
          d.pre[e][0] = PRE_W'(re);
          d.pre[e][1] = im;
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
          d.y[e] = in_chan(in_thread[CMUL_LANES*h+e]);
        end
        d.acc = (k >= CMUL_LANES) ? in_hi : in_lo;
        d.entry = 3'(k);
        d.exps[0] = sexp_t'(int'(in_ctx.ekr[k]) + int'(in_ctx.eh));
        d.mask[0] = 1'b1;
      end

      OP_AMRC: begin
        for (int e = 0; e < MAX_ANT; e++) begin
          d.raw[e] = craw_of(in_chan(in_thread[e]));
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
            OP_RNDZ: d.exps[e] = mrc ? sexp_t'(-16) : range_max(in_ctx.ekr, e, NA - 1);
            OP_RNDV: d.exps[e] = sexp_t'(int'(in_ctx.ekm[j]) + int'(in_ctx.ez));
            default:
            d.exps[e] = sexp_t'(int'(in_ctx.ev) + int'(range_max(ekm8, j, MAX_LAYERS - 1)) -
                                int'(ea[j%MAX_LAYERS]));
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
          d.exps[e] = range_max(in_ctx.ekr, CMUL_LANES * h + e, NA - 1);
          d.mask[e] = (CMUL_LANES * h + e < NA);
        end
        d.conj = 1'b1;
      end

      OP_ZMRC: begin
        for (int e = 0; e < MAX_ANT; e++) begin
          d.raw[e].re = RAW_W'(in_a[e].re) <<< 16;
          d.raw[e].im = -(RAW_W'(in_a[e].im) <<< 16);
          d.exps[e]   = sexp_t'(-16);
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
          d.exps[e] = sexp_t'(2 * (int'(range_max(ekm8, e, MAX_LAYERS - 1)) - int'(ea[e])));
        end
      end

      default: ;
    endcase
    out_data <= d;

    out_ctl.op <= in_op;
    out_ctl.first <= in_first;
    out_ctl.last <= in_last;
    out_ctl.slot <= in_slot;
    out_ctl.ctx <= pipe_of(in_ctx);
    if ((in_op == OP_BASE || (in_op == OP_CHOL && in_first)) && in_ctx.fac) begin
      out_ctl.ctx.ex <= gram_exp;
    end
  end

endmodule
