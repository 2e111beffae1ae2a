// Solver candidate sequencer
module tce_solve_pass
  import tce_pkg::*;
  import tce_solve_pkg::*;
#(
    parameter tce_cfg_t    CFG   = TCE_CFG,
    parameter type         req_t = dot_req_t,
    parameter type         rsp_t = dot_rsp_t,
    parameter type         in_t  = lane_in_t,
    parameter type         res_t = cand_res_t,
    parameter int unsigned CAND  = CAND_PASS0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic start,
    input  logic cancel,
    input  in_t  seg_in,
    output logic req_valid,
    input  logic req_ready,
    output req_t req,
    input  logic rsp_valid,
    input  rsp_t rsp,
    output logic done,
    output res_t res
);

  // Keep every instance a class of its own in Verilator
  /* verilator no_inline_module */

  localparam int unsigned NA = CFG.num_antennas;
  localparam int unsigned NL = MAX_LAYERS;
  localparam int unsigned INFLIGHT_W = 4;
  localparam logic [RAW_W-1:0] MRC_INV_DIAG = RAW_W'(1 << 16);
  localparam logic IS_MRC = (CAND == CAND_MRC);
  localparam logic FULL_COV = CFG.en_irc && !IS_MRC;
  localparam thread_t THREAD = thread_t'(CAND);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_LOAD,
    ST_PIVOT,
    ST_PIVOT_WAIT,
    ST_RSQ,
    ST_DIV,
    ST_DIV_WAIT,
    ST_INV,
    ST_INV_WAIT,
    ST_PROD,
    ST_PROD_WAIT,
    ST_NORM,
    ST_MLOAD,
    ST_NOISE,
    ST_NV,
    ST_DRAIN,
    ST_DONE
  } state_e;

  // Matrix products that end in a row normalization
  typedef enum logic [2:0] {
    PROD_WHITEN,
    PROD_GRAM,
    PROD_Z,
    PROD_V,
    PROD_U
  } prod_e;

  state_e state_q;
  prod_e prod_q;
  logic fact_q;
  idx_t row_q;
  idx_t col_q;
  logic [INFLIGHT_W-1:0] inflight_q;
  logic fail_q;

  // Matrices
  mat_t [MAX_ANT-1:0][MAX_ANT-1:0] rn;
  fac_t lf_q[MAX_ANT][MAX_ANT];
  inv_t kr_q[MAX_ANT][MAX_ANT];
  logic [RSQ_W-1:0] ry_q[MAX_ANT];
  logic [HALF_W-1:0] rh_q[MAX_ANT];
  fac_t an[NL][MAX_ANT];
  fac_t zn[NL][MAX_ANT];
  fac_t vn[NL][MAX_ANT];
  raw_t gw_q[NL][NL];
  mat_t mn[NL][NL];
  fac_t lm_q[NL][NL];
  inv_t km_q[NL][NL];
  logic [RSQ_W-1:0] my_q[NL];
  logic [HALF_W-1:0] mh_q[NL];
  logic [ACC_W-1:0] snv_q[NL];
  logic [RAW_W-1:0] piv_q;
  logic pivot_ok_q;
  logic [NL-1:0] dead;

  // Exponents
  sexp_t er;
  sexp_t ea;
  sexp_t em;

  // --------------------------------------------------------------------------
  // Operand access
  // --------------------------------------------------------------------------
  // Factor, inverse and matrix of the current factorization
  function automatic opnd_t factor_at(input logic fact, input idx_t i, input idx_t k);
    if (fact) return opnd_fac(lm_q[i[1:0]][k[1:0]]);
    if (FULL_COV) return opnd_fac(lf_q[i][k]);
    return '0;
  endfunction

  function automatic opnd_t inverse_at(input logic fact, input idx_t i, input idx_t k);
    if (fact) return opnd_inv(km_q[i[1:0]][k[1:0]]);
    if (IS_MRC) return (i == k) ? '{re: OPND_W'(MRC_INV_DIAG), im: '0} : '0;
    if (FULL_COV) return opnd_inv(kr_q[i][k]);
    return (i == k) ? opnd_inv(kr_q[0][0]) : '0;
  endfunction

  function automatic acc_t matrix_at(input logic fact, input idx_t i, input idx_t k);
    if (fact) return acc_mat(mn[i[1:0]][k[1:0]]);
    return acc_mat(rn[i][k]);
  endfunction

  // --------------------------------------------------------------------------
  // Dot product requests
  // --------------------------------------------------------------------------
  logic last_issue;
  idx_t dim;

  assign dim = fact_q ? idx_t'(NL - 1) : idx_t'(NA - 1);

  always_comb begin
    req = '0;
    req.tag.thread = THREAD;
    req.tag.row = row_q;
    req.tag.col = col_q;
    req_valid = 1'b0;
    last_issue = 1'b0;

    unique case (state_q)
      ST_PIVOT: begin
        req_valid = 1'b1;
        req.tag.dest = DEST_PIVOT;
        req.base = matrix_at(fact_q, col_q, col_q);
        req.negate = 1'b1;
        req.conj = 1'b1;
        for (int t = 0; t < TERMS; t++) begin
          if (idx_t'(t) < col_q) begin
            req.x[t] = factor_at(fact_q, col_q, idx_t'(t));
            req.y[t] = factor_at(fact_q, col_q, idx_t'(t));
          end
        end
        last_issue = 1'b1;
      end

      ST_DIV: begin
        req_valid = 1'b1;
        req.tag.dest = DEST_FACTOR;
        req.base = matrix_at(fact_q, row_q, col_q);
        req.negate = 1'b1;
        req.conj = 1'b1;
        req.post = POST_DIV;
        req.scale = fact_q ? my_q[col_q[1:0]] : ry_q[col_q];
        req.shift = SHIFT_W'(23 + (fact_q ? int'(mh_q[col_q[1:0]]) : int'(rh_q[col_q])));
        for (int t = 0; t < TERMS; t++) begin
          if (idx_t'(t) < col_q) begin
            req.x[t] = factor_at(fact_q, row_q, idx_t'(t));
            req.y[t] = factor_at(fact_q, col_q, idx_t'(t));
          end
        end
        last_issue = (row_q == dim);
      end

      ST_INV: begin
        req_valid = 1'b1;
        req.tag.dest = DEST_INVERSE;
        req.post = POST_NEGDIV;
        req.scale = fact_q ? my_q[row_q[1:0]] : ry_q[row_q];
        req.shift = SHIFT_W'(23 + (fact_q ? int'(mh_q[row_q[1:0]]) : int'(rh_q[row_q])));
        for (int t = 0; t < TERMS; t++) begin
          if (idx_t'(t) >= col_q && idx_t'(t) < row_q) begin
            req.x[t] = factor_at(fact_q, row_q, idx_t'(t));
            req.y[t] = inverse_at(fact_q, idx_t'(t), col_q);
          end
        end
        last_issue = (col_q == row_q - idx_t'(1));
      end

      ST_PROD: begin
        req_valid = 1'b1;
        req.tag.dest = DEST_SCRATCH;
        unique case (prod_q)
          // A = Kr Hn
          PROD_WHITEN: begin
            for (int t = 0; t < TERMS; t++) begin
              if (t < NA && idx_t'(t) <= col_q) begin
                req.x[t].re = OPND_W'(seg_in.hn[t][row_q[1:0]].re);
                req.x[t].im = OPND_W'(seg_in.hn[t][row_q[1:0]].im);
                req.y[t] = inverse_at(1'b0, col_q, idx_t'(t));
              end
            end
          end

          // G = An^H An
          PROD_GRAM: begin
            req.tag.dest = DEST_GRAM;
            req.conj = 1'b1;
            for (int t = 0; t < TERMS; t++) begin
              if (t < NA) begin
                req.x[t] = opnd_fac(an[col_q[1:0]][t]);
                req.y[t] = opnd_fac(an[row_q[1:0]][t]);
              end
            end
          end

          // Z = An^H Kr
          PROD_Z: begin
            req.conj = 1'b1;
            for (int t = 0; t < TERMS; t++) begin
              if (t < NA && idx_t'(t) >= col_q) begin
                req.x[t] = inverse_at(1'b0, idx_t'(t), col_q);
                req.y[t] = opnd_fac(an[row_q[1:0]][t]);
              end
            end
          end

          // V = Km Zn
          PROD_V: begin
            for (int t = 0; t < NL; t++) begin
              if (idx_t'(t) <= row_q) begin
                req.x[t] = opnd_fac(zn[t][col_q]);
                req.y[t] = opnd_inv(km_q[row_q[1:0]][t]);
              end
            end
          end

          // U = Km^H Vn
          default: begin
            req.conj = 1'b1;
            for (int t = 0; t < NL; t++) begin
              if (idx_t'(t) >= row_q) begin
                req.x[t] = opnd_fac(vn[t][col_q]);
                req.y[t] = opnd_inv(km_q[t][row_q[1:0]]);
              end
            end
          end
        endcase
        last_issue = (prod_q != PROD_GRAM) && (row_q == idx_t'(NL - 1))
            && (col_q == idx_t'(NA - 1));
      end

      ST_NOISE: begin
        req_valid = 1'b1;
        req.tag.dest = DEST_NOISE;
        req.conj = 1'b1;
        for (int t = 0; t < NL; t++) begin
          if (idx_t'(t) >= row_q) begin
            req.x[t] = opnd_inv(km_q[t][row_q[1:0]]);
            req.y[t] = opnd_inv(km_q[t][row_q[1:0]]);
          end
        end
        last_issue = (row_q == idx_t'(NL - 1));
      end

      default: ;
    endcase

    if (cancel) req_valid = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Loaded covariance, Gram matrix, row normalization and noise variance
  // --------------------------------------------------------------------------
  logic grant;
  logic own_rsp;
  logic clear;
  logic [NL-1:0] live;

  assign grant = req_valid && req_ready;
  assign own_rsp = rsp_valid && (rsp.tag.thread == THREAD);
  assign clear = start && (state_q == ST_IDLE || state_q == ST_DONE);
  assign live = seg_in.valid & ~dead;

  logic cov_fail;
  logic cov_done;

  if (!IS_MRC) begin : g_cov
    tce_solve_cov #(
        .CFG (CFG),
        .in_t(in_t),
        .CAND(CAND)
    ) u_cov (
        .clk   (clk),
        .rst_n (rst_n),
        .start (clear),
        .cancel(cancel),
        .seg_in(seg_in),
        .rn    (rn),
        .er    (er),
        .fail  (cov_fail),
        .done  (cov_done)
    );
  end else begin : g_no_cov
    assign rn = '0;
    assign er = '0;
    assign cov_fail = 1'b0;
    assign cov_done = 1'b0;

    // The MRC candidate has no covariance
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_cov;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_cov = ^{seg_in.cov, seg_in.cov_exp, seg_in.irc};
  end

  logic norm_start;
  norm_e norm_kind;
  logic norm_sat;
  logic norm_done;
  cplx16_t [NL-1:0][MAX_ANT-1:0] w;
  bfp_exp_t w_exp;

  tce_solve_norm #(
      .CFG(CFG)
  ) u_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .cancel   (cancel),
      .rsp_write(own_rsp && rsp.tag.dest == DEST_SCRATCH),
      .rsp_track(prod_q != PROD_U || live[rsp.tag.row[1:0]]),
      .rsp_row  (rsp.tag.row[1:0]),
      .rsp_col  (rsp.tag.col),
      .rsp_value(rsp.value),
      .start    (norm_start),
      .kind     (norm_kind),
      .chan_exp (seg_in.chan_exp),
      .er       (er),
      .em       (em),
      .live     (live),
      .an       (an),
      .zn       (zn),
      .vn       (vn),
      .w        (w),
      .w_exp    (w_exp),
      .ea       (ea),
      .saturated(norm_sat),
      .done     (norm_done)
  );

  logic gram_fail;
  logic gram_done;

  tce_solve_gram #(
      .CAND(CAND)
  ) u_gram (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .start (state_q == ST_NORM && norm_done && prod_q == PROD_Z),
      .cancel(cancel),
      .gw    (gw_q),
      .ea    (ea),
      .valid (seg_in.valid),
      .mn    (mn),
      .dead  (dead),
      .em    (em),
      .fail  (gram_fail),
      .done  (gram_done)
  );

  mant_t [NL-1:0] nv_mant;
  bfp_exp_t [NL-1:0] nv_exp;
  logic nv_sat;
  logic nv_done;

  tce_solve_nv #(
      .CAND(CAND)
  ) u_nv (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .start     (state_q == ST_NORM && norm_done && prod_q == PROD_U),
      .cancel    (cancel),
      .snv       (snv_q),
      .em        (em),
      .noise_mant(seg_in.noise_mant),
      .noise_exp (seg_in.noise_exp),
      .valid     (seg_in.valid),
      .dead      (dead),
      .nv_mant   (nv_mant),
      .nv_exp    (nv_exp),
      .saturated (nv_sat),
      .done      (nv_done)
  );

  // --------------------------------------------------------------------------
  // Reciprocal square root
  // --------------------------------------------------------------------------
  logic rsq_start;
  logic rsq_done;
  logic rsq_busy;
  logic [RSQ_W-1:0] rsq_recip;
  logic [HALF_W-1:0] rsq_half;

  assign rsq_start = (state_q == ST_PIVOT_WAIT) && (inflight_q == '0) && pivot_ok_q && !cancel;

  tce_solve_rsq u_rsq (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (rsq_start),
      .pivot   (piv_q),
      .done    (rsq_done),
      .busy    (rsq_busy),
      .recip   (rsq_recip),
      .half_exp(rsq_half)
  );

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  // Start the row normalization of a finished product
  always_comb begin
    norm_start = (state_q == ST_PROD_WAIT) && (inflight_q == '0) && !cancel;
    unique case (prod_q)
      PROD_WHITEN: norm_kind = NORM_WHITE;
      PROD_Z:      norm_kind = NORM_RIGHT;
      PROD_V:      norm_kind = NORM_LEFT;
      default:     norm_kind = NORM_WEIGHT;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      prod_q <= PROD_WHITEN;
      fact_q <= 1'b0;
      row_q <= '0;
      col_q <= '0;
      fail_q <= 1'b0;
      inflight_q <= '0;
    end else begin
      unique case ({
        grant, own_rsp
      })
        2'b10:   inflight_q <= inflight_q + INFLIGHT_W'(1);
        2'b01:   inflight_q <= inflight_q - INFLIGHT_W'(1);
        default: ;
      endcase

      if (cancel && state_q != ST_IDLE && state_q != ST_DONE && state_q != ST_DRAIN) begin
        state_q <= ST_DRAIN;
        fail_q  <= 1'b1;
      end else begin
        unique case (state_q)
          ST_IDLE, ST_DONE: begin
            if (start) begin
              fail_q  <= 1'b0;
              fact_q  <= 1'b0;
              prod_q  <= PROD_WHITEN;
              row_q   <= '0;
              col_q   <= '0;
              state_q <= IS_MRC ? ST_PROD : ST_LOAD;
            end
          end

          ST_LOAD: begin
            if (cov_done) begin
              row_q <= '0;
              col_q <= '0;
              if (cov_fail) begin
                fail_q  <= 1'b1;
                state_q <= ST_DONE;
              end else begin
                state_q <= ST_PIVOT;
              end
            end
          end

          ST_PIVOT: if (grant) state_q <= ST_PIVOT_WAIT;

          ST_PIVOT_WAIT: begin
            if (inflight_q == '0) begin
              if (pivot_ok_q) begin
                state_q <= ST_RSQ;
              end else begin
                fail_q  <= 1'b1;
                state_q <= ST_DONE;
              end
            end
          end

          ST_RSQ: begin
            if (rsq_done) begin
              row_q <= col_q;
              if (!fact_q && !FULL_COV) begin
                row_q   <= '0;
                col_q   <= '0;
                state_q <= ST_PROD;
              end else begin
                state_q <= ST_DIV;
              end
            end
          end

          ST_DIV: begin
            if (grant) begin
              row_q <= row_q + idx_t'(1);
              if (last_issue) state_q <= ST_DIV_WAIT;
            end
          end

          ST_DIV_WAIT: begin
            if (inflight_q == '0) begin
              if (col_q == dim) begin
                row_q   <= idx_t'(1);
                col_q   <= '0;
                state_q <= (dim == '0) ? (fact_q ? ST_NOISE : ST_PROD) : ST_INV;
                if (dim == '0) row_q <= '0;
              end else begin
                col_q   <= col_q + idx_t'(1);
                state_q <= ST_PIVOT;
              end
            end
          end

          ST_INV: begin
            if (grant) begin
              col_q <= col_q + idx_t'(1);
              if (last_issue) state_q <= ST_INV_WAIT;
            end
          end

          ST_INV_WAIT: begin
            if (inflight_q == '0) begin
              col_q <= '0;
              if (row_q == dim) begin
                row_q   <= '0;
                state_q <= fact_q ? ST_NOISE : ST_PROD;
              end else begin
                row_q   <= row_q + idx_t'(1);
                state_q <= ST_INV;
              end
            end
          end

          // Sweep rows by columns, or the lower triangle of the Gram matrix
          ST_PROD: begin
            if (grant) begin
              if (prod_q == PROD_GRAM) begin
                if (col_q == row_q) begin
                  col_q <= IS_MRC ? row_q + idx_t'(1) : '0;
                  row_q <= row_q + idx_t'(1);
                  if (row_q == idx_t'(NL - 1)) begin
                    row_q  <= '0;
                    col_q  <= '0;
                    prod_q <= PROD_Z;
                  end
                end else begin
                  col_q <= col_q + idx_t'(1);
                end
              end else if (col_q == idx_t'(NA - 1)) begin
                col_q <= '0;
                row_q <= row_q + idx_t'(1);
              end else begin
                col_q <= col_q + idx_t'(1);
              end
              if (last_issue) state_q <= ST_PROD_WAIT;
            end
          end

          ST_PROD_WAIT: if (norm_start) state_q <= ST_NORM;

          ST_NORM: begin
            if (norm_done) begin
              row_q <= '0;
              col_q <= '0;
              unique case (prod_q)
                PROD_WHITEN: begin
                  prod_q  <= PROD_GRAM;
                  state_q <= ST_PROD;
                end
                PROD_Z:  state_q <= ST_MLOAD;
                PROD_V: begin
                  prod_q  <= PROD_U;
                  state_q <= ST_PROD;
                end
                default: state_q <= ST_NV;
              endcase
            end
          end

          ST_MLOAD: begin
            if (gram_done) begin
              if (gram_fail) begin
                fail_q  <= 1'b1;
                state_q <= ST_DONE;
              end else begin
                fact_q  <= 1'b1;
                row_q   <= '0;
                col_q   <= '0;
                state_q <= ST_PIVOT;
              end
            end
          end

          ST_NOISE: begin
            if (grant) begin
              row_q <= row_q + idx_t'(1);
              if (last_issue) begin
                row_q   <= '0;
                col_q   <= '0;
                prod_q  <= PROD_V;
                state_q <= ST_PROD;
              end
            end
          end

          ST_NV: if (nv_done) state_q <= ST_DONE;

          ST_DRAIN: if (inflight_q == '0 && !rsq_busy) state_q <= ST_DONE;

          default: state_q <= ST_IDLE;
        endcase
      end
    end
  end

  // --------------------------------------------------------------------------
  // Results of the dot product pipeline
  // --------------------------------------------------------------------------
  logic signed [ACC_W-1:0] pivot_diag;

  assign pivot_diag = fact_q ? ACC_W'(mn[col_q[1:0]][col_q[1:0]].re) : ACC_W'(rn[col_q][col_q].re);

  always_ff @(posedge clk) begin
    if (own_rsp) begin
      unique case (rsp.tag.dest)
        DEST_PIVOT: begin
          piv_q <= RAW_W'(rsp.value.re);
          pivot_ok_q <= (rsp.value.re >= ACC_W'(PIVOT_MIN))
              && ((rsp.value.re <<< PIVOT_REL_LOG2) >= pivot_diag);
        end
        DEST_FACTOR: begin
          fac_t factor;
          factor.re = FAC_W'(sat(128'(rsp.value.re), FAC_W));
          factor.im = FAC_W'(sat(128'(rsp.value.im), FAC_W));
          if (fact_q) lm_q[rsp.tag.row[1:0]][rsp.tag.col[1:0]] <= factor;
          else lf_q[rsp.tag.row][rsp.tag.col] <= factor;
        end
        DEST_INVERSE: begin
          inv_t inverse;
          inverse.re = INV_W'(sat(128'(rsp.value.re), INV_W));
          inverse.im = INV_W'(sat(128'(rsp.value.im), INV_W));
          if (fact_q) km_q[rsp.tag.row[1:0]][rsp.tag.col[1:0]] <= inverse;
          else kr_q[rsp.tag.row][rsp.tag.col] <= inverse;
        end
        DEST_GRAM: begin
          gw_q[rsp.tag.row[1:0]][rsp.tag.col[1:0]].re <= RAW_W'(rsp.value.re);
          gw_q[rsp.tag.row[1:0]][rsp.tag.col[1:0]].im <= RAW_W'(rsp.value.im);
        end
        DEST_NOISE: snv_q[rsp.tag.row[1:0]] <= rsp.value.re;
        default: ;
      endcase
    end

    // Store the reciprocal square root and the inverse diagonal
    if (state_q == ST_RSQ && rsq_done) begin
      inv_t diagonal;
      diagonal.re = INV_W'(sat(rnd(128'(rsq_recip), int'(rsq_half) - 15), INV_W));
      diagonal.im = '0;
      if (fact_q) begin
        my_q[col_q[1:0]] <= rsq_recip;
        mh_q[col_q[1:0]] <= rsq_half;
        km_q[col_q[1:0]][col_q[1:0]] <= diagonal;
      end else begin
        ry_q[col_q] <= rsq_recip;
        rh_q[col_q] <= rsq_half;
        kr_q[col_q][col_q] <= diagonal;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------
  assign done = (state_q == ST_DONE);

  always_comb begin
    res = '0;
    res.fail = fail_q;
    res.sat = norm_sat || nv_sat;
    res.dead = dead;
    res.w = w;
    res.w_exp = w_exp;
    res.nv_mant = nv_mant;
    res.nv_exp = nv_exp;
  end

`ifndef SYNTHESIS
  inflight_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q < INFLIGHT_W'(8));

  response_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) own_rsp |-> inflight_q != '0);

  request_when_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> state_q != ST_IDLE && state_q != ST_DONE);

  norm_after_drain_a :
  assert property (@(posedge clk) disable iff (!rst_n) norm_start |-> !own_rsp);
`endif

endmodule
