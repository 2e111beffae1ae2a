// Solver candidate sequencer
module tce_solve_pass
  import tce_pkg::*;
  import tce_solve_pkg::*;
#(
    parameter tce_cfg_t CFG   = TCE_CFG,
    parameter type      req_t = dot_req_t,
    parameter type      rsp_t = dot_rsp_t,
    parameter type      in_t  = lane_in_t,
    parameter type      res_t = cand_res_t
) (
    input logic clk,
    input logic rst_n,
    input thread_t cand,
    input logic start,
    input logic cancel,
    input in_t seg_in,
    output logic req_valid,
    input logic req_ready,
    output req_t req,
    input logic rsp_valid,
    input rsp_t rsp,
    output logic done,
    output res_t res
);

  // Keep every instance a class of its own in Verilator
  /* verilator no_inline_module */

  localparam int unsigned NA = CFG.num_antennas;
  localparam int unsigned NL = MAX_LAYERS;
  localparam int unsigned INFLIGHT_W = 4;
  localparam logic [RAW_W-1:0] MRC_INV_DIAG = RAW_W'(1 << 16);
  localparam logic signed [MAT_W-1:0] UNIT_DIAG = MAT_W'(64'd1 << 43);
  localparam int PIVOT_MIN = 1 << PIVOT_MIN_LOG2;

  typedef logic [MAX_ANT-1:0][MAX_ANT-1:0][5:0] cov_index_t;
  typedef logic [MAX_ANT-1:0][5:0] cov_diag_t;

  // Index of entry (i, j), i <= j, in the covariance of the segment record
  function automatic cov_index_t cov_index_table();
    cov_index_t table_out;
    for (int i = 0; i < MAX_ANT; i++) begin
      for (int j = 0; j < MAX_ANT; j++) begin
        table_out[i][j] = (i <= j) ? 6'(8 * i - i * (i - 1) / 2 + (j - i)) : '0;
      end
    end
    return table_out;
  endfunction

  function automatic cov_diag_t cov_diag_table();
    cov_diag_t table_out;
    for (int i = 0; i < MAX_ANT; i++) table_out[i] = 6'(8 * i - i * (i - 1) / 2);
    return table_out;
  endfunction

  localparam cov_index_t COV_INDEX = cov_index_table();
  localparam cov_diag_t COV_DIAG = cov_diag_table();

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_LOAD,
    ST_LOAD_ROW,
    ST_PIVOT,
    ST_PIVOT_WAIT,
    ST_RSQ,
    ST_DIV,
    ST_DIV_WAIT,
    ST_INV,
    ST_INV_WAIT,
    ST_WHITEN,
    ST_WHITEN_WAIT,
    ST_NORM,
    ST_GRAM,
    ST_GRAM_WAIT,
    ST_MLOAD,
    ST_MCHECK,
    ST_NOISE,
    ST_PROD_V,
    ST_V_WAIT,
    ST_PROD_U,
    ST_U_WAIT,
    ST_OUT,
    ST_NV,
    ST_DRAIN,
    ST_DONE
  } state_e;

  typedef enum logic [1:0] {
    NORM_WHITE,
    NORM_RIGHT,
    NORM_LEFT,
    NORM_WEIGHT
  } norm_e;

  logic is_mrc;
  logic full_cov;

  // The candidate input is a constant of each instance
  assign is_mrc   = (cand == thread_t'(CAND_MRC));
  assign full_cov = CFG.en_irc && !is_mrc;

  state_e state_q;
  norm_e norm_q;
  logic fact_q;
  idx_t row_q;
  idx_t col_q;
  logic [INFLIGHT_W-1:0] inflight_q;
  logic fail_q;

  // Matrices
  mat_t rn_q[MAX_ANT][MAX_ANT];
  fac_t lf_q[MAX_ANT][MAX_ANT];
  inv_t kr_q[MAX_ANT][MAX_ANT];
  logic [RSQ_W-1:0] ry_q[MAX_ANT];
  logic [HALF_W-1:0] rh_q[MAX_ANT];
  raw_t scr_q[NL][MAX_ANT];
  fac_t an_q[NL][MAX_ANT];
  fac_t zn_q[NL][MAX_ANT];
  fac_t vn_q[NL][MAX_ANT];
  raw_t gw_q[NL][NL];
  mat_t mn_q[NL][NL];
  fac_t lm_q[NL][NL];
  inv_t km_q[NL][NL];
  logic [RSQ_W-1:0] my_q[NL];
  logic [HALF_W-1:0] mh_q[NL];
  logic [ACC_W-1:0] snv_q[NL];
  logic signed [ACC_W-1:0] piv_q;
  logic [RAW_W-1:0] scr_max_q;
  logic [NL-1:0] dead_q;

  // Exponents
  sexp_t er_q;
  sexp_t ea_q;
  sexp_t em_q;
  sexp_t sz_q;
  sexp_t sv_q;
  sexp_t norm_shift_q;

  // Outputs under construction
  cplx16_t [NL-1:0][MAX_ANT-1:0] w_q;
  bfp_exp_t w_exp_q;
  mant_t [NL-1:0] nv_mant_q;
  bfp_exp_t [NL-1:0] nv_exp_q;
  logic sat_q;

  // --------------------------------------------------------------------------
  // Operand access
  // --------------------------------------------------------------------------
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

  function automatic opnd_t conj_opnd(input opnd_t value);
    /* verilator no_inline_task */
    opnd_t result;
    result.re = value.re;
    result.im = -value.im;
    return result;
  endfunction

  function automatic acc_t acc_mat(input mat_t value);
    /* verilator no_inline_task */
    acc_t result;
    result.re = ACC_W'(value.re);
    result.im = ACC_W'(value.im);
    return result;
  endfunction

  // Factor, inverse and matrix of the current factorization
  function automatic opnd_t factor_at(input logic fact, input idx_t i, input idx_t k);
    if (fact) return opnd_fac(lm_q[i[1:0]][k[1:0]]);
    if (full_cov) return opnd_fac(lf_q[i][k]);
    return '0;
  endfunction

  function automatic opnd_t inverse_at(input logic fact, input idx_t i, input idx_t k);
    if (fact) return opnd_inv(km_q[i[1:0]][k[1:0]]);
    if (is_mrc) return (i == k) ? '{re: OPND_W'(MRC_INV_DIAG), im: '0} : '0;
    if (full_cov) return opnd_inv(kr_q[i][k]);
    return (i == k) ? opnd_inv(kr_q[0][0]) : '0;
  endfunction

  function automatic acc_t matrix_at(input logic fact, input idx_t i, input idx_t k);
    if (fact) return acc_mat(mn_q[i[1:0]][k[1:0]]);
    return acc_mat(rn_q[i][k]);
  endfunction

  // --------------------------------------------------------------------------
  // Loaded covariance
  // --------------------------------------------------------------------------
  logic irc_mode;
  logic signed [63:0] loading_q;
  int load_shift_q;
  logic load_fail_q;

  assign irc_mode = CFG.en_irc && seg_in.irc;

  logic gram_fail_q;

  // --------------------------------------------------------------------------
  // Dot product requests
  // --------------------------------------------------------------------------
  logic last_issue;
  idx_t dim;

  assign dim = fact_q ? idx_t'(NL - 1) : idx_t'(NA - 1);

  always_comb begin
    req = '0;
    req.tag.thread = cand;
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
        for (int t = 0; t < TERMS; t++) begin
          if (idx_t'(t) < col_q) begin
            req.x[t] = factor_at(fact_q, col_q, idx_t'(t));
            req.y[t] = conj_opnd(factor_at(fact_q, col_q, idx_t'(t)));
          end
        end
        last_issue = 1'b1;
      end

      ST_DIV: begin
        req_valid = 1'b1;
        req.tag.dest = DEST_FACTOR;
        req.base = matrix_at(fact_q, row_q, col_q);
        req.negate = 1'b1;
        req.post = POST_DIV;
        req.scale = fact_q ? my_q[col_q[1:0]] : ry_q[col_q];
        req.shift = SHIFT_W'(23 + (fact_q ? int'(mh_q[col_q[1:0]]) : int'(rh_q[col_q])));
        for (int t = 0; t < TERMS; t++) begin
          if (idx_t'(t) < col_q) begin
            req.x[t] = factor_at(fact_q, row_q, idx_t'(t));
            req.y[t] = conj_opnd(factor_at(fact_q, col_q, idx_t'(t)));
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

      ST_WHITEN: begin
        req_valid = 1'b1;
        req.tag.dest = DEST_SCRATCH;
        for (int t = 0; t < TERMS; t++) begin
          if (t < NA && idx_t'(t) <= col_q) begin
            req.x[t].re = OPND_W'(seg_in.hn[t][row_q[1:0]].re);
            req.x[t].im = OPND_W'(seg_in.hn[t][row_q[1:0]].im);
            req.y[t] = inverse_at(1'b0, col_q, idx_t'(t));
          end
        end
        last_issue = (row_q == idx_t'(NL - 1)) && (col_q == idx_t'(NA - 1));
      end

      // Gram entries while fact_q is low, then the rows of Z
      ST_GRAM: begin
        req_valid = 1'b1;
        if (!fact_q) begin
          req.tag.dest = DEST_GRAM;
          for (int t = 0; t < TERMS; t++) begin
            if (t < NA) begin
              req.x[t] = opnd_fac(an_q[col_q[1:0]][t]);
              req.y[t] = conj_opnd(opnd_fac(an_q[row_q[1:0]][t]));
            end
          end
        end else begin
          req.tag.dest = DEST_SCRATCH;
          for (int t = 0; t < TERMS; t++) begin
            if (t < NA && idx_t'(t) >= col_q) begin
              req.x[t] = conj_opnd(opnd_fac(an_q[row_q[1:0]][t]));
              req.y[t] = inverse_at(1'b0, idx_t'(t), col_q);
            end
          end
        end
        last_issue = fact_q && (row_q == idx_t'(NL - 1)) && (col_q == idx_t'(NA - 1));
      end

      ST_NOISE: begin
        req_valid = 1'b1;
        req.tag.dest = DEST_NOISE;
        for (int t = 0; t < NL; t++) begin
          if (idx_t'(t) >= row_q) begin
            req.x[t] = opnd_inv(km_q[t][row_q[1:0]]);
            req.y[t] = conj_opnd(opnd_inv(km_q[t][row_q[1:0]]));
          end
        end
        last_issue = (row_q == idx_t'(NL - 1));
      end

      ST_PROD_V: begin
        req_valid = 1'b1;
        req.tag.dest = DEST_SCRATCH;
        for (int t = 0; t < NL; t++) begin
          if (idx_t'(t) <= row_q) begin
            req.x[t] = opnd_fac(zn_q[t][col_q]);
            req.y[t] = opnd_inv(km_q[row_q[1:0]][t]);
          end
        end
        last_issue = (row_q == idx_t'(NL - 1)) && (col_q == idx_t'(NA - 1));
      end

      ST_PROD_U: begin
        req_valid = 1'b1;
        req.tag.dest = DEST_SCRATCH;
        for (int t = 0; t < NL; t++) begin
          if (idx_t'(t) >= row_q) begin
            req.x[t] = opnd_fac(vn_q[t][col_q]);
            req.y[t] = conj_opnd(opnd_inv(km_q[t][row_q[1:0]]));
          end
        end
        last_issue = (row_q == idx_t'(NL - 1)) && (col_q == idx_t'(NA - 1));
      end

      default: ;
    endcase

    if (cancel) req_valid = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Reciprocal square root
  // --------------------------------------------------------------------------
  logic rsq_start;
  logic rsq_done;
  logic rsq_busy;
  logic [RSQ_W-1:0] rsq_recip;
  logic [HALF_W-1:0] rsq_half;
  logic pivot_ok;
  logic signed [ACC_W-1:0] pivot_diag;

  assign pivot_diag = fact_q ? ACC_W'(mn_q[col_q[1:0]][col_q[1:0]].re) : ACC_W'(rn_q[col_q][col_q].re);
  assign pivot_ok = (piv_q >= ACC_W'(PIVOT_MIN)) && ((piv_q <<< PIVOT_REL_LOG2) >= pivot_diag);
  assign rsq_start = (state_q == ST_PIVOT_WAIT) && (inflight_q == '0) && pivot_ok && !cancel;

  tce_solve_rsq u_rsq (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (rsq_start),
      .pivot   (RAW_W'(piv_q)),
      .done    (rsq_done),
      .busy    (rsq_busy),
      .recip   (rsq_recip),
      .half_exp(rsq_half)
  );

  // --------------------------------------------------------------------------
  // Normalization of a scratch row
  // --------------------------------------------------------------------------
  logic [NL-1:0] live;

  assign live = seg_in.valid & ~dead_q;

  // Shift that brings the largest scratch entry to the normalized width
  function automatic sexp_t norm_shift(input logic [RAW_W-1:0] largest);
    /* verilator no_inline_task */
    int len;
    len = int'(bitlen(128'(largest)));
    return (len > int'(NORM_W) - 1) ? sexp_t'(len - (int'(NORM_W) - 1)) : '0;
  endfunction

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  logic grant;
  logic own_rsp;
  logic [RAW_W-1:0] rsp_magnitude;

  // Largest component of a result that fits the scratch width
  always_comb begin
    logic [RAW_W-1:0] abs_re;
    logic [RAW_W-1:0] abs_im;
    abs_re = rsp.value.re[ACC_W-1] ? RAW_W'(-rsp.value.re) : RAW_W'(rsp.value.re);
    abs_im = rsp.value.im[ACC_W-1] ? RAW_W'(-rsp.value.im) : RAW_W'(rsp.value.im);
    rsp_magnitude = (abs_re > abs_im) ? abs_re : abs_im;
  end

  assign grant   = req_valid && req_ready;
  assign own_rsp = rsp_valid && (rsp.tag.thread == cand);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      norm_q <= NORM_WHITE;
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
          ST_IDLE: begin
            if (start) begin
              fail_q  <= 1'b0;
              fact_q  <= 1'b0;
              row_q   <= '0;
              col_q   <= '0;
              state_q <= is_mrc ? ST_WHITEN : ST_LOAD;
            end
          end

          ST_LOAD: begin
            row_q   <= '0;
            state_q <= ST_LOAD_ROW;
          end

          ST_LOAD_ROW: begin
            row_q <= row_q + idx_t'(1);
            if (load_fail_q) begin
              fail_q  <= 1'b1;
              state_q <= ST_DONE;
            end else if (row_q == idx_t'(NA - 1)) begin
              row_q   <= '0;
              state_q <= ST_PIVOT;
            end
          end

          ST_PIVOT: if (grant) state_q <= ST_PIVOT_WAIT;

          ST_PIVOT_WAIT: begin
            if (inflight_q == '0) begin
              if (pivot_ok) begin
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
              if (!fact_q && !full_cov) begin
                row_q   <= '0;
                col_q   <= '0;
                state_q <= ST_WHITEN;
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
                state_q <= (dim == '0) ? (fact_q ? ST_NOISE : ST_WHITEN) : ST_INV;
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
                state_q <= fact_q ? ST_NOISE : ST_WHITEN;
              end else begin
                row_q   <= row_q + idx_t'(1);
                state_q <= ST_INV;
              end
            end
          end

          ST_WHITEN: begin
            if (grant) begin
              if (col_q == idx_t'(NA - 1)) begin
                col_q <= '0;
                row_q <= row_q + idx_t'(1);
              end else begin
                col_q <= col_q + idx_t'(1);
              end
              if (last_issue) state_q <= ST_WHITEN_WAIT;
            end
          end

          ST_WHITEN_WAIT: begin
            if (inflight_q == '0) begin
              row_q   <= '0;
              norm_q  <= NORM_WHITE;
              state_q <= ST_NORM;
            end
          end

          ST_NORM: begin
            row_q <= row_q + idx_t'(1);
            if (row_q == idx_t'(NL - 1)) begin
              row_q <= '0;
              col_q <= '0;
              unique case (norm_q)
                NORM_WHITE: begin
                  fact_q  <= 1'b0;
                  state_q <= ST_GRAM;
                end
                NORM_RIGHT: state_q <= ST_MLOAD;
                NORM_LEFT: state_q <= ST_PROD_U;
                default: state_q <= ST_NV;
              endcase
            end
          end

          ST_GRAM: begin
            if (grant) begin
              if (!fact_q) begin
                if (col_q == row_q) begin
                  col_q <= is_mrc ? row_q + idx_t'(1) : '0;
                  row_q <= row_q + idx_t'(1);
                  if (row_q == idx_t'(NL - 1)) begin
                    row_q  <= '0;
                    col_q  <= '0;
                    fact_q <= 1'b1;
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
              if (last_issue) state_q <= ST_GRAM_WAIT;
            end
          end

          ST_GRAM_WAIT: begin
            if (inflight_q == '0) begin
              row_q   <= '0;
              norm_q  <= NORM_RIGHT;
              state_q <= ST_NORM;
            end
          end

          ST_MLOAD: state_q <= ST_MCHECK;

          ST_MCHECK: begin
            if (gram_fail_q) begin
              fail_q  <= 1'b1;
              state_q <= ST_DONE;
            end else begin
              fact_q  <= 1'b1;
              row_q   <= '0;
              col_q   <= '0;
              state_q <= ST_PIVOT;
            end
          end

          ST_NOISE: begin
            if (grant) begin
              row_q <= row_q + idx_t'(1);
              if (last_issue) begin
                row_q   <= '0;
                col_q   <= '0;
                state_q <= ST_PROD_V;
              end
            end
          end

          ST_PROD_V: begin
            if (grant) begin
              if (col_q == idx_t'(NA - 1)) begin
                col_q <= '0;
                row_q <= row_q + idx_t'(1);
              end else begin
                col_q <= col_q + idx_t'(1);
              end
              if (last_issue) state_q <= ST_V_WAIT;
            end
          end

          ST_V_WAIT: begin
            if (inflight_q == '0) begin
              row_q   <= '0;
              norm_q  <= NORM_LEFT;
              state_q <= ST_NORM;
            end
          end

          ST_PROD_U: begin
            if (grant) begin
              if (col_q == idx_t'(NA - 1)) begin
                col_q <= '0;
                row_q <= row_q + idx_t'(1);
              end else begin
                col_q <= col_q + idx_t'(1);
              end
              if (last_issue) state_q <= ST_U_WAIT;
            end
          end

          ST_U_WAIT: if (inflight_q == '0) state_q <= ST_OUT;

          ST_OUT: begin
            row_q   <= '0;
            norm_q  <= NORM_WEIGHT;
            state_q <= ST_NORM;
          end

          ST_NV: state_q <= ST_DONE;

          ST_DRAIN: if (inflight_q == '0 && !rsq_busy) state_q <= ST_DONE;

          ST_DONE: begin
            if (start) begin
              fail_q  <= 1'b0;
              fact_q  <= 1'b0;
              row_q   <= '0;
              col_q   <= '0;
              state_q <= is_mrc ? ST_WHITEN : ST_LOAD;
            end
          end

          default: state_q <= ST_IDLE;
        endcase
      end
    end
  end

  // --------------------------------------------------------------------------
  // Datapath registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    // Load the covariance: loading, largest diagonal and shift
    if (state_q == ST_LOAD) begin
      logic signed [63:0] loading;
      logic signed [63:0] diag;
      logic signed [63:0] diag_max;
      int frame_exp;
      int len;
      int shift;
      if (irc_mode) begin
        frame_exp = int'(seg_in.cov_exp);
        loading = shift_sat(
          64'(seg_in.noise_mant),
          frame_exp - int'(seg_in.noise_exp) + ((cand == thread_t'(CAND_PASS0)) ? 4 : -3),
          62
        );
      end else begin
        frame_exp = int'(seg_in.noise_exp);
        loading   = (cand == thread_t'(CAND_PASS0)) ? 64'sd0 : 64'(seg_in.noise_mant) * 64'sd8;
      end
      if (loading > (64'sd1 <<< 40)) loading = 64'sd1 <<< 40;
      diag_max = '0;
      for (int i = 0; i < NA; i++) begin
        if (irc_mode) begin
          diag = seg_in.cov[COV_DIAG[i]].re[23] ? 64'sd0 : 64'(seg_in.cov[COV_DIAG[i]].re);
        end else begin
          diag = 64'(seg_in.noise_mant);
        end
        if (diag + loading > diag_max) diag_max = diag + loading;
      end
      len   = int'(bitlen(128'(diag_max)));
      shift = (((frame_exp + len) & 1) == 0) ? len - 44 : len - 43;
      loading_q <= loading;
      load_shift_q <= shift;
      load_fail_q <= (len == 0);
      er_q <= sexp_t'(frame_exp + shift + 44);
    end
    if (is_mrc && start) er_q <= '0;

    // Normalize one row of the Hermitian matrix
    if (state_q == ST_LOAD_ROW) begin
      for (int j = 0; j < MAX_ANT; j++) begin
        logic signed [63:0] entry_re;
        logic signed [63:0] entry_im;
        entry_re = '0;
        entry_im = '0;
        if (idx_t'(j) == row_q) begin
          if (irc_mode) begin
            entry_re = seg_in.cov[COV_DIAG[j]].re[23] ? 64'sd0 : 64'(seg_in.cov[COV_DIAG[j]].re);
          end else begin
            entry_re = 64'(seg_in.noise_mant);
          end
          entry_re = entry_re + loading_q;
        end else if (irc_mode && idx_t'(j) < row_q) begin
          entry_re = 64'(seg_in.cov[COV_INDEX[j][row_q]].re);
          entry_im = -64'(seg_in.cov[COV_INDEX[j][row_q]].im);
        end
        rn_q[row_q][j].re <= MAT_W'(shift_sat(entry_re, load_shift_q, MAT_W));
        rn_q[row_q][j].im <= MAT_W'(shift_sat(entry_im, load_shift_q, MAT_W));
      end
    end

    // Take results
    if (own_rsp) begin
      unique case (rsp.tag.dest)
        DEST_PIVOT: piv_q <= rsp.value.re;
        DEST_FACTOR: begin
          if (fact_q) begin
            lm_q[rsp.tag.row[1:0]][rsp.tag.col[1:0]].re <= FAC_W'(sat(128'(rsp.value.re), FAC_W));
            lm_q[rsp.tag.row[1:0]][rsp.tag.col[1:0]].im <= FAC_W'(sat(128'(rsp.value.im), FAC_W));
          end else begin
            lf_q[rsp.tag.row][rsp.tag.col].re <= FAC_W'(sat(128'(rsp.value.re), FAC_W));
            lf_q[rsp.tag.row][rsp.tag.col].im <= FAC_W'(sat(128'(rsp.value.im), FAC_W));
          end
        end
        DEST_INVERSE: begin
          if (fact_q) begin
            km_q[rsp.tag.row[1:0]][rsp.tag.col[1:0]].re <= INV_W'(sat(128'(rsp.value.re), INV_W));
            km_q[rsp.tag.row[1:0]][rsp.tag.col[1:0]].im <= INV_W'(sat(128'(rsp.value.im), INV_W));
          end else begin
            kr_q[rsp.tag.row][rsp.tag.col].re <= INV_W'(sat(128'(rsp.value.re), INV_W));
            kr_q[rsp.tag.row][rsp.tag.col].im <= INV_W'(sat(128'(rsp.value.im), INV_W));
          end
        end
        DEST_SCRATCH: begin
          scr_q[rsp.tag.row[1:0]][rsp.tag.col].re <= RAW_W'(rsp.value.re);
          scr_q[rsp.tag.row[1:0]][rsp.tag.col].im <= RAW_W'(rsp.value.im);
        end
        DEST_GRAM: begin
          gw_q[rsp.tag.row[1:0]][rsp.tag.col[1:0]].re <= RAW_W'(rsp.value.re);
          gw_q[rsp.tag.row[1:0]][rsp.tag.col[1:0]].im <= RAW_W'(rsp.value.im);
        end
        default: snv_q[rsp.tag.row[1:0]] <= rsp.value.re;
      endcase
    end

    // Track the largest scratch entry of a product
    if (state_q == ST_NORM || state_q == ST_IDLE || state_q == ST_DONE
        || (state_q == ST_GRAM && !fact_q)) begin
      scr_max_q <= '0;
    end else if (own_rsp && rsp.tag.dest == DEST_SCRATCH
                 && (state_q != ST_U_WAIT && state_q != ST_PROD_U || live[rsp.tag.row[1:0]])) begin
      if (rsp_magnitude > scr_max_q) scr_max_q <= rsp_magnitude;
    end

    // Store the reciprocal square root and the inverse diagonal
    if (state_q == ST_RSQ && rsq_done) begin
      if (fact_q) begin
        my_q[col_q[1:0]] <= rsq_recip;
        mh_q[col_q[1:0]] <= rsq_half;
        km_q[col_q[1:0]][col_q[1:0]].re <= INV_W'(sat(
            rnd(128'(rsq_recip), int'(rsq_half) - 15), INV_W
        ));
        km_q[col_q[1:0]][col_q[1:0]].im <= '0;
      end else begin
        ry_q[col_q] <= rsq_recip;
        rh_q[col_q] <= rsq_half;
        kr_q[col_q][col_q].re <= INV_W'(sat(rnd(128'(rsq_recip), int'(rsq_half) - 15), INV_W));
        kr_q[col_q][col_q].im <= '0;
      end
    end

    // Start the normalization of a product
    if (state_q == ST_WHITEN_WAIT || state_q == ST_GRAM_WAIT || state_q == ST_V_WAIT) begin
      norm_shift_q <= norm_shift(scr_max_q);
    end
    if (state_q == ST_WHITEN_WAIT) begin
      ea_q <=
          sexp_t'(int'(norm_shift(scr_max_q)) - 16 + int'(seg_in.chan_exp) - (int'(er_q) >>> 1));
    end
    if (state_q == ST_GRAM_WAIT) sz_q <= norm_shift(scr_max_q);
    if (state_q == ST_V_WAIT) sv_q <= norm_shift(scr_max_q);
    if (start) sat_q <= 1'b0;

    // Weight exponent from the largest live entry of U
    if (state_q == ST_OUT) begin
      int eu;
      int ew;
      int len;
      eu  = int'(sz_q) + int'(sv_q) - 48 - int'(em_q) + int'(ea_q) - (int'(er_q) >>> 1);
      len = int'(bitlen(128'(scr_max_q)));
      ew  = eu + len - 14;
      if (len != 0 && ew > 63) sat_q <= 1'b1;
      if (len == 0) ew = 0;
      else if (ew > 63) ew = 63;
      else if (ew < -64) ew = -64;
      norm_shift_q <= sexp_t'(ew - eu);
      w_exp_q <= bfp_exp_t'(ew);
    end

    // Write a normalized row
    if (state_q == ST_NORM) begin
      for (int a = 0; a < MAX_ANT; a++) begin
        logic signed [63:0] re;
        logic signed [63:0] im;
        fac_t norm;
        cplx16_t weight;
        re = shift_sat(scr_q[row_q[1:0]][a].re, int'(norm_shift_q), 40);
        im = shift_sat(scr_q[row_q[1:0]][a].im, int'(norm_shift_q), 40);
        norm.re = FAC_W'(shift_sat(re, 0, NORM_W));
        norm.im = FAC_W'(shift_sat(im, 0, NORM_W));
        weight.re = 16'(shift_sat(re, 0, 16));
        weight.im = 16'(shift_sat(im, 0, 16));
        if (a >= NA) norm = '0;
        if (a >= NA || !live[row_q[1:0]]) begin
          weight = '0;
        end else if (norm_q == NORM_WEIGHT && (shift_sat(
                re, 0, 16
            ) != re || shift_sat(
                im, 0, 16
            ) != im)) begin
          sat_q <= 1'b1;
        end
        unique case (norm_q)
          NORM_WHITE: an_q[row_q[1:0]][a] <= norm;
          NORM_RIGHT: zn_q[row_q[1:0]][a] <= norm;
          NORM_LEFT: vn_q[row_q[1:0]][a] <= norm;
          default: w_q[row_q[1:0]][a] <= weight;
        endcase
      end
    end

    // Load the Gram matrix plus identity, normalized by its largest diagonal
    if (start) dead_q <= '0;
    if (state_q == ST_MLOAD) begin
      logic signed [127:0] mw_re[NL][NL];
      logic signed [127:0] mw_im[NL][NL];
      logic signed [127:0] one;
      logic signed [127:0] diag_max;
      mat_t mn[NL][NL];
      logic [NL-1:0] dead;
      int g;
      int g_used;
      int len;
      int shift;

      g = 2 * int'(ea_q);
      g_used = g;
      if (!is_mrc && g < -40) g_used = -40;
      one = is_mrc ? 128'sd0 : rnd(128'sd1 <<< 16, g_used);
      diag_max = '0;
      for (int l = 0; l < NL; l++) begin
        for (int m = 0; m < NL; m++) begin
          mw_re[l][m] = '0;
          mw_im[l][m] = '0;
          if (l == m || (l > m && !is_mrc)) begin
            mw_re[l][m] = rnd(128'(gw_q[l][m].re), g_used - g) <<< 16;
            mw_im[l][m] = rnd(128'(gw_q[l][m].im), g_used - g) <<< 16;
          end
          if (l == m) mw_re[l][m] = mw_re[l][m] + one;
        end
        if (seg_in.valid[l] && mw_re[l][l] > diag_max) diag_max = mw_re[l][l];
      end
      len   = int'(bitlen(diag_max));
      shift = (((g_used + len) & 1) == 0) ? len - 44 : len - 43;
      for (int l = 0; l < NL; l++) begin
        for (int m = 0; m < NL; m++) begin
          mn[l][m].re = MAT_W'(sat(rnd(mw_re[l][m], shift), MAT_W));
          mn[l][m].im = MAT_W'(sat(rnd(mw_im[l][m], shift), MAT_W));
        end
      end

      // Replace invalid and dead layers by a unit diagonal
      for (int l = 0; l < NL; l++) begin
        dead[l] = is_mrc && seg_in.valid[l] && (mn[l][l].re < MAT_W'(PIVOT_MIN));
      end
      for (int l = 0; l < NL; l++) begin
        if (!seg_in.valid[l] || dead[l]) begin
          for (int m = 0; m < NL; m++) begin
            mn[l][m] = '0;
            mn[m][l] = '0;
          end
          mn[l][l].re = UNIT_DIAG;
        end
      end
      mn_q <= mn;
      dead_q <= dead;
      gram_fail_q <= !is_mrc && (len == 0);
      em_q <= sexp_t'(g_used - 16 + shift + 44);
    end

    // Noise variance of every layer
    if (state_q == ST_NV) begin
      for (int l = 0; l < NL; l++) begin
        logic [127:0] value;
        logic [127:0] mant;
        int ev;
        int s;
        int e;
        if (is_mrc) begin
          s = int'(bitlen(128'(snv_q[l]))) - 16;
          if (s < 0) s = 0;
          value = 128'(rnd(128'(snv_q[l]), s)) * 128'(seg_in.noise_mant);
          ev = s - 32 - int'(em_q) + int'(seg_in.noise_exp);
        end else begin
          value = 128'(snv_q[l]);
          ev = -32 - int'(em_q);
        end
        s = int'(bitlen(value)) - 16;
        mant = rnd($signed(value), s);
        if (mant == 128'd65536) begin
          mant = 128'd32768;
          s = s + 1;
        end
        e = ev + s;
        if (value == '0 || !seg_in.valid[l]) begin
          nv_mant_q[l] <= '0;
          nv_exp_q[l]  <= '0;
        end else if (dead_q[l]) begin
          nv_mant_q[l] <= '1;
          nv_exp_q[l]  <= bfp_exp_t'(63);
        end else if (e > 63) begin
          nv_mant_q[l] <= '1;
          nv_exp_q[l] <= bfp_exp_t'(63);
          sat_q <= 1'b1;
        end else if (e < -64) begin
          nv_mant_q[l] <= '0;
          nv_exp_q[l]  <= '0;
        end else begin
          nv_mant_q[l] <= mant_t'(mant);
          nv_exp_q[l]  <= bfp_exp_t'(e);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------
  assign done = (state_q == ST_DONE);

  always_comb begin
    res.fail = fail_q;
    res.sat = sat_q;
    res.dead = dead_q;
    res.w = w_q;
    res.w_exp = w_exp_q;
    res.nv_mant = nv_mant_q;
    res.nv_exp = nv_exp_q;
  end

`ifndef SYNTHESIS
  inflight_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q < INFLIGHT_W'(8));

  response_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) own_rsp |-> inflight_q != '0);

  request_when_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> state_q != ST_IDLE && state_q != ST_DONE);
`endif

endmodule
