// DFT butterfly and twiddle rotation
module tce_dft_butterfly
  import tce_dft_pkg::*;
  import tce_dft_rom_pkg::*;
#(
    parameter bit RADIX5 = 1'b1,
    parameter bit ROTATE = 1'b1
) (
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

  localparam int unsigned SUM_W = DATA_W + COEF_FRAC + 3;
  localparam int unsigned PROD_W = DATA_W + COEF_FRAC + 1;
  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1) <<< (COEF_FRAC - 1);
  localparam int unsigned ALIGN = ROTATE ? TW_LATENCY - 4 : 0;
  localparam int unsigned ROT_LATENCY = 4;
  localparam int unsigned LATENCY = 4 + (ROTATE ? ALIGN + ROT_LATENCY : 0);

  typedef logic signed [DATA_W-1:0] group_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] term_t;

  typedef struct packed {
    logic      sof;
    dft_info_t info;
  } out_tag_t;

  // Operand choice of output k, from the exact forms
  //   radix 3: A = 2^16 q (k = 0) or -2^15 q, B = +-C3 d1
  //   radix 4: A = +-2^16 q or 0, B = +-2^16 f or 0
  //   radix 5: A = 2^16 q (k = 0) or -2^14 q +- CA e,
  //            B = CU f + CV d1 (k = 1, 4) or CU f - CW d2 (k = 2, 3)
  // with q = s1 + s2, e = s1 - s2, f = d1 + d2 and B negated for k above
  // r / 2 and for the forward transform.
  typedef struct packed {
    logic       a_on;
    logic       a_neg;
    logic [1:0] a_shift;
    logic       e_on;
    logic       e_neg;
    logic [1:0] b_first;
    logic [1:0] b_second;
    logic       b_neg;
  } choice_t;

  localparam logic [1:0] B_NONE = 2'd0;
  localparam logic [1:0] B_PRODUCT = 2'd1;
  localparam logic [1:0] B_RADIX3 = 2'd2;
  localparam logic [1:0] B_SHIFT = 2'd3;
  localparam logic [1:0] B_PLUS_V = 2'd1;
  localparam logic [1:0] B_MINUS_W = 2'd2;

  function automatic choice_t choose(radix_t radix, radix_t k, logic inverse);
    choice_t choice;
    choice = '0;
    case (radix)
      3'd3: begin
        choice.a_on    = 1'b1;
        choice.a_neg   = k != 3'd0;
        choice.a_shift = (k == 3'd0) ? 2'd2 : 2'd1;
        choice.b_first = (k == 3'd0) ? B_NONE : B_RADIX3;
        choice.b_neg   = k == 3'd2;
      end
      3'd4: begin
        choice.a_on    = !k[0];
        choice.a_neg   = k == 3'd2;
        choice.a_shift = 2'd2;
        choice.b_first = k[0] ? B_SHIFT : B_NONE;
        choice.b_neg   = k == 3'd3;
      end
      3'd5: begin
        choice.a_on = 1'b1;
        choice.a_neg = k != 3'd0;
        choice.a_shift = (k == 3'd0) ? 2'd2 : 2'd0;
        choice.e_on = k != 3'd0;
        choice.e_neg = (k == 3'd2) || (k == 3'd3);
        choice.b_first = (k == 3'd0) ? B_NONE : B_PRODUCT;
        choice.b_second = (k == 3'd0) ? B_NONE : ((k == 3'd1) || (k == 3'd4)) ? B_PLUS_V :
            B_MINUS_W;
        choice.b_neg = (k == 3'd3) || (k == 3'd4);
      end
      default: ;
    endcase
    choice.b_neg = choice.b_neg ^ !inverse;
    return choice;
  endfunction

  // Multiply by a constant in canonical signed digits, one add or subtract a
  // nonzero digit
  function automatic prod_t times_constant(prod_t value, int constant);
    prod_t acc;
    int    rest;
    acc  = '0;
    rest = constant;
    for (int position = 0; position < COEF_W; position++) begin
      if (rest[0]) begin
        if (rest[1]) begin
          acc  = acc - (value <<< position);
          rest = rest + 1;
        end else begin
          acc  = acc + (value <<< position);
          rest = rest - 1;
        end
      end
      rest = rest >>> 1;
    end
    return acc;
  endfunction

  // Shift q by 14, 15 or 16 bits
  function automatic term_t shift_term(group_t value, logic [1:0] shift);
    case (shift)
      2'd0: return term_t'(value) <<< (COEF_FRAC - 2);
      2'd1: return term_t'(value) <<< (COEF_FRAC - 1);
      default: return term_t'(value) <<< COEF_FRAC;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Pair sums
  // ---------------------------------------------------------------------------
  logic                           bf_valid;
  out_tag_t                       bf_tag;
  choice_t                        bf_choice;
  dword_t                         bf_base;
  group_t   [WORD_LANES-1:0][1:0] bf_q;
  group_t   [WORD_LANES-1:0][1:0] bf_e;
  group_t   [WORD_LANES-1:0][1:0] bf_f;
  pair_t    [WORD_LANES-1:0][1:0] bf_d1;
  pair_t    [WORD_LANES-1:0][1:0] bf_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_valid <= 1'b0;
    end else begin
      bf_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    bf_tag.sof  <= in_sof;
    bf_tag.info <= in_info;
    bf_choice   <= choose(in_radix, in_k, in_info.inverse);
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      bf_base[lane].re <= in_x0[lane].re + (in_k[0] ? -in_mid[lane].re : in_mid[lane].re);
      bf_base[lane].im <= in_x0[lane].im + (in_k[0] ? -in_mid[lane].im : in_mid[lane].im);
      bf_q[lane][0]    <= group_t'(in_sum1[lane].re) + group_t'(in_sum2[lane].re);
      bf_q[lane][1]    <= group_t'(in_sum1[lane].im) + group_t'(in_sum2[lane].im);
      bf_e[lane][0]    <= group_t'(in_sum1[lane].re) - group_t'(in_sum2[lane].re);
      bf_e[lane][1]    <= group_t'(in_sum1[lane].im) - group_t'(in_sum2[lane].im);
      bf_f[lane][0]    <= group_t'(in_diff1[lane].re) + group_t'(in_diff2[lane].re);
      bf_f[lane][1]    <= group_t'(in_diff1[lane].im) + group_t'(in_diff2[lane].im);
      bf_d1[lane][0]   <= in_diff1[lane].re;
      bf_d1[lane][1]   <= in_diff1[lane].im;
      bf_d2[lane][0]   <= in_diff2[lane].re;
      bf_d2[lane][1]   <= in_diff2[lane].im;
    end
  end

  // ---------------------------------------------------------------------------
  // Constant products
  // ---------------------------------------------------------------------------
  logic                           mul_valid;
  out_tag_t                       mul_tag;
  choice_t                        mul_choice;
  dword_t                         mul_base;
  group_t   [WORD_LANES-1:0][1:0] mul_q;
  group_t   [WORD_LANES-1:0][1:0] mul_f;
  prod_t    [WORD_LANES-1:0][1:0] mul_e_term;
  prod_t    [WORD_LANES-1:0][1:0] mul_u_term;
  prod_t    [WORD_LANES-1:0][1:0] mul_v_term;
  prod_t    [WORD_LANES-1:0][1:0] mul_w_term;
  prod_t    [WORD_LANES-1:0][1:0] mul_r3_term;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid <= 1'b0;
    end else begin
      mul_valid <= bf_valid;
    end
  end

  always_ff @(posedge clk) begin
    mul_tag    <= bf_tag;
    mul_choice <= bf_choice;
    mul_base   <= bf_base;
    mul_q      <= bf_q;
    mul_f      <= bf_f;
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      for (int part = 0; part < 2; part++) begin
        mul_r3_term[lane][part] <= times_constant(prod_t'(bf_d1[lane][part]), BFLY_C3);
        if (RADIX5) begin
          mul_e_term[lane][part] <= times_constant(prod_t'(bf_e[lane][part]), BFLY_CA);
          mul_u_term[lane][part] <= times_constant(prod_t'(bf_f[lane][part]), BFLY_CU);
          mul_v_term[lane][part] <= times_constant(prod_t'(bf_d1[lane][part]), BFLY_CV);
          mul_w_term[lane][part] <= times_constant(prod_t'(bf_d2[lane][part]), BFLY_CW);
        end else begin
          mul_e_term[lane][part] <= '0;
          mul_u_term[lane][part] <= '0;
          mul_v_term[lane][part] <= '0;
          mul_w_term[lane][part] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cosine and sine sums of output k
  // ---------------------------------------------------------------------------
  logic                           acc_valid;
  out_tag_t                       acc_tag;
  logic                           acc_b_neg;
  dword_t                         acc_base;
  term_t    [WORD_LANES-1:0][1:0] acc_a;
  term_t    [WORD_LANES-1:0][1:0] acc_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid <= 1'b0;
    end else begin
      acc_valid <= mul_valid;
    end
  end

  always_ff @(posedge clk) begin
    term_t a_first;
    term_t a_second;
    term_t b_first;
    term_t b_second;
    acc_tag   <= mul_tag;
    acc_b_neg <= mul_choice.b_neg;
    acc_base  <= mul_base;
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      for (int part = 0; part < 2; part++) begin
        // Pick the shifted pair sum
        a_first = shift_term(mul_q[lane][part], mul_choice.a_shift);
        if (!mul_choice.a_on) begin
          a_first = '0;
        end else if (mul_choice.a_neg) begin
          a_first = -a_first;
        end

        // Pick the cosine product
        a_second = term_t'(mul_e_term[lane][part]);
        if (!mul_choice.e_on) begin
          a_second = '0;
        end else if (mul_choice.e_neg) begin
          a_second = -a_second;
        end

        // Pick the two sine terms
        case (mul_choice.b_first)
          B_PRODUCT: b_first = term_t'(mul_u_term[lane][part]);
          B_RADIX3:  b_first = term_t'(mul_r3_term[lane][part]);
          B_SHIFT:   b_first = term_t'(mul_f[lane][part]) <<< COEF_FRAC;
          default:   b_first = '0;
        endcase
        case (mul_choice.b_second)
          B_PLUS_V:  b_second = term_t'(mul_v_term[lane][part]);
          B_MINUS_W: b_second = -term_t'(mul_w_term[lane][part]);
          default:   b_second = '0;
        endcase

        acc_a[lane][part] <= a_first + a_second;
        acc_b[lane][part] <= b_first + b_second;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output k, rounded once
  // ---------------------------------------------------------------------------
  logic     sum_valid;
  out_tag_t sum_tag;
  dword_t   sum_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= acc_valid;
    end
  end

  always_ff @(posedge clk) begin
    term_t full_re;
    term_t full_im;
    term_t sine_re;
    term_t sine_im;
    sum_tag <= acc_tag;
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      sine_re = acc_b_neg ? -acc_b[lane][0] : acc_b[lane][0];
      sine_im = acc_b_neg ? -acc_b[lane][1] : acc_b[lane][1];
      full_re = (term_t'(acc_base[lane].re) <<< COEF_FRAC) + ROUND + acc_a[lane][0] - sine_im;
      full_im = (term_t'(acc_base[lane].im) <<< COEF_FRAC) + ROUND + acc_a[lane][1] + sine_re;
      sum_word[lane].re <= dval_t'(full_re >>> COEF_FRAC);
      sum_word[lane].im <= dval_t'(full_im >>> COEF_FRAC);
    end
  end

  // ---------------------------------------------------------------------------
  // Twiddle rotation
  // ---------------------------------------------------------------------------
  if (ROTATE) begin : g_rotate
    logic     [      ALIGN-1:0] align_valid;
    out_tag_t [      ALIGN-1:0] align_tag;
    dword_t   [      ALIGN-1:0] align_word;
    logic     [ROT_LATENCY-1:0] rot_valid;
    out_tag_t [ROT_LATENCY-1:0] rot_tag;
    ccoef_t                     twiddle;

    // Start the twiddle from the serializer's angle
    tce_dft_twiddle u_twiddle (
        .clk    (clk),
        .turn   (in_turn),
        .conj   (!in_info.inverse),
        .twiddle(twiddle)
    );

    // Wait for the twiddle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        align_valid <= '0;
        rot_valid   <= '0;
      end else begin
        align_valid <= {align_valid[ALIGN-2:0], sum_valid};
        rot_valid   <= {rot_valid[ROT_LATENCY-2:0], align_valid[ALIGN-1]};
      end
    end

    always_ff @(posedge clk) begin
      align_tag  <= {align_tag[ALIGN-2:0], sum_tag};
      align_word <= {align_word[ALIGN-2:0], sum_word};
      rot_tag    <= {rot_tag[ROT_LATENCY-2:0], align_tag[ALIGN-1]};
    end

    // Rotate every lane by the same twiddle
    for (genvar lane = 0; lane < WORD_LANES; lane++) begin : g_lane
      tce_dft_rotate u_rotate (
          .clk    (clk),
          .in_re  (align_word[ALIGN-1][lane].re),
          .in_im  (align_word[ALIGN-1][lane].im),
          .twiddle(twiddle),
          .out_re (out_word[lane].re),
          .out_im (out_word[lane].im)
      );
    end

    assign out_valid = rot_valid[ROT_LATENCY-1];
    assign out_sof   = rot_tag[ROT_LATENCY-1].sof;
    assign out_info  = rot_tag[ROT_LATENCY-1].info;

    // Check the twiddle alignment depth
    if (ALIGN < 2) begin : g_align_check
      $error("tce_dft_butterfly needs TW_LATENCY of at least 6");
    end
  end else begin : g_pass
    // The last stage's twiddle is exactly 1, because a group there is its
    // own sub-transform, so the rotation is left out.
    logic unused_turn;

    assign unused_turn = ^in_turn;
    assign out_valid = sum_valid;
    assign out_sof = sum_tag.sof;
    assign out_info = sum_tag.info;
    assign out_word = sum_word;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Keep the input valid of the last LATENCY cycles. The history starts at
  // zero, and words from before a reset are not compared.
  logic [LATENCY-1:0] valid_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history <= '0;
    end else begin
      valid_history <= {valid_history[LATENCY-2:0], in_valid};
    end
  end

  out_follows_in_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_history[LATENCY-1]);

  radix5_built_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> RADIX5 || in_radix != 3'd5);
`endif

endmodule
