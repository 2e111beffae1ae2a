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
  localparam int unsigned PROD_W = 2 * OPND_W + 1;
  localparam int unsigned SCALED_W = ACC_W + RSQ_W + 1;

  typedef struct packed {
    dot_tag_t           tag;
    post_e              post;
    logic [RSQ_W-1:0]   scale;
    logic [SHIFT_W-1:0] shift;
  } ctrl_t;

  logic  [      4:0] valid_q;
  ctrl_t             ctrl_q      [5];

  // Register the operands
  opnd_t [TERMS-1:0] x_q;
  opnd_t [TERMS-1:0] y_q;
  acc_t              base_in_q;
  logic              negate_in_q;

  always_ff @(posedge clk) begin
    if (req_valid) begin
      x_q         <= req.x;
      y_q         <= req.y;
      base_in_q   <= req.base;
      negate_in_q <= req.negate;
    end
  end

  // Form the products
  logic signed [NUM_TERMS-1:0][PROD_W-1:0] prod_re_q;
  logic signed [NUM_TERMS-1:0][PROD_W-1:0] prod_im_q;
  acc_t                                    base_q;
  logic                                    negate_q;

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_TERMS; t++) begin
      logic signed [PROD_W-1:0] x_re;
      logic signed [PROD_W-1:0] x_im;
      logic signed [PROD_W-1:0] y_re;
      logic signed [PROD_W-1:0] y_im;
      x_re = PROD_W'(x_q[t].re);
      x_im = PROD_W'(x_q[t].im);
      y_re = PROD_W'(y_q[t].re);
      y_im = PROD_W'(y_q[t].im);
      prod_re_q[t] <= x_re * y_re - x_im * y_im;
      prod_im_q[t] <= x_re * y_im + x_im * y_re;
    end
    base_q   <= base_in_q;
    negate_q <= negate_in_q;
  end

  // Sum onto the base
  acc_t sum_q;

  always_ff @(posedge clk) begin
    logic signed [ACC_W-1:0] total_re;
    logic signed [ACC_W-1:0] total_im;
    total_re = '0;
    total_im = '0;
    for (int t = 0; t < NUM_TERMS; t++) begin
      total_re = total_re + ACC_W'($signed(prod_re_q[t]));
      total_im = total_im + ACC_W'($signed(prod_im_q[t]));
    end
    sum_q.re <= negate_q ? base_q.re - total_re : base_q.re + total_re;
    sum_q.im <= negate_q ? base_q.im - total_im : base_q.im + total_im;
  end

  // Scale by the reciprocal square root
  logic signed [SCALED_W-1:0] scaled_re_q;
  logic signed [SCALED_W-1:0] scaled_im_q;

  always_ff @(posedge clk) begin
    logic signed [RSQ_W:0] scale;
    scale = $signed({1'b0, ctrl_q[2].scale});
    if (ctrl_q[2].post == POST_RAW) begin
      scaled_re_q <= SCALED_W'(sum_q.re);
      scaled_im_q <= SCALED_W'(sum_q.im);
    end else if (ctrl_q[2].post == POST_NEGDIV) begin
      scaled_re_q <= -(SCALED_W'(sum_q.re) * SCALED_W'(scale));
      scaled_im_q <= -(SCALED_W'(sum_q.im) * SCALED_W'(scale));
    end else begin
      scaled_re_q <= SCALED_W'(sum_q.re) * SCALED_W'(scale);
      scaled_im_q <= SCALED_W'(sum_q.im) * SCALED_W'(scale);
    end
  end

  // Round the scaled value
  always_ff @(posedge clk) begin
    if (ctrl_q[3].post == POST_RAW) begin
      rsp.value.re <= ACC_W'(scaled_re_q);
      rsp.value.im <= ACC_W'(scaled_im_q);
    end else begin
      rsp.value.re <= ACC_W'(rnd(128'(scaled_re_q), int'(ctrl_q[3].shift)));
      rsp.value.im <= ACC_W'(rnd(128'(scaled_im_q), int'(ctrl_q[3].shift)));
    end
    rsp.tag <= ctrl_q[3].tag;
  end

  // Carry the control along
  always_ff @(posedge clk) begin
    ctrl_q[0] <= '{tag: req.tag, post: req.post, scale: req.scale, shift: req.shift};
    for (int s = 1; s < 5; s++) ctrl_q[s] <= ctrl_q[s-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:0], req_valid};
    end
  end

  assign rsp_valid = valid_q[4];

endmodule
