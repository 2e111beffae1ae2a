// Timing ramp measurement
module tce_stats_timing
  import tce_pkg::*;
  import tce_stats_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  ctx_cfg_t         [NUM_CTX-1:0] ctx_cfg,
    input  logic             [NUM_CTX-1:0] ctx_flush,
    input  logic                           meas_est_valid,
    input  meas_est_t                      meas_est,
    output port_timing_tab_t               port_timing,
    output logic                           quality_valid,
    output meas_sums_t                     quality_sums,
    output logic             [NUM_CTX-1:0] busy
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned NUM_GROUPS = (NUM_ANT + GROUP_ANT - 1) / GROUP_ANT;
  localparam int unsigned STREAMS = MAX_USERS * MAX_PORTS;
  localparam int unsigned STREAM_W = $clog2(STREAMS);
  localparam int unsigned ACC_W = 48;
  localparam int unsigned PROD_W = 33;

  localparam int unsigned TRIPLE_W = 5 * ACC_W;

  typedef logic [STREAM_W-1:0] stream_t;

  typedef struct packed {
    ctx_t    ctx;
    user_t   user;
    port_t   port;
    pidx_t   pidx;
    logic    corr;
    logic    clear;
    logic    final_beat;
    logic    group;
    logic [2:0] shift;
    logic    triple;
    logic    multi;
    logic    last_port;
  } beat_tag_t;

  typedef struct packed {
    user_t user;
    pidx_t pidx;
  } cordic_tag_t;

  // --------------------------------------------------------------------------
  // Anchor decision
  // --------------------------------------------------------------------------
  sc_t                   anchor_sc_q    [STREAMS];
  logic    [STREAMS-1:0] anchor_valid_q;
  logic    [STREAMS-1:0] run_q;

  stream_t               stream;
  logic    [        2:0] shift;
  sc_t                   distance;
  logic                  last_group;
  logic                  do_corr;
  logic                  do_skip;
  logic                  do_anchor;

  assign stream = {meas_est.user, meas_est.port};
  assign shift = comb_log2(
      ctx_cfg[meas_est.ctx].users[meas_est.user].comb
  ) + (ctx_cfg[meas_est.ctx].users[meas_est.user].group_multi ? 3'd2 : 3'd0);
  assign distance = meas_est.sc - anchor_sc_q[stream];
  assign last_group = (NUM_GROUPS == 1) || meas_est.group;

  always_comb begin
    do_corr   = 1'b0;
    do_skip   = 1'b0;
    do_anchor = 1'b0;
    if (meas_est.first || !anchor_valid_q[stream]) begin
      do_anchor = 1'b1;
    end else if (distance == (sc_t'(1) << shift)) begin
      do_corr = 1'b1;
    end else if (distance < (sc_t'(1) << shift)) begin
      do_skip = 1'b1;
    end else begin
      do_anchor = 1'b1;
    end
  end

  // Move the anchor on the last group's beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_valid_q <= '0;
      run_q          <= '0;
      for (int s = 0; s < STREAMS; s++) anchor_sc_q[s] <= '0;
    end else if (meas_est_valid && last_group && !do_skip && !ctx_flush[meas_est.ctx]) begin
      anchor_valid_q[stream] <= 1'b1;
      anchor_sc_q[stream]    <= meas_est.sc;
      run_q[stream]          <= do_corr;
    end
  end

  // Anchor estimates, read and replaced in the same cycle
  logic [GROUP_ANT*32-1:0] anchor_rd;

  tce_ram_1r1w #(
      .WIDTH(GROUP_ANT * 32),
      .DEPTH(STREAMS * 2)
  ) u_anchor_ram (
      .clk    (clk),
      .wr_en  (meas_est_valid && (do_corr || do_anchor)),
      .wr_addr({stream, meas_est.group}),
      .wr_data(meas_est.h),
      .rd_en  (meas_est_valid && do_corr),
      .rd_addr({stream, meas_est.group}),
      .rd_data(anchor_rd)
  );

  // Second anchor, the estimate before the anchor
  logic                       anchor2_wr_en;
  stream_t                    anchor2_wr_stream;
  logic                       anchor2_wr_group;
  logic    [GROUP_ANT*32-1:0] anchor2_rd;
  logic                       anchor2_fwd_q;
  logic    [GROUP_ANT*32-1:0] anchor2_fwd_data_q;
  logic    [GROUP_ANT*32-1:0] anchor2;

  tce_ram_1r1w #(
      .WIDTH(GROUP_ANT * 32),
      .DEPTH(STREAMS * 2)
  ) u_anchor2_ram (
      .clk    (clk),
      .wr_en  (anchor2_wr_en),
      .wr_addr({anchor2_wr_stream, anchor2_wr_group}),
      .wr_data(anchor_rd),
      .rd_en  (meas_est_valid && do_corr),
      .rd_addr({stream, meas_est.group}),
      .rd_data(anchor2_rd)
  );

  // The old anchor is written one cycle late, so a read of it in that cycle takes it directly
  always_ff @(posedge clk) begin
    anchor2_fwd_q      <= anchor2_wr_en && ({anchor2_wr_stream, anchor2_wr_group} == {stream, meas_est.group});
    anchor2_fwd_data_q <= anchor_rd;
  end

  assign anchor2 = anchor2_fwd_q ? anchor2_fwd_data_q : anchor2_rd;

  // --------------------------------------------------------------------------
  // Correlation products
  // --------------------------------------------------------------------------
  logic        [          2:0] valid_q;
  beat_tag_t                   tag_q       [        3];
  cplx16_t     [GROUP_ANT-1:0] h1_q;
  logic signed [   PROD_W-1:0] prod_re_q   [GROUP_ANT];
  logic signed [   PROD_W-1:0] prod_im_q   [GROUP_ANT];
  logic signed [   PROD_W+1:0] corr_re_q;
  logic signed [   PROD_W+1:0] corr_im_q;
  logic signed [   PROD_W-1:0] prod2_re_q  [GROUP_ANT];
  logic signed [   PROD_W-1:0] prod2_im_q  [GROUP_ANT];
  logic        [   PROD_W-1:0] power_q     [GROUP_ANT];
  logic signed [   PROD_W+1:0] corr2_re_q;
  logic signed [   PROD_W+1:0] corr2_im_q;
  logic        [   PROD_W+1:0] power_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= meas_est_valid && !ctx_flush[meas_est.ctx];
      for (int s = 1; s < 3; s++) begin
        valid_q[s] <= valid_q[s-1] && !ctx_flush[tag_q[s-1].ctx];
      end
    end
  end

  always_ff @(posedge clk) begin
    tag_q[0].ctx <= meas_est.ctx;
    tag_q[0].user <= meas_est.user;
    tag_q[0].port <= meas_est.port;
    tag_q[0].pidx <= meas_est.pidx;
    tag_q[0].corr <= do_corr;
    tag_q[0].clear <= meas_est.first;
    tag_q[0].final_beat <= meas_est.last && last_group;
    tag_q[0].group <= meas_est.group;
    tag_q[0].shift <= shift;
    tag_q[0].triple <= do_corr && run_q[stream];
    tag_q[0].multi <= ctx_cfg[meas_est.ctx].users[meas_est.user].group_multi;
    tag_q[0].last_port  <= 3'(meas_est.port) + 3'd1 >= ctx_cfg[meas_est.ctx].users[meas_est.user].layers;
    h1_q <= meas_est.h;
    for (int s = 1; s < 3; s++) tag_q[s] <= tag_q[s-1];
  end

  assign anchor2_wr_en     = valid_q[0] && tag_q[0].corr;
  assign anchor2_wr_stream = {tag_q[0].user, tag_q[0].port};
  assign anchor2_wr_group  = tag_q[0].group;

  // Multiply by the conjugate anchor
  always_ff @(posedge clk) begin
    cplx16_t [GROUP_ANT-1:0] anchor;
    anchor = anchor_rd;
    for (int a = 0; a < GROUP_ANT; a++) begin
      if ((a + GROUP_ANT * int'(tag_q[0].group)) < NUM_ANT) begin
        prod_re_q[a] <= PROD_W'($signed(
            h1_q[a].re
        ) * $signed(
            anchor[a].re
        )) + PROD_W'($signed(
            h1_q[a].im
        ) * $signed(
            anchor[a].im
        ));
        prod_im_q[a] <= PROD_W'($signed(
            h1_q[a].im
        ) * $signed(
            anchor[a].re
        )) - PROD_W'($signed(
            h1_q[a].re
        ) * $signed(
            anchor[a].im
        ));
      end else begin
        prod_re_q[a] <= '0;
        prod_im_q[a] <= '0;
      end
    end
  end

  // Form the lag-2S products and the power
  always_ff @(posedge clk) begin
    cplx16_t [GROUP_ANT-1:0] older;
    older = anchor2;
    for (int a = 0; a < GROUP_ANT; a++) begin
      if ((a + GROUP_ANT * int'(tag_q[0].group)) < NUM_ANT) begin
        prod2_re_q[a] <= PROD_W'($signed(
            h1_q[a].re
        ) * $signed(
            older[a].re
        )) + PROD_W'($signed(
            h1_q[a].im
        ) * $signed(
            older[a].im
        ));
        prod2_im_q[a] <= PROD_W'($signed(
            h1_q[a].im
        ) * $signed(
            older[a].re
        )) - PROD_W'($signed(
            h1_q[a].re
        ) * $signed(
            older[a].im
        ));
        power_q[a] <= PROD_W'($signed(
            h1_q[a].re
        ) * $signed(
            h1_q[a].re
        )) + PROD_W'($signed(
            h1_q[a].im
        ) * $signed(
            h1_q[a].im
        ));
      end else begin
        prod2_re_q[a] <= '0;
        prod2_im_q[a] <= '0;
        power_q[a]    <= '0;
      end
    end
  end

  // Add the lanes
  always_ff @(posedge clk) begin
    corr2_re_q <= (PROD_W + 2)'(prod2_re_q[0]) + (PROD_W + 2)'(prod2_re_q[1])
                + (PROD_W + 2)'(prod2_re_q[2]) + (PROD_W + 2)'(prod2_re_q[3]);
    corr2_im_q <= (PROD_W + 2)'(prod2_im_q[0]) + (PROD_W + 2)'(prod2_im_q[1])
                + (PROD_W + 2)'(prod2_im_q[2]) + (PROD_W + 2)'(prod2_im_q[3]);
    power_sum_q <= (PROD_W + 2)'(power_q[0]) + (PROD_W + 2)'(power_q[1])
                 + (PROD_W + 2)'(power_q[2]) + (PROD_W + 2)'(power_q[3]);
  end

  always_ff @(posedge clk) begin
    corr_re_q <= (PROD_W + 2)'(prod_re_q[0]) + (PROD_W + 2)'(prod_re_q[1])
               + (PROD_W + 2)'(prod_re_q[2]) + (PROD_W + 2)'(prod_re_q[3]);
    corr_im_q <= (PROD_W + 2)'(prod_im_q[0]) + (PROD_W + 2)'(prod_im_q[1])
               + (PROD_W + 2)'(prod_im_q[2]) + (PROD_W + 2)'(prod_im_q[3]);
  end

  // --------------------------------------------------------------------------
  // Correlation sums
  // --------------------------------------------------------------------------
  logic                      acc_rd_en;
  stream_t                   acc_rd_addr;
  logic        [2*ACC_W-1:0] acc_rd_data;
  logic                      acc_wr_en;
  stream_t                   acc_wr_addr;
  logic        [2*ACC_W-1:0] acc_wr_data;
  logic                      acc_fwd_q;
  logic        [2*ACC_W-1:0] acc_fwd_data_q;
  logic signed [  ACC_W-1:0] sum_re;
  logic signed [  ACC_W-1:0] sum_im;

  assign acc_rd_en   = valid_q[1];
  assign acc_rd_addr = {tag_q[1].user, tag_q[1].port};

  // The sum written in this cycle is newer than the word read in it
  always_ff @(posedge clk) begin
    acc_fwd_q      <= acc_wr_en && (acc_wr_addr == acc_rd_addr);
    acc_fwd_data_q <= acc_wr_data;
  end

  always_comb begin
    logic [2*ACC_W-1:0] old;
    old = acc_fwd_q ? acc_fwd_data_q : acc_rd_data;
    if (tag_q[2].clear) begin
      sum_re = '0;
      sum_im = '0;
    end else begin
      sum_re = $signed(old[ACC_W-1:0]);
      sum_im = $signed(old[2*ACC_W-1:ACC_W]);
    end
    if (tag_q[2].corr) begin
      sum_re = sum_re + ACC_W'(corr_re_q);
      sum_im = sum_im + ACC_W'(corr_im_q);
    end
  end

  assign acc_wr_en   = valid_q[2];
  assign acc_wr_addr = {tag_q[2].user, tag_q[2].port};
  assign acc_wr_data = {sum_im, sum_re};

  tce_ram_1r1w #(
      .WIDTH(2 * ACC_W),
      .DEPTH(STREAMS)
  ) u_acc_ram (
      .clk    (clk),
      .wr_en  (acc_wr_en),
      .wr_addr(acc_wr_addr),
      .wr_data(acc_wr_data),
      .rd_en  (acc_rd_en),
      .rd_addr(acc_rd_addr),
      .rd_data(acc_rd_data)
  );

  // Triple sums Q0, Q1 and Q2
  logic                      triple_wr_en;
  logic       [TRIPLE_W-1:0] triple_rd_data;
  logic       [TRIPLE_W-1:0] triple_wr_data;
  logic                      triple_fwd_q;
  logic       [TRIPLE_W-1:0] triple_fwd_data_q;
  logic       [TRIPLE_W-1:0] triple_old;
  meas_sums_t                triple_sum;

  always_ff @(posedge clk) begin
    triple_fwd_q      <= triple_wr_en && (acc_wr_addr == acc_rd_addr);
    triple_fwd_data_q <= triple_wr_data;
  end

  always_comb begin
    triple_old = triple_fwd_q ? triple_fwd_data_q : triple_rd_data;
    triple_sum = '0;
    triple_sum.ctx = tag_q[2].ctx;
    triple_sum.user = tag_q[2].user;
    triple_sum.port = tag_q[2].port;
    triple_sum.pidx = tag_q[2].pidx;
    triple_sum.shift = tag_q[2].shift;
    triple_sum.multi = tag_q[2].multi;
    if (!tag_q[2].clear) begin
      {triple_sum.q2_im, triple_sum.q2_re, triple_sum.q1_im, triple_sum.q1_re, triple_sum.q0} =
          triple_old;
    end
    if (tag_q[2].triple) begin
      triple_sum.q0 = triple_sum.q0 + ACC_W'(power_sum_q);
      triple_sum.q1_re = triple_sum.q1_re + ACC_W'(corr_re_q);
      triple_sum.q1_im = triple_sum.q1_im + ACC_W'(corr_im_q);
      triple_sum.q2_re = triple_sum.q2_re + ACC_W'(corr2_re_q);
      triple_sum.q2_im = triple_sum.q2_im + ACC_W'(corr2_im_q);
    end
  end

  assign triple_wr_en = valid_q[2];
  assign triple_wr_data = {
    triple_sum.q2_im, triple_sum.q2_re, triple_sum.q1_im, triple_sum.q1_re, triple_sum.q0
  };

  tce_ram_1r1w #(
      .WIDTH(TRIPLE_W),
      .DEPTH(STREAMS)
  ) u_triple_ram (
      .clk    (clk),
      .wr_en  (triple_wr_en),
      .wr_addr(acc_wr_addr),
      .wr_data(triple_wr_data),
      .rd_en  (acc_rd_en),
      .rd_addr(acc_rd_addr),
      .rd_data(triple_rd_data)
  );

  // Hand the finished sums to the SNR and delay spread
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quality_valid <= 1'b0;
    end else begin
      quality_valid <= valid_q[2] && tag_q[2].final_beat && !ctx_flush[tag_q[2].ctx];
    end
  end

  always_ff @(posedge clk) begin
    quality_sums <= triple_sum;
  end

  // --------------------------------------------------------------------------
  // User sums over the ports
  // --------------------------------------------------------------------------
  // The last estimates of a user's ports leave tce_ls on one beat in port
  // order, so one running sum covers every user.
  logic                    stream_done;
  logic signed [ACC_W-1:0] user_re_q;
  logic signed [ACC_W-1:0] user_im_q;
  logic signed [ACC_W-1:0] user_re;
  logic signed [ACC_W-1:0] user_im;

  assign stream_done = valid_q[2] && tag_q[2].final_beat && !ctx_flush[tag_q[2].ctx];

  always_comb begin
    if (tag_q[2].port == '0) begin
      user_re = sum_re;
      user_im = sum_im;
    end else begin
      user_re = user_re_q + sum_re;
      user_im = user_im_q + sum_im;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_done) begin
      user_re_q <= user_re;
      user_im_q <= user_im;
    end
  end

  // --------------------------------------------------------------------------
  // Angle and phase step
  // --------------------------------------------------------------------------
  cordic_tag_t               cordic_in_tag;
  logic                      cordic_valid;
  ctx_t                      cordic_ctx;
  cordic_tag_t               cordic_tag;
  phase_t                    cordic_phase;
  logic        [NUM_CTX-1:0] cordic_busy;

  assign cordic_in_tag.user = tag_q[2].user;
  assign cordic_in_tag.pidx = tag_q[2].pidx;

  tce_stats_cordic_vec #(
      .tag_t(cordic_tag_t)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctx_flush),
      .in_valid (stream_done && tag_q[2].last_port),
      .in_ctx   (tag_q[2].ctx),
      .in_tag   (cordic_in_tag),
      .in_re    (user_re),
      .in_im    (user_im),
      .in_shift (tag_q[2].shift),
      .out_valid(cordic_valid),
      .out_ctx  (cordic_ctx),
      .out_tag  (cordic_tag),
      .out_phase(cordic_phase),
      .busy     (cordic_busy)
  );

  // Pilot index of the user's first pilot symbol
  pidx_t first_pidx;

  always_comb begin
    logic [13:0] below;
    logic [ 3:0] count;
    below = ctx_cfg[cordic_ctx].pilot_mask
          & ((14'd1 << ctx_cfg[cordic_ctx].users[cordic_tag.user].sym_first) - 14'd1);
    count = '0;
    for (int i = 0; i < 14; i++) count = count + 4'(below[i]);
    first_pidx = pidx_t'(count);
  end

  // Keep the ramp of the first pilot symbol, cleared with every reload
  epoch_t [NUM_CTX-1:0] epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_timing <= '0;
      epoch_q     <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        epoch_q[c] <= ctx_cfg[c].epoch;
        if (ctx_flush[c] || !ctx_cfg[c].valid || (epoch_q[c] != ctx_cfg[c].epoch)) begin
          port_timing[c] <= '0;
        end else if (cordic_valid && (cordic_ctx == ctx_t'(c))
                     && (cordic_tag.pidx == first_pidx)) begin
          for (int p = 0; p < MAX_PORTS; p++) begin
            if (p < int'(ctx_cfg[c].users[cordic_tag.user].layers)) begin
              port_timing[c][cordic_tag.user][p].valid      <= 1'b1;
              port_timing[c][cordic_tag.user][p].phase_step <= cordic_phase;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = cordic_busy[c] || (quality_valid && (quality_sums.ctx == ctx_t'(c)));
      for (int s = 0; s < 3; s++) begin
        if (valid_q[s] && tag_q[s].ctx == ctx_t'(c)) busy[c] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Last stream of each user, for the port order check
  logic  done_valid_q;
  ctx_t  done_ctx_q;
  user_t done_user_q;
  port_t done_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_ctx_q   <= '0;
      done_user_q  <= '0;
      done_port_q  <= '0;
    end else if (stream_done) begin
      done_valid_q <= !tag_q[2].last_port;
      done_ctx_q   <= tag_q[2].ctx;
      done_user_q  <= tag_q[2].user;
      done_port_q  <= tag_q[2].port;
    end
  end

  // Assertions
  group_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    meas_est_valid |-> 32'(meas_est.group) < NUM_GROUPS);

  user_ports_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    stream_done && (tag_q[2].port != '0) |-> done_valid_q && (done_ctx_q == tag_q[2].ctx)
        && (done_user_q == tag_q[2].user) && (done_port_q + port_t'(1) == tag_q[2].port));
`endif

endmodule
