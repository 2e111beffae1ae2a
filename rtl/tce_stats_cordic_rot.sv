// Rotation CORDIC for the ramp removal
module tce_stats_cordic_rot
  import tce_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic        [15:0] in_theta,
    output logic               out_valid,
    output logic signed [18:0] out_cos,
    output logic signed [18:0] out_sin
);

  localparam int unsigned ITER = 16;
  localparam int unsigned DEPTH = ITER + 1;
  localparam int unsigned XY_W = 20;
  localparam int unsigned Z_W = 20;
  localparam int signed GAIN_START = 79594;

  typedef logic signed [XY_W-1:0] xy_t;
  typedef logic signed [Z_W-1:0] z_t;

  // Angle of 2^-i in units of 2^-20 turn
  function automatic z_t atan_step(input int i);
    return z_t'(cordic_atan(i));
  endfunction

  logic [DEPTH-1:0] valid_q;
  logic [      1:0] quad_q  [DEPTH];
  xy_t              x_q     [DEPTH];
  xy_t              y_q     [DEPTH];
  z_t               z_q     [DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DEPTH-2:0], in_valid};
    end
  end

  // Split off the nearest quadrant
  always_ff @(posedge clk) begin
    logic [1:0] quad;
    quad = in_theta[15:14] + 2'(in_theta[13]);
    quad_q[0] <= quad;
    x_q[0]    <= xy_t'(GAIN_START);
    y_q[0]    <= '0;
    z_q[0]    <= z_t'($signed(in_theta - {quad, 14'd0})) <<< 4;
    for (int s = 1; s < DEPTH; s++) begin
      quad_q[s] <= quad_q[s-1];
    end
  end

  // Rotate by the remaining angle, one step a stage
  for (genvar i = 0; i < ITER; i++) begin : g_iter
    always_ff @(posedge clk) begin
      if (z_q[i] >= 0) begin
        x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] - atan_step(i);
      end else begin
        x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] + atan_step(i);
      end
    end
  end

  // Put the quadrant back
  always_comb begin
    case (quad_q[DEPTH-1])
      2'd0: begin
        out_cos = 19'(x_q[DEPTH-1]);
        out_sin = 19'(y_q[DEPTH-1]);
      end
      2'd1: begin
        out_cos = 19'(-y_q[DEPTH-1]);
        out_sin = 19'(x_q[DEPTH-1]);
      end
      2'd2: begin
        out_cos = 19'(-x_q[DEPTH-1]);
        out_sin = 19'(-y_q[DEPTH-1]);
      end
      default: begin
        out_cos = 19'(y_q[DEPTH-1]);
        out_sin = 19'(-x_q[DEPTH-1]);
      end
    endcase
  end

  assign out_valid = valid_q[DEPTH-1];

endmodule
