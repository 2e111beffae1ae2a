// DFT butterfly and twiddle rotation
module tce_dft_butterfly
  import tce_dft_pkg::*;
  import tce_dft_rom_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      in_valid,
    input  radix_t    in_k,
    input  radix_t    in_radix,
    input  logic      in_sof,
    input  dft_info_t in_info,
    input  turn_t     in_turn,
    input  dword_t    in_x0,
    input  dword_t    in_mid,
    input  pword_t    in_sum1,
    input  pword_t    in_diff1,
    input  pword_t    in_sum2,
    input  pword_t    in_diff2,
    output logic      out_valid,
    output logic      out_sof,
    output dft_info_t out_info,
    output dword_t    out_word
);

  localparam int unsigned SUM_W = DATA_W + COEF_FRAC + 6;
  localparam int unsigned PROD_W = DATA_W + 1 + COEF_W;
  localparam int unsigned TW_PROD_W = DATA_W + COEF_W;
  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1) <<< (COEF_FRAC - 1);
  localparam int unsigned ALIGN = TW_LATENCY - 3;
  localparam int unsigned LATENCY = ALIGN + 6;

  typedef struct packed {
    logic      sof;
    dft_info_t info;
  } out_tag_t;

  logic                        bf_valid;
  out_tag_t                    bf_tag;
  coef_t                       bf_cos1;
  coef_t                       bf_cos2;
  coef_t                       bf_sin1;
  coef_t                       bf_sin2;
  dword_t                      bf_base;
  pword_t                      bf_sum1;
  pword_t                      bf_diff1;
  pword_t                      bf_sum2;
  pword_t                      bf_diff2;
  logic                        mul_valid;
  out_tag_t                    mul_tag;
  logic signed [   PROD_W-1:0] mul_cos1    [WORD_LANES][2];
  logic signed [   PROD_W-1:0] mul_cos2    [WORD_LANES][2];
  logic signed [   PROD_W-1:0] mul_sin1    [WORD_LANES][2];
  logic signed [   PROD_W-1:0] mul_sin2    [WORD_LANES][2];
  logic signed [     DATA_W:0] mul_base    [WORD_LANES][2];
  logic                        acc_valid;
  out_tag_t                    acc_tag;
  logic signed [    SUM_W-1:0] acc_cos     [WORD_LANES][2];
  logic signed [    SUM_W-1:0] acc_sin     [WORD_LANES][2];
  logic signed [     DATA_W:0] acc_base    [WORD_LANES][2];
  logic                        sum_valid;
  out_tag_t                    sum_tag;
  dword_t                      sum_word;
  logic        [    ALIGN-1:0] align_valid;
  out_tag_t    [    ALIGN-1:0] align_tag;
  dword_t      [    ALIGN-1:0] align_word;
  turn_t                       tw_turn;
  logic                        tw_conj;
  ccoef_t                      twiddle;
  logic                        rot_valid;
  out_tag_t                    rot_tag;
  logic signed [TW_PROD_W-1:0] rot_prod    [WORD_LANES][4];

  // Select the coefficients of output k
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_valid <= 1'b0;
    end else begin
      bf_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic [4:0] index;
    index = 5'(5 * (int'(in_radix) - 1) + int'(in_k));
    bf_tag.sof  <= in_sof;
    bf_tag.info <= in_info;
    bf_cos1     <= BFLY_COS1[index];
    bf_cos2     <= BFLY_COS2[index];
    bf_sin1     <= in_info.inverse ? BFLY_SIN1[index] : -BFLY_SIN1[index];
    bf_sin2     <= in_info.inverse ? BFLY_SIN2[index] : -BFLY_SIN2[index];
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      bf_base[lane].re <= in_x0[lane].re + (in_k[0] ? -in_mid[lane].re : in_mid[lane].re);
      bf_base[lane].im <= in_x0[lane].im + (in_k[0] ? -in_mid[lane].im : in_mid[lane].im);
    end
    bf_sum1  <= in_sum1;
    bf_diff1 <= in_diff1;
    bf_sum2  <= in_sum2;
    bf_diff2 <= in_diff2;
    tw_turn  <= in_turn;
    tw_conj  <= !in_info.inverse;
  end

  // Multiply the pair sums and differences
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid <= 1'b0;
      acc_valid <= 1'b0;
      sum_valid <= 1'b0;
    end else begin
      mul_valid <= bf_valid;
      acc_valid <= mul_valid;
      sum_valid <= acc_valid;
    end
  end

  always_ff @(posedge clk) begin
    mul_tag <= bf_tag;
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      mul_cos1[lane][0] <= bf_sum1[lane].re * bf_cos1;
      mul_cos1[lane][1] <= bf_sum1[lane].im * bf_cos1;
      mul_cos2[lane][0] <= bf_sum2[lane].re * bf_cos2;
      mul_cos2[lane][1] <= bf_sum2[lane].im * bf_cos2;
      mul_sin1[lane][0] <= bf_diff1[lane].re * bf_sin1;
      mul_sin1[lane][1] <= bf_diff1[lane].im * bf_sin1;
      mul_sin2[lane][0] <= bf_diff2[lane].re * bf_sin2;
      mul_sin2[lane][1] <= bf_diff2[lane].im * bf_sin2;
      mul_base[lane][0] <= (DATA_W + 1)'(bf_base[lane].re);
      mul_base[lane][1] <= (DATA_W + 1)'(bf_base[lane].im);
    end
  end

  // Add the products, then rotate the sine part by i
  always_ff @(posedge clk) begin
    acc_tag <= mul_tag;
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      for (int part = 0; part < 2; part++) begin
        acc_cos[lane][part] <= SUM_W'(mul_cos1[lane][part]) + SUM_W'(mul_cos2[lane][part]);
        acc_sin[lane][part] <= SUM_W'(mul_sin1[lane][part]) + SUM_W'(mul_sin2[lane][part]);
      end
      acc_base[lane] <= mul_base[lane];
    end
  end

  always_ff @(posedge clk) begin
    logic signed [SUM_W-1:0] full_re;
    logic signed [SUM_W-1:0] full_im;
    sum_tag <= acc_tag;
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      full_re = (SUM_W'(acc_base[lane][0]) <<< COEF_FRAC) + ROUND + acc_cos[lane][0] -
          acc_sin[lane][1];
      full_im = (SUM_W'(acc_base[lane][1]) <<< COEF_FRAC) + ROUND + acc_cos[lane][1] +
          acc_sin[lane][0];
      sum_word[lane].re <= dval_t'(full_re >>> COEF_FRAC);
      sum_word[lane].im <= dval_t'(full_im >>> COEF_FRAC);
    end
  end

  // Wait for the twiddle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_valid <= '0;
      rot_valid   <= 1'b0;
      out_valid   <= 1'b0;
    end else begin
      align_valid <= {align_valid[ALIGN-2:0], sum_valid};
      rot_valid   <= align_valid[ALIGN-1];
      out_valid   <= rot_valid;
    end
  end

  always_ff @(posedge clk) begin
    align_tag  <= {align_tag[ALIGN-2:0], sum_tag};
    align_word <= {align_word[ALIGN-2:0], sum_word};
  end

  tce_dft_twiddle u_twiddle (
      .clk    (clk),
      .turn   (tw_turn),
      .conj   (tw_conj),
      .twiddle(twiddle)
  );

  // Rotate by the twiddle
  always_ff @(posedge clk) begin
    rot_tag <= align_tag[ALIGN-1];
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      rot_prod[lane][0] <= align_word[ALIGN-1][lane].re * twiddle.re;
      rot_prod[lane][1] <= align_word[ALIGN-1][lane].im * twiddle.im;
      rot_prod[lane][2] <= align_word[ALIGN-1][lane].re * twiddle.im;
      rot_prod[lane][3] <= align_word[ALIGN-1][lane].im * twiddle.re;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [TW_PROD_W:0] rot_re;
    logic signed [TW_PROD_W:0] rot_im;
    out_sof  <= rot_tag.sof;
    out_info <= rot_tag.info;
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      rot_re = (TW_PROD_W + 1)'(rot_prod[lane][0]) - (TW_PROD_W + 1)'(rot_prod[lane][1]) +
          ((TW_PROD_W + 1)'(1) <<< (COEF_FRAC - 1));
      rot_im = (TW_PROD_W + 1)'(rot_prod[lane][2]) + (TW_PROD_W + 1)'(rot_prod[lane][3]) +
          ((TW_PROD_W + 1)'(1) <<< (COEF_FRAC - 1));
      out_word[lane].re <= dval_t'(rot_re >>> COEF_FRAC);
      out_word[lane].im <= dval_t'(rot_im >>> COEF_FRAC);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions

  // Check the twiddle alignment depth
  if (ALIGN < 2) begin : g_align_check
    $error("tce_dft_butterfly needs TW_LATENCY of at least 5");
  end

`ifndef SYNTHESIS
  // Count cycles since reset, so that words from before it are not checked.
  // The checker starts at zero so that it also waits for the first reset.
  /* verilator lint_off PROCASSINIT */
  int unsigned settled = 0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 0;
    end else if (settled < LATENCY) begin
      settled <= settled + 1;
    end
  end

  out_follows_in_a :
  assert property (@(posedge clk) disable iff (!rst_n || (settled < LATENCY)) out_valid == $past(
      in_valid, LATENCY
  ));
`endif

endmodule
