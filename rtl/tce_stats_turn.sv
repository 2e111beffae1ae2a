// Reference turned by a port's ramp
module tce_stats_turn
  import tce_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                  clk,
    input  logic    [       15:0] theta,
    input  cplx16_t [MAX_ANT-1:0] ref_value,
    output cplx16_t [MAX_ANT-1:0] turned,
    output logic                  sat
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;

  // Stage 1: cos and sin, the reference beside them
  logic signed [       15:0] cos_value;
  logic signed [       15:0] sin_value;
  logic signed [       15:0] cos_q;
  logic signed [       15:0] sin_q;
  cplx16_t     [MAX_ANT-1:0] ref_q;

  tce_phase_trig u_trig (
      .theta    (theta),
      .cos_value(cos_value),
      .sin_value(sin_value)
  );

  always_ff @(posedge clk) begin
    cos_q <= cos_value;
    sin_q <= sin_value;
    ref_q <= ref_value;
  end

  // Stage 2: reference times (cos + j sin)
  logic signed [31:0] prod_q[MAX_ANT][4];

  always_ff @(posedge clk) begin
    for (int a = 0; a < MAX_ANT; a++) begin
      prod_q[a][0] <= 32'(ref_q[a].re) * 32'(cos_q);
      prod_q[a][1] <= 32'(ref_q[a].im) * 32'(sin_q);
      prod_q[a][2] <= 32'(ref_q[a].im) * 32'(cos_q);
      prod_q[a][3] <= 32'(ref_q[a].re) * 32'(sin_q);
    end
  end

  // Stage 3: round and saturate
  function automatic logic [16:0] round_sat15(input logic signed [32:0] value);
    logic signed [32:0] r;
    r = (value + 33'sd16384) >>> 15;
    if (r > 32767) return {1'b1, 16'h7FFF};
    if (r < -32768) return {1'b1, 16'h8000};
    return {1'b0, r[15:0]};
  endfunction

  always_ff @(posedge clk) begin
    logic any_sat;
    any_sat = 1'b0;
    for (int a = 0; a < MAX_ANT; a++) begin
      logic [16:0] re;
      logic [16:0] im;
      re = round_sat15(33'(prod_q[a][0]) - 33'(prod_q[a][1]));
      im = round_sat15(33'(prod_q[a][2]) + 33'(prod_q[a][3]));
      turned[a].re <= re[15:0];
      turned[a].im <= im[15:0];
      if ((re[16] || im[16]) && a < NUM_ANT) any_sat = 1'b1;
    end
    sat <= any_sat;
  end

endmodule
