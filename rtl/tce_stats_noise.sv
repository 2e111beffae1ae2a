// Segment noise from the residual and spread terms
module tce_stats_noise
  import tce_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                            clk,
    input  logic                            terms_en,
    input  logic                            products_en,
    input  logic                            sum_en,
    input  logic                            norm_en,
    input  logic     [          47:0]       energy,
    input  logic     [           7:0]       dof,
    input  logic     [MAX_LAYERS-1:0][45:0] spread,
    input  logic     [MAX_LAYERS-1:0]       present,
    input  logic     [           1:0]       prb_count,
    output mant_t                           noise_mant,
    output bfp_exp_t                        noise_exp,
    output logic                            noise_sat
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned ANT_LOG2 = $clog2(NUM_ANT);
  localparam int unsigned Q_W = 47;
  localparam int unsigned NUM_TERMS = MAX_LAYERS + 1;
  localparam logic [22:0] RECIP_NINE = 23'd7456540;

  // Reciprocal table, RECIP[n] = 2^22 / n rounded half up
  typedef logic [22:0] recip_table_t[128];

  function automatic recip_table_t make_recip_table();
    recip_table_t table_value;
    table_value[0] = '0;
    for (int n = 1; n < 128; n++) begin
      table_value[n] = 23'(((1 << 23) + n) / (2 * n));
    end
    return table_value;
  endfunction

  localparam recip_table_t RECIP = make_recip_table();

  logic        [         23:0] term_mant_q [NUM_TERMS];
  logic signed [          7:0] term_exp_q  [NUM_TERMS];
  logic        [NUM_TERMS-1:0] term_on_q;
  logic        [      Q_W-1:0] prod_q      [NUM_TERMS];
  logic signed [          7:0] prod_exp_q  [NUM_TERMS];
  logic        [NUM_TERMS-1:0] prod_on_q;
  logic        [         50:0] total_q;
  logic signed [          7:0] total_exp_q;

  // The bits of m above the mantissa are zero after the rounding.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [30:0] f24(input logic [63:0] value);
    logic [ 6:0] len;
    logic [63:0] m;
    int          e;
    len = tce_stats_pkg::bitlen64(value);
    if (len <= 7'd24) return {7'd0, value[23:0]};
    e = int'(len) - 24;
    m = (value + (64'd1 << (e - 1))) >> e;
    if (m[24]) begin
      m = 64'd1 << 23;
      e = e + 1;
    end
    return {7'(e), m[23:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Normalize every term to 24 bits
  always_ff @(posedge clk) begin
    if (terms_en) begin
      logic [30:0] f;
      f = f24(64'(energy));
      term_mant_q[0] <= f[23:0];
      term_exp_q[0]  <= 8'(int'(f[30:24]) - 22);
      term_on_q[0]   <= (dof != '0) && (energy != '0);
      for (int l = 0; l < MAX_LAYERS; l++) begin
        f = f24(64'(spread[l]));
        term_mant_q[l+1] <= f[23:0];
        term_exp_q[l+1]  <= 8'(int'(f[30:24]) - 28 - 2 * int'(prb_count));
        term_on_q[l+1]   <= present[l] && (spread[l] != '0);
      end
    end
  end

  // Multiply by the reciprocals
  always_ff @(posedge clk) begin
    if (products_en) begin
      prod_q[0]     <= Q_W'(term_mant_q[0]) * Q_W'(RECIP[7'(dof)]);
      prod_exp_q[0] <= term_exp_q[0];
      prod_on_q[0]  <= term_on_q[0];
      for (int t = 1; t < NUM_TERMS; t++) begin
        prod_q[t]     <= Q_W'(term_mant_q[t]) * Q_W'(RECIP_NINE);
        prod_exp_q[t] <= term_exp_q[t];
        prod_on_q[t]  <= term_on_q[t];
      end
    end
  end

  // Align to the largest exponent and add
  always_ff @(posedge clk) begin
    if (sum_en) begin
      int          emax;
      logic        any;
      logic [50:0] total;
      any  = 1'b0;
      emax = 0;
      for (int t = 0; t < NUM_TERMS; t++) begin
        if (prod_on_q[t] && (!any || int'(prod_exp_q[t]) > emax)) emax = int'(prod_exp_q[t]);
        if (prod_on_q[t]) any = 1'b1;
      end
      total = '0;
      for (int t = 0; t < NUM_TERMS; t++) begin
        int sh;
        sh = emax - int'(prod_exp_q[t]);
        if (prod_on_q[t] && sh <= 63) begin
          if (sh == 0) total = total + 51'(prod_q[t]);
          else total = total + 51'((64'(prod_q[t]) + (64'd1 << (sh - 1))) >> sh);
        end
      end
      total_q     <= total;
      total_exp_q <= 8'(emax);
    end
  end

  // Round to the 16-bit mantissa
  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk) begin
    if (norm_en) begin
      logic [ 6:0] len;
      int          s;
      logic [63:0] m;
      int          e;
      len = tce_stats_pkg::bitlen64(64'(total_q));
      s   = int'(len) - 16;
      if (s > 0) m = (64'(total_q) + (64'd1 << (s - 1))) >> s;
      else m = 64'(total_q) << (-s);
      if (m[16]) begin
        m = 64'd1 << 15;
        s = s + 1;
      end
      e = int'(total_exp_q) + s - 30 - int'(ANT_LOG2);
      noise_sat <= 1'b0;
      if (total_q == '0) begin
        noise_mant <= '0;
        noise_exp  <= '0;
      end else begin
        noise_mant <= m[15:0];
        if (e > 63) begin
          noise_exp <= bfp_exp_t'(63);
          noise_sat <= 1'b1;
        end else if (e < -64) begin
          noise_exp <= bfp_exp_t'(-64);
          noise_sat <= 1'b1;
        end else begin
          noise_exp <= bfp_exp_t'(e);
        end
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
