// Solver pivot and reciprocal pipeline
module tce_solve_pivot
  import tce_pkg::*;
#(
    parameter tce_cfg_t CFG   = TCE_CFG,
    parameter type      tag_t = logic   [2:0]
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  tag_t                      in_tag,
    input  cplx16_t     [MAX_ANT-1:0] in_h,
    input  logic                      in_mmse,
    input  bfp_exp_t                  in_h_exp,
    input  mant_t                     in_noise_mant,
    input  bfp_exp_t                  in_noise_exp,
    output logic                      out_valid,
    output tag_t                      out_tag,
    output logic        [       18:0] out_recip,
    output logic signed [       11:0] out_layer_exp,
    output logic signed [       11:0] out_want_exp,
    output logic                      out_has_weight,
    output mant_t                     out_nv_mant,
    output bfp_exp_t                  out_nv_exp,
    output logic                      out_fallback,
    output logic                      out_limited
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned DEPTH = 20;
  localparam int unsigned NEWTON_STAGES = 10;
  localparam int unsigned RECIP_W = 19;
  localparam int unsigned WEXP_W = 12;
  localparam int unsigned PIVOT_W = 56;
  localparam int unsigned PIVOT_FRAC = 16;
  localparam int unsigned ENERGY_W = 35;
  localparam int unsigned NEWTON_W = 38;
  localparam int signed PIVOT_MIN_LOG2 = -40;
  localparam int unsigned RETRY_LOAD_LOG2 = 3;
  localparam int unsigned NOISE_K_W = 10;
  localparam int unsigned NUM_MAG = 2 * MAX_ANT;
  localparam int unsigned NUM_PART = NUM_MAG / 4;
  localparam logic [PIVOT_W-1:0] PIVOT_MAX = '1;
  localparam logic [RECIP_W-1:0] RECIP_ONE = RECIP_W'(1 << 17);

  typedef logic signed [EXP_W-1:0] exp7_t;

  typedef struct packed {
    tag_t        tag;
    logic        mmse;
    bfp_exp_t    h_exp;
    mant_t       noise_mant;
    bfp_exp_t    noise_exp;
    logic [15:0] hmax;
  } stage_tag_t;

  function automatic logic [6:0] bitlen64(input logic [63:0] value);
    logic [6:0] len;
    len = '0;
    for (int i = 0; i < 64; i++) begin
      if (value[i]) len = 7'(i + 1);
    end
    return len;
  endfunction

  // Seed table of the reciprocal, SEED[i] = 2^24 / (129 + 2i) rounded half up
  typedef logic [RECIP_W-1:0] seed_table_t[64];

  function automatic seed_table_t make_seed_table();
    seed_table_t table_value;
    for (int i = 0; i < 64; i++) begin
      table_value[i] = RECIP_W'(((1 << 25) + 129 + 2 * i) / (2 * (129 + 2 * i)));
    end
    return table_value;
  endfunction

  localparam seed_table_t SEED = make_seed_table();

  // Register the selected row
  logic                   row_valid_q;
  tag_t                   row_tag_q;
  cplx16_t  [MAX_ANT-1:0] row_h_q;
  logic                   row_mmse_q;
  bfp_exp_t               row_h_exp_q;
  mant_t                  row_noise_mant_q;
  bfp_exp_t               row_noise_exp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    row_tag_q        <= in_tag;
    row_h_q          <= in_h;
    row_mmse_q       <= in_mmse;
    row_h_exp_q      <= in_h_exp;
    row_noise_mant_q <= in_noise_mant;
    row_noise_exp_q  <= in_noise_exp;
  end

  logic       [  DEPTH-1:0]       valid_q;
  stage_tag_t                     tag_q   [DEPTH];

  // Take the component magnitudes
  logic       [NUM_MAG-1:0][15:0] mag;

  always_comb begin
    for (int a = 0; a < MAX_ANT; a++) begin
      if (a < NUM_ANT) begin
        mag[2*a]   = row_h_q[a].re[15] ? 16'(-row_h_q[a].re) : 16'(row_h_q[a].re);
        mag[2*a+1] = row_h_q[a].im[15] ? 16'(-row_h_q[a].im) : 16'(row_h_q[a].im);
      end else begin
        mag[2*a]   = '0;
        mag[2*a+1] = '0;
      end
    end
  end

  // Reduce groups of four
  logic [NUM_PART-1:0][15:0] hmax_part_q;

  always_ff @(posedge clk) begin
    for (int j = 0; j < NUM_PART; j++) begin
      logic [15:0] low;
      logic [15:0] high;
      low  = (mag[4*j+1] > mag[4*j]) ? mag[4*j+1] : mag[4*j];
      high = (mag[4*j+3] > mag[4*j+2]) ? mag[4*j+3] : mag[4*j+2];
      hmax_part_q[j] <= (high > low) ? high : low;
    end
  end

  // Reduce the groups
  logic [15:0] hmax;

  always_comb begin
    logic [NUM_PART-1:0][15:0] tree;
    tree = hmax_part_q;
    for (int step = 1; step < NUM_PART; step = 2 * step) begin
      for (int j = 0; j + step < NUM_PART; j = j + 2 * step) begin
        if (tree[j+step] > tree[j]) tree[j] = tree[j+step];
      end
    end
    hmax = tree[0];
  end

  // Tag pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DEPTH-2:0], row_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    tag_q[0].tag        <= row_tag_q;
    tag_q[0].mmse       <= row_mmse_q;
    tag_q[0].h_exp      <= row_h_exp_q;
    tag_q[0].noise_mant <= row_noise_mant_q;
    tag_q[0].noise_exp  <= row_noise_exp_q;
    tag_q[0].hmax       <= '0;
    for (int s = 1; s < DEPTH; s++) begin
      tag_q[s] <= tag_q[s-1];
    end

    // Load the maximum one stage late, because its tree spans two cycles.
    tag_q[1].hmax <= hmax;
  end

  // Square every component
  logic [2*MAX_ANT-1:0][31:0] sq_q;

  always_ff @(posedge clk) begin
    for (int a = 0; a < MAX_ANT; a++) begin
      if (a < NUM_ANT) begin
        sq_q[2*a]   <= 32'($signed(row_h_q[a].re) * $signed(row_h_q[a].re));
        sq_q[2*a+1] <= 32'($signed(row_h_q[a].im) * $signed(row_h_q[a].im));
      end else begin
        sq_q[2*a]   <= '0;
        sq_q[2*a+1] <= '0;
      end
    end
  end

  // Add the squares in groups of four
  logic [3:0][ENERGY_W-1:0] part_q;

  always_ff @(posedge clk) begin
    for (int j = 0; j < 4; j++) begin
      part_q[j] <= ENERGY_W'(sq_q[4*j]) + ENERGY_W'(sq_q[4*j+1])
                 + ENERGY_W'(sq_q[4*j+2]) + ENERGY_W'(sq_q[4*j+3]);
    end
  end

  // Express the noise in units of the squared mantissa
  logic signed [NOISE_K_W-1:0] noise_k_q;

  logic        [  PIVOT_W-1:0] noise_shift_q;
  logic                        noise_lim_q;

  always_ff @(posedge clk) begin
    noise_k_q <= NOISE_K_W'(int'(row_noise_exp_q) - 2 * int'(row_h_exp_q) + int'(PIVOT_FRAC));
  end

  always_ff @(posedge clk) begin
    int signed k;
    logic [79:0] wide;
    k = int'(noise_k_q);
    if (k > int'(PIVOT_W)) begin
      wide = (tag_q[0].noise_mant != '0) ? {80{1'b1}} : '0;
    end else if (k >= 0) begin
      wide = 80'(tag_q[0].noise_mant) << k;
    end else if (k < -17) begin
      wide = '0;
    end else begin
      wide = (80'(tag_q[0].noise_mant) + (80'd1 << (-k - 1))) >> (-k);
    end
    noise_lim_q   <= wide > 80'(PIVOT_MAX);
    noise_shift_q <= (wide > 80'(PIVOT_MAX)) ? PIVOT_MAX : PIVOT_W'(wide);
  end

  // Finish the energy and form both loads
  logic [ENERGY_W-1:0] energy_q;
  logic [ PIVOT_W+4:0] load0_q;
  logic [ PIVOT_W+4:0] load1_q;
  logic                noise_lim2_q;

  always_ff @(posedge clk) begin
    energy_q <= part_q[0] + part_q[1] + part_q[2] + part_q[3];
    load0_q <= tag_q[1].mmse ? (PIVOT_W + 5)'(noise_shift_q) : '0;
    load1_q      <= ((PIVOT_W + 5)'(noise_shift_q) << RETRY_LOAD_LOG2)
                  + (tag_q[1].mmse ? (PIVOT_W + 5)'(noise_shift_q) : '0);
    noise_lim2_q <= noise_lim_q;
  end

  // Add the loads to the energy
  logic [PIVOT_W-1:0] pivot0_q;
  logic [PIVOT_W-1:0] pivot1_q;
  logic               pivot0_lim_q;
  logic               pivot1_lim_q;

  always_ff @(posedge clk) begin
    logic [PIVOT_W+5:0] sum0;
    logic [PIVOT_W+5:0] sum1;
    sum0 = ((PIVOT_W + 6)'(energy_q) << PIVOT_FRAC) + (PIVOT_W + 6)'(load0_q);
    sum1 = ((PIVOT_W + 6)'(energy_q) << PIVOT_FRAC) + (PIVOT_W + 6)'(load1_q);
    pivot0_lim_q <= (sum0 > (PIVOT_W + 6)'(PIVOT_MAX)) || (noise_lim2_q && tag_q[2].mmse);
    pivot1_lim_q <= (sum1 > (PIVOT_W + 6)'(PIVOT_MAX)) || noise_lim2_q;
    pivot0_q     <= (sum0 > (PIVOT_W + 6)'(PIVOT_MAX)) ? PIVOT_MAX : PIVOT_W'(sum0);
    pivot1_q     <= (sum1 > (PIVOT_W + 6)'(PIVOT_MAX)) ? PIVOT_MAX : PIVOT_W'(sum1);
  end

  // Test the pivots and keep the first that passes
  logic [PIVOT_W-1:0] pivot_q;
  logic [        5:0] pivot_msb_q;
  logic               fallback4_q;
  logic               pivot_lim_q;

  always_ff @(posedge clk) begin
    logic      [6:0] len0;
    logic      [6:0] len1;
    logic            pass0;
    logic            pass1;
    int signed       twice_exp;
    len0 = bitlen64(64'(pivot0_q));
    len1 = bitlen64(64'(pivot1_q));
    twice_exp = 2 * int'(tag_q[3].h_exp) - int'(PIVOT_FRAC);
    pass0 = (len0 != '0) && (int'(len0) - 1 + twice_exp >= PIVOT_MIN_LOG2);
    pass1 = (len1 != '0) && (int'(len1) - 1 + twice_exp >= PIVOT_MIN_LOG2);
    fallback4_q <= !pass0 && !pass1;
    if (pass0) begin
      pivot_q     <= pivot0_q;
      pivot_msb_q <= 6'(len0 - 7'd1);
      pivot_lim_q <= pivot0_lim_q;
    end else begin
      pivot_q     <= pivot1_q;
      pivot_msb_q <= 6'(len1 - 7'd1);
      pivot_lim_q <= pivot1_lim_q && pass1;
    end
  end

  // Add the rounding bit of the pivot
  logic [PIVOT_W:0] pivot_round_q;
  logic [      5:0] round_msb_q;
  logic             fallback5_q;
  logic             pivot_lim5_q;

  always_ff @(posedge clk) begin
    if (pivot_msb_q > 6'd17) begin
      pivot_round_q <= (PIVOT_W + 1)'(pivot_q) + ((PIVOT_W + 1)'(1) << (pivot_msb_q - 6'd18));
    end else begin
      pivot_round_q <= (PIVOT_W + 1)'(pivot_q);
    end
    round_msb_q  <= pivot_msb_q;
    fallback5_q  <= fallback4_q;
    pivot_lim5_q <= pivot_lim_q && !fallback4_q;
  end

  // Normalize the pivot to Q1.17
  logic [RECIP_W-1:0] norm_q;
  logic [        6:0] norm_msb_q;
  logic               fallback6_q;
  logic               pivot_lim6_q;

  // The bits above 18 are zero once the pivot is normalized.
  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk) begin
    logic [PIVOT_W:0] rounded;
    if (round_msb_q > 6'd17) begin
      rounded = pivot_round_q >> (round_msb_q - 6'd17);
    end else begin
      rounded = pivot_round_q << (6'd17 - round_msb_q);
    end
    if (rounded[18]) begin
      norm_q     <= RECIP_ONE;
      norm_msb_q <= 7'(round_msb_q) + 7'd1;
    end else begin
      norm_q     <= rounded[RECIP_W-1:0];
      norm_msb_q <= 7'(round_msb_q);
    end
    fallback6_q  <= fallback5_q;
    pivot_lim6_q <= pivot_lim5_q;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Two Newton steps, Y = Y (2 - M Y)
  logic [      RECIP_W-1:0] nt_norm_q     [NEWTON_STAGES];
  logic [              6:0] nt_msb_q      [NEWTON_STAGES];
  logic [NEWTON_STAGES-1:0] nt_fallback_q;
  logic [NEWTON_STAGES-1:0] nt_lim_q;
  logic [      RECIP_W-1:0] nt_y_q        [NEWTON_STAGES];
  logic [     NEWTON_W-1:0] nt_prod_q     [NEWTON_STAGES];

  always_ff @(posedge clk) begin
    nt_norm_q[0]     <= norm_q;
    nt_msb_q[0]      <= norm_msb_q;
    nt_fallback_q[0] <= fallback6_q;
    nt_lim_q[0]      <= pivot_lim6_q;
    nt_y_q[0]        <= SEED[norm_q[16:11]];
    nt_prod_q[0]     <= '0;
    for (int s = 1; s < NEWTON_STAGES; s++) begin
      nt_norm_q[s]     <= nt_norm_q[s-1];
      nt_msb_q[s]      <= nt_msb_q[s-1];
      nt_fallback_q[s] <= nt_fallback_q[s-1];
      nt_lim_q[s]      <= nt_lim_q[s-1];
      nt_y_q[s]        <= nt_y_q[s-1];
      nt_prod_q[s]     <= '0;
    end

    // Step one
    nt_prod_q[1] <= NEWTON_W'(nt_norm_q[0]) * NEWTON_W'(nt_y_q[0]);
    nt_prod_q[2] <= NEWTON_W'(1 << 18) - ((nt_prod_q[1] + NEWTON_W'(1 << 16)) >> 17);
    nt_prod_q[3] <= NEWTON_W'(nt_y_q[2]) * NEWTON_W'(nt_prod_q[2][RECIP_W-1:0]);
    nt_y_q[4]    <= RECIP_W'((nt_prod_q[3] + NEWTON_W'(1 << 16)) >> 17);

    // Step two
    nt_prod_q[5] <= NEWTON_W'(nt_norm_q[4]) * NEWTON_W'(nt_y_q[4]);
    nt_prod_q[6] <= NEWTON_W'(1 << 18) - ((nt_prod_q[5] + NEWTON_W'(1 << 16)) >> 17);
    nt_prod_q[7] <= NEWTON_W'(nt_y_q[6]) * NEWTON_W'(nt_prod_q[6][RECIP_W-1:0]);
    nt_y_q[8]    <= RECIP_W'((nt_prod_q[7] + NEWTON_W'(1 << 16)) >> 17);

    // A fallback pivot is exactly one
    nt_y_q[9]    <= nt_fallback_q[8] ? RECIP_ONE : nt_y_q[8];
  end

  // Noise and largest weight products
  logic        [       35:0] nv_prod_q;
  logic        [       35:0] hmax_prod_q;
  logic signed [ WEXP_W-1:0] layer_exp_q;
  logic                      fallback17_q;
  logic        [RECIP_W-1:0] recip17_q;
  logic                      lim17_q;

  always_ff @(posedge clk) begin
    int signed msb;
    if (nt_fallback_q[9]) begin
      msb = PIVOT_MIN_LOG2 - 2 * int'(tag_q[16].h_exp) + int'(PIVOT_FRAC);
    end else begin
      msb = int'(nt_msb_q[9]);
    end
    nv_prod_q    <= 36'(tag_q[16].noise_mant) * 36'(nt_y_q[9]);
    hmax_prod_q  <= 36'(tag_q[16].hmax) * 36'(nt_y_q[9]);
    layer_exp_q  <= WEXP_W'(-int'(tag_q[16].h_exp) - 17 - msb + int'(PIVOT_FRAC));
    fallback17_q <= nt_fallback_q[9];
    recip17_q    <= nt_y_q[9];
    lim17_q      <= nt_lim_q[9];
  end

  // Find the leading ones and the exponent base
  logic        [       35:0] nv_prod18_q;
  logic signed [        6:0] nv_shift18_q;
  logic signed [       15:0] nv_base18_q;
  logic signed [ WEXP_W-1:0] layer_exp18_q;
  logic signed [ WEXP_W-1:0] want_exp18_q;
  logic                      fallback18_q;
  logic        [RECIP_W-1:0] recip18_q;
  logic                      lim18_q;

  always_ff @(posedge clk) begin
    nv_prod18_q   <= nv_prod_q;
    nv_shift18_q  <= 7'(int'(bitlen64(64'(nv_prod_q))) - 16);
    nv_base18_q   <= 16'(int'(tag_q[17].noise_exp) + int'(layer_exp_q) - int'(tag_q[17].h_exp));
    layer_exp18_q <= layer_exp_q;
    want_exp18_q  <= WEXP_W'(int'(layer_exp_q) + int'(bitlen64(64'(hmax_prod_q))) - 14);
    fallback18_q  <= fallback17_q;
    recip18_q     <= recip17_q;
    lim18_q       <= lim17_q;
  end

  // Normalize the noise variance
  // The bits above 16 of the mantissa are zero after normalization.
  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk) begin
    int signed shift;
    logic [36:0] mant;
    int signed nv_e;
    shift = int'(nv_shift18_q);
    if (shift > 0) begin
      mant = (37'(nv_prod18_q) + (37'd1 << (shift - 1))) >> shift;
    end else begin
      mant = 37'(nv_prod18_q) << (-shift);
    end
    if (mant[16]) begin
      mant  = 37'd1 << 15;
      shift = shift + 1;
    end
    nv_e = int'(nv_base18_q) + shift;
    out_limited <= lim18_q;
    if (fallback18_q) begin
      out_nv_mant <= '1;
      out_nv_exp  <= exp7_t'(63);
    end else if (nv_prod18_q == '0) begin
      out_nv_mant <= '0;
      out_nv_exp  <= '0;
    end else if (nv_e > 63) begin
      out_nv_mant <= '1;
      out_nv_exp  <= exp7_t'(63);
      out_limited <= 1'b1;
    end else if (nv_e < -64) begin
      out_nv_mant <= '0;
      out_nv_exp  <= '0;
    end else begin
      out_nv_mant <= mant[MANT_W-1:0];
      out_nv_exp  <= exp7_t'(nv_e);
    end
    out_recip      <= recip18_q;
    out_layer_exp  <= layer_exp18_q;
    out_want_exp   <= want_exp18_q;
    out_has_weight <= tag_q[18].hmax != '0;
    out_fallback   <= fallback18_q;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_valid = valid_q[DEPTH-1];
  assign out_tag   = tag_q[DEPTH-1].tag;

`ifndef SYNTHESIS
  // Assertions
  newton_near_one_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q[9] && !nt_fallback_q[2]
    |-> nt_prod_q[2] > NEWTON_W'(1 << 16) && nt_prod_q[2] < NEWTON_W'(3 << 16));

  normalized_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q[6] && !fallback6_q |-> norm_q[17] && !norm_q[18]);
`endif

endmodule
