// Solver operand selection
module tce_solve_operand
  import tce_pkg::*;
  import tce_solve_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                      clk,
    input  op_e                       in_op,
    input  logic                      in_first,
    input  logic                      in_last,
    input  slot_idx_t                 in_slot,
    input  thread_ctx_t               in_ctx,
    input  mword_t                    in_a,
    input  mword_t                    in_b,
    input  rhalf_t                    in_lo,
    input  rhalf_t                    in_hi,
    input  in_word_t                  in_thread,
    input  logic        [  REC_W-1:0] in_recip,
    input  logic        [ HALF_W-1:0] in_half,
    input  sexp_t       [MAX_ANT-1:0] in_step_exp,
    output alu_ctl_t                  out_ctl,
    output opnd_t                     out_data
);

  localparam int unsigned NA = CFG.num_antennas;
  localparam sexp_t EXP_MIN = sexp_t'(-(1 << (SEXP_W - 1)));

  logic       mrc;
  logic [3:0] size;
  int         j;
  int         k;
  int         h;

  assign mrc  = (in_ctx.cand == 2'(CAND_MRC));
  assign size = in_ctx.fac ? 4'(MAX_LAYERS) : 4'(NA);
  assign j    = int'(in_ctx.j);
  assign k    = int'(in_ctx.k);
  assign h    = int'(in_ctx.h);

  // The column exponents of An are held in the upper column exponents of the
  // covariance factor, which no step reads once An is formed
  sexp_t [MAX_LAYERS-1:0] ea;

  always_comb begin
    for (int l = 0; l < MAX_LAYERS; l++) ea[l] = in_ctx.el[EA_ENTRY+l];
  end

  // Exponent of the scaled G + I, even
  sexp_t gram_exp;

  always_comb begin
    int t;
    if (mrc || in_ctx.bg > 6'(GRAM_TOP_MIN)) t = int'(in_ctx.bg);
    else t = GRAM_TOP_MIN;
    gram_exp = sexp_t'(t[0] ? t - 31 : t - 32);
  end

  // Range maxima of the exponents of the operation, one network for every op
  sexp_t [MAX_ANT-1:0] ekm8;
  sexp_t [MAX_ANT-1:0] range_in;
  sexp_t [MAX_ANT-1:0] range_max;

  always_comb begin
    for (int i = 0; i < MAX_ANT; i++) begin
      ekm8[i] = (i < MAX_LAYERS) ? in_ctx.ekm[i%MAX_LAYERS] : EXP_MIN;
      unique case (in_op)
        OP_INV, OP_ROWFIN: range_in[i] = (i < j) ? in_step_exp[i] : EXP_MIN;
        OP_RNDZ, OP_Z: range_in[i] = (i < NA) ? in_ctx.ekr[i] : EXP_MIN;
        default: range_in[i] = ekm8[i];
      endcase
    end
    range_max = suffix_max(range_in);
  end

  // Alignment shifts of the sums, one subtractor a lane
  logic [CMUL_LANES-1:0][5:0] shift;

  always_comb begin
    sum_exp_t minuend;
    sum_exp_t subtrahend;
    for (int e = 0; e < CMUL_LANES; e++) begin
      unique case (in_op)
        OP_CHOL: begin
          minuend = sum_exp_t'(in_ctx.ex);
          subtrahend = 2 * sum_exp_t'(in_ctx.el[k]);
        end
        OP_INV: begin
          minuend = sum_exp_t'(range_max[CMUL_LANES*h+e]);
          subtrahend = sum_exp_t'(in_step_exp[k]);
        end
        OP_Z: begin
          minuend = sum_exp_t'(range_max[CMUL_LANES*h+e]);
          subtrahend = sum_exp_t'(in_ctx.ekr[k]);
        end
        OP_U: begin
          minuend = sum_exp_t'(range_max[j]);
          subtrahend = sum_exp_t'(ekm8[k]);
        end
        default: begin
          minuend = 2 * sum_exp_t'(range_max[e]);
          subtrahend = 2 * sum_exp_t'(ekm8[j]);
        end
      endcase
      shift[e] = (in_op == OP_CHOL || in_op == OP_INV || in_op == OP_Z || in_op == OP_U ||
                  in_op == OP_SQ) ? shift_lim(minuend - subtrahend) : '0;
    end
  end

  // Set exponents of the values, one adder an entry
  sexp_t [MAX_ANT-1:0] exps;

  always_comb begin
    sexp_t common;
    sexp_t own;
    unique case (in_op)
      OP_DOTA, OP_AMRC, OP_RNDA: common = in_ctx.eh;
      OP_RNDV, OP_V: common = in_ctx.ez;
      OP_RNDW, OP_U: common = in_ctx.ev;
      default: common = '0;
    endcase
    for (int e = 0; e < MAX_ANT; e++) begin
      unique case (in_op)
        OP_DOTA: own = in_ctx.ekr[k];
        OP_AMRC, OP_ZMRC: own = sexp_t'(-16);
        OP_RNDA: own = mrc ? sexp_t'(-16) : in_ctx.ekr[e];
        OP_RNDZ: own = mrc ? sexp_t'(-16) : range_max[e];
        OP_RNDV, OP_V: own = in_ctx.ekm[j%MAX_LAYERS];
        OP_RNDW: own = range_max[j] - ea[j%MAX_LAYERS];
        OP_U: own = range_max[j];
        OP_Z: own = range_max[(CMUL_LANES*h+e)%MAX_ANT];
        OP_NV: own = sexp_t'(2 * (int'(range_max[e]) - int'(ea[e%MAX_LAYERS])));
        OP_ROWFIN: own = (e < j) ? range_max[e] : '0;
        default: own = '0;
      endcase
      exps[e] = common + own;
    end
  end

  // Entries that a set or a write takes
  logic [MAX_ANT-1:0] mask;

  always_comb begin
    logic layer_kept;
    layer_kept = in_ctx.valid[j%MAX_LAYERS] && !in_ctx.dead[j%MAX_LAYERS];
    for (int e = 0; e < MAX_ANT; e++) begin
      unique case (in_op)
        OP_PIVOT, OP_SCALE: mask[e] = (e >= j) && (e < int'(size));
        OP_ROWFIN: mask[e] = (e <= j);
        OP_AMRC, OP_ZMRC, OP_RNDA, OP_RNDZ, OP_RNDV: mask[e] = (e < NA);
        OP_RNDW: mask[e] = (e < NA) && layer_kept;
        OP_Z, OP_V: mask[e] = (e < CMUL_LANES) && (CMUL_LANES * h + e < NA);
        OP_U: mask[e] = (e < CMUL_LANES) && (CMUL_LANES * h + e < NA) && layer_kept;
        default: mask[e] = 1'b0;
      endcase
    end
  end

  // Values ahead of the rounders and the sums
  craw_t [MAX_ANT-1:0] value;

  always_comb begin
    rhalf_t acc;
    logic   base_op;
    base_op = in_op == OP_BASE || (in_op == OP_CHOL && in_first);
    if (in_op == OP_DOTA) acc = (k >= CMUL_LANES) ? in_hi : in_lo;
    else if (in_op == OP_DOTG || in_op == OP_SQ) acc = in_lo;
    else acc = in_ctx.h ? in_hi : in_lo;

    for (int e = 0; e < MAX_ANT; e++) begin
      craw_t raw;
      raw = (e < CMUL_LANES) ? in_lo[e%CMUL_LANES] : in_hi[e%CMUL_LANES];
      value[e] = '0;
      if (base_op) begin
        // Column j of the loaded covariance or of the Gram matrix
        if (!in_ctx.fac) begin
          value[e].re = RAW_W'(in_thread[e].re);
          value[e].im = RAW_W'(in_thread[e].im);
        end else begin
          value[e] = in_lo[e%CMUL_LANES];
        end
      end else begin
        unique case (in_op)
          OP_SCALE: begin
            value[e].re = RAW_W'(in_a[e].re);
            value[e].im = RAW_W'(in_a[e].im);
          end
          OP_ROWFIN: begin
            if (e < j) begin
              value[e].re = -raw.re;
              value[e].im = -raw.im;
            end else if (e == j) begin
              value[e].re = RAW_W'(1);
            end
          end
          OP_AMRC: begin
            value[e].re = RAW_W'(in_chan(in_thread[e]).re) <<< 16;
            value[e].im = RAW_W'(in_chan(in_thread[e]).im) <<< 16;
          end
          OP_ZMRC: begin
            value[e].re = RAW_W'(in_a[e].re) <<< 16;
            value[e].im = -(RAW_W'(in_a[e].im) <<< 16);
          end
          OP_PIVOT, OP_RNDA, OP_RNDZ, OP_RNDV, OP_RNDW, OP_NV: value[e] = raw;
          default: if (e < CMUL_LANES) value[e] = acc[e%CMUL_LANES];
        endcase
      end
    end
  end

  // Smear the magnitude of every value here and leave the encode of its
  // length to the set stage. The smear is the deep part of a leading-one
  // count, and the set stage has the slack for the encode.
  logic [MAX_ANT-1:0][RAW_W-1:0] spread;

  always_comb begin
    for (int e = 0; e < MAX_ANT; e++) spread[e] = cplx_smear(value[e]);
  end

  // Multiplier operands, one complex pair a lane
  cman_t [CMUL_LANES-1:0] x;
  cman_t [CMUL_LANES-1:0] y;

  always_comb begin
    int lane_h;
    lane_h = (in_op == OP_SQ) ? 0 : h;
    for (int e = 0; e < CMUL_LANES; e++) begin
      if (in_op == OP_CHOL || in_op == OP_V || in_op == OP_U) x[e] = in_a[CMUL_LANES*lane_h+e];
      else x[e] = in_b[CMUL_LANES*lane_h+e];
      unique case (in_op)
        OP_CHOL, OP_INV: y[e] = in_a[j];
        OP_DOTA: y[e] = in_chan(in_thread[CMUL_LANES*lane_h+e]);
        OP_DOTG: y[e] = in_a[CMUL_LANES*lane_h+e];
        OP_Z: y[e] = in_a[k];
        OP_V: y[e] = in_b[k];
        OP_U: y[e] = in_b[j];
        default: y[e] = in_b[e];
      endcase
    end
  end

  always_ff @(posedge clk) begin
    out_data.value <= value;
    out_data.exps <= exps;
    out_data.spread <= spread;
    out_data.mask <= mask;
    out_data.x <= x;
    out_data.y <= y;
    out_data.conj <= in_op == OP_CHOL || in_op == OP_DOTG || in_op == OP_Z || in_op == OP_U ||
        in_op == OP_SQ;
    out_data.neg <= in_op == OP_CHOL;
    out_data.shift <= shift;
    if (!in_ctx.fac) out_data.base_shift <= '0;
    else out_data.base_shift <= sum_exp_t'(gram_exp);
    out_data.ident_exp <= sum_exp_t'(gram_exp) + 2 * sum_exp_t'(ea[j%MAX_LAYERS]);
    out_data.recip <= in_recip;
    out_data.half <= in_half;
    out_data.entry <= in_ctx.k;
    out_data.nm <= in_ctx.noise_mant;
    out_data.ne <= in_ctx.noise_exp;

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
