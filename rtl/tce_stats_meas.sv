// Measurement stream sums
module tce_stats_meas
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
    output ramp_sum_t                  ramp,
    output logic         [NUM_CTX-1:0] busy
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned NUM_GROUPS = (NUM_ANT + GROUP_ANT - 1) / GROUP_ANT;
  localparam int unsigned STREAMS = MAX_USERS * MAX_PORTS;
  localparam int unsigned STREAM_W = $clog2(STREAMS);
  localparam int unsigned PROD_W = 33;
  localparam int unsigned BEAT_W = PROD_W + 2;
  localparam int unsigned POWER_W = PROD_W + 1;

  typedef logic [STREAM_W-1:0] stream_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [BEAT_W-1:0] beat_sum_t;

  typedef struct packed {
    triple_tag_t tag;
    logic        clear;
    logic        final_beat;
    logic        group;
    logic        moved;
    logic        shifted;
    logic        corr;
    logic        triple;
    logic        last_port;
  } beat_tag_t;

  // Beat sums of the anchor and the estimate before it, kept per antenna group
  typedef struct packed {
    logic [POWER_W-1:0] anchor_power;
    logic [POWER_W-1:0] older_power;
    beat_sum_t          anchor_lag_re;
    beat_sum_t          anchor_lag_im;
  } history_t;

  typedef struct packed {
    logic [TRIPLE_COUNT_W-1:0] triples;
    logic [SUM_W-1:0]          p0;
    logic [SUM_W-1:0]          pw;
    logic signed [SUM_W-1:0]   b_re;
    logic signed [SUM_W-1:0]   b_im;
    logic signed [SUM_W-1:0]   c_re;
    logic signed [SUM_W-1:0]   c_im;
    logic signed [SUM_W-1:0]   ramp_re;
    logic signed [SUM_W-1:0]   ramp_im;
    history_t [NUM_GROUPS-1:0] history;
  } stream_word_t;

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
  logic                    anchor_wr_en;
  logic [GROUP_ANT*32-1:0] anchor_rd;

  assign anchor_wr_en = meas_est_valid && (do_corr || do_anchor) && !ctx_flush[meas_est.ctx];

  tce_ram_1r1w #(
      .WIDTH(GROUP_ANT * 32),
      .DEPTH(STREAMS * 2)
  ) u_anchor_ram (
      .clk    (clk),
      .wr_en  (anchor_wr_en),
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
  // Products of a beat
  // --------------------------------------------------------------------------
  logic      [          2:0] valid_q;
  logic      [          2:0] seen_q;
  beat_tag_t                 tag_q   [3];
  cplx16_t   [GROUP_ANT-1:0] h0_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      seen_q  <= '0;
    end else begin
      valid_q[0] <= meas_est_valid && !ctx_flush[meas_est.ctx];
      seen_q[0]  <= meas_est_valid;
      for (int s = 1; s < 3; s++) begin
        valid_q[s] <= valid_q[s-1] && !ctx_flush[tag_q[s-1].tag.ctx];
        seen_q[s]  <= seen_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    tag_q[0].tag.ctx <= meas_est.ctx;
    tag_q[0].tag.user <= meas_est.user;
    tag_q[0].tag.port <= meas_est.port;
    tag_q[0].tag.pidx <= meas_est.pidx;
    tag_q[0].tag.shift <= shift;
    tag_q[0].tag.multi <= ctx_cfg[meas_est.ctx].users[meas_est.user].group_multi;
    tag_q[0].clear <= meas_est.first;
    tag_q[0].final_beat <= meas_est.last && last_group;
    tag_q[0].group <= meas_est.group;
    tag_q[0].moved <= (do_corr || do_anchor) && !ctx_flush[meas_est.ctx];
    tag_q[0].shifted <= do_corr && !ctx_flush[meas_est.ctx];
    tag_q[0].corr <= do_corr;
    tag_q[0].triple <= do_corr && run_q[stream];
    tag_q[0].last_port  <= 3'(meas_est.port) + 3'd1 >= ctx_cfg[meas_est.ctx].users[meas_est.user].layers;
    h0_q <= meas_est.h;
    for (int s = 1; s < 3; s++) tag_q[s] <= tag_q[s-1];
  end

  assign older_wr_en     = valid_q[0] && tag_q[0].corr;
  assign older_wr_stream = {tag_q[0].tag.user, tag_q[0].tag.port};
  assign older_wr_group  = tag_q[0].group;

  // Conjugate product and power, exact
  function automatic prod_t conj_re(cplx16_t a, cplx16_t b);
    return PROD_W'($signed(a.re) * $signed(b.re)) + PROD_W'($signed(a.im) * $signed(b.im));
  endfunction

  function automatic prod_t conj_im(cplx16_t a, cplx16_t b);
    return PROD_W'($signed(a.im) * $signed(b.re)) - PROD_W'($signed(a.re) * $signed(b.im));
  endfunction

  // The products with h1 and h2 of earlier positions are not formed again.
  // They were this stream's power and lag-S products when h1 and h2 arrived,
  // and the stream word keeps them.
  logic  [PROD_W-1:0] power_q  [GROUP_ANT];
  prod_t              lag1_re_q[GROUP_ANT];
  prod_t              lag1_im_q[GROUP_ANT];
  prod_t              lag2_re_q[GROUP_ANT];
  prod_t              lag2_im_q[GROUP_ANT];

  always_ff @(posedge clk) begin
    cplx16_t [GROUP_ANT-1:0] h1;
    cplx16_t [GROUP_ANT-1:0] h2;
    h1 = anchor_rd;
    h2 = older;
    for (int a = 0; a < GROUP_ANT; a++) begin
      if ((a + GROUP_ANT * int'(tag_q[0].group)) < NUM_ANT) begin
        power_q[a]   <= conj_re(h0_q[a], h0_q[a]);
        lag1_re_q[a] <= conj_re(h0_q[a], h1[a]);
        lag1_im_q[a] <= conj_im(h0_q[a], h1[a]);
        lag2_re_q[a] <= conj_re(h0_q[a], h2[a]);
        lag2_im_q[a] <= conj_im(h0_q[a], h2[a]);
      end else begin
        power_q[a]   <= '0;
        lag1_re_q[a] <= '0;
        lag1_im_q[a] <= '0;
        lag2_re_q[a] <= '0;
        lag2_im_q[a] <= '0;
      end
    end
  end

  // Add the lanes
  logic      [POWER_W-1:0] power_sum_q;
  beat_sum_t               lag1_re_sum_q;
  beat_sum_t               lag1_im_sum_q;
  beat_sum_t               lag2_re_sum_q;
  beat_sum_t               lag2_im_sum_q;

  function automatic beat_sum_t lanes(prod_t value[GROUP_ANT]);
    beat_sum_t total;
    total = '0;
    for (int a = 0; a < GROUP_ANT; a++) total = total + BEAT_W'(value[a]);
    return total;
  endfunction

  always_ff @(posedge clk) begin
    logic [POWER_W-1:0] power;
    power = '0;
    for (int a = 0; a < GROUP_ANT; a++) power = power + POWER_W'(power_q[a]);
    power_sum_q   <= power;
    lag1_re_sum_q <= lanes(lag1_re_q);
    lag1_im_sum_q <= lanes(lag1_im_q);
    lag2_re_sum_q <= lanes(lag2_re_q);
    lag2_im_sum_q <= lanes(lag2_im_q);
  end

  // --------------------------------------------------------------------------
  // Stream sums
  // --------------------------------------------------------------------------
  logic         sum_rd_en;
  stream_t      sum_rd_addr;
  stream_word_t sum_rd_data;
  logic         sum_wr_en;
  stream_t      sum_wr_addr;
  stream_word_t sum_wr_data;
  logic         sum_fwd_q;
  stream_word_t sum_fwd_data_q;

  // The history follows the anchor RAMs, which a flush stops only at the
  // input. Every beat therefore writes its word back, and only its sums obey
  // a flush in a later stage.
  assign sum_rd_en   = seen_q[1];
  assign sum_rd_addr = {tag_q[1].tag.user, tag_q[1].tag.port};
  assign sum_wr_en   = seen_q[2];
  assign sum_wr_addr = {tag_q[2].tag.user, tag_q[2].tag.port};

  // The word written in this cycle is newer than the word read in it
  always_ff @(posedge clk) begin
    sum_fwd_q      <= sum_wr_en && (sum_wr_addr == sum_rd_addr);
    sum_fwd_data_q <= sum_wr_data;
  end

  always_comb begin
    stream_word_t old;
    history_t     history;
    old = sum_fwd_q ? sum_fwd_data_q : sum_rd_data;
    sum_wr_data = old;

    // Select the history of the beat's group
    history = old.history[0];
    for (int g = 1; g < NUM_GROUPS; g++) begin
      if (tag_q[2].group == 1'(g)) history = old.history[g];
    end

    // Clear the sums on the first estimate
    if (valid_q[2] && tag_q[2].clear) begin
      sum_wr_data.triples = '0;
      sum_wr_data.p0      = '0;
      sum_wr_data.pw      = '0;
      sum_wr_data.b_re    = '0;
      sum_wr_data.b_im    = '0;
      sum_wr_data.c_re    = '0;
      sum_wr_data.c_im    = '0;
      sum_wr_data.ramp_re = '0;
      sum_wr_data.ramp_im = '0;
    end

    // Add the ramp product
    if (valid_q[2] && tag_q[2].corr) begin
      sum_wr_data.ramp_re = sum_wr_data.ramp_re + SUM_W'(lag1_re_sum_q);
      sum_wr_data.ramp_im = sum_wr_data.ramp_im + SUM_W'(lag1_im_sum_q);
    end

    // Add the triple
    if (valid_q[2] && tag_q[2].triple) begin
      sum_wr_data.p0 = sum_wr_data.p0 + SUM_W'(power_sum_q);
      sum_wr_data.pw = sum_wr_data.pw + SUM_W'(power_sum_q) + (SUM_W'(history.anchor_power) << 2)
          + SUM_W'(history.older_power);
      sum_wr_data.b_re = sum_wr_data.b_re + SUM_W'(lag1_re_sum_q) +
          SUM_W'($signed(history.anchor_lag_re));
      sum_wr_data.b_im = sum_wr_data.b_im + SUM_W'(lag1_im_sum_q) +
          SUM_W'($signed(history.anchor_lag_im));
      sum_wr_data.c_re = sum_wr_data.c_re + SUM_W'(lag2_re_sum_q);
      sum_wr_data.c_im = sum_wr_data.c_im + SUM_W'(lag2_im_sum_q);
      if ((NUM_GROUPS == 1) || tag_q[2].group) sum_wr_data.triples = sum_wr_data.triples + 1'b1;
    end

    // Move the history with the anchors
    if (tag_q[2].shifted) begin
      history.older_power   = history.anchor_power;
      history.anchor_lag_re = lag1_re_sum_q;
      history.anchor_lag_im = lag1_im_sum_q;
    end
    if (tag_q[2].moved) history.anchor_power = power_sum_q;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if ((NUM_GROUPS == 1) || (tag_q[2].group == 1'(g))) sum_wr_data.history[g] = history;
    end
  end

  tce_ram_1r1w #(
      .WIDTH($bits(stream_word_t)),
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
    sums.tag       <= tag_q[2].tag;
    sums.triples   <= sum_wr_data.triples;
    sums.p0        <= sum_wr_data.p0;
    sums.pw        <= sum_wr_data.pw;
    sums.b_re      <= sum_wr_data.b_re;
    sums.b_im      <= sum_wr_data.b_im;
    sums.c_re      <= sum_wr_data.c_re;
    sums.c_im      <= sum_wr_data.c_im;
    ramp.ctx       <= tag_q[2].tag.ctx;
    ramp.user      <= tag_q[2].tag.user;
    ramp.port      <= tag_q[2].tag.port;
    ramp.pidx      <= tag_q[2].tag.pidx;
    ramp.shift     <= tag_q[2].tag.shift;
    ramp.last_port <= tag_q[2].last_port;
    ramp.re        <= sum_wr_data.ramp_re;
    ramp.im        <= sum_wr_data.ramp_im;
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
    valid_q[2] && tag_q[2].triple && ((NUM_GROUPS == 1) || tag_q[2].group)
    |-> sum_wr_data.triples != '0);
`endif

endmodule
