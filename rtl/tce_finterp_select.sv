// Estimator choice per user and pilot symbol
module tce_finterp_select
  import tce_pkg::*;
#(
    parameter tce_cfg_t CFG         = TCE_CFG,
    parameter bit       DFT_SUPPORT = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input ctx_cfg_t [NUM_CTX-1:0] ctx_cfg,
    input logic     [NUM_CTX-1:0] ctx_flush,

    input est_meas_tab_t est_meas,

    input est_policy_e                            est_default,
    input logic        [EST_BIAS_WORDS-1:0][31:0] est_bias,
    input logic        [EST_GAIN_WORDS-1:0][31:0] est_lmmse_gain,
    input logic        [              11:0]       fsmooth_window,
    input logic                                   banks_loaded,

    output est_choice_tab_t               est_choice,
    output logic                          lmmse_pick,
    output ctx_t                          lmmse_pick_ctx,
    output logic            [NUM_CTX-1:0] clear
);

  localparam int unsigned OWED_N = NUM_CTX * MAX_USERS;
  localparam int unsigned OWED_W = $bits(ctx_t) + USER_W;
  localparam int unsigned NUM_EST = 4;
  localparam int unsigned MSE_W = 13;
  localparam logic [11:0] WINDOW_LOG_RESET = 12'd2304;

  // Long-delay banks from 64 units (0.52 us) whatever the spacing, so that a
  // narrow channel at D = 8 stays well clear of the threshold
  localparam logic [SPREAD_W-1:0] BANK_SPREAD = SPREAD_W'(64);

  typedef logic [OWED_W-1:0] owed_t;
  typedef logic signed [MSE_W-1:0] mse_t;

  // User and pass of one choice
  typedef struct packed {
    ctx_t        ctx;
    user_t       user;
    pidx_t       pidx;
    epoch_t      epoch;
    est_policy_e policy;
    logic        too_small;
    logic        group_multi;
  } pick_tag_t;

  // Measurement being chosen for
  typedef struct packed {
    pick_tag_t               tag;
    logic [1:0]              comb_class;
    logic [1:0]              size_class;
    meas_state_e             snr_state;
    logic signed [SNR_W-1:0] snr;
    meas_state_e             ds_state;
    logic [SPREAD_W-1:0]     delay_spread;
  } pick_entry_t;

  // Classes of one choice
  typedef struct packed {
    pick_tag_t              tag;
    logic                   unmeasured;
    logic [1:0]             spread_class;
    logic [1:0]             snr_band;
    logic [EST_CLASS_W-1:0] bank;
  } class_entry_t;

  typedef struct packed {
    class_entry_t                  head;
    logic                          snr_high;
    logic [NUM_EST-1:0][MSE_W-1:0] noise;
    logic [NUM_EST-1:0][MSE_W-1:0] bias;
  } term_entry_t;

  typedef struct packed {
    class_entry_t                  head;
    logic [NUM_EST-1:0][MSE_W-1:0] mse;
  } mse_entry_t;

  // Clear conditions of each context
  logic   [NUM_CTX-1:0] clear_ctx;
  epoch_t [NUM_CTX-1:0] epoch_q;
  logic   [NUM_CTX-1:0] ctx_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q     <= '0;
      ctx_valid_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        epoch_q[ctx]     <= ctx_cfg[ctx].epoch;
        ctx_valid_q[ctx] <= ctx_cfg[ctx].valid;
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      clear_ctx[ctx] = ctx_flush[ctx] || !ctx_cfg[ctx].valid
          || (ctx_valid_q[ctx] && (epoch_q[ctx] != ctx_cfg[ctx].epoch));
    end
  end

  // Flag every new measurement until its choice is taken
  logic  [OWED_N-1:0] seen_valid_q;
  pidx_t [OWED_N-1:0] seen_pidx_q;
  logic  [OWED_N-1:0] owed_q;
  logic  [OWED_N-1:0] fresh;
  logic  [OWED_N-1:0] owed;
  logic  [OWED_N-1:0] take;
  logic               take_any;
  owed_t              take_index;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      for (int user = 0; user < MAX_USERS; user++) begin
        int unsigned index;
        index = ctx * MAX_USERS + user;
        fresh[index] = est_meas[ctx][user].valid && !clear_ctx[ctx]
            && (!seen_valid_q[index] || (seen_pidx_q[index] != est_meas[ctx][user].pidx));
        owed[index] = (owed_q[index] && !clear_ctx[ctx]) || fresh[index];
      end
    end
  end

  // Take the lowest owed entry
  always_comb begin
    take_any   = 1'b0;
    take_index = '0;
    for (int index = OWED_N - 1; index >= 0; index--) begin
      if (owed[index]) begin
        take_any   = 1'b1;
        take_index = owed_t'(index);
      end
    end
    take = '0;
    take[take_index] = take_any;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_valid_q <= '0;
      seen_pidx_q  <= '0;
      owed_q       <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        for (int user = 0; user < MAX_USERS; user++) begin
          seen_valid_q[ctx*MAX_USERS+user] <= est_meas[ctx][user].valid;
          seen_pidx_q[ctx*MAX_USERS+user]  <= est_meas[ctx][user].pidx;
        end
      end
      owed_q <= owed & ~take;
    end
  end

  // Stage 1: pick up the measurement
  ctx_t        pick_ctx;
  user_t       pick_user;
  /* verilator lint_off UNUSEDSIGNAL */
  // A few fields of the user entry are read here
  user_cfg_t   pick_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  est_meas_t   pick_meas;
  logic        pick_new;
  logic        s1_valid_q;
  pick_entry_t s1_q;

  assign {pick_ctx, pick_user} = take_index;
  assign pick_cfg = ctx_cfg[pick_ctx].users[pick_user];
  assign pick_meas = est_meas[pick_ctx][pick_user];
  assign pick_new  = take_any && pick_meas.valid && pick_cfg.valid && (pick_cfg.reject == REJ_NONE)
      && !est_choice[pick_ctx][pick_user][pick_meas.pidx].valid;

  // Size class of an allocation
  function automatic logic [1:0] size_class(prb_t prb_count);
    if (prb_count <= prb_t'(2)) return 2'd0;
    if (prb_count <= prb_t'(8)) return 2'd1;
    if (prb_count <= prb_t'(32)) return 2'd2;
    return 2'd3;
  endfunction

  always_ff @(posedge clk) begin
    if (pick_new) begin
      s1_q.tag.ctx         <= pick_ctx;
      s1_q.tag.user        <= pick_user;
      s1_q.tag.pidx        <= pick_meas.pidx;
      s1_q.tag.epoch       <= ctx_cfg[pick_ctx].epoch;
      s1_q.tag.policy      <= pick_cfg.est_policy;
      s1_q.tag.too_small   <= pick_cfg.prb_count < prb_t'(comb_factor(pick_cfg.comb));
      s1_q.tag.group_multi <= pick_cfg.group_multi;
      s1_q.comb_class      <= 2'(comb_log2(pick_cfg.comb) - 3'd1);
      s1_q.size_class      <= size_class(pick_cfg.prb_count);
      s1_q.snr_state       <= pick_meas.snr_state;
      s1_q.snr             <= pick_meas.snr;
      s1_q.ds_state        <= pick_meas.ds_state;
      s1_q.delay_spread    <= pick_meas.delay_spread;
    end
  end

  // Correct the DFT noise gain for the window in use
  logic signed [MSE_W-1:0] window_fix_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_fix_q <= '0;
    end else begin
      logic signed [12:0] window_log;
      logic signed [19:0] scaled;
      window_log = 13'(tce_stats_pkg::log2_fix((tce_stats_pkg::MAG_W)'(fsmooth_window))) -
          13'(WINDOW_LOG_RESET);
      scaled = 20'(window_log) * 20'sd48;
      window_fix_q <= (fsmooth_window == '0) ? '0 : MSE_W'((scaled + 20'sd128) >>> 8);
    end
  end

  // Stage 2: classes, noise terms and biases
  logic        s2_valid_q;
  term_entry_t s2_q;

  always_ff @(posedge clk) begin
    logic        [      1:0] spread_class;
    logic        [     16:0] normalized;
    logic        [      1:0] snr_band;
    logic                    bank_delay;
    logic        [      6:0] index;
    logic        [     31:0] bias_word;
    logic        [      4:0] gain_index;
    logic        [      7:0] gain_byte;
    logic signed [MSE_W-1:0] snr;
    normalized = 17'(s1_q.delay_spread) << (3'(s1_q.comb_class) + 3'd1 + {1'b0, s1_q.tag.group_multi, 1'b0});
    if (s1_q.ds_state == MEAS_HIGH) spread_class = 2'd3;
    else if (normalized >= 17'd256) spread_class = 2'd3;
    else if (normalized >= 17'd64) spread_class = 2'd2;
    else if (normalized >= 17'd16) spread_class = 2'd1;
    else spread_class = 2'd0;
    if (s1_q.ds_state == MEAS_NONE) spread_class = 2'd0;
    if (s1_q.snr_state == MEAS_HIGH) begin
      snr_band = 2'd3;
    end else if (s1_q.snr_state == MEAS_VALID) begin
      snr_band = 2'(s1_q.snr >= 12'sd0) + 2'(s1_q.snr >= 12'sd160) + 2'(s1_q.snr >= 12'sd320);
    end else begin
      snr_band = 2'd0;
    end
    bank_delay = (s1_q.ds_state == MEAS_HIGH)
        || ((s1_q.ds_state == MEAS_VALID) && (s1_q.delay_spread >= BANK_SPREAD));
    index = {s1_q.comb_class, s1_q.tag.group_multi, s1_q.size_class, spread_class};
    bias_word = est_bias[index];
    gain_index = 5'(3 * int'({snr_band, bank_delay})) + 5'(s1_q.comb_class);
    gain_byte = est_lmmse_gain[gain_index[4:2]][8*gain_index[1:0]+:8];
    snr = MSE_W'(s1_q.snr);

    s2_q.head.tag <= s1_q.tag;
    s2_q.head.unmeasured <= (s1_q.snr_state == MEAS_NONE) || (s1_q.snr_state == MEAS_LOW)
        || (s1_q.ds_state == MEAS_NONE);
    s2_q.head.spread_class <= spread_class;
    s2_q.head.snr_band <= snr_band;
    s2_q.head.bank <= {snr_band, bank_delay};
    s2_q.snr_high <= s1_q.snr_state == MEAS_HIGH;
    s2_q.noise[0] <= MSE_W'(tce_est_rule_pkg::GAIN_LINEAR[s1_q.comb_class][s1_q.tag.group_multi][s1_q.size_class])
        - snr;
    s2_q.noise[1] <= MSE_W'(tce_est_rule_pkg::GAIN_AVERAGING[s1_q.comb_class][s1_q.tag.group_multi][s1_q.size_class])
        - snr;
    s2_q.noise[2] <= MSE_W'(tce_est_rule_pkg::GAIN_DFT[s1_q.comb_class]) + window_fix_q - snr;
    s2_q.noise[3] <= -(MSE_W'(gain_byte) <<< 2) - snr;
    for (int e = 0; e < NUM_EST; e++) s2_q.bias[e] <= -(MSE_W'(bias_word[8*e+:8]) <<< 2);
  end

  // Stage 3: predicted MSE, the power sum of noise and bias
  logic       s3_valid_q;
  mse_entry_t s3_q;

  always_ff @(posedge clk) begin
    s3_q.head <= s2_q.head;
    for (int e = 0; e < NUM_EST; e++) begin
      mse_t noise;
      mse_t bias;
      mse_t larger;
      mse_t gap;
      logic [6:0] step;
      noise  = mse_t'(s2_q.noise[e]);
      bias   = mse_t'(s2_q.bias[e]);
      larger = (noise > bias) ? noise : bias;
      gap    = (noise > bias) ? (noise - bias) : (bias - noise);
      step   = ((gap >>> 2) > mse_t'(127)) ? 7'd127 : 7'(gap >>> 2);
      if (s2_q.snr_high) s3_q.mse[e] <= bias;
      else s3_q.mse[e] <= larger + mse_t'(tce_est_rule_pkg::POWER_SUM[step]);
    end
  end

  // Stage 4: smallest predicted MSE, wish and fallback
  logic        [NUM_EST-1:0] available;
  est_policy_e               s3_wish;
  est_choice_t               s3_choice;

  always_comb begin
    logic [1:0] best;
    available[0] = 1'b1;
    available[1] = 1'b1;
    available[2] = DFT_SUPPORT && !s3_q.head.tag.too_small;
    available[3] = CFG.en_lmmse && !s3_q.head.tag.group_multi && banks_loaded;
    best = 2'd0;
    for (int e = 1; e < NUM_EST; e++) begin
      if (available[e] && ($signed(s3_q.mse[e]) < $signed(s3_q.mse[best]))) best = 2'(e);
    end

    if (s3_q.head.tag.policy != EST_ADAPTIVE) begin
      s3_wish = s3_q.head.tag.policy;
    end else if (s3_q.head.unmeasured) begin
      s3_wish = ((est_default >= EST_LINEAR) && (est_default <= EST_LMMSE)) ? est_default : EST_LINEAR;
    end else begin
      s3_wish = est_policy_e'(3'(best) + 3'd1);
    end

    s3_choice.valid        = 1'b1;
    s3_choice.bank         = s3_q.head.bank;
    s3_choice.spread_class = s3_q.head.spread_class;
    s3_choice.snr_band     = s3_q.head.snr_band;
    s3_choice.est          = EST_LINEAR;
    if ((s3_wish == EST_DFT) && !DFT_SUPPORT) begin
      s3_choice.reason = EST_WHY_NO_DFT;
    end else if ((s3_wish == EST_DFT) && s3_q.head.tag.too_small) begin
      s3_choice.reason = EST_WHY_SMALL;
    end else if ((s3_wish == EST_LMMSE) && !CFG.en_lmmse) begin
      s3_choice.reason = EST_WHY_NO_LMMSE;
    end else if ((s3_wish == EST_LMMSE) && s3_q.head.tag.group_multi) begin
      s3_choice.reason = EST_WHY_DESPREAD;
    end else if ((s3_wish == EST_LMMSE) && !banks_loaded) begin
      s3_choice.reason = EST_WHY_NO_BANK;
    end else begin
      s3_choice.est = s3_wish;
      if (s3_q.head.tag.policy != EST_ADAPTIVE) s3_choice.reason = EST_WHY_FORCED;
      else if (s3_q.head.unmeasured) s3_choice.reason = EST_WHY_UNMEASURED;
      else s3_choice.reason = EST_WHY_PREDICTED;
    end
  end

  // Carry the stage valids, dropping a choice whose context is cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= pick_new;
      s2_valid_q <= s1_valid_q && !clear_ctx[s1_q.tag.ctx];
      s3_valid_q <= s2_valid_q && !clear_ctx[s2_q.head.tag.ctx];
    end
  end

  assign clear = clear_ctx;
  assign lmmse_pick = s3_valid_q && !clear_ctx[s3_q.head.tag.ctx] && (s3_q.head.tag.epoch == ctx_cfg[s3_q.head.tag.ctx].epoch)
      && (s3_choice.est == EST_LMMSE);
  assign lmmse_pick_ctx = s3_q.head.tag.ctx;

  // Choice table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_choice <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (clear_ctx[ctx]) begin
          est_choice[ctx] <= '0;
        end else if (s3_valid_q && (s3_q.head.tag.ctx == ctx_t'(ctx))
                     && (s3_q.head.tag.epoch == ctx_cfg[ctx].epoch)) begin
          est_choice[ctx][s3_q.head.tag.user][s3_q.head.tag.pidx] <= s3_choice;
        end
      end
    end
  end

`ifndef SYNTHESIS
  choice_code_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid_q |-> (s3_choice.est >= EST_LINEAR) && (s3_choice.est <= EST_LMMSE));

  // A measurement is replaced only after its choice was taken
  owed_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) (owed_q & fresh) == '0);

  no_rewrite_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid_q && !clear_ctx[s3_q.head.tag.ctx] |-> !est_choice[s3_q.head.tag.ctx][s3_q.head.tag.user][s3_q.head.tag.pidx].valid);
`endif

endmodule
