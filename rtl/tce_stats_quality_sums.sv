// Triple sums of the measurement pass
module tce_stats_quality_sums
  import tce_pkg::*;
  import tce_stats_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  ctx_cfg_t     [NUM_CTX-1:0] ctx_cfg,
    input  logic         [NUM_CTX-1:0] ctx_flush,
    input  logic                       meas_est_valid,
    input  meas_est_t                  meas_est,
    output logic                       sums_valid,
    output triple_sums_t               sums,
    output logic         [NUM_CTX-1:0] busy
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned NUM_GROUPS = (NUM_ANT + GROUP_ANT - 1) / GROUP_ANT;
  localparam int unsigned STREAMS = MAX_USERS * MAX_PORTS;
  localparam int unsigned STREAM_W = $clog2(STREAMS);
  localparam int unsigned PROD_W = 33;
  localparam int unsigned LANE_W = PROD_W + 3;
  localparam int unsigned SUMS_W = $bits(triple_sums_t) - $bits(triple_tag_t);

  typedef logic [STREAM_W-1:0] stream_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [LANE_W-1:0] lane_t;

  typedef struct packed {
    triple_tag_t tag;
    logic        clear;
    logic        final_beat;
    logic        group;
    logic        triple;
  } beat_tag_t;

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

  // Read the anchor and replace it in the same cycle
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

  // Keep the estimate before the anchor
  logic                       older_wr_en;
  stream_t                    older_wr_stream;
  logic                       older_wr_group;
  logic    [GROUP_ANT*32-1:0] older_rd;
  logic                       older_fwd_q;
  logic    [GROUP_ANT*32-1:0] older_fwd_data_q;
  logic    [GROUP_ANT*32-1:0] older;

  tce_ram_1r1w #(
      .WIDTH(GROUP_ANT * 32),
      .DEPTH(STREAMS * 2)
  ) u_older_ram (
      .clk    (clk),
      .wr_en  (older_wr_en),
      .wr_addr({older_wr_stream, older_wr_group}),
      .wr_data(anchor_rd),
      .rd_en  (meas_est_valid && do_corr),
      .rd_addr({stream, meas_est.group}),
      .rd_data(older_rd)
  );

  // The old anchor is written one cycle late, so a read of it in that cycle takes it directly
  always_ff @(posedge clk) begin
    older_fwd_q <= older_wr_en && ({older_wr_stream, older_wr_group} == {stream, meas_est.group});
    older_fwd_data_q <= anchor_rd;
  end

  assign older = older_fwd_q ? older_fwd_data_q : older_rd;

  // --------------------------------------------------------------------------
  // Products of a triple
  // --------------------------------------------------------------------------
  logic      [          2:0] valid_q;
  beat_tag_t                 tag_q   [3];
  cplx16_t   [GROUP_ANT-1:0] h0_q;
  logic                      corr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= meas_est_valid && !ctx_flush[meas_est.ctx];
      for (int s = 1; s < 3; s++) begin
        valid_q[s] <= valid_q[s-1] && !ctx_flush[tag_q[s-1].tag.ctx];
      end
    end
  end

  always_ff @(posedge clk) begin
    tag_q[0].tag.ctx    <= meas_est.ctx;
    tag_q[0].tag.user   <= meas_est.user;
    tag_q[0].tag.port   <= meas_est.port;
    tag_q[0].tag.pidx   <= meas_est.pidx;
    tag_q[0].tag.shift  <= shift;
    tag_q[0].tag.multi  <= ctx_cfg[meas_est.ctx].users[meas_est.user].group_multi;
    tag_q[0].clear      <= meas_est.first;
    tag_q[0].final_beat <= meas_est.last && last_group;
    tag_q[0].group      <= meas_est.group;
    tag_q[0].triple     <= do_corr && run_q[stream];
    corr_q              <= do_corr;
    h0_q                <= meas_est.h;
    for (int s = 1; s < 3; s++) tag_q[s] <= tag_q[s-1];
  end

  assign older_wr_en     = valid_q[0] && corr_q;
  assign older_wr_stream = {tag_q[0].tag.user, tag_q[0].tag.port};
  assign older_wr_group  = tag_q[0].group;

  // Conjugate product and power, exact
  function automatic prod_t conj_re(cplx16_t a, cplx16_t b);
    return PROD_W'($signed(a.re) * $signed(b.re)) + PROD_W'($signed(a.im) * $signed(b.im));
  endfunction

  function automatic prod_t conj_im(cplx16_t a, cplx16_t b);
    return PROD_W'($signed(a.im) * $signed(b.re)) - PROD_W'($signed(a.re) * $signed(b.im));
  endfunction

  lane_t power_q   [GROUP_ANT];
  lane_t weighted_q[GROUP_ANT];
  lane_t lag1_re_q [GROUP_ANT];
  lane_t lag1_im_q [GROUP_ANT];
  lane_t lag2_re_q [GROUP_ANT];
  lane_t lag2_im_q [GROUP_ANT];

  always_ff @(posedge clk) begin
    cplx16_t [GROUP_ANT-1:0] h1;
    cplx16_t [GROUP_ANT-1:0] h2;
    h1 = anchor_rd;
    h2 = older;
    for (int a = 0; a < GROUP_ANT; a++) begin
      if ((a + GROUP_ANT * int'(tag_q[0].group)) < NUM_ANT) begin
        power_q[a] <= LANE_W'(conj_re(h0_q[a], h0_q[a]));
        weighted_q[a] <= LANE_W'(conj_re(
            h0_q[a], h0_q[a]
        )) + (LANE_W'(conj_re(
            h1[a], h1[a]
        )) <<< 2) + LANE_W'(conj_re(
            h2[a], h2[a]
        ));
        lag1_re_q[a] <= LANE_W'(conj_re(h0_q[a], h1[a])) + LANE_W'(conj_re(h1[a], h2[a]));
        lag1_im_q[a] <= LANE_W'(conj_im(h0_q[a], h1[a])) + LANE_W'(conj_im(h1[a], h2[a]));
        lag2_re_q[a] <= LANE_W'(conj_re(h0_q[a], h2[a]));
        lag2_im_q[a] <= LANE_W'(conj_im(h0_q[a], h2[a]));
      end else begin
        power_q[a]    <= '0;
        weighted_q[a] <= '0;
        lag1_re_q[a]  <= '0;
        lag1_im_q[a]  <= '0;
        lag2_re_q[a]  <= '0;
        lag2_im_q[a]  <= '0;
      end
    end
  end

  // Add the lanes
  typedef logic signed [LANE_W+1:0] beat_sum_t;

  beat_sum_t power_sum_q;
  beat_sum_t weighted_sum_q;
  beat_sum_t lag1_re_sum_q;
  beat_sum_t lag1_im_sum_q;
  beat_sum_t lag2_re_sum_q;
  beat_sum_t lag2_im_sum_q;

  function automatic beat_sum_t lanes(lane_t value[GROUP_ANT]);
    beat_sum_t total;
    total = '0;
    for (int a = 0; a < GROUP_ANT; a++) total = total + (LANE_W + 2)'(value[a]);
    return total;
  endfunction

  always_ff @(posedge clk) begin
    power_sum_q    <= lanes(power_q);
    weighted_sum_q <= lanes(weighted_q);
    lag1_re_sum_q  <= lanes(lag1_re_q);
    lag1_im_sum_q  <= lanes(lag1_im_q);
    lag2_re_sum_q  <= lanes(lag2_re_q);
    lag2_im_sum_q  <= lanes(lag2_im_q);
  end

  // --------------------------------------------------------------------------
  // Stream sums
  // --------------------------------------------------------------------------
  logic                      sum_rd_en;
  stream_t                   sum_rd_addr;
  logic         [SUMS_W-1:0] sum_rd_data;
  logic                      sum_wr_en;
  stream_t                   sum_wr_addr;
  logic         [SUMS_W-1:0] sum_wr_data;
  logic                      sum_fwd_q;
  logic         [SUMS_W-1:0] sum_fwd_data_q;
  triple_sums_t              next_sums;

  assign sum_rd_en   = valid_q[1];
  assign sum_rd_addr = {tag_q[1].tag.user, tag_q[1].tag.port};
  assign sum_wr_en   = valid_q[2];
  assign sum_wr_addr = {tag_q[2].tag.user, tag_q[2].tag.port};

  // The sum written in this cycle is newer than the word read in it
  always_ff @(posedge clk) begin
    sum_fwd_q      <= sum_wr_en && (sum_wr_addr == sum_rd_addr);
    sum_fwd_data_q <= sum_wr_data;
  end

  always_comb begin
    logic [SUMS_W-1:0] old;
    old = sum_fwd_q ? sum_fwd_data_q : sum_rd_data;
    next_sums = '0;
    next_sums.tag = tag_q[2].tag;
    if (!tag_q[2].clear) begin
      {next_sums.triples, next_sums.p0, next_sums.pw, next_sums.b_re, next_sums.b_im,
       next_sums.c_re, next_sums.c_im} = old;
    end
    if (tag_q[2].triple) begin
      next_sums.p0   = next_sums.p0 + SUM_W'(power_sum_q);
      next_sums.pw   = next_sums.pw + SUM_W'(weighted_sum_q);
      next_sums.b_re = next_sums.b_re + SUM_W'(lag1_re_sum_q);
      next_sums.b_im = next_sums.b_im + SUM_W'(lag1_im_sum_q);
      next_sums.c_re = next_sums.c_re + SUM_W'(lag2_re_sum_q);
      next_sums.c_im = next_sums.c_im + SUM_W'(lag2_im_sum_q);
      if ((NUM_GROUPS == 1) || tag_q[2].group) next_sums.triples = next_sums.triples + 1'b1;
    end
  end

  assign sum_wr_data = {
    next_sums.triples,
    next_sums.p0,
    next_sums.pw,
    next_sums.b_re,
    next_sums.b_im,
    next_sums.c_re,
    next_sums.c_im
  };

  tce_ram_1r1w #(
      .WIDTH(SUMS_W),
      .DEPTH(STREAMS)
  ) u_sum_ram (
      .clk    (clk),
      .wr_en  (sum_wr_en),
      .wr_addr(sum_wr_addr),
      .wr_data(sum_wr_data),
      .rd_en  (sum_rd_en),
      .rd_addr(sum_rd_addr),
      .rd_data(sum_rd_data)
  );

  // Hand the finished sums on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums_valid <= 1'b0;
    end else begin
      sums_valid <= valid_q[2] && tag_q[2].final_beat && !ctx_flush[tag_q[2].tag.ctx];
    end
  end

  always_ff @(posedge clk) begin
    sums <= next_sums;
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = sums_valid && (sums.tag.ctx == ctx_t'(c));
      for (int s = 0; s < 3; s++) begin
        if (valid_q[s] && tag_q[s].tag.ctx == ctx_t'(c)) busy[c] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  group_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    meas_est_valid |-> 32'(meas_est.group) < NUM_GROUPS);

  triple_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sum_wr_en && tag_q[2].triple && ((NUM_GROUPS == 1) || tag_q[2].group)
    |-> next_sums.triples != '0);
`endif

endmodule
