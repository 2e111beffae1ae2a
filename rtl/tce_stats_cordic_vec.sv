// Vectoring CORDIC for the timing angle
module tce_stats_cordic_vec
  import tce_pkg::*;
#(
    parameter type tag_t = logic [7:0]
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic        [NUM_CTX-1:0] flush,
    input  logic                      in_valid,
    input  ctx_t                      in_ctx,
    input  tag_t                      in_tag,
    input  logic signed [       47:0] in_re,
    input  logic signed [       47:0] in_im,
    input  logic        [        2:0] in_shift,
    output logic                      out_valid,
    output ctx_t                      out_ctx,
    output tag_t                      out_tag,
    output phase_t                    out_phase,
    output logic        [NUM_CTX-1:0] busy
);

  localparam int unsigned ITER = 16;
  localparam int unsigned DEPTH = ITER + 2;
  localparam int unsigned XY_W = 27;
  localparam int unsigned Z_W = 24;
  localparam int unsigned NORM_BITS = 22;

  typedef logic signed [XY_W-1:0] xy_t;
  typedef logic signed [Z_W-1:0] z_t;

  // Angle of 2^-i in units of 2^-20 turn
  function automatic z_t atan_step(input int i);
    return z_t'(cordic_atan(i));
  endfunction

  function automatic logic [6:0] bitlen48(input logic [47:0] value);
    logic [6:0] len;
    len = '0;
    for (int i = 0; i < 48; i++) begin
      if (value[i]) len = 7'(i + 1);
    end
    return len;
  endfunction

  logic [DEPTH-1:0] valid_q;
  ctx_t             ctx_q   [DEPTH];
  tag_t             tag_q   [DEPTH];
  logic [      2:0] shift_q [DEPTH];
  logic [DEPTH-1:0] zero_q;
  xy_t              x_q     [DEPTH];
  xy_t              y_q     [DEPTH];
  z_t               z_q     [DEPTH];

  // Carry the tags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= in_valid && !flush[in_ctx];
      for (int s = 1; s < DEPTH; s++) begin
        valid_q[s] <= valid_q[s-1] && !flush[ctx_q[s-1]];
      end
    end
  end

  always_ff @(posedge clk) begin
    ctx_q[0]   <= in_ctx;
    tag_q[0]   <= in_tag;
    shift_q[0] <= in_shift;
    for (int s = 1; s < DEPTH; s++) begin
      ctx_q[s]   <= ctx_q[s-1];
      tag_q[s]   <= tag_q[s-1];
      shift_q[s] <= shift_q[s-1];
      zero_q[s]  <= zero_q[s-1];
    end
  end

  // Normalize to 22 bits
  always_ff @(posedge clk) begin
    logic [47:0] mag_re;
    logic [47:0] mag_im;
    logic [ 6:0] len;
    int          k;
    mag_re = in_re[47] ? 48'(-in_re) : 48'(in_re);
    mag_im = in_im[47] ? 48'(-in_im) : 48'(in_im);
    len = bitlen48((mag_re > mag_im) ? mag_re : mag_im);
    k = (int'(len) > NORM_BITS) ? int'(len) - NORM_BITS : 0;
    zero_q[0] <= (in_re == '0) && (in_im == '0);
    if (k == 0) begin
      x_q[0] <= xy_t'(in_re);
      y_q[0] <= xy_t'(in_im);
    end else begin
      x_q[0] <= xy_t'((in_re + (48'sd1 <<< (k - 1))) >>> k);
      y_q[0] <= xy_t'((in_im + (48'sd1 <<< (k - 1))) >>> k);
    end
    z_q[0] <= '0;
  end

  // Move into the right half plane
  always_ff @(posedge clk) begin
    if (x_q[0] < 0) begin
      x_q[1] <= -x_q[0];
      y_q[1] <= -y_q[0];
      z_q[1] <= z_t'(1 << 19);
    end else begin
      x_q[1] <= x_q[0];
      y_q[1] <= y_q[0];
      z_q[1] <= '0;
    end
  end

  // Rotate towards the x axis, one step a stage
  for (genvar i = 0; i < ITER; i++) begin : g_iter
    always_ff @(posedge clk) begin
      if (y_q[i+1] >= 0) begin
        x_q[i+2] <= x_q[i+1] + (y_q[i+1] >>> i);
        y_q[i+2] <= y_q[i+1] - (x_q[i+1] >>> i);
        z_q[i+2] <= z_q[i+1] + atan_step(i);
      end else begin
        x_q[i+2] <= x_q[i+1] - (y_q[i+1] >>> i);
        y_q[i+2] <= y_q[i+1] + (x_q[i+1] >>> i);
        z_q[i+2] <= z_q[i+1] - atan_step(i);
      end
    end
  end

  // Round the angle and divide by the position spacing
  // The top bit of step only holds the sign extension.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    logic signed [Z_W-1:0] z;
    logic signed [15:0]    angle;
    logic signed [16:0]    step;
    z = z_q[DEPTH-1];
    angle = 16'((z + z_t'(8)) >>> 4);
    if (shift_q[DEPTH-1] == '0) begin
      step = 17'(angle);
    end else begin
      step = (17'(angle) + (17'sd1 <<< (shift_q[DEPTH-1] - 3'd1))) >>> shift_q[DEPTH-1];
    end
    out_phase = zero_q[DEPTH-1] ? '0 : phase_t'(step);
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_valid = valid_q[DEPTH-1];
  assign out_ctx   = ctx_q[DEPTH-1];
  assign out_tag   = tag_q[DEPTH-1];

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = 1'b0;
      for (int s = 0; s < DEPTH; s++) begin
        if (valid_q[s] && ctx_q[s] == ctx_t'(c)) busy[c] = 1'b1;
      end
    end
  end

endmodule
