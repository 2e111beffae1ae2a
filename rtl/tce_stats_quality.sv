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
    input  meas_sums_t                  sums,
    output logic                        port_valid,
    output port_quality_t               port_result,
    output est_meas_tab_t               est_meas,
    output logic          [NUM_CTX-1:0] busy
);

  localparam int unsigned STAGES = 6;
  localparam int unsigned VALUE_W = MAG_W + 2;
  localparam logic [15:0] DB_SCALE = 16'd49321;
  localparam logic [9:0] SPREAD_SCALE = 10'd922;
  localparam logic signed [SNR_W-1:0] SNR_MIN = -(SNR_W'(1) << (SNR_W - 1));
  localparam logic signed [SNR_W-1:0] SNR_MAX = (SNR_W'(1) << (SNR_W - 1)) - 1;

  typedef logic signed [VALUE_W-1:0] value_t;

  typedef struct packed {
    ctx_t             ctx;
    user_t            user;
    port_t            port;
    pidx_t            pidx;
    logic [2:0]       shift;
    logic             multi;
    logic [SUM_W-1:0] q0;
  } mag_tag_t;

  typedef struct packed {
    ctx_t       ctx;
    user_t      user;
    port_t      port;
    pidx_t      pidx;
    logic [2:0] shift;
    logic       multi;
  } tag_t;

  // --------------------------------------------------------------------------
  // Magnitudes of Q1 and Q2
  // --------------------------------------------------------------------------
  mag_tag_t               mag_in_tag;
  logic                   a1_valid;
  ctx_t                   a1_ctx;
  mag_tag_t               a1_tag;
  logic     [  MAG_W-1:0] a1;
  logic     [  MAG_W-1:0] a2;
  logic     [NUM_CTX-1:0] a1_busy;
  logic     [NUM_CTX-1:0] a2_busy;

  assign mag_in_tag = '{
          ctx: sums.ctx,
          user: sums.user,
          port: sums.port,
          pidx: sums.pidx,
          shift: sums.shift,
          multi: sums.multi,
          q0: sums.q0
      };

  tce_stats_cordic_mag #(
      .tag_t(mag_tag_t)
  ) u_mag1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctx_flush),
      .in_valid (sums_valid),
      .in_ctx   (sums.ctx),
      .in_tag   (mag_in_tag),
      .in_re    (sums.q1_re),
      .in_im    (sums.q1_im),
      .out_valid(a1_valid),
      .out_ctx  (a1_ctx),
      .out_tag  (a1_tag),
      .out_mag  (a1),
      .busy     (a1_busy)
  );

  // The second magnitude runs in lock step and needs no tags
  /* verilator lint_off UNUSEDSIGNAL */
  logic a2_valid;
  ctx_t a2_ctx;
  logic a2_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  tce_stats_cordic_mag #(
      .tag_t(logic)
  ) u_mag2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctx_flush),
      .in_valid (sums_valid),
      .in_ctx   (sums.ctx),
      .in_tag   (1'b0),
      .in_re    (sums.q2_re),
      .in_im    (sums.q2_im),
      .out_valid(a2_valid),
      .out_ctx  (a2_ctx),
      .out_tag  (a2_tag),
      .out_mag  (a2),
      .busy     (a2_busy)
  );

  // --------------------------------------------------------------------------
  // Arithmetic pipeline
  // --------------------------------------------------------------------------
  logic        [STAGES-1:0] valid_q;
  tag_t                     tag_q           [STAGES];

  value_t                   num_q;
  value_t                   q0x3_q;
  value_t                   dif_q;
  value_t                   num2_q;
  value_t                   den_q;
  value_t                   dif2_q;

  logic                     num_pos_q;
  logic                     den_pos_q;
  logic                     dif_pos_q;
  logic        [       6:0] num_len_q;
  logic        [       6:0] den_len_q;
  logic        [       6:0] dif_len_q;
  logic        [       5:0] num_idx_q;
  logic        [       5:0] den_idx_q;
  logic        [       5:0] dif_idx_q;

  logic                     num_pos2_q;
  logic                     den_pos2_q;
  logic                     dif_pos2_q;
  logic signed [ LOG_W+1:0] snr_log_q;
  logic signed [ LOG_W+1:0] spread_log_q;

  logic                     num_pos3_q;
  logic                     den_pos3_q;
  logic                     dif_pos3_q;
  logic signed [      31:0] snr_scaled_q;
  logic        [      25:0] spread_scaled_q;
  logic        [       6:0] spread_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= a1_valid && !ctx_flush[a1_ctx];
      for (int s = 1; s < STAGES; s++) begin
        valid_q[s] <= valid_q[s-1] && !ctx_flush[tag_q[s-1].ctx];
      end
    end
  end

  always_ff @(posedge clk) begin
    tag_q[0] <= '{
        ctx: a1_tag.ctx,
        user: a1_tag.user,
        port: a1_tag.port,
        pidx: a1_tag.pidx,
        shift: a1_tag.shift,
        multi: a1_tag.multi
    };
    for (int s = 1; s < STAGES; s++) tag_q[s] <= tag_q[s-1];
  end

  // Form 3P, three times Q0 and 3Px
  always_ff @(posedge clk) begin
    num_q  <= (value_t'(a1) <<< 2) - value_t'(a2);
    q0x3_q <= value_t'(a1_tag.q0) + (value_t'(a1_tag.q0) <<< 1);
    dif_q  <= value_t'(a1) - value_t'(a2);
  end

  // Form 3N
  always_ff @(posedge clk) begin
    num2_q <= num_q;
    den_q  <= q0x3_q - num_q;
    dif2_q <= dif_q;
  end

  // Find the leading ones
  always_ff @(posedge clk) begin
    logic [MAG_W-1:0] num_mag;
    logic [MAG_W-1:0] den_mag;
    logic [MAG_W-1:0] dif_mag;
    num_mag = MAG_W'(num2_q);
    den_mag = MAG_W'(den_q);
    dif_mag = MAG_W'(dif2_q);
    num_pos_q <= (num2_q > 0);
    den_pos_q <= (den_q > 0);
    dif_pos_q <= (dif2_q > 0);
    num_len_q <= bitlen_mag(num_mag);
    den_len_q <= bitlen_mag(den_mag);
    dif_len_q <= bitlen_mag(dif_mag);
    num_idx_q <= log_index(num_mag, bitlen_mag(num_mag));
    den_idx_q <= log_index(den_mag, bitlen_mag(den_mag));
    dif_idx_q <= log_index(dif_mag, bitlen_mag(dif_mag));
  end

  // Take the log differences
  always_ff @(posedge clk) begin
    logic signed [LOG_W+1:0] num_log;
    logic signed [LOG_W+1:0] den_log;
    logic signed [LOG_W+1:0] dif_log;
    num_log = (LOG_W + 2)'({num_len_q - 7'd1, 8'd0}) + (LOG_W + 2)'(LOG_TABLE[num_idx_q]);
    den_log = (LOG_W + 2)'({den_len_q - 7'd1, 8'd0}) + (LOG_W + 2)'(LOG_TABLE[den_idx_q]);
    dif_log = (LOG_W + 2)'({dif_len_q - 7'd1, 8'd0}) + (LOG_W + 2)'(LOG_TABLE[dif_idx_q]);
    num_pos2_q   <= num_pos_q;
    den_pos2_q   <= den_pos_q;
    dif_pos2_q   <= dif_pos_q;
    snr_log_q    <= num_log - den_log - (tag_q[2].multi ? (LOG_W + 2)'(512) : '0);
    spread_log_q <= dif_log - num_log;
  end

  // Scale to dB and go back from the log of the spread
  always_ff @(posedge clk) begin
    logic signed [LOG_W+1:0] half;
    logic signed [LOG_W+1:0] whole;
    logic        [      5:0] frac;
    half  = spread_log_q >>> 1;
    whole = half >>> 8;
    frac  = 6'(half[7:0] >> 2);
    num_pos3_q      <= num_pos2_q;
    den_pos3_q      <= den_pos2_q;
    dif_pos3_q      <= dif_pos2_q;
    snr_scaled_q    <= 32'(snr_log_q) * $signed({16'd0, DB_SCALE});
    spread_scaled_q <= 26'(SPREAD_SCALE) * 26'(EXP_TABLE[frac]);
    spread_shift_q  <= 7'(15 - 32'(whole)) + 7'(tag_q[3].shift);
  end

  // Round and limit
  logic signed [SNR_W-1:0] snr_out_q;
  logic [SPREAD_W-1:0] spread_out_q;

  always_ff @(posedge clk) begin
    logic signed [31:0] snr_round;
    logic        [63:0] spread_round;
    snr_round = (snr_scaled_q + 32'sd131072) >>> 18;
    if (!num_pos3_q) begin
      snr_out_q <= SNR_MIN;
    end else if (!den_pos3_q) begin
      snr_out_q <= SNR_MAX;
    end else if (snr_round < 32'(SNR_MIN)) begin
      snr_out_q <= SNR_MIN;
    end else if (snr_round > 32'(SNR_MAX)) begin
      snr_out_q <= SNR_MAX;
    end else begin
      snr_out_q <= SNR_W'(snr_round);
    end

    if (spread_shift_q > 7'd40) begin
      spread_round = '0;
    end else begin
      spread_round = (64'(spread_scaled_q) + (64'd1 << (spread_shift_q - 7'd1))) >> spread_shift_q;
    end
    if (!num_pos3_q || !dif_pos3_q) begin
      spread_out_q <= '0;
    end else if (spread_round > 64'((1 << SPREAD_W) - 1)) begin
      spread_out_q <= '1;
    end else begin
      spread_out_q <= SPREAD_W'(spread_round);
    end
  end

  assign port_valid               = valid_q[STAGES-1];
  assign port_result.ctx          = tag_q[STAGES-1].ctx;
  assign port_result.user         = tag_q[STAGES-1].user;
  assign port_result.port         = tag_q[STAGES-1].port;
  assign port_result.pidx         = tag_q[STAGES-1].pidx;
  assign port_result.snr          = snr_out_q;
  assign port_result.delay_spread = spread_out_q;

  // --------------------------------------------------------------------------
  // Per-user table
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [2:0]              count;
    pidx_t                   pidx;
    logic signed [SNR_W-1:0] snr;
    logic [SPREAD_W-1:0]     delay_spread;
  } user_acc_t;

  user_acc_t [NUM_CTX-1:0][MAX_USERS-1:0] acc_q;
  epoch_t    [NUM_CTX-1:0]                epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q    <= '0;
      est_meas <= '0;
      epoch_q  <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        epoch_q[c] <= ctx_cfg[c].epoch;
        if (ctx_flush[c] || !ctx_cfg[c].valid || (epoch_q[c] != ctx_cfg[c].epoch)) begin
          acc_q[c]    <= '0;
          est_meas[c] <= '0;
        end else if (port_valid && (port_result.ctx == ctx_t'(c))) begin
          user_acc_t current;
          user_acc_t next;
          current = acc_q[c][port_result.user];
          if ((current.count == '0) || (current.pidx != port_result.pidx)) begin
            next.count        = 3'd1;
            next.pidx         = port_result.pidx;
            next.snr          = port_result.snr;
            next.delay_spread = port_result.delay_spread;
          end else begin
            next.count = current.count + 3'd1;
            next.pidx = current.pidx;
            next.snr = (port_result.snr < current.snr) ? port_result.snr : current.snr;
            next.delay_spread = (port_result.delay_spread > current.delay_spread)
                              ? port_result.delay_spread : current.delay_spread;
          end
          if (next.count >= ctx_cfg[c].users[port_result.user].layers) begin
            est_meas[c][port_result.user].valid        <= 1'b1;
            est_meas[c][port_result.user].pidx         <= next.pidx;
            est_meas[c][port_result.user].snr          <= next.snr;
            est_meas[c][port_result.user].delay_spread <= next.delay_spread;
            next.count = '0;
          end
          acc_q[c][port_result.user] <= next;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = a1_busy[c] || a2_busy[c];
      for (int s = 0; s < STAGES; s++) begin
        if (valid_q[s] && tag_q[s].ctx == ctx_t'(c)) busy[c] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  mag_lock_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) a1_valid == a2_valid);
`endif

endmodule
