// Timing ramp rotation
module tce_ls_rot
  import tce_pkg::*;
  import tce_ls_pkg::*;
#(
    parameter type         T       = logic,
    parameter int unsigned NLANE   = PORT_LANES,
    parameter int unsigned NANT    = MAX_ANT,
    parameter bit          FORWARD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                          in_valid,
    input T                              in_data,
    input phase_t  [NLANE-1:0]           in_step,
    input logic    [NLANE-1:0]           in_emit,
    input sc_t     [NLANE-1:0]           in_pos,
    input cplx16_t [NLANE-1:0][NANT-1:0] in_h,

    output logic                          out_valid,
    output T                              out_data,
    output cplx16_t [NLANE-1:0][NANT-1:0] out_h,
    output logic                          out_sat
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned PROD_W = 32;

  typedef logic signed [PROD_W-1:0] prod_t;

  // Payload and valid beside the rotation
  logic    [STAGES-1:0]                      valid_q;
  T        [STAGES-1:0]                      data_q;
  logic    [STAGES-1:0][NLANE-1:0]           emit_q;
  cplx16_t [       3:0][NLANE-1:0][NANT-1:0] h_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    data_q <= {data_q[STAGES-2:0], in_data};
    emit_q <= {emit_q[STAGES-2:0], in_emit};
    h_q    <= {h_q[2:0], in_h};
  end

  // Stage 1: register the steps
  phase_t [NLANE-1:0] step_q;
  sc_t    [NLANE-1:0] pos_q;

  always_ff @(posedge clk) begin
    step_q <= in_step;
    pos_q  <= in_pos;
  end

  // Stage 2: angle at the position, and whether the step is zero
  logic [NLANE-1:0][     15:0] theta_q;
  logic [      2:0][NLANE-1:0] still_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NLANE; lane++) begin
      theta_q[lane]    <= 16'(step_q[lane] * $signed({1'b0, pos_q[lane]}));
      still_q[0][lane] <= step_q[lane] == '0;
    end
    still_q[2:1] <= still_q[1:0];
  end

  // Stage 3: cos and sin
  logic signed [NLANE-1:0][15:0] cos_value;
  logic signed [NLANE-1:0][15:0] sin_value;
  logic signed [NLANE-1:0][15:0] cos_q;
  logic signed [NLANE-1:0][15:0] sin_q;

  for (genvar lane = 0; lane < NLANE; lane++) begin : g_trig
    tce_phase_trig u_trig (
        .theta    (theta_q[lane]),
        .cos_value(cos_value[lane]),
        .sin_value(sin_value[lane])
    );
  end

  always_ff @(posedge clk) begin
    cos_q <= cos_value;
    sin_q <= sin_value;
  end

  // Stage 4: products, h (cos + j sin) forward and h (cos - j sin) back
  prod_t [NLANE-1:0][NANT-1:0][3:0] prod_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NLANE; lane++) begin
      for (int ant = 0; ant < NANT; ant++) begin
        cplx16_t h;
        h = h_q[2][lane][ant];
        prod_q[lane][ant][0] <= PROD_W'(h.re) * PROD_W'($signed(cos_q[lane]));
        prod_q[lane][ant][1] <= PROD_W'(h.im) * PROD_W'($signed(sin_q[lane]));
        prod_q[lane][ant][2] <= PROD_W'(h.im) * PROD_W'($signed(cos_q[lane]));
        prod_q[lane][ant][3] <= PROD_W'(h.re) * PROD_W'($signed(sin_q[lane]));
      end
    end
  end

  // Stage 5: round and saturate, or pass the value when the step is zero
  function automatic logic [16:0] round_sat15(input logic signed [PROD_W:0] value);
    logic signed [PROD_W:0] shifted;
    shifted = (value + (PROD_W + 1)'(16384)) >>> 15;
    if (shifted > (PROD_W + 1)'(32767)) return {1'b1, 16'h7fff};
    if (shifted < -(PROD_W + 1)'(32768)) return {1'b1, 16'h8000};
    return {1'b0, shifted[15:0]};
  endfunction

  logic sat_q;

  always_ff @(posedge clk) begin
    logic sat;
    sat = 1'b0;
    for (int lane = 0; lane < NLANE; lane++) begin
      for (int ant = 0; ant < NANT; ant++) begin
        logic signed [PROD_W:0] sum_re;
        logic signed [PROD_W:0] sum_im;
        logic        [    16:0] re;
        logic        [    16:0] im;
        if (FORWARD) begin
          sum_re = (PROD_W + 1)'(prod_q[lane][ant][0]) - (PROD_W + 1)'(prod_q[lane][ant][1]);
          sum_im = (PROD_W + 1)'(prod_q[lane][ant][2]) + (PROD_W + 1)'(prod_q[lane][ant][3]);
        end else begin
          sum_re = (PROD_W + 1)'(prod_q[lane][ant][0]) + (PROD_W + 1)'(prod_q[lane][ant][1]);
          sum_im = (PROD_W + 1)'(prod_q[lane][ant][2]) - (PROD_W + 1)'(prod_q[lane][ant][3]);
        end
        re = round_sat15(sum_re);
        im = round_sat15(sum_im);
        if (still_q[2][lane]) begin
          out_h[lane][ant] <= h_q[3][lane][ant];
        end else begin
          out_h[lane][ant].re <= re[15:0];
          out_h[lane][ant].im <= im[15:0];
          if (emit_q[STAGES-2][lane] && (re[16] || im[16])) sat = 1'b1;
        end
      end
    end
    sat_q <= sat;
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_data  = data_q[STAGES-1];
  assign out_sat   = sat_q && valid_q[STAGES-1];

endmodule
