// Solver set maxima and write-back
module tce_solve_result
  import tce_pkg::*;
  import tce_solve_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  alu_ctl_t                in_ctl,
    input  late_t                   in_data,
    input  craw_t     [MAX_ANT-1:0] in_raw,
    input  logic      [ BASE_W-1:0] in_diag,
    output logic                    out_valid,
    output op_e                     out_op,
    output slot_idx_t               out_slot,
    output pipe_ctx_t               out_ctx,
    output exp_wr_t                 out_exp,
    output logic                    out_lo_we,
    output logic                    out_hi_we,
    output rhalf_t                  out_lo,
    output rhalf_t                  out_hi,
    output mword_t                  out_word,
    output logic                    out_fail,
    output logic                    out_res,
    output res_word_t               out_res_word
);

  alu_ctl_t                       c7_q;

  // --------------------------------------------------------------------------
  // Set maxima and final rounding
  // --------------------------------------------------------------------------
  craw_t    [   MAX_ANT-1:0]      r7_q;
  sexp_t                          fmax7_q;
  logic                           fnz7_q;
  logic     [           6:0]      blen7_q;
  logic     [MAX_LAYERS-1:0][6:0] vlen7_q;
  near_t    [   MAX_ANT-1:0]      amount7_q;
  logic     [           5:0]      entry_len7_q;
  logic     [    BASE_W-1:0]      diag7_q;
  // Each operation reads only its own fields of the carried data
  /* verilator lint_off UNUSEDSIGNAL */
  late_t                          d7_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    logic     [        6:0]      length;
    logic                        found;
    logic     [MAX_ANT-1:0][6:0] len;
    sum_exp_t [MAX_ANT-1:0]      lengths;
    sum_exp_t [MAX_ANT-1:0]      tops;
    logic     [MAX_ANT-1:0]      counted;
    set_max_t                    longest;
    set_max_t                    largest;
    for (int e = 0; e < MAX_ANT; e++) begin
      len[e] = bits_of(in_raw[e]);
      counted[e] = (e < CMUL_LANES || in_ctl.op == OP_ZMRC) && in_data.mask[e] && len[e] != '0;
      lengths[e] = sum_exp_t'(len[e]);
      tops[e] = sum_exp_t'(in_data.exps[e]) + sum_exp_t'(len[e]);
    end

    // Keep the longest value of a scaling apart from the largest top of a
    // sum, so that the wide compares of the tops reach only the set maximum
    // and not the rounding amounts. An empty set gives the value of a search
    // that starts from -100000.
    longest = set_max(lengths, in_data.mask);
    largest = set_max(tops, counted);
    length  = longest.found ? 7'(longest.value) : 7'(-100000);
    found   = largest.found && (in_ctl.op == OP_ZMRC || in_ctl.op == OP_Z || in_ctl.op == OP_V);
    fmax7_q <= found ? sexp_t'(largest.value) : sexp_t'(-100000);
    fnz7_q  <= found;
    blen7_q <= length;
    for (int e = 0; e < MAX_LAYERS; e++) vlen7_q[e] <= len[e];
    entry_len7_q <= 6'(len[in_data.entry[1:0]]);

    // Select the rounding amount of each component ahead of its rounder. Only
    // a scaling (a product of at most 35 bits less 17), an inverse row (17)
    // and the noise variance (a sum of at most 40 bits less 16) read the
    // rounded values, so the amount is kept to six bits.
    for (int e = 0; e < MAX_ANT; e++) begin
      if (in_ctl.op == OP_NV && e < MAX_LAYERS) amount7_q[e] <= near_t'(len[e]) - near_t'(16);
      else if (in_ctl.op == OP_ROWFIN) amount7_q[e] <= near_t'(17);
      else amount7_q[e] <= near_t'(length[5:0]) - near_t'(17);
    end
    r7_q <= in_raw;
    diag7_q <= in_diag;
    c7_q <= in_ctl;
    d7_q <= in_data;
  end

  // Control of the stages

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  always_comb begin
    pipe_ctx_t ctx;
    int j;
    int g;
    int f;
    logic signed [SEXP_W-1:0] ek;
    int ev;
    int s;
    logic signed [RAW_W-1:0] m;
    logic [5:0] len;
    mword_t word;
    craw_t [MAX_ANT-1:0] rounded;
    g = 0;
    f = 0;
    ek = 0;
    ev = 0;
    s = 0;
    m = '0;
    len = '0;
    word = '0;

    // Round each component once
    for (int e = 0; e < MAX_ANT; e++) begin
      rounded[e].re = rnd_near(r7_q[e].re, amount7_q[e]);
      rounded[e].im = rnd_near(r7_q[e].im, amount7_q[e]);
    end

    ctx = c7_q.ctx;
    out_exp = '0;
    j = int'(c7_q.ctx.j);
    out_valid = in_valid;
    out_op = c7_q.op;
    out_slot = c7_q.slot;
    out_lo_we = 1'b0;
    out_hi_we = 1'b0;
    out_lo = r7_q[CMUL_LANES-1:0];
    out_hi = r7_q[MAX_ANT-1:CMUL_LANES];
    out_word = d7_q.word;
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
        ctx.diag  = diag7_q;
      end
      OP_CHOL: begin
        out_lo_we = !ctx.h;
        out_hi_we = ctx.h;
        out_hi = r7_q[CMUL_LANES-1:0];
        if (c7_q.first && j / CMUL_LANES == int'(ctx.h)) ctx.diag = diag7_q;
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
          len = entry_len7_q;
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
          if (d7_q.mask[e]) word[e] = cman_lim(rounded[e]);
        end
        out_word = word;
        out_exp.el = 1'b1;
        out_exp.value = sexp_t'(g);
        if (g > (int'(ctx.ex) >>> 1)) out_fail = 1'b1;
      end
      OP_ROWFIN: begin
        for (int e = 0; e < MAX_ANT; e++) begin
          if (d7_q.mask[e]) word[e] = cman_lim(rounded[e]);
        end
        out_word = word;
        ek = sexp_t'(int'(d7_q.g) + 1 - int'(d7_q.half) - (int'(ctx.ex) >>> 1));
        out_exp.ek = 1'b1;
        out_exp.value = ek;
      end
      OP_RNDA: begin
        out_exp.ea = 1'b1;
        out_exp.value = d7_q.g;
      end
      OP_RNDZ: begin
        out_exp.ez = 1'b1;
        out_exp.value = d7_q.g;
      end
      OP_RNDV: begin
        out_exp.ev = 1'b1;
        out_exp.value = d7_q.g;
      end
      OP_RNDW: begin
        ctx.ew[j%MAX_LAYERS] = bfp_exp_t'(d7_q.g);
        ctx.sat = ctx.sat || d7_q.sat;
        out_res = 1'b1;
        for (int e = 0; e < MAX_ANT; e++) begin
          out_res_word.w[e].re = d7_q.word[e].re[15:0];
          out_res_word.w[e].im = d7_q.word[e].im[15:0];
        end
      end
      OP_NV: begin
        out_res = 1'b1;
        out_res_word.status = 1'b1;
        for (int e = 0; e < MAX_LAYERS; e++) begin
          ev = int'(d7_q.exps[e]);
          s  = int'(vlen7_q[e]) - 16;
          m  = rounded[e].re;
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
        out_res_word.w_exp = ctx.ew;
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
    if (c7_q.last && fnz7_q && (c7_q.op == OP_Z || c7_q.op == OP_ZMRC || c7_q.op == OP_V)) begin
      if (!ctx.snz || fmax7_q > ctx.smax) ctx.smax = fmax7_q;
      ctx.snz = 1'b1;
    end
    if (c7_q.last && (c7_q.op == OP_RNDZ || c7_q.op == OP_RNDV)) begin
      ctx.snz  = 1'b0;
      ctx.smax = '0;
    end
    if (out_fail) ctx.fail = 1'b1;
    out_ctx = ctx;
  end

`ifndef SYNTHESIS
  valid_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> c7_q.ctx.active);
`endif

endmodule
