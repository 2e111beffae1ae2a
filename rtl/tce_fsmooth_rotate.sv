// DFT smoothing ramp rotation
module tce_fsmooth_rotate
  import tce_pkg::*;
  import tce_fsmooth_pkg::*;
(
    input  logic                     clk,
    input  cplx16_t                  value,
    input  logic signed  [1:0][15:0] trig,
    output fs_rotation_t             rotated_re,
    output fs_rotation_t             rotated_im
);

  fs_rotation_t [3:0] product_q;

  // Register the four real products
  always_ff @(posedge clk) begin
    product_q[0] <= fs_rotation_t'(value.re) * fs_rotation_t'($signed(trig[0]));
    product_q[1] <= fs_rotation_t'(value.im) * fs_rotation_t'($signed(trig[1]));
    product_q[2] <= fs_rotation_t'(value.im) * fs_rotation_t'($signed(trig[0]));
    product_q[3] <= fs_rotation_t'(value.re) * fs_rotation_t'($signed(trig[1]));
  end

  // Combine them after the register
  assign rotated_re = product_q[0] + product_q[1];
  assign rotated_im = product_q[2] - product_q[3];

endmodule
