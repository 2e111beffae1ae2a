// Equalizer time interpolation
module tce_eq_interp
  import tce_pkg::*;
  import tce_eq_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      job_valid,
    output logic      job_ready,
    input  prep_job_t job,
    output logic      rd_valid,
    input  logic      rd_ready,
    output ctx_t      rd_ctx,
    output pidx_t     rd_pidx,
    output seg_t      rd_seg,
    input  wt_word_t  rd_data,
    output logic      done_valid,
    output slot_idx_t done_slot,
    output wmat_t     done_w,
    output seg_wt_t   done_info
);

  localparam int unsigned MAX_SHIFT = 17;
  localparam int unsigned SHIFT_W = 8;
  localparam int unsigned DIFF_W = MANT_W + 1;
  localparam int unsigned PROD_W = DIFF_W + 17;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ0,
    ST_READ1,
    ST_CAPTURE1,
    ST_ALIGN,
    ST_MULTIPLY,
    ST_SUM,
    ST_CODE
  } state_e;

  typedef logic signed [MANT_W-1:0] smant_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  state_e                                       state_q;
  prep_job_t                                    job_q;
  logic                                         capture0_q;
  wt_word_t                                     rec0_q;
  // The phase steps are taken from the first record alone
  /* verilator lint_off UNUSEDSIGNAL */
  wt_word_t                                     rec1_q;
  /* verilator lint_on UNUSEDSIGNAL */
  bfp_exp_t                                     w_exp_q;
  bfp_exp_t  [MAX_LAYERS-1:0]                   nv_exp_q;
  smant_t    [MAX_LAYERS-1:0][MAX_ANT-1:0][1:0] w0_q;
  smant_t    [MAX_LAYERS-1:0][MAX_ANT-1:0][1:0] w1_q;
  mant_t     [MAX_LAYERS-1:0]                   nv0_q;
  mant_t     [MAX_LAYERS-1:0]                   nv1_q;
  prod_t     [MAX_LAYERS-1:0][MAX_ANT-1:0][1:0] w_prod_q;
  prod_t     [MAX_LAYERS-1:0]                   nv_prod_q;
  wmat_t                                        w_q;
  mant_t     [MAX_LAYERS-1:0]                   nv_q;
  code_t     [MAX_LAYERS-1:0]                   code;

  // Align a signed mantissa by a rounded right shift
  function automatic smant_t align_signed(smant_t value, logic [SHIFT_W-1:0] shift);
    logic signed [MANT_W+1:0] biased;
    int unsigned              amount;
    amount = (32'(shift) > MAX_SHIFT) ? MAX_SHIFT : 32'(shift);
    if (amount == 0) begin
      return value;
    end
    biased = (MANT_W + 2)'(value) + ((MANT_W + 2)'(1) <<< (amount - 1));
    biased = biased >>> amount;
    return biased[MANT_W-1:0];
  endfunction

  // Align an unsigned mantissa by a rounded right shift
  function automatic mant_t align_unsigned(mant_t value, logic [SHIFT_W-1:0] shift);
    logic        [MANT_W+1:0] biased;
    int unsigned              amount;
    amount = (32'(shift) > MAX_SHIFT) ? MAX_SHIFT : 32'(shift);
    if (amount == 0) begin
      return value;
    end
    biased = (MANT_W + 2)'(value) + ((MANT_W + 2)'(1) << (amount - 1));
    biased = biased >> amount;
    return biased[MANT_W-1:0];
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

  assign job_ready = (state_q == ST_IDLE);
  assign rd_valid  = (state_q == ST_READ0) || (state_q == ST_READ1);
  assign rd_ctx    = job_q.ctx;
  assign rd_pidx   = (state_q == ST_READ0) ? job_q.pidx0 : job_q.pidx1;
  assign rd_seg    = job_q.seg;

  // Sequence one segment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= ST_IDLE;
      job_q      <= '0;
      capture0_q <= 1'b0;
    end else begin
      capture0_q <= 1'b0;
      unique case (state_q)
        ST_IDLE: begin
          if (job_valid) begin
            job_q   <= job;
            state_q <= ST_READ0;
          end
        end
        ST_READ0: begin
          if (rd_ready) begin
            capture0_q <= 1'b1;
            state_q    <= ST_READ1;
          end
        end
        ST_READ1: begin
          if (rd_ready) begin
            state_q <= ST_CAPTURE1;
          end
        end
        ST_CAPTURE1: state_q <= ST_ALIGN;
        ST_ALIGN:    state_q <= ST_MULTIPLY;
        ST_MULTIPLY: state_q <= ST_SUM;
        ST_SUM:      state_q <= ST_CODE;
        ST_CODE:     state_q <= ST_IDLE;
        default:     state_q <= ST_IDLE;
      endcase
    end
  end

  // Capture the two records
  always_ff @(posedge clk) begin
    if (capture0_q) begin
      rec0_q <= rd_data;
    end
    if (state_q == ST_CAPTURE1) begin
      rec1_q <= rd_data;
    end
  end

  // Align both records to the larger exponent
  always_ff @(posedge clk) begin
    if (state_q == ST_ALIGN) begin
      w_exp_q <= exp_max(rec0_q.w_exp, rec1_q.w_exp);
      for (int l = 0; l < MAX_LAYERS; l++) begin
        for (int a = 0; a < MAX_ANT; a++) begin
          w0_q[l][a][0] <= align_signed(
              rec0_q.w[l][a].re, exp_gap(exp_max(rec0_q.w_exp, rec1_q.w_exp), rec0_q.w_exp)
          );
          w0_q[l][a][1] <= align_signed(
              rec0_q.w[l][a].im, exp_gap(exp_max(rec0_q.w_exp, rec1_q.w_exp), rec0_q.w_exp)
          );
          w1_q[l][a][0] <= align_signed(
              rec1_q.w[l][a].re, exp_gap(exp_max(rec0_q.w_exp, rec1_q.w_exp), rec1_q.w_exp)
          );
          w1_q[l][a][1] <= align_signed(
              rec1_q.w[l][a].im, exp_gap(exp_max(rec0_q.w_exp, rec1_q.w_exp), rec1_q.w_exp)
          );
        end
        nv_exp_q[l] <= exp_max(rec0_q.nv_exp[l], rec1_q.nv_exp[l]);
        nv0_q[l] <= align_unsigned(
            rec0_q.nv_mant[l],
            exp_gap(
                exp_max(rec0_q.nv_exp[l], rec1_q.nv_exp[l]), rec0_q.nv_exp[l])
        );
        nv1_q[l] <= align_unsigned(
            rec1_q.nv_mant[l],
            exp_gap(
                exp_max(rec0_q.nv_exp[l], rec1_q.nv_exp[l]), rec1_q.nv_exp[l])
        );
      end
    end
  end

  // Scale the differences
  always_ff @(posedge clk) begin
    if (state_q == ST_MULTIPLY) begin
      for (int l = 0; l < MAX_LAYERS; l++) begin
        for (int a = 0; a < MAX_ANT; a++) begin
          for (int part = 0; part < 2; part++) begin
            w_prod_q[l][a][part] <=
                scale_diff(DIFF_W'(w1_q[l][a][part]) - DIFF_W'(w0_q[l][a][part]), job_q.alpha);
          end
        end
        nv_prod_q[l] <= scale_diff(
            $signed({1'b0, nv1_q[l]}) - $signed({1'b0, nv0_q[l]}), job_q.alpha
        );
      end
    end
  end

  // Add the rounded steps
  always_ff @(posedge clk) begin
    if (state_q == ST_SUM) begin
      for (int l = 0; l < MAX_LAYERS; l++) begin
        for (int a = 0; a < MAX_ANT; a++) begin
          w_q[l][a].re <= w0_q[l][a][0] + MANT_W'(round_fraction(w_prod_q[l][a][0]));
          w_q[l][a].im <= w0_q[l][a][1] + MANT_W'(round_fraction(w_prod_q[l][a][1]));
        end
        nv_q[l] <= nv0_q[l] + MANT_W'(round_fraction(nv_prod_q[l]));
      end
    end
  end

  // Code the noise variances
  always_comb begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      code[l] = noise_code(nv_q[l], nv_exp_q[l]);
    end
  end

  assign done_valid              = (state_q == ST_CODE);
  assign done_slot               = job_q.slot;
  assign done_w                  = w_q;
  assign done_info.w_exp         = w_exp_q;
  assign done_info.phase_step    = rec0_q.phase_step;
  assign done_info.code          = code;
  assign done_info.fallback      = rec0_q.fallback || rec1_q.fallback;
  assign done_info.layer_missing = rec0_q.layer_missing || rec1_q.layer_missing;

`ifndef SYNTHESIS
  // Assertions
  job_only_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && job_ready |=> (state_q == ST_READ0));

  alpha_below_one_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && job_ready && (job.pidx0 == job.pidx1) |-> (job.alpha == '0));
`endif

endmodule
