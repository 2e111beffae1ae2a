// Ramp angle to cos and sin
module tce_phase_trig (
    input  logic        [15:0] theta,
    output logic signed [15:0] cos_value,
    output logic signed [15:0] sin_value
);

  logic        [ 9:0] index;
  logic signed [15:0] near_value;
  logic signed [15:0] far_value;

  // Round the angle to 1024 steps a turn
  assign index = 10'((theta + 16'd32) >> 6);

  tce_eq_sine u_sine_near (
      .index(9'(index[7:0])),
      .value(near_value)
  );

  tce_eq_sine u_sine_far (
      .index(9'd256 - 9'(index[7:0])),
      .value(far_value)
  );

  // Fold the quadrant
  always_comb begin
    unique case (index[9:8])
      2'd0: begin
        cos_value = far_value;
        sin_value = near_value;
      end
      2'd1: begin
        cos_value = -near_value;
        sin_value = far_value;
      end
      2'd2: begin
        cos_value = -far_value;
        sin_value = -near_value;
      end
      default: begin
        cos_value = near_value;
        sin_value = -far_value;
      end
    endcase
  end

endmodule
