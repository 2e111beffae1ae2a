// Equalizer time interpolation
module tce_eq_interp
  import tce_pkg::*;
  import tce_eq_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     job_valid,
    output logic                     job_ready,
    input  prep_job_t                job,
    output logic                     rd_valid,
    input  logic                     rd_ready,
    output ctx_t                     rd_ctx,
    output pidx_t                    rd_pidx,
    output seg_t                     rd_seg,
    input  wt_word_t                 rd_data,
    output logic                     part_valid,
    output slot_idx_t                part_slot,
    output logic      [ LAYER_W-1:0] part_layer,
    output logic                     part_half,
    output cplx16_t   [HALF_ANT-1:0] part_w,
    output logic                     done_valid,
    output slot_idx_t                done_slot,
    output seg_wt_t                  done_info
);

  localparam int unsigned MAX_SHIFT = 17;
  localparam int unsigned SHIFT_W = 8;
  localparam int unsigned EXT_W = MANT_W + 1;
  localparam int unsigned DIFF_W = MANT_W + 1;
  localparam int unsigned PROD_W = DIFF_W + 17;
  localparam int unsigned MULTIPLIERS = 2 * HALF_ANT;
  localparam int unsigned WEIGHT_STEPS = MAX_LAYERS * MAX_ANT / HALF_ANT;
  localparam int unsigned NV_STEP = WEIGHT_STEPS;
  localparam int unsigned STEP_W = $clog2(WEIGHT_STEPS + 1);

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_SECOND,
    RD_WAIT,
    RD_CAPTURE
  } read_state_e;

  typedef logic signed [EXT_W-1:0] ext_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic [STEP_W-1:0] step_t;

  // Record reads
  read_state_e                                read_state_q;
  // The first record is read from the job before it is taken
  /* verilator lint_off UNUSEDSIGNAL */
  prep_job_t                                  job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       read0_q;
  logic                                       capture0_q;
  wt_word_t                                   rec0_q;
  // The phase steps are taken from the first record alone
  /* verilator lint_off UNUSEDSIGNAL */
  wt_word_t                                   rec1_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       start;

  // Step sequencer
  logic                                       run_q;
  step_t                                      step_q;
  slot_idx_t                                  run_slot_q;
  logic        [           15:0]              run_alpha_q;
  logic                                       read_room;
  logic        [    LAYER_W-1:0]              step_layer;
  logic                                       step_half;

  // Aligned operands of the current step
  bfp_exp_t    [ MAX_LAYERS-1:0]              w_exp_max;
  bfp_exp_t    [ MAX_LAYERS-1:0]              nv_exp_max;
  logic        [MULTIPLIERS-1:0]              lane_signed;
  mant_t       [MULTIPLIERS-1:0]              lane_m0;
  mant_t       [MULTIPLIERS-1:0]              lane_m1;
  logic        [MULTIPLIERS-1:0][SHIFT_W-1:0] lane_gap0;
  logic        [MULTIPLIERS-1:0][SHIFT_W-1:0] lane_gap1;

  // Pipeline registers
  logic                                       align_valid_q;
  step_t                                      align_step_q;
  slot_idx_t                                  align_slot_q;
  logic        [           15:0]              align_alpha_q;
  ext_t        [MULTIPLIERS-1:0]              align0_q;
  ext_t        [MULTIPLIERS-1:0]              align1_q;
  logic                                       scale_valid_q;
  step_t                                      scale_step_q;
  slot_idx_t                                  scale_slot_q;
  mant_t       [MULTIPLIERS-1:0]              base_q;
  prod_t       [MULTIPLIERS-1:0]              prod_q;
  mant_t       [MULTIPLIERS-1:0]              sum;
  logic                                       nv_valid_q;
  slot_idx_t                                  nv_slot_q;
  mant_t       [ MAX_LAYERS-1:0]              nv_q;
  seg_wt_t                                    info_q;
  bfp_exp_t    [ MAX_LAYERS-1:0]              info_nv_exp_q;

  // Align a mantissa by a rounded right shift, arithmetic when signed
  function automatic ext_t align(mant_t value, logic is_signed, logic [SHIFT_W-1:0] shift);
    logic signed [MANT_W+1:0] biased;
    int unsigned              amount;
    ext_t                     extended;
    extended = {is_signed && value[MANT_W-1], value};
    amount   = (32'(shift) > MAX_SHIFT) ? MAX_SHIFT : 32'(shift);
    if (amount == 0) begin
      return extended;
    end
    biased = (MANT_W + 2)'(extended) + ((MANT_W + 2)'(1) <<< (amount - 1));
    biased = biased >>> amount;
    return biased[EXT_W-1:0];
  endfunction

  // Scale a difference by the interpolation fraction
  function automatic prod_t scale_diff(logic signed [DIFF_W-1:0] diff, logic [15:0] alpha);
    logic signed [16:0] fraction;
    fraction = {1'b0, alpha};
    return PROD_W'(diff) * PROD_W'(fraction);
  endfunction

  // Drop the 16 fraction bits of a scaled difference
  function automatic logic signed [PROD_W-1:0] round_fraction(prod_t value);
    prod_t biased;
    biased = value + (PROD_W'(1) <<< 15);
    return biased >>> 16;
  endfunction

  // Exponent gap to the larger exponent
  function automatic logic [SHIFT_W-1:0] exp_gap(bfp_exp_t larger, bfp_exp_t value);
    logic signed [SHIFT_W-1:0] gap;
    gap = SHIFT_W'(larger) - SHIFT_W'(value);
    return gap;
  endfunction

  function automatic bfp_exp_t exp_max(bfp_exp_t a, bfp_exp_t b);
    return (a > b) ? a : b;
  endfunction

  // Code a noise variance as 128 + 8e + f3, limited to 0..254
  function automatic code_t noise_code(mant_t mant, bfp_exp_t exponent);
    int         lead;
    logic [2:0] fraction;
    int         value;
    if (mant == '0) begin
      return '0;
    end
    lead = 0;
    for (int b = 0; b < MANT_W; b++) begin
      if (mant[b]) begin
        lead = b;
      end
    end
    fraction = '0;
    for (int k = 1; k <= 3; k++) begin
      if (lead >= k) begin
        fraction[3-k] = mant[lead-k];
      end
    end
    value = 128 + 8 * (lead + int'(exponent)) + int'(fraction);
    if (value < 0) begin
      return '0;
    end
    if (value > 254) begin
      return code_t'(254);
    end
    return code_t'(value);
  endfunction

  // Read the next pair once the step two ahead of the last that needs the
  // first record is under way. The store answers two cycles after a read, so
  // the data then lands after that step has taken its operands.
  assign read_room = !run_q || (step_q >= step_t'(NV_STEP - 2));
  assign rd_valid  = ((read_state_q == RD_IDLE) && job_valid && read_room)
      || (read_state_q == RD_SECOND);
  assign job_ready = (read_state_q == RD_IDLE) && read_room && rd_ready;
  assign rd_ctx = (read_state_q == RD_IDLE) ? job.ctx : job_q.ctx;
  assign rd_pidx = (read_state_q == RD_IDLE) ? job.pidx0 : job_q.pidx1;
  assign rd_seg = (read_state_q == RD_IDLE) ? job.seg : job_q.seg;
  assign start = (read_state_q == RD_CAPTURE);

  // Sequence the reads of one segment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state_q <= RD_IDLE;
      job_q        <= '0;
      read0_q      <= 1'b0;
      capture0_q   <= 1'b0;
    end else begin
      read0_q    <= 1'b0;
      capture0_q <= read0_q;
      unique case (read_state_q)
        RD_IDLE: begin
          if (job_valid && job_ready) begin
            job_q        <= job;
            read0_q      <= 1'b1;
            read_state_q <= RD_SECOND;
          end
        end
        RD_SECOND: begin
          if (rd_ready) begin
            read_state_q <= RD_WAIT;
          end
        end
        RD_WAIT: read_state_q <= RD_CAPTURE;
        RD_CAPTURE: read_state_q <= RD_IDLE;
        default:    read_state_q <= RD_IDLE;
      endcase
    end
  end

  // Capture the two records
  always_ff @(posedge clk) begin
    if (capture0_q) begin
      rec0_q <= rd_data;
    end
    if (start) begin
      rec1_q <= rd_data;
    end
  end

  // Step through the weights four at a time, then the noise variances
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q       <= 1'b0;
      step_q      <= '0;
      run_slot_q  <= '0;
      run_alpha_q <= '0;
    end else begin
      if (start) begin
        run_q       <= 1'b1;
        step_q      <= '0;
        run_slot_q  <= job_q.slot;
        run_alpha_q <= job_q.alpha;
      end else if (run_q) begin
        step_q <= step_q + step_t'(1);
        if (step_q == step_t'(NV_STEP)) begin
          run_q <= 1'b0;
        end
      end
    end
  end

  // Select the operands of the step
  assign step_layer = LAYER_W'(step_q >> 1);
  assign step_half  = step_q[0];

  always_comb begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      w_exp_max[l]  = exp_max(rec0_q.w_exp[l], rec1_q.w_exp[l]);
      nv_exp_max[l] = exp_max(rec0_q.nv_exp[l], rec1_q.nv_exp[l]);
    end
    lane_signed = '1;
    lane_m0     = '0;
    lane_m1     = '0;
    lane_gap0   = '0;
    lane_gap1   = '0;
    if (step_q == step_t'(NV_STEP)) begin
      lane_signed = '0;
      for (int l = 0; l < MAX_LAYERS; l++) begin
        lane_m0[l]   = rec0_q.nv_mant[l];
        lane_m1[l]   = rec1_q.nv_mant[l];
        lane_gap0[l] = exp_gap(nv_exp_max[l], rec0_q.nv_exp[l]);
        lane_gap1[l] = exp_gap(nv_exp_max[l], rec1_q.nv_exp[l]);
      end
    end else begin
      for (int a = 0; a < HALF_ANT; a++) begin
        lane_m0[2*a]     = rec0_q.w[step_layer][HALF_ANT*int'(step_half)+a].re;
        lane_m0[2*a+1]   = rec0_q.w[step_layer][HALF_ANT*int'(step_half)+a].im;
        lane_m1[2*a]     = rec1_q.w[step_layer][HALF_ANT*int'(step_half)+a].re;
        lane_m1[2*a+1]   = rec1_q.w[step_layer][HALF_ANT*int'(step_half)+a].im;
        lane_gap0[2*a]   = exp_gap(w_exp_max[step_layer], rec0_q.w_exp[step_layer]);
        lane_gap0[2*a+1] = exp_gap(w_exp_max[step_layer], rec0_q.w_exp[step_layer]);
        lane_gap1[2*a]   = exp_gap(w_exp_max[step_layer], rec1_q.w_exp[step_layer]);
        lane_gap1[2*a+1] = exp_gap(w_exp_max[step_layer], rec1_q.w_exp[step_layer]);
      end
    end
  end

  // Align both records to the larger exponent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_valid_q <= 1'b0;
    end else begin
      align_valid_q <= run_q;
    end
  end

  always_ff @(posedge clk) begin
    if (run_q) begin
      align_step_q  <= step_q;
      align_slot_q  <= run_slot_q;
      align_alpha_q <= run_alpha_q;
      for (int i = 0; i < MULTIPLIERS; i++) begin
        align0_q[i] <= align(lane_m0[i], lane_signed[i], lane_gap0[i]);
        align1_q[i] <= align(lane_m1[i], lane_signed[i], lane_gap1[i]);
      end
    end
  end

  // Keep the segment fields beside the noise step
  always_ff @(posedge clk) begin
    if (run_q && (step_q == step_t'(NV_STEP))) begin
      info_q.w_exp         <= w_exp_max;
      info_q.phase_step    <= rec0_q.phase_step;
      info_q.code          <= '0;
      info_q.fallback      <= rec0_q.fallback || rec1_q.fallback;
      info_q.layer_missing <= rec0_q.layer_missing || rec1_q.layer_missing;
      info_nv_exp_q        <= nv_exp_max;
    end
  end

  // Scale the differences
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_q <= 1'b0;
    end else begin
      scale_valid_q <= align_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (align_valid_q) begin
      scale_step_q <= align_step_q;
      scale_slot_q <= align_slot_q;
      for (int i = 0; i < MULTIPLIERS; i++) begin
        base_q[i] <= align0_q[i][MANT_W-1:0];
        prod_q[i] <= scale_diff(DIFF_W'(align1_q[i]) - DIFF_W'(align0_q[i]), align_alpha_q);
      end
    end
  end

  // Add the rounded steps
  always_comb begin
    for (int i = 0; i < MULTIPLIERS; i++) begin
      sum[i] = base_q[i] + MANT_W'(round_fraction(prod_q[i]));
    end
  end

  assign part_valid = scale_valid_q && (scale_step_q != step_t'(NV_STEP));
  assign part_slot  = scale_slot_q;
  assign part_layer = LAYER_W'(scale_step_q >> 1);
  assign part_half  = scale_step_q[0];

  always_comb begin
    for (int a = 0; a < HALF_ANT; a++) begin
      part_w[a].re = sum[2*a];
      part_w[a].im = sum[2*a+1];
    end
  end

  // Hold the noise variances for their codes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nv_valid_q <= 1'b0;
    end else begin
      nv_valid_q <= scale_valid_q && (scale_step_q == step_t'(NV_STEP));
    end
  end

  always_ff @(posedge clk) begin
    if (scale_valid_q && (scale_step_q == step_t'(NV_STEP))) begin
      nv_slot_q <= scale_slot_q;
      for (int l = 0; l < MAX_LAYERS; l++) begin
        nv_q[l] <= sum[l];
      end
    end
  end

  // Code the noise variances
  always_comb begin
    done_info = info_q;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      done_info.code[l] = noise_code(nv_q[l], info_nv_exp_q[l]);
    end
  end

  assign done_valid = nv_valid_q;
  assign done_slot  = nv_slot_q;

`ifndef SYNTHESIS
  // Assertions
  job_only_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && job_ready |-> (read_state_q == RD_IDLE) && rd_valid);

  alpha_below_one_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && job_ready && (job.pidx0 == job.pidx1) |-> (job.alpha == '0));

  first_record_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    capture0_q |-> !run_q || (step_q == step_t'(NV_STEP)));

  second_record_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !run_q);

  step_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) run_q |-> (step_q <= step_t'(NV_STEP)));

  one_segment_in_noise_stages_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_q && (step_q == step_t'(NV_STEP)) |-> !(align_valid_q && (align_step_q == step_t'(NV_STEP))));
`endif

endmodule
