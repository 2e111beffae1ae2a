// Timing ramp measurement
module tce_stats_timing
  import tce_pkg::*;
  import tce_stats_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  ctx_cfg_t         [NUM_CTX-1:0] ctx_cfg,
    input  logic             [NUM_CTX-1:0] ctx_flush,
    input  logic                           ramp_valid,
    input  ramp_sum_t                      ramp,
    output port_timing_tab_t               port_timing,
    output logic             [NUM_CTX-1:0] busy
);

  typedef struct packed {
    user_t user;
    pidx_t pidx;
  } cordic_tag_t;

  // --------------------------------------------------------------------------
  // User sums over the ports
  // --------------------------------------------------------------------------
  // The last estimates of a user's ports leave tce_ls on one beat in port
  // order, so one running sum covers every user. The stream sum arrives
  // registered, which keeps the stream add, this add and the CORDIC's
  // normalization in separate cycles.
  logic                    user_valid_q;
  ctx_t                    user_ctx_q;
  cordic_tag_t             user_tag_q;
  logic        [      2:0] user_shift_q;
  logic signed [SUM_W-1:0] user_re_q;
  logic signed [SUM_W-1:0] user_im_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      user_valid_q <= 1'b0;
    end else begin
      user_valid_q <= ramp_valid && ramp.last_port && !ctx_flush[ramp.ctx];
    end
  end

  // Add the stream sum to the user's sum
  always_ff @(posedge clk) begin
    if (ramp_valid) begin
      user_ctx_q      <= ramp.ctx;
      user_tag_q.user <= ramp.user;
      user_tag_q.pidx <= ramp.pidx;
      user_shift_q    <= ramp.shift;
      user_re_q       <= (ramp.port == '0) ? ramp.re : user_re_q + ramp.re;
      user_im_q       <= (ramp.port == '0) ? ramp.im : user_im_q + ramp.im;
    end
  end

  // --------------------------------------------------------------------------
  // Angle and phase step
  // --------------------------------------------------------------------------
  logic                      cordic_valid;
  ctx_t                      cordic_ctx;
  cordic_tag_t               cordic_tag;
  phase_t                    cordic_phase;
  logic        [NUM_CTX-1:0] cordic_busy;

  tce_stats_cordic_vec #(
      .tag_t(cordic_tag_t)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctx_flush),
      .in_valid (user_valid_q && !ctx_flush[user_ctx_q]),
      .in_ctx   (user_ctx_q),
      .in_tag   (user_tag_q),
      .in_re    (user_re_q),
      .in_im    (user_im_q),
      .in_shift (user_shift_q),
      .out_valid(cordic_valid),
      .out_ctx  (cordic_ctx),
      .out_tag  (cordic_tag),
      .out_phase(cordic_phase),
      .busy     (cordic_busy)
  );

  // Select the user's configuration
  pidx_t first_pidx;
  logic [2:0] layers;

  always_comb begin
    logic [13:0] below;
    logic [ 3:0] count;
    below = ctx_cfg[cordic_ctx].pilot_mask
          & ((14'd1 << ctx_cfg[cordic_ctx].users[cordic_tag.user].sym_first) - 14'd1);
    count = '0;
    for (int i = 0; i < 14; i++) count = count + 4'(below[i]);
    first_pidx = pidx_t'(count);
    layers = ctx_cfg[cordic_ctx].users[cordic_tag.user].layers;
  end

  // Keep the ramp of the first pilot symbol, cleared with every reload
  logic   [NUM_CTX-1:0] keep;
  epoch_t [NUM_CTX-1:0] epoch_q;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      keep[c] = cordic_valid && (cordic_ctx == ctx_t'(c)) && (cordic_tag.pidx == first_pidx);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_timing <= '0;
      epoch_q     <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        epoch_q[c] <= ctx_cfg[c].epoch;
        for (int u = 0; u < MAX_USERS; u++) begin
          for (int p = 0; p < MAX_PORTS; p++) begin
            if (ctx_flush[c] || !ctx_cfg[c].valid || (epoch_q[c] != ctx_cfg[c].epoch)) begin
              port_timing[c][u][p] <= '0;
            end else if (keep[c] && (cordic_tag.user == user_t'(u)) && (p < int'(layers))) begin
              port_timing[c][u][p].valid      <= 1'b1;
              port_timing[c][u][p].phase_step <= cordic_phase;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = cordic_busy[c] || (user_valid_q && (user_ctx_q == ctx_t'(c)));
    end
  end

`ifndef SYNTHESIS
  // Last stream of each user, for the port order check
  logic  order_valid_q;
  ctx_t  order_ctx_q;
  user_t order_user_q;
  port_t order_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_valid_q <= 1'b0;
      order_ctx_q   <= '0;
      order_user_q  <= '0;
      order_port_q  <= '0;
    end else if (ramp_valid) begin
      order_valid_q <= !ramp.last_port;
      order_ctx_q   <= ramp.ctx;
      order_user_q  <= ramp.user;
      order_port_q  <= ramp.port;
    end
  end

  // Assertions
  user_ports_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ramp_valid && (ramp.port != '0) |-> order_valid_q && (order_ctx_q == ramp.ctx)
        && (order_user_q == ramp.user) && (order_port_q + port_t'(1) == ramp.port));
`endif

endmodule
