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

    input logic [2:0][SNR_W-1:0] snr_thresh,
    input logic [SPREAD_W-1:0] delay_thresh,
    input logic [31:0] class_map,
    input logic banks_loaded,

    output est_choice_tab_t               est_choice,
    output logic                          lmmse_pick,
    output ctx_t                          lmmse_pick_ctx,
    output logic            [NUM_CTX-1:0] clear
);

  localparam int unsigned OWED_N = NUM_CTX * MAX_USERS;
  localparam int unsigned OWED_W = $bits(ctx_t) + USER_W;
  localparam int unsigned MAP_W = 4;

  typedef logic [OWED_W-1:0] owed_t;

  // Measurement being chosen for
  typedef struct packed {
    ctx_t                    ctx;
    user_t                   user;
    pidx_t                   pidx;
    epoch_t                  epoch;
    est_policy_e             policy;
    logic                    too_small;
    logic                    group_multi;
    logic signed [SNR_W-1:0] snr;
    logic [SPREAD_W-1:0]     delay_spread;
  } pick_entry_t;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= pick_new;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_new) begin
      s1_q.ctx          <= pick_ctx;
      s1_q.user         <= pick_user;
      s1_q.pidx         <= pick_meas.pidx;
      s1_q.epoch        <= ctx_cfg[pick_ctx].epoch;
      s1_q.policy       <= pick_cfg.est_policy;
      s1_q.too_small    <= pick_cfg.prb_count < prb_t'(comb_factor(pick_cfg.comb));
      s1_q.group_multi  <= pick_cfg.group_multi;
      s1_q.snr          <= pick_meas.snr;
      s1_q.delay_spread <= pick_meas.delay_spread;
    end
  end

  // Stage 2: class, wish and fallback
  logic        [EST_CLASS_W-1:0] s1_class;
  est_policy_e                   s1_wish;
  est_choice_t                   s1_choice;
  logic        [      MAP_W-1:0] map_field;

  always_comb begin
    logic [1:0] snr_class;
    snr_class = 2'(s1_q.snr >= $signed(snr_thresh[0])) + 2'(s1_q.snr >= $signed(snr_thresh[1])) +
        2'(s1_q.snr >= $signed(snr_thresh[2]));
    s1_class = {snr_class, s1_q.delay_spread >= delay_thresh};
    map_field = class_map[MAP_W*s1_class+:MAP_W];

    if (s1_q.policy != EST_ADAPTIVE) begin
      s1_wish = s1_q.policy;
    end else if ((map_field >= MAP_W'(EST_LINEAR)) && (map_field <= MAP_W'(EST_LMMSE))) begin
      s1_wish = est_policy_e'(map_field[2:0]);
    end else begin
      s1_wish = EST_LINEAR;
    end

    s1_choice.valid     = 1'b1;
    s1_choice.est_class = s1_class;
    s1_choice.bank      = s1_class;
    s1_choice.est       = EST_LINEAR;
    if ((s1_wish == EST_DFT) && !DFT_SUPPORT) begin
      s1_choice.reason = EST_WHY_NO_DFT;
    end else if ((s1_wish == EST_DFT) && s1_q.too_small) begin
      s1_choice.reason = EST_WHY_SMALL;
    end else if ((s1_wish == EST_LMMSE) && !CFG.en_lmmse) begin
      s1_choice.reason = EST_WHY_NO_LMMSE;
    end else if ((s1_wish == EST_LMMSE) && s1_q.group_multi) begin
      s1_choice.reason = EST_WHY_DESPREAD;
    end else if ((s1_wish == EST_LMMSE) && !banks_loaded) begin
      s1_choice.reason = EST_WHY_NO_BANK;
    end else begin
      s1_choice.est    = s1_wish;
      s1_choice.reason = (s1_q.policy == EST_ADAPTIVE) ? EST_WHY_CLASS : EST_WHY_FORCED;
    end
  end

  assign clear = clear_ctx;
  assign lmmse_pick = s1_valid_q && !clear_ctx[s1_q.ctx] && (s1_q.epoch == ctx_cfg[s1_q.ctx].epoch)
      && (s1_choice.est == EST_LMMSE);
  assign lmmse_pick_ctx = s1_q.ctx;

  // Choice table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_choice <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (clear_ctx[ctx]) begin
          est_choice[ctx] <= '0;
        end else if (s1_valid_q && (s1_q.ctx == ctx_t'(ctx))
                     && (s1_q.epoch == ctx_cfg[ctx].epoch)) begin
          est_choice[ctx][s1_q.user][s1_q.pidx] <= s1_choice;
        end
      end
    end
  end

`ifndef SYNTHESIS
  choice_code_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid_q |-> (s1_choice.est >= EST_LINEAR) && (s1_choice.est <= EST_LMMSE));

  // A measurement is replaced only after its choice was taken
  owed_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) (owed_q & fresh) == '0);

  no_rewrite_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid_q && !clear_ctx[s1_q.ctx] |-> !est_choice[s1_q.ctx][s1_q.user][s1_q.pidx].valid);
`endif

endmodule
