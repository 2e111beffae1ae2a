// DFT complex rotation
module tce_dft_rotate
  import tce_dft_pkg::*;
#(
    parameter int unsigned IN_W  = DATA_W,
    parameter int unsigned OUT_W = DATA_W
) (
    input  logic                    clk,
    input  logic signed [ IN_W-1:0] in_re,
    input  logic signed [ IN_W-1:0] in_im,
    input  ccoef_t                  twiddle,
    output logic signed [OUT_W-1:0] out_re,
    output logic signed [OUT_W-1:0] out_im
);

  // Three products in the form k1 = a (c + d), k2 = d (a + b), k3 = c (b - a),
  // each split at LOW_W bits of its wide operand so that no product is
  // wider than 18 by 18 bits. The split is exact, so the result is that of
  // the four-product rotation.
  localparam int unsigned SUM_W = IN_W + 1;
  localparam int unsigned LOW_W = SUM_W - COEF_W;
  localparam int unsigned HIGH_PROD_W = 2 * COEF_W;
  localparam int unsigned LOW_PROD_W = COEF_W + LOW_W + 1;
  localparam int unsigned PROD_W = SUM_W + COEF_W;
  localparam logic signed [PROD_W:0] ROUND = (PROD_W + 1)'(1) <<< (COEF_FRAC - 1);

  typedef logic signed [SUM_W-1:0] wide_t;

  typedef struct packed {
    logic signed [HIGH_PROD_W-1:0] high;
    logic signed [LOW_PROD_W-1:0]  low;
  } split_t;

  wide_t                    data_sum;
  wide_t                    data_re;
  wide_t                    data_im;
  coef_t                    coef_re;
  coef_t                    coef_sum;
  coef_t                    coef_diff;
  split_t                   part_1;
  split_t                   part_2;
  split_t                   part_3;
  logic signed [PROD_W-1:0] prod_1;
  logic signed [PROD_W-1:0] prod_2;
  logic signed [PROD_W-1:0] prod_3;

  function automatic split_t split_product(coef_t coef, wide_t value);
    split_t                   result;
    logic signed [COEF_W-1:0] high;
    logic signed [   LOW_W:0] low;
    high = value[SUM_W-1:LOW_W];
    low = {1'b0, value[LOW_W-1:0]};
    result.high = coef * high;
    result.low = coef * low;
    return result;
  endfunction

  function automatic logic signed [PROD_W-1:0] join_product(split_t part);
    return (PROD_W'(part.high) <<< LOW_W) + PROD_W'(part.low);
  endfunction

  // Form the operand sums. The twiddle sums fit 18 bits, because a twiddle
  // is at most 2^16 in magnitude.
  always_ff @(posedge clk) begin
    data_sum  <= wide_t'(in_re) + wide_t'(in_im);
    data_re   <= wide_t'(in_re);
    data_im   <= wide_t'(in_im);
    coef_re   <= twiddle.re;
    coef_sum  <= twiddle.re + twiddle.im;
    coef_diff <= twiddle.im - twiddle.re;
  end

  // Multiply the halves
  always_ff @(posedge clk) begin
    part_1 <= split_product(coef_re, data_sum);
    part_2 <= split_product(coef_sum, data_im);
    part_3 <= split_product(coef_diff, data_re);
  end

  // Join the halves
  always_ff @(posedge clk) begin
    prod_1 <= join_product(part_1);
    prod_2 <= join_product(part_2);
    prod_3 <= join_product(part_3);
  end

  // Round once
  always_ff @(posedge clk) begin
    logic signed [PROD_W:0] sum_re;
    logic signed [PROD_W:0] sum_im;
    sum_re = (PROD_W + 1)'(prod_1) - (PROD_W + 1)'(prod_2) + ROUND;
    sum_im = (PROD_W + 1)'(prod_1) + (PROD_W + 1)'(prod_3) + ROUND;
    out_re <= OUT_W'(sum_re >>> COEF_FRAC);
    out_im <= OUT_W'(sum_im >>> COEF_FRAC);
  end

endmodule
