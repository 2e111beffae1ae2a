// Solver Gram matrix plus identity
module tce_solve_gram
  import tce_pkg::*;
  import tce_solve_pkg::*;
#(
    parameter int unsigned CAND = CAND_PASS0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    input  logic                   start,
    input  logic                   cancel,
    input  raw_t                   gw    [MAX_LAYERS][MAX_LAYERS],
    input  sexp_t                  ea,
    input  logic  [MAX_LAYERS-1:0] valid,
    output mat_t                   mn    [MAX_LAYERS][MAX_LAYERS],
    output logic  [MAX_LAYERS-1:0] dead,
    output sexp_t                  em,
    output logic                   fail,
    output logic                   done
);

  localparam int unsigned NL = MAX_LAYERS;
  localparam int unsigned MW_W = 82;
  localparam logic signed [MAT_W-1:0] UNIT_DIAG = MAT_W'(64'd1 << 43);
  localparam logic IS_MRC = (CAND == CAND_MRC);

  typedef enum logic [2:0] {
    GRAM_IDLE,
    GRAM_SCALE,
    GRAM_PEAK,
    GRAM_SHIFT,
    GRAM_ROUND,
    GRAM_CLEAN
  } gram_state_e;

  gram_state_e state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= GRAM_IDLE;
    end else if (cancel) begin
      state_q <= GRAM_IDLE;
    end else begin
      unique case (state_q)
        GRAM_IDLE:  if (start) state_q <= GRAM_SCALE;
        GRAM_SCALE: state_q <= GRAM_PEAK;
        GRAM_PEAK:  state_q <= GRAM_SHIFT;
        GRAM_SHIFT: state_q <= GRAM_ROUND;
        GRAM_ROUND: state_q <= GRAM_CLEAN;
        default:    state_q <= GRAM_IDLE;
      endcase
    end
  end

  assign done = (state_q == GRAM_CLEAN);

  logic signed [MW_W-1:0] mw_re_q[NL][NL];
  logic signed [MW_W-1:0] mw_im_q[NL][NL];
  logic signed [MW_W-1:0] diag_max_q;
  sexp_t g_used_q;
  sexp_t shift_q;
  mat_t mn_q[NL][NL];

  always_ff @(posedge clk) begin
    // Scale G into units of 2^(g' - 16) and add the identity
    if (state_q == GRAM_SCALE) begin
      logic signed [MW_W-1:0] one;
      int g;
      int g_used;
      g = 2 * int'(ea);
      g_used = g;
      if (!IS_MRC && g < -40) g_used = -40;
      one = IS_MRC ? '0 : MW_W'(rnd(128'sd1 <<< 16, g_used));
      for (int l = 0; l < NL; l++) begin
        for (int m = 0; m < NL; m++) begin
          logic signed [MW_W-1:0] entry_re;
          logic signed [MW_W-1:0] entry_im;
          entry_re = '0;
          entry_im = '0;
          if (l == m || (l > m && !IS_MRC)) begin
            entry_re = MW_W'(rnd(128'(gw[l][m].re), g_used - g) <<< 16);
            entry_im = MW_W'(rnd(128'(gw[l][m].im), g_used - g) <<< 16);
          end
          if (l == m) entry_re = entry_re + one;
          mw_re_q[l][m] <= entry_re;
          mw_im_q[l][m] <= entry_im;
        end
      end
      g_used_q <= sexp_t'(g_used);
    end

    // Find the largest diagonal entry of a valid layer
    if (state_q == GRAM_PEAK) begin
      logic signed [MW_W-1:0] diag_max;
      diag_max = '0;
      for (int l = 0; l < NL; l++) begin
        if (valid[l] && mw_re_q[l][l] > diag_max) diag_max = mw_re_q[l][l];
      end
      diag_max_q <= diag_max;
    end

    // Choose the shift that gives an even exponent
    if (state_q == GRAM_SHIFT) begin
      int len;
      int shift;
      len   = int'(bitlen(128'(diag_max_q)));
      shift = (((int'(g_used_q) + len) & 1) == 0) ? len - 44 : len - 43;
      shift_q <= sexp_t'(shift);
      fail <= !IS_MRC && (len == 0);
      em <= sexp_t'(int'(g_used_q) - 16 + shift + 44);
    end

    // Round to the matrix width
    if (state_q == GRAM_ROUND) begin
      for (int l = 0; l < NL; l++) begin
        for (int m = 0; m < NL; m++) begin
          mn_q[l][m].re <= MAT_W'(sat(rnd(128'(mw_re_q[l][m]), int'(shift_q)), MAT_W));
          mn_q[l][m].im <= MAT_W'(sat(rnd(128'(mw_im_q[l][m]), int'(shift_q)), MAT_W));
        end
      end
    end

    // Replace invalid and dead layers by a unit diagonal
    if (clear) dead <= '0;
    if (state_q == GRAM_CLEAN) begin
      logic [NL-1:0] dead_now;
      mat_t          mn_now   [NL][NL];
      mn_now = mn_q;
      for (int l = 0; l < NL; l++) begin
        dead_now[l] = IS_MRC && valid[l] && (mn_q[l][l].re < MAT_W'(PIVOT_MIN));
      end
      for (int l = 0; l < NL; l++) begin
        if (!valid[l] || dead_now[l]) begin
          for (int m = 0; m < NL; m++) begin
            mn_now[l][m] = '0;
            mn_now[m][l] = '0;
          end
          mn_now[l][l].re = UNIT_DIAG;
        end
      end
      mn   <= mn_now;
      dead <= dead_now;
    end
  end

endmodule
