// Solver dot product pipeline
module tce_solve_dot
  import tce_pkg::*;
  import tce_solve_pkg::*;
#(
    parameter tce_cfg_t CFG   = TCE_CFG,
    parameter type      req_t = dot_req_t,
    parameter type      rsp_t = dot_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic req_valid,
    input  req_t req,
    output logic rsp_valid,
    output rsp_t rsp
);

  localparam int unsigned NUM_TERMS = (CFG.num_antennas > MAX_LAYERS) ? CFG.num_antennas
                                                                      : MAX_LAYERS;
  localparam int unsigned PROD_W = 2 * OPND_W + 2;
  localparam int unsigned SCALED_W = ACC_W + RSQ_W + 1;
  localparam int unsigned STAGES = 5;

  typedef struct packed {
    dot_tag_t           tag;
    logic               divide;
    logic [RSQ_W-1:0]   scale;
    logic [SHIFT_W-1:0] shift;
  } ctrl_t;

  logic  [STAGES-1:0] valid_q;
  ctrl_t              ctrl_q      [STAGES];

  // Register the operands
  opnd_t [ TERMS-1:0] x_q;
  opnd_t [ TERMS-1:0] y_q;
  logic               conj_q;
  acc_t               base_in_q;
  logic               negate_in_q;

  // A negated division is done as a division of the negated sum, which is
  // exact and keeps the negation out of the scaling stage.
  always_ff @(posedge clk) begin
    if (req_valid) begin
      x_q         <= req.x;
      y_q         <= req.y;
      conj_q      <= req.conj;
      base_in_q   <= req.base;
      negate_in_q <= req.negate ^ (req.post == POST_NEGDIV);
    end
  end

  // Form the products
  logic signed [NUM_TERMS-1:0][PROD_W-1:0] prod_re_q;
  logic signed [NUM_TERMS-1:0][PROD_W-1:0] prod_im_q;
  acc_t                                    base_q;
  logic                                    negate_q;

  // Conjugate y as ~y_im + 1, with the + 1 taken as an extra term of each sum,
  // so that no carry chain sits in front of the multipliers.
  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_TERMS; t++) begin
      logic signed [PROD_W-1:0] x_re;
      logic signed [PROD_W-1:0] x_im;
      logic signed [PROD_W-1:0] y_re;
      logic signed [PROD_W-1:0] y_im;
      logic signed [PROD_W-1:0] carry_re;
      logic signed [PROD_W-1:0] carry_im;
      x_re = PROD_W'(x_q[t].re);
      x_im = PROD_W'(x_q[t].im);
      y_re = PROD_W'(y_q[t].re);
      y_im = conj_q ? ~PROD_W'(y_q[t].im) : PROD_W'(y_q[t].im);
      carry_re = conj_q ? x_im : '0;
      carry_im = conj_q ? x_re : '0;
      prod_re_q[t] <= x_re * y_re - x_im * y_im - carry_re;
      prod_im_q[t] <= x_re * y_im + x_im * y_re + carry_im;
    end
    base_q   <= base_in_q;
    negate_q <= negate_in_q;
  end

  // Sum onto the base, negating each product as ~p + 1
  acc_t sum_q;

  always_ff @(posedge clk) begin
    logic signed [ACC_W-1:0] total_re;
    logic signed [ACC_W-1:0] total_im;
    logic signed [ACC_W-1:0] mask;
    mask = negate_q ? '1 : '0;
    total_re = base_q.re + (negate_q ? ACC_W'(NUM_TERMS) : '0);
    total_im = base_q.im + (negate_q ? ACC_W'(NUM_TERMS) : '0);
    for (int t = 0; t < NUM_TERMS; t++) begin
      total_re = total_re + (ACC_W'($signed(prod_re_q[t])) ^ mask);
      total_im = total_im + (ACC_W'($signed(prod_im_q[t])) ^ mask);
    end
    sum_q.re <= total_re;
    sum_q.im <= total_im;
  end

  // Scale by the reciprocal square root
  logic signed [SCALED_W-1:0] scaled_re_q;
  logic signed [SCALED_W-1:0] scaled_im_q;

  always_ff @(posedge clk) begin
    logic signed [RSQ_W:0] scale;
    scale = $signed({1'b0, ctrl_q[2].scale});
    if (ctrl_q[2].divide) begin
      scaled_re_q <= SCALED_W'(sum_q.re) * SCALED_W'(scale);
      scaled_im_q <= SCALED_W'(sum_q.im) * SCALED_W'(scale);
    end else begin
      scaled_re_q <= SCALED_W'(sum_q.re);
      scaled_im_q <= SCALED_W'(sum_q.im);
    end
  end

  // Round the scaled value
  always_ff @(posedge clk) begin
    if (ctrl_q[3].divide) begin
      rsp.value.re <= ACC_W'(rnd(128'(scaled_re_q), int'(ctrl_q[3].shift)));
      rsp.value.im <= ACC_W'(rnd(128'(scaled_im_q), int'(ctrl_q[3].shift)));
    end else begin
      rsp.value.re <= ACC_W'(scaled_re_q);
      rsp.value.im <= ACC_W'(scaled_im_q);
    end
    rsp.tag <= ctrl_q[3].tag;
  end

  // Carry the control along
  always_ff @(posedge clk) begin
    ctrl_q[0] <= '{
        tag: req.tag,
        divide: req.post != POST_RAW,
        scale: req.scale,
        shift: req.shift
    };
    for (int s = 1; s < STAGES; s++) ctrl_q[s] <= ctrl_q[s-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], req_valid};
    end
  end

  assign rsp_valid = valid_q[STAGES-1];

endmodule
