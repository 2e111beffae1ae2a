// DFT engine internal types
package tce_dft_pkg;

  localparam int unsigned DFT_STAGES = 6;
  localparam int unsigned WORD_LANES = 4;
  localparam int unsigned DATA_W = 22;
  localparam int unsigned FINAL_W = DATA_W + 3;
  localparam int unsigned COEF_W = 18;
  localparam int unsigned COEF_FRAC = 16;
  localparam int unsigned BUF_WORDS = 1600;
  localparam int unsigned BUF_AW = 11;
  localparam int unsigned ORDER_WORDS = 2304;
  localparam int unsigned ORDER_AW = 12;
  localparam int unsigned ORDER_ROWS = ORDER_WORDS / WORD_LANES;
  localparam int unsigned ORDER_ROW_AW = 10;
  localparam int unsigned WORDS_W = 10;
  localparam int unsigned RADIX_W = 3;
  localparam int unsigned REC_DEPTH = 16;
  localparam int unsigned REC_AW = 4;
  localparam int unsigned PLAN_W = 6;
  localparam int unsigned IEXP_W = 8;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned JUMP_W = 11;
  localparam int unsigned TW_LATENCY = 7;

  typedef logic signed [DATA_W-1:0] dval_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [IEXP_W-1:0] iexp_t;
  typedef logic signed [SHIFT_W-1:0] shift_t;
  typedef logic [BUF_AW-1:0] buf_addr_t;
  typedef logic [BUF_AW:0] buf_count_t;
  typedef logic [ORDER_AW-1:0] order_addr_t;
  typedef logic [REC_AW:0] rec_count_t;
  typedef logic [WORDS_W-1:0] words_t;
  typedef logic [RADIX_W-1:0] radix_t;
  typedef logic [PLAN_W-1:0] plan_idx_t;

  typedef struct packed {
    dval_t im;
    dval_t re;
  } dcplx_t;

  typedef dcplx_t [WORD_LANES-1:0] dword_t;

  // Pair sums and differences. A stage that forms pairs leaves 3 guard bits,
  // so its words lie within +-2^18 and a pair within +-2^19.
  localparam int unsigned PAIR_W = DATA_W - 1;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef struct packed {
    pair_t im;
    pair_t re;
  } pcplx_t;

  typedef pcplx_t [WORD_LANES-1:0] pword_t;

  typedef struct packed {
    logic signed [FINAL_W-1:0] im;
    logic signed [FINAL_W-1:0] re;
  } fcplx_t;

  typedef struct packed {
    coef_t im;
    coef_t re;
  } ccoef_t;

  // Angle as residues on the circles of 1,024, 729 and 125 points
  typedef struct packed {
    logic [6:0] c125;
    logic [9:0] b729;
    logic [9:0] a1024;
  } turn_t;

  // Frame fields that travel with the first word through every stage
  typedef struct packed {
    plan_idx_t   plan;
    logic        inverse;
    logic        unsupported;
    logic [15:0] tag;
    iexp_t       exp;
    words_t      words;
  } dft_info_t;

  function automatic turn_t turn_add(turn_t a, turn_t b);
    turn_t        sum;
    logic  [10:0] b_sum;
    logic  [ 7:0] c_sum;
    sum.a1024 = a.a1024 + b.a1024;
    b_sum = {1'b0, a.b729} + {1'b0, b.b729};
    c_sum = {1'b0, a.c125} + {1'b0, b.c125};
    sum.b729 = (b_sum >= 11'd729) ? 10'(b_sum - 11'd729) : b_sum[9:0];
    sum.c125 = (c_sum >= 8'd125) ? 7'(c_sum - 8'd125) : c_sum[6:0];
    return sum;
  endfunction

  // One's complement magnitude, so that the most negative value counts as
  // fitting in its width
  function automatic logic [DATA_W-2:0] magnitude(dval_t value);
    return value[DATA_W-1] ? ~value[DATA_W-2:0] : value[DATA_W-2:0];
  endfunction

  function automatic logic [DATA_W-2:0] word_magnitude(dword_t word);
    logic [DATA_W-2:0] acc;
    acc = '0;
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      acc |= magnitude(word[lane].re) | magnitude(word[lane].im);
    end
    return acc;
  endfunction

  function automatic logic word_in_pair_range(dword_t word);
    logic fits;
    fits = 1'b1;
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      if (word[lane].re > dval_t'(1 << 18) || word[lane].re < -dval_t'(1 << 18) ||
          word[lane].im > dval_t'(1 << 18) || word[lane].im < -dval_t'(1 << 18)) begin
        fits = 1'b0;
      end
    end
    return fits;
  endfunction

  function automatic logic [4:0] bit_length(logic [FINAL_W-2:0] value);
    logic [4:0] len;
    len = '0;
    for (int i = 0; i < FINAL_W - 1; i++) begin
      if (value[i]) len = 5'(i + 1);
    end
    return len;
  endfunction

  // Guard bits that a radix-r butterfly and its rotation need
  function automatic logic [1:0] guard_bits(radix_t radix);
    case (radix)
      3'd1: return 2'd0;
      3'd2: return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  // Scale by 2^shift. A right shift rounds half to even, because ties are
  // common after a one-bit shift and rounding them up would bias every word
  // of a frame and pile up in one output bin.
  function automatic dval_t scale(dval_t value, shift_t shift);
    logic signed [DATA_W-1:0] floor_value;
    logic        [DATA_W-1:0] rest;
    logic        [DATA_W-1:0] half;
    int                       amount;
    if (shift >= 0) begin
      return value <<< shift;
    end
    amount = -int'(shift);
    floor_value = value >>> amount;
    rest = DATA_W'(value) & ((DATA_W'(1) << amount) - 1'b1);
    half = DATA_W'(1) << (amount - 1);
    if (rest > half || (rest == half && floor_value[0])) begin
      return floor_value + 1'b1;
    end
    return floor_value;
  endfunction

  // Wrap a position of the reorder memory
  function automatic order_addr_t order_wrap(logic [ORDER_AW:0] sum);
    if (sum >= (ORDER_AW + 1)'(ORDER_WORDS)) begin
      return order_addr_t'(sum - (ORDER_AW + 1)'(ORDER_WORDS));
    end
    return order_addr_t'(sum);
  endfunction
endpackage
