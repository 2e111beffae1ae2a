// SNR and delay spread of the measurement pass
module tce_stats_quality
  import tce_pkg::*;
  import tce_stats_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  ctx_cfg_t      [NUM_CTX-1:0] ctx_cfg,
    input  logic          [NUM_CTX-1:0] ctx_flush,
    input  logic                        sums_valid,
    input  triple_sums_t                sums,
    output logic                        port_valid,
    output port_quality_t               port_result,
    output est_meas_tab_t               est_meas,
    output logic          [NUM_CTX-1:0] busy
);

  localparam int unsigned STAGES = 8;
  localparam int unsigned VALUE_W = MAG_W + 2;
  localparam int unsigned DIFF_W = LOG_W + 2;
  localparam int unsigned SCALED_W = 26;
  localparam logic [15:0] DB_SCALE = 16'd49321;
  localparam logic [9:0] WIDE_SCALE = 10'd443;
  localparam logic [9:0] NARROW_SCALE = 10'd532;
  localparam logic [10:0] SPREAD_LIMIT = 11'd1085;
  localparam logic signed [DIFF_W-1:0] HIGH_RATIO = DIFF_W'(1536);

  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  typedef struct packed {
    triple_tag_t      tag;
    logic             none;
    logic [SUM_W-1:0] p0;
    logic [SUM_W-1:0] pw;
  } mag_tag_t;

  // --------------------------------------------------------------------------
  // Magnitudes of B and C
  // --------------------------------------------------------------------------
  mag_tag_t                   mag_in_tag;
  logic                       b_valid;
  ctx_t                       b_ctx;
  mag_tag_t                   b_tag;
  logic         [  MAG_W-1:0] b_mag;
  logic         [  MAG_W-1:0] c_mag;
  logic         [NUM_CTX-1:0] b_busy;
  logic         [NUM_CTX-1:0] c_busy;

  // Register the sums, so that the normalization of the magnitudes starts at
  // a flop
  logic                       sums_valid_q;
  triple_sums_t               sums_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums_valid_q <= 1'b0;
    end else begin
      sums_valid_q <= sums_valid && !ctx_flush[sums.tag.ctx];
    end
  end

  always_ff @(posedge clk) begin
    sums_q <= sums;
  end

  assign mag_in_tag = '{
          tag: sums_q.tag,
          none: (sums_q.triples == '0),
          p0: sums_q.p0,
          pw: sums_q.pw
      };

  tce_stats_cordic_mag #(
      .tag_t(mag_tag_t)
  ) u_mag_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctx_flush),
      .in_valid (sums_valid_q),
      .in_ctx   (sums_q.tag.ctx),
      .in_tag   (mag_in_tag),
      .in_re    (sums_q.b_re),
      .in_im    (sums_q.b_im),
      .out_valid(b_valid),
      .out_ctx  (b_ctx),
      .out_tag  (b_tag),
      .out_mag  (b_mag),
      .busy     (b_busy)
  );

  // The second magnitude runs in lock step and needs no tags
  /* verilator lint_off UNUSEDSIGNAL */
  logic c_valid;
  ctx_t c_ctx;
  logic c_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  tce_stats_cordic_mag #(
      .tag_t(logic)
  ) u_mag_c (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctx_flush),
      .in_valid (sums_valid_q),
      .in_ctx   (sums_q.tag.ctx),
      .in_tag   (1'b0),
      .in_re    (sums_q.c_re),
      .in_im    (sums_q.c_im),
      .out_valid(c_valid),
      .out_ctx  (c_ctx),
      .out_tag  (c_tag),
      .out_mag  (c_mag),
      .busy     (c_busy)
  );

  // --------------------------------------------------------------------------
  // Arithmetic pipeline
  // --------------------------------------------------------------------------
  logic        [STAGES-1:0] valid_q;
  triple_tag_t              tag_q   [STAGES];
  logic        [STAGES-1:0] none_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= b_valid && !ctx_flush[b_ctx];
      for (int s = 1; s < STAGES; s++) begin
        valid_q[s] <= valid_q[s-1] && !ctx_flush[tag_q[s-1].ctx];
      end
    end
  end

  always_ff @(posedge clk) begin
    tag_q[0]  <= b_tag.tag;
    none_q[0] <= b_tag.none;
    for (int s = 1; s < STAGES; s++) begin
      tag_q[s]  <= tag_q[s-1];
      none_q[s] <= none_q[s-1];
    end
  end

  // Form the noise term, six times the power and the lag magnitudes
  value_t den_q;
  value_t p0x6_q;
  value_t a1_q;
  value_t a2_q;

  always_ff @(posedge clk) begin
    den_q  <= value_t'(b_tag.pw) - (value_t'(b_mag) <<< 2) + (value_t'(c_mag) <<< 1);
    p0x6_q <= (value_t'(b_tag.p0) <<< 2) + (value_t'(b_tag.p0) <<< 1);
    a1_q   <= (value_t'(b_mag) + value_t'(1)) >>> 1;
    a2_q   <= value_t'(c_mag);
  end

  // Form the signal term and the lag difference
  value_t num_q;
  value_t den2_q;
  value_t a1_2_q;
  value_t a2_2_q;
  value_t gap_q;
  logic   wide_q;

  always_ff @(posedge clk) begin
    num_q  <= p0x6_q - den_q;
    den2_q <= den_q;
    a1_2_q <= a1_q;
    a2_2_q <= a2_q;
    gap_q  <= a1_q - a2_q;
    wide_q <= a1_q >= (a2_q <<< 1);
  end

  // Take the logs
  logic             num_pos_q;
  logic             den_pos_q;
  logic             gap_pos_q;
  logic             a1_pos_q;
  logic             a2_pos_q;
  logic             wide2_q;
  logic [LOG_W-1:0] num_log_q;
  logic [LOG_W-1:0] den_log_q;
  logic [LOG_W-1:0] a1_log_q;
  logic [LOG_W-1:0] a2_log_q;
  logic [LOG_W-1:0] gap_log_q;

  always_ff @(posedge clk) begin
    num_pos_q <= num_q > 0;
    den_pos_q <= den2_q > 0;
    gap_pos_q <= gap_q > 0;
    a1_pos_q  <= a1_2_q > 0;
    a2_pos_q  <= a2_2_q > 0;
    wide2_q   <= wide_q;
    num_log_q <= log2_fix(MAG_W'(num_q));
    den_log_q <= log2_fix(MAG_W'(den2_q));
    a1_log_q  <= log2_fix(MAG_W'(a1_2_q));
    a2_log_q  <= log2_fix(MAG_W'(a2_2_q));
    gap_log_q <= log2_fix(MAG_W'(gap_q));
  end

  // Take the log differences
  logic  num_pos2_q;
  logic  den_pos2_q;
  logic  gap_pos2_q;
  logic  a1_pos2_q;
  logic  a2_pos2_q;
  logic  wide3_q;
  diff_t snr_log_q;
  diff_t ratio_log_q;
  diff_t gap_ratio_q;

  always_ff @(posedge clk) begin
    num_pos2_q  <= num_pos_q;
    den_pos2_q  <= den_pos_q;
    gap_pos2_q  <= gap_pos_q;
    a1_pos2_q   <= a1_pos_q;
    a2_pos2_q   <= a2_pos_q;
    wide3_q     <= wide2_q;
    snr_log_q   <= diff_t'(num_log_q) - diff_t'(den_log_q) - (tag_q[2].multi ? diff_t'(512) : '0);
    ratio_log_q <= diff_t'(a1_log_q) - diff_t'(a2_log_q);
    gap_ratio_q <= diff_t'(gap_log_q) - diff_t'(a1_log_q);
  end

  // Scale to dB, take the log of the wide ratio and correct the narrow one
  logic                    num_pos3_q;
  logic                    den_pos3_q;
  logic                    gap_pos3_q;
  logic                    spread_high_q;
  logic                    wide4_q;
  logic signed [     31:0] snr_scaled_q;
  logic        [LOG_W-1:0] ratio_log2_q;
  diff_t                   narrow_half_q;

  always_ff @(posedge clk) begin
    logic  [6:0] index;
    diff_t       corrected;
    index = ((-gap_ratio_q) >>> 4) > diff_t'(127) ? 7'd127 : 7'((-gap_ratio_q) >>> 4);
    corrected = gap_ratio_q + diff_t'(tce_est_rule_pkg::SPREAD_FIX[index]);
    num_pos3_q <= num_pos2_q;
    den_pos3_q <= den_pos2_q;
    gap_pos3_q <= gap_pos2_q;
    spread_high_q <= (a1_pos2_q && !a2_pos2_q) || (wide3_q && a2_pos2_q && ratio_log_q >= HIGH_RATIO);
    wide4_q <= wide3_q;
    snr_scaled_q <= 32'(snr_log_q) * $signed({16'd0, DB_SCALE});
    ratio_log2_q <= log2_fix(MAG_W'(LOG_W'((ratio_log_q > 0) ? ratio_log_q : diff_t'(1))));
    narrow_half_q <= corrected >>> 1;
  end

  // Go back from the logs of the spread
  logic                       num_pos4_q;
  logic                       den_pos4_q;
  logic                       gap_pos4_q;
  logic                       spread_high2_q;
  logic signed [        31:0] snr_round_q;
  logic        [SCALED_W-1:0] spread_scaled_q;
  logic        [         7:0] spread_shift_q;

  always_ff @(posedge clk) begin
    logic [LOG_W-1:0] wide_half;
    logic [      5:0] index;
    logic [      9:0] scale;
    logic [      7:0] base;
    logic [      7:0] whole;
    wide_half = ratio_log2_q >> 1;

    // Select the operands of the one multiply
    if (wide4_q) begin
      index = wide_half[7:2];
      scale = WIDE_SCALE;
      base  = 8'd19;
      whole = 8'(wide_half >> 8);
    end else begin
      index = narrow_half_q[7:2];
      scale = NARROW_SCALE;
      base  = 8'd15;
      whole = 8'(narrow_half_q >>> 8);
    end

    num_pos4_q      <= num_pos3_q;
    den_pos4_q      <= den_pos3_q;
    gap_pos4_q      <= gap_pos3_q;
    spread_high2_q  <= spread_high_q;
    snr_round_q     <= (snr_scaled_q + 32'sd131072) >>> 18;
    spread_scaled_q <= SCALED_W'(scale) * SCALED_W'(EXP_TABLE[index]);
    spread_shift_q  <= base - whole;
  end

  // Round the normalized spread and decide the SNR state
  meas_state_e             snr_state_q;
  logic signed [SNR_W-1:0] snr_q;
  logic                    gap_pos5_q;
  logic                    spread_high3_q;
  logic        [     10:0] normalized_q;

  // Shift one place less, add one and drop the extra bit, which rounds as
  // adding half and shifting does. Every shift from 27 up gives zero, as the
  // rule's limit of 40 does.
  always_ff @(posedge clk) begin
    logic [SCALED_W:0] shifted;
    logic [SCALED_W:0] rounded;
    shifted = {spread_scaled_q, 1'b0} >> spread_shift_q;
    rounded = (shifted + 1'b1) >> 1;
    normalized_q   <= (rounded > (SCALED_W + 1)'(SPREAD_LIMIT)) ? SPREAD_LIMIT : 11'(rounded);
    gap_pos5_q     <= gap_pos4_q;
    spread_high3_q <= spread_high2_q;
    // Read the SNR only when num is positive, because the log of a
    // negative num is taken of its wrapped magnitude and reads high
    if (none_q[5]) begin
      snr_state_q <= MEAS_NONE;
      snr_q       <= '0;
    end else if (!den_pos4_q || (num_pos4_q && (snr_round_q > 32'(SNR_HIGH_LIMIT)))) begin
      snr_state_q <= MEAS_HIGH;
      snr_q       <= SNR_HIGH_LIMIT;
    end else if (!num_pos4_q || (snr_round_q < 32'(SNR_LOW_LIMIT))) begin
      snr_state_q <= MEAS_LOW;
      snr_q       <= SNR_LOW_LIMIT;
    end else begin
      snr_state_q <= MEAS_VALID;
      snr_q       <= SNR_W'(snr_round_q);
    end
  end

  // Divide by the spacing and decide the spread state
  function automatic logic [SPREAD_W-1:0] spacing_round(logic [10:0] value, logic [2:0] shift);
    logic [11:0] half;
    half = (shift == '0) ? '0 : (12'd1 << (shift - 3'd1));
    return SPREAD_W'((12'(value) + half) >> shift);
  endfunction

  // Register the port result
  always_ff @(posedge clk) begin
    logic [10:0] spread;
    spread = spread_high3_q ? SPREAD_LIMIT : normalized_q;
    port_result.ctx       <= tag_q[6].ctx;
    port_result.user      <= tag_q[6].user;
    port_result.port      <= tag_q[6].port;
    port_result.pidx      <= tag_q[6].pidx;
    port_result.snr_state <= snr_state_q;
    port_result.snr       <= snr_q;
    if (none_q[6]) begin
      port_result.ds_state     <= MEAS_NONE;
      port_result.delay_spread <= '0;
    end else if (!spread_high3_q && !gap_pos5_q) begin
      port_result.ds_state     <= MEAS_VALID;
      port_result.delay_spread <= '0;
    end else begin
      port_result.ds_state     <= spread_high3_q ? MEAS_HIGH : MEAS_VALID;
      port_result.delay_spread <= spacing_round(spread, tag_q[6].shift);
    end
  end

  assign port_valid = valid_q[STAGES-1];

  // --------------------------------------------------------------------------
  // Per-user table
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [2:0]              count;
    pidx_t                   pidx;
    meas_state_e             snr_state;
    logic signed [SNR_W-1:0] snr;
    meas_state_e             ds_state;
    logic [SPREAD_W-1:0]     delay_spread;
  } user_acc_t;

  // Rank of an SNR state, the state of the user being the highest rank of its ports
  function automatic logic [1:0] snr_rank(meas_state_e state);
    case (state)
      MEAS_NONE:  return 2'd3;
      MEAS_LOW:   return 2'd2;
      MEAS_VALID: return 2'd1;
      default:    return 2'd0;
    endcase
  endfunction

  function automatic logic [1:0] ds_rank(meas_state_e state);
    case (state)
      MEAS_NONE: return 2'd2;
      MEAS_HIGH: return 2'd1;
      default:   return 2'd0;
    endcase
  endfunction

  // Only the values and states of a result are merged
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic user_acc_t merge_port(user_acc_t current, port_quality_t result);
    user_acc_t next;
    next = current;
    next.count = current.count + 3'd1;
    if (snr_rank(result.snr_state) > snr_rank(current.snr_state)) begin
      next.snr_state = result.snr_state;
      next.snr       = result.snr;
    end else if ((result.snr_state == MEAS_VALID) && (current.snr_state == MEAS_VALID)
                 && (result.snr < current.snr)) begin
      next.snr = result.snr;
    end
    if (ds_rank(result.ds_state) > ds_rank(current.ds_state)) begin
      next.ds_state     = result.ds_state;
      next.delay_spread = result.delay_spread;
    end else if ((result.ds_state == MEAS_VALID) && (current.ds_state == MEAS_VALID)
                 && (result.delay_spread > current.delay_spread)) begin
      next.delay_spread = result.delay_spread;
    end
    return next;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  user_acc_t [NUM_CTX-1:0][MAX_USERS-1:0] acc_q;
  epoch_t    [NUM_CTX-1:0]                epoch_q;
  user_acc_t                              next;
  logic                                   complete;

  // Merge the result into its user's entry
  always_comb begin
    user_acc_t current;
    current = acc_q[port_result.ctx][port_result.user];
    if ((current.count == '0) || (current.pidx != port_result.pidx)) begin
      next.count        = 3'd1;
      next.pidx         = port_result.pidx;
      next.snr_state    = port_result.snr_state;
      next.snr          = port_result.snr;
      next.ds_state     = port_result.ds_state;
      next.delay_spread = port_result.delay_spread;
    end else begin
      next = merge_port(current, port_result);
    end
    complete = next.count >= ctx_cfg[port_result.ctx].users[port_result.user].layers;
    if (complete) next.count = '0;
  end

  // Write the entry on a compare with its own context and user
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q    <= '0;
      est_meas <= '0;
      epoch_q  <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        epoch_q[c] <= ctx_cfg[c].epoch;
        for (int u = 0; u < MAX_USERS; u++) begin
          if (ctx_flush[c] || !ctx_cfg[c].valid || (epoch_q[c] != ctx_cfg[c].epoch)) begin
            acc_q[c][u]    <= '0;
            est_meas[c][u] <= '0;
          end else if (port_valid && (port_result.ctx == ctx_t'(c))
                       && (port_result.user == user_t'(u))) begin
            acc_q[c][u] <= next;
            if (complete) begin
              est_meas[c][u].valid        <= 1'b1;
              est_meas[c][u].pidx         <= next.pidx;
              est_meas[c][u].snr_state    <= next.snr_state;
              est_meas[c][u].snr          <= next.snr;
              est_meas[c][u].ds_state     <= next.ds_state;
              est_meas[c][u].delay_spread <= next.delay_spread;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = (sums_valid_q && (sums_q.tag.ctx == ctx_t'(c))) || b_busy[c] || c_busy[c];
      for (int s = 0; s < STAGES; s++) begin
        if (valid_q[s] && tag_q[s].ctx == ctx_t'(c)) busy[c] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  mag_lock_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid == c_valid);

  snr_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_valid |-> (port_result.snr >= SNR_LOW_LIMIT) && (port_result.snr <= SNR_HIGH_LIMIT));
`endif

endmodule
