// Segment sums of the channel estimates
module tce_stats_chan
  import tce_pkg::*;
#(
    parameter tce_cfg_t    CFG         = TCE_CFG,
    parameter int unsigned CHAN_WORD_W = MAX_ANT * 2 * 21 + 40
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  ctx_cfg_t    [    NUM_CTX-1:0]      ctx_cfg,
    input  logic        [    NUM_CTX-1:0]      ctx_flush,
    input  logic                               pass_done,
    input  logic                               fin_waiting,
    input  logic                               chan_est_valid,
    output logic                               chan_est_ready,
    input  chan_pair_t                         chan_est,
    output logic                               seg_req_valid,
    output seg_rd_req_t                        seg_req,
    input  logic                               seg_req_grant,
    input  seg_entry_t                         seg_entry,
    output logic                               head_valid,
    output ctx_t                               head_ctx,
    output pidx_t                              head_pidx,
    output seg_t                               head_seg,
    output logic        [ MAX_LAYERS-1:0][4:0] head_count,
    output logic        [ MAX_LAYERS-1:0]      head_fault,
    input  logic                               head_release,
    input  logic                               fin_rd_en,
    input  logic        [            1:0]      fin_rd_layer,
    output logic        [CHAN_WORD_W-1:0]      fin_rd_data,
    output logic        [    NUM_CTX-1:0]      busy
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned WINDOW = 8;
  localparam int unsigned WSLOT_W = $clog2(WINDOW);
  localparam int unsigned S1_W = 21;
  localparam int unsigned S2_W = 40;
  localparam int unsigned GEN_W = 3;

  typedef logic [WSLOT_W-1:0] slot_t;
  typedef logic [GEN_W-1:0] gen_t;

  typedef struct packed {
    slot_t                      slot;
    logic [1:0]                 layer;
    gen_t                       gen;
    logic                       fault;
    logic                       two;
    cplx16_t [1:0][MAX_ANT-1:0] h;
  } beat_t;

  // --------------------------------------------------------------------------
  // Window of segments
  // --------------------------------------------------------------------------
  logic       [WINDOW-1:0]                      slot_valid_q;
  seg_t                                         slot_seg_q   [WINDOW];
  seg_entry_t                                   slot_entry_q [WINDOW];
  logic       [WINDOW-1:0][MAX_LAYERS-1:0][4:0] slot_count_q;
  logic       [WINDOW-1:0][MAX_LAYERS-1:0]      slot_fault_q;
  slot_t                                        head_q;
  slot_t                                        tail_q;
  logic       [ WSLOT_W:0]                      used_q;

  logic                                         pass_q;
  ctx_t                                         pass_ctx_q;
  pidx_t                                        pass_pidx_q;
  seg_t                                         fill_seg_q;
  logic                                         fill_wait_q;
  gen_t                                         gen_q;

  logic                                         flush_pass;
  logic                                         start_pass;
  logic                                         same_pass;

  // Segments close by count, so last and sym are not read, and the second
  // estimate of a pair shares the tags of the first.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                         unused_tags;
  /* verilator lint_on UNUSEDSIGNAL */
  chan_est_t                                    est;

  assign est = chan_est.est[0];
  assign unused_tags = ^{
    est.last,
    est.sym,
    chan_est.est[1].ctx,
    chan_est.est[1].user,
    chan_est.est[1].port,
    chan_est.est[1].pidx,
    chan_est.est[1].sym,
    chan_est.est[1].sc,
    chan_est.est[1].first,
    chan_est.est[1].last,
    chan_est.est[1].fault
  };
  logic window_empty;
  logic need_fill;
  logic stray;
  logic take;

  assign flush_pass   = pass_q && ctx_flush[pass_ctx_q];
  assign window_empty = (used_q == '0) && !fill_wait_q;
  // A second first estimate of a stream starts a new pass, even with the tags
  // of the last one. One pass is started for each pass the records finish,
  // so that the window never holds two passes.
  localparam int unsigned STREAMS = MAX_USERS * MAX_PORTS;

  logic [STREAMS-1:0] seen_q;
  logic               started_q;
  logic               done_q;
  logic               repeat_first;

  assign repeat_first = est.first && seen_q[{est.user, est.port}];
  assign same_pass = pass_q && est.ctx == pass_ctx_q && est.pidx == pass_pidx_q && !repeat_first;
  assign start_pass   = chan_est_valid && !ctx_flush[est.ctx] && !same_pass
                     && window_empty && !flush_pass && !started_q;

  // --------------------------------------------------------------------------
  // Find the segment and layer of a beat
  // --------------------------------------------------------------------------
  logic        hit;
  slot_t       hit_slot;
  logic  [1:0] hit_layer;
  logic        hit_layer_ok;
  sc_t         tail_end;

  always_comb begin
    hit          = 1'b0;
    hit_slot     = '0;
    hit_layer    = '0;
    hit_layer_ok = 1'b0;
    for (int s = 0; s < WINDOW; s++) begin
      sc_t first;
      sc_t last;
      first = sc_t'(12 * int'(slot_entry_q[s].prb_first));
      last  = first + sc_t'(12 * int'(slot_entry_q[s].prb_count));
      if (slot_valid_q[s] && est.sc >= first && est.sc < last) begin
        hit      = 1'b1;
        hit_slot = slot_t'(s);
      end
    end
    for (int l = MAX_LAYERS - 1; l >= 0; l--) begin
      if (slot_entry_q[hit_slot].layer_valid[l]
          && slot_entry_q[hit_slot].layer_user[l] == est.user
          && slot_entry_q[hit_slot].layer_port[l] == est.port) begin
        hit_layer    = 2'(l);
        hit_layer_ok = 1'b1;
      end
    end
  end

  // End of the newest segment in the window
  always_comb begin
    slot_t last_slot;
    last_slot = tail_q - slot_t'(1);
    tail_end  = sc_t'(12 * (int'(slot_entry_q[last_slot].prb_first)
                          + int'(slot_entry_q[last_slot].prb_count)));
  end

  // Fetch entries only up to the segment of a waiting beat, so that a pass
  // never holds segments that no beat will fill. An empty window is refilled
  // only while the records wait for a channel segment, because a beat that
  // comes then could belong to the next pass with the same tags.
  assign need_fill = chan_est_valid && same_pass && !hit && !fill_wait_q && !flush_pass
                  && (used_q < (WSLOT_W + 1)'(WINDOW))
                  && (9'(fill_seg_q) < ctx_cfg[pass_ctx_q].num_seg)
                  && ((used_q == '0) || (est.sc >= tail_end))
                  && ((used_q != '0) || fin_waiting);

  // A beat below the newest segment that no slot holds cannot occur
  assign stray = chan_est_valid && same_pass && !hit && !fill_wait_q && (used_q != '0)
              && (est.sc < tail_end);

  assign seg_req_valid = need_fill;
  assign seg_req.ctx = pass_ctx_q;
  assign seg_req.seg = fill_seg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q       <= 1'b0;
      pass_ctx_q   <= '0;
      pass_pidx_q  <= '0;
      fill_seg_q   <= '0;
      fill_wait_q  <= 1'b0;
      done_q       <= 1'b0;
      gen_q        <= '0;
      slot_valid_q <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      used_q       <= '0;
    end else if (flush_pass) begin
      pass_q       <= 1'b0;
      fill_wait_q  <= 1'b0;
      done_q       <= 1'b0;
      gen_q        <= gen_q + gen_t'(1);
      slot_valid_q <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      used_q       <= '0;
    end else begin
      if (start_pass) begin
        pass_q      <= 1'b1;
        pass_ctx_q  <= est.ctx;
        pass_pidx_q <= est.pidx;
        fill_seg_q  <= '0;
      end
      if (seg_req_valid && seg_req_grant) fill_wait_q <= 1'b1;
      if (fill_wait_q) begin
        fill_wait_q          <= 1'b0;
        slot_valid_q[tail_q] <= 1'b1;
        tail_q               <= tail_q + slot_t'(1);
        fill_seg_q           <= fill_seg_q + seg_t'(1);
      end
      if (pass_done) done_q <= 1'b1;
      if ((pass_done || done_q) && window_empty && !start_pass) begin
        pass_q <= 1'b0;
        done_q <= 1'b0;
      end
      if (start_pass) done_q <= 1'b0;
      if (head_release) begin
        slot_valid_q[head_q] <= 1'b0;
        head_q               <= head_q + slot_t'(1);
      end
      used_q <= used_q + (WSLOT_W + 1)'(fill_wait_q) - (WSLOT_W + 1)'(head_release);
    end
  end

  // Streams seen in the pass, and whether the pass the records work on has a
  // channel pass already
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q    <= '0;
      started_q <= 1'b0;
    end else begin
      if (start_pass) begin
        seen_q    <= '0;
        started_q <= 1'b1;
      end else if (take && est.first) begin
        seen_q[{est.user, est.port}] <= 1'b1;
      end
      if (pass_done || flush_pass) started_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_wait_q) begin
      slot_seg_q[tail_q]   <= fill_seg_q;
      slot_entry_q[tail_q] <= seg_entry;
    end
  end

  assign take = chan_est_valid && same_pass && !flush_pass && hit && hit_layer_ok;
  assign chan_est_ready = take || (chan_est_valid && ctx_flush[est.ctx]);

  // --------------------------------------------------------------------------
  // Estimates of the window's layers
  // --------------------------------------------------------------------------
  logic  push;
  beat_t push_beat;

  assign push = take && hit && hit_layer_ok;

  always_comb begin
    push_beat.slot  = hit_slot;
    push_beat.layer = hit_layer;
    push_beat.gen   = gen_q;
    push_beat.fault = est.fault || (chan_est.two && chan_est.est[1].fault);
    push_beat.two   = chan_est.two;
    push_beat.h[0]  = est.h;
    push_beat.h[1]  = chan_est.two ? chan_est.est[1].h : '0;
  end

  // Register the beat, antennas of the build only
  logic                       d1_valid_q;
  beat_t                      d1_beat_q;
  logic                       d2_valid_q;
  beat_t                      d2_beat_q;
  cplx16_t [1:0][MAX_ANT-1:0] d2_h_q;

  always_ff @(posedge clk) begin
    d1_beat_q <= push_beat;
    d2_beat_q <= d1_beat_q;
    for (int k = 0; k < 2; k++) begin
      for (int a = 0; a < MAX_ANT; a++) begin
        d2_h_q[k][a] <= (a < NUM_ANT) ? d1_beat_q.h[k][a] : '0;
      end
    end
  end

  // Square both estimates, and add the pair per antenna
  logic                   d3_valid_q;
  beat_t                  d3_beat_q;
  logic signed [S1_W-1:0] d3_h_re_q   [MAX_ANT];
  logic signed [S1_W-1:0] d3_h_im_q   [MAX_ANT];
  logic        [    32:0] d3_sq_q     [MAX_ANT];
  logic                   d4_valid_q;
  // Only the tags of the last stage's beat are used, its sums are in d4_h_*.
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t                  d4_beat_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [S1_W-1:0] d4_h_re_q   [MAX_ANT];
  logic signed [S1_W-1:0] d4_h_im_q   [MAX_ANT];
  logic        [S2_W-1:0] d4_energy_q;

  always_ff @(posedge clk) begin
    for (int a = 0; a < MAX_ANT; a++) begin
      logic [31:0] sq0;
      logic [31:0] sq1;
      sq0 = 32'($signed(d2_h_q[0][a].re) * $signed(d2_h_q[0][a].re)) +
          32'($signed(d2_h_q[0][a].im) * $signed(d2_h_q[0][a].im));
      sq1 = 32'($signed(d2_h_q[1][a].re) * $signed(d2_h_q[1][a].re)) +
          32'($signed(d2_h_q[1][a].im) * $signed(d2_h_q[1][a].im));
      d3_sq_q[a]   <= 33'(sq0) + 33'(sq1);
      d3_h_re_q[a] <= S1_W'($signed(d2_h_q[0][a].re)) + S1_W'($signed(d2_h_q[1][a].re));
      d3_h_im_q[a] <= S1_W'($signed(d2_h_q[0][a].im)) + S1_W'($signed(d2_h_q[1][a].im));
    end
    d3_beat_q <= d2_beat_q;
  end

  always_ff @(posedge clk) begin
    logic [S2_W-1:0] total;
    total = '0;
    for (int a = 0; a < MAX_ANT; a++) total = total + S2_W'(d3_sq_q[a]);
    d4_energy_q <= total;
    d4_beat_q   <= d3_beat_q;
    d4_h_re_q   <= d3_h_re_q;
    d4_h_im_q   <= d3_h_im_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
      d3_valid_q <= 1'b0;
      d4_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= push;
      d2_valid_q <= d1_valid_q;
      d3_valid_q <= d2_valid_q;
      d4_valid_q <= d3_valid_q;
    end
  end

  // --------------------------------------------------------------------------
  // Accumulate into the window
  // --------------------------------------------------------------------------
  logic [    WSLOT_W+1:0] acc_rd_addr;
  logic [CHAN_WORD_W-1:0] acc_rd_data;
  logic                   acc_wr_en;
  logic [    WSLOT_W+1:0] acc_wr_addr;
  logic [CHAN_WORD_W-1:0] acc_wr_data;
  logic                   acc_fwd_q;
  logic [CHAN_WORD_W-1:0] acc_fwd_data_q;
  logic                   acc_live;

  assign acc_rd_addr = {d3_beat_q.slot, d3_beat_q.layer};
  assign acc_wr_addr = {d4_beat_q.slot, d4_beat_q.layer};
  assign acc_live    = d4_valid_q && (d4_beat_q.gen == gen_q) && !flush_pass;
  assign acc_wr_en   = acc_live;

  // The word written in this cycle is newer than the word read in it
  always_ff @(posedge clk) begin
    acc_fwd_q      <= acc_wr_en && (acc_wr_addr == acc_rd_addr);
    acc_fwd_data_q <= acc_wr_data;
  end

  always_comb begin
    logic [CHAN_WORD_W-1:0] old;
    logic                   fresh;
    fresh = slot_count_q[d4_beat_q.slot][d4_beat_q.layer] == '0;
    old   = acc_fwd_q ? acc_fwd_data_q : acc_rd_data;
    if (fresh) old = '0;
    for (int a = 0; a < MAX_ANT; a++) begin
      logic signed [S1_W-1:0] re;
      logic signed [S1_W-1:0] im;
      re                              = $signed(old[2*a*S1_W+:S1_W]);
      im                              = $signed(old[(2*a+1)*S1_W+:S1_W]);
      acc_wr_data[2*a*S1_W+:S1_W]     = re + d4_h_re_q[a];
      acc_wr_data[(2*a+1)*S1_W+:S1_W] = im + d4_h_im_q[a];
    end
    acc_wr_data[CHAN_WORD_W-1-:S2_W] = old[CHAN_WORD_W-1-:S2_W] + d4_energy_q;
  end

  tce_ram_1r1w #(
      .WIDTH(CHAN_WORD_W),
      .DEPTH(WINDOW * MAX_LAYERS)
  ) u_acc_ram (
      .clk    (clk),
      .wr_en  (acc_wr_en),
      .wr_addr(acc_wr_addr),
      .wr_data(acc_wr_data),
      .rd_en  (d3_valid_q),
      .rd_addr(acc_rd_addr),
      .rd_data(acc_rd_data)
  );

  // A second copy serves the finisher's reads
  tce_ram_1r1w #(
      .WIDTH(CHAN_WORD_W),
      .DEPTH(WINDOW * MAX_LAYERS)
  ) u_fin_ram (
      .clk    (clk),
      .wr_en  (acc_wr_en),
      .wr_addr(acc_wr_addr),
      .wr_data(acc_wr_data),
      .rd_en  (fin_rd_en),
      .rd_addr({head_q, fin_rd_layer}),
      .rd_data(fin_rd_data)
  );

  // Counts and faults per slot and layer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count_q <= '0;
      slot_fault_q <= '0;
    end else begin
      if (fill_wait_q) begin
        slot_count_q[tail_q] <= '0;
        slot_fault_q[tail_q] <= '0;
      end
      if (acc_live) begin
        slot_count_q[d4_beat_q.slot][d4_beat_q.layer]
          <= slot_count_q[d4_beat_q.slot][d4_beat_q.layer] + 5'd1 + 5'(d4_beat_q.two);
        if (d4_beat_q.fault) slot_fault_q[d4_beat_q.slot][d4_beat_q.layer] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Head of the window
  // --------------------------------------------------------------------------
  assign head_valid = slot_valid_q[head_q] && !flush_pass;
  assign head_ctx   = pass_ctx_q;
  assign head_pidx  = pass_pidx_q;
  assign head_seg   = slot_seg_q[head_q];
  assign head_count = slot_count_q[head_q];
  assign head_fault = slot_fault_q[head_q];

  // Segments held in the window keep the pass busy
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = pass_q && !window_empty && (pass_ctx_q == ctx_t'(c));
    end
  end

`ifndef SYNTHESIS
  // Assertions
  chan_est_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    chan_est_valid && !chan_est_ready && !ctx_flush[est.ctx]
    |=> chan_est_valid || ctx_flush != '0);

  window_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) used_q <= (WSLOT_W + 1)'(WINDOW));

  no_stray_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n) !stray);

  count_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_live |-> 6'(slot_count_q[d4_beat_q.slot][d4_beat_q.layer]) + 6'(d4_beat_q.two) < 6'd24);

  pair_in_one_prb_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    chan_est_valid && chan_est.two
    |-> chan_est.est[1].sc == est.sc + sc_t'(1) && !est.sc[0] && !chan_est.est[1].first);
`endif

endmodule
