// Equalizer MAC array and rotator
module tce_eq_mac
  import tce_pkg::*;
  import tce_eq_pkg::*;
#(
    parameter tce_cfg_t CFG = tce_pkg::TCE_CFG
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         tag_valid,
    output logic                                         tag_pop,
    input  re_tag_t                                      tag,
    input  logic                                         rd_rsp_valid,
    output logic                                         rd_rsp_ready,
    input  ring_rd_rsp_t                                 rd_rsp,
    input  wmat_t        [NUM_SLOTS-1:0]                 slot_w,
    input  seg_wt_t      [NUM_SLOTS-1:0]                 slot_wt,
    input  logic         [NUM_SLOTS-1:0][MAX_LAYERS-1:0] slot_out_mask,
    output logic                                         end_valid,
    output re_tag_t                                      end_tag,
    output logic                                         res_valid,
    output re_result_t                                   res,
    output logic                                         sat_event
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned NUM_LAYERS = CFG.num_layers;
  localparam int unsigned PART_W = 17;
  localparam int unsigned PROD_W = 33;
  localparam int unsigned SUM1_W = 33;
  localparam int unsigned SUM2_W = SUM1_W + 1;
  localparam int unsigned SUM3_W = SUM1_W + 2;
  localparam int unsigned WIDE_W = ACC_W + 20;
  localparam int unsigned ROT_W = PRE_W + 16;
  localparam int unsigned STAGES = 12;
  localparam int unsigned MAX_RIGHT = 37;
  localparam int unsigned MAX_LEFT = 19;

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM1_W-1:0] sum1_t;
  typedef logic signed [SUM2_W-1:0] sum2_t;
  typedef logic signed [SUM3_W-1:0] sum3_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [ROT_W-1:0] rot_t;
  typedef logic signed [ROT_W:0] rot_sum_t;
  typedef logic signed [15:0] trig_t;

  // Stage valid and tag shift registers
  logic     [    STAGES-1:0]                      valid_q;
  re_tag_t  [    STAGES-1:0]                      tag_q;
  logic     [    STAGES-1:0]                      erasure_q;
  logic     [    STAGES-2:0][MAX_LAYERS-1:0]      mask_q;

  // Datapath registers by stage
  cplx16_t  [   MAX_ANT-1:0]                      y0_q;
  part_t    [   MAX_ANT-1:0]                      y_re1_q;
  part_t    [   MAX_ANT-1:0]                      y_sum1_q;
  part_t    [   MAX_ANT-1:0]                      y_diff1_q;
  wmat_t                                          w1_q;
  part_t    [MAX_LAYERS-1:0][   MAX_ANT-1:0]      w_sum1_q;
  bfp_exp_t [           6:1][MAX_LAYERS-1:0]      exp_q;
  phase_t   [MAX_LAYERS-1:0]                      phase1_q;
  prod_t    [MAX_LAYERS-1:0][   MAX_ANT-1:0][2:0] prod2_q;
  sum1_t    [MAX_LAYERS-1:0][   MAX_ANT-1:0][1:0] sum3_q;
  sum2_t    [MAX_LAYERS-1:0][           3:0][1:0] sum4_q;
  sum3_t    [MAX_LAYERS-1:0][           1:0][1:0] sum5_q;
  acc_t     [MAX_LAYERS-1:0][           1:0]      acc6_q;
  wide_t    [MAX_LAYERS-1:0][           1:0]      wide7_q;
  pre_t     [MAX_LAYERS-1:0][           1:0]      pre8_q;
  logic                                           sat8_q;
  rot_t     [MAX_LAYERS-1:0][           3:0]      rot9_q;
  logic                                           sat9_q;
  rot_sum_t [MAX_LAYERS-1:0][           1:0]      sum10_q;
  logic                                           sat10_q;
  cplx16_t  [MAX_LAYERS-1:0]                      x11_q;
  logic                                           sat11_q;

  // Rotation factors by stage
  logic     [MAX_LAYERS-1:0][           1:0]      quad2_q;
  logic     [MAX_LAYERS-1:0][           7:0]      rem2_q;
  logic     [MAX_LAYERS-1:0][           1:0]      quad3_q;
  trig_t    [MAX_LAYERS-1:0]                      sin_near3_q;
  trig_t    [MAX_LAYERS-1:0]                      sin_far3_q;
  trig_t    [MAX_LAYERS-1:0]                      sin_near;
  trig_t    [MAX_LAYERS-1:0]                      sin_far;
  trig_t    [MAX_LAYERS-1:0][           1:0]      trig_q      [4:8];

  logic                                           take;
  pre_t     [MAX_LAYERS-1:0][           1:0]      pre;
  logic                                           pre_sat;
  cplx16_t  [MAX_LAYERS-1:0]                      x;
  logic                                           x_sat;

  // Take a tag with its response, or an end marker alone
  assign take         = tag_valid && (tag.is_end || rd_rsp_valid);
  assign tag_pop      = take;
  assign rd_rsp_ready = tag_valid && !tag.is_end;

  assign end_valid    = take && tag.is_end;
  assign end_tag      = tag;

  // Advance valid bits and tags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= '0;
      tag_q     <= '0;
      erasure_q <= '0;
      mask_q    <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], take};
      tag_q <= {tag_q[STAGES-2:0], tag};
      mask_q <= {mask_q[STAGES-3:0], (take && !tag.is_end) ? slot_out_mask[tag.slot] : '0};
      erasure_q <= {
        erasure_q[STAGES-2:0], take && !tag.is_end && (rd_rsp.uncorrectable[NUM_ANT-1:0] != '0)
      };
    end
  end

  // Stage 0: land the samples
  always_ff @(posedge clk) begin
    for (int a = 0; a < MAX_ANT; a++) begin
      y0_q[a] <= (a < NUM_ANT && !tag.is_end) ? rd_rsp.sample[a] : '0;
    end
  end

  // Stage 1: select the segment weights and the ramp phase, and form the
  // operand sums of a complex product on three multipliers
  always_ff @(posedge clk) begin
    for (int a = 0; a < MAX_ANT; a++) begin
      y_re1_q[a]   <= PART_W'(y0_q[a].re);
      y_sum1_q[a]  <= PART_W'(y0_q[a].re) + PART_W'(y0_q[a].im);
      y_diff1_q[a] <= PART_W'(y0_q[a].im) - PART_W'(y0_q[a].re);
    end
    w1_q <= slot_w[tag_q[0].slot];
    for (int l = 0; l < MAX_LAYERS; l++) begin
      for (int a = 0; a < MAX_ANT; a++) begin
        w_sum1_q[l][a] <= PART_W'(slot_w[tag_q[0].slot][l][a].re)
            + PART_W'(slot_w[tag_q[0].slot][l][a].im);
      end
    end
    exp_q[1] <= slot_wt[tag_q[0].slot].w_exp;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      phase1_q[l] <= phase_t'(slot_wt[tag_q[0].slot].phase_step[l] * $signed({1'b0, tag_q[0].sc}));
    end
  end

  // Stage 2: products yr (wr + wi), wr (yi - yr) and wi (yr + yi)
  always_ff @(posedge clk) begin
    exp_q[2] <= exp_q[1];
    for (int l = 0; l < MAX_LAYERS; l++) begin
      for (int a = 0; a < MAX_ANT; a++) begin
        if (l < NUM_LAYERS && a < NUM_ANT) begin
          prod2_q[l][a][0] <= PROD_W'(y_re1_q[a]) * PROD_W'(w_sum1_q[l][a]);
          prod2_q[l][a][1] <= PROD_W'(w1_q[l][a].re) * PROD_W'(y_diff1_q[a]);
          prod2_q[l][a][2] <= PROD_W'(w1_q[l][a].im) * PROD_W'(y_sum1_q[a]);
        end else begin
          prod2_q[l][a] <= '0;
        end
      end
    end
  end

  // Stage 3: complex products. Both parts are exact and fit SUM1_W bits,
  // because they equal wr yr - wi yi and wr yi + wi yr.
  always_ff @(posedge clk) begin
    exp_q[3] <= exp_q[2];
    for (int l = 0; l < MAX_LAYERS; l++) begin
      for (int a = 0; a < MAX_ANT; a++) begin
        sum3_q[l][a][0] <= SUM1_W'(prod2_q[l][a][0] - prod2_q[l][a][2]);
        sum3_q[l][a][1] <= SUM1_W'(prod2_q[l][a][0] + prod2_q[l][a][1]);
      end
    end
  end

  // Stages 4 to 6: antenna sum
  always_ff @(posedge clk) begin
    exp_q[4] <= exp_q[3];
    exp_q[5] <= exp_q[4];
    exp_q[6] <= exp_q[5];
    for (int l = 0; l < MAX_LAYERS; l++) begin
      for (int part = 0; part < 2; part++) begin
        for (int i = 0; i < 4; i++) begin
          sum4_q[l][i][part] <= SUM2_W'(sum3_q[l][2*i][part]) + SUM2_W'(sum3_q[l][2*i+1][part]);
        end
        for (int i = 0; i < 2; i++) begin
          sum5_q[l][i][part] <= SUM3_W'(sum4_q[l][2*i][part]) + SUM3_W'(sum4_q[l][2*i+1][part]);
        end
        acc6_q[l][part] <= ACC_W'(sum5_q[l][0][part]) + ACC_W'(sum5_q[l][1][part]);
      end
    end
  end

  // Stage 7: scale each layer by 2^(w_exp - 2)
  always_ff @(posedge clk) begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      for (int part = 0; part < 2; part++) begin
        wide7_q[l][part] <= scale_acc(acc6_q[l][part], exp_q[6][l]);
      end
    end
  end

  function automatic logic signed [WIDE_W-1:0] scale_acc(logic signed [ACC_W-1:0] acc,
                                                         bfp_exp_t exponent);
    logic signed [WIDE_W-1:0] value;
    int                       shift;
    shift = 2 - int'(exponent);
    value = WIDE_W'(acc);
    if (shift > 0) begin
      if (shift > MAX_RIGHT) begin
        shift = MAX_RIGHT;
      end
      value = (value + (WIDE_W'(1) <<< (shift - 1))) >>> shift;
    end else if (shift < 0) begin
      if (-shift > MAX_LEFT) begin
        shift = -MAX_LEFT;
      end
      value = value <<< (-shift);
    end
    return value;
  endfunction

  // Stage 8: saturate to the pre-rotation width
  always_comb begin
    pre_sat = 1'b0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      for (int part = 0; part < 2; part++) begin
        if (wide7_q[l][part] > WIDE_W'((1 <<< (PRE_W - 1)) - 1)) begin
          pre[l][part] = PRE_W'((1 <<< (PRE_W - 1)) - 1);
          pre_sat      = pre_sat || mask_q[7][l];
        end else if (wide7_q[l][part] < -WIDE_W'(1 <<< (PRE_W - 1))) begin
          pre[l][part] = PRE_W'(-(1 <<< (PRE_W - 1)));
          pre_sat      = pre_sat || mask_q[7][l];
        end else begin
          pre[l][part] = PRE_W'(wide7_q[l][part]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    pre8_q <= pre;
    sat8_q <= pre_sat && valid_q[7] && !tag_q[7].is_end;
  end

  // Rotation phase: round to 1024 steps a turn
  always_ff @(posedge clk) begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      logic [9:0] index;
      index = 10'((phase1_q[l] + 16'd32) >> 6);
      quad2_q[l] <= index[9:8];
      rem2_q[l]  <= index[7:0];
    end
  end

  // Look up both quarter-wave values
  for (genvar l = 0; l < MAX_LAYERS; l++) begin : g_sine
    tce_eq_sine u_sine_near (
        .index(9'(rem2_q[l])),
        .value(sin_near[l])
    );

    tce_eq_sine u_sine_far (
        .index(9'd256 - 9'(rem2_q[l])),
        .value(sin_far[l])
    );
  end

  always_ff @(posedge clk) begin
    quad3_q     <= quad2_q;
    sin_near3_q <= sin_near;
    sin_far3_q  <= sin_far;
  end

  // Fold the quadrant into cos and sin
  always_ff @(posedge clk) begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      unique case (quad3_q[l])
        2'd0: begin
          trig_q[4][l][0] <= sin_far3_q[l];
          trig_q[4][l][1] <= sin_near3_q[l];
        end
        2'd1: begin
          trig_q[4][l][0] <= -sin_near3_q[l];
          trig_q[4][l][1] <= sin_far3_q[l];
        end
        2'd2: begin
          trig_q[4][l][0] <= -sin_far3_q[l];
          trig_q[4][l][1] <= -sin_near3_q[l];
        end
        default: begin
          trig_q[4][l][0] <= sin_near3_q[l];
          trig_q[4][l][1] <= -sin_far3_q[l];
        end
      endcase
    end
    for (int s = 5; s <= 8; s++) begin
      trig_q[s] <= trig_q[s-1];
    end
  end

  // Stage 9: rotation products
  always_ff @(posedge clk) begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      rot9_q[l][0] <= ROT_W'(pre8_q[l][0]) * ROT_W'(trig_q[8][l][0]);
      rot9_q[l][1] <= ROT_W'(pre8_q[l][1]) * ROT_W'(trig_q[8][l][1]);
      rot9_q[l][2] <= ROT_W'(pre8_q[l][1]) * ROT_W'(trig_q[8][l][0]);
      rot9_q[l][3] <= ROT_W'(pre8_q[l][0]) * ROT_W'(trig_q[8][l][1]);
    end
    sat9_q <= sat8_q;
  end

  // Stage 10: sum the rotation products
  always_ff @(posedge clk) begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      sum10_q[l][0] <= rot_sum_t'(rot9_q[l][0]) + rot_sum_t'(rot9_q[l][1]);
      sum10_q[l][1] <= rot_sum_t'(rot9_q[l][2]) - rot_sum_t'(rot9_q[l][3]);
    end
    sat10_q <= sat9_q;
  end

  // Stage 11: round and saturate
  always_comb begin
    x_sat = 1'b0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      logic [16:0] re_out;
      logic [16:0] im_out;
      re_out  = round_rot(sum10_q[l][0]);
      im_out  = round_rot(sum10_q[l][1]);
      x[l].re = re_out[15:0];
      x[l].im = im_out[15:0];
      if (mask_q[10][l]) begin
        x_sat = x_sat || re_out[16] || im_out[16];
      end
    end
  end

  // Round to 16 bits, with the saturation flag in bit 16
  function automatic logic [16:0] round_rot(rot_sum_t value);
    rot_sum_t biased;
    biased = (value + rot_sum_t'(1 <<< 14)) >>> 15;
    if (biased > rot_sum_t'(32767)) begin
      return {1'b1, 16'h7FFF};
    end
    if (biased < rot_sum_t'(-32768)) begin
      return {1'b1, 16'h8000};
    end
    return {1'b0, biased[15:0]};
  endfunction

  always_ff @(posedge clk) begin
    x11_q   <= x;
    sat11_q <= sat10_q || (x_sat && valid_q[10] && !tag_q[10].is_end);
  end

  // Result
  assign res_valid   = valid_q[11];
  assign res.tag     = tag_q[11];
  assign res.erasure = erasure_q[11];
  assign res.x       = x11_q;
  assign sat_event   = sat11_q && valid_q[11];

`ifndef SYNTHESIS
  // Assertions
  response_has_tag_a :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> tag_valid);

  rsp_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_rsp_valid && !rd_rsp_ready |=> rd_rsp_valid && $stable(
      rd_rsp
  ));
`endif

endmodule
