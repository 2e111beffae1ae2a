// Solver scratch rows and their normalization
module tce_solve_norm
  import tce_pkg::*;
  import tce_solve_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   clear,
    input  logic                                   cancel,
    input  logic                                   rsp_write,
    input  logic                                   rsp_track,
    input  logic     [           1:0]              rsp_row,
    input  idx_t                                   rsp_col,
    input  acc_t                                   rsp_value,
    input  logic                                   start,
    input  norm_e                                  kind,
    input  sexp_t                                  chan_exp,
    input  sexp_t                                  er,
    input  sexp_t                                  em,
    input  logic     [MAX_LAYERS-1:0]              live,
    output fac_t                                   an       [MAX_LAYERS][MAX_ANT],
    output fac_t                                   zn       [MAX_LAYERS][MAX_ANT],
    output fac_t                                   vn       [MAX_LAYERS][MAX_ANT],
    output cplx16_t  [MAX_LAYERS-1:0][MAX_ANT-1:0] w,
    output bfp_exp_t                               w_exp,
    output sexp_t                                  ea,
    output logic                                   saturated,
    output logic                                   done
);

  localparam int unsigned NA = CFG.num_antennas;
  localparam int unsigned NL = MAX_LAYERS;
  localparam int unsigned ROW_W = 2;
  localparam int unsigned LIMIT_W = 40;
  localparam logic signed [RAW_W-1:0] LIMIT_HI = RAW_W'((64'sd1 <<< (LIMIT_W - 1)) - 64'sd1);
  localparam logic signed [RAW_W-1:0] LIMIT_LO = -LIMIT_HI - RAW_W'(1);

  typedef enum logic [2:0] {
    ROW_IDLE,
    ROW_MEASURE,
    ROW_SHIFT,
    ROW_PREPARE,
    ROW_FINISH
  } row_state_e;

  row_state_e state_q;
  norm_e kind_q;
  logic [ROW_W-1:0] prep_row_q;
  logic [ROW_W-1:0] fin_row_q;
  logic fin_valid_q;

  // --------------------------------------------------------------------------
  // Sequencing
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= ROW_IDLE;
      kind_q      <= NORM_WHITE;
      prep_row_q  <= '0;
      fin_row_q   <= '0;
      fin_valid_q <= 1'b0;
    end else if (cancel) begin
      state_q     <= ROW_IDLE;
      fin_valid_q <= 1'b0;
    end else begin
      fin_valid_q <= (state_q == ROW_PREPARE);
      fin_row_q   <= prep_row_q;
      unique case (state_q)
        ROW_IDLE: begin
          if (start) begin
            kind_q  <= kind;
            state_q <= ROW_MEASURE;
          end
        end
        ROW_MEASURE: state_q <= ROW_SHIFT;
        ROW_SHIFT: begin
          prep_row_q <= '0;
          state_q    <= ROW_PREPARE;
        end
        ROW_PREPARE: begin
          prep_row_q <= prep_row_q + ROW_W'(1);
          if (prep_row_q == ROW_W'(NL - 1)) state_q <= ROW_FINISH;
        end
        ROW_FINISH: state_q <= ROW_IDLE;
        default:    state_q <= ROW_IDLE;
      endcase
    end
  end

  assign done = (state_q == ROW_FINISH);

  // --------------------------------------------------------------------------
  // Scratch rows and their largest entry
  // --------------------------------------------------------------------------
  raw_t scr_q[NL][MAX_ANT];
  logic [RAW_W-1:0] scr_max_q;
  logic [RAW_W-1:0] rsp_magnitude;

  always_comb begin
    logic [RAW_W-1:0] abs_re;
    logic [RAW_W-1:0] abs_im;
    abs_re = rsp_value.re[ACC_W-1] ? RAW_W'(-rsp_value.re) : RAW_W'(rsp_value.re);
    abs_im = rsp_value.im[ACC_W-1] ? RAW_W'(-rsp_value.im) : RAW_W'(rsp_value.im);
    rsp_magnitude = (abs_re > abs_im) ? abs_re : abs_im;
  end

  always_ff @(posedge clk) begin
    if (clear || state_q == ROW_SHIFT) begin
      scr_max_q <= '0;
    end else if (rsp_write && rsp_track && rsp_magnitude > scr_max_q) begin
      scr_max_q <= rsp_magnitude;
    end
  end

  // --------------------------------------------------------------------------
  // Exponents and shift of the rows
  // --------------------------------------------------------------------------
  logic [7:0] len_q;
  sexp_t shift_q;
  sexp_t sz_q;
  sexp_t sv_q;
  logic exp_sat_q;

  always_ff @(posedge clk) begin
    if (state_q == ROW_MEASURE) len_q <= bitlen(128'(scr_max_q));
    if (clear) exp_sat_q <= 1'b0;

    if (state_q == ROW_SHIFT) begin
      int len;
      int shift;
      len   = int'(len_q);
      shift = (len > int'(NORM_W) - 1) ? len - (int'(NORM_W) - 1) : 0;
      unique case (kind_q)
        NORM_WHITE: ea <= sexp_t'(shift - 16 + int'(chan_exp) - (int'(er) >>> 1));
        NORM_RIGHT: sz_q <= sexp_t'(shift);
        NORM_LEFT:  sv_q <= sexp_t'(shift);
        default:    ;
      endcase
      shift_q <= sexp_t'(shift);

      // Weight exponent from the largest live entry of U
      if (kind_q == NORM_WEIGHT) begin
        int eu;
        int ew;
        eu = int'(sz_q) + int'(sv_q) - 48 - int'(em) + int'(ea) - (int'(er) >>> 1);
        ew = eu + len - 14;
        if (len != 0 && ew > 63) exp_sat_q <= 1'b1;
        if (len == 0) ew = 0;
        else if (ew > 63) ew = 63;
        else if (ew < -64) ew = -64;
        shift_q <= sexp_t'(ew - eu);
        w_exp   <= bfp_exp_t'(ew);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Rows
  // --------------------------------------------------------------------------
  // A row is rounded in two steps. The first shifts it in place, by n - 1 for
  // a right shift or by n with the 40-bit limit and one bit up for a left
  // shift, and the second adds one and drops the extra bit.
  function automatic logic signed [RAW_W-1:0] prepare(input logic signed [RAW_W-1:0] value,
                                                      input int n);
    /* verilator no_inline_task */
    logic signed [127:0] wide;
    int left;
    if (n >= 63) return '0;
    if (n >= 1) return value >>> (n - 1);
    left = (-n > 64) ? 64 : -n;
    wide = 128'(value) <<< left;
    if (wide > 128'(LIMIT_HI)) return RAW_W'(LIMIT_HI) <<< 1;
    if (wide < 128'(LIMIT_LO)) return RAW_W'(LIMIT_LO) <<< 1;
    return RAW_W'(wide) <<< 1;
  endfunction

  logic [NL-1:0] row_sat_q;

  always_ff @(posedge clk) begin
    if (rsp_write) begin
      scr_q[rsp_row][rsp_col].re <= RAW_W'(rsp_value.re);
      scr_q[rsp_row][rsp_col].im <= RAW_W'(rsp_value.im);
    end

    if (state_q == ROW_PREPARE) begin
      for (int a = 0; a < MAX_ANT; a++) begin
        scr_q[prep_row_q][a].re <= prepare(scr_q[prep_row_q][a].re, int'(shift_q));
        scr_q[prep_row_q][a].im <= prepare(scr_q[prep_row_q][a].im, int'(shift_q));
      end
    end

    if (clear) row_sat_q <= '0;
    if (fin_valid_q) begin
      for (int a = 0; a < MAX_ANT; a++) begin
        logic signed [RAW_W:0] re;
        logic signed [RAW_W:0] im;
        fac_t                  norm;
        cplx16_t               weight;
        re = ((RAW_W + 1)'(scr_q[fin_row_q][a].re) + (RAW_W + 1)'(1)) >>> 1;
        im = ((RAW_W + 1)'(scr_q[fin_row_q][a].im) + (RAW_W + 1)'(1)) >>> 1;
        norm.re = FAC_W'(sat(128'(re), NORM_W));
        norm.im = FAC_W'(sat(128'(im), NORM_W));
        weight.re = 16'(sat(128'(re), 16));
        weight.im = 16'(sat(128'(im), 16));
        if (a >= NA) norm = '0;
        if (a >= NA || !live[fin_row_q]) begin
          weight = '0;
        end else if (kind_q == NORM_WEIGHT && (128'(weight.re) != 128'(re)
                                             || 128'(weight.im) != 128'(im))) begin
          row_sat_q[fin_row_q] <= 1'b1;
        end
        unique case (kind_q)
          NORM_WHITE: an[fin_row_q][a] <= norm;
          NORM_RIGHT: zn[fin_row_q][a] <= norm;
          NORM_LEFT:  vn[fin_row_q][a] <= norm;
          default:    w[fin_row_q][a] <= weight;
        endcase
      end
    end
  end

  assign saturated = exp_sat_q || (row_sat_q != '0);

endmodule
