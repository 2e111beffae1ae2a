// DFT smoothing transform collector
module tce_fsmooth_collect
  import tce_pkg::*;
  import tce_fsmooth_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      pass_abort,
    input fs_epoch_t epoch,

    input  logic     [FS_ENGINES-1:0] engine_valid,
    output logic                      engine_pop,
    input  dft_out_t [FS_ENGINES-1:0] engine_beat,

    input  logic      xform_valid,
    output logic      xform_pop,
    input  fs_xform_t xform,

    output logic                                    dly_wr_en,
    output dly_row_t                                dly_wr_addr,
    output cplx16_t  [FS_ENGINES-1:0][FS_BANKS-1:0] dly_wr_data,

    output logic         idft_done,
    output dly_quarter_t idft_job,

    output logic    [FS_HALVES*FS_BANKS-1:0]                   out_wr_en,
    output logic    [FS_HALVES*FS_BANKS-1:0][FS_OUT_ROW_W-1:0] out_wr_addr,
    output cplx16_t [FS_HALVES*FS_BANKS-1:0][  FS_ENGINES-1:0] out_wr_data,

    output logic     done_valid,
    output fs_done_t done,

    output logic sat_event,
    output logic busy
);

  localparam int unsigned STAGES = 7;
  localparam int unsigned ROT_W = FS_ROT_W;

  typedef fs_rotation_t rot_t;

  logic                                                             all_valid;
  logic                                                             current;
  // Only the epoch is used outside the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  fs_tag_t                                                          head_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [                9:0]                               beat_q;
  sc_ext_t                                                          sc_q;
  phase_t                                                           phase_q;
  sc_ext_t                                                          beat_sc;
  phase_t                                                           beat_phase;
  logic                                                             fwd_take;
  logic                                                             inv_take;
  bfp_exp_t     [FS_DLY_QUARTERS-1:0][   MAX_ANT-1:0]               idft_exp_q;
  logic                                                             idft_done_q;
  dly_quarter_t                                                     idft_job_q;

  // Pipeline registers, stage numbers as in the comments
  logic         [           STAGES:1]                               valid_q;
  logic         [           STAGES:1]                               done_q;
  logic         [           STAGES:1]                               half_q;
  oslot_t       [           STAGES:1]                               slot_q;
  group_t       [           STAGES:1]                               group_q;
  logic         [             SC_W:0]                               keep_end_q  [STAGES+1];
  logic         [           STAGES:1][  FS_BANKS-1:0]               keep_q;
  sc_t          [           STAGES:1][  FS_BANKS-1:0]               point_sc_q;
  cplx16_t      [                6:1][FS_ENGINES-1:0][FS_BANKS-1:0] raw_q;
  logic signed  [                7:1][FS_ENGINES-1:0][         7:0] drop_q;
  logic         [                5:1][          15:0]               recip_q;
  phase_t       [       FS_BANKS-1:0]                               phase1_q;
  logic         [       FS_BANKS-1:0][           1:0]               quad2_q;
  logic         [       FS_BANKS-1:0][           7:0]               rem2_q;
  logic signed  [       FS_BANKS-1:0][          15:0]               sin_near;
  logic signed  [       FS_BANKS-1:0][          15:0]               sin_far;
  logic signed  [       FS_BANKS-1:0][          15:0]               sin_near3_q;
  logic signed  [       FS_BANKS-1:0][          15:0]               sin_far3_q;
  logic         [       FS_BANKS-1:0][           1:0]               quad3_q;
  logic signed  [       FS_BANKS-1:0][           1:0][        15:0] trig4_q;
  logic signed  [       FS_BANKS-1:0][           1:0][        15:0] trig5_q;
  rot_t         [     FS_ENGINES-1:0][  FS_BANKS-1:0]               rotated6_re;
  rot_t         [     FS_ENGINES-1:0][  FS_BANKS-1:0]               rotated6_im;
  cplx16_t      [     FS_ENGINES-1:0][  FS_BANKS-1:0]               rotated7_q;
  logic                                                             sat7_q;

  assign head_tag = fs_tag_t'(engine_beat[0].tag);
  assign all_valid = &engine_valid;
  assign current = head_tag.epoch == epoch;
  assign engine_pop = all_valid && (!current || xform_valid);
  assign xform_pop = engine_pop && current && engine_beat[0].last;
  assign inv_take = engine_pop && current && !xform.forward;
  assign fwd_take = engine_pop && current && xform.forward;
  assign idft_done = idft_done_q;
  assign idft_job = idft_job_q;

  // Count beats within the transform
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (pass_abort) begin
      beat_q <= '0;
    end else if (engine_pop && current) begin
      beat_q <= engine_beat[0].last ? '0 : beat_q + 10'd1;
    end
  end

  // Place the IDFT output in the delay buffers
  assign dly_wr_en   = inv_take;
  assign dly_wr_addr = xform.dly_row + dly_row_t'(beat_q);

  always_comb begin
    for (int e = 0; e < FS_ENGINES; e++) begin
      dly_wr_data[e] = engine_beat[e].x;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idft_exp_q  <= '0;
      idft_done_q <= 1'b0;
      idft_job_q  <= '0;
    end else begin
      idft_done_q <= inv_take && engine_beat[0].last && xform.half && !pass_abort;
      idft_job_q  <= xform.job;
      if (inv_take && engine_beat[0].first) begin
        for (int e = 0; e < FS_ENGINES; e++) begin
          idft_exp_q[xform.job][xform.half?e+FS_ENGINES : e] <= engine_beat[e].exp;
        end
      end
    end
  end

  // Stage 1: subcarrier and ramp phase of each point
  assign beat_sc = engine_beat[0].first ? xform.first_sc : sc_q;
  assign beat_phase = engine_beat[0].first ? xform.phase_first : phase_q;

  always_ff @(posedge clk) begin
    if (fwd_take) begin
      sc_q    <= beat_sc + sc_ext_t'(FS_BANKS);
      phase_q <= beat_phase + phase_t'(xform.phase_step <<< 2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (pass_abort) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], fwd_take};
    end
  end

  always_ff @(posedge clk) begin
    done_q <= {done_q[STAGES-1:1], xform.job_last && engine_beat[0].last};
    half_q <= {half_q[STAGES-1:1], xform.half};
    slot_q <= {slot_q[STAGES-1:1], xform.slot};
    group_q <= {group_q[STAGES-1:1], xform.group};
    keep_q <= {keep_q[STAGES-1:1], 4'b0};
    point_sc_q <= {point_sc_q[STAGES-1:1], 48'b0};
    keep_end_q[1] <= xform.keep_end;
    for (int s = 2; s <= STAGES; s++) begin
      keep_end_q[s] <= keep_end_q[s-1];
    end
    for (int j = 0; j < FS_BANKS; j++) begin
      sc_ext_t point_sc;
      point_sc = beat_sc + sc_ext_t'(j);
      keep_q[1][j] <= (point_sc >= sc_ext_t'(xform.keep_first)) && (point_sc < sc_ext_t'(xform.keep_end));
      point_sc_q[1][j] <= sc_t'(point_sc);
      phase1_q[j] <= beat_phase + phase_t'(32'(xform.phase_step) * j);
    end
    for (int e = 0; e < FS_ENGINES; e++) begin
      raw_q[1][e] <= engine_beat[e].x;
      drop_q[1][e] <= 8'sd14 + 8'(xform.shift) - 8'(idft_exp_q[xform.job][xform.half ? e + FS_ENGINES : e])
          - 8'(engine_beat[e].exp);
    end
    recip_q[1] <= xform.recip;
    for (int s = 2; s <= 6; s++) begin
      raw_q[s] <= raw_q[s-1];
    end
    for (int s = 2; s <= 7; s++) begin
      drop_q[s] <= drop_q[s-1];
    end
    for (int s = 2; s <= 5; s++) begin
      recip_q[s] <= recip_q[s-1];
    end
  end

  // Stage 2: find the table index
  always_ff @(posedge clk) begin
    for (int j = 0; j < FS_BANKS; j++) begin
      logic [9:0] index;
      index = 10'((phase1_q[j] + 16'sd32) >>> 6);
      quad2_q[j] <= index[9:8];
      rem2_q[j]  <= index[7:0];
    end
  end

  // Stage 3: look up the quarter-wave table
  for (genvar j = 0; j < FS_BANKS; j++) begin : g_sine
    tce_eq_sine u_sine_near (
        .index(9'(rem2_q[j])),
        .value(sin_near[j])
    );

    tce_eq_sine u_sine_far (
        .index(9'd256 - 9'(rem2_q[j])),
        .value(sin_far[j])
    );
  end

  always_ff @(posedge clk) begin
    sin_near3_q <= sin_near;
    sin_far3_q  <= sin_far;
    quad3_q     <= quad2_q;
  end

  // Stage 4: fold the quadrant into cos and sin
  always_ff @(posedge clk) begin
    for (int j = 0; j < FS_BANKS; j++) begin
      unique case (quad3_q[j])
        2'd0: begin
          trig4_q[j][0] <= sin_far3_q[j];
          trig4_q[j][1] <= sin_near3_q[j];
        end
        2'd1: begin
          trig4_q[j][0] <= -sin_near3_q[j];
          trig4_q[j][1] <= sin_far3_q[j];
        end
        2'd2: begin
          trig4_q[j][0] <= -sin_far3_q[j];
          trig4_q[j][1] <= -sin_near3_q[j];
        end
        default: begin
          trig4_q[j][0] <= sin_near3_q[j];
          trig4_q[j][1] <= -sin_far3_q[j];
        end
      endcase
    end
  end

  // Stage 5: fold the reciprocal of the IDFT size into cos and sin
  always_ff @(posedge clk) begin
    for (int j = 0; j < FS_BANKS; j++) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [32:0] product;
        product = 33'($signed(trig4_q[j][part])) * $signed(33'({1'b0, recip_q[4]}));
        trig5_q[j][part] <= 16'((product + 33'sd32768) >>> 16);
      end
    end
  end

  // Stage 6: rotation products, one module a lane so that synthesis maps it once
  for (genvar e = 0; e < FS_ENGINES; e++) begin : g_rotate_engine
    for (genvar j = 0; j < FS_BANKS; j++) begin : g_rotate_bank
      tce_fsmooth_rotate u_rotate (
          .clk       (clk),
          .value     (raw_q[5][e][j]),
          .trig      (trig5_q[j]),
          .rotated_re(rotated6_re[e][j]),
          .rotated_im(rotated6_im[e][j])
      );
    end
  end

  // Stage 7: sum, round and saturate
  always_ff @(posedge clk) begin
    logic any_sat;
    any_sat = 1'b0;
    for (int e = 0; e < FS_ENGINES; e++) begin
      for (int j = 0; j < FS_BANKS; j++) begin
        logic [1:0] sat;
        rotated7_q[e][j].re <= round_rotation(rotated6_re[e][j], drop_q[6][e], sat[0]);
        rotated7_q[e][j].im <= round_rotation(rotated6_im[e][j], drop_q[6][e], sat[1]);
        any_sat = any_sat || ((sat != '0) && keep_q[6][j]);
      end
    end
    sat7_q <= any_sat && valid_q[6];
  end

  // Round off drop bits of a rotation sum (add 2^(drop-1), then shift right
  // arithmetically), or shift left for a negative drop, and saturate
  function automatic logic signed [15:0] round_rotation(rot_t value, logic signed [7:0] drop,
                                                        output logic saturated);
    logic signed [ROT_W+1:0] wide;
    wide      = (ROT_W + 2)'(value);
    saturated = 1'b0;
    if (drop > 8'sd0) begin
      if (drop > 8'sd34) begin
        wide = '0;
      end else begin
        wide = (wide + ((ROT_W + 2)'(1) <<< (drop - 8'sd1))) >>> drop;
      end
    end else if (drop < 8'sd0) begin
      if (drop < -8'sd16) begin
        wide = (wide == '0) ? '0 : ((wide < 0) ? -(ROT_W + 2)'(65536) : (ROT_W + 2)'(65536));
      end else begin
        wide = wide <<< (-drop);
      end
    end
    if (wide > (ROT_W + 2)'(32767)) begin
      saturated = 1'b1;
      return 16'sd32767;
    end else if (wide < -(ROT_W + 2)'(32768)) begin
      saturated = 1'b1;
      return -16'sd32768;
    end
    return 16'(wide);
  endfunction

  // Write the kept points, one bank for each subcarrier modulo four
  always_comb begin
    out_wr_en   = '0;
    out_wr_addr = '0;
    out_wr_data = '0;
    for (int j = 0; j < FS_BANKS; j++) begin
      logic [2:0] bank;
      bank = {half_q[STAGES], point_sc_q[STAGES][j][1:0]};
      out_wr_en[bank] = valid_q[STAGES] && keep_q[STAGES][j];
      out_wr_addr[bank] = {slot_q[STAGES], 10'(point_sc_q[STAGES][j] >> 2)};
      for (int e = 0; e < FS_ENGINES; e++) begin
        out_wr_data[bank][e] = rotated7_q[e][j];
      end
    end
  end

  // Report the job once its last point is written
  assign done_valid = valid_q[STAGES] && done_q[STAGES];
  assign done.group = group_q[STAGES];
  assign done.keep_end = keep_end_q[STAGES];
  assign sat_event = sat7_q && valid_q[STAGES];
  assign busy = (valid_q != '0);

  // Check invariants
`ifndef SYNTHESIS
  live_result_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_pop && current |-> head_tag.forward == xform.forward && head_tag.half == xform.half
      && head_tag.group == xform.group);

  engines_in_step_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      all_valid |-> engine_beat[1].tag == engine_beat[0].tag
      && engine_beat[2].tag == engine_beat[0].tag && engine_beat[3].tag == engine_beat[0].tag
      && engine_beat[1].last == engine_beat[0].last);

  // The descriptor queue is flushed in the abort cycle itself
  descriptor_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      all_valid && current && !pass_abort |-> xform_valid);

  descriptor_match_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      all_valid && current && xform_valid |-> head_tag.forward == xform.forward
      && head_tag.half == xform.half);

  beat_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_pop && current |-> (beat_q < xform.beats)
      && (engine_beat[0].last == (beat_q == xform.beats - 10'd1)));

  supported_size_a :
  assert property (@(posedge clk) disable iff (!rst_n) all_valid |-> !engine_beat[0].unsupported);
`endif

endmodule
