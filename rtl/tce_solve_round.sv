// Solver normalized sets and rounding
module tce_solve_round
  import tce_pkg::*;
  import tce_solve_pkg::*;
(
    input  logic                  clk,
    input  logic                  in_valid,
    input  alu_ctl_t              in_ctl,
    input  opnd_t                 in_data,
    // Pivot to the reciprocal square root
    output logic                  rsq_start,
    output logic      [RAW_W-1:0] rsq_pivot,
    output slot_idx_t             rsq_slot,
    output logic      [      2:0] rsq_index,
    // Multiplier operands and the fields read after the products
    output alu_ctl_t              out_ctl,
    output late_t                 out_data,
    output real_t     [REALS-1:0] out_ma,
    output real_t     [REALS-1:0] out_mb
);

  localparam logic signed [RAW_W-1:0] DEAD_DIAG = RAW_W'(1) <<< 31;

  alu_ctl_t                c3_q;
  set_data_t               d3_q;
  logic signed [RAW_W-1:0] ident3_q;
  logic signed [RAW_W-1:0] pivot2;

  // --------------------------------------------------------------------------
  // Normalized sets: exponent and shifts
  // --------------------------------------------------------------------------
  assign pivot2 = in_data.value[in_ctl.ctx.j].re;

  always_ff @(posedge clk) begin
    lead_t    [MAX_ANT-1:0]      lead;
    sum_exp_t [MAX_ANT-1:0]      keys;
    logic     [MAX_ANT-1:0]      flags;
    set_max_t                    largest;
    logic     [MAX_ANT-1:0][5:0] s1;
    sexp_t                       g;
    logic                        mrc;
    mrc = in_ctl.ctx.cand == 2'(CAND_MRC);

    // Encode the smears of the operand stage less the offset of the set
    // exponent (14 for a weight row, 17 otherwise)
    for (int e = 0; e < MAX_ANT; e++) begin
      if (in_ctl.op == OP_RNDW) lead[e] = smear_lead(in_data.spread[e], 14);
      else lead[e] = smear_lead(in_data.spread[e], 17);
    end

    // Place the counts at their exponents
    for (int e = 0; e < MAX_ANT; e++) begin
      s1[e] = (lead[e] > lead_t'(0)) ? 6'(lead[e]) : '0;
      if (in_ctl.op == OP_PIVOT) begin
        keys[e]  = sum_exp_t'(lead[e]);
        flags[e] = in_data.mask[e];
      end else begin
        keys[e]  = sum_exp_t'(in_data.exps[e]) + sum_exp_t'(lead[e]);
        flags[e] = in_data.mask[e] && in_data.spread[e][0];
      end
    end
    largest = set_max(keys, flags);

    // Take the set exponent of the operation
    g = d3_q.g;
    unique case (in_ctl.op)
      OP_PIVOT: begin
        d3_q.sp <= (largest.found && largest.value > sum_exp_t'(0)) ? 6'(largest.value) : '0;
      end
      // An empty set gives the exponent of a search that starts from -100000
      OP_ROWFIN: g = largest.found ? sexp_t'(largest.value) : sexp_t'(-100000 - 17);
      // Column exponent of An, at least EA_MIN in a pass
      OP_RNDA: begin
        if (in_ctl.ctx.cand == 2'(CAND_MRC)) begin
          g = largest.found ? sexp_t'(largest.value) : '0;
        end else if (!largest.found || largest.value < sum_exp_t'(EA_MIN)) begin
          g = sexp_t'(EA_MIN);
        end else begin
          g = sexp_t'(largest.value);
        end
      end
      OP_RNDZ, OP_RNDV: g = in_ctl.ctx.snz ? in_ctl.ctx.smax - sexp_t'(17) : '0;
      // Weight exponent of the layer row in turn
      OP_RNDW: begin
        sum_exp_t ew;
        ew = largest.value;
        d3_q.clamp <= largest.found && ew > sum_exp_t'(63);
        if (!largest.found) g = '0;
        else if (ew > sum_exp_t'(63)) g = sexp_t'(63);
        else if (ew < sum_exp_t'(-64)) g = sexp_t'(-64);
        else g = sexp_t'(ew);
      end
      default: ;
    endcase
    d3_q.g <= g;

    // Select the amount of every rounder as a base less an entry's own part
    for (int e = 0; e < MAX_ANT; e++) begin
      if (in_ctl.op == OP_BASE || in_ctl.op == OP_CHOL) begin
        d3_q.sub[e] <= '0;
      end else if (in_ctl.op == OP_PIVOT) begin
        d3_q.sub[e] <= '0;
      end else if (in_ctl.op == OP_NV && e < MAX_LAYERS) begin
        d3_q.sub[e] <= -sum_exp_t'(s1[e]);
      end else begin
        d3_q.sub[e] <= sum_exp_t'(in_data.exps[e]);
      end
      if (in_ctl.op == OP_NV && e < MAX_LAYERS && mrc) begin
        d3_q.exps[e] <= sum_exp_t'(in_data.exps[e]) + sum_exp_t'(s1[e]) + sum_exp_t'(in_data.ne);
      end else begin
        d3_q.exps[e] <= sum_exp_t'(in_data.exps[e]);
      end
    end
    if (in_ctl.op == OP_BASE || in_ctl.op == OP_CHOL) d3_q.shift_base <= in_data.base_shift;
    else if (in_ctl.op == OP_PIVOT) begin
      d3_q.shift_base <= (largest.found && largest.value > sum_exp_t'(0)) ? largest.value : '0;
    end else if (in_ctl.op == OP_NV) d3_q.shift_base <= '0;
    else d3_q.shift_base <= sum_exp_t'(g);

    // Identity of the scaled G + I at the exponent of the Gram factor
    if (in_data.ident_exp <= 0) ident3_q <= RAW_W'(1) <<< (-int'(in_data.ident_exp));
    else if (in_data.ident_exp == 1) ident3_q <= RAW_W'(1);
    else ident3_q <= '0;

    d3_q.pivot_ok <= (pivot2 >= (RAW_W'(1) <<< PIVOT_MIN_LOG2)) &&
        ((64'(pivot2) <<< PIVOT_REL_LOG2) >= 64'(in_ctl.ctx.diag));
    d3_q.value <= in_data.value;
    d3_q.mask <= in_data.mask;
    d3_q.x <= in_data.x;
    d3_q.y <= in_data.y;
    d3_q.conj <= in_data.conj;
    d3_q.neg <= in_data.neg;
    d3_q.shift <= in_data.shift;
    d3_q.recip <= in_data.recip;
    d3_q.half <= in_data.half;
    d3_q.entry <= in_data.entry;
    d3_q.nm <= in_data.nm;
    c3_q <= in_ctl;
  end

  assign rsq_start = in_valid && in_ctl.op == OP_PIVOT && (pivot2 >= (RAW_W'(1) <<< PIVOT_MIN_LOG2));
  assign rsq_pivot = pivot2;
  assign rsq_slot = in_ctl.slot;
  assign rsq_index = in_ctl.ctx.j;

  // --------------------------------------------------------------------------
  // Rounding to mantissas and the multiplier operands
  // --------------------------------------------------------------------------
  craw_t  [MAX_ANT-1:0] rounded;
  craw_t  [MAX_ANT-1:0] base;
  mword_t               word;
  logic                 saturated;
  logic                 pivot_dead;
  logic                 ident_add;

  // Round every component once with the amount of its entry
  always_comb begin
    for (int e = 0; e < MAX_ANT; e++) begin
      amount_t n;
      n = amount_lim(d3_q.shift_base - d3_q.sub[e]);
      rounded[e].re = rnd_fit(d3_q.value[e].re, n);
      rounded[e].im = rnd_fit(d3_q.value[e].im, n);
    end
  end

  // Limit the base values of a factor column. The diagonal of a pass is
  // passed on unlimited, because the product stage adds the identity to it
  // and limits it there to keep the adder out of this stage.
  always_comb begin
    int j;
    j = int'(c3_q.ctx.j);
    pivot_dead = 1'b0;
    ident_add = 1'b0;
    for (int e = 0; e < MAX_ANT; e++) begin
      base[e] = '0;
      // A covariance column arrives rounded and limited at dispatch
      if (!c3_q.ctx.fac) begin
        base[e] = rounded[e];
      end else if (e < MAX_LAYERS) begin
        if (!c3_q.ctx.valid[e%MAX_LAYERS] || !c3_q.ctx.valid[j%MAX_LAYERS]) begin
          base[e].re = (e == j) ? DEAD_DIAG : '0;
        end else if (c3_q.ctx.cand == 2'(CAND_MRC)) begin
          if (e == j) begin
            base[e].re = lim(rounded[e].re, BASE_W);
            if (c3_q.ctx.bg == '0 || base[e].re < (RAW_W'(1) <<< PIVOT_MIN_LOG2)) begin
              base[e].re = DEAD_DIAG;
              pivot_dead = 1'b1;
            end
          end
        end else begin
          base[e].re = (e == j) ? rounded[e].re : lim(rounded[e].re, BASE_W);
          base[e].im = lim(rounded[e].im, BASE_W);
          if (e == j) ident_add = 1'b1;
        end
      end
    end
  end

  // Limit the rounded words to the width of the operation
  always_comb begin
    saturated = c3_q.op == OP_RNDW && d3_q.clamp;
    for (int e = 0; e < MAX_ANT; e++) begin
      word[e] = '0;
      unique case (c3_q.op)
        OP_PIVOT, OP_ROWFIN, OP_RNDA, OP_RNDZ, OP_RNDV: begin
          if (d3_q.mask[e]) word[e] = cman_lim(rounded[e]);
        end
        OP_RNDW: begin
          if (d3_q.mask[e]) begin
            word[e].re = MAN_W'(lim(rounded[e].re, 16));
            word[e].im = MAN_W'(lim(rounded[e].im, 16));
            if (RAW_W'(word[e].re) != rounded[e].re || RAW_W'(word[e].im) != rounded[e].im) begin
              saturated = 1'b1;
            end
          end
        end
        OP_NV: begin
          if (e < MAX_LAYERS) word[e].re = MAN_W'(rounded[e].re);
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    logic base_op;
    base_op = c3_q.op == OP_BASE || (c3_q.op == OP_CHOL && c3_q.first);

    // Route the operands to the sixteen real multipliers
    for (int r = 0; r < REALS; r++) begin
      out_ma[r] <= '0;
      out_mb[r] <= '0;
    end
    unique case (c3_q.op)
      OP_SCALE, OP_ROWFIN: begin
        for (int e = 0; e < MAX_ANT; e++) begin
          out_ma[2*e]   <= (c3_q.op == OP_SCALE) ? MAN_W'(d3_q.value[e].re) : word[e].re;
          out_ma[2*e+1] <= (c3_q.op == OP_SCALE) ? MAN_W'(d3_q.value[e].im) : word[e].im;
          out_mb[2*e]   <= MAN_W'(d3_q.recip);
          out_mb[2*e+1] <= MAN_W'(d3_q.recip);
        end
      end
      OP_NV: begin
        for (int e = 0; e < MAX_LAYERS; e++) begin
          out_ma[e] <= word[e].re;
          out_mb[e] <= MAN_W'(d3_q.nm);
        end
      end
      default: begin
        for (int e = 0; e < CMUL_LANES; e++) begin
          out_ma[4*e]   <= d3_q.x[e].re;
          out_mb[4*e]   <= d3_q.y[e].re;
          out_ma[4*e+1] <= d3_q.x[e].im;
          out_mb[4*e+1] <= d3_q.y[e].im;
          out_ma[4*e+2] <= d3_q.x[e].re;
          out_mb[4*e+2] <= d3_q.y[e].im;
          out_ma[4*e+3] <= d3_q.x[e].im;
          out_mb[4*e+3] <= d3_q.y[e].re;
        end
      end
    endcase

    // Start values of the sums, or the values passed to the write-back
    for (int e = 0; e < MAX_ANT; e++) begin
      if (c3_q.op == OP_BASE) out_data.sum_in[e] <= base[e];
      else if (base_op && e < CMUL_LANES) begin
        out_data.sum_in[e] <= base[(CMUL_LANES*int'(c3_q.ctx.h)+e)%MAX_ANT];
      end else begin
        out_data.sum_in[e] <= d3_q.value[e];
      end
    end
    out_data.ident <= ident3_q;
    out_data.ident_add <= base_op && ident_add;
    out_data.word <= word;
    out_data.sat <= saturated;
    out_data.exps <= d3_q.exps;
    out_data.mask <= d3_q.mask;
    out_data.conj <= d3_q.conj;
    out_data.neg <= d3_q.neg;
    out_data.shift <= d3_q.shift;
    out_data.half <= d3_q.half;
    out_data.entry <= d3_q.entry;
    out_data.nm <= d3_q.nm;
    out_data.g <= d3_q.g;
    out_data.sp <= d3_q.sp;
    out_data.pivot_ok <= d3_q.pivot_ok;
    out_ctl <= c3_q;
    if (base_op && c3_q.ctx.fac && pivot_dead) out_ctl.ctx.dead[c3_q.ctx.j[1:0]] <= 1'b1;
  end

endmodule
