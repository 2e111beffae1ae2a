// Segment noise from the residual and spread terms
module tce_stats_noise
  import tce_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            cancel,
    input  logic            term_valid,
    input  logic     [ 2:0] term_index,
    input  logic     [47:0] term_value,
    input  logic            term_enable,
    input  logic     [ 6:0] dof,
    input  logic     [ 1:0] prb_count,
    output mant_t           noise_mant,
    output bfp_exp_t        noise_exp,
    output logic            noise_sat
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned ANT_LOG2 = $clog2(NUM_ANT);
  localparam int unsigned NUM_TERMS = MAX_LAYERS + 1;
  localparam int unsigned OP_W = 67;
  localparam int unsigned Q_W = 47;
  localparam int unsigned T_W = 51;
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

  function automatic logic [6:0] bitlen(input logic [OP_W-1:0] value);
    logic [6:0] len;
    len = '0;
    for (int b = 0; b < OP_W; b++) begin
      if (value[b]) len = 7'(b + 1);
    end
    return len;
  endfunction

  typedef enum logic [1:0] {
    OP_NONE,
    OP_NORM,
    OP_ALIGN,
    OP_FINAL
  } op_e;

  typedef logic signed [7:0] exp_t;

  // Every term passes the one shifter and adder of the lane twice, once to
  // normalize it ahead of the multiplier and once to align its product to
  // the largest exponent. The sum then passes them a third time.
  logic [          7:0]          seq_q;
  logic [      T_W-1:0]          total_q;
  logic [NUM_TERMS-1:0][Q_W-1:0] q_bank_q;
  exp_t [NUM_TERMS-1:0]          exp_bank_q;
  logic [NUM_TERMS-1:0]          on_bank_q;
  exp_t                          emax_q;
  logic                          any_q;

  // Sequence the align and final steps behind the last term
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (cancel) begin
      seq_q <= '0;
    end else begin
      seq_q <= {seq_q[6:0], term_valid && (term_index == 3'(NUM_TERMS - 1))};
    end
  end

  // Select the operation and its operand
  op_e             x_op;
  logic [     2:0] x_term;
  logic [OP_W-1:0] x_operand;
  logic [     5:0] x_amount;
  logic [     6:0] x_len;
  logic            x_on;

  always_comb begin
    int sh;
    x_op      = OP_NONE;
    x_term    = '0;
    x_operand = '0;
    x_on      = 1'b0;
    if (term_valid) begin
      x_op      = OP_NORM;
      x_term    = term_index;
      x_operand = OP_W'(term_value);
      x_on      = term_enable && (term_value != '0);
    end
    for (int j = 0; j < NUM_TERMS; j++) begin
      if (seq_q[j+1]) begin
        x_op   = OP_ALIGN;
        x_term = 3'(j);
        if (on_bank_q[j]) x_operand = OP_W'(q_bank_q[j]);
      end
    end
    if (seq_q[7]) begin
      x_op      = OP_FINAL;
      x_operand = {total_q, 16'd0};
    end
    x_len = bitlen(x_operand);
    sh    = int'(emax_q) - int'(exp_bank_q[x_term]);
    case (x_op)
      OP_NORM:  x_amount = (x_len > 7'd24) ? 6'(x_len - 7'd24) : '0;
      OP_ALIGN: x_amount = (sh > 63) ? 6'd63 : 6'(sh);
      OP_FINAL: x_amount = (x_len > 7'd16) ? 6'(x_len - 7'd16) : '0;
      default:  x_amount = '0;
    endcase
    if ((x_op == OP_ALIGN) && (sh > 63)) x_operand = '0;
  end

  op_e             y_op_q;
  logic [     2:0] y_term_q;
  logic [OP_W-1:0] y_operand_q;
  logic [     5:0] y_amount_q;
  logic            y_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_op_q <= OP_NONE;
    end else begin
      y_op_q <= x_op;
    end
  end

  always_ff @(posedge clk) begin
    y_term_q    <= x_term;
    y_operand_q <= x_operand;
    y_amount_q  <= x_amount;
    y_on_q      <= x_on;
  end

  // Shift with rounding, then add
  // Only the low bits of the shifted operand reach the adder.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OP_W-1:0] y_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            y_round;
  logic [ T_W-1:0] y_addend;
  logic [ T_W-1:0] y_sum;

  assign y_shifted = y_operand_q >> y_amount_q;
  assign y_round   = (y_amount_q != '0) && y_operand_q[7'(y_amount_q)-7'd1];
  assign y_addend  = ((y_op_q == OP_ALIGN) && (y_term_q != '0)) ? total_q : '0;
  assign y_sum     = y_addend + y_shifted[T_W-1:0] + T_W'(y_round);

  // Normalized terms go to the multiplier with their reciprocal
  logic        m_valid_q;
  logic [ 2:0] m_term_q;
  logic [23:0] m_mant_q;
  logic [22:0] m_recip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid_q <= 1'b0;
    end else begin
      m_valid_q <= y_op_q == OP_NORM;
    end
  end

  always_ff @(posedge clk) begin
    if (y_op_q == OP_NORM) begin
      exp_t e;
      e = exp_t'(y_amount_q) + exp_t'(y_sum[24]);
      if (y_term_q == '0) e = e - exp_t'(22);
      else e = e - exp_t'(28) - exp_t'(2 * int'(prb_count));
      m_term_q  <= y_term_q;
      m_mant_q  <= y_sum[24] ? 24'h800000 : y_sum[23:0];
      m_recip_q <= (y_term_q == '0) ? RECIP[dof] : RECIP_NINE;
      for (int t = 0; t < NUM_TERMS; t++) begin
        if (int'(y_term_q) == t) begin
          exp_bank_q[t] <= e;
          on_bank_q[t]  <= y_on_q;
        end
      end
      // Track the largest exponent of the terms that are on
      if (y_term_q == '0) begin
        emax_q <= y_on_q ? e : '0;
        any_q  <= y_on_q;
      end else if (y_on_q && (!any_q || (e > emax_q))) begin
        emax_q <= e;
        any_q  <= 1'b1;
      end
    end
    if (y_op_q == OP_ALIGN) total_q <= y_sum;
  end

  // Multiply in four 12-bit parts, then add the parts
  logic        p_valid_q;
  logic [ 2:0] p_term_q;
  logic [22:0] p_high_high_q;
  logic [23:0] p_high_low_q;
  logic [22:0] p_low_high_q;
  logic [23:0] p_low_low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) p_valid_q <= 1'b0;
    else p_valid_q <= m_valid_q;
  end

  always_ff @(posedge clk) begin
    p_term_q      <= m_term_q;
    p_high_high_q <= m_mant_q[23:12] * m_recip_q[22:12];
    p_high_low_q  <= m_mant_q[23:12] * m_recip_q[11:0];
    p_low_high_q  <= m_mant_q[11:0] * m_recip_q[22:12];
    p_low_low_q   <= m_mant_q[11:0] * m_recip_q[11:0];
  end

  always_ff @(posedge clk) begin
    if (p_valid_q) begin
      for (int t = 0; t < NUM_TERMS; t++) begin
        if (int'(p_term_q) == t) begin
          q_bank_q[t] <= (Q_W'(p_high_high_q) << 24)
                       + ((Q_W'(p_high_low_q) + Q_W'(p_low_high_q)) << 12) + Q_W'(p_low_low_q);
        end
      end
    end
  end

  // Round the sum to the 16-bit mantissa
  always_ff @(posedge clk) begin
    if (y_op_q == OP_FINAL) begin
      int e;
      int s;
      s = int'(y_amount_q) - 16 + int'(y_sum[16]);
      e = int'(emax_q) + s - 30 - int'(ANT_LOG2);
      noise_sat <= 1'b0;
      if (total_q == '0) begin
        noise_mant <= '0;
        noise_exp  <= '0;
      end else begin
        noise_mant <= y_sum[16] ? 16'h8000 : y_sum[15:0];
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

`ifndef SYNTHESIS
  // Assertions
  one_operation_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {term_valid, seq_q[5:1] != '0, seq_q[7]}
  ));
`endif

endmodule
