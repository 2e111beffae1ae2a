// Solver normalized sets and rounding
module tce_solve_round
  import tce_pkg::*;
  import tce_solve_pkg::*;
(
    input  logic                  clk,
    input  logic                  in_valid,
    input  alu_ctl_t              in_ctl,
    input  alu_data_t             in_data,
    // Pivot to the reciprocal square root
    output logic                  rsq_start,
    output logic      [RAW_W-1:0] rsq_pivot,
    output slot_idx_t             rsq_slot,
    output logic      [      2:0] rsq_index,
    // Multiplier operands, rounded words and the data carried on
    output alu_ctl_t              out_ctl,
    output alu_data_t             out_data,
    output real_t     [REALS-1:0] out_ma,
    output real_t     [REALS-1:0] out_mb,
    output mword_t                out_word,
    output logic                  out_sat
);

  localparam logic signed [RAW_W-1:0] DEAD_DIAG = RAW_W'(1) <<< 31;

  alu_ctl_t                        c3_q;
  alu_data_t                       d3_q;

  // --------------------------------------------------------------------------
  // Normalized sets: exponent and shifts
  // --------------------------------------------------------------------------
  sexp_t                           g3_q;
  logic      [           5:0]      sp3_q;
  logic                            pivot_ok3_q;
  logic      [MAX_LAYERS-1:0][5:0] s13_q;
  logic                            clamp3_q;

  always_ff @(posedge clk) begin
    logic     [MAX_ANT-1:0][6:0] len;
    sum_exp_t [MAX_ANT-1:0]      lengths;
    sum_exp_t [MAX_ANT-1:0]      tops;
    logic     [MAX_ANT-1:0]      counted;
    set_max_t                    largest;
    largest = '0;
    for (int e = 0; e < MAX_ANT; e++) begin
      len[e] = bits_of(in_data.raw[e]);
      counted[e] = in_data.mask[e] && len[e] != '0;
      lengths[e] = sum_exp_t'(len[e]);
      tops[e] = sum_exp_t'(in_data.exps[e]) + sum_exp_t'(len[e]);
    end
    unique case (in_ctl.op)
      OP_PIVOT: begin
        largest = set_max(lengths, in_data.mask);
        sp3_q <= (largest.found && largest.value > sum_exp_t'(17)) ? 6'(largest.value - sum_exp_t'(17)) : '0;
      end
      OP_ROWFIN, OP_RNDA, OP_RNDW: begin
        largest = set_max(tops, counted);
        if (in_ctl.op == OP_ROWFIN) begin
          // An empty set gives the exponent of a search that starts from -100000
          g3_q <= largest.found ? sexp_t'(largest.value - sum_exp_t'(17)) : sexp_t'(-100000 - 17);
        end else if (in_ctl.op == OP_RNDA) begin
          // Column exponent of An, at least EA_MIN in a pass
          if (in_ctl.ctx.cand == 2'(CAND_MRC)) begin
            g3_q <= largest.found ? sexp_t'(largest.value - sum_exp_t'(17)) : '0;
          end else if (!largest.found || largest.value < sum_exp_t'(EA_MIN + 17)) begin
            g3_q <= sexp_t'(EA_MIN);
          end else begin
            g3_q <= sexp_t'(largest.value - sum_exp_t'(17));
          end
        end else begin
          // Weight exponent of the layer row in turn
          int ew;
          ew = int'(largest.value) - 14;
          clamp3_q <= largest.found && ew > 63;
          if (!largest.found) g3_q <= '0;
          else if (ew > 63) g3_q <= sexp_t'(63);
          else if (ew < -64) g3_q <= sexp_t'(-64);
          else g3_q <= sexp_t'(ew);
        end
      end
      OP_RNDZ, OP_RNDV: begin
        g3_q <= in_ctl.ctx.snz ? sexp_t'(int'(in_ctl.ctx.smax) - 17) : '0;
      end
      OP_NV: begin
        for (int e = 0; e < MAX_LAYERS; e++) begin
          s13_q[e] <= (len[e] > 7'd17) ? 6'(len[e] - 7'd17) : '0;
        end
      end
      default: ;
    endcase
    pivot_ok3_q <= (in_data.raw[in_ctl.ctx.j].re >= (RAW_W'(1) <<< PIVOT_MIN_LOG2)) &&
        ((64'(in_data.raw[in_ctl.ctx.j].re) <<< PIVOT_REL_LOG2) >= 64'(in_ctl.ctx.diag));
    c3_q <= in_ctl;
    d3_q <= in_data;
  end

  assign rsq_start = in_valid && in_ctl.op == OP_PIVOT &&
      (in_data.raw[in_ctl.ctx.j].re >= (RAW_W'(1) <<< PIVOT_MIN_LOG2));
  assign rsq_pivot = in_data.raw[in_ctl.ctx.j].re;
  assign rsq_slot = in_ctl.slot;
  assign rsq_index = in_ctl.ctx.j;

  // --------------------------------------------------------------------------
  // Rounding to mantissas and the multiplier operands
  // --------------------------------------------------------------------------

  // Round every component once, with the shift of the operation, and limit the
  // result to the width of the operation afterwards. This keeps one shifter a
  // component, because the flow does not share the shifters of separate branches.
  always_ff @(posedge clk) begin
    mword_t word;
    logic saturated;
    logic base_op;
    logic pivot_dead;
    craw_t [MAX_ANT-1:0] base;
    int j;
    word = '0;
    base = '0;
    pivot_dead = 1'b0;
    j = int'(c3_q.ctx.j);
    saturated = c3_q.op == OP_RNDW && clamp3_q;
    base_op = c3_q.op == OP_BASE || c3_q.op == OP_CHOL;
    for (int e = 0; e < MAX_ANT; e++) begin
      amount_t n;
      logic signed [1:0][PRE_W-1:0] value;
      craw_t rounded;
      cman_t limited;

      // Select the value and the amount ahead of the rounder
      if (base_op) n = d3_q.pre_shift;
      else if (c3_q.op == OP_PIVOT) n = amount_of(int'(sp3_q));
      else if (c3_q.op == OP_NV && e < MAX_LAYERS) n = amount_of(int'(s13_q[e%MAX_LAYERS]));
      else n = amount_of(int'(g3_q) - int'(d3_q.exps[e]));
      if (base_op) value = d3_q.pre[e];
      else value = {PRE_W'(d3_q.raw[e].im), PRE_W'(d3_q.raw[e].re)};
      rounded.re = rnd_pre(value[0], n);
      rounded.im = rnd_pre(value[1], n);
      limited = cman_lim(rounded);

      // Limit a base value to the base width
      if (!c3_q.ctx.fac) begin
        base[e].re = lim(rounded.re, BASE_W);
        base[e].im = lim(rounded.im, BASE_W);
      end else if (e < MAX_LAYERS) begin
        if (!c3_q.ctx.valid[e%MAX_LAYERS] || !c3_q.ctx.valid[j%MAX_LAYERS]) begin
          base[e].re = (e == j) ? DEAD_DIAG : '0;
        end else if (c3_q.ctx.cand == 2'(CAND_MRC)) begin
          if (e == j) begin
            base[e].re = lim(rounded.re, BASE_W);
            if (c3_q.ctx.bg == '0 || base[e].re < (RAW_W'(1) <<< PIVOT_MIN_LOG2)) begin
              base[e].re = DEAD_DIAG;
              pivot_dead = 1'b1;
            end
          end
        end else begin
          base[e].re = lim(rounded.re + ((e == j) ? d3_q.ident : '0), BASE_W);
          base[e].im = lim(rounded.im, BASE_W);
        end
      end

      unique case (c3_q.op)
        OP_PIVOT, OP_ROWFIN, OP_RNDA, OP_RNDZ, OP_RNDV: begin
          if (d3_q.mask[e]) word[e] = limited;
        end
        OP_RNDW: begin
          if (d3_q.mask[e]) begin
            word[e].re = MAN_W'(lim(rounded.re, 16));
            word[e].im = MAN_W'(lim(rounded.im, 16));
            if (RAW_W'(word[e].re) != rounded.re || RAW_W'(word[e].im) != rounded.im) begin
              saturated = 1'b1;
            end
          end
        end
        OP_NV: begin
          if (e < MAX_LAYERS) word[e].re = MAN_W'(rounded.re);
        end
        default: ;
      endcase
    end

    // Route the operands to the sixteen real multipliers
    for (int r = 0; r < REALS; r++) begin
      out_ma[r] <= '0;
      out_mb[r] <= '0;
    end
    unique case (c3_q.op)
      OP_SCALE, OP_ROWFIN: begin
        for (int e = 0; e < MAX_ANT; e++) begin
          cman_t value;
          value = (c3_q.op == OP_SCALE) ? cman_lim(d3_q.raw[e]) : word[e];
          out_ma[2*e]   <= value.re;
          out_ma[2*e+1] <= value.im;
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
    out_word <= word;
    out_sat  <= saturated;
    out_ctl  <= c3_q;
    out_data <= d3_q;
    if (base_op) begin
      for (int e = 0; e < CMUL_LANES; e++) out_data.base[e] <= base[CMUL_LANES*int'(c3_q.ctx.h)+e];
    end
    if (c3_q.op == OP_BASE) out_data.raw <= base;
    if (base_op && (c3_q.op == OP_BASE || c3_q.first) && c3_q.ctx.fac && pivot_dead) begin
      out_ctl.ctx.dead[c3_q.ctx.j[1:0]] <= 1'b1;
    end
    out_data.g <= g3_q;
    out_data.sp <= sp3_q;
    out_data.pivot_ok <= pivot_ok3_q;
    out_data.s1 <= s13_q;
  end


endmodule
