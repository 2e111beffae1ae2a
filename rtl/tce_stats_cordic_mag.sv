// Vectoring CORDIC magnitude
module tce_stats_cordic_mag
  import tce_pkg::*;
  import tce_stats_pkg::*;
#(
    parameter type tag_t = logic [7:0]
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic        [NUM_CTX-1:0] flush,
    input  logic                      in_valid,
    input  ctx_t                      in_ctx,
    input  tag_t                      in_tag,
    input  logic signed [  SUM_W-1:0] in_re,
    input  logic signed [  SUM_W-1:0] in_im,
    output logic                      out_valid,
    output ctx_t                      out_ctx,
    output tag_t                      out_tag,
    output logic        [  MAG_W-1:0] out_mag,
    output logic        [NUM_CTX-1:0] busy
);

  localparam int unsigned ITER = 16;
  localparam int unsigned ROT_LAST = ITER + 1;
  localparam int unsigned DEPTH = ITER + 4;
  localparam int unsigned XY_W = 27;
  localparam int unsigned NORM_BITS = 22;
  localparam int unsigned GAIN_W = 16;
  localparam logic [GAIN_W-1:0] INV_GAIN = 16'd39797;

  typedef logic signed [XY_W-1:0] xy_t;

  logic [DEPTH-1:0] valid_q;
  ctx_t             ctx_q    [     DEPTH];
  tag_t             tag_q    [     DEPTH];
  logic [      5:0] norm_q   [     DEPTH];
  logic [DEPTH-1:0] zero_q;
  xy_t              x_q      [ROT_LAST+1];
  xy_t              y_q      [ROT_LAST+1];
  logic [     42:0] scaled_q;
  logic [MAG_W-1:0] mag_q;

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
    ctx_q[0] <= in_ctx;
    tag_q[0] <= in_tag;
    for (int s = 1; s < DEPTH; s++) begin
      ctx_q[s]  <= ctx_q[s-1];
      tag_q[s]  <= tag_q[s-1];
      norm_q[s] <= norm_q[s-1];
      zero_q[s] <= zero_q[s-1];
    end
  end

  // Normalize to 22 bits
  always_ff @(posedge clk) begin
    logic [SUM_W-1:0] mag_re;
    logic [SUM_W-1:0] mag_im;
    logic [      6:0] len;
    int               k;
    mag_re = in_re[SUM_W-1] ? SUM_W'(-in_re) : SUM_W'(in_re);
    mag_im = in_im[SUM_W-1] ? SUM_W'(-in_im) : SUM_W'(in_im);
    len = bitlen_mag(MAG_W'((mag_re > mag_im) ? mag_re : mag_im));
    k = (int'(len) > NORM_BITS) ? int'(len) - NORM_BITS : 0;
    zero_q[0] <= (in_re == '0) && (in_im == '0);
    norm_q[0] <= 6'(k);
    if (k == 0) begin
      x_q[0] <= xy_t'(in_re);
      y_q[0] <= xy_t'(in_im);
    end else begin
      x_q[0] <= xy_t'((in_re + (SUM_W'(1) <<< (k - 1))) >>> k);
      y_q[0] <= xy_t'((in_im + (SUM_W'(1) <<< (k - 1))) >>> k);
    end
  end

  // Move into the right half plane
  always_ff @(posedge clk) begin
    if (x_q[0] < 0) begin
      x_q[1] <= -x_q[0];
      y_q[1] <= -y_q[0];
    end else begin
      x_q[1] <= x_q[0];
      y_q[1] <= y_q[0];
    end
  end

  // Rotate towards the x axis, one step a stage
  for (genvar i = 0; i < ITER; i++) begin : g_iter
    always_ff @(posedge clk) begin
      if (y_q[i+1] >= 0) begin
        x_q[i+2] <= x_q[i+1] + (y_q[i+1] >>> i);
        y_q[i+2] <= y_q[i+1] - (x_q[i+1] >>> i);
      end else begin
        x_q[i+2] <= x_q[i+1] - (y_q[i+1] >>> i);
        y_q[i+2] <= y_q[i+1] + (x_q[i+1] >>> i);
      end
    end
  end

  // Take out the CORDIC gain
  always_ff @(posedge clk) begin
    logic [42:0] product;
    product = 43'($unsigned(x_q[ROT_LAST])) * 43'(INV_GAIN);
    scaled_q <= (product + 43'(1 << 15)) >> 16;
  end

  // Undo the normalization
  always_ff @(posedge clk) begin
    mag_q <= zero_q[DEPTH-2] ? '0 : MAG_W'(scaled_q) << norm_q[DEPTH-2];
  end

  assign out_valid = valid_q[DEPTH-1];
  assign out_ctx   = ctx_q[DEPTH-1];
  assign out_tag   = tag_q[DEPTH-1];
  assign out_mag   = mag_q;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = 1'b0;
      for (int s = 0; s < DEPTH; s++) begin
        if (valid_q[s] && ctx_q[s] == ctx_t'(c)) busy[c] = 1'b1;
      end
    end
  end

endmodule
