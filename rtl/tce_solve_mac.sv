// Solver products and aligned sums
module tce_solve_mac
  import tce_pkg::*;
  import tce_solve_pkg::*;
(
    input  logic                   clk,
    input  alu_ctl_t               in_ctl,
    input  late_t                  in_data,
    input  real_t    [  REALS-1:0] in_ma,
    input  real_t    [  REALS-1:0] in_mb,
    output alu_ctl_t               out_ctl,
    output late_t                  out_data,
    output craw_t    [MAX_ANT-1:0] out_raw,
    output logic     [ BASE_W-1:0] out_diag
);

  alu_ctl_t              c5_q;
  late_t                 d5_q;
  logic     [BASE_W-1:0] diag5_q;

  // --------------------------------------------------------------------------
  // Products
  // --------------------------------------------------------------------------
  prod_t    [ REALS-1:0] p5_q;

  // Invert the product that the complex sum subtracts here, where the flag
  // is a register, rather than behind its fanout in the sums stage. The
  // scalings and the noise products read the products as they are.
  always_ff @(posedge clk) begin
    logic flip;
    flip = in_ctl.op != OP_SCALE && in_ctl.op != OP_ROWFIN && in_ctl.op != OP_NV;
    for (int r = 0; r < REALS; r++) begin
      prod_t product;
      product = in_ma[r] * in_mb[r];
      if (flip && r % 4 == 1 && !in_data.conj) product = ~product;
      if (flip && r % 4 == 2 && in_data.conj) product = ~product;
      p5_q[r] <= product;
    end
    c5_q <= in_ctl;
  end

  // Add the identity to the diagonal of a Gram column and keep the diagonal.
  // A factor column holds its diagonal in lane j % 4 of its start values.
  always_ff @(posedge clk) begin
    int                      j;
    logic signed [RAW_W-1:0] ident_sum;
    late_t                   data;
    j = int'(in_ctl.ctx.j) % CMUL_LANES;
    data = in_data;
    ident_sum = lim(in_data.sum_in[j].re + in_data.ident, BASE_W);
    for (int e = 0; e < CMUL_LANES; e++) begin
      if (in_data.ident_add && e == j) data.sum_in[e].re = ident_sum;
    end
    d5_q <= data;
    diag5_q <= BASE_W'(data.sum_in[j].re);
  end

  // --------------------------------------------------------------------------
  // Sums
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    craw_t [MAX_ANT-1:0] result;
    craw_t [CMUL_LANES-1:0] prod;
    craw_t [CMUL_LANES-1:0] addend;
    craw_t [CMUL_LANES-1:0] term;
    craw_t [CMUL_LANES-1:0] carry;
    craw_t [CMUL_LANES-1:0] lane;
    craw_t dot;
    logic dot_op;
    logic sq_op;
    result = d5_q.sum_in;
    dot_op = c5_q.op == OP_DOTA || c5_q.op == OP_DOTG;
    sq_op  = c5_q.op == OP_SQ;

    // Form the complex products, conjugating the second operand on request
    for (int e = 0; e < CMUL_LANES; e++) begin
      prod[e].re = RAW_W'(p5_q[4*e]) + RAW_W'(p5_q[4*e+1]) + RAW_W'(!d5_q.conj);
      prod[e].im = RAW_W'(p5_q[4*e+3]) + RAW_W'(p5_q[4*e+2]) + RAW_W'(d5_q.conj);
    end

    // Select the addend of each lane ahead of its adder
    for (int e = 0; e < CMUL_LANES; e++) begin
      addend[e] = d5_q.sum_in[e];
      if (dot_op) addend[e] = (e == 0 && !c5_q.first) ? d5_q.sum_in[d5_q.entry[1:0]] : '0;
      else if (sq_op) addend[e] = (e == int'(c5_q.ctx.j)) ? '0 : d5_q.sum_in[e];
      else if (c5_q.first && c5_q.op != OP_CHOL) addend[e] = '0;
    end

    // Align the products and add them, one adder a lane. The round bit of
    // the alignment leaves the shifter below the product and enters the lane
    // adder as its carry, inverted for a subtraction, so the alignment needs
    // no adder of its own.
    for (int e = 0; e < CMUL_LANES; e++) begin
      logic [RAW_W:0] aligned_re;
      logic [RAW_W:0] aligned_im;
      logic           keep_re;
      logic           keep_im;
      aligned_re = $signed({prod[e].re, 1'b0}) >>> d5_q.shift[e];
      aligned_im = $signed({prod[e].im, 1'b0}) >>> d5_q.shift[e];
      keep_re = !(sq_op && e > int'(c5_q.ctx.j));
      keep_im = keep_re && !sq_op;
      term[e].re = keep_re ? aligned_re[RAW_W:1] : '0;
      term[e].im = keep_im ? aligned_im[RAW_W:1] : '0;
      carry[e].re = RAW_W'((keep_re && aligned_re[0]) ^ d5_q.neg);
      carry[e].im = RAW_W'((keep_im && aligned_im[0]) ^ d5_q.neg);
      lane[e].re = addend[e].re + (d5_q.neg ? ~term[e].re : term[e].re) + carry[e].re;
      lane[e].im = addend[e].im + (d5_q.neg ? ~term[e].im : term[e].im) + carry[e].im;
    end

    // Sum a dot product from the aligned terms in one tree. Summing the lane
    // results instead would chain a third carry-propagate adder in this
    // stage. A dot product never subtracts, and only its first lane has an
    // addend.
    dot.re = addend[0].re + term[0].re + term[1].re + term[2].re + term[3].re +
        carry[0].re + carry[1].re + carry[2].re + carry[3].re;
    dot.im = addend[0].im + term[0].im + term[1].im + term[2].im + term[3].im +
        carry[0].im + carry[1].im + carry[2].im + carry[3].im;

    unique case (c5_q.op)
      OP_CHOL, OP_INV, OP_Z, OP_V, OP_U, OP_SQ: begin
        for (int e = 0; e < CMUL_LANES; e++) result[e] = lane[e];
      end
      OP_DOTA, OP_DOTG: begin
        result[d5_q.entry[1:0]] = dot;
      end
      OP_SCALE, OP_ROWFIN: begin
        for (int e = 0; e < MAX_ANT; e++) begin
          result[e].re = RAW_W'(p5_q[2*e]);
          result[e].im = RAW_W'(p5_q[2*e+1]);
        end
      end
      OP_NV: begin
        for (int e = 0; e < MAX_LAYERS; e++) begin
          if (c5_q.ctx.cand != 2'(CAND_MRC)) result[e].re = d5_q.sum_in[e].re;
          else if (d5_q.word[e].re == MAN_W'(1 << 17)) result[e].re = RAW_W'(d5_q.nm) <<< 17;
          else result[e].re = RAW_W'(p5_q[e]);
          result[e].im = '0;
        end
      end
      default: ;
    endcase

    out_raw  <= result;
    out_data <= d5_q;
    out_diag <= diag5_q;
    out_ctl  <= c5_q;
  end

endmodule
